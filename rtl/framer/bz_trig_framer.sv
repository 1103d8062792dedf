module bz_trig_framer
  import bz_pkg::*;
#(
    parameter type trig_req_t = bz_trig_req_t,
    parameter type cmd_t      = bz_cmd_t
) (
    input  logic                       clk_i,
    input  logic       [          2:0] rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the framer acts on link resets only, and reads the training lengths and the format
    input  cmd_t                       cmd_i,
    input  bz_cfg_t                    cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       train_i,
    input  trig_req_t                  trig_req_i,
    input  logic                       throttle_i,
    output logic                       trig_valid_o,
    output logic                       trig_first_o,
    output logic       [TrigWidth-1:0] trig_data_o,
    output logic                       training_o,
    output bz_events_t                 events_o
);

  localparam int unsigned FrameWords = TrigFrameWidth / TrigWidth;
  localparam int unsigned WordIndexWidth = $clog2(FrameWords);
  localparam int unsigned PayloadWidth = TrigLatentBits;
  localparam int unsigned HalfPayloadWidth = TrigHalfLatentBits;
  localparam int unsigned BodyWidth = TrigFrameWidth - Crc8Width;
  localparam int unsigned HalfPadWidth = TrigWidth - TrigHalfWidth;
  localparam int unsigned NumLatentCodes = 32'(LatentBitsMaxCode) + 1;
  localparam int unsigned PrbsWidth = $bits(PrbsSeed);
  localparam int unsigned TrainCountWidth = $bits(PrbsLenReset);
  localparam int unsigned HeaderWidth = $bits(TrigHeaderData);
  localparam int unsigned NumTmr = 7;

  // the request of the slot named by a link reset arrives this many cycles after the pulse,
  // and the line stops one short because the training step is prepared a cycle ahead
  localparam int unsigned LinkResetDelay = 32;
  localparam int unsigned PendingWidth = LinkResetDelay - 1;

  // the fields around the latent field or payload, shared by both frame widths
  typedef struct packed {
    logic [HeaderWidth-1:0] header;
    logic [TagWidth-1:0] tag;
    logic [NumThresholds-1:0] kind;
  } head_t;

  typedef struct packed {
    logic [EsumWidth-1:0] esum;
    logic suspect;
    logic throttle;
  } tail_t;

  typedef struct packed {
    head_t head;
    logic [PayloadWidth-1:0] field;
    tail_t tail;
  } body_t;

  typedef struct packed {
    head_t head;
    logic [HalfPayloadWidth-1:0] field;
    tail_t tail;
  } half_body_t;

  typedef enum logic [1:0] {
    TrainNone,
    TrainAlign,
    TrainPrbs
  } train_mode_e;

  typedef struct packed {
    train_mode_e mode;
    logic [TrainCountWidth-1:0] remaining;
    logic [PrbsWidth-1:0] prbs;
  } step_t;

  typedef struct packed {
    logic  active;
    step_t next;
  } train_t;

  typedef struct packed {
    logic loaded;
    logic [WordIndexWidth-1:0] word;
    logic valid;
    logic first;
  } link_t;

  typedef struct packed {
    logic training_frame;
    logic suspect_frame;
  } framer_events_t;

  logic [PendingWidth-1:0] pending_d;
  logic [PendingWidth-1:0] pending_q;
  train_t train_d;
  train_t train_q;
  step_t upcoming_d;
  step_t upcoming_q;
  link_t link_d;
  link_t link_q;
  framer_events_t events_d;
  framer_events_t events_q;
  logic [NumTmr-1:0] mismatch;
  logic [FrameWords-1:0] word_mismatch;

  bz_trig_format_t format_q;
  logic restart;
  logic [PrbsWidth-1:0] prbs_next;
  logic [PrbsWidth-1:0] prbs_half_next;
  logic [PayloadWidth-1:0] prbs_bits;
  logic data_frame;
  logic [NumLatentCodes-1:0][PayloadWidth-1:0] full_fields;
  logic [NumLatentCodes-1:0][HalfPayloadWidth-1:0] half_fields;
  logic [PayloadWidth-1:0] field;
  head_t head;
  tail_t tail;
  body_t body;
  half_body_t half_body;
  logic [BodyWidth-1:0] crc_data;
  logic [Crc8Width-1:0] crc;
  logic [TrigFrameWidth-1:0] frame;
  logic [TrigHalfFrameWidth-1:0] half_frame;
  logic [FrameWords-1:0][TrigWidth-1:0] frame_q;

  // latent k in its low width bits from bit width * k, as long as it fits the field
  function automatic logic [PayloadWidth-1:0] pack_latents(
      input logic [NumLatents-1:0][LatentWidth-1:0] latents, input int unsigned width,
      input int unsigned field_bits);
    logic [PayloadWidth-1:0] packed_field;
    packed_field = '0;
    for (int unsigned k = 0; k < NumLatents; k++) begin
      if (width * (k + 1) <= field_bits) begin
        for (int unsigned b = 0; b < width; b++) packed_field[width*k+b] = latents[k][b];
      end
    end
    return packed_field;
  endfunction

  // link resets in flight, one tap per cycle, with the training after a relock taken as a link
  // reset at slot 0
  assign pending_d = {pending_q[PendingWidth-2:0], cmd_i.link_reset || train_i};

  bz_tmr_reg #(
      .T(logic [PendingWidth-1:0]),
      .ResetValue('0)
  ) u_pending (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (pending_d),
      .q_o       (pending_q),
      .mismatch_o(mismatch[0])
  );

  // frame format, one cycle behind the register and sampled with the request
  bz_tmr_reg #(
      .T(bz_trig_format_t),
      .ResetValue(TrigFormatReset)
  ) u_format (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       ('{
          payload: cfg_i.trig_payload,
          link_half: cfg_i.shape.link_half,
          latent_bits: cfg_i.shape.latent_bits
      }),
      .q_o       (format_q),
      .mismatch_o(mismatch[6])
  );

  // training step of the next request, prepared a cycle ahead to keep it off the crc path
  assign restart = pending_q[PendingWidth-1];

  always_comb begin
    upcoming_d = train_q.next;
    if (restart) begin
      upcoming_d.prbs = PrbsSeed;
      if (cfg_i.align_len != '0) begin
        upcoming_d.mode = TrainAlign;
        upcoming_d.remaining = TrainCountWidth'(cfg_i.align_len);
      end else if (cfg_i.prbs_len != '0) begin
        upcoming_d.mode = TrainPrbs;
        upcoming_d.remaining = cfg_i.prbs_len;
      end else begin
        upcoming_d.mode = TrainNone;
        upcoming_d.remaining = '0;
      end
    end
  end

  bz_tmr_reg #(
      .T(step_t),
      .ResetValue('0)
  ) u_upcoming (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (upcoming_d),
      .q_o       (upcoming_q),
      .mismatch_o(mismatch[4])
  );

  bz_prbs7 #(
      .Bits    (PayloadWidth),
      .PartBits(HalfPayloadWidth)
  ) u_prbs (
      .state_i     (upcoming_q.prbs),
      .bits_o      (prbs_bits),
      .part_state_o(prbs_half_next),
      .state_o     (prbs_next)
  );

  // training state after this request
  always_comb begin
    train_d.active = upcoming_q.mode != TrainNone;
    train_d.next.mode = upcoming_q.mode;
    train_d.next.remaining = upcoming_q.remaining - 1'b1;
    train_d.next.prbs = upcoming_q.prbs;
    case (upcoming_q.mode)
      TrainAlign: begin
        if (upcoming_q.remaining == TrainCountWidth'(1)) begin
          train_d.next.remaining = cfg_i.prbs_len;
          train_d.next.mode = (cfg_i.prbs_len != '0) ? TrainPrbs : TrainNone;
        end
      end
      TrainPrbs: begin
        train_d.next.prbs = format_q.link_half ? prbs_half_next : prbs_next;
        if (upcoming_q.remaining == TrainCountWidth'(1)) begin
          train_d.next.mode = TrainNone;
        end
      end
      default: begin
        train_d.next.mode = TrainNone;
        train_d.next.remaining = '0;
      end
    endcase
  end

  bz_tmr_reg #(
      .T(train_t),
      .ResetValue('0)
  ) u_train (
      .clk_i,
      .rst_ni,
      .en_i      (trig_req_i.valid),
      .d_i       (train_d),
      .q_o       (train_q),
      .mismatch_o(mismatch[1])
  );

  // Latent field of every width on both links, selected by the format copy. The framer
  // holds no copy of LATENTS because the latents from K on arrive as 0, so packing every
  // latent that fits leaves the field 0 above the last one in use.
  always_comb begin
    for (int unsigned c = 0; c < NumLatentCodes; c++) begin
      full_fields[c] = pack_latents(trig_req_i.latents, LatentWidth - c, PayloadWidth);
      half_fields[c] =
          HalfPayloadWidth'(pack_latents(trig_req_i.latents, LatentWidth - c, HalfPayloadWidth));
    end
  end

  // frame assembly
  assign data_frame = trig_req_i.present && upcoming_q.mode == TrainNone;

  always_comb begin
    head.header = TrigHeaderControl;
    head.tag = trig_req_i.tag;
    head.kind = CtrlIdle;
    tail = '{esum: '0, suspect: 1'b0, throttle: throttle_i};
    field = '0;
    if (data_frame) begin
      head.header = TrigHeaderData;
      head.kind = trig_req_i.anomaly;
      tail.esum = trig_req_i.esum;
      tail.suspect = trig_req_i.suspect;
      // The best-choice list and the super cells are passed as they come, bits 31:0 alone on
      // the half link. Only the latents are packed, by a one-hot select over the widths in
      // which a refused code leaves the field empty.
      if (format_q.payload inside {PayloadBest, PayloadSuper}) begin
        field = format_q.link_half ?
            PayloadWidth'(trig_req_i.latents[HalfPayloadWidth-1:0]) : trig_req_i.latents;
      end else begin
        for (int unsigned c = 0; c < NumLatentCodes; c++) begin
          if (format_q.latent_bits == LatentBitsWidth'(c)) begin
            field |= format_q.link_half ? PayloadWidth'(half_fields[c]) : full_fields[c];
          end
        end
      end
    end else if (upcoming_q.mode == TrainAlign) begin
      head.kind = CtrlAlign;
      field = format_q.link_half ? PayloadWidth'(AlignPayload[HalfPayloadWidth-1:0]) : AlignPayload;
    end else if (upcoming_q.mode == TrainPrbs) begin
      head.kind = CtrlPrbs;
      field = format_q.link_half ?
          PayloadWidth'(prbs_bits[PayloadWidth-1-:HalfPayloadWidth]) : prbs_bits;
    end
  end

  assign body = '{head: head, field: field, tail: tail};
  assign half_body = '{head: head, field: field[HalfPayloadWidth-1:0], tail: tail};

  // A half body enters the same tree with zeros in front, which leave the crc at its
  // initial value of zero.
  assign crc_data = format_q.link_half ? BodyWidth'(half_body) : BodyWidth'(body);

  bz_crc #(
      .CrcWidth (Crc8Width),
      .Poly     (Crc8Poly),
      .DataWidth(BodyWidth)
  ) u_crc (
      .crc_i (Crc8Init),
      .data_i(crc_data),
      .crc_o (crc)
  );

  assign frame = {body, crc};
  assign half_frame = {half_body, crc};

  // The frame words follow the crc and are triplicated. A bit flipped here would leave
  // unflagged, with only the receiver's crc check to find it.
  for (genvar w = 0; w < FrameWords; w++) begin : g_frame
    logic [TrigWidth-1:0] word_d;

    assign word_d = format_q.link_half ?
        {HalfPadWidth'(0), half_frame[TrigHalfFrameWidth-1-w*TrigHalfWidth-:TrigHalfWidth]} :
        frame[TrigFrameWidth-1-w*TrigWidth-:TrigWidth];

    bz_tmr_reg #(
        .T(logic [TrigWidth-1:0]),
        .ResetValue('0)
    ) u_word (
        .clk_i,
        .rst_ni,
        .en_i      (trig_req_i.valid),
        .d_i       (word_d),
        .q_o       (frame_q[w]),
        .mismatch_o(word_mismatch[w])
    );
  end

  // word sequencing
  always_comb begin
    link_d.loaded = link_q.loaded || trig_req_i.valid;
    link_d.word   = link_q.word;
    if (trig_req_i.valid) begin
      link_d.word = '0;
    end else if (link_q.loaded) begin
      link_d.word = link_q.word + 1'b1;
    end
    link_d.valid = link_q.valid || link_q.loaded;
    link_d.first = link_q.loaded && (link_q.word == '0);
  end

  bz_tmr_reg #(
      .T(link_t),
      .ResetValue('0)
  ) u_link (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (link_d),
      .q_o       (link_q),
      .mismatch_o(mismatch[2])
  );

  // Output register, triplicated and reset so that trig_data_o is known from reset on and an
  // upset behind the crc cannot reach the link.
  bz_tmr_reg #(
      .T(logic [TrigWidth-1:0]),
      .ResetValue('0)
  ) u_out (
      .clk_i,
      .rst_ni,
      .en_i      (link_q.loaded),
      .d_i       (frame_q[link_q.word]),
      .q_o       (trig_data_o),
      .mismatch_o(mismatch[5])
  );

  // events
  assign events_d.training_frame = trig_req_i.valid && (upcoming_q.mode != TrainNone);
  assign events_d.suspect_frame  = trig_req_i.valid && data_frame && trig_req_i.suspect;

  bz_tmr_reg #(
      .T(framer_events_t),
      .ResetValue('0)
  ) u_events (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (events_d),
      .q_o       (events_q),
      .mismatch_o(mismatch[3])
  );

  // outputs
  assign trig_valid_o = link_q.valid;
  assign trig_first_o = link_q.first;
  assign training_o   = train_q.active;

  always_comb begin
    events_o = '0;
    events_o.training_frame = events_q.training_frame;
    events_o.suspect_frame = events_q.suspect_frame;
    events_o.tmr_mismatch = |mismatch || |word_mismatch;
  end

`ifndef SYNTHESIS
  logic assert_rst_n;
  bz_trig_format_t assert_frame_format;
  bz_trig_format_t assert_link_format;
  bz_trig_format_t assert_register_format;

  bz_rst_vote u_assert_rst (
      .rst_ni,
      .rst_no(assert_rst_n)
  );

  assign assert_register_format = '{
          payload: cfg_i.trig_payload,
          link_half: cfg_i.shape.link_half,
          latent_bits: cfg_i.shape.latent_bits
      };

  // format of the frame in the word registers and of the word on the link
  always_ff @(posedge clk_i) begin
    if (!assert_rst_n) begin
      assert_frame_format <= TrigFormatReset;
      assert_link_format  <= TrigFormatReset;
    end else begin
      if (trig_req_i.valid) assert_frame_format <= format_q;
      if (link_q.loaded) assert_link_format <= assert_frame_format;
    end
  end

  // verible splits system calls inside properties, so this block keeps its own layout
  // verilog_format: off

  // one request every fourth cycle once the first has arrived
  a_request_spacing :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      link_q.loaded |-> trig_req_i.valid == (link_q.word == WordIndexWidth'(FrameWords - 1)));

  a_link_reset_tap :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      restart |=> trig_req_i.valid);

  // training after a relock comes once, before the first request and with no link reset
  a_train_first :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      train_i |-> !link_q.loaded && pending_q == '0 && !cmd_i.link_reset);

  // link words
  a_valid_stays :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_valid_o |=> trig_valid_o);

  a_first_at_start :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      $rose(trig_valid_o) |-> trig_first_o);

  a_first_valid :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_first_o |-> trig_valid_o);

  a_first_every_fourth :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_first_o |=> !trig_first_o ##1 !trig_first_o ##1 !trig_first_o ##1 trig_first_o);

  // training state
  a_training_count :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      train_q.next.mode != TrainNone |-> train_q.next.remaining != '0);

  a_training_flag :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      train_q.next.mode != TrainNone |-> train_q.active);

  // frame format
  a_format_legal :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      format_q.latent_bits <= LatentBitsMaxCode &&
      format_q.payload inside {PayloadLatents, PayloadBest, PayloadSuper});

  // SHAPE and TRIG_PAYLOAD take writes only while run is low, and the copy follows them a
  // cycle later. A grid recovery resets the copy in the run state. The copy then holds its
  // reset value in the first cycle after the reset and takes the register's format at the
  // end of that cycle, so that reload is the one change allowed while run is high.
  a_format_in_configuration :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      format_q != $past(format_q) |-> !$past(cfg_i.run, 2) ||
      (!$past(assert_rst_n, 2) && $past(assert_rst_n) && $past(format_q) == TrigFormatReset &&
      format_q == $past(assert_register_format)));

  // latent field of a data frame, the list and the super cells passed alike
  a_best_full_unchanged :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_req_i.valid && data_frame && format_q.payload != PayloadLatents &&
      !format_q.link_half |-> field == trig_req_i.latents);

  a_best_half_low_entries :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_req_i.valid && data_frame && format_q.payload != PayloadLatents &&
      format_q.link_half |-> field == PayloadWidth'(trig_req_i.latents[HalfPayloadWidth-1:0]));

  a_half_field_narrow :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      format_q.link_half |-> field[PayloadWidth-1:HalfPayloadWidth] == '0);

  a_format_per_frame :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_valid_o && !trig_first_o |-> assert_link_format == $past(assert_link_format));

  a_half_upper_zero :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_valid_o && assert_link_format.link_half |-> trig_data_o[TrigWidth-1:TrigHalfWidth] == '0);

  a_header_in_place :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trig_first_o |-> (assert_link_format.link_half ? trig_data_o[TrigHalfWidth-1-:HeaderWidth] :
      trig_data_o[TrigWidth-1-:HeaderWidth]) inside {TrigHeaderData, TrigHeaderControl});

  // verilog_format: on
`endif

endmodule
