module bz_decoder
  import bz_pkg::*;
(
    input  logic                  clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            [2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // only the anomaly mode, the two decoder shifts and the shape are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t               cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_dec_latents_t       latents_i,
    input  bz_dec_act_t           act_i,
    input  bz_param_wr_t          param_wr_i,
    output bz_param_hit_t         param_hit_o,
    output bz_dec_rsp_t           rsp_o,
    output bz_events_t            events_o
);

  // latents in cycle 13, response in cycle 28
  localparam int unsigned ResponseDelay = 15;
  // activations of word q in cycle 2+q, grid step q in cycle 21+q
  localparam int unsigned ActToGrid = 19;
  localparam logic [PhaseWidth-1:0] LastStep = '1;

  logic enabled;

  assign enabled = decoder_enabled(cfg_i);

  // only the parity and mismatch fields of the units' events are set
  /* verilator lint_off UNUSEDSIGNAL */
  bz_events_t dense_events;
  bz_events_t tconv_events;
  bz_events_t error_events;
  /* verilator lint_on UNUSEDSIGNAL */

  // dense layer
  bz_dec_hidden_t hidden;
  logic hidden_suspect;
  bz_param_hit_t dense_hit;

  bz_dec_dense u_dense (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .latents_i       (latents_i),
      .shift_i         (cfg_i.dec_dense_shift),
      .shape_i         (cfg_i.shape),
      .param_wr_i      (param_wr_i),
      .param_hit_o     (dense_hit),
      .hidden_o        (hidden),
      .hidden_suspect_o(hidden_suspect),
      .events_o        (dense_events)
  );

  // transposed convolution
  bz_dec_grid_t grid;
  logic grid_suspect;
  bz_param_hit_t tconv_hit;

  bz_dec_tconv u_tconv (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hidden_i        (hidden),
      .hidden_suspect_i(hidden_suspect),
      .shift_i         (cfg_i.dec_conv_shift),
      .dec_filters_i   (cfg_i.shape.dec_filters),
      .param_wr_i      (param_wr_i),
      .param_hit_o     (tconv_hit),
      .grid_o          (grid),
      .grid_suspect_o  (grid_suspect),
      .events_o        (tconv_events)
  );

  // activations of the slot, carried to the error stage
  logic [DecRowsPerStep-1:0][GridSize-1:0][ActWidth-1:0] act_rows;
  logic [DecRowsPerStep-1:0] act_error;
  logic act_mismatch;

  bz_dec_act_delay u_act_delay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .act_i         (act_i),
      .rows_o        (act_rows),
      .error_o       (act_error),
      .tmr_mismatch_o(act_mismatch)
  );

  // reconstruction error and comparison
  bz_dec_rsp_t error_rsp;
  bz_param_hit_t error_hit;

  // the slot's err, also read by the testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ErrWidth-1:0] err_q;
  /* verilator lint_on UNUSEDSIGNAL */

  bz_dec_error u_error (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .grid_i        (grid),
      .grid_suspect_i(grid_suspect),
      .act_rows_i    (act_rows),
      .act_error_i   (act_error),
      .param_wr_i    (param_wr_i),
      .param_hit_o   (error_hit),
      .rsp_o         (error_rsp),
      .err_o         (err_q),
      .events_o      (error_events)
  );

  // no suspect verdict while disabled, err for the histogram in every state
  always_comb begin
    rsp_o = error_rsp;
    rsp_o.suspect = enabled && error_rsp.suspect;
  end

  // parity reports, one per cycle, dense first, then the convolution, then the thresholds
  bz_param_hit_t hit_d;
  bz_param_hit_t hit_q;
  logic hit_mismatch;

  always_comb begin
    if (dense_hit.valid) hit_d = dense_hit;
    else if (tconv_hit.valid) hit_d = tconv_hit;
    else hit_d = error_hit;
    if (!enabled) hit_d = '0;
  end

  bz_tmr_reg #(
      .T(bz_param_hit_t),
      .ResetValue('0)
  ) u_hit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (hit_d),
      .q_o       (hit_q),
      .mismatch_o(hit_mismatch)
  );

  // The register is gated at its output as well, so that a hit taken in the last enabled
  // cycle does not reach the store after the decoder is disabled.
  assign param_hit_o = enabled ? hit_q : '0;

  // events
  always_comb begin
    events_o = '0;
    events_o.dec_parity_hit = enabled &&
        (dense_events.parity_hit || tconv_events.parity_hit || error_events.parity_hit);
    events_o.tmr_mismatch = dense_events.tmr_mismatch || tconv_events.tmr_mismatch ||
        error_events.tmr_mismatch || act_mismatch || hit_mismatch;
  end

`ifndef SYNTHESIS
  // these checks look back over the whole decoder
  /* verilator lint_off TICKCOUNT */
  a_response_every_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latents_i.valid |-> ##ResponseDelay rsp_o.valid);

  a_no_extra_response :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) rsp_o.valid |-> $past(
      latents_i.valid, ResponseDelay
  ));

  // the rebuilt rows meet the activations of the same rows
  a_step_meets_act :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) grid.valid |-> $past(
      act_i.valid, ActToGrid
  ) && $past(
      act_i.quarter, ActToGrid
  ) == grid.step);

  a_step_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      grid.valid && grid.step != LastStep |=>
      grid.valid && grid.step == $past(
      grid.step
  ) + 1'b1);

  a_hidden_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      hidden.valid && hidden.row != LastStep |=>
      hidden.valid && hidden.row == $past(
      hidden.row
  ) + 1'b1);

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |-> param_hit_o.addr < ParamAddrWidth'(DecParamWords));

  // A report names a word that the shape reads. The shape must have been stable since the
  // word's use, which lies at most four cycles before its report leaves.
  localparam int unsigned ReportAge = 4;
  localparam int unsigned DenseWeightEnd = DecWeightBase + DenseInputs * NumLatents;

  function automatic logic shape_reads(input logic [FilterCountWidth-1:0] dec_filters,
                                       input logic [LatentCountWidth-1:0] latents,
                                       input logic [ParamAddrWidth-1:0] addr);
    int unsigned a;
    a = 32'(addr);
    if (a < DenseWeightEnd) begin
      return (a - DecWeightBase) / (NumLatents * 16) <= 32'(dec_filters) &&
          (a - DecWeightBase) % NumLatents <= 32'(latents);
    end
    if (a < DecConvWeightBase) return (a - DecBiasBase) / 16 <= 32'(dec_filters);
    if (a < DecConvBiasAddr) return (a - DecConvWeightBase) / 9 <= 32'(dec_filters);
    return a < DecParamWords;
  endfunction

  bz_shape_t shape_before;
  logic [ReportAge:0] shape_settled;

  always_ff @(posedge clk_i) begin
    shape_before  <= cfg_i.shape;
    shape_settled <= (cfg_i.shape == shape_before) ? {shape_settled[ReportAge-1:0], 1'b1} : '0;
  end

  a_hit_read_by_shape :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid && shape_settled[ReportAge] |-> shape_reads(
      cfg_i.shape.dec_filters, cfg_i.shape.latents, param_hit_o.addr
  ));

  a_err_in_response :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      rsp_o.valid |-> rsp_o.err == err_q);

  a_quiet_while_disabled :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      !enabled |-> !param_hit_o.valid && !rsp_o.suspect && !events_o.dec_parity_hit);
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
