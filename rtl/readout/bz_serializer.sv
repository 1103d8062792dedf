module bz_serializer
  import bz_pkg::*;
(
    input  logic                        clk_i,
    input  logic [                 2:0] rst_ni,
    input  logic                        head_valid_i,
    input  logic                        head_nodata_i,
    input  logic [EventNumberWidth-1:0] head_event_i,
    input  logic [  DropCountWidth-1:0] head_drops_i,
    input  logic [DerandIndexWidth-1:0] head_entry_i,
    output logic                        pop_o,
    output logic                        free_o,
    output logic [DerandIndexWidth-1:0] fetch_entry_o,
    output logic [      PhaseWidth-1:0] fetch_quarter_o,
    output logic                        read_valid_o,
    output logic [DerandIndexWidth-1:0] read_entry_o,
    output logic [      PhaseWidth-1:0] read_quarter_o,
    input  logic [      LbRowWidth-1:0] read_row_i,
    output logic                        read_meta_valid_o,
    output logic [DerandIndexWidth-1:0] read_meta_entry_o,
    input  logic [   MetaCodeWidth-1:0] read_meta_i,
    output logic                        ro_valid_o,
    input  logic                        ro_ready_i,
    output logic                        ro_first_o,
    output logic                        ro_last_o,
    output logic [         RoWidth-1:0] ro_data_o,
    output logic                        corrected_o,
    output logic                        uncorrectable_o,
    output logic                        parity_hit_o,
    output logic                        mismatch_o
);

  localparam int unsigned WordWidth = $clog2(RecordWords);
  localparam int unsigned LaneWidth = 3;
  localparam int unsigned FlagWidth = 4;
  localparam int unsigned TrailerHighWidth = RoWidth - Crc16Width;
  localparam logic [WordWidth-1:0] TagWord = WordWidth'(1);
  localparam logic [WordWidth-1:0] FirstDataWord = WordWidth'(2);
  localparam logic [WordWidth-1:0] LastDataWord = WordWidth'(RecordWords - 2);
  localparam logic [WordWidth-1:0] TrailerWord = WordWidth'(RecordWords - 1);
  localparam int unsigned Quarters = 2 ** PhaseWidth;
  localparam int unsigned QuarterWords = FeDataWidth / RoWidth;
  localparam int unsigned AgeWidth = 2;
  localparam logic [AgeWidth-1:0] HeadSettled = AgeWidth'(2);

  function automatic logic [WordWidth-1:0] first_word(int unsigned quarter_index);
    return WordWidth'(int'(FirstDataWord) + quarter_index * QuarterWords);
  endfunction

  // a quarter is loaded one word ahead of its first data word
  function automatic logic [WordWidth-1:0] load_word(int unsigned quarter_index);
    return first_word(quarter_index) - WordWidth'(1);
  endfunction

  typedef enum logic [1:0] {
    KindNone,
    KindData,
    KindNoData,
    KindEmpty
  } kind_e;

  typedef struct packed {
    kind_e kind;
    logic [WordWidth-1:0] word;
    logic [DerandIndexWidth-1:0] entry;
    logic [EventNumberWidth-1:0] event_number;
    logic [DropCountWidth-1:0] drops;
    logic raw_uncorrectable;
    logic meta_uncorrectable;
    logic corrected;
    logic parity;
    logic [AgeWidth-1:0] head_age;
  } serial_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic last_data;
  } link_t;

  serial_t serial_q;
  serial_t serial_d;
  link_t link_q;
  link_t link_d;
  logic serial_mismatch;
  logic link_mismatch;

  logic load;
  logic transfer;
  logic word_valid;
  logic [RoWidth-1:0] word_data;
  logic word_first;
  logic load_quarter;
  logic [PhaseWidth-1:0] quarter;
  logic [LaneWidth-1:0] lane;

  logic [RoWidth-1:0] out_q;
  logic out_mismatch;
  logic [Crc16Width-1:0] crc_q;
  logic [Crc16Width-1:0] crc_base;
  logic [Crc16Width-1:0] crc_word;
  logic [Crc16Width-1:0] crc_trailer;
  logic crc_error;
  logic [FeDataWidth-1:0] quarter_q;
  logic [FeDataWidth-1:0] quarter_d;
  logic quarter_error;
  logic parity_now;

  logic [FlagWidth-1:0] trailer_flags;
  logic [TrailerHighWidth-1:0] trailer_high;

  bz_meta_t meta;
  logic meta_single;
  logic meta_double;
  logic [1:0][LbHalfCodeWidth-1:0] half_code;
  logic [1:0][LbHalfDataWidth-1:0] half_data;
  logic [1:0] half_single;
  logic [1:0] half_double;

  assign load = !link_q.valid || ro_ready_i;
  assign transfer = link_q.valid && ro_ready_i;

  // Row fetch. The derandomizer registers the select and then the row, so the row read in a
  // cycle is the one named here two cycles before. A record starts only after its head
  // entry has been ready, and not popped, for two cycles.
  always_comb begin
    fetch_entry_o   = head_entry_i;
    fetch_quarter_o = '0;
    if (serial_q.kind == KindData && serial_q.word <= load_word(Quarters - 1)) begin
      fetch_entry_o = serial_q.entry;
      for (int q = Quarters - 1; q >= 0; q--) begin
        if (serial_q.word <= load_word(q)) begin
          fetch_quarter_o = PhaseWidth'(q);
        end
      end
    end
  end

  // metadata decode from the fetched codeword
  assign read_meta_entry_o = (serial_q.kind == KindNone) ? head_entry_i : serial_q.entry;

  bz_secded_dec #(
      .DataWidth(MetaDataWidth)
  ) u_meta_decode (
      .code_i  (read_meta_i),
      .data_o  (meta),
      .single_o(meta_single),
      .double_o(meta_double)
  );

  // raw value decode, one quarter ahead of its six words
  assign read_entry_o   = serial_q.entry;
  assign read_quarter_o = quarter;

  for (genvar i = 0; i < LbHalfCodeWidth; i++) begin : g_deinterleave
    assign half_code[0][i] = read_row_i[2*i];
    assign half_code[1][i] = read_row_i[2*i+1];
  end

  for (genvar h = 0; h < 2; h++) begin : g_decode
    bz_secded_dec #(
        .DataWidth(LbHalfDataWidth)
    ) u_decode (
        .code_i  (half_code[h]),
        .data_o  (half_data[h]),
        .single_o(half_single[h]),
        .double_o(half_double[h])
    );
  end

  for (genvar i = 0; i < LbHalfDataWidth; i++) begin : g_merge
    assign quarter_d[2*i]   = half_data[0][i];
    assign quarter_d[2*i+1] = half_data[1][i];
  end

  // position inside the record
  always_comb begin
    load_quarter = 1'b0;
    quarter = '0;
    lane = '0;
    if (serial_q.kind == KindData) begin
      for (int q = 0; q < Quarters; q++) begin
        if (serial_q.word == load_word(q)) begin
          load_quarter = 1'b1;
          quarter = PhaseWidth'(q);
        end
      end
    end

    lane = LaneWidth'(serial_q.word - first_word(0));
    for (int q = 1; q < Quarters; q++) begin
      if (serial_q.word >= first_word(q)) begin
        lane = LaneWidth'(serial_q.word - first_word(q));
      end
    end
  end

  // parity of the registers after decode, counted only while they hold a live value
  assign parity_now = (crc_error && serial_q.kind != KindNone) ||
      (quarter_error && serial_q.kind == KindData && serial_q.word >= FirstDataWord &&
       serial_q.word <= LastDataWord);

  assign trailer_flags = {
    serial_q.raw_uncorrectable,
    serial_q.meta_uncorrectable,
    serial_q.corrected,
    serial_q.parity || parity_now
  };
  assign trailer_high = (serial_q.kind == KindData) ?
      {trailer_flags, (TrailerHighWidth - FlagWidth)'(0)} : '0;

  bz_crc #(
      .CrcWidth (Crc16Width),
      .Poly     (Crc16Poly),
      .DataWidth(TrailerHighWidth)
  ) u_crc_trailer (
      .crc_i (crc_q),
      .data_i(trailer_high),
      .crc_o (crc_trailer)
  );

  // next word
  always_comb begin
    serial_d = serial_q;
    link_d = link_q;
    word_valid = 1'b0;
    word_data = '0;
    word_first = 1'b0;
    pop_o = 1'b0;
    read_valid_o = 1'b0;
    read_meta_valid_o = 1'b0;
    corrected_o = 1'b0;
    uncorrectable_o = 1'b0;

    if (serial_q.kind == KindData) begin
      serial_d.parity = serial_q.parity || parity_now;
    end

    if (load) begin
      case (serial_q.kind)
        KindNone: begin
          if (serial_q.drops != '0) begin
            word_valid = 1'b1;
            word_first = 1'b1;
            word_data = {RecEmpty, 4'b0, serial_q.event_number + EventNumberWidth'(1)};
            serial_d.kind = KindEmpty;
            serial_d.word = TagWord;
            serial_d.event_number = serial_q.event_number + EventNumberWidth'(1);
            serial_d.drops = serial_q.drops - DropCountWidth'(1);
          end else if (head_valid_i && serial_q.head_age == HeadSettled) begin
            pop_o = 1'b1;
            word_valid = 1'b1;
            word_first = 1'b1;
            serial_d.word = TagWord;
            serial_d.entry = head_entry_i;
            serial_d.event_number = head_event_i;
            serial_d.drops = head_drops_i;
            serial_d.raw_uncorrectable = 1'b0;
            serial_d.parity = 1'b0;
            if (head_nodata_i) begin
              word_data = {RecNoData, 4'b0, head_event_i};
              serial_d.kind = KindNoData;
              serial_d.meta_uncorrectable = 1'b0;
              serial_d.corrected = 1'b0;
            end else begin
              read_meta_valid_o = 1'b1;
              word_data = {RecData, meta.raw_suspect, meta.empty, meta.unsync, 1'b0, head_event_i};
              serial_d.kind = KindData;
              serial_d.meta_uncorrectable = meta_double;
              serial_d.corrected = meta_single;
            end
          end
        end

        KindData: begin
          word_valid = 1'b1;
          serial_d.word = serial_q.word + WordWidth'(1);
          if (serial_q.word == TagWord) begin
            read_meta_valid_o = 1'b1;
            word_data = {
              meta.crossing, meta.period_low, (RoWidth - CrossingWidth - PeriodLowWidth)'(0)
            };
          end else if (serial_q.word == TrailerWord) begin
            word_data = {trailer_high, crc_trailer};
            serial_d.kind = KindNone;
            corrected_o = serial_q.corrected;
            uncorrectable_o = serial_q.raw_uncorrectable || serial_q.meta_uncorrectable;
          end else begin
            word_data = quarter_q[RoWidth*lane+:RoWidth];
          end

          if (load_quarter) begin
            read_valid_o = 1'b1;
            serial_d.corrected = serial_q.corrected || |half_single;
            serial_d.raw_uncorrectable = serial_q.raw_uncorrectable || |half_double;
          end
        end

        default: begin
          word_valid = 1'b1;
          word_data = {trailer_high, crc_trailer};
          serial_d.kind = KindNone;
        end
      endcase

      link_d.valid = word_valid;
      link_d.first = word_first;
      link_d.last = word_valid && serial_q.kind != KindNone && serial_d.kind == KindNone;
      link_d.last_data = (serial_q.kind == KindData && serial_q.word == LastDataWord) ||
          (serial_q.kind == KindNoData);
    end

    if (pop_o || !head_valid_i) begin
      serial_d.head_age = '0;
    end else if (serial_q.head_age != HeadSettled) begin
      serial_d.head_age = serial_q.head_age + AgeWidth'(1);
    end
  end

  assign free_o = transfer && link_q.last_data;

  bz_tmr_reg #(
      .T(serial_t),
      .ResetValue('0)
  ) u_serial (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (serial_d),
      .q_o       (serial_q),
      .mismatch_o(serial_mismatch)
  );

  bz_tmr_reg #(
      .T(link_t),
      .ResetValue('0)
  ) u_link (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (link_d),
      .q_o       (link_q),
      .mismatch_o(link_mismatch)
  );

  // registers after decode
  bz_par_reg #(
      .Width(FeDataWidth)
  ) u_quarter (
      .clk_i,
      .en_i   (load && load_quarter),
      .d_i    (quarter_d),
      .q_o    (quarter_q),
      .error_o(quarter_error)
  );

  assign crc_base = word_first ? Crc16Init : crc_q;

  bz_crc #(
      .CrcWidth (Crc16Width),
      .Poly     (Crc16Poly),
      .DataWidth(RoWidth)
  ) u_crc_word (
      .crc_i (crc_base),
      .data_i(word_data),
      .crc_o (crc_word)
  );

  bz_par_reg #(
      .Width(Crc16Width)
  ) u_crc (
      .clk_i,
      .en_i   (load && word_valid),
      .d_i    (crc_word),
      .q_o    (crc_q),
      .error_o(crc_error)
  );

  // The output word is triplicated rather than parity-protected, because a word held for
  // ro_ready_i must not change at the port, and parity could only flag the change.
  bz_tmr_reg #(
      .T(logic [RoWidth-1:0]),
      .ResetValue('0)
  ) u_out (
      .clk_i,
      .rst_ni,
      .en_i      (load && word_valid),
      .d_i       (word_data),
      .q_o       (out_q),
      .mismatch_o(out_mismatch)
  );

  assign ro_valid_o = link_q.valid;
  assign ro_first_o = link_q.first;
  assign ro_last_o = link_q.last;
  assign ro_data_o = out_q;

  assign parity_hit_o = parity_now;
  assign mismatch_o = serial_mismatch || link_mismatch || out_mismatch;

`ifndef SYNTHESIS
  logic reset_n;

  // shadow state follows the voted reset, so one false reset copy does not clear it
  bz_rst_vote u_assert_rst (
      .rst_ni(rst_ni),
      .rst_no(reset_n)
  );

  // a word waits on the link unchanged until it is taken
  logic [RoWidth+1:0] link_word;
  logic [RoWidth+1:0] held_word_q;
  logic held_q;

  assign link_word = {ro_first_o, ro_last_o, ro_data_o};

  always_ff @(posedge clk_i) begin
    held_word_q <= link_word;
    held_q <= ro_valid_o && !ro_ready_i;
  end

  a_ro_stable :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   held_q |-> ro_valid_o && link_word == held_word_q);

  a_first_last_valid :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   (ro_first_o || ro_last_o) |-> ro_valid_o);

  // the word counter never runs past the trailer
  a_word_range :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   serial_q.kind == KindData |-> serial_q.word >= TagWord &&
                   serial_q.word <= TrailerWord);

  // records still to finish: the one under way and the empty records after it
  logic [OwedWidth-1:0] records_left;

  assign records_left = OwedWidth'(serial_q.drops) +
      OwedWidth'(serial_q.kind != KindNone || link_q.last);

  // after a reset, also the readout's own, the link starts with a header
  logic open_q;

  always_ff @(posedge clk_i) begin
    if (!reset_n) begin
      open_q <= 1'b0;
    end else if (transfer) begin
      open_q <= !ro_last_o;
    end
  end

  a_header_first :
  assert property (@(posedge clk_i) disable iff (!reset_n) ro_valid_o |-> ro_first_o == !open_q);

  cov_record_data :
  cover property (@(posedge clk_i) disable iff (!reset_n)
                  load && serial_q.kind == KindNone && serial_d.kind == KindData);

  cov_record_no_data :
  cover property (@(posedge clk_i) disable iff (!reset_n)
                  load && serial_q.kind == KindNone && serial_d.kind == KindNoData);

  cov_record_empty :
  cover property (@(posedge clk_i) disable iff (!reset_n)
                  load && serial_q.kind == KindNone && serial_d.kind == KindEmpty);

`endif

endmodule
