module bz_score_hist
  import bz_pkg::*;
(
    input  logic                 clk_i,
    input  logic           [2:0] rst_ni,
    // only the grid, the snapshot, the anomaly mode, HIST_SETUP, err and the request's
    // present and suspect bits are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_slot_t             slot_i,
    input  bz_cmd_t              cmd_i,
    input  bz_cfg_t              cfg_i,
    input  bz_hist_score_t       score_i,
    input  bz_dec_rsp_t          dec_rsp_i,
    input  bz_trig_req_t         trig_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_hist_req_t         hist_req_i,
    output bz_hist_rsp_t         hist_rsp_o,
    output bz_events_t           events_o
);

  localparam int unsigned ScoreBinStages = 3;
  localparam int unsigned NumTmr = 9;
  localparam logic [PhaseWidth-1:0] BoundaryPhase = PhaseWidth'(1);
  localparam logic [HistWordWidth-1:0] ExcludedWord = HistWordWidth'(HistExcluded);
  localparam logic [HistWordWidth-1:0] LastWord = HistWordWidth'(HistWords - 1);
  localparam logic [HistCountWidth-1:0] CountMax = '1;
  localparam logic [ScoreWidth-1:0] TopBin = ScoreWidth'(HistBins - 1);

  typedef struct packed {
    logic error;
    logic [HistBinWidth-1:0] bin;
  } bin_entry_t;

  typedef struct packed {
    logic valid;
    logic bank;
    logic [HistWordWidth-1:0] word;
    logic parity_hit;
  } request_t;

  typedef struct packed {
    logic valid;
    logic bank;
    logic [HistWordWidth-1:0] word;
  } update_t;

  typedef struct packed {
    bz_hist_setup_t setup;
    logic [CrossingWidth-1:0] crossing;
    logic [PeriodWidth-1:0] period;
  } last_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic parity_hit;
  } hist_events_t;

  typedef logic [HistBanks-1:0][HistWords-1:0] marks_t;

  // bin min(v >> shift, 31) of a score, or of err widened to the score's width
  function automatic logic [HistBinWidth-1:0] bin_of(input logic [ScoreWidth-1:0] value,
                                                     input logic [HistShiftWidth-1:0] shift);
    logic [ScoreWidth-1:0] shifted;
    shifted = value >> shift;
    return (shifted > TopBin) ? '1 : shifted[HistBinWidth-1:0];
  endfunction

  // the assertions read the voted reset as data in their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [NumTmr-1:0] mismatch;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // triplicated state
  bz_hist_setup_t setup_q;
  logic active_q;
  logic [HistSeqWidth-1:0] seq_q;
  logic swap_request_d;
  logic swap_request_q;
  last_t last_d;
  last_t last_q;
  marks_t marks_d;
  marks_t marks_q;

  // swap at a slot boundary
  logic boundary;
  logic swap;
  logic [HistBanks-1:0] clear_bank;

  assign boundary = slot_i.locked && (slot_i.phase == BoundaryPhase);
  assign swap = boundary && ((cmd_i.snapshot && setup_q.snapshot) || swap_request_q);

  // a request raised in the swap cycle itself waits for the next boundary
  assign swap_request_d = hist_req_i.swap ||
      (!swap && (swap_request_q || (cfg_i.hist_setup != setup_q)));

  for (genvar b = 0; b < HistBanks; b++) begin : g_clear
    assign clear_bank[b] = swap && (1'(b) != active_q);
  end

  bz_tmr_reg #(
      .T(logic),
      .ResetValue(1'b0)
  ) u_swap_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (swap_request_d),
      .q_o       (swap_request_q),
      .mismatch_o(mismatch[0])
  );

  bz_tmr_reg #(
      .T(bz_hist_setup_t),
      .ResetValue(HistSetupReset)
  ) u_setup (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (swap),
      .d_i       (cfg_i.hist_setup),
      .q_o       (setup_q),
      .mismatch_o(mismatch[1])
  );

  bz_tmr_reg #(
      .T(logic),
      .ResetValue(1'b0)
  ) u_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (swap),
      .d_i       (!active_q),
      .q_o       (active_q),
      .mismatch_o(mismatch[2])
  );

  bz_tmr_reg #(
      .T(logic [HistSeqWidth-1:0]),
      .ResetValue('0)
  ) u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (swap),
      .d_i       (seq_q + 1'b1),
      .q_o       (seq_q),
      .mismatch_o(mismatch[3])
  );

  assign last_d = '{setup: setup_q, crossing: slot_i.crossing, period: slot_i.period};

  bz_tmr_reg #(
      .T(last_t),
      .ResetValue('0)
  ) u_last (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (swap),
      .d_i       (last_d),
      .q_o       (last_q),
      .mismatch_o(mismatch[4])
  );

  // score bins, one stage per slot from cycle 18 to the request in cycle 30
  bin_entry_t [ScoreBinStages-1:0] score_bin_d;
  bin_entry_t [ScoreBinStages-1:0] score_bin_q;
  logic [ScoreBinStages-1:0] score_bin_error;

  assign score_bin_d[0] = '{error: 1'b0, bin: bin_of(score_i.score, setup_q.shift)};

  for (genvar i = 0; i < ScoreBinStages; i++) begin : g_score_bin
    if (i > 0) begin : g_carry
      assign score_bin_d[i] = '{
              error: score_bin_q[i-1].error || score_bin_error[i-1],
              bin: score_bin_q[i-1].bin
          };
    end

    bz_par_reg #(
        .Width($bits(bin_entry_t))
    ) u_bin_reg (
        .clk_i  (clk_i),
        .en_i   (boundary),
        .d_i    (score_bin_d[i]),
        .q_o    (score_bin_q[i]),
        .error_o(score_bin_error[i])
    );
  end

  // err bin, cycle 28
  bin_entry_t err_bin_d;
  bin_entry_t err_bin_q;
  logic err_bin_error;

  assign err_bin_d = '{error: 1'b0, bin: bin_of(ScoreWidth'(dec_rsp_i.err), setup_q.shift)};

  bz_par_reg #(
      .Width($bits(bin_entry_t))
  ) u_err_bin_reg (
      .clk_i  (clk_i),
      .en_i   (dec_rsp_i.valid),
      .d_i    (err_bin_d),
      .q_o    (err_bin_q),
      .error_o(err_bin_error)
  );

  // request, cycle 30
  request_t request_d;
  request_t request_q;
  bin_entry_t selected;
  logic selected_error;
  logic bin_failed;
  logic source_missing;
  logic excluded;
  logic counted;

  always_comb begin
    if (setup_q.source == HistSourceError) begin
      selected = err_bin_q;
      selected_error = err_bin_error;
    end else begin
      selected = score_bin_q[ScoreBinStages-1];
      selected_error = score_bin_error[ScoreBinStages-1];
    end
    bin_failed = selected.error || selected_error;
    source_missing = (setup_q.source == HistSourceError) && !decoder_enabled(cfg_i);
    excluded = trig_req_i.suspect || source_missing || bin_failed ||
        marks_q[active_q][HistWordWidth'(selected.bin)];
    counted = trig_req_i.valid && trig_req_i.present;

    request_d.valid = counted && !(excluded && marks_q[active_q][HistExcluded]);
    request_d.bank = active_q;
    request_d.word = excluded ? ExcludedWord : HistWordWidth'(selected.bin);
    request_d.parity_hit = counted && bin_failed;
  end

  bz_tmr_reg #(
      .T(request_t),
      .ResetValue('0)
  ) u_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (request_d),
      .q_o       (request_q),
      .mismatch_o(mismatch[5])
  );

  // read of the word, cycle 31
  logic [HistCodeWidth-1:0] bank_q[HistBanks][HistWords];
  logic [HistCodeWidth-1:0] update_code_q;
  update_t update_q;

  always_ff @(posedge clk_i) begin
    if (request_q.valid) begin
      update_code_q <= bank_q[request_q.bank][request_q.word];
    end
  end

  bz_tmr_reg #(
      .T(update_t),
      .ResetValue('0)
  ) u_update (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ('{valid: request_q.valid, bank: request_q.bank, word: request_q.word}),
      .q_o       (update_q),
      .mismatch_o(mismatch[6])
  );

  // correct, increment and encode, cycle 32
  logic [HistCountWidth-1:0] update_count;
  logic [HistCountWidth-1:0] next_count;
  logic [HistCodeWidth-1:0] next_code;
  logic update_single;
  logic update_double;
  logic update_write;
  logic update_mark;

  bz_secded_dec #(
      .DataWidth(HistCountWidth)
  ) u_update_dec (
      .code_i  (update_code_q),
      .data_o  (update_count),
      .single_o(update_single),
      .double_o(update_double)
  );

  assign next_count = (update_count == CountMax) ? CountMax : update_count + 1'b1;

  bz_secded_enc #(
      .DataWidth(HistCountWidth)
  ) u_update_enc (
      .data_i(next_count),
      .code_o(next_code)
  );

  assign update_write = update_q.valid && !update_double;
  assign update_mark  = update_q.valid && update_double;

  // banks, cleared at a swap and written by an update
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < HistBanks; b++) begin
        for (int w = 0; w < HistWords; w++) bank_q[b][w] <= '0;
      end
    end else begin
      for (int b = 0; b < HistBanks; b++) begin
        for (int w = 0; w < HistWords; w++) begin
          if (clear_bank[b]) begin
            bank_q[b][w] <= '0;
          end else if (update_write && update_q.bank == 1'(b) &&
                       update_q.word == HistWordWidth'(w)) begin
            bank_q[b][w] <= next_code;
          end
        end
      end
    end
  end

  always_comb begin
    marks_d = marks_q;
    for (int b = 0; b < HistBanks; b++) begin
      if (clear_bank[b]) marks_d[b] = '0;
    end
    if (update_mark) marks_d[update_q.bank][update_q.word] = 1'b1;
  end

  bz_tmr_reg #(
      .T(marks_t),
      .ResetValue('0)
  ) u_marks (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (marks_d),
      .q_o       (marks_q),
      .mismatch_o(mismatch[7])
  );

  // Host read of the frozen bank. Every frozen word is decoded ahead of the word select,
  // so that only the select lies between the register file's address and its read data.
  logic [HistWords-1:0][HistCountWidth-1:0] frozen_count;
  logic [HistWords-1:0] frozen_uncorrectable;
  logic read_in_range;

  for (genvar w = 0; w < HistWords; w++) begin : g_read_word
    logic double_error;
    // a host read counts no correction
    /* verilator lint_off UNUSEDSIGNAL */
    logic single_error;
    /* verilator lint_on UNUSEDSIGNAL */

    bz_secded_dec #(
        .DataWidth(HistCountWidth)
    ) u_read_dec (
        .code_i  (bank_q[!active_q][w]),
        .data_o  (frozen_count[w]),
        .single_o(single_error),
        .double_o(double_error)
    );

    assign frozen_uncorrectable[w] = double_error || marks_q[!active_q][w];
  end

  assign read_in_range = hist_req_i.word <= LastWord;

  always_comb begin
    hist_rsp_o.uncorrectable = 1'b0;
    hist_rsp_o.count = '0;
    if (read_in_range) begin
      hist_rsp_o.uncorrectable = frozen_uncorrectable[hist_req_i.word];
      hist_rsp_o.count = frozen_count[hist_req_i.word];
    end
    hist_rsp_o.seq = seq_q;
    hist_rsp_o.last_setup = last_q.setup;
    hist_rsp_o.last_crossing = last_q.crossing;
    hist_rsp_o.last_period = last_q.period;
  end

  // events
  hist_events_t events_d;
  hist_events_t events_q;

  assign events_d = '{
          corrected: update_q.valid && update_single,
          uncorrectable: update_mark,
          parity_hit: request_q.parity_hit
      };

  bz_tmr_reg #(
      .T(hist_events_t),
      .ResetValue('0)
  ) u_events (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (events_d),
      .q_o       (events_q),
      .mismatch_o(mismatch[8])
  );

  always_comb begin
    events_o = '0;
    events_o.hist_corrected = events_q.corrected;
    events_o.hist_uncorrectable = events_q.uncorrectable;
    events_o.hist_parity_hit = events_q.parity_hit;
    events_o.tmr_mismatch = |mismatch;
  end

`ifndef SYNTHESIS
  logic [HistBanks-1:0][HistWords-1:0][HistCodeWidth-1:0] assert_banks;
  logic [HistBanks-1:0] assert_bank_written;
  logic [HistBanks-1:0][HistWords-1:0] assert_word_written;

  always_comb begin
    for (int b = 0; b < HistBanks; b++) begin
      for (int w = 0; w < HistWords; w++) begin
        assert_banks[b][w] = bank_q[b][w];
        assert_word_written[b][w] = update_write && update_q.bank == 1'(b) &&
            update_q.word == HistWordWidth'(w);
      end
      assert_bank_written[b] = |assert_word_written[b];
    end
  end

  // verible splits system calls inside properties, so this block keeps its own layout
  // verilog_format: off

  // requests come in phase 1 only, so one update starts per slot and ends before the next
  a_request_phase :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      trig_req_i.valid |-> boundary);

  a_one_update :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      request_q.valid |=> !request_q.valid ##1 !request_q.valid ##1 !request_q.valid);

  a_update_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      update_q.valid |-> $past(request_q.valid));

  // the frozen bank is written only by the last update of its active period
  a_update_bank :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      update_write |-> update_q.bank == $past(active_q, 2));

  a_frozen_write_late :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      assert_bank_written[!active_q] |-> $past(swap, 2));

  a_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      swap |=> assert_banks[active_q] == '0 && marks_q[active_q] == '0);

  // pointer and sequence number
  a_pointer_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !swap |=> $stable(active_q));

  a_pointer_flips :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      swap |=> active_q != $past(active_q));

  a_seq_step :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      1'b1 |=> seq_q == $past(seq_q) + HistSeqWidth'($past(swap)));

  // marks
  a_marked_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      (assert_word_written & marks_q) == '0);

  a_marks_at_update :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !swap && !update_mark |=> $stable(marks_q));

  // verilog_format: on
`endif

endmodule
