module bz_weight_store
  import bz_pkg::*;
#(
    parameter type ws_req_t = bz_ws_req_t,
    parameter type ws_rsp_t = bz_ws_rsp_t,
    parameter type ws_status_t = bz_ws_status_t,
    parameter type param_hit_t = bz_param_hit_t,
    parameter type param_wr_t = bz_param_wr_t,
    parameter int unsigned QueueDepth = 8,
    // address map
    parameter param_map_t Map = EncoderMap,
    parameter int unsigned DataWidth = ParamDataWidth,
    parameter int unsigned Budget = ScrubBudget,
    // a store whose enable is tied high leaves reset enabled, so its sweep starts at once
    parameter logic EnableReset = 1'b0
) (
    input  logic             clk_i,
    input  logic       [2:0] rst_ni,
    input  logic       [2:0] hard_rst_ni,
    // only the run state is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             enable_i,
    input  ws_req_t          ws_req_i,
    output ws_rsp_t          ws_rsp_o,
    output ws_status_t       status_o,
    input  param_hit_t       param_hit_i,
    output param_wr_t        param_wr_o,
    output bz_events_t       events_o
);

  localparam int unsigned AddrWidth = ParamAddrWidth;
  localparam int unsigned Words = 32'(Map.words);
  localparam int unsigned CodeWidth = DataWidth + secded_check_bits(DataWidth);
  // one golden word per cycle of the scrub round
  localparam int unsigned GoldenDepth = Words + Budget;
  localparam int unsigned RamAddrWidth = $clog2(GoldenDepth);
  localparam int unsigned LastAddr = Words - 1;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CodeWidth-1:0] code_t;

  typedef struct packed {
    logic  valid;
    addr_t addr;
  } addr_slot_t;

  // the last flag sits above the fields whose bit positions the upset tests use
  typedef struct packed {
    logic  last;
    logic  valid;
    logic  scrub;
    addr_t addr;
  } wr_ctrl_t;

  typedef struct packed {
    logic run;
    logic enabled;
    logic swept;
  } enable_state_t;

  typedef struct packed {
    data_t data;
    logic  parity;
  } wr_data_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic parity;
  } golden_events_t;

  typedef enum int unsigned {
    TmrPort,
    TmrQueue,
    TmrMarks,
    TmrSweep,
    TmrBad,
    TmrResponse,
    TmrWrite,
    TmrEvents,
    TmrEnable,
    TmrCount
  } tmr_e;

  function automatic logic in_range(input addr_t addr);
    return 32'(addr) < Words;
  endfunction

  // map regions start at word 0 and rise, each within the word count and the word width
  for (genvar r = 0; r < MapRegionsMax; r++) begin : g_map_check
    if (r < Map.regions) begin : g_used
      if ((r == 0) ? (Map.region[r].base != '0) : (Map.region[r].base <= Map.region[r-1].base))
      begin : g_order
        $error("map region %0d is out of order", r);
      end
      if (32'(Map.region[r].base) >= Words || 32'(Map.region[r].width) > DataWidth) begin : g_range
        $error("map region %0d lies outside the words", r);
      end
    end
  end

  // broadcast parity over the word at its width in the map and over its address
  function automatic logic word_parity(input addr_t addr, input data_t data);
    return ^addr ^ ^(data & DataWidth'((32'd1 << map_width(Map, addr)) - 32'd1));
  endfunction

  // the voted reset also clears the port request on the clock, on purpose
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic hard_rst_n;
  logic [TmrCount-1:0] mismatch;
  logic checking;
  localparam enable_state_t EnableStateReset = '{run: 1'b0, enabled: EnableReset, swept: 1'b0};

  enable_state_t enable_d;
  enable_state_t enable_q;
  logic enabled;

  logic load_req;
  logic readback_req;
  logic readback_outside;
  logic hit_valid;

  // port and golden array
  logic grant_scrub;
  logic grant_sweep;
  logic grant_write_back;
  logic ram_req;
  logic ram_we;
  addr_t ram_addr;
  code_t ram_wdata;
  code_t ram_rdata;
  logic read_readback;
  logic read_priority;
  logic read_blocked;
  logic read_scrub;
  logic read_good;
  logic read_bad;
  logic read_single;
  logic read_double;
  addr_t read_addr;
  data_t read_word;
  logic port_busy;
  logic port_take;

  // queue, marks and sweep
  logic scrub_valid;
  addr_t scrub_addr;
  logic queue_busy;
  logic mark_set_valid;
  logic mark_set_value;
  addr_t mark_set_addr;
  logic mark_clear_valid;
  addr_t mark_clear_addr;
  logic lookup_bad;
  logic mark_error;
  addr_t sweep_addr;
  logic slow_ok;
  logic scrub_ok;

  addr_slot_t bad_log_d;
  addr_slot_t bad_log_q;
  ws_rsp_t response_d;
  ws_rsp_t response_q;
  wr_ctrl_t write_ctrl_d;
  wr_ctrl_t write_ctrl_q;
  wr_data_t write_data_d;
  wr_data_t write_data_q;
  logic write_error;
  golden_events_t events_d;
  golden_events_t events_q;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  bz_rst_vote u_hard_rst_vote (
      .rst_ni(hard_rst_ni),
      .rst_no(hard_rst_n)
  );

  // Run state, enable and swept flag. Run and enable are registered in their own
  // triplicated copy, so that neither an upset nor the asynchronous reset of the
  // configuration can start or cancel a write-back or a port operation in mid-cycle.
  assign enable_d.run = cfg_i.run;
  assign enable_d.enabled = enable_i;
  assign enable_d.swept   = enable_i && enable_q.enabled && (enable_q.swept || write_ctrl_q.last);

  bz_tmr_reg #(
      .T(enable_state_t),
      .ResetValue(EnableStateReset)
  ) u_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (enable_d),
      .q_o       (enable_q),
      .mismatch_o(mismatch[TmrEnable])
  );

  assign enabled = enable_q.enabled;

  // requests from slow control and parity reports
  assign load_req = ws_req_i.valid && ws_req_i.write && in_range(ws_req_i.addr);
  assign readback_req = ws_req_i.valid && !ws_req_i.write && in_range(ws_req_i.addr);
  assign readback_outside = ws_req_i.valid && !ws_req_i.write && !in_range(ws_req_i.addr);
  assign hit_valid = enabled && param_hit_i.valid && in_range(param_hit_i.addr);

  bz_store_port #(
      .AddrWidth(AddrWidth),
      .DataWidth(DataWidth)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rst_voted_ni      (rst_n),
      .hard_rst_ni       (hard_rst_n),
      .checking_i        (checking),
      .enable_i          (enabled),
      .run_i             (enable_q.run),
      .load_req_i        (load_req),
      .readback_req_i    (readback_req),
      .req_addr_i        (ws_req_i.addr),
      .req_data_i        (ws_req_i.data),
      .scrub_valid_i     (scrub_valid),
      .scrub_addr_i      (scrub_addr),
      .sweep_addr_i      (sweep_addr),
      .slow_ok_i         (slow_ok),
      .scrub_ok_i        (scrub_ok),
      .grant_scrub_o     (grant_scrub),
      .grant_sweep_o     (grant_sweep),
      .grant_write_back_o(grant_write_back),
      .ram_req_o         (ram_req),
      .ram_we_o          (ram_we),
      .ram_addr_o        (ram_addr),
      .ram_wdata_o       (ram_wdata),
      .ram_rdata_i       (ram_rdata),
      .read_readback_o   (read_readback),
      .read_priority_o   (read_priority),
      .read_blocked_o    (read_blocked),
      .read_scrub_o      (read_scrub),
      .read_good_o       (read_good),
      .read_bad_o        (read_bad),
      .read_single_o     (read_single),
      .read_double_o     (read_double),
      .read_addr_o       (read_addr),
      .read_word_o       (read_word),
      .busy_o            (port_busy),
      .take_o            (port_take),
      .mismatch_o        (mismatch[TmrPort])
  );

  bz_ram_1p #(
      .Words(GoldenDepth),
      .Width(CodeWidth)
  ) u_golden (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (RamAddrWidth'(ram_addr)),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  bz_store_queue #(
      .QueueDepth(QueueDepth),
      .AddrWidth (AddrWidth)
  ) u_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .checking_i        (checking),
      .enable_i          (enabled),
      .load_req_i        (load_req && enabled),
      .load_addr_i       (ws_req_i.addr),
      .hit_valid_i       (hit_valid),
      .hit_addr_i        (param_hit_i.addr),
      .mark_set_valid_i  (mark_set_valid),
      .mark_set_value_i  (mark_set_value),
      .mark_set_addr_i   (mark_set_addr),
      .mark_clear_valid_i(mark_clear_valid),
      .mark_clear_addr_i (mark_clear_addr),
      .lookup_bad_i      (lookup_bad),
      .grant_scrub_i     (grant_scrub),
      .scrub_valid_o     (scrub_valid),
      .scrub_addr_o      (scrub_addr),
      .busy_o            (queue_busy),
      .mismatch_o        (mismatch[TmrQueue])
  );

  // a good read clears its word's mark and a bad one sets it, a load clears it
  bz_store_marks #(
      .Words    (Words),
      .AddrWidth(AddrWidth)
  ) u_marks (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_voted_ni  (rst_n),
      .checking_i    (checking),
      .set_valid_i   (read_good || read_bad),
      .set_value_i   (read_bad),
      .set_addr_i    (read_addr),
      .clear_valid_i (load_req),
      .clear_addr_i  (ws_req_i.addr),
      .lookup_valid_i(hit_valid),
      .lookup_addr_i (param_hit_i.addr),
      .set_valid_o   (mark_set_valid),
      .set_value_o   (mark_set_value),
      .set_addr_o    (mark_set_addr),
      .clear_valid_o (mark_clear_valid),
      .clear_addr_o  (mark_clear_addr),
      .lookup_bad_o  (lookup_bad),
      .error_o       (mark_error),
      .mismatch_o    (mismatch[TmrMarks])
  );

  bz_store_sweep #(
      .Words    (Words),
      .Budget   (Budget),
      .AddrWidth(AddrWidth)
  ) u_sweep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rst_voted_ni (rst_n),
      .checking_i   (checking),
      .enable_i     (enabled),
      .grant_sweep_i(grant_sweep),
      .sweep_o      (sweep_addr),
      .slow_ok_o    (slow_ok),
      .scrub_ok_o   (scrub_ok),
      .mismatch_o   (mismatch[TmrSweep])
  );

  // bad address log
  assign bad_log_d = read_bad ? '{valid: 1'b1, addr: read_addr} : bad_log_q;

  bz_tmr_reg #(
      .T(addr_slot_t),
      .ResetValue('0)
  ) u_bad_log (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (bad_log_d),
      .q_o       (bad_log_q),
      .mismatch_o(mismatch[TmrBad])
  );

  // readback response, an address past the map reads as zero without an array access
  always_comb begin
    response_d = '0;
    if (read_readback) begin
      response_d.valid = 1'b1;
      response_d.uncorrectable = read_double || read_blocked;
      response_d.data = read_word;
    end else if (readback_outside) begin
      response_d.valid = 1'b1;
    end
  end

  bz_tmr_reg #(
      .T(ws_rsp_t),
      .ResetValue('0)
  ) u_response (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (response_d),
      .q_o       (response_q),
      .mismatch_o(mismatch[TmrResponse])
  );

  // working copy write
  assign write_ctrl_d.valid  = read_good;
  assign write_ctrl_d.scrub  = read_good && read_priority;
  // an uncorrectable last word ends the pass too, it is logged and left as it is
  assign write_ctrl_d.last   = read_scrub && !read_priority && 32'(read_addr) == LastAddr;
  assign write_ctrl_d.addr   = read_addr;
  assign write_data_d.data   = read_word;
  assign write_data_d.parity = word_parity(read_addr, read_word);

  bz_tmr_reg #(
      .T(wr_ctrl_t),
      .ResetValue('0)
  ) u_write_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (write_ctrl_d),
      .q_o       (write_ctrl_q),
      .mismatch_o(mismatch[TmrWrite])
  );

  bz_par_reg #(
      .Width($bits(wr_data_t))
  ) u_write_data (
      .clk_i  (clk_i),
      .en_i   (read_good),
      .d_i    (write_data_d),
      .q_o    (write_data_q),
      .error_o(write_error)
  );

  // A write whose data register failed parity still goes out. The word then fails its
  // own parity in the bank and is scrubbed at first use, where a dropped write would
  // leave the old word in use with good parity.
  always_comb begin
    param_wr_o = '0;
    param_wr_o.valid = write_ctrl_q.valid;
    param_wr_o.addr = write_ctrl_q.addr;
    param_wr_o.data = write_data_q.data;
    param_wr_o.parity = write_data_q.parity;
  end

  // events, none while disabled
  assign events_d.corrected = read_scrub && read_single;
  assign events_d.uncorrectable = read_bad;
  assign events_d.parity = enabled && (mark_error || (write_ctrl_q.valid && write_error));

  bz_tmr_reg #(
      .T(golden_events_t),
      .ResetValue('0)
  ) u_events (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (events_d),
      .q_o       (events_q),
      .mismatch_o(mismatch[TmrEvents])
  );

  always_comb begin
    events_o = '0;
    events_o.golden_corrected = events_q.corrected;
    events_o.golden_uncorrectable = events_q.uncorrectable;
    events_o.parity_hit = events_q.parity;
    events_o.tmr_mismatch = |mismatch;
  end

  // outputs
  assign ws_rsp_o = response_q;

  // A request is taken when the port is granted to it, or at once for a readback past the
  // map. A round ends with the decoded sweep read of the last word, which a reset puts a
  // full pass away.
  always_comb begin
    status_o = '0;
    status_o.idle = !(port_busy || queue_busy || write_ctrl_q.scrub);
    status_o.swept = enable_q.swept;
    status_o.bad_valid = bad_log_q.valid;
    status_o.bad_addr = bad_log_q.addr;
    status_o.ready = rst_n && (port_take || readback_outside);
    status_o.round = write_ctrl_q.last;
  end

`ifndef SYNTHESIS
  // The reset of this unit asserts on a clock edge, so after power-up the first edges
  // run on random state before any reset. Checking starts once a reset has been seen,
  // here for every submodule.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  // Cycles of the round taken from the sweep, counted again from the grants. It does
  // not use the sweep's budget flags, so a fault in them is caught here.
  localparam int unsigned TakenWidth = $clog2(Budget + 2);

  logic [TakenWidth-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (!enabled || (grant_sweep && sweep_addr == '0)) begin
      taken_q <= '0;
    end else if (!grant_sweep && 32'(taken_q) <= Budget) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  a_round_budget :
  assert property (@(posedge clk_i) disable iff (!checking)
                   (enabled && !grant_sweep) |-> 32'(taken_q) < Budget);

  a_scrub_share :
  assert property (@(posedge clk_i) disable iff (!checking)
                   (grant_scrub || grant_write_back) |-> 32'(taken_q) < Budget - ScrubReserve);

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!checking)
                   param_wr_o.valid |-> in_range(param_wr_o.addr));

  a_response_single :
  assert property (@(posedge clk_i) disable iff (!checking) !(readback_outside && read_readback));

  a_disabled_quiet :
  assert property (@(posedge clk_i) disable iff (!checking)
                   !enabled |=> !(events_q.corrected || events_q.uncorrectable ||
                                  events_q.parity || enable_q.swept));

  a_disabled_log :
  assert property (@(posedge clk_i) disable iff (!checking) !enabled |=> $stable(bad_log_q));

  // nothing is taken in reset, and a readback taken is answered four cycles later
  a_ready_in_reset :
  assert property (@(posedge clk_i) disable iff (!reset_seen) !rst_n |-> !status_o.ready);

  a_readback_answered :
  assert property (@(posedge clk_i) disable iff (!checking)
                   status_o.ready && ws_req_i.valid && !ws_req_i.write && in_range(ws_req_i.addr)
                   |-> ##4 ws_rsp_o.valid);

  // one round pulse per pass, four cycles after the sweep read of the last word was granted
  localparam int unsigned PassWidth = $clog2(Words + 1);

  logic [PassWidth-1:0] since_round_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      since_round_q <= '0;
    end else if (!enabled || status_o.round) begin
      since_round_q <= '0;
    end else if (32'(since_round_q) < Words) begin
      since_round_q <= since_round_q + 1'b1;
    end
  end

  a_round_from_last_word :
  assert property (@(posedge clk_i) disable iff (!checking)
                   status_o.round |-> $past(grant_sweep && 32'(sweep_addr) == LastAddr, 4));

  a_round_once_per_pass :
  assert property (@(posedge clk_i) disable iff (!checking)
                   status_o.round |-> 32'(since_round_q) >= Words - 1);
`else
  assign checking = 1'b0;
`endif

endmodule
