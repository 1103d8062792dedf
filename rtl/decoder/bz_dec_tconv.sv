module bz_dec_tconv
  import bz_pkg::*;
(
    input  logic                                  clk_i,
    input  logic           [                 2:0] rst_ni,
    input  bz_dec_hidden_t                        hidden_i,
    input  logic                                  hidden_suspect_i,
    input  logic           [      ShiftWidth-1:0] shift_i,
    input  logic           [FilterCountWidth-1:0] dec_filters_i,
    input  bz_param_wr_t                          param_wr_i,
    output bz_param_hit_t                         param_hit_o,
    output bz_dec_grid_t                          grid_o,
    output logic                                  grid_suspect_o,
    output bz_events_t                            events_o
);

  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned NumWeights = NumFilters * Taps;
  localparam logic [PhaseWidth-1:0] FirstStep = '0;
  localparam logic [PhaseWidth-1:0] LastStep = '1;

  // grid rows 2i-1, 2i and 2i+1 of step i, fed by tap rows u = 0, 1 and 2
  localparam int unsigned RowUpper = 0;
  localparam int unsigned RowMiddle = 1;
  localparam int unsigned RowLower = 2;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] step;
    logic suspect;
  } side_t;

  typedef enum int unsigned {
    TmrSideProducts,
    TmrSideSums,
    TmrSideOut,
    TmrCarrySuspect,
    TmrParamHit,
    TmrCount
  } tmr_index_e;

  // parity reports
  logic [NumWeights-1:0] weight_error;
  logic [0:0] bias_error;
  logic [NumFilters*ConvOutSize-1:0] products_error;
  logic [GridSize-1:0] sums_error;
  logic [GridSize-1:0] carry_error;
  logic [GridSize-1:0] out_error;

  logic [TmrCount-1:0] mismatch;
  logic [NumFilters-1:0] filter_mismatch;
  logic [GridSize-1:0] shift_mismatch;
  logic bias_mismatch;

  logic [0:0][BiasWidth-1:0] bias;
  logic [NumFilters-1:0][KernelSize-1:0][GridSize-1:0][DecConvAccWidth-1:0] filter_sums;
  logic [GridSize-1:0][KernelSize-1:0][ActWidth-1:0] out_q;

  side_t side_products_d;
  side_t side_products_q;
  side_t side_sums_d;
  side_t side_sums_q;
  side_t side_out_d;
  side_t side_out_q;
  logic carry_suspect_d;
  logic carry_suspect_q;
  logic carry_used;
  bz_param_hit_t param_hit_d;

  logic weight_hit;
  logic bias_hit;
  logic products_hit;
  logic carry_hit;
  logic sums_hit;
  logic out_hit;

  function automatic logic [ActWidth-1:0] requantize(input logic [DecConvAccWidth-1:0] sum,
                                                     input logic [ShiftWidth-1:0] shift);
    logic [DecConvAccWidth:0] half_shifted;
    logic [DecConvAccWidth:0] rounded;
    half_shifted = {sum, 1'b0} >> shift;
    rounded = (half_shifted >> 1) + (DecConvAccWidth + 1)'(half_shifted[0]);
    if (sum[DecConvAccWidth-1]) begin
      return '0;
    end
    return (rounded > (DecConvAccWidth + 1)'({ActWidth{1'b1}})) ? '1 : rounded[ActWidth-1:0];
  endfunction

  // filters, products and the partial sums of each filter
  for (genvar f = 0; f < NumFilters; f++) begin : g_filter
    bz_dec_tconv_filter #(
        .Filter(f)
    ) u_filter (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .values_i        (hidden_i.values[f*ConvOutSize+:ConvOutSize]),
        .dec_filters_i   (dec_filters_i),
        .param_wr_i      (param_wr_i),
        .sums_o          (filter_sums[f]),
        .weight_error_o  (weight_error[f*Taps+:Taps]),
        .products_error_o(products_error[f*ConvOutSize+:ConvOutSize]),
        .tmr_mismatch_o  (filter_mismatch[f])
    );
  end

  bz_param_bank #(
      .BaseAddr(DecConvBiasAddr),
      .Count   (1),
      .Width   (BiasWidth),
      .Map     (DecoderMap)
  ) u_bias_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (bias),
      .error_o   (bias_error),
      .mismatch_o(bias_mismatch)
  );

  // The carry of the previous step is cut off at step 0, so that a stale or unknown
  // carry from the previous slot or an idle cycle never reaches a sum or its parity.
  assign carry_used = side_products_q.valid && side_products_q.step != FirstStep;

  // column slices, cross-filter sums and requantization
  for (genvar c = 0; c < GridSize; c++) begin : g_column
    logic [ShiftWidth-1:0] shift_q;
    logic [DecConvAccWidth-1:0] upper_d;
    logic [DecConvAccWidth-1:0] middle_d;
    logic [DecConvAccWidth-1:0] lower_d;
    logic [1:0][DecConvAccWidth-1:0] sums_q;
    logic [DecConvAccWidth-1:0] carry_q;
    logic [KernelSize-1:0][ActWidth-1:0] out_d;

    // own copy of the shift setting, one cycle behind the register file
    bz_tmr_reg #(
        .T         (logic [ShiftWidth-1:0]),
        .ResetValue(DecConvShiftReset)
    ) u_shift (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (1'b1),
        .d_i       (shift_i),
        .q_o       (shift_q),
        .mismatch_o(shift_mismatch[c])
    );

    // row 2i-1 completes with the carry, row 2i+1 becomes the next carry
    always_comb begin
      upper_d  = carry_used ? carry_q : '0;
      middle_d = DecConvAccWidth'($signed(bias[0]));
      lower_d  = DecConvAccWidth'($signed(bias[0]));
      for (int f = 0; f < NumFilters; f++) begin
        upper_d += filter_sums[f][RowUpper][c];
        middle_d += filter_sums[f][RowMiddle][c];
        lower_d += filter_sums[f][RowLower][c];
      end
    end

    bz_par_reg #(
        .Width(2 * DecConvAccWidth)
    ) u_sums_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    ({middle_d, upper_d}),
        .q_o    (sums_q),
        .error_o(sums_error[c])
    );

    bz_par_reg #(
        .Width(DecConvAccWidth)
    ) u_carry_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (lower_d),
        .q_o    (carry_q),
        .error_o(carry_error[c])
    );

    // relu and requantization, rows the step does not complete read 0
    always_comb begin
      out_d[RowUpper]  = (side_sums_q.step != FirstStep) ? requantize(sums_q[0], shift_q) : '0;
      out_d[RowMiddle] = requantize(sums_q[1], shift_q);
      out_d[RowLower]  = (side_sums_q.step == LastStep) ? requantize(carry_q, shift_q) : '0;
    end

    bz_par_reg #(
        .Width(KernelSize * ActWidth)
    ) u_out_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (out_d),
        .q_o    (out_q[c]),
        .error_o(out_error[c])
    );
  end

  // parity hits per stage
  assign weight_hit = hidden_i.valid && |weight_error;
  assign bias_hit = side_products_q.valid && bias_error[0];
  assign products_hit = side_products_q.valid && |products_error;
  assign carry_hit = carry_used && |carry_error;
  assign sums_hit = side_sums_q.valid
      && (|sums_error || (side_sums_q.step == LastStep && |carry_error));
  assign out_hit = side_out_q.valid && |out_error;

  // side-band pipeline
  always_comb begin
    side_products_d = '{
        valid: hidden_i.valid,
        step: hidden_i.row,
        suspect: hidden_i.valid && (hidden_suspect_i || weight_hit)
    };

    // The carry takes the suspect of its own step without the carry it consumed, so a
    // suspect row flags the two steps its products reach and no later one.
    carry_suspect_d = side_products_q.valid && (side_products_q.suspect || bias_hit || products_hit);

    side_sums_d = side_products_q;
    side_sums_d.suspect = carry_suspect_d || carry_hit || (carry_used && carry_suspect_q);

    side_out_d = side_sums_q;
    side_out_d.suspect = side_sums_q.suspect || sums_hit;
  end

  bz_tmr_reg #(
      .T         (side_t),
      .ResetValue('0)
  ) u_side_products (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (side_products_d),
      .q_o       (side_products_q),
      .mismatch_o(mismatch[TmrSideProducts])
  );

  bz_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0)
  ) u_carry_suspect (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (carry_suspect_d),
      .q_o       (carry_suspect_q),
      .mismatch_o(mismatch[TmrCarrySuspect])
  );

  bz_tmr_reg #(
      .T         (side_t),
      .ResetValue('0)
  ) u_side_sums (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (side_sums_d),
      .q_o       (side_sums_q),
      .mismatch_o(mismatch[TmrSideSums])
  );

  bz_tmr_reg #(
      .T         (side_t),
      .ResetValue('0)
  ) u_side_out (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (side_out_d),
      .q_o       (side_out_q),
      .mismatch_o(mismatch[TmrSideOut])
  );

  // parity report, weights ahead of the bias
  always_comb begin
    param_hit_d = '0;
    if (weight_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr = ParamAddrWidth'(DecConvWeightBase) +
          ParamAddrWidth'(first_set_index(FirstSetWidth'(weight_error)));
    end else if (bias_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr  = ParamAddrWidth'(DecConvBiasAddr);
    end
  end

  bz_tmr_reg #(
      .T         (bz_param_hit_t),
      .ResetValue('0)
  ) u_param_hit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (param_hit_d),
      .q_o       (param_hit_o),
      .mismatch_o(mismatch[TmrParamHit])
  );

  // outputs
  always_comb begin
    grid_o.valid = side_out_q.valid;
    grid_o.step  = side_out_q.step;
    for (int r = 0; r < DecRowsPerStep; r++) begin
      for (int c = 0; c < GridSize; c++) begin
        grid_o.rows[r][c] = out_q[c][r];
      end
    end
  end

  assign grid_suspect_o = side_out_q.valid && (side_out_q.suspect || |out_error);

  always_comb begin
    events_o = '0;
    events_o.parity_hit = weight_hit || bias_hit || products_hit || carry_hit || sums_hit || out_hit;
    events_o.tmr_mismatch = |mismatch || |filter_mismatch || |shift_mismatch || bias_mismatch;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // steps follow the rows of h' by three cycles
  a_step_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   hidden_i.valid |-> ##3 grid_o.valid && grid_o.step == $past(hidden_i.row, 3));

  a_step_none :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   !hidden_i.valid |-> ##3 !grid_o.valid);

  // a carry is consumed only in the cycle after the step before wrote it
  a_carry_in_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   carry_used |-> side_sums_q.valid
                   && side_sums_q.step == side_products_q.step - PhaseWidth'(1));

  // rows that a step does not complete read 0, unless the output register failed
  a_upper_empty :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   grid_o.valid && grid_o.step == FirstStep
                   |-> grid_o.rows[RowUpper] == '0 || grid_suspect_o);

  a_lower_empty :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   grid_o.valid && grid_o.step != LastStep
                   |-> grid_o.rows[RowLower] == '0 || grid_suspect_o);

  // a suspect row of h' flags its own step and the next one of the slot
  a_suspect_own_step :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   hidden_i.valid && hidden_suspect_i |-> ##3 grid_suspect_o);

  a_suspect_next_step :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   hidden_i.valid && hidden_suspect_i && hidden_i.row != LastStep
                   |-> ##4 grid_suspect_o);

  // a weight report names a filter in use, and filters past the shape arrive as 0
  a_weight_hit_used :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   weight_hit && $stable(dec_filters_i)
                   |-> 32'(param_hit_d.addr - ParamAddrWidth'(DecConvWeightBase)) / Taps
                       <= 32'(dec_filters_i));

  for (genvar f = 1; f < NumFilters; f++) begin : g_unused_check
    a_unused_values_zero :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                     hidden_i.valid && !g_filter[f].u_filter.used
                     |-> hidden_i.values[f*ConvOutSize+:ConvOutSize] == '0);
  end
  // verilog_format: on
`endif

endmodule
