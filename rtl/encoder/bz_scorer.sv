module bz_scorer
  import bz_pkg::*;
(
    input  logic                                               clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic          [              2:0]                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [   NumLatents-1:0][LatentWidth-1:0] latents_i,
    input  logic                                               latents_valid_i,
    input  logic                                               latents_suspect_i,
    input  logic          [ EsumRawWidth-1:0]                  esum_i,
    // only esum_shift and LATENTS are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t                                            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_param_wr_t                                       param_wr_i,
    output bz_param_hit_t                                      param_hit_o,
    output logic          [   NumLatents-1:0][LatentWidth-1:0] latents_o,
    output logic          [NumThresholds-1:0]                  anomaly_o,
    output logic          [   ScoreWidth-1:0]                  score_o,
    output logic          [    EsumWidth-1:0]                  esum_o,
    output logic                                               valid_o,
    output logic                                               suspect_o,
    output bz_events_t                                         events_o
);

  localparam int unsigned DistanceWidth = LatentWidth;
  localparam int unsigned SquareWidth = 2 * DistanceWidth;
  localparam int unsigned WeightedWidth = SquareWidth + InvVarWidth;
  localparam int unsigned DifferenceWidth = LatentWidth + 1;
  localparam int unsigned ThrLowWidth = ParamDataWidth;
  localparam int unsigned ThrHighWidth = ScoreWidth - ParamDataWidth;
  localparam int unsigned LatentIndexWidth = $clog2(NumLatents);
  localparam int unsigned ThrWordWidth = $clog2(2 * NumThresholds);
  localparam logic [EsumWidth-1:0] EsumMax = '1;

  // fields that ride along every stage
  typedef struct packed {
    logic [NumLatents-1:0][LatentWidth-1:0] latents;
    logic [EsumWidth-1:0] esum;
  } carry_t;

  typedef struct packed {
    logic [NumLatents-1:0][DistanceWidth-1:0] distance;
    carry_t carry;
  } distance_stage_t;

  typedef struct packed {
    logic [NumLatents-1:0][SquareWidth-1:0] square;
    carry_t carry;
  } square_stage_t;

  typedef struct packed {
    logic [NumLatents-1:0][WeightedWidth-1:0] weighted;
    carry_t carry;
  } weighted_stage_t;

  typedef struct packed {
    logic [ScoreWidth-1:0] score;
    carry_t carry;
  } score_stage_t;

  // the score rides beside the distance bits for the histogram
  typedef struct packed {
    logic [ScoreWidth-1:0] score;
    logic [NumThresholds-1:0] anomaly;
    carry_t carry;
  } result_stage_t;

  typedef struct packed {
    logic valid;
    logic suspect;
  } stage_ctl_t;

  // local copy of LATENTS
  logic [LatentCountWidth-1:0] latents_in_use_q;
  logic shape_mismatch;
  logic [NumLatents-1:0] latent_used;

  bz_tmr_reg #(
      .T(logic [LatentCountWidth-1:0]),
      .ResetValue(ShapeReset.latents)
  ) u_shape (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (cfg_i.shape.latents),
      .q_o       (latents_in_use_q),
      .mismatch_o(shape_mismatch)
  );

  assign latent_used = in_use_mask(latents_in_use_q);

  // working parameters
  logic [NumLatents-1:0][MeanWidth-1:0] mean_words;
  logic [NumLatents-1:0] mean_errors;
  logic [NumLatents-1:0][InvVarWidth-1:0] inv_var_words;
  logic [NumLatents-1:0] inv_var_errors;
  logic [NumThresholds-1:0][ScoreWidth-1:0] thresholds;
  logic [NumThresholds-1:0][1:0] threshold_errors;
  logic [NumThresholds-1:0][1:0] threshold_mismatch;
  logic [1:0] bank_mismatch;

  bz_param_bank #(
      .BaseAddr(ParamMeanBase),
      .Count   (NumLatents),
      .Width   (MeanWidth)
  ) u_mean_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (mean_words),
      .error_o   (mean_errors),
      .mismatch_o(bank_mismatch[0])
  );

  bz_param_bank #(
      .BaseAddr(ParamInvVarBase),
      .Count   (NumLatents),
      .Width   (InvVarWidth)
  ) u_inv_var_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (inv_var_words),
      .error_o   (inv_var_errors),
      .mismatch_o(bank_mismatch[1])
  );

  // each threshold is a 16-bit low word and an 8-bit high word
  for (genvar t = 0; t < NumThresholds; t++) begin : g_threshold
    logic [ ThrLowWidth-1:0] low_word;
    logic [ThrHighWidth-1:0] high_word;

    bz_param_bank #(
        .BaseAddr(ParamScoreThrBase + 2 * t),
        .Count   (1),
        .Width   (ThrLowWidth)
    ) u_low_bank (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .param_wr_i(param_wr_i),
        .words_o   (low_word),
        .error_o   (threshold_errors[t][0]),
        .mismatch_o(threshold_mismatch[t][0])
    );

    bz_param_bank #(
        .BaseAddr(ParamScoreThrBase + 2 * t + 1),
        .Count   (1),
        .Width   (ThrHighWidth)
    ) u_high_bank (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .param_wr_i(param_wr_i),
        .words_o   (high_word),
        .error_o   (threshold_errors[t][1]),
        .mismatch_o(threshold_mismatch[t][1])
    );

    assign thresholds[t] = {high_word, low_word};
  end

  // Difference to the mean, and the energy sum. The distance of a latent not in use is 0,
  // so its mean and inverse variance do not reach the score.
  distance_stage_t distance_d;
  distance_stage_t distance_q;
  logic distance_error;
  stage_ctl_t distance_ctl_d;
  stage_ctl_t distance_ctl_q;
  logic distance_ctl_mismatch;
  logic [NumLatents-1:0] mean_errors_used;
  logic mean_error_used;
  logic [EsumRawWidth-1:0] esum_shifted;

  assign esum_shifted = esum_i >> cfg_i.esum_shift;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      logic signed [DifferenceWidth-1:0] difference;
      difference = DifferenceWidth'($signed(latents_i[k])) -
          DifferenceWidth'($signed(mean_words[k]));
      distance_d.distance[k] = difference[DifferenceWidth-1] ?
          DistanceWidth'(-difference) : DistanceWidth'(difference);
      if (!latent_used[k]) begin
        distance_d.distance[k] = '0;
      end
    end
    distance_d.carry.latents = latents_i;
    distance_d.carry.esum = (esum_shifted > EsumRawWidth'(EsumMax)) ? EsumMax :
        esum_shifted[EsumWidth-1:0];
  end

  assign mean_errors_used = mean_errors & latent_used;
  assign mean_error_used = latents_valid_i && (|mean_errors_used);
  assign distance_ctl_d = '{
          valid: latents_valid_i,
          suspect: latents_suspect_i || (|mean_errors_used)
      };

  bz_par_reg #(
      .Width($bits(distance_stage_t))
  ) u_distance_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (distance_d),
      .q_o    (distance_q),
      .error_o(distance_error)
  );

  bz_tmr_reg #(
      .T(stage_ctl_t),
      .ResetValue('0)
  ) u_distance_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (distance_ctl_d),
      .q_o       (distance_ctl_q),
      .mismatch_o(distance_ctl_mismatch)
  );

  // square
  square_stage_t square_d;
  square_stage_t square_q;
  logic square_error;
  stage_ctl_t square_ctl_d;
  stage_ctl_t square_ctl_q;
  logic square_ctl_mismatch;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      square_d.square[k] = SquareWidth'(distance_q.distance[k]) *
          SquareWidth'(distance_q.distance[k]);
    end
    square_d.carry = distance_q.carry;
  end

  assign square_ctl_d = '{
          valid: distance_ctl_q.valid,
          suspect: distance_ctl_q.suspect || distance_error
      };

  bz_par_reg #(
      .Width($bits(square_stage_t))
  ) u_square_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (square_d),
      .q_o    (square_q),
      .error_o(square_error)
  );

  bz_tmr_reg #(
      .T(stage_ctl_t),
      .ResetValue('0)
  ) u_square_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (square_ctl_d),
      .q_o       (square_ctl_q),
      .mismatch_o(square_ctl_mismatch)
  );

  // weighting by the inverse variance
  weighted_stage_t weighted_d;
  weighted_stage_t weighted_q;
  logic weighted_error;
  stage_ctl_t weighted_ctl_d;
  stage_ctl_t weighted_ctl_q;
  logic weighted_ctl_mismatch;
  logic [NumLatents-1:0] inv_var_errors_used;
  logic inv_var_error_used;

  always_comb begin
    for (int k = 0; k < NumLatents; k++) begin
      weighted_d.weighted[k] = WeightedWidth'(square_q.square[k]) *
          WeightedWidth'(inv_var_words[k]);
    end
    weighted_d.carry = square_q.carry;
  end

  assign inv_var_errors_used = inv_var_errors & latent_used;
  assign inv_var_error_used = square_ctl_q.valid && (|inv_var_errors_used);
  assign weighted_ctl_d = '{
          valid: square_ctl_q.valid,
          suspect: square_ctl_q.suspect || square_error || (|inv_var_errors_used)
      };

  bz_par_reg #(
      .Width($bits(weighted_stage_t))
  ) u_weighted_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (weighted_d),
      .q_o    (weighted_q),
      .error_o(weighted_error)
  );

  bz_tmr_reg #(
      .T(stage_ctl_t),
      .ResetValue('0)
  ) u_weighted_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (weighted_ctl_d),
      .q_o       (weighted_ctl_q),
      .mismatch_o(weighted_ctl_mismatch)
  );

  // sum
  score_stage_t score_d;
  score_stage_t score_q;
  logic score_error;
  stage_ctl_t score_ctl_d;
  stage_ctl_t score_ctl_q;
  logic score_ctl_mismatch;

  always_comb begin
    score_d.score = '0;
    for (int k = 0; k < NumLatents; k++) begin
      score_d.score += ScoreWidth'(weighted_q.weighted[k]);
    end
    score_d.carry = weighted_q.carry;
  end

  assign score_ctl_d = '{
          valid: weighted_ctl_q.valid,
          suspect: weighted_ctl_q.suspect || weighted_error
      };

  bz_par_reg #(
      .Width($bits(score_stage_t))
  ) u_score_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (score_d),
      .q_o    (score_q),
      .error_o(score_error)
  );

  bz_tmr_reg #(
      .T(stage_ctl_t),
      .ResetValue('0)
  ) u_score_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (score_ctl_d),
      .q_o       (score_ctl_q),
      .mismatch_o(score_ctl_mismatch)
  );

  // compare with the thresholds
  result_stage_t result_d;
  result_stage_t result_q;
  logic result_error;
  stage_ctl_t result_ctl_d;
  stage_ctl_t result_ctl_q;
  logic result_ctl_mismatch;
  logic threshold_error_used;

  always_comb begin
    for (int t = 0; t < NumThresholds; t++) begin
      result_d.anomaly[t] = score_q.score > thresholds[t];
    end
    result_d.score = score_q.score;
    result_d.carry = score_q.carry;
  end

  assign threshold_error_used = score_ctl_q.valid && (|threshold_errors);
  assign result_ctl_d = '{
          valid: score_ctl_q.valid,
          suspect: score_ctl_q.suspect || score_error || (|threshold_errors)
      };

  bz_par_reg #(
      .Width($bits(result_stage_t))
  ) u_result_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (result_d),
      .q_o    (result_q),
      .error_o(result_error)
  );

  bz_tmr_reg #(
      .T(stage_ctl_t),
      .ResetValue('0)
  ) u_result_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (result_ctl_d),
      .q_o       (result_ctl_q),
      .mismatch_o(result_ctl_mismatch)
  );

  assign latents_o = result_q.carry.latents;
  assign esum_o = result_q.carry.esum;
  assign anomaly_o = result_q.anomaly;
  assign score_o = result_q.score;
  assign valid_o = result_ctl_q.valid;
  assign suspect_o = result_ctl_q.suspect || result_error;

  // parity report, means first, then inverse variances, then thresholds
  bz_param_hit_t hit_d;
  logic hit_mismatch;
  logic [LatentIndexWidth-1:0] mean_latent;
  logic [LatentIndexWidth-1:0] inv_var_latent;
  logic [ThrWordWidth-1:0] threshold_word;

  // half h of threshold t is bit 2t + h of the flattened error vector, as in the address map
  assign mean_latent = LatentIndexWidth'(first_set_index(FirstSetWidth'(mean_errors_used)));
  assign inv_var_latent = LatentIndexWidth'(first_set_index(FirstSetWidth'(inv_var_errors_used)));
  assign threshold_word = ThrWordWidth'(first_set_index(FirstSetWidth'(threshold_errors)));

  always_comb begin
    hit_d = '0;
    if (mean_error_used) begin
      hit_d.valid = 1'b1;
      hit_d.addr  = ParamAddrWidth'(ParamMeanBase) + ParamAddrWidth'(mean_latent);
    end else if (inv_var_error_used) begin
      hit_d.valid = 1'b1;
      hit_d.addr  = ParamAddrWidth'(ParamInvVarBase) + ParamAddrWidth'(inv_var_latent);
    end else if (threshold_error_used) begin
      hit_d.valid = 1'b1;
      hit_d.addr  = ParamAddrWidth'(ParamScoreThrBase) + ParamAddrWidth'(threshold_word);
    end
  end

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
  always_comb begin
    events_o = '0;
    events_o.parity_hit = mean_error_used || inv_var_error_used || threshold_error_used ||
        (distance_ctl_q.valid && distance_error) || (square_ctl_q.valid && square_error) ||
        (weighted_ctl_q.valid && weighted_error) || (score_ctl_q.valid && score_error) ||
        (result_ctl_q.valid && result_error);
    events_o.tmr_mismatch = distance_ctl_mismatch || square_ctl_mismatch ||
        weighted_ctl_mismatch || score_ctl_mismatch || result_ctl_mismatch || hit_mismatch ||
        shape_mismatch || |bank_mismatch || |threshold_mismatch;
  end

`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) latents_valid_i |-> ##5 valid_o);

  a_no_extra_result :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) valid_o |-> $past(
      latents_valid_i, 5
  ));

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |->
      param_hit_o.addr >= ParamAddrWidth'(ParamMeanBase) &&
      param_hit_o.addr < ParamAddrWidth'(ParamWords));

  // a mean or inverse variance is reported only for a latent in use
  logic [ParamAddrWidth-1:0] hit_latent;

  assign hit_latent = param_hit_o.addr - ParamAddrWidth'(
      (param_hit_o.addr < ParamAddrWidth'(ParamInvVarBase)) ? ParamMeanBase : ParamInvVarBase);

  // verilog_format: off
  a_hit_latent_used :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   param_hit_o.valid && param_hit_o.addr < ParamAddrWidth'(ParamScoreThrBase)
                   |-> 32'(hit_latent) <= 32'($past(latents_in_use_q)));
  // verilog_format: on

  // Score over the latents in use, from the words seen at the distance stage. The means
  // and inverse variances of the other latents take no part, so the score must not
  // depend on them. The check is skipped when the shape or a used inverse variance
  // changed between the distance and weighting stages.
  logic [ScoreWidth-1:0] reference_score;
  logic [NumLatents-1:0][InvVarWidth-1:0] used_inv_var;

  always_comb begin
    reference_score = '0;
    for (int k = 0; k < NumLatents; k++) begin
      int difference;
      difference = int'($signed(latents_i[k])) - int'($signed(mean_words[k]));
      used_inv_var[k] = latent_used[k] ? inv_var_words[k] : '0;
      reference_score += ScoreWidth'(int'(used_inv_var[k]) * difference * difference);
    end
  end

  // verilog_format: off
  a_score_latents_used :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   score_ctl_q.valid && !score_ctl_q.suspect && !score_error
                   && $past(latents_in_use_q, 2) == $past(latents_in_use_q, 4)
                   && $past(used_inv_var, 2) == $past(used_inv_var, 4)
                   |-> score_q.score == $past(reference_score, 4));
  // verilog_format: on
`endif

endmodule
