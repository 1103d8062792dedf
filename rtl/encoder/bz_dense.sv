module bz_dense
  import bz_pkg::*;
(
    input  logic                                                     clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic          [                    2:0]                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [     ConvRowOutputs-1:0][   ActWidth-1:0] in_i,
    input  logic          [$clog2(ConvOutSize)-1:0]                  in_row_i,
    input  logic                                                     in_valid_i,
    input  logic                                                     in_suspect_i,
    // only dense_shift and the shape are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t                                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_param_wr_t                                             param_wr_i,
    output bz_param_hit_t                                            param_hit_o,
    output logic          [         NumLatents-1:0][LatentWidth-1:0] latents_o,
    output logic                                                     latents_valid_o,
    output logic                                                     latents_suspect_o,
    output bz_events_t                                               events_o
);

  localparam int unsigned RowWidth = $clog2(ConvOutSize);
  localparam int unsigned LatentIndexWidth = $clog2(NumLatents);
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(ConvOutSize - 1);

  // one slice per latent, each with its own weights, select copies and control
  logic [NumLatents-1:0][LatentWidth-1:0] latents;
  logic [NumLatents-1:0] latent_valid;
  logic [NumLatents-1:0] latent_suspect;
  bz_param_hit_t [NumLatents-1:0] latent_hits;
  bz_events_t [NumLatents-1:0] latent_events;

  for (genvar k = 0; k < NumLatents; k++) begin : g_latent
    bz_dense_latent #(
        .Latent(k)
    ) u_latent (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .in_i            (in_i),
        .in_row_i        (in_row_i),
        .in_valid_i      (in_valid_i),
        .in_suspect_i    (in_suspect_i),
        .dense_shift_i   (cfg_i.dense_shift),
        .shape_i         (cfg_i.shape),
        .param_wr_i      (param_wr_i),
        .param_hit_o     (latent_hits[k]),
        .latent_o        (latents[k]),
        .latent_valid_o  (latent_valid[k]),
        .latent_suspect_o(latent_suspect[k]),
        .events_o        (latent_events[k])
    );
  end

  assign latents_o = latents;
  assign latents_valid_o = latent_valid[0];
  assign latents_suspect_o = |latent_suspect;

  // parity reports, lowest latent first
  logic [NumLatents-1:0] hit_valid;
  logic [LatentIndexWidth-1:0] hit_latent;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      hit_valid[k] = latent_hits[k].valid;
    end
    hit_latent  = LatentIndexWidth'(first_set_index(FirstSetWidth'(hit_valid)));
    param_hit_o = latent_hits[hit_latent];
  end

  // events
  always_comb begin
    events_o = '0;
    for (int k = 0; k < NumLatents; k++) begin
      events_o.parity_hit   = events_o.parity_hit || latent_events[k].parity_hit;
      events_o.tmr_mismatch = events_o.tmr_mismatch || latent_events[k].tmr_mismatch;
    end
  end

`ifndef SYNTHESIS
  // rows of a slot arrive in order on consecutive cycles
  a_row_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      in_valid_i && in_row_i != '0 |-> $past(
      in_valid_i
  ) && $past(
      in_row_i
  ) == in_row_i - 1'b1);

  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      in_valid_i && in_row_i == LastRow |-> ##5 latents_valid_o);

  a_slices_agree :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latent_valid == '0 || latent_valid == '1);

  a_one_per_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latents_valid_o |=> !latents_valid_o ##1 !latents_valid_o ##1 !latents_valid_o);

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |->
      param_hit_o.addr >= ParamAddrWidth'(ParamDenseWeightBase) &&
      param_hit_o.addr < ParamAddrWidth'(ParamDenseBiasBase + NumLatents));

  // Latents from LATENTS on are 0. The slices' shape copies follow the register file one
  // cycle late and the output register loads a cycle before the valid.
  logic [NumLatents-1:0] latent_nonzero;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      latent_nonzero[k] = latents_o[k] != '0;
    end
  end

  // verilog_format: off
  a_unused_latents_zero :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   latents_valid_o && !latents_suspect_o
                   |-> (latent_nonzero >> (32'($past(cfg_i.shape.latents, 2)) + 1)) == '0);

  a_unused_latents_silent :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   param_hit_o.valid |-> 32'(hit_latent) <= 32'($past(cfg_i.shape.latents, 2)));
  // verilog_format: on
`endif

endmodule
