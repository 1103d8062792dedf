module bz_dense_latent
  import bz_pkg::*;
#(
    parameter int unsigned Latent = 0
) (
    input  logic                                                  clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic          [                    2:0]               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [     ConvRowOutputs-1:0][ActWidth-1:0] in_i,
    input  logic          [$clog2(ConvOutSize)-1:0]               in_row_i,
    input  logic                                                  in_valid_i,
    input  logic                                                  in_suspect_i,
    input  logic          [         ShiftWidth-1:0]               dense_shift_i,
    // dec_filters is the decoder's
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_shape_t                                             shape_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_param_wr_t                                          param_wr_i,
    output bz_param_hit_t                                         param_hit_o,
    output logic          [        LatentWidth-1:0]               latent_o,
    output logic                                                  latent_valid_o,
    output logic                                                  latent_suspect_o,
    output bz_events_t                                            events_o
);

  localparam int unsigned RowWidth = $clog2(ConvOutSize);
  localparam int unsigned ColumnWidth = $clog2(ConvOutSize);
  localparam int unsigned FilterWidth = $clog2(NumFilters);
  localparam int unsigned InputIndexWidth = $clog2(ConvRowOutputs);
  localparam int unsigned WordIndexWidth = $clog2(DenseInputs);
  localparam int unsigned ProductWidth = WeightWidth + ActWidth;
  localparam int unsigned TreeGroup = 8;
  localparam int unsigned Partials = ConvRowOutputs / TreeGroup;
  localparam int unsigned PartialWidth = ProductWidth + $clog2(TreeGroup);
  localparam int unsigned RowSumWidth = PartialWidth + $clog2(Partials);
  localparam int unsigned WeightBase = ParamDenseWeightBase + Latent * DenseInputs;
  localparam int unsigned BiasAddr = ParamDenseBiasBase + Latent;
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(ConvOutSize - 1);
  localparam logic [ConvOutSize-1:0] FirstRowSelect = ConvOutSize'(1);
  localparam logic signed [LatentWidth-1:0] LatentMax = {1'b0, {(LatentWidth - 1) {1'b1}}};
  localparam logic signed [LatentWidth-1:0] LatentMin = {1'b1, {(LatentWidth - 1) {1'b0}}};

  typedef struct packed {
    logic valid;
    logic [RowWidth-1:0] row;
    logic suspect;
  } row_ctl_t;

  typedef struct packed {
    logic done;
    logic suspect;
  } acc_ctl_t;

  typedef struct packed {
    logic valid;
    logic suspect;
  } out_ctl_t;

  typedef struct packed {
    logic conv_stride;
    logic [FilterCountWidth-1:0] conv_filters;
    logic [LatentCountWidth-1:0] latents;
    logic [LatentBitsWidth-1:0] latent_bits;
  } shape_copy_t;

  localparam shape_copy_t ShapeCopyReset = '{
      conv_stride: ShapeReset.conv_stride,
      conv_filters: ShapeReset.conv_filters,
      latents: ShapeReset.latents,
      latent_bits: ShapeReset.latent_bits
  };

  // bounds of the signed W-bit range, sign-extended to the latent register
  typedef struct packed {
    logic [DenseAccWidth-1:0] upper_mask;
    logic [LatentWidth-1:0]   max;
    logic [LatentWidth-1:0]   min;
  } range_t;

  // Round half up and clamp to the W-bit range. The shift is made first and the last bit
  // shifted out is added after it, which keeps the carry to the latent bits. A shift past
  // the accumulator width leaves the sign and its round bit, so the result is 0. The bounds
  // come decoded from the registered shape copy, so the width adds no logic in series
  // with the shift.
  function automatic logic [LatentWidth-1:0] requantize(input logic [DenseAccWidth-1:0] sum,
                                                        input logic [ShiftWidth-1:0] shift,
                                                        input range_t bounds);
    logic signed [DenseAccWidth:0] extended;
    logic [DenseAccWidth-1:0] shifted;
    logic round_up;
    logic outside;
    extended = $signed({sum, 1'b0}) >>> shift;
    shifted  = extended[DenseAccWidth:1];
    round_up = extended[0];
    outside  = |((shifted ^{DenseAccWidth{shifted[DenseAccWidth-1]}}) & bounds.upper_mask);
    if (outside) begin
      return shifted[DenseAccWidth-1] ? bounds.min : bounds.max;
    end
    if (round_up && shifted[LatentWidth-1:0] == bounds.max) begin
      return bounds.max;
    end
    return shifted[LatentWidth-1:0] + LatentWidth'(round_up);
  endfunction

  logic rst_voted_n;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_voted_n)
  );

  // local copy of the shape
  shape_copy_t shape_d;
  shape_copy_t shape_q;
  logic shape_mismatch;
  logic [NumLatents-1:0] latents_in_use;
  logic latent_used;

  assign shape_d = '{
          conv_stride: shape_i.conv_stride,
          conv_filters: shape_i.conv_filters,
          latents: shape_i.latents,
          latent_bits: shape_i.latent_bits
      };

  bz_tmr_reg #(
      .T(shape_copy_t),
      .ResetValue(ShapeCopyReset)
  ) u_shape (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (shape_d),
      .q_o       (shape_q),
      .mismatch_o(shape_mismatch)
  );

  assign latents_in_use = in_use_mask(shape_q.latents);
  assign latent_used = latents_in_use[Latent];

  // Lanes of each row that carry a convolution output. The others multiply a zero input,
  // so their weights and select copies are neither checked nor reported.
  logic [ConvOutSize-1:0][ConvRowOutputs-1:0] row_lanes_used;
  logic [ConvRowOutputs-1:0] lane_used;

  always_comb begin
    for (int r = 0; r < ConvOutSize; r++) begin
      for (int e = 0; e < ConvRowOutputs; e++) begin
        row_lanes_used[r][e] = latent_used &&
            conv_lane_used(shape_q.conv_stride, shape_q.conv_filters, r, e);
      end
    end
  end

  assign lane_used = row_lanes_used[in_row_i];

  // working parameters of this latent
  logic [DenseInputs-1:0][WeightWidth-1:0] weight_words;
  logic [DenseInputs-1:0] weight_errors;
  logic weight_bank_mismatch;
  logic bias_bank_mismatch;
  logic [BiasWidth-1:0] bias_word;
  logic bias_error;

  bz_param_bank #(
      .BaseAddr(WeightBase),
      .Count   (DenseInputs),
      .Width   (WeightWidth)
  ) u_weight_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (weight_words),
      .error_o   (weight_errors),
      .mismatch_o(weight_bank_mismatch)
  );

  bz_param_bank #(
      .BaseAddr(BiasAddr),
      .Count   (1),
      .Width   (BiasWidth)
  ) u_bias_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (bias_word),
      .error_o   (bias_error),
      .mismatch_o(bias_bank_mismatch)
  );

  // Row select for the next cycle. The rows of a slot come in order on consecutive cycles
  // and a slot starts with row 0, so the row in use is known one cycle ahead.
  logic [ConvOutSize-1:0] row_onehot;
  logic [ConvOutSize-1:0] next_select;

  assign row_onehot  = FirstRowSelect << in_row_i;
  assign next_select = (in_valid_i && in_row_i != LastRow) ? row_onehot << 1 : FirstRowSelect;

  // Each filter group has its own one-hot copy of the select, placed with its multipliers.
  // A copy that differs from the row in use, which includes one that is not one-hot after
  // an upset, flags the slot.
  logic [ConvRowOutputs-1:0][WeightWidth-1:0] row_weights;
  logic [ConvRowOutputs-1:0] row_errors;
  logic [ConvRowOutputs-1:0] row_errors_used;
  logic [NumFilters-1:0][ConvOutSize-1:0] select_wrong;

  for (genvar f = 0; f < NumFilters; f++) begin : g_filter
    (* keep *) logic [ConvOutSize-1:0] select_q;

    (* keep *) always_ff @(posedge clk_i or negedge rst_voted_n) begin
      if (!rst_voted_n) begin
        select_q <= FirstRowSelect;
      end else begin
        select_q <= next_select;
      end
    end

    for (genvar r = 0; r < ConvOutSize; r++) begin : g_row
      assign select_wrong[f][r] = select_q != (FirstRowSelect << r);
    end

    for (genvar c = 0; c < ConvOutSize; c++) begin : g_column
      logic [WeightWidth-1:0] weight;
      logic error;

      always_comb begin
        weight = '0;
        error  = 1'b0;
        for (int r = 0; r < ConvOutSize; r++) begin
          if (select_q[r]) begin
            weight |= weight_words[f*ConvOutSize*ConvOutSize+r*ConvOutSize+c];
            error |= weight_errors[f*ConvOutSize*ConvOutSize+r*ConvOutSize+c];
          end
        end
      end

      assign row_weights[f*ConvOutSize+c] = weight;
      assign row_errors[f*ConvOutSize+c]  = error;
    end
  end

  // weight parity report
  logic [ConvOutSize-1:0] row_select_error;
  logic [ConvOutSize-1:0] row_weight_error;
  logic select_error_used;
  logic weight_error_used;
  logic [InputIndexWidth-1:0] error_input;
  logic [WordIndexWidth-1:0] error_word;
  bz_param_hit_t weight_hit;

  // The row arrives late and reaches the events output without a register, so both
  // checks are made for every row from registered state and the row only selects one.
  always_comb begin
    for (int r = 0; r < ConvOutSize; r++) begin
      row_weight_error[r] = |(row_errors & row_lanes_used[r]);
      row_select_error[r] = 1'b0;
      for (int f = 0; f < NumFilters; f++) begin
        row_select_error[r] |= select_wrong[f][r] && row_lanes_used[r][f*ConvOutSize];
      end
    end
  end

  assign row_errors_used = row_errors & lane_used;
  assign select_error_used = in_valid_i && row_select_error[in_row_i];
  assign weight_error_used = in_valid_i && row_weight_error[in_row_i];
  assign error_input = InputIndexWidth'(first_set_index(FirstSetWidth'(row_errors_used)));
  assign error_word = {
    error_input[InputIndexWidth-1-:FilterWidth], in_row_i, error_input[ColumnWidth-1:0]
  };
  assign weight_hit.valid = weight_error_used;
  assign weight_hit.addr = ParamAddrWidth'(WeightBase) + ParamAddrWidth'(error_word);

  // products
  logic [ConvRowOutputs-1:0][ProductWidth-1:0] product_d;
  logic [ConvRowOutputs-1:0][ProductWidth-1:0] product_q;
  logic product_error;

  always_comb begin
    for (int e = 0; e < ConvRowOutputs; e++) begin
      product_d[e] = ProductWidth'($signed(row_weights[e])) *
          ProductWidth'($signed({1'b0, in_i[e]}));
    end
  end

  bz_par_reg #(
      .Width(ConvRowOutputs * ProductWidth)
  ) u_product_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (product_d),
      .q_o    (product_q),
      .error_o(product_error)
  );

  row_ctl_t product_ctl_d;
  row_ctl_t product_ctl_q;
  logic product_ctl_mismatch;

  assign product_ctl_d = '{
          valid: in_valid_i,
          row: in_row_i,
          suspect: in_suspect_i || (|row_errors_used) || select_error_used
      };

  bz_tmr_reg #(
      .T(row_ctl_t),
      .ResetValue('0)
  ) u_product_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (product_ctl_d),
      .q_o       (product_ctl_q),
      .mismatch_o(product_ctl_mismatch)
  );

  // adder tree, first stage
  logic [Partials-1:0][PartialWidth-1:0] partial_d;
  logic [Partials-1:0][PartialWidth-1:0] partial_q;
  logic partial_error;

  always_comb begin
    for (int g = 0; g < Partials; g++) begin
      partial_d[g] = '0;
      for (int e = 0; e < TreeGroup; e++) begin
        partial_d[g] += PartialWidth'($signed(product_q[g*TreeGroup+e]));
      end
    end
  end

  bz_par_reg #(
      .Width(Partials * PartialWidth)
  ) u_partial_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (partial_d),
      .q_o    (partial_q),
      .error_o(partial_error)
  );

  row_ctl_t partial_ctl_d;
  row_ctl_t partial_ctl_q;
  logic partial_ctl_mismatch;

  assign partial_ctl_d = '{
          valid: product_ctl_q.valid,
          row: product_ctl_q.row,
          suspect: product_ctl_q.suspect || product_error
      };

  bz_tmr_reg #(
      .T(row_ctl_t),
      .ResetValue('0)
  ) u_partial_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (partial_ctl_d),
      .q_o       (partial_ctl_q),
      .mismatch_o(partial_ctl_mismatch)
  );

  // adder tree, second stage
  logic [RowSumWidth-1:0] row_sum_d;
  logic [RowSumWidth-1:0] row_sum_q;
  logic row_sum_error;

  always_comb begin
    row_sum_d = '0;
    for (int g = 0; g < Partials; g++) begin
      row_sum_d += RowSumWidth'($signed(partial_q[g]));
    end
  end

  bz_par_reg #(
      .Width(RowSumWidth)
  ) u_row_sum_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (row_sum_d),
      .q_o    (row_sum_q),
      .error_o(row_sum_error)
  );

  row_ctl_t row_sum_ctl_d;
  row_ctl_t row_sum_ctl_q;
  logic row_sum_ctl_mismatch;

  assign row_sum_ctl_d = '{
          valid: partial_ctl_q.valid,
          row: partial_ctl_q.row,
          suspect: partial_ctl_q.suspect || partial_error
      };

  bz_tmr_reg #(
      .T(row_ctl_t),
      .ResetValue('0)
  ) u_row_sum_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (row_sum_ctl_d),
      .q_o       (row_sum_ctl_q),
      .mismatch_o(row_sum_ctl_mismatch)
  );

  // accumulation over the four rows, bias loaded with row 0
  logic first_row;
  logic [DenseAccWidth-1:0] acc_d;
  logic [DenseAccWidth-1:0] acc_q;
  logic acc_error;
  acc_ctl_t acc_ctl_d;
  acc_ctl_t acc_ctl_q;
  logic acc_ctl_mismatch;
  logic bias_error_used;
  logic acc_error_used;
  bz_param_hit_t bias_hit;

  assign first_row = row_sum_ctl_q.row == '0;
  assign bias_error_used = row_sum_ctl_q.valid && first_row && bias_error && latent_used;

  always_comb begin
    acc_d = (first_row ? DenseAccWidth'($signed(bias_word)) : acc_q) +
        DenseAccWidth'($signed(row_sum_q));
  end

  bz_par_reg #(
      .Width(DenseAccWidth)
  ) u_acc_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (acc_d),
      .q_o    (acc_q),
      .error_o(acc_error)
  );

  // a slot's suspect starts over with its row 0
  always_comb begin
    acc_ctl_d.done = row_sum_ctl_q.valid && (row_sum_ctl_q.row == LastRow);
    acc_ctl_d.suspect = row_sum_ctl_q.suspect || row_sum_error;
    if (first_row) begin
      acc_ctl_d.suspect = acc_ctl_d.suspect || (bias_error && latent_used);
    end else begin
      acc_ctl_d.suspect = acc_ctl_d.suspect || acc_ctl_q.suspect || acc_error;
    end
  end

  bz_tmr_reg #(
      .T(acc_ctl_t),
      .ResetValue('0)
  ) u_acc_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (acc_ctl_d),
      .q_o       (acc_ctl_q),
      .mismatch_o(acc_ctl_mismatch)
  );

  assign bias_hit.valid = bias_error_used;
  assign bias_hit.addr  = ParamAddrWidth'(BiasAddr);

  // Local copy of the shift setting, one cycle behind the register file. Settings change
  // only in the configuration state, where every slot in flight is flagged anyway.
  logic [ShiftWidth-1:0] shift_q;
  logic shift_mismatch;

  bz_tmr_reg #(
      .T(logic [ShiftWidth-1:0]),
      .ResetValue(DenseShiftReset)
  ) u_shift (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (dense_shift_i),
      .q_o       (shift_q),
      .mismatch_o(shift_mismatch)
  );

  // W-bit range from the shape copy, the sign bit W-1 and everything above it
  range_t latent_range;
  logic [LatentWidth-1:0] latent_width;

  assign latent_width = LatentWidth'(LatentWidth) - LatentWidth'(shape_q.latent_bits);
  assign latent_range.upper_mask = {DenseAccWidth{1'b1}} << (latent_width - 1'b1);
  assign latent_range.max = LatentMax >> shape_q.latent_bits;
  assign latent_range.min = LatentMin >>> shape_q.latent_bits;

  // rounding and saturation, a latent not in use gives 0
  logic [LatentWidth-1:0] latent_d;
  logic latent_error;
  out_ctl_t out_ctl_d;
  out_ctl_t out_ctl_q;
  logic out_ctl_mismatch;

  assign latent_d = latent_used ? requantize(acc_q, shift_q, latent_range) : '0;

  bz_par_reg #(
      .Width(LatentWidth)
  ) u_latent_reg (
      .clk_i  (clk_i),
      .en_i   (acc_ctl_q.done),
      .d_i    (latent_d),
      .q_o    (latent_o),
      .error_o(latent_error)
  );

  assign out_ctl_d = '{valid: acc_ctl_q.done, suspect: acc_ctl_q.suspect || acc_error};

  bz_tmr_reg #(
      .T(out_ctl_t),
      .ResetValue('0)
  ) u_out_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (out_ctl_d),
      .q_o       (out_ctl_q),
      .mismatch_o(out_ctl_mismatch)
  );

  assign latent_valid_o   = out_ctl_q.valid;
  assign latent_suspect_o = out_ctl_q.suspect || latent_error;

  // parity report, weights ahead of the bias
  bz_param_hit_t hit_d;
  logic hit_mismatch;

  assign hit_d = weight_hit.valid ? weight_hit : bias_hit.valid ? bias_hit : '0;

  bz_tmr_reg #(
      .T(bz_param_hit_t),
      .ResetValue('0)
  ) u_hit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (hit_d),
      .q_o       (param_hit_o),
      .mismatch_o(hit_mismatch)
  );

  // events, a wrong select copy counts with the parity hits
  assign acc_error_used = acc_error && ((row_sum_ctl_q.valid && !first_row) || acc_ctl_q.done);

  always_comb begin
    events_o = '0;
    events_o.parity_hit = weight_error_used || bias_error_used || select_error_used ||
        (product_ctl_q.valid && product_error) || (partial_ctl_q.valid && partial_error) ||
        (row_sum_ctl_q.valid && row_sum_error) || acc_error_used ||
        (out_ctl_q.valid && latent_error);
    events_o.tmr_mismatch = product_ctl_mismatch || partial_ctl_mismatch ||
        row_sum_ctl_mismatch || acc_ctl_mismatch || out_ctl_mismatch || shift_mismatch ||
        shape_mismatch || hit_mismatch || weight_bank_mismatch || bias_bank_mismatch;
  end

`ifndef SYNTHESIS
  // the select copies hold the row in use unless one is upset
  logic [ConvOutSize-1:0] expected_select;

  always_ff @(posedge clk_i or negedge rst_voted_n) begin
    if (!rst_voted_n) begin
      expected_select <= FirstRowSelect;
    end else begin
      expected_select <= next_select;
    end
  end

  a_row_predicted :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      in_valid_i |-> row_onehot == expected_select);

  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      in_valid_i && in_row_i == LastRow |-> ##5 latent_valid_o);

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |->
      (param_hit_o.addr >= ParamAddrWidth'(WeightBase) &&
       param_hit_o.addr < ParamAddrWidth'(WeightBase + DenseInputs)) ||
      param_hit_o.addr == ParamAddrWidth'(BiasAddr));

  // a reported word is one that the shape reads
  logic [ParamAddrWidth-1:0] hit_offset;
  int unsigned hit_lane;
  int unsigned hit_step;

  always_comb begin
    hit_offset = param_hit_o.addr - ParamAddrWidth'(WeightBase);
    hit_lane = 32'(hit_offset) / (ConvOutSize * ConvOutSize) * ConvOutSize +
        32'(hit_offset) % ConvOutSize;
    hit_step = 32'(hit_offset) / ConvOutSize % ConvOutSize;
  end

  // verilog_format: off
  a_hit_latent_used :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   param_hit_o.valid |-> $past(latent_used));

  a_hit_word_read :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   param_hit_o.valid && param_hit_o.addr != ParamAddrWidth'(BiasAddr)
                   |-> conv_lane_used($past(shape_q.conv_stride), $past(shape_q.conv_filters),
                                      hit_step, hit_lane));

  // a latent leaves inside the signed range of the width it was saturated to
  logic [LatentBitsWidth-1:0] saturated_bits;
  int latent_limit;

  always_ff @(posedge clk_i) begin
    saturated_bits <= shape_q.latent_bits;
  end

  assign latent_limit = 1 << (LatentWidth - 1 - int'(saturated_bits));

  a_latent_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   latent_valid_o && !latent_error |->
                   int'($signed(latent_o)) >= -latent_limit &&
                   int'($signed(latent_o)) < latent_limit);

  // a latent not in use leaves as 0
  a_unused_zero :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   latent_valid_o && !latent_error && !$past(latent_used) |-> latent_o == '0);
  // verilog_format: on
`endif

endmodule
