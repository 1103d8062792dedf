module bz_conv
  import bz_pkg::*;
(
    input  logic                                             clk_i,
    input  logic          [               2:0]               rst_ni,
    input  logic          [  LanesPerWord-1:0][ActWidth-1:0] act_i,
    input  logic          [    PhaseWidth-1:0]               act_quarter_i,
    input  logic                                             act_valid_i,
    input  logic                                             act_suspect_i,
    // the histogram setting is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t                                          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam logic [PhaseWidth-1:0] FirstRow = '0;
  localparam logic [PhaseWidth-1:0] LastRow = '1;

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

  // parity reports of the filters
  logic [NumFilters-1:0][Taps-1:0] weight_error;
  logic [NumFilters-1:0] bias_error;
  logic [NumFilters-1:0][Taps-1:0] shared_weight_error;
  logic [NumFilters-1:0] shared_bias_error;
  logic [NumWeights-1:0] weight_read_error;
  logic [NumFilters-1:0] bias_read_error;
  logic [ConvRowOutputs-1:0] products_error;
  logic [ConvRowOutputs-1:0] sums_error;
  logic [NumFilters-1:0] filter_out_error;
  logic [NumFilters-1:0] filter_mismatch;
  logic out_error;

  // window rows
  logic [LanesPerWord-1:0][ActWidth-1:0] line_d;
  logic [LanesPerWord-1:0][ActWidth-1:0] line_q;
  logic line_error;
  logic line_suspect_q;
  logic [KernelSize:0][GridSize-1:0][ActWidth-1:0] window;

  // words of the filters that stride 1 shares between units
  logic [NumFilters-1:0][Taps-1:0][WeightWidth-1:0] bank_weights;
  logic [NumFilters-1:0][BiasWidth-1:0] bank_bias;
  logic [NumFilters-1:0][Taps-1:0] bank_weight_error;
  logic [NumFilters-1:0] bank_bias_error;
  logic unused_banks;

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

  // Line buffer, both grid rows of the previous word. It is cleared after the last row
  // and in empty cycles, so that it holds the zero padding above row 0 at stride 2.
  assign line_d = (act_valid_i && act_quarter_i != LastRow) ? act_i : '0;

  bz_par_reg #(
      .Width(LanesPerWord * ActWidth)
  ) u_line_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (line_d),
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

  // grid rows 2q-2 to 2q+1
  assign line_used = act_quarter_i != FirstRow;
  assign window[0] = line_q[GridSize-1:0];
  assign window[1] = line_q[LanesPerWord-1:GridSize];
  assign window[2] = act_i[GridSize-1:0];
  assign window[3] = act_i[LanesPerWord-1:GridSize];

  // filters, unit u reading the words of filter unit_filter(stride, u)
  for (genvar f = 0; f < NumFilters; f++) begin : g_filter
    localparam int unsigned SharedFilter = unit_filter(1'b0, f);
    localparam bit Shared = SharedFilter != f && SharedFilter < Stride1Filters;

    logic [Taps-1:0][WeightWidth-1:0] shared_weights;
    logic [BiasWidth-1:0] shared_bias;
    logic [Taps-1:0] shared_weight_parity;
    logic shared_bias_parity;

    if (Shared) begin : g_shared
      assign shared_weights = bank_weights[SharedFilter];
      assign shared_bias = bank_bias[SharedFilter];
      assign shared_weight_parity = bank_weight_error[SharedFilter];
      assign shared_bias_parity = bank_bias_error[SharedFilter];
    end else begin : g_own
      assign shared_weights = '0;
      assign shared_bias = '0;
      assign shared_weight_parity = '0;
      assign shared_bias_parity = 1'b0;
    end

    bz_conv_filter #(
        .Filter(f)
    ) u_filter (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .window_i             (window),
        .row_i                (act_quarter_i),
        .bias_row_i           (side_products_q.row),
        .requant_row_i        (side_sums_q.row),
        .shift_i              (cfg_i.conv_shift),
        .conv_stride_i        (cfg_i.shape.conv_stride),
        .conv_filters_i       (cfg_i.shape.conv_filters),
        .param_wr_i           (param_wr_i),
        .shared_weights_i     (shared_weights),
        .shared_bias_i        (shared_bias),
        .shared_weight_error_i(shared_weight_parity),
        .shared_bias_error_i  (shared_bias_parity),
        .bank_weights_o       (bank_weights[f]),
        .bank_bias_o          (bank_bias[f]),
        .bank_weight_error_o  (bank_weight_error[f]),
        .bank_bias_error_o    (bank_bias_error[f]),
        .out_o                (out_o[f*ConvOutSize+:ConvOutSize]),
        .weight_error_o       (weight_error[f]),
        .bias_error_o         (bias_error[f]),
        .shared_weight_error_o(shared_weight_error[f]),
        .shared_bias_error_o  (shared_bias_error[f]),
        .products_error_o     (products_error[f*ConvOutSize+:ConvOutSize]),
        .sums_error_o         (sums_error[f*ConvOutSize+:ConvOutSize]),
        .out_error_o          (filter_out_error[f]),
        .tmr_mismatch_o       (filter_mismatch[f])
    );
  end

  assign unused_banks = ^{
          bank_weights[NumFilters-1:Stride1Filters],
          bank_bias[NumFilters-1:Stride1Filters],
          bank_weight_error[NumFilters-1:Stride1Filters],
          bank_bias_error[NumFilters-1:Stride1Filters]
      };

  assign out_error = |filter_out_error;

  // errors of the words read, gathered at the address of each word
  always_comb begin
    for (int f = 0; f < NumFilters; f++) begin
      weight_read_error[f*Taps+:Taps] = weight_error[f];
      bias_read_error[f] = bias_error[f];
      for (int u = 0; u < NumFilters; u++) begin
        if (u != f && unit_filter(1'b0, u) == f && f < Stride1Filters) begin
          weight_read_error[f*Taps+:Taps] |= shared_weight_error[u];
          bias_read_error[f] |= shared_bias_error[u];
        end
      end
    end
  end

  // parity hits per stage
  assign weight_hit = act_valid_i && |weight_read_error;
  assign bias_hit = side_products_q.valid && |bias_read_error;
  assign hit_products = weight_hit || (act_valid_i && line_error);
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
          ParamAddrWidth'(first_set_index(FirstSetWidth'(weight_read_error)));
    end else if (bias_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr = ParamAddrWidth'(ParamConvBiasBase) +
          ParamAddrWidth'(first_set_index(FirstSetWidth'(bias_read_error)));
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
    events_o.tmr_mismatch = |mismatch || |filter_mismatch;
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
          cfg_i.period_len,
          cfg_i.anomaly_mode,
          cfg_i.dec_dense_shift,
          cfg_i.dec_conv_shift,
          cfg_i.shape.latents,
          cfg_i.shape.dec_filters,
          cfg_i.dead_mask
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

  // Words that the shape reads in a step. The filter units take the shape one cycle
  // after the register file.
  function automatic logic word_read(input logic conv_stride,
                                     input logic [FilterCountWidth-1:0] conv_filters,
                                     input logic [ParamAddrWidth-1:0] addr,
                                     input logic [PhaseWidth-1:0] step);
    int unsigned filter;
    if (32'(addr) >= ParamConvBiasBase) filter = 32'(addr) - ParamConvBiasBase;
    else filter = (32'(addr) - ParamConvWeightBase) / Taps;
    if (32'(addr) < ParamConvWeightBase || filter >= NumFilters) return 1'b0;
    if (filter > 32'(conv_filters)) return 1'b0;
    return conv_stride || (filter < Stride1Filters && step != '0);
  endfunction

  // a parity report names a word that the shape read in the step of the hit
  a_report_read :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni, 2) == 3'b111 && param_hit_o.valid
                   |-> word_read($past(cfg_i.shape.conv_stride, 2),
                                 $past(cfg_i.shape.conv_filters, 2), param_hit_o.addr,
                                 (32'(param_hit_o.addr) < ParamConvBiasBase)
                                     ? $past(act_quarter_i) : $past(side_products_q.row)));

  // stride 1 step 0 leaves with all outputs 0 unless an output register fails parity
  a_stride1_step0_zero :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   $past(rst_ni, 2) == 3'b111 && out_valid_o && out_row_o == FirstRow
                   && !$past(cfg_i.shape.conv_stride, 2)
                   |-> out_o == '0 || out_error);
  // verilog_format: on
`endif

endmodule
