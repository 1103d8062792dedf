module bz_top
  import bz_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   fe_valid_i,
    input  logic                   fe_first_i,
    input  logic [FeDataWidth-1:0] fe_data_i,
    input  logic                   fc_valid_i,
    input  logic [    FcWidth-1:0] fc_data_i,
    output logic                   cal_pulse_o,
    input  logic                   scl_i,
    input  logic                   sda_i,
    output logic                   sda_oe_o,
    input  logic [            2:0] i2c_addr_i,
    output logic                   trig_valid_o,
    output logic                   trig_first_o,
    output logic [  TrigWidth-1:0] trig_data_o,
    output logic                   ro_valid_o,
    input  logic                   ro_ready_i,
    output logic                   ro_first_o,
    output logic                   ro_last_o,
    output logic [    RoWidth-1:0] ro_data_o
);

  logic [2:0] rst_n;
  logic [2:0] rst_store_n;
  logic [NumScopes-1:0][2:0] recover_n;
  logic [2:0] grid_rst_n;
  logic [2:0] store_rst_n;
  logic [2:0] dec_store_rst_n;
  logic [2:0] readout_rst_n;
  logic [2:0] buffer_read_rst_n;
  logic [2:0] i2c_rst_n;

  bz_cfg_t cfg;
  bz_slot_t slot;
  bz_cmd_t cmd;
  bz_param_wr_t param_wr;
  bz_param_hit_t param_hit;
  bz_lb_wr_t lb_wr;
  bz_lb_meta_wr_t lb_meta_wr;
  bz_lb_rd_req_t rd_req;
  bz_lb_rd_rsp_t rd_rsp;
  bz_trig_req_t trig_req;
  bz_reg_req_t reg_req;
  bz_reg_rsp_t reg_rsp;
  bz_ws_req_t ws_req;
  bz_ws_rsp_t ws_rsp;
  bz_ws_status_t ws_status;
  bz_param_wr_t dec_param_wr;
  bz_param_hit_t dec_param_hit;
  bz_ws_req_t dec_ws_req;
  bz_ws_rsp_t dec_ws_rsp;
  bz_ws_status_t dec_ws_status;
  bz_dec_latents_t dec_latents;
  bz_dec_act_t dec_act;
  bz_dec_rsp_t dec_rsp;
  bz_hist_score_t hist_score;
  bz_hist_req_t hist_req;
  bz_hist_rsp_t hist_rsp;
  bz_verdict_t verdict;
  bz_wd_status_t wd_status;
  logic throttle;
  logic held;
  logic training;
  logic [CrossingWidth-1:0] snap_crossing;
  logic [PeriodWidth-1:0] snap_period;
  logic [NumCounters-1:0][CounterWidth-1:0] counters;
  logic [NumSticky-1:0] sticky;
  logic [NumSticky-1:0] sticky_clear;
  logic clear_counters;

  bz_events_t timing_events;
  bz_events_t encoder_events;
  bz_events_t framer_events;
  bz_events_t store_events;
  bz_events_t decoder_events;
  // a store sets only its golden, parity and mismatch fields
  /* verilator lint_off UNUSEDSIGNAL */
  bz_events_t dec_store_raw_events;
  /* verilator lint_on UNUSEDSIGNAL */
  bz_events_t dec_store_events;
  bz_events_t buffer_events;
  bz_events_t readout_events;
  bz_events_t i2c_events;
  bz_events_t regfile_events;
  bz_events_t seu_events;
  bz_events_t hist_events;
  bz_events_t watchdog_events;
  bz_events_t events;

  // resets: the weight store's also asserts on an edge, see the design notes; the stores
  // also see the hard reset, which drops a request copied while it clears slow control
  bz_rst_sync #(
      .SyncAssert(1'b0)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  bz_rst_sync #(
      .SyncAssert(1'b1)
  ) u_rst_sync_store (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_store_n)
  );

  // recovery resets, copy k of each scope from copy k of the watchdog's request
  assign grid_rst_n = rst_n & recover_n[ScopeGrid];
  assign store_rst_n = rst_store_n & recover_n[ScopeStore];
  assign dec_store_rst_n = rst_store_n & recover_n[ScopeDecStore];
  assign readout_rst_n = rst_n & recover_n[ScopeReadout];
  assign buffer_read_rst_n = rst_n & recover_n[ScopeGrid] & recover_n[ScopeReadout];
  assign i2c_rst_n = rst_n & recover_n[ScopeI2c];

  // slot grid and fast commands
  bz_timing u_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .grid_rst_ni    (grid_rst_n),
      .fe_valid_i     (fe_valid_i),
      .fe_first_i     (fe_first_i),
      .fc_valid_i     (fc_valid_i),
      .fc_data_i      (fc_data_i),
      .cfg_i          (cfg),
      .slot_o         (slot),
      .cmd_o          (cmd),
      .cal_pulse_o    (cal_pulse_o),
      .snap_crossing_o(snap_crossing),
      .snap_period_o  (snap_period),
      .events_o       (timing_events)
  );

  // encoder datapath
  bz_encoder u_encoder (
      .clk_i        (clk_i),
      .rst_ni       (grid_rst_n),
      .fe_valid_i   (fe_valid_i),
      .fe_first_i   (fe_first_i),
      .fe_data_i    (fe_data_i),
      .slot_i       (slot),
      .cfg_i        (cfg),
      .wd_i         (wd_status),
      .param_wr_i   (param_wr),
      .param_hit_o  (param_hit),
      .lb_wr_o      (lb_wr),
      .lb_meta_wr_o (lb_meta_wr),
      .trig_req_o   (trig_req),
      .verdict_o    (verdict),
      .dec_latents_o(dec_latents),
      .dec_act_o    (dec_act),
      .dec_rsp_i    (dec_rsp),
      .hist_score_o (hist_score),
      .events_o     (encoder_events)
  );

  // decoder beside the scorer
  bz_decoder u_decoder (
      .clk_i      (clk_i),
      .rst_ni     (grid_rst_n),
      .cfg_i      (cfg),
      .latents_i  (dec_latents),
      .act_i      (dec_act),
      .param_wr_i (dec_param_wr),
      .param_hit_o(dec_param_hit),
      .rsp_o      (dec_rsp),
      .events_o   (decoder_events)
  );

  bz_trig_framer u_framer (
      .clk_i       (clk_i),
      .rst_ni      (grid_rst_n),
      .cmd_i       (cmd),
      .cfg_i       (cfg),
      .train_i     (wd_status.train),
      .trig_req_i  (trig_req),
      .throttle_i  (throttle),
      .trig_valid_o(trig_valid_o),
      .trig_first_o(trig_first_o),
      .trig_data_o (trig_data_o),
      .training_o  (training),
      .events_o    (framer_events)
  );

  // parameter stores, the decoder's sweeping only while the decoder is enabled
  bz_weight_store #(
      .EnableReset(1'b1)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (store_rst_n),
      .hard_rst_ni(rst_n),
      .cfg_i      (cfg),
      .enable_i   (1'b1),
      .ws_req_i   (ws_req),
      .ws_rsp_o   (ws_rsp),
      .status_o   (ws_status),
      .param_hit_i(param_hit),
      .param_wr_o (param_wr),
      .events_o   (store_events)
  );

  bz_weight_store #(
      .Map   (DecoderMap),
      .Budget(DecScrubBudget)
  ) u_dec_store (
      .clk_i      (clk_i),
      .rst_ni     (dec_store_rst_n),
      .hard_rst_ni(rst_n),
      .cfg_i      (cfg),
      .enable_i   (decoder_enabled(cfg)),
      .ws_req_i   (dec_ws_req),
      .ws_rsp_o   (dec_ws_rsp),
      .status_o   (dec_ws_status),
      .param_hit_i(dec_param_hit),
      .param_wr_o (dec_param_wr),
      .events_o   (dec_store_raw_events)
  );

  // the decoder store's golden and parity events have counters of their own
  always_comb begin
    dec_store_events = '0;
    dec_store_events.dec_golden_corrected = dec_store_raw_events.golden_corrected;
    dec_store_events.dec_golden_uncorrectable = dec_store_raw_events.golden_uncorrectable;
    dec_store_events.dec_parity_hit = dec_store_raw_events.parity_hit;
    dec_store_events.tmr_mismatch = dec_store_raw_events.tmr_mismatch;
  end

  // latency buffer and readout
  bz_latency_buffer u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .grid_rst_ni (grid_rst_n),
      .read_rst_ni (buffer_read_rst_n),
      .slot_i      (slot),
      .lb_wr_i     (lb_wr),
      .lb_meta_wr_i(lb_meta_wr),
      .rd_req_i    (rd_req),
      .rd_rsp_o    (rd_rsp),
      .events_o    (buffer_events)
  );

  bz_readout u_readout (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .readout_rst_ni(readout_rst_n),
      .slot_i        (slot),
      .cmd_i         (cmd),
      .cfg_i         (cfg),
      .rd_req_o      (rd_req),
      .rd_rsp_i      (rd_rsp),
      .throttle_o    (throttle),
      .held_o        (held),
      .ro_valid_o    (ro_valid_o),
      .ro_ready_i    (ro_ready_i),
      .ro_first_o    (ro_first_o),
      .ro_last_o     (ro_last_o),
      .ro_data_o     (ro_data_o),
      .events_o      (readout_events)
  );

  // slow control
  bz_i2c_target u_i2c (
      .clk_i     (clk_i),
      .rst_ni    (i2c_rst_n),
      .scl_i     (scl_i),
      .sda_i     (sda_i),
      .i2c_addr_i(i2c_addr_i),
      .sda_oe_o  (sda_oe_o),
      .reg_req_o (reg_req),
      .reg_rsp_i (reg_rsp),
      .events_o  (i2c_events)
  );

  bz_regfile u_regfile (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp),
      .cfg_o           (cfg),
      .ws_req_o        (ws_req),
      .ws_rsp_i        (ws_rsp),
      .ws_status_i     (ws_status),
      .dec_ws_req_o    (dec_ws_req),
      .dec_ws_rsp_i    (dec_ws_rsp),
      .dec_ws_status_i (dec_ws_status),
      .locked_i        (slot.locked),
      .throttle_i      (throttle),
      .training_i      (training),
      .snap_crossing_i (snap_crossing),
      .snap_period_i   (snap_period),
      .counters_i      (counters),
      .sticky_i        (sticky),
      .clear_counters_o(clear_counters),
      .sticky_clear_o  (sticky_clear),
      .hist_req_o      (hist_req),
      .hist_rsp_i      (hist_rsp),
      .wd_status_i     (wd_status),
      .events_o        (regfile_events)
  );

  // score histogram beside the trigger path
  bz_score_hist u_hist (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .slot_i    (slot),
      .cmd_i     (cmd),
      .cfg_i     (cfg),
      .score_i   (hist_score),
      .dec_rsp_i (dec_rsp),
      .trig_req_i(trig_req),
      .hist_req_i(hist_req),
      .hist_rsp_o(hist_rsp),
      .events_o  (hist_events)
  );

  // watchdog, reset only by the hard reset
  bz_watchdog u_watchdog (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .fe_valid_i    (fe_valid_i),
      .fe_first_i    (fe_first_i),
      .slot_i        (slot),
      .cmd_i         (cmd),
      .trig_first_i  (trig_first_o),
      .trig_req_i    (trig_req),
      .verdict_i     (verdict),
      .store_status_i({dec_ws_status, ws_status}),
      .held_i        (held),
      .ro_valid_i    (ro_valid_o),
      .sda_oe_i      (sda_oe_o),
      .recover_no    (recover_n),
      .status_o      (wd_status),
      .events_o      (watchdog_events)
  );

  // event counters and flags
  assign events = timing_events | encoder_events | decoder_events | framer_events |
                  store_events | dec_store_events | buffer_events | readout_events | i2c_events |
                  regfile_events | seu_events | hist_events | watchdog_events;

  bz_seu_mgr u_seu (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .events_i        (events),
      .clear_counters_i(clear_counters),
      .sticky_clear_i  (sticky_clear),
      .counters_o      (counters),
      .sticky_o        (sticky),
      .events_o        (seu_events)
  );

`ifndef SYNTHESIS

  // slot grid rebuilt from the ports on the grid's voted reset, records on the readout's
  localparam int unsigned CheckTriggerLatency = 32;
  localparam int unsigned CheckCountWidth = 5;
  localparam int unsigned CheckDecoderCycles = 15;

  logic                           check_grid_rst_n;
  logic                           check_readout_rst_n;
  logic                           check_locked;
  logic [         PhaseWidth-1:0] check_phase;
  logic                           check_word3;
  logic [CheckTriggerLatency-1:0] check_word3_history;
  logic                           ro_transfer;
  logic                           check_in_record;
  logic [    CheckCountWidth-1:0] check_words;
  logic [    CheckCountWidth-1:0] check_length;
  logic [    CheckCountWidth-1:0] check_header_length;

  bz_rst_vote u_check_grid_vote (
      .rst_ni(grid_rst_n),
      .rst_no(check_grid_rst_n)
  );

  bz_rst_vote u_check_readout_vote (
      .rst_ni(readout_rst_n),
      .rst_no(check_readout_rst_n)
  );

  always_ff @(posedge clk_i or negedge check_grid_rst_n) begin
    if (!check_grid_rst_n) begin
      check_locked <= 1'b0;
      check_phase  <= '0;
    end else if (check_locked || (fe_valid_i && fe_first_i)) begin
      check_locked <= 1'b1;
      check_phase  <= check_phase + 1'b1;
    end
  end

  assign check_word3 = check_locked && check_phase == PhaseWidth'(3);

  always_ff @(posedge clk_i or negedge check_grid_rst_n) begin
    if (!check_grid_rst_n) begin
      check_word3_history <= '0;
    end else begin
      check_word3_history <= {check_word3_history[CheckTriggerLatency-2:0], check_word3};
    end
  end

  // records as the receiver sees them, restarted by a readout recovery that cuts one
  assign ro_transfer = ro_valid_o && ro_ready_i;
  assign check_header_length = (ro_data_o[31:28] == RecData) ? CheckCountWidth'(RecordWords) :
      CheckCountWidth'(ShortRecordWords);

  always_ff @(posedge clk_i or negedge check_readout_rst_n) begin
    if (!check_readout_rst_n) begin
      check_in_record <= 1'b0;
      check_words     <= '0;
      check_length    <= '0;
    end else if (ro_transfer) begin
      check_in_record <= !ro_last_o;
      if (ro_first_o) begin
        check_words  <= CheckCountWidth'(1);
        check_length <= check_header_length;
      end else begin
        check_words <= check_words + 1'b1;
      end
    end
  end

  // verible splits system calls inside properties, so this block keeps its own layout
  // verilog_format: off

  // trigger link
  a_trig_word0_latency :
  assert property (@(posedge clk_i) disable iff (!check_grid_rst_n)
      check_word3 |-> ##CheckTriggerLatency (trig_valid_o && trig_first_o));

  a_trig_word0_only_after_word3 :
  assert property (@(posedge clk_i) disable iff (!check_grid_rst_n)
      trig_first_o |-> check_word3_history[CheckTriggerLatency-1]);

  a_trig_first_valid :
  assert property (@(posedge clk_i) disable iff (!check_grid_rst_n)
      trig_first_o |-> trig_valid_o);

  a_trig_valid_starts_word0 :
  assert property (@(posedge clk_i) disable iff (!check_grid_rst_n)
      $rose(trig_valid_o) |-> trig_first_o);

  a_trig_valid_held :
  assert property (@(posedge clk_i) disable iff (!check_grid_rst_n)
      trig_valid_o |=> trig_valid_o);

  // the decoder answers every slot in cycle 28, enabled or not, so the encoder never sees a
  // missing response
  a_decoder_answers :
  assert property (@(posedge clk_i) disable iff (!check_grid_rst_n)
      dec_latents.valid |-> ##CheckDecoderCycles dec_rsp.valid);

  // readout handshake
  a_ro_valid_known :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      !$isunknown(ro_valid_o));

  a_ro_framing_known :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      ro_valid_o |-> !$isunknown({ro_first_o, ro_last_o}));

  a_ro_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      ro_valid_o && !ro_ready_i |=> ro_valid_o && $stable(ro_first_o) && $stable(ro_last_o) &&
      $stable(ro_data_o));

  // record framing
  a_ro_first_outside_record :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      ro_transfer && ro_first_o |-> !check_in_record);

  a_ro_header_opens_record :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      ro_transfer && !check_in_record |-> ro_first_o && !ro_last_o);

  a_ro_header_type :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      ro_transfer && ro_first_o |->
      ro_data_o[31:28] == RecData || ro_data_o[31:28] == RecNoData ||
      ro_data_o[31:28] == RecEmpty);

  a_ro_last_ends_record :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      ro_transfer && check_in_record && ro_last_o |-> check_words + 1'b1 == check_length);

  a_ro_record_not_longer :
  assert property (@(posedge clk_i) disable iff (!check_readout_rst_n)
      ro_transfer && check_in_record && !ro_last_o |-> check_words + 1'b1 < check_length);

  // a recovery resets the units of its scope and no other, compared copy by copy
  a_hard_reset_units :
  assert property (@(posedge clk_i)
      u_regfile.rst_ni == rst_n && u_seu.rst_ni == rst_n && u_hist.rst_ni == rst_n &&
      u_watchdog.rst_ni == rst_n && u_timing.rst_ni == rst_n && u_buffer.rst_ni == rst_n &&
      u_readout.rst_ni == rst_n && u_store.hard_rst_ni == rst_n &&
      u_dec_store.hard_rst_ni == rst_n);

  a_grid_scope :
  assert property (@(posedge clk_i)
      u_timing.grid_rst_ni == (rst_n & recover_n[ScopeGrid]) &&
      u_encoder.rst_ni == (rst_n & recover_n[ScopeGrid]) &&
      u_decoder.rst_ni == (rst_n & recover_n[ScopeGrid]) &&
      u_framer.rst_ni == (rst_n & recover_n[ScopeGrid]) &&
      u_buffer.grid_rst_ni == (rst_n & recover_n[ScopeGrid]));

  a_store_scopes :
  assert property (@(posedge clk_i)
      u_store.rst_ni == (rst_store_n & recover_n[ScopeStore]) &&
      u_dec_store.rst_ni == (rst_store_n & recover_n[ScopeDecStore]));

  a_readout_scope :
  assert property (@(posedge clk_i)
      u_readout.readout_rst_ni == (rst_n & recover_n[ScopeReadout]) &&
      u_buffer.read_rst_ni == (rst_n & recover_n[ScopeGrid] & recover_n[ScopeReadout]));

  a_i2c_scope :
  assert property (@(posedge clk_i) u_i2c.rst_ni == (rst_n & recover_n[ScopeI2c]));

  // verilog_format: on

`endif

endmodule
