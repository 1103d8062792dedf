module bz_dec_tconv_filter
  import bz_pkg::*;
#(
    parameter int unsigned Filter = 0
) (
    input logic clk_i,
    input logic [2:0] rst_ni,
    input logic [ConvOutSize-1:0][DecHiddenWidth-1:0] values_i,
    input logic [FilterCountWidth-1:0] dec_filters_i,
    input bz_param_wr_t param_wr_i,
    output logic [KernelSize-1:0][GridSize-1:0][DecConvAccWidth-1:0] sums_o,
    output logic [KernelSize*KernelSize-1:0] weight_error_o,
    output logic [ConvOutSize-1:0] products_error_o,
    output logic tmr_mismatch_o
);

  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned ProductWidth = DecHiddenWidth + WeightWidth;

  logic [Taps-1:0][WeightWidth-1:0] weights;
  logic [Taps-1:0] weight_error;
  logic bank_mismatch;
  logic [ConvOutSize-1:0][Taps-1:0][ProductWidth-1:0] products_d;
  logic [ConvOutSize-1:0][Taps-1:0][ProductWidth-1:0] products_q;
  logic [ConvOutSize-1:0] products_error;
  logic [KernelSize-1:0][GridSize-1:0][DecConvAccWidth-1:0] sums;

  // local copy of the decoder filter count, one cycle behind the register file
  logic [FilterCountWidth-1:0] dec_filters_q;
  logic shape_mismatch;
  logic [NumFilters-1:0] filter_used;
  logic used;

  bz_tmr_reg #(
      .T         (logic [FilterCountWidth-1:0]),
      .ResetValue(ShapeReset.dec_filters)
  ) u_shape (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (dec_filters_i),
      .q_o       (dec_filters_q),
      .mismatch_o(shape_mismatch)
  );

  assign filter_used = NumFilters'(in_use_mask(LatentCountWidth'(dec_filters_q)));
  assign used = filter_used[Filter];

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
      .error_o   (weight_error),
      .mismatch_o(bank_mismatch)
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
        .error_o(products_error[j])
    );
  end

  // partial sums per tap row u and grid column
  always_comb begin
    sums = '0;
    for (int u = 0; u < KernelSize; u++) begin
      for (int c = 0; c < GridSize; c++) begin
        for (int j = 0; j < ConvOutSize; j++) begin
          for (int v = 0; v < KernelSize; v++) begin
            if (2 * j + v == c + 1) begin
              sums[u][c] += DecConvAccWidth'($signed(products_q[j][u*KernelSize+v]));
            end
          end
        end
      end
    end
  end

  // A filter past the shape adds 0 and reports nothing, whatever its weights and product
  // registers hold.
  assign sums_o = used ? sums : '0;
  assign weight_error_o = used ? weight_error : '0;
  assign products_error_o = used ? products_error : '0;
  assign tmr_mismatch_o = bank_mismatch || shape_mismatch;

`ifndef SYNTHESIS
  // verilog_format: off
  logic [KernelSize-1:0][31:0] row_total;
  logic [KernelSize-1:0][31:0] tap_total;

  always_comb begin
    row_total = '0;
    tap_total = '0;
    for (int u = 0; u < KernelSize; u++) begin
      for (int c = 0; c < GridSize; c++) begin
        row_total[u] += 32'($signed(sums[u][c]));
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

  // a filter past the shape contributes 0 and no parity report
  logic [NumFilters-1:0] in_use_before;

  always_ff @(posedge clk_i) begin
    in_use_before <= NumFilters'((32'd2 << dec_filters_i) - 32'd1);
  end

  a_unused_quiet :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111 && !in_use_before[Filter]
                   |-> sums_o == '0 && weight_error_o == '0 && products_error_o == '0);

  a_used_by_shape :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni) == 3'b111 |-> used == in_use_before[Filter]);
  // verilog_format: on
`endif

endmodule
