module bz_dec_tconv_filter
  import bz_pkg::*;
#(
    parameter int unsigned Filter = 0
) (
    input logic clk_i,
    input logic [2:0] rst_ni,
    input logic [ConvOutSize-1:0][DecHiddenWidth-1:0] values_i,
    input bz_param_wr_t param_wr_i,
    output logic [KernelSize-1:0][GridSize-1:0][DecConvAccWidth-1:0] sums_o,
    output logic [KernelSize*KernelSize-1:0] weight_error_o,
    output logic [ConvOutSize-1:0] products_error_o,
    output logic tmr_mismatch_o
);

  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned ProductWidth = DecHiddenWidth + WeightWidth;

  logic [Taps-1:0][WeightWidth-1:0] weights;
  logic [ConvOutSize-1:0][Taps-1:0][ProductWidth-1:0] products_d;
  logic [ConvOutSize-1:0][Taps-1:0][ProductWidth-1:0] products_q;

  // working weights, TW[u][v] at word 3u + v
  bz_param_bank #(
      .BaseAddr(DecConvWeightBase + Filter * Taps),
      .Count   (Taps),
      .Width   (WeightWidth),
      .Map     (DecoderMap)
  ) u_weight_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (weights),
      .error_o   (weight_error_o),
      .mismatch_o(tmr_mismatch_o)
  );

  // products
  always_comb begin
    products_d = '0;
    for (int j = 0; j < ConvOutSize; j++) begin
      for (int u = 0; u < KernelSize; u++) begin
        for (int v = 0; v < KernelSize; v++) begin
          // column 2j-1+v, column -1 is dropped
          if (2 * j + v >= 1) begin
            products_d[j][u*KernelSize+v] =
                ProductWidth'($signed({1'b0, values_i[j]}) * $signed(weights[u*KernelSize+v]));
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

  // partial sums per tap row u and grid column
  always_comb begin
    sums_o = '0;
    for (int u = 0; u < KernelSize; u++) begin
      for (int c = 0; c < GridSize; c++) begin
        for (int j = 0; j < ConvOutSize; j++) begin
          for (int v = 0; v < KernelSize; v++) begin
            if (2 * j + v == c + 1) begin
              sums_o[u][c] += DecConvAccWidth'($signed(products_q[j][u*KernelSize+v]));
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  logic [KernelSize-1:0][31:0] row_total;
  logic [KernelSize-1:0][31:0] tap_total;

  always_comb begin
    row_total = '0;
    tap_total = '0;
    for (int u = 0; u < KernelSize; u++) begin
      for (int c = 0; c < GridSize; c++) begin
        row_total[u] += 32'($signed(sums_o[u][c]));
      end
      for (int j = 0; j < ConvOutSize; j++) begin
        for (int v = 0; v < KernelSize; v++) begin
          if (2 * j + v >= 1) tap_total[u] += 32'($signed(products_q[j][u*KernelSize+v]));
        end
      end
    end
  end

  // every kept product of a tap row lands in exactly one column of that row
  a_products_placed :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) row_total == tap_total);
  // verilog_format: on
`endif

endmodule
