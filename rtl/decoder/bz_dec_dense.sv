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
        .param_wr_i      (param_wr_i),
        .param_hit_o     (group_hits[f]),
        .hidden_o        (values[f]),
        .hidden_row_o    (rows[f]),
        .hidden_valid_o  (valid[f]),
        .hidden_suspect_o(suspect[f]),
        .events_o        (group_events[f])
    );
  end

  assign hidden_o.valid = valid[0];
  assign hidden_o.row = rows[0];
  assign hidden_o.values = values;
  assign hidden_suspect_o = |suspect;

  // parity reports, lowest group first
  logic [ NumFilters-1:0] hit_valid;
  logic [FilterWidth-1:0] hit_group;

  always_comb begin
    for (int f = 0; f < NumFilters; f++) begin
      hit_valid[f] = group_hits[f].valid;
    end
    hit_group   = FilterWidth'(first_set_index(FirstSetWidth'(hit_valid)));
    param_hit_o = group_hits[hit_group];
  end

  // events
  always_comb begin
    events_o = '0;
    for (int f = 0; f < NumFilters; f++) begin
      events_o.parity_hit   = events_o.parity_hit || group_events[f].parity_hit;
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
`endif

endmodule
