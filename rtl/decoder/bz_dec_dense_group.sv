module bz_dec_dense_group
  import bz_pkg::*;
#(
    parameter int unsigned Filter = 0
) (
    input  logic                                                          clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            [                    2:0]                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  bz_dec_latents_t                                               latents_i,
    input  logic            [         ShiftWidth-1:0]                     shift_i,
    // the convolution fields of the shape are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_shape_t                                                     shape_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_param_wr_t                                                  param_wr_i,
    output bz_param_hit_t                                                 param_hit_o,
    output logic            [        ConvOutSize-1:0][DecHiddenWidth-1:0] hidden_o,
    output logic            [$clog2(ConvOutSize)-1:0]                     hidden_row_o,
    output logic                                                          hidden_valid_o,
    output logic                                                          hidden_suspect_o,
    output logic                                                          used_o,
    output bz_events_t                                                    events_o
);

  localparam int unsigned RowWidth = $clog2(ConvOutSize);
  localparam int unsigned Outputs = ConvOutSize;
  localparam int unsigned OutputWidth = $clog2(Outputs);
  localparam int unsigned Products = Outputs * NumLatents;
  localparam int unsigned ProductIndexWidth = $clog2(Products);
  localparam int unsigned RowWords = Products;
  localparam int unsigned WeightCount = ConvOutSize * RowWords;
  localparam int unsigned BiasCount = ConvOutSize * Outputs;
  localparam int unsigned ProductWidth = WeightWidth + LatentWidth;
  localparam int unsigned TreeGroup = 8;
  localparam int unsigned Partials = NumLatents / TreeGroup;
  localparam int unsigned PartialWidth = ProductWidth + $clog2(TreeGroup);
  localparam int unsigned WeightBase = DecWeightBase + Filter * WeightCount;
  localparam int unsigned BiasBase = DecBiasBase + Filter * BiasCount;
  localparam logic [RowWidth-1:0] LastRow = RowWidth'(ConvOutSize - 1);
  localparam logic [ConvOutSize-1:0] FirstRowSelect = ConvOutSize'(1);
  localparam logic [DecHiddenWidth-1:0] HiddenMax = '1;

  typedef struct packed {
    logic valid;
    logic [RowWidth-1:0] row;
  } in_ctl_t;

  typedef struct packed {
    logic [LatentCountWidth-1:0] latents;
    logic [FilterCountWidth-1:0] dec_filters;
  } shape_t;

  localparam shape_t ShapeCopyReset = '{
      latents: ShapeReset.latents,
      dec_filters: ShapeReset.dec_filters
  };

  typedef struct packed {
    logic valid;
    logic [RowWidth-1:0] row;
    logic suspect;
  } row_ctl_t;

  // ReLU, round half up and clamp to 8 bits. The shift is made first and the last bit
  // shifted out is added after it, as in the encoder's dense layer. A shift past the
  // sum width leaves 0.
  function automatic logic [DecHiddenWidth-1:0] requantize(input logic [DecDenseAccWidth-1:0] sum,
                                                           input logic [ShiftWidth-1:0] shift);
    logic [DecDenseAccWidth-1:0] positive;
    logic [DecDenseAccWidth:0] extended;
    logic [DecDenseAccWidth-1:0] shifted;
    logic round_up;
    positive = sum[DecDenseAccWidth-1] ? '0 : sum;
    extended = {positive, 1'b0} >> shift;
    shifted  = extended[DecDenseAccWidth:1];
    round_up = extended[0];
    if (shifted[DecDenseAccWidth-1:DecHiddenWidth] != '0) begin
      return HiddenMax;
    end
    if (round_up && shifted[DecHiddenWidth-1:0] == HiddenMax) begin
      return HiddenMax;
    end
    return shifted[DecHiddenWidth-1:0] + DecHiddenWidth'(round_up);
  endfunction

  logic rst_voted_n;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_voted_n)
  );

  // local copy of the shape, one cycle behind the register file
  shape_t shape_d;
  shape_t shape_q;
  logic shape_mismatch;
  logic [NumLatents-1:0] latent_used;
  logic [NumFilters-1:0] filter_used;

  assign shape_d = '{latents: shape_i.latents, dec_filters: shape_i.dec_filters};

  bz_tmr_reg #(
      .T(shape_t),
      .ResetValue(ShapeCopyReset)
  ) u_shape (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (shape_d),
      .q_o       (shape_q),
      .mismatch_o(shape_mismatch)
  );

  // Weights of latents past the shape multiply a latent of 0 and are not checked. The
  // group's outputs are forced to 0 outside it when the group is not in use.
  assign latent_used = in_use_mask(shape_q.latents);
  assign filter_used = NumFilters'(in_use_mask(LatentCountWidth'(shape_q.dec_filters)));
  assign used_o = filter_used[Filter];

  // working parameters of this filter
  logic [WeightCount-1:0][WeightWidth-1:0] weight_words;
  logic [WeightCount-1:0] weight_errors;
  logic weight_bank_mismatch;
  logic [BiasCount-1:0][BiasWidth-1:0] bias_words;
  logic [BiasCount-1:0] bias_errors;
  logic bias_bank_mismatch;

  bz_param_bank #(
      .BaseAddr(WeightBase),
      .Count   (WeightCount),
      .Width   (WeightWidth),
      .Map     (DecoderMap)
  ) u_weight_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (weight_words),
      .error_o   (weight_errors),
      .mismatch_o(weight_bank_mismatch)
  );

  bz_param_bank #(
      .BaseAddr(BiasBase),
      .Count   (BiasCount),
      .Width   (BiasWidth),
      .Map     (DecoderMap)
  ) u_bias_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (bias_words),
      .error_o   (bias_errors),
      .mismatch_o(bias_bank_mismatch)
  );

  // latents, held for the four rows of the slot
  logic [NumLatents-1:0][LatentWidth-1:0] latents_q;
  logic latent_error;

  bz_par_reg #(
      .Width(NumLatents * LatentWidth)
  ) u_latent_reg (
      .clk_i  (clk_i),
      .en_i   (latents_i.valid),
      .d_i    (latents_i.latents),
      .q_o    (latents_q),
      .error_o(latent_error)
  );

  // row in use, row 0 in the cycle after the latents
  in_ctl_t in_ctl_d;
  in_ctl_t in_ctl_q;
  logic in_ctl_mismatch;

  always_comb begin
    in_ctl_d = '0;
    if (latents_i.valid) begin
      in_ctl_d.valid = 1'b1;
    end else if (in_ctl_q.valid && in_ctl_q.row != LastRow) begin
      in_ctl_d.valid = 1'b1;
      in_ctl_d.row   = in_ctl_q.row + 1'b1;
    end
  end

  bz_tmr_reg #(
      .T(in_ctl_t),
      .ResetValue('0)
  ) u_in_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (in_ctl_d),
      .q_o       (in_ctl_q),
      .mismatch_o(in_ctl_mismatch)
  );

  // Row select for the next cycle. The four rows of a slot follow each other and a slot
  // starts with row 0, so the next row is known from the row in use.
  logic [ConvOutSize-1:0] row_onehot;
  logic [ConvOutSize-1:0] next_select;

  assign row_onehot = FirstRowSelect << in_ctl_q.row;
  assign next_select = (in_ctl_q.valid && in_ctl_q.row != LastRow) ? row_onehot << 1 :
      FirstRowSelect;

  // Each output has its own one-hot copy of the select, placed with its 16 multipliers.
  // A copy that differs from the row in use, which includes one that is not one-hot
  // after an upset, flags the row.
  logic [Products-1:0][WeightWidth-1:0] row_weights;
  logic [Products-1:0] row_errors;
  logic [Outputs-1:0] select_wrong;

  for (genvar j = 0; j < Outputs; j++) begin : g_output
    (* keep *) logic [ConvOutSize-1:0] select_q;

    (* keep *) always_ff @(posedge clk_i or negedge rst_voted_n) begin
      if (!rst_voted_n) begin
        select_q <= FirstRowSelect;
      end else begin
        select_q <= next_select;
      end
    end

    assign select_wrong[j] = select_q != row_onehot;

    for (genvar k = 0; k < NumLatents; k++) begin : g_latent
      logic [WeightWidth-1:0] weight;
      logic error;

      always_comb begin
        weight = '0;
        error  = 1'b0;
        for (int r = 0; r < ConvOutSize; r++) begin
          if (select_q[r]) begin
            weight |= weight_words[r*RowWords+j*NumLatents+k];
            error |= weight_errors[r*RowWords+j*NumLatents+k];
          end
        end
      end

      assign row_weights[j*NumLatents+k] = weight;
      assign row_errors[j*NumLatents+k]  = error && latent_used[k];
    end
  end

  // weight parity report, word 64i + 16j + k of the bank
  logic select_error_used;
  logic weight_error_used;
  logic [ProductIndexWidth-1:0] error_product;
  bz_param_hit_t weight_hit;

  assign select_error_used = in_ctl_q.valid && (|select_wrong);
  assign weight_error_used = in_ctl_q.valid && (|row_errors);
  assign error_product = ProductIndexWidth'(first_set_index(FirstSetWidth'(row_errors)));
  assign weight_hit.valid = weight_error_used;
  assign weight_hit.addr = ParamAddrWidth'(WeightBase) +
      ParamAddrWidth'({in_ctl_q.row, error_product});

  // products
  logic [Products-1:0][ProductWidth-1:0] product_d;
  logic [Products-1:0][ProductWidth-1:0] product_q;
  logic product_error;

  always_comb begin
    for (int j = 0; j < Outputs; j++) begin
      for (int k = 0; k < NumLatents; k++) begin
        product_d[j*NumLatents+k] = ProductWidth'($signed(row_weights[j*NumLatents+k])) *
            ProductWidth'($signed(latents_q[k]));
      end
    end
  end

  bz_par_reg #(
      .Width(Products * ProductWidth)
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
          valid: in_ctl_q.valid,
          row: in_ctl_q.row,
          suspect: latent_error || (|row_errors) || (|select_wrong)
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
  logic [Outputs-1:0][Partials-1:0][PartialWidth-1:0] partial_d;
  logic [Outputs-1:0][Partials-1:0][PartialWidth-1:0] partial_q;
  logic partial_error;

  always_comb begin
    for (int j = 0; j < Outputs; j++) begin
      for (int g = 0; g < Partials; g++) begin
        partial_d[j][g] = '0;
        for (int e = 0; e < TreeGroup; e++) begin
          partial_d[j][g] += PartialWidth'($signed(product_q[j*NumLatents+g*TreeGroup+e]));
        end
      end
    end
  end

  bz_par_reg #(
      .Width(Outputs * Partials * PartialWidth)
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

  // adder tree, second stage with the bias of the row
  logic [Outputs-1:0][BiasWidth-1:0] row_biases;
  logic [Outputs-1:0] row_bias_errors;
  logic [OutputWidth-1:0] error_output;
  logic bias_error_used;
  bz_param_hit_t bias_hit;
  logic [Outputs-1:0][DecDenseAccWidth-1:0] sum_d;
  logic [Outputs-1:0][DecDenseAccWidth-1:0] sum_q;
  logic sum_error;

  always_comb begin
    for (int j = 0; j < Outputs; j++) begin
      row_biases[j] = bias_words[partial_ctl_q.row*Outputs+j];
      row_bias_errors[j] = bias_errors[partial_ctl_q.row*Outputs+j];
      sum_d[j] = DecDenseAccWidth'($signed(row_biases[j]));
      for (int g = 0; g < Partials; g++) begin
        sum_d[j] += DecDenseAccWidth'($signed(partial_q[j][g]));
      end
    end
  end

  assign bias_error_used = partial_ctl_q.valid && (|row_bias_errors);
  assign error_output = OutputWidth'(first_set_index(FirstSetWidth'(row_bias_errors)));
  assign bias_hit.valid = bias_error_used;
  assign bias_hit.addr = ParamAddrWidth'(BiasBase) +
      ParamAddrWidth'({partial_ctl_q.row, error_output});

  bz_par_reg #(
      .Width(Outputs * DecDenseAccWidth)
  ) u_sum_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (sum_d),
      .q_o    (sum_q),
      .error_o(sum_error)
  );

  row_ctl_t sum_ctl_d;
  row_ctl_t sum_ctl_q;
  logic sum_ctl_mismatch;

  assign sum_ctl_d = '{
          valid: partial_ctl_q.valid,
          row: partial_ctl_q.row,
          suspect: partial_ctl_q.suspect || partial_error || (|row_bias_errors)
      };

  bz_tmr_reg #(
      .T(row_ctl_t),
      .ResetValue('0)
  ) u_sum_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (sum_ctl_d),
      .q_o       (sum_ctl_q),
      .mismatch_o(sum_ctl_mismatch)
  );

  // Local copy of the shift setting, one cycle behind the register file. Settings change
  // only in the configuration state, where every slot in flight is flagged anyway.
  logic [ShiftWidth-1:0] shift_q;
  logic shift_mismatch;

  bz_tmr_reg #(
      .T(logic [ShiftWidth-1:0]),
      .ResetValue(DecDenseShiftReset)
  ) u_shift (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (shift_i),
      .q_o       (shift_q),
      .mismatch_o(shift_mismatch)
  );

  // ReLU, rounding and clamp
  logic [Outputs-1:0][DecHiddenWidth-1:0] hidden_d;
  logic hidden_error;

  always_comb begin
    for (int j = 0; j < Outputs; j++) begin
      hidden_d[j] = requantize(sum_q[j], shift_q);
    end
  end

  bz_par_reg #(
      .Width(Outputs * DecHiddenWidth)
  ) u_hidden_reg (
      .clk_i  (clk_i),
      .en_i   (sum_ctl_q.valid),
      .d_i    (hidden_d),
      .q_o    (hidden_o),
      .error_o(hidden_error)
  );

  row_ctl_t out_ctl_d;
  row_ctl_t out_ctl_q;
  logic out_ctl_mismatch;

  assign out_ctl_d = '{
          valid: sum_ctl_q.valid,
          row: sum_ctl_q.row,
          suspect: sum_ctl_q.suspect || sum_error
      };

  bz_tmr_reg #(
      .T(row_ctl_t),
      .ResetValue('0)
  ) u_out_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (out_ctl_d),
      .q_o       (out_ctl_q),
      .mismatch_o(out_ctl_mismatch)
  );

  assign hidden_valid_o   = out_ctl_q.valid;
  assign hidden_row_o     = out_ctl_q.row;
  assign hidden_suspect_o = out_ctl_q.valid && (out_ctl_q.suspect || hidden_error);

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

  // Events, a wrong select copy counts with the parity hits. The parity event is raised
  // from a register one cycle later, so that no path runs from the row selects through
  // the bank's parity to the event merge outside the group.
  logic parity_event_d;
  logic parity_event_q;
  logic parity_event_mismatch;

  assign parity_event_d = weight_error_used || bias_error_used || select_error_used ||
      (in_ctl_q.valid && latent_error) || (product_ctl_q.valid && product_error) ||
      (partial_ctl_q.valid && partial_error) || (sum_ctl_q.valid && sum_error) ||
      (out_ctl_q.valid && hidden_error);

  bz_tmr_reg #(
      .T(logic),
      .ResetValue(1'b0)
  ) u_parity_event (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (parity_event_d),
      .q_o       (parity_event_q),
      .mismatch_o(parity_event_mismatch)
  );

  always_comb begin
    events_o = '0;
    events_o.parity_hit = parity_event_q;
    events_o.tmr_mismatch = parity_event_mismatch || in_ctl_mismatch || product_ctl_mismatch ||
        partial_ctl_mismatch || sum_ctl_mismatch || out_ctl_mismatch || shift_mismatch ||
        hit_mismatch || weight_bank_mismatch || bias_bank_mismatch || shape_mismatch;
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
      in_ctl_q.valid |-> row_onehot == expected_select);

  // a new slot starts only after the last row of the one before
  a_slot_spacing :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latents_i.valid |-> !in_ctl_q.valid || in_ctl_q.row == LastRow);

  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      in_ctl_q.valid |-> ##4 hidden_valid_o && hidden_row_o == $past(
      in_ctl_q.row, 4
  ));

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |->
      param_hit_o.addr - ParamAddrWidth'(WeightBase) < ParamAddrWidth'(WeightCount) ||
      param_hit_o.addr - ParamAddrWidth'(BiasBase) < ParamAddrWidth'(BiasCount));

  // a weight is reported only for a latent in use
  a_weight_hit_latent :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      weight_hit.valid |-> latent_used[weight_hit.addr[LatentCountWidth-1:0]]);
`endif

endmodule
