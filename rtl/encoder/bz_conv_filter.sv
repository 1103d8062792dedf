module bz_conv_filter
  import bz_pkg::*;
#(
    // the default is a unit with both selects, the one laid out on its own
    parameter int unsigned Filter = 1
) (
    input logic clk_i,
    input logic [2:0] rst_ni,
    input logic [KernelSize:0][GridSize-1:0][ActWidth-1:0] window_i,
    input logic [PhaseWidth-1:0] row_i,
    input logic [PhaseWidth-1:0] bias_row_i,
    input logic [PhaseWidth-1:0] requant_row_i,
    input logic [ShiftWidth-1:0] shift_i,
    input logic conv_stride_i,
    input logic [FilterCountWidth-1:0] conv_filters_i,
    input bz_param_wr_t param_wr_i,
    input logic [KernelSize*KernelSize-1:0][WeightWidth-1:0] shared_weights_i,
    input logic [BiasWidth-1:0] shared_bias_i,
    input logic [KernelSize*KernelSize-1:0] shared_weight_error_i,
    input logic shared_bias_error_i,
    output logic [KernelSize*KernelSize-1:0][WeightWidth-1:0] bank_weights_o,
    output logic [BiasWidth-1:0] bank_bias_o,
    output logic [KernelSize*KernelSize-1:0] bank_weight_error_o,
    output logic bank_bias_error_o,
    output logic [ConvOutSize-1:0][ActWidth-1:0] out_o,
    output logic [KernelSize*KernelSize-1:0] weight_error_o,
    output logic bias_error_o,
    output logic [KernelSize*KernelSize-1:0] shared_weight_error_o,
    output logic shared_bias_error_o,
    output logic [ConvOutSize-1:0] products_error_o,
    output logic [ConvOutSize-1:0] sums_error_o,
    output logic out_error_o,
    output logic tmr_mismatch_o
);

  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned ProductWidth = ActWidth + WeightWidth;
  localparam int unsigned FirstLane = Filter * FilterUnitLanes;

  // Units whose lanes carry stride-1 outputs, and among them those that read the words
  // of another unit's filter at stride 1.
  localparam bit Stride1Unit = FirstLane < Stride1Lanes;
  localparam int unsigned Stride1Filter = unit_filter(1'b0, Filter);
  localparam bit SharedWords = Stride1Unit && Stride1Filter != Filter;

  typedef struct packed {
    logic conv_stride;
    logic [FilterCountWidth-1:0] conv_filters;
  } conv_shape_t;

  localparam conv_shape_t ConvShapeReset = '{
      conv_stride: ShapeReset.conv_stride,
      conv_filters: ShapeReset.conv_filters
  };

  logic [Taps-1:0][WeightWidth-1:0] weights;
  logic [0:0][BiasWidth-1:0] bias;
  logic [0:0] bias_error;
  logic [ShiftWidth-1:0] shift_q;
  logic shift_mismatch;
  logic weight_mismatch;
  logic bias_mismatch;

  conv_shape_t shape_d;
  conv_shape_t shape_q;
  logic shape_mismatch;
  logic reads_shared;
  logic row_used;
  logic bias_row_used;
  logic requant_row_used;

  logic [Taps-1:0][WeightWidth-1:0] weights_used;
  logic [BiasWidth-1:0] bias_used;
  logic [ConvOutSize-1:0][Taps-1:0][ActWidth-1:0] taps;
  logic [ConvOutSize-1:0][Taps-1:0][ProductWidth-1:0] products_d;
  logic [ConvOutSize-1:0][Taps-1:0][ProductWidth-1:0] products_q;
  logic [ConvOutSize-1:0][ConvAccWidth-1:0] sums_d;
  logic [ConvOutSize-1:0][ConvAccWidth-1:0] sums_q;
  logic [ConvOutSize-1:0][ActWidth-1:0] out_d;

  // working parameters
  bz_param_bank #(
      .BaseAddr(ParamConvWeightBase + Filter * Taps),
      .Count   (Taps),
      .Width   (WeightWidth)
  ) u_weight_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (weights),
      .error_o   (bank_weight_error_o),
      .mismatch_o(weight_mismatch)
  );

  bz_param_bank #(
      .BaseAddr(ParamConvBiasBase + Filter),
      .Count   (1),
      .Width   (BiasWidth)
  ) u_bias_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (bias),
      .error_o   (bias_error),
      .mismatch_o(bias_mismatch)
  );

  assign bank_weights_o = weights;
  assign bank_bias_o = bias[0];
  assign bank_bias_error_o = bias_error[0];

  // Own copy of the shift setting, so that the setting reaches the requantizers over a
  // short net. It follows the setting one cycle late, which the run-state entry covers.
  bz_tmr_reg #(
      .T         (logic [ShiftWidth-1:0]),
      .ResetValue(ConvShiftReset)
  ) u_shift (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (shift_i),
      .q_o       (shift_q),
      .mismatch_o(shift_mismatch)
  );

  // own copy of the stride and filter count for the selects and the output forcing
  assign shape_d = '{conv_stride: conv_stride_i, conv_filters: conv_filters_i};

  bz_tmr_reg #(
      .T         (conv_shape_t),
      .ResetValue(ConvShapeReset)
  ) u_shape (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (shape_d),
      .q_o       (shape_q),
      .mismatch_o(shape_mismatch)
  );

  assign tmr_mismatch_o = shift_mismatch || shape_mismatch || weight_mismatch || bias_mismatch;

  // The four lanes of a unit belong to one filter at either stride, so one flag per stage
  // says whether the unit's outputs and words are in use. Units past lane 23 are idle at
  // stride 1 whatever the filter count holds.
  function automatic logic unit_used(input conv_shape_t shape, input logic [PhaseWidth-1:0] row);
    return conv_lane_used(shape.conv_stride, shape.conv_filters, 32'(row), FirstLane) &&
        (shape.conv_stride || Stride1Unit);
  endfunction

  assign row_used = unit_used(shape_q, row_i);
  assign bias_row_used = unit_used(shape_q, bias_row_i);
  assign requant_row_used = unit_used(shape_q, requant_row_i);
  assign reads_shared = SharedWords && !shape_q.conv_stride;

  // weight and bias select
  if (SharedWords) begin : g_shared
    assign weights_used = reads_shared ? shared_weights_i : weights;
    assign bias_used = reads_shared ? shared_bias_i : bias[0];
  end else begin : g_own
    logic unused_shared;
    assign unused_shared = ^{shared_weights_i, shared_bias_i, shared_weight_error_i,
                             shared_bias_error_i};
    assign weights_used = weights;
    assign bias_used = bias[0];
  end

  // parity reports of the words read, each at the address of its own bank
  assign weight_error_o = (row_used && !reads_shared) ? bank_weight_error_o : '0;
  assign bias_error_o = bias_row_used && !reads_shared && bias_error[0];
  assign shared_weight_error_o = (row_used && reads_shared) ? shared_weight_error_i : '0;
  assign shared_bias_error_o = bias_row_used && reads_shared && shared_bias_error_i;

  // Window select. Window rows are grid rows 2q-2 to 2q+1. Stride 2 takes rows 2q-1 to
  // 2q+1 and columns 2j-1 to 2j+1. At stride 1 lane l = 12f + 6s + c - 1 takes centre
  // row 2q-1+s and centre column c.
  always_comb begin
    int unsigned lane;
    for (int j = 0; j < ConvOutSize; j++) begin
      lane = FirstLane + j;
      for (int u = 0; u < KernelSize; u++) begin
        for (int v = 0; v < KernelSize; v++) begin
          if (Stride1Unit && !shape_q.conv_stride) begin
            taps[j][u*KernelSize+v] = window_i[u+(lane%Stride1FilterLanes)/Stride1Columns]
                [lane%Stride1Columns+v];
          end else if (2 * j + v >= 1) begin
            taps[j][u*KernelSize+v] = window_i[u+1][2*j+v-1];
          end else begin
            taps[j][u*KernelSize+v] = '0;
          end
        end
      end
    end
  end

  // products
  always_comb begin
    for (int j = 0; j < ConvOutSize; j++) begin
      for (int t = 0; t < Taps; t++) begin
        products_d[j][t] = ProductWidth'($signed({1'b0, taps[j][t]}) * $signed(weights_used[t]));
      end
    end
  end

  for (genvar j = 0; j < ConvOutSize; j++) begin : g_products
    bz_par_reg #(
        .Width(Taps * ProductWidth)
    ) u_products_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (products_d[j]),
        .q_o    (products_q[j]),
        .error_o(products_error_o[j])
    );
  end

  // adder tree and bias
  always_comb begin
    for (int j = 0; j < ConvOutSize; j++) begin
      sums_d[j] = ConvAccWidth'($signed(bias_used));
      for (int t = 0; t < Taps; t++) begin
        sums_d[j] += ConvAccWidth'($signed(products_q[j][t]));
      end
    end
  end

  for (genvar j = 0; j < ConvOutSize; j++) begin : g_sums
    bz_par_reg #(
        .Width(ConvAccWidth)
    ) u_sums_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (sums_d[j]),
        .q_o    (sums_q[j]),
        .error_o(sums_error_o[j])
    );
  end

  // relu and requantization, rounding as in the capture lanes, 0 when not in use
  always_comb begin
    logic [ConvAccWidth:0] half_shifted;
    logic [ConvAccWidth:0] rounded;
    for (int j = 0; j < ConvOutSize; j++) begin
      half_shifted = {sums_q[j], 1'b0} >> shift_q;
      rounded = (half_shifted >> 1) + (ConvAccWidth + 1)'(half_shifted[0]);
      if (!requant_row_used || sums_q[j][ConvAccWidth-1]) begin
        out_d[j] = '0;
      end else begin
        out_d[j] = (rounded > (ConvAccWidth + 1)'({ActWidth{1'b1}})) ? '1 : rounded[ActWidth-1:0];
      end
    end
  end

  bz_par_reg #(
      .Width(ConvOutSize * ActWidth)
  ) u_out_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (out_d),
      .q_o    (out_o),
      .error_o(out_error_o)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  // lanes in use by the shape of the cycle before, written from the lane formula
  function automatic logic lanes_in_use(input logic conv_stride,
                                        input logic [FilterCountWidth-1:0] conv_filters,
                                        input logic [PhaseWidth-1:0] row);
    if (conv_stride) return 32'(conv_filters) + 1 > Filter;
    return row != '0 && FirstLane < Stride1FilterLanes * (32'(conv_filters) + 1)
        && FirstLane < Stride1Lanes;
  endfunction

  // the voted copies are the settings of the cycle before
  a_shift_follows :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111 |-> shift_q == $past(shift_i));

  a_shape_follows :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111 |-> shape_q == $past(shape_d));

  // an output of a lane not in use is 0 unless its register fails parity
  a_unused_zero :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111
                   && !lanes_in_use($past(conv_stride_i), $past(conv_filters_i), requant_row_i)
                   |=> out_o == '0 || out_error_o);

  // stride 1 step 0 gives zero outputs
  a_step0_zero :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111 && !$past(conv_stride_i) && requant_row_i == '0
                   |=> out_o == '0 || out_error_o);

  // no parity report for a word that the unit does not read
  a_reports_read :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111
                   && !lanes_in_use($past(conv_stride_i), $past(conv_filters_i), row_i)
                   |-> weight_error_o == '0 && shared_weight_error_o == '0);

  a_shared_at_stride1 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111 && ($past(conv_stride_i) || !SharedWords)
                   |-> shared_weight_error_o == '0 && !shared_bias_error_o);
  // verilog_format: on
`endif

endmodule
