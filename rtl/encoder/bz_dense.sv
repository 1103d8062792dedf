module bz_dense
  import bz_pkg::*;
(
    input  logic                                                     clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic          [                    2:0]                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [     ConvRowOutputs-1:0][   ActWidth-1:0] in_i,
    input  logic          [$clog2(ConvOutSize)-1:0]                  in_row_i,
    input  logic                                                     in_valid_i,
    input  logic                                                     in_suspect_i,
    // only dense_shift is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t                                                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_param_wr_t                                             param_wr_i,
    output bz_param_hit_t                                            param_hit_o,
    output logic          [         NumLatents-1:0][LatentWidth-1:0] latents_o,
    output logic                                                     latents_valid_o,
    output logic                                                     latents_suspect_o,
    output bz_events_t                                               events_o
);

  localparam int unsigned RowWidth = $clog2(ConvOutSize);
  localparam int unsigned ColumnWidth = $clog2(ConvOutSize);
  localparam int unsigned FilterWidth = $clog2(NumFilters);
  localparam int unsigned LatentIndexWidth = $clog2(NumLatents);
  localparam int unsigned InputIndexWidth = $clog2(ConvRowOutputs);
  localparam int unsigned ProductWidth = WeightWidth + ActWidth;
  localparam int unsigned TreeGroup = 8;
  localparam int unsigned Partials = ConvRowOutputs / TreeGroup;
  localparam int unsigned PartialWidth = ProductWidth + $clog2(TreeGroup);
  localparam int unsigned RowSumWidth = PartialWidth + $clog2(Partials);
  localparam int unsigned RoundWidth = DenseAccWidth + 1;
  localparam int unsigned WeightWords = NumLatents * DenseInputs;
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(ConvOutSize - 1);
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

  // lowest set bit of a request vector, returned as an index
  function automatic logic [InputIndexWidth-1:0] first_set(input logic [ConvRowOutputs-1:0] bits);
    logic [ ConvRowOutputs-1:0] onehot;
    logic [InputIndexWidth-1:0] index;
    onehot = bits & (~bits + 1'b1);
    index  = '0;
    for (int i = 0; i < ConvRowOutputs; i++) begin
      index |= onehot[i] ? InputIndexWidth'(i) : '0;
    end
    return index;
  endfunction

  function automatic logic [LatentIndexWidth-1:0] first_latent(input logic [NumLatents-1:0] bits);
    logic [NumLatents-1:0] onehot;
    logic [LatentIndexWidth-1:0] index;
    onehot = bits & (~bits + 1'b1);
    index  = '0;
    for (int i = 0; i < NumLatents; i++) begin
      index |= onehot[i] ? LatentIndexWidth'(i) : '0;
    end
    return index;
  endfunction

  // round half up, then clamp to the latent range
  function automatic logic [LatentWidth-1:0] requantize(input logic [DenseAccWidth-1:0] sum,
                                                        input logic [ShiftWidth-1:0] shift);
    logic signed [RoundWidth-1:0] value;
    logic signed [RoundWidth-1:0] rounded;
    logic [ShiftWidth-1:0] amount;
    value  = RoundWidth'($signed(sum));
    // any shift past the accumulator width gives the same result (0) as the width itself
    amount = (shift > ShiftWidth'(DenseAccWidth)) ? ShiftWidth'(DenseAccWidth) : shift;
    if (amount == '0) begin
      rounded = value;
    end else begin
      rounded = (value + (RoundWidth'(1) <<< (amount - 1'b1))) >>> amount;
    end
    if (rounded > RoundWidth'(LatentMax)) begin
      return LatentMax;
    end
    if (rounded < RoundWidth'(LatentMin)) begin
      return LatentMin;
    end
    return rounded[LatentWidth-1:0];
  endfunction

  // working parameters
  logic [WeightWords-1:0][WeightWidth-1:0] weight_words;
  logic [WeightWords-1:0] weight_errors;
  logic [NumLatents-1:0][BiasWidth-1:0] bias_words;
  logic [NumLatents-1:0] bias_errors;

  bz_param_bank #(
      .BaseAddr(ParamDenseWeightBase),
      .Count   (WeightWords),
      .Width   (WeightWidth)
  ) u_weight_bank (
      .clk_i     (clk_i),
      .param_wr_i(param_wr_i),
      .words_o   (weight_words),
      .error_o   (weight_errors)
  );

  bz_param_bank #(
      .BaseAddr(ParamDenseBiasBase),
      .Count   (NumLatents),
      .Width   (BiasWidth)
  ) u_bias_bank (
      .clk_i     (clk_i),
      .param_wr_i(param_wr_i),
      .words_o   (bias_words),
      .error_o   (bias_errors)
  );

  // weights of the incoming row
  logic [NumLatents-1:0][ConvRowOutputs-1:0][WeightWidth-1:0] row_weights;
  logic [NumLatents-1:0][ConvRowOutputs-1:0] row_errors;

  for (genvar k = 0; k < NumLatents; k++) begin : g_select_latent
    for (genvar e = 0; e < ConvRowOutputs; e++) begin : g_select_input
      localparam int unsigned Filter = e / ConvOutSize;
      localparam int unsigned Column = e % ConvOutSize;
      logic [ConvOutSize-1:0][WeightWidth-1:0] candidates;
      logic [ConvOutSize-1:0] candidate_errors;

      for (genvar r = 0; r < ConvOutSize; r++) begin : g_row
        localparam int unsigned Word =
            k * DenseInputs + Filter * ConvOutSize * ConvOutSize + r * ConvOutSize + Column;
        assign candidates[r] = weight_words[Word];
        assign candidate_errors[r] = weight_errors[Word];
      end

      assign row_weights[k][e] = candidates[in_row_i];
      assign row_errors[k][e]  = candidate_errors[in_row_i];
    end
  end

  // weight parity report
  logic [NumLatents-1:0] latent_has_error;
  logic [NumLatents-1:0][InputIndexWidth-1:0] latent_error_input;
  logic [LatentIndexWidth-1:0] error_latent;
  logic [InputIndexWidth-1:0] error_input;
  logic weight_error_used;
  bz_param_hit_t weight_hit;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      latent_has_error[k]   = |row_errors[k];
      latent_error_input[k] = first_set(row_errors[k]);
    end
    error_latent = first_latent(latent_has_error);
    error_input = latent_error_input[error_latent];
    weight_error_used = in_valid_i && (|latent_has_error);

    weight_hit.valid = weight_error_used;
    weight_hit.addr = ParamAddrWidth'(ParamDenseWeightBase) + ParamAddrWidth'({
      error_latent,
      error_input[InputIndexWidth-1-:FilterWidth],
      in_row_i,
      error_input[ColumnWidth-1:0]
    });
  end

  // products
  logic [NumLatents-1:0][ConvRowOutputs-1:0][ProductWidth-1:0] product_d;
  logic [NumLatents-1:0][ConvRowOutputs-1:0][ProductWidth-1:0] product_q;
  logic product_error;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      for (int e = 0; e < ConvRowOutputs; e++) begin
        product_d[k][e] = ProductWidth'($signed(row_weights[k][e])) *
            ProductWidth'($signed({1'b0, in_i[e]}));
      end
    end
  end

  bz_par_reg #(
      .Width(NumLatents * ConvRowOutputs * ProductWidth)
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
          suspect: in_suspect_i || (|latent_has_error)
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
  logic [NumLatents-1:0][Partials-1:0][PartialWidth-1:0] partial_d;
  logic [NumLatents-1:0][Partials-1:0][PartialWidth-1:0] partial_q;
  logic partial_error;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      for (int g = 0; g < Partials; g++) begin
        partial_d[k][g] = '0;
        for (int e = 0; e < TreeGroup; e++) begin
          partial_d[k][g] += PartialWidth'($signed(product_q[k][g*TreeGroup+e]));
        end
      end
    end
  end

  bz_par_reg #(
      .Width(NumLatents * Partials * PartialWidth)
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
  logic [NumLatents-1:0][RowSumWidth-1:0] row_sum_d;
  logic [NumLatents-1:0][RowSumWidth-1:0] row_sum_q;
  logic row_sum_error;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      row_sum_d[k] = '0;
      for (int g = 0; g < Partials; g++) begin
        row_sum_d[k] += RowSumWidth'($signed(partial_q[k][g]));
      end
    end
  end

  bz_par_reg #(
      .Width(NumLatents * RowSumWidth)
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
  logic [NumLatents-1:0][DenseAccWidth-1:0] acc_d;
  logic [NumLatents-1:0][DenseAccWidth-1:0] acc_q;
  logic acc_error;
  acc_ctl_t acc_ctl_d;
  acc_ctl_t acc_ctl_q;
  logic acc_ctl_mismatch;
  logic bias_error_used;
  logic acc_error_used;
  bz_param_hit_t bias_hit;

  assign first_row = row_sum_ctl_q.row == '0;
  assign bias_error_used = row_sum_ctl_q.valid && first_row && (|bias_errors);

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      acc_d[k] = (first_row ? DenseAccWidth'($signed(bias_words[k])) : acc_q[k]) +
          DenseAccWidth'($signed(row_sum_q[k]));
    end
  end

  bz_par_reg #(
      .Width(NumLatents * DenseAccWidth)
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
      acc_ctl_d.suspect = acc_ctl_d.suspect || (|bias_errors);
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

  logic [LatentIndexWidth-1:0] bias_error_latent;

  assign bias_error_latent = first_latent(bias_errors);
  assign bias_hit.valid = bias_error_used;
  assign bias_hit.addr = ParamAddrWidth'(ParamDenseBiasBase) + ParamAddrWidth'(bias_error_latent);

  // rounding and saturation
  logic [NumLatents-1:0][LatentWidth-1:0] latents_d;
  logic latents_error;
  out_ctl_t out_ctl_d;
  out_ctl_t out_ctl_q;
  logic out_ctl_mismatch;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      latents_d[k] = requantize(acc_q[k], cfg_i.dense_shift);
    end
  end

  bz_par_reg #(
      .Width(NumLatents * LatentWidth)
  ) u_latents_reg (
      .clk_i  (clk_i),
      .en_i   (acc_ctl_q.done),
      .d_i    (latents_d),
      .q_o    (latents_o),
      .error_o(latents_error)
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

  assign latents_valid_o   = out_ctl_q.valid;
  assign latents_suspect_o = out_ctl_q.suspect || latents_error;

  // parity report, weights ahead of biases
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

  // events
  assign acc_error_used = acc_error && ((row_sum_ctl_q.valid && !first_row) || acc_ctl_q.done);

  always_comb begin
    events_o = '0;
    events_o.parity_hit = weight_error_used || bias_error_used ||
        (product_ctl_q.valid && product_error) || (partial_ctl_q.valid && partial_error) ||
        (row_sum_ctl_q.valid && row_sum_error) || acc_error_used ||
        (out_ctl_q.valid && latents_error);
    events_o.tmr_mismatch = product_ctl_mismatch || partial_ctl_mismatch ||
        row_sum_ctl_mismatch || acc_ctl_mismatch || out_ctl_mismatch || hit_mismatch;
  end

`ifndef SYNTHESIS
  // rows of a slot arrive in order on consecutive cycles
  a_row_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      in_valid_i && in_row_i != '0 |-> $past(
      in_valid_i
  ) && $past(
      in_row_i
  ) == in_row_i - 1'b1);

  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      in_valid_i && in_row_i == LastRow |-> ##5 latents_valid_o);

  a_one_per_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latents_valid_o |=> !latents_valid_o ##1 !latents_valid_o ##1 !latents_valid_o);

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |->
      param_hit_o.addr >= ParamAddrWidth'(ParamDenseWeightBase) &&
      param_hit_o.addr < ParamAddrWidth'(ParamDenseBiasBase + NumLatents));
`endif

endmodule
