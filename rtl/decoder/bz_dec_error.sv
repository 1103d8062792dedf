module bz_dec_error
  import bz_pkg::*;
(
    input  logic                                                           clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic          [               2:0]                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  bz_dec_grid_t                                                   grid_i,
    input  logic                                                           grid_suspect_i,
    input  logic          [DecRowsPerStep-1:0][GridSize-1:0][ActWidth-1:0] act_rows_i,
    input  logic          [DecRowsPerStep-1:0]                             act_error_i,
    input  bz_param_wr_t                                                   param_wr_i,
    output bz_param_hit_t                                                  param_hit_o,
    output bz_dec_rsp_t                                                    rsp_o,
    output logic          [      ErrWidth-1:0]                             err_o,
    output bz_events_t                                                     events_o
);

  localparam int unsigned DifferenceWidth = ActWidth + 1;
  localparam int unsigned SquareWidth = 2 * ActWidth;
  localparam int unsigned RowSumWidth = SquareWidth + $clog2(GridSize);
  localparam int unsigned StepSumWidth = SquareWidth + $clog2(DecRowsPerStep * GridSize);
  localparam int unsigned ThrLowWidth = ParamDataWidth;
  localparam int unsigned ThrHighWidth = RthrWidth - ParamDataWidth;
  localparam int unsigned ThrWordWidth = $clog2(2 * NumThresholds);
  localparam logic [PhaseWidth-1:0] FirstStep = '0;
  localparam logic [PhaseWidth-1:0] LastStep = '1;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] step;
    logic suspect;
  } step_ctl_t;

  typedef struct packed {
    logic done;
    logic suspect;
  } acc_ctl_t;

  typedef struct packed {
    logic valid;
    logic suspect;
  } result_ctl_t;

  typedef struct packed {
    logic [NumThresholds-1:0] recon;
    logic [ErrWidth-1:0] err;
  } result_t;

  // row 2i-1 is complete from step 1 on, row 2i+1 only in the last step
  function automatic logic [DecRowsPerStep-1:0] rows_complete(input logic [PhaseWidth-1:0] step);
    return {step == LastStep, 1'b1, step != FirstStep};
  endfunction

  // reconstruction thresholds, a 16-bit low word and an 8-bit high word each
  logic [NumThresholds-1:0][RthrWidth-1:0] thresholds;
  logic [NumThresholds-1:0][1:0] threshold_errors;
  logic [NumThresholds-1:0][1:0] threshold_mismatch;

  for (genvar t = 0; t < NumThresholds; t++) begin : g_threshold
    logic [ ThrLowWidth-1:0] low_word;
    logic [ThrHighWidth-1:0] high_word;

    bz_param_bank #(
        .BaseAddr(DecRthrBase + 2 * t),
        .Count   (1),
        .Width   (ThrLowWidth),
        .Map     (DecoderMap)
    ) u_low_bank (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .param_wr_i(param_wr_i),
        .words_o   (low_word),
        .error_o   (threshold_errors[t][0]),
        .mismatch_o(threshold_mismatch[t][0])
    );

    bz_param_bank #(
        .BaseAddr(DecRthrBase + 2 * t + 1),
        .Count   (1),
        .Width   (ThrHighWidth),
        .Map     (DecoderMap)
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

  // differences and squares of the completed rows
  logic [DecRowsPerStep-1:0] complete;
  logic [DecRowsPerStep-1:0][GridSize-1:0][SquareWidth-1:0] square_d;
  logic [DecRowsPerStep-1:0][GridSize-1:0][SquareWidth-1:0] square_q;
  logic square_error;
  step_ctl_t square_ctl_d;
  step_ctl_t square_ctl_q;
  logic square_ctl_mismatch;
  logic act_error_used;

  assign complete = rows_complete(grid_i.step);

  always_comb begin
    for (int r = 0; r < DecRowsPerStep; r++) begin
      for (int c = 0; c < GridSize; c++) begin
        logic signed [DifferenceWidth-1:0] difference;
        logic [ActWidth-1:0] magnitude;
        difference = DifferenceWidth'(act_rows_i[r][c]) - DifferenceWidth'(grid_i.rows[r][c]);
        magnitude = difference[DifferenceWidth-1] ? ActWidth'(-difference) : ActWidth'(difference);
        square_d[r][c] = complete[r] ? SquareWidth'(magnitude) * SquareWidth'(magnitude) : '0;
      end
    end
  end

  assign act_error_used = grid_i.valid && (|(act_error_i & complete));
  assign square_ctl_d = '{
          valid: grid_i.valid,
          step: grid_i.step,
          suspect: grid_i.valid && (grid_suspect_i || act_error_used)
      };

  bz_par_reg #(
      .Width($bits(square_q))
  ) u_square_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (square_d),
      .q_o    (square_q),
      .error_o(square_error)
  );

  bz_tmr_reg #(
      .T(step_ctl_t),
      .ResetValue('0)
  ) u_square_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (square_ctl_d),
      .q_o       (square_ctl_q),
      .mismatch_o(square_ctl_mismatch)
  );

  // the parity event of a used activation word is raised from a register, so that no
  // path runs from the activation delay's parity through this unit to the event merge
  logic act_hit_q;
  logic act_hit_mismatch;

  bz_tmr_reg #(
      .T(logic),
      .ResetValue(1'b0)
  ) u_act_hit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (act_error_used),
      .q_o       (act_hit_q),
      .mismatch_o(act_hit_mismatch)
  );

  // row sums as balanced trees, then their sum
  logic [StepSumWidth-1:0] step_sum_d;
  logic [StepSumWidth-1:0] step_sum_q;
  logic step_sum_error;
  step_ctl_t sum_ctl_d;
  step_ctl_t sum_ctl_q;
  logic sum_ctl_mismatch;

  always_comb begin
    step_sum_d = '0;
    for (int r = 0; r < DecRowsPerStep; r++) begin
      logic [GridSize-1:0][RowSumWidth-1:0] partial;
      for (int c = 0; c < GridSize; c++) partial[c] = RowSumWidth'(square_q[r][c]);
      for (int width = GridSize >> 1; width > 0; width = width >> 1) begin
        for (int c = 0; c < width; c++) partial[c] = partial[2*c] + partial[2*c+1];
      end
      step_sum_d += StepSumWidth'(partial[0]);
    end
  end

  assign sum_ctl_d = '{
          valid: square_ctl_q.valid,
          step: square_ctl_q.step,
          suspect: square_ctl_q.suspect || square_error
      };

  bz_par_reg #(
      .Width(StepSumWidth)
  ) u_step_sum_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (step_sum_d),
      .q_o    (step_sum_q),
      .error_o(step_sum_error)
  );

  bz_tmr_reg #(
      .T(step_ctl_t),
      .ResetValue('0)
  ) u_sum_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (sum_ctl_d),
      .q_o       (sum_ctl_q),
      .mismatch_o(sum_ctl_mismatch)
  );

  // accumulation over the four steps of a slot
  logic first_step;
  logic [ErrWidth-1:0] acc_d;
  logic [ErrWidth-1:0] acc_q;
  logic acc_error;
  logic acc_error_used;
  acc_ctl_t acc_ctl_d;
  acc_ctl_t acc_ctl_q;
  logic acc_ctl_mismatch;

  assign first_step = sum_ctl_q.step == FirstStep;
  assign acc_d = (first_step ? '0 : acc_q) + ErrWidth'(step_sum_q);

  bz_par_reg #(
      .Width(ErrWidth)
  ) u_acc_reg (
      .clk_i  (clk_i),
      .en_i   (sum_ctl_q.valid),
      .d_i    (acc_d),
      .q_o    (acc_q),
      .error_o(acc_error)
  );

  // the suspect of the slot so far is held between steps
  always_comb begin
    acc_ctl_d = '{done: 1'b0, suspect: acc_ctl_q.suspect};
    if (sum_ctl_q.valid) begin
      acc_ctl_d = '{
          done: sum_ctl_q.step == LastStep,
          suspect:
          sum_ctl_q.suspect
          ||
          step_sum_error
          || (
          !first_step && (acc_ctl_q.suspect || acc_error)
          )
      };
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

  // comparison with the thresholds
  result_t result_d;
  result_t result_q;
  logic result_error;
  result_ctl_t result_ctl_d;
  result_ctl_t result_ctl_q;
  logic result_ctl_mismatch;
  logic threshold_error_used;

  always_comb begin
    result_d.err = acc_q;
    for (int t = 0; t < NumThresholds; t++) begin
      result_d.recon[t] = RthrWidth'(acc_q) > thresholds[t];
    end
  end

  assign threshold_error_used = acc_ctl_q.done && (|threshold_errors);
  assign result_ctl_d = '{
          valid: acc_ctl_q.done,
          suspect: acc_ctl_q.done && (acc_ctl_q.suspect || acc_error || (|threshold_errors))
      };

  bz_par_reg #(
      .Width($bits(result_t))
  ) u_result_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (result_d),
      .q_o    (result_q),
      .error_o(result_error)
  );

  bz_tmr_reg #(
      .T(result_ctl_t),
      .ResetValue('0)
  ) u_result_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (result_ctl_d),
      .q_o       (result_ctl_q),
      .mismatch_o(result_ctl_mismatch)
  );

  assign rsp_o = '{
          valid: result_ctl_q.valid,
          recon: result_q.recon,
          suspect: result_ctl_q.valid && (result_ctl_q.suspect || result_error),
          err: result_q.err
      };
  assign err_o = result_q.err;

  // parity report of the thresholds, word 2t + h for half h of threshold t
  bz_param_hit_t hit_d;
  logic hit_mismatch;
  logic [ThrWordWidth-1:0] threshold_word;

  assign threshold_word = ThrWordWidth'(first_set_index(FirstSetWidth'(threshold_errors)));

  always_comb begin
    hit_d = '0;
    if (threshold_error_used) begin
      hit_d.valid = 1'b1;
      hit_d.addr  = ParamAddrWidth'(DecRthrBase) + ParamAddrWidth'(threshold_word);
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
  assign acc_error_used = acc_error && ((sum_ctl_q.valid && !first_step) || acc_ctl_q.done);

  always_comb begin
    events_o = '0;
    events_o.parity_hit = act_hit_q || threshold_error_used ||
        (square_ctl_q.valid && square_error) || (sum_ctl_q.valid && step_sum_error) ||
        acc_error_used || (result_ctl_q.valid && result_error);
    events_o.tmr_mismatch = square_ctl_mismatch || act_hit_mismatch || sum_ctl_mismatch ||
        acc_ctl_mismatch || result_ctl_mismatch || hit_mismatch || (|threshold_mismatch);
  end

`ifndef SYNTHESIS
  // steps 0 to 3 of a slot on consecutive cycles
  a_step_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      grid_i.valid && grid_i.step != LastStep |=>
      grid_i.valid && grid_i.step == $past(
      grid_i.step
  ) + 1'b1);

  a_step_start :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      grid_i.valid && grid_i.step != FirstStep |-> $past(
      grid_i.valid
  ));

  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      grid_i.valid && grid_i.step == LastStep |-> ##4 rsp_o.valid);

  a_no_extra_result :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) rsp_o.valid |-> $past(
      grid_i.valid && grid_i.step == LastStep, 4
  ));

  a_hit_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      param_hit_o.valid |->
      param_hit_o.addr >= ParamAddrWidth'(DecRthrBase) &&
      param_hit_o.addr < ParamAddrWidth'(DecParamWords));
`endif

endmodule
