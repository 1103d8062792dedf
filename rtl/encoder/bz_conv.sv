module bz_conv
  import bz_pkg::*;
(
    input  logic                                             clk_i,
    input  logic          [               2:0]               rst_ni,
    input  logic          [  LanesPerWord-1:0][ActWidth-1:0] act_i,
    input  logic          [    PhaseWidth-1:0]               act_quarter_i,
    input  logic                                             act_valid_i,
    input  logic                                             act_suspect_i,
    input  bz_cfg_t                                          cfg_i,
    input  bz_param_wr_t                                     param_wr_i,
    output bz_param_hit_t                                    param_hit_o,
    output logic          [ConvRowOutputs-1:0][ActWidth-1:0] out_o,
    output logic          [    PhaseWidth-1:0]               out_row_o,
    output logic                                             out_valid_o,
    output logic                                             out_suspect_o,
    output bz_events_t                                       events_o
);

  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned NumWeights = NumFilters * Taps;
  localparam int unsigned ProductWidth = ActWidth + WeightWidth;
  localparam int unsigned WeightIndexWidth = $clog2(NumWeights);
  localparam int unsigned FilterIndexWidth = $clog2(NumFilters);
  localparam logic [PhaseWidth-1:0] FirstRow = '0;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] row;
    logic suspect;
  } side_t;

  typedef enum int unsigned {
    TmrLineSuspect,
    TmrSideProducts,
    TmrSideSums,
    TmrSideOut,
    TmrParamHit,
    TmrCount
  } tmr_index_e;

  function automatic logic [WeightIndexWidth-1:0] first_weight(input logic [NumWeights-1:0] bits);
    logic [WeightIndexWidth-1:0] index;
    index = '0;
    for (int i = NumWeights - 1; i >= 0; i--) begin
      if (bits[i]) index = WeightIndexWidth'(i);
    end
    return index;
  endfunction

  function automatic logic [FilterIndexWidth-1:0] first_filter(input logic [NumFilters-1:0] bits);
    logic [FilterIndexWidth-1:0] index;
    index = '0;
    for (int i = NumFilters - 1; i >= 0; i--) begin
      if (bits[i]) index = FilterIndexWidth'(i);
    end
    return index;
  endfunction

  // working parameters
  logic [NumWeights-1:0][WeightWidth-1:0] weights;
  logic [NumWeights-1:0] weight_error;
  logic [NumFilters-1:0][BiasWidth-1:0] biases;
  logic [NumFilters-1:0] bias_error;

  // window rows
  logic [GridSize-1:0][ActWidth-1:0] line_q;
  logic line_error;
  logic line_suspect_q;
  logic [KernelSize-1:0][GridSize-1:0][ActWidth-1:0] window;

  // pipeline
  logic [ConvRowOutputs-1:0][Taps-1:0][ProductWidth-1:0] products_d;
  logic [ConvRowOutputs-1:0][Taps-1:0][ProductWidth-1:0] products_q;
  logic [ConvRowOutputs-1:0] products_error;
  logic [ConvRowOutputs-1:0][ConvAccWidth-1:0] sums_d;
  logic [ConvRowOutputs-1:0][ConvAccWidth-1:0] sums_q;
  logic [ConvRowOutputs-1:0] sums_error;
  logic [ConvRowOutputs-1:0][ActWidth-1:0] out_d;
  logic out_error;

  logic [TmrCount-1:0] mismatch;
  side_t side_products_d;
  side_t side_products_q;
  side_t side_sums_d;
  side_t side_sums_q;
  side_t side_out_d;
  side_t side_out_q;
  bz_param_hit_t param_hit_d;
  logic weight_hit;
  logic bias_hit;
  logic line_used;
  logic hit_products;
  logic hit_sums;
  logic hit_out;

  bz_param_bank #(
      .BaseAddr(ParamConvWeightBase),
      .Count   (NumWeights),
      .Width   (WeightWidth)
  ) u_weight_bank (
      .clk_i     (clk_i),
      .param_wr_i(param_wr_i),
      .words_o   (weights),
      .error_o   (weight_error)
  );

  bz_param_bank #(
      .BaseAddr(ParamConvBiasBase),
      .Count   (NumFilters),
      .Width   (BiasWidth)
  ) u_bias_bank (
      .clk_i     (clk_i),
      .param_wr_i(param_wr_i),
      .words_o   (biases),
      .error_o   (bias_error)
  );

  // line buffer, lower grid row of the previous word
  bz_par_reg #(
      .Width(GridSize * ActWidth)
  ) u_line_reg (
      .clk_i  (clk_i),
      .en_i   (act_valid_i),
      .d_i    (act_i[LanesPerWord-1:GridSize]),
      .q_o    (line_q),
      .error_o(line_error)
  );

  bz_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0)
  ) u_line_suspect (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (act_valid_i),
      .d_i       (act_suspect_i),
      .q_o       (line_suspect_q),
      .mismatch_o(mismatch[TmrLineSuspect])
  );

  // grid rows 2i-1, 2i and 2i+1, the first one zero for output row 0
  assign line_used = act_quarter_i != FirstRow;
  assign window[0] = line_used ? line_q : '0;
  assign window[1] = act_i[GridSize-1:0];
  assign window[2] = act_i[LanesPerWord-1:GridSize];

  // products
  always_comb begin
    products_d = '0;
    for (int f = 0; f < NumFilters; f++) begin
      for (int j = 0; j < ConvOutSize; j++) begin
        for (int u = 0; u < KernelSize; u++) begin
          for (int v = 0; v < KernelSize; v++) begin
            // column 2j-1+v, zero padding on the left edge
            if (2 * j + v >= 1) begin
              products_d[f*ConvOutSize+j][u*KernelSize+v] = ProductWidth
                  '($signed({1'b0, window[u][2*j+v-1]}) * $signed(weights[f*Taps+u*KernelSize+v]));
            end
          end
        end
      end
    end
  end

  for (genvar n = 0; n < ConvRowOutputs; n++) begin : g_products
    bz_par_reg #(
        .Width(Taps * ProductWidth)
    ) u_products_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (products_d[n]),
        .q_o    (products_q[n]),
        .error_o(products_error[n])
    );
  end

  // adder tree and bias
  always_comb begin
    for (int n = 0; n < ConvRowOutputs; n++) begin
      sums_d[n] = ConvAccWidth'($signed(biases[n/ConvOutSize]));
      for (int t = 0; t < Taps; t++) begin
        sums_d[n] += ConvAccWidth'($signed(products_q[n][t]));
      end
    end
  end

  for (genvar n = 0; n < ConvRowOutputs; n++) begin : g_sums
    bz_par_reg #(
        .Width(ConvAccWidth)
    ) u_sums_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (sums_d[n]),
        .q_o    (sums_q[n]),
        .error_o(sums_error[n])
    );
  end

  // relu and requantization, rounding as in the capture lanes
  always_comb begin
    logic [ConvAccWidth:0] half_shifted;
    logic [ConvAccWidth:0] rounded;
    for (int n = 0; n < ConvRowOutputs; n++) begin
      half_shifted = {sums_q[n], 1'b0} >> cfg_i.conv_shift;
      rounded = (half_shifted >> 1) + (ConvAccWidth + 1)'(half_shifted[0]);
      if (sums_q[n][ConvAccWidth-1]) begin
        out_d[n] = '0;
      end else begin
        out_d[n] = (rounded > (ConvAccWidth + 1)'({ActWidth{1'b1}})) ? '1 : rounded[ActWidth-1:0];
      end
    end
  end

  bz_par_reg #(
      .Width(ConvRowOutputs * ActWidth)
  ) u_out_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (out_d),
      .q_o    (out_o),
      .error_o(out_error)
  );

  // parity hits per stage
  assign weight_hit = act_valid_i && |weight_error;
  assign bias_hit = side_products_q.valid && |bias_error;
  assign hit_products = weight_hit || (act_valid_i && line_used && line_error);
  assign hit_sums = bias_hit || (side_products_q.valid && |products_error);
  assign hit_out = side_sums_q.valid && |sums_error;

  // side-band pipeline
  always_comb begin
    side_products_d = '{
        valid: act_valid_i,
        row: act_quarter_i,
        suspect: act_valid_i && (act_suspect_i || hit_products || (line_used && line_suspect_q))
    };

    side_sums_d = side_products_q;
    side_sums_d.suspect = side_products_q.suspect || hit_sums;

    side_out_d = side_sums_q;
    side_out_d.suspect = side_sums_q.suspect || hit_out;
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

  // parity report, weights ahead of biases
  always_comb begin
    param_hit_d = '0;
    if (weight_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr = ParamAddrWidth'(ParamConvWeightBase) +
          ParamAddrWidth'(first_weight(weight_error));
    end else if (bias_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr = ParamAddrWidth'(ParamConvBiasBase) +
          ParamAddrWidth'(first_filter(bias_error));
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
  assign out_row_o = side_out_q.row;
  assign out_valid_o = side_out_q.valid;
  assign out_suspect_o = side_out_q.valid && (side_out_q.suspect || out_error);

  always_comb begin
    events_o = '0;
    events_o.parity_hit = hit_products || hit_sums || hit_out || (side_out_q.valid && out_error);
    events_o.tmr_mismatch = |mismatch;
  end

  logic unused_cfg;
  assign unused_cfg = ^{
          cfg_i.run,
          cfg_i.latency,
          cfg_i.act_shift,
          cfg_i.dense_shift,
          cfg_i.esum_shift,
          cfg_i.align_len,
          cfg_i.prbs_len,
          cfg_i.period_len
      };

`ifndef SYNTHESIS
  // verilog_format: off
  // rows follow the activations by three cycles, in order within a slot
  a_row_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   act_valid_i |-> ##3 out_valid_o && out_row_o == $past(act_quarter_i, 3));

  a_row_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   out_valid_o && out_row_o != '1 |=> out_valid_o
                   && out_row_o == $past(out_row_o) + PhaseWidth'(1));

  // a suspect input row is never lost on its way through
  a_suspect_carried :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   act_valid_i && act_suspect_i |-> ##3 out_suspect_o);
  // verilog_format: on
`endif

endmodule
