module bz_conv_filter
  import bz_pkg::*;
#(
    parameter int unsigned Filter = 0
) (
    input  logic                                                                 clk_i,
    input  logic         [                      2:0]                             rst_ni,
    input  logic         [           KernelSize-1:0][GridSize-1:0][ActWidth-1:0] window_i,
    input  logic         [           ShiftWidth-1:0]                             shift_i,
    input  bz_param_wr_t                                                         param_wr_i,
    output logic         [          ConvOutSize-1:0][ActWidth-1:0]               out_o,
    output logic         [KernelSize*KernelSize-1:0]                             weight_error_o,
    output logic                                                                 bias_error_o,
    output logic         [          ConvOutSize-1:0]                             products_error_o,
    output logic         [          ConvOutSize-1:0]                             sums_error_o,
    output logic                                                                 out_error_o,
    output logic                                                                 tmr_mismatch_o
);

  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned ProductWidth = ActWidth + WeightWidth;

  logic [Taps-1:0][WeightWidth-1:0] weights;
  logic [0:0][BiasWidth-1:0] bias;
  logic [0:0] bias_error;
  logic [ShiftWidth-1:0] shift_q;
  logic shift_mismatch;
  logic weight_mismatch;
  logic bias_mismatch;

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
      .error_o   (weight_error_o),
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

  assign bias_error_o = bias_error[0];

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

  assign tmr_mismatch_o = shift_mismatch || weight_mismatch || bias_mismatch;

  // products
  always_comb begin
    products_d = '0;
    for (int j = 0; j < ConvOutSize; j++) begin
      for (int u = 0; u < KernelSize; u++) begin
        for (int v = 0; v < KernelSize; v++) begin
          // column 2j-1+v, zero padding on the left edge
          if (2 * j + v >= 1) begin
            products_d[j][u*KernelSize+v] = ProductWidth
                '($signed({1'b0, window_i[u][2*j+v-1]}) * $signed(weights[u*KernelSize+v]));
          end
        end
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
      sums_d[j] = ConvAccWidth'($signed(bias[0]));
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

  // relu and requantization, rounding as in the capture lanes
  always_comb begin
    logic [ConvAccWidth:0] half_shifted;
    logic [ConvAccWidth:0] rounded;
    for (int j = 0; j < ConvOutSize; j++) begin
      half_shifted = {sums_q[j], 1'b0} >> shift_q;
      rounded = (half_shifted >> 1) + (ConvAccWidth + 1)'(half_shifted[0]);
      if (sums_q[j][ConvAccWidth-1]) begin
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
  // the voted shift copy is the setting of the cycle before
  a_shift_follows :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111 |-> shift_q == $past(shift_i));
  // verilog_format: on
`endif

endmodule
