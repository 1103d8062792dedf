module bz_dec_dense
  import bz_pkg::*;
(
    input  logic                             clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            [           2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  bz_dec_latents_t                  latents_i,
    input  logic            [ShiftWidth-1:0] shift_i,
    input  bz_shape_t                        shape_i,
    input  bz_param_wr_t                     param_wr_i,
    output bz_param_hit_t                    param_hit_o,
    output bz_dec_hidden_t                   hidden_o,
    output logic                             hidden_suspect_o,
    output bz_events_t                       events_o
);

  localparam int unsigned RowWidth = $clog2(ConvOutSize);
  localparam int unsigned FilterWidth = $clog2(NumFilters);
  localparam int unsigned WeightWords = DenseInputs * NumLatents;
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(ConvOutSize - 1);

  // one group per filter, each with its own weights, latents, select copies and control
  logic [NumFilters-1:0][ConvOutSize-1:0][DecHiddenWidth-1:0] values;
  logic [NumFilters-1:0][RowWidth-1:0] rows;
  logic [NumFilters-1:0] valid;
  logic [NumFilters-1:0] suspect;
  logic [NumFilters-1:0] used;
  bz_param_hit_t [NumFilters-1:0] group_hits;
  bz_events_t [NumFilters-1:0] group_events;

  for (genvar f = 0; f < NumFilters; f++) begin : g_group
    bz_dec_dense_group #(
        .Filter(f)
    ) u_group (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .latents_i       (latents_i),
        .shift_i         (shift_i),
        .shape_i         (shape_i),
        .param_wr_i      (param_wr_i),
        .param_hit_o     (group_hits[f]),
        .hidden_o        (values[f]),
        .hidden_row_o    (rows[f]),
        .hidden_valid_o  (valid[f]),
        .hidden_suspect_o(suspect[f]),
        .used_o          (used[f]),
        .events_o        (group_events[f])
    );
  end

  // Groups past the shape are forced to 0 behind their last register and report nothing,
  // so no flop or word of such a group reaches the result or a flag. Group 0 is always in
  // use and carries the row.
  always_comb begin
    for (int f = 0; f < NumFilters; f++) begin
      hidden_o.values[f*ConvOutSize+:ConvOutSize] = used[f] ? values[f] : '0;
    end
  end

  assign hidden_o.valid = valid[0];
  assign hidden_o.row = rows[0];
  assign hidden_suspect_o = |(suspect & used);

  // parity reports, lowest group first
  logic [ NumFilters-1:0] hit_valid;
  logic [FilterWidth-1:0] hit_group;

  always_comb begin
    for (int f = 0; f < NumFilters; f++) begin
      hit_valid[f] = group_hits[f].valid && used[f];
    end
    hit_group = FilterWidth'(first_set_index(FirstSetWidth'(hit_valid)));
    param_hit_o = group_hits[hit_group];
    param_hit_o.valid = |hit_valid;
  end

  // events
  always_comb begin
    events_o = '0;
    for (int f = 0; f < NumFilters; f++) begin
      events_o.parity_hit   = events_o.parity_hit || (group_events[f].parity_hit && used[f]);
      events_o.tmr_mismatch = events_o.tmr_mismatch || group_events[f].tmr_mismatch;
    end
  end

`ifndef SYNTHESIS
  // latents come at most once per slot
  a_one_per_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latents_i.valid |=> !latents_i.valid ##1 !latents_i.valid ##1 !latents_i.valid);

  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latents_i.valid |-> ##5 hidden_o.valid && hidden_o.row == '0);

  // rows leave in order on consecutive cycles
  a_row_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      hidden_o.valid && hidden_o.row != '0 |-> $past(
      hidden_o.valid
  ) && $past(
      hidden_o.row
  ) == hidden_o.row - 1'b1);

  a_rows_complete :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      hidden_o.valid && hidden_o.row != LastRow |=> hidden_o.valid);

  a_groups_agree :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      (valid == '0 || valid == '1) && (!valid[0] || rows == {NumFilters{rows[0]}}));

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |->
      param_hit_o.addr - ParamAddrWidth'(DecWeightBase) < ParamAddrWidth'(WeightWords) ||
      param_hit_o.addr - ParamAddrWidth'(DecBiasBase) < ParamAddrWidth'(DenseInputs));

  // groups past the shape give 0 and stay quiet
  logic [NumFilters-1:0] in_use_before;

  always_ff @(posedge clk_i) begin
    in_use_before <= NumFilters'((32'd2 << shape_i.dec_filters) - 32'd1);
  end

  a_group0_used :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) used[0]);

  a_used_contiguous :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) ((used + 1'b1) & used) == '0);

  for (genvar f = 0; f < NumFilters; f++) begin : g_unused_check
    a_unused_zero :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $past(
        rst_ni
    ) == 3'b111 && !in_use_before[f] |-> hidden_o.values[f*ConvOutSize+:ConvOutSize] == '0);

    a_unused_used_by_shape :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $past(
        rst_ni
    ) == 3'b111 |-> used[f] == in_use_before[f]);
  end

  // a report names a word of a group in use, and a weight of a latent in use
  a_hit_used_group :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |-> used[(param_hit_o.addr < ParamAddrWidth'(DecBiasBase)) ?
      FilterWidth'(param_hit_o.addr / ParamAddrWidth'(NumLatents * 16)) :
      FilterWidth'((param_hit_o.addr - ParamAddrWidth'(DecBiasBase)) / ParamAddrWidth'(16))]);
`endif

endmodule
