module bz_capture
  import bz_pkg::*;
(
    input  logic                                               clk_i,
    input  logic           [             2:0]                  rst_ni,
    input  logic                                               fe_valid_i,
    input  logic                                               fe_first_i,
    input  logic           [ FeDataWidth-1:0]                  fe_data_i,
    input  bz_slot_t                                           slot_i,
    input  logic                                               tag_unsync_i,
    // the histogram setting is not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t                                            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_param_wr_t                                       param_wr_i,
    output bz_param_hit_t                                      param_hit_o,
    output logic           [LanesPerWord-1:0][   ActWidth-1:0] act_o,
    output logic           [  PhaseWidth-1:0]                  act_quarter_o,
    output logic                                               act_valid_o,
    output logic                                               act_suspect_o,
    output logic           [EsumRawWidth-1:0]                  esum_o,
    output logic                                               esum_valid_o,
    output logic                                               esum_suspect_o,
    output logic           [LanesPerWord-1:0][EnergyWidth-1:0] energy_o,
    output logic           [LanesPerWord-1:0]                  energy_dead_o,
    output logic           [  PhaseWidth-1:0]                  energy_quarter_o,
    output logic                                               energy_valid_o,
    output logic                                               framing_valid_o,
    output logic                                               framing_ok_o,
    output bz_lb_wr_t                                          lb_wr_o,
    output bz_lb_meta_wr_t                                     lb_meta_wr_o,
    output bz_events_t                                         events_o
);

  localparam int unsigned LaneIndexWidth = $clog2(LanesPerWord);
  localparam int unsigned WordSumWidth = EnergyWidth + LaneIndexWidth;
  localparam int unsigned MetaDelay = 3;
  localparam logic [PhaseWidth-1:0] FirstQuarter = '0;
  localparam logic [PhaseWidth-1:0] LastQuarter = '1;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] quarter;
    logic [LbRowAddrWidth-1:0] row;
    logic act_suspect;
    logic raw_suspect;
  } side_t;

  typedef struct packed {
    logic valid;
    logic first;
    logic config_state;
  } input_ctrl_t;

  typedef struct packed {
    logic act_suspect;
    logic raw_suspect;
  } slot_flags_t;

  typedef struct packed {
    logic [LbRowAddrWidth-1:0] row;
    bz_meta_t meta;
  } meta_entry_t;

  typedef enum int unsigned {
    TmrInput,
    TmrFraming,
    TmrSide2,
    TmrSide3,
    TmrSide4,
    TmrSide5,
    TmrSlotFlags,
    TmrMetaFirst,
    TmrMetaLast,
    TmrMetaPending,
    TmrParamHit,
    TmrCount
  } tmr_index_e;

  // working parameters
  logic [NumChannels-1:0][PedestalWidth-1:0] pedestal_words;
  logic [NumChannels-1:0][GainWidth-1:0] gain_words;
  logic [NumChannels-1:0][ZsThresholdWidth-1:0] threshold_words;
  logic [0:0][ScaleWidth-1:0] scale_word;
  logic [NumChannels-1:0] pedestal_error;
  logic [NumChannels-1:0] gain_error;
  logic [NumChannels-1:0] threshold_error;
  logic [0:0] scale_error;

  // lanes
  logic [PhaseWidth-1:0] input_quarter_d;
  logic [LanesPerWord-1:0] pedestal_fail;
  logic [LanesPerWord-1:0] gain_fail;
  logic [LanesPerWord-1:0] threshold_fail;
  logic [LaneIndexWidth-1:0] pedestal_first;
  logic [LaneIndexWidth-1:0] gain_first;
  logic [LaneIndexWidth-1:0] threshold_first;
  logic [LanesPerWord-1:0][EnergyWidth-1:0] lane_energy;
  logic [LanesPerWord-1:0][SampleWidth-1:0] lane_raw;
  logic [LanesPerWord-1:0][ActWidth-1:0] lane_act;
  logic [LanesPerWord-1:0] input_error;
  logic [LanesPerWord-1:0] energy_error;
  logic [LanesPerWord-1:0] act_error;
  logic [LanesPerWord-1:0] raw_delay_error;
  logic [LanesPerWord-1:0] raw_error;
  logic [LanesPerWord-1:0] select_mismatch;
  logic [LanesPerWord-1:0] shift_mismatch;
  logic [3:0] bank_mismatch;

  // dead-channel mask
  logic [NumChannels-1:0] dead_mask;
  logic [LanesPerWord-1:0] energy_dead;
  logic hold_error;
  logic out_error;
  logic mask_mismatch;

  // control state
  logic [TmrCount-1:0] mismatch;
  input_ctrl_t input_ctrl_q;
  logic framing_q;
  side_t side1;
  side_t side2_d;
  side_t side2_q;
  side_t side3_d;
  side_t side3_q;
  side_t side4_d;
  side_t side4_q;
  side_t side5_d;
  side_t side5_q;
  slot_flags_t slot_flags_d;
  slot_flags_t slot_flags_q;
  meta_entry_t meta_first_d;
  meta_entry_t meta_first_q;
  meta_entry_t meta_last_d;
  meta_entry_t meta_last_q;
  logic [MetaDelay-1:0] meta_pending_q;
  bz_param_hit_t param_hit_d;

  // energy sum
  logic [WordSumWidth-1:0] word_sum_d;
  logic [WordSumWidth-1:0] word_sum_q;
  logic [WordSumWidth-1:0] word_sum_delay_q;
  logic [EsumRawWidth-1:0] esum_acc_d;
  logic [EsumRawWidth-1:0] esum_acc_q;
  logic word_sum_error;
  logic word_sum_delay_error;
  logic esum_acc_error;
  logic esum_error;

  logic config_now;
  logic word_ok;
  logic frame_ok;
  logic meta_load;
  logic hit1;
  logic hit2_raw;
  logic hit2;
  logic hit3;
  logic hit4;
  logic hit5;
  logic pedestal_hit;
  logic gain_hit;
  logic threshold_hit;
  logic scale_hit;
  logic act_suspect_now;
  logic raw_suspect_now;

  bz_param_bank #(
      .BaseAddr(ParamPedestalBase),
      .Count   (NumChannels),
      .Width   (PedestalWidth)
  ) u_pedestal_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (pedestal_words),
      .error_o   (pedestal_error),
      .mismatch_o(bank_mismatch[0])
  );

  bz_param_bank #(
      .BaseAddr(ParamGainBase),
      .Count   (NumChannels),
      .Width   (GainWidth)
  ) u_gain_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (gain_words),
      .error_o   (gain_error),
      .mismatch_o(bank_mismatch[1])
  );

  bz_param_bank #(
      .BaseAddr(ParamZsThresholdBase),
      .Count   (NumChannels),
      .Width   (ZsThresholdWidth)
  ) u_threshold_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (threshold_words),
      .error_o   (threshold_error),
      .mismatch_o(bank_mismatch[2])
  );

  bz_param_bank #(
      .BaseAddr(ParamScaleAddr),
      .Count   (1),
      .Width   (ScaleWidth)
  ) u_scale_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .param_wr_i(param_wr_i),
      .words_o   (scale_word),
      .error_o   (scale_error),
      .mismatch_o(bank_mismatch[3])
  );

  // input control register
  bz_tmr_reg #(
      .T         (input_ctrl_t),
      .ResetValue('0)
  ) u_input_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({fe_valid_i, fe_first_i, !cfg_i.run}),
      .q_o       (input_ctrl_q),
      .mismatch_o(mismatch[TmrInput])
  );

  // The input register holds the word from the previous cycle, so the slot
  // fields already describe its slot and the quarter is one behind the phase.
  // This also takes word 0 of slot 0, seen before locked rises.
  assign config_now = !cfg_i.run;
  assign side1 = '{
          valid: slot_i.locked,
          quarter: slot_i.phase - PhaseWidth'(1),
          row: slot_i.index,
          act_suspect: 1'b0,
          raw_suspect: input_ctrl_q.config_state
      };

  // framing
  assign word_ok = input_ctrl_q.valid && (input_ctrl_q.first == (side1.quarter == FirstQuarter));
  assign frame_ok = word_ok && (side1.quarter == FirstQuarter || framing_q);
  assign framing_valid_o = side1.valid && side1.quarter == LastQuarter;
  assign framing_ok_o = framing_valid_o && frame_ok;

  bz_tmr_reg #(
      .T         (logic),
      .ResetValue(1'b0)
  ) u_framing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (side1.valid),
      .d_i       (frame_ok),
      .q_o       (framing_q),
      .mismatch_o(mismatch[TmrFraming])
  );

  // quarter of the next cycle, for the lanes' copies
  assign input_quarter_d = slot_i.locked ? slot_i.phase : FirstQuarter;

  // lanes
  for (genvar j = 0; j < LanesPerWord; j++) begin : g_lane
    logic [WordsPerFrame-1:0][PedestalWidth-1:0] pedestal_candidates;
    logic [WordsPerFrame-1:0][GainWidth-1:0] gain_candidates;
    logic [WordsPerFrame-1:0][ZsThresholdWidth-1:0] threshold_candidates;
    logic [WordsPerFrame-1:0] pedestal_candidate_error;
    logic [WordsPerFrame-1:0] gain_candidate_error;
    logic [WordsPerFrame-1:0] threshold_candidate_error;

    // channel 16q + j of every quarter q
    for (genvar q = 0; q < WordsPerFrame; q++) begin : g_quarter
      assign pedestal_candidates[q] = pedestal_words[q*LanesPerWord+j];
      assign gain_candidates[q] = gain_words[q*LanesPerWord+j];
      assign threshold_candidates[q] = threshold_words[q*LanesPerWord+j];
      assign pedestal_candidate_error[q] = pedestal_error[q*LanesPerWord+j];
      assign gain_candidate_error[q] = gain_error[q*LanesPerWord+j];
      assign threshold_candidate_error[q] = threshold_error[q*LanesPerWord+j];
    end

    bz_capture_lane u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .sample_i         (fe_data_i[j*SampleWidth+:SampleWidth]),
        .pedestal_words_i (pedestal_candidates),
        .gain_words_i     (gain_candidates),
        .threshold_words_i(threshold_candidates),
        .pedestal_error_i (pedestal_candidate_error),
        .gain_error_i     (gain_candidate_error),
        .threshold_error_i(threshold_candidate_error),
        .quarter_i        (input_quarter_d),
        .scale_i          (scale_word[0]),
        .act_shift_i      (cfg_i.act_shift),
        .energy_o         (lane_energy[j]),
        .raw_o            (lane_raw[j]),
        .act_o            (lane_act[j]),
        .pedestal_fail_o  (pedestal_fail[j]),
        .gain_fail_o      (gain_fail[j]),
        .threshold_fail_o (threshold_fail[j]),
        .input_error_o    (input_error[j]),
        .energy_error_o   (energy_error[j]),
        .act_error_o      (act_error[j]),
        .raw_delay_error_o(raw_delay_error[j]),
        .raw_error_o      (raw_error[j]),
        .select_mismatch_o(select_mismatch[j]),
        .shift_mismatch_o (shift_mismatch[j])
    );
  end

  // dead-channel mask, fed by the activation registers, which hold the word of stage 3
  bz_capture_mask u_mask (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dead_mask_i (cfg_i.dead_mask),
      .quarter_i   (side3_q.quarter),
      .act_i       (lane_act),
      .act_o       (act_o),
      .dead_mask_o (dead_mask),
      .hold_error_o(hold_error),
      .out_error_o (out_error),
      .mismatch_o  (mask_mismatch)
  );

  // energy sum of the unmasked channels of the word in the energy registers
  assign energy_dead = dead_mask[side2_q.quarter*LanesPerWord+:LanesPerWord];

  always_comb begin
    word_sum_d = '0;
    for (int j = 0; j < LanesPerWord; j++) begin
      word_sum_d += WordSumWidth'(energy_dead[j] ? '0 : lane_energy[j]);
    end
  end

  bz_par_reg #(
      .Width(WordSumWidth)
  ) u_word_sum_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (word_sum_d),
      .q_o    (word_sum_q),
      .error_o(word_sum_error)
  );

  bz_par_reg #(
      .Width(WordSumWidth)
  ) u_word_sum_delay_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (word_sum_q),
      .q_o    (word_sum_delay_q),
      .error_o(word_sum_delay_error)
  );

  assign esum_acc_d = ((side4_q.quarter == FirstQuarter) ? '0 : esum_acc_q)
      + EsumRawWidth'(word_sum_delay_q);

  bz_par_reg #(
      .Width(EsumRawWidth)
  ) u_esum_acc_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (esum_acc_d),
      .q_o    (esum_acc_q),
      .error_o(esum_acc_error)
  );

  bz_par_reg #(
      .Width(EsumRawWidth)
  ) u_esum_reg (
      .clk_i  (clk_i),
      .en_i   (meta_load),
      .d_i    (esum_acc_q),
      .q_o    (esum_o),
      .error_o(esum_error)
  );

  // Parity hits, each in the stage of the word that its register holds. The activation
  // register holds the next slot's word 0 in the cycle after word 3, so its hit there
  // belongs to the next slot.
  assign pedestal_hit = side1.valid && |pedestal_fail;
  assign gain_hit = side1.valid && |gain_fail;
  assign threshold_hit = side1.valid && |threshold_fail;
  assign scale_hit = side2_q.valid && scale_error[0];
  assign hit1 = pedestal_hit || gain_hit || threshold_hit || (side1.valid && |input_error);
  assign hit2_raw = side2_q.valid && |energy_error;
  assign hit2 = hit2_raw || scale_hit;
  assign hit3 = side3_q.valid && (|act_error || |raw_delay_error || word_sum_error);
  assign hit4 = side4_q.valid && (hold_error || |raw_error || word_sum_delay_error);
  assign hit5 = side5_q.valid && (out_error || esum_acc_error);

  // side-band pipeline
  always_comb begin
    side2_d = side1;
    side2_d.act_suspect = hit1;
    side2_d.raw_suspect = side1.raw_suspect || hit1 || config_now;

    side3_d = side2_q;
    side3_d.act_suspect = side2_q.act_suspect || hit2;
    side3_d.raw_suspect = side2_q.raw_suspect || hit2_raw || config_now;

    side4_d = side3_q;
    side4_d.act_suspect = side3_q.act_suspect || hit3;
    side4_d.raw_suspect = side3_q.raw_suspect || hit3 || config_now;

    side5_d = side4_q;
    side5_d.act_suspect = side4_q.act_suspect || hit4;
    side5_d.raw_suspect = side4_q.raw_suspect || hit4 || config_now;
  end

  bz_tmr_reg #(
      .T         (side_t),
      .ResetValue('0)
  ) u_side2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (side2_d),
      .q_o       (side2_q),
      .mismatch_o(mismatch[TmrSide2])
  );

  bz_tmr_reg #(
      .T         (side_t),
      .ResetValue('0)
  ) u_side3 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (side3_d),
      .q_o       (side3_q),
      .mismatch_o(mismatch[TmrSide3])
  );

  bz_tmr_reg #(
      .T         (side_t),
      .ResetValue('0)
  ) u_side4 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (side4_d),
      .q_o       (side4_q),
      .mismatch_o(mismatch[TmrSide4])
  );

  bz_tmr_reg #(
      .T         (side_t),
      .ResetValue('0)
  ) u_side5 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (side5_d),
      .q_o       (side5_q),
      .mismatch_o(mismatch[TmrSide5])
  );

  // slot flags, gathered over the four words
  assign act_suspect_now = side5_q.act_suspect || hit5
      || (side5_q.quarter != FirstQuarter && slot_flags_q.act_suspect);
  assign raw_suspect_now = side5_q.raw_suspect || hit5 || config_now
      || (side5_q.quarter != FirstQuarter && slot_flags_q.raw_suspect);
  assign slot_flags_d = '{act_suspect: act_suspect_now, raw_suspect: raw_suspect_now};

  bz_tmr_reg #(
      .T         (slot_flags_t),
      .ResetValue('0)
  ) u_slot_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (side5_q.valid),
      .d_i       (slot_flags_d),
      .q_o       (slot_flags_q),
      .mismatch_o(mismatch[TmrSlotFlags])
  );

  // metadata, taken with word 3 at the input register
  always_comb begin
    meta_first_d = '0;
    meta_first_d.row = slot_i.index;
    meta_first_d.meta.unsync = tag_unsync_i;
    meta_first_d.meta.crossing = slot_i.crossing;
    meta_first_d.meta.period_low = slot_i.period[PeriodLowWidth-1:0];
    meta_first_d.meta.empty = !frame_ok;
  end

  bz_tmr_reg #(
      .T         (meta_entry_t),
      .ResetValue('0)
  ) u_meta_first (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (framing_valid_o),
      .d_i       (meta_first_d),
      .q_o       (meta_first_q),
      .mismatch_o(mismatch[TmrMetaFirst])
  );

  // The second stage keeps collecting the configuration state until the metadata
  // leaves. An upset energy-sum register keeps failing until it is reloaded after
  // the metadata, so its check at the output is enough.
  assign meta_load = side5_q.valid && side5_q.quarter == LastQuarter;

  always_comb begin
    if (meta_load) begin
      meta_last_d = meta_first_q;
      meta_last_d.meta.raw_suspect = raw_suspect_now;
    end else begin
      meta_last_d = meta_last_q;
      meta_last_d.meta.raw_suspect = meta_last_q.meta.raw_suspect || config_now;
    end
  end

  bz_tmr_reg #(
      .T         (meta_entry_t),
      .ResetValue('0)
  ) u_meta_last (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (meta_last_d),
      .q_o       (meta_last_q),
      .mismatch_o(mismatch[TmrMetaLast])
  );

  bz_tmr_reg #(
      .T         (logic [MetaDelay-1:0]),
      .ResetValue('0)
  ) u_meta_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({meta_pending_q[MetaDelay-2:0], meta_load}),
      .q_o       (meta_pending_q),
      .mismatch_o(mismatch[TmrMetaPending])
  );

  // parity report, one address per cycle
  assign pedestal_first = LaneIndexWidth'(first_set_index(FirstSetWidth'(pedestal_fail)));
  assign gain_first = LaneIndexWidth'(first_set_index(FirstSetWidth'(gain_fail)));
  assign threshold_first = LaneIndexWidth'(first_set_index(FirstSetWidth'(threshold_fail)));

  always_comb begin
    param_hit_d = '0;
    if (pedestal_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr = ParamAddrWidth'(ParamPedestalBase)
          + ParamAddrWidth'({side1.quarter, pedestal_first});
    end else if (gain_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr = ParamAddrWidth'(ParamGainBase) +
          ParamAddrWidth'({side1.quarter, gain_first});
    end else if (threshold_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr = ParamAddrWidth'(ParamZsThresholdBase)
          + ParamAddrWidth'({side1.quarter, threshold_first});
    end else if (scale_hit) begin
      param_hit_d.valid = 1'b1;
      param_hit_d.addr  = ParamAddrWidth'(ParamScaleAddr);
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
  assign act_quarter_o = side5_q.quarter;
  assign act_valid_o = side5_q.valid;
  assign act_suspect_o = side5_q.valid && act_suspect_now;
  assign esum_valid_o = meta_pending_q[0];
  assign esum_suspect_o = esum_valid_o && esum_error;

  assign energy_o = lane_energy;
  assign energy_dead_o = energy_dead;
  assign energy_quarter_o = side2_q.quarter;
  assign energy_valid_o = side2_q.valid;

  assign lb_wr_o.valid = side4_q.valid;
  assign lb_wr_o.row = side4_q.row;
  assign lb_wr_o.quarter = side4_q.quarter;
  assign lb_wr_o.data = lane_raw;

  always_comb begin
    lb_meta_wr_o.valid = meta_pending_q[MetaDelay-1];
    lb_meta_wr_o.row = meta_last_q.row;
    lb_meta_wr_o.meta = meta_last_q.meta;
    lb_meta_wr_o.meta.raw_suspect = meta_last_q.meta.raw_suspect || config_now || esum_error;
  end

  always_comb begin
    events_o = '0;
    events_o.framing_error = framing_valid_o && !frame_ok;
    events_o.parity_hit = hit1 || hit2 || hit3 || hit4 || hit5 || (esum_valid_o && esum_error);
    events_o.tmr_mismatch = |mismatch || |select_mismatch || |shift_mismatch || |bank_mismatch
        || mask_mismatch;
  end

  logic unused_inputs;
  assign unused_inputs = ^{
          cfg_i.latency,
          cfg_i.conv_shift,
          cfg_i.dense_shift,
          cfg_i.esum_shift,
          cfg_i.align_len,
          cfg_i.prbs_len,
          cfg_i.period_len,
          cfg_i.anomaly_mode,
          cfg_i.dec_dense_shift,
          cfg_i.dec_conv_shift,
          cfg_i.shape,
          slot_i.count,
          slot_i.period[PeriodWidth-1:PeriodLowWidth],
          side5_q.row
      };

`ifndef SYNTHESIS
  // verilog_format: off
  // once locked, every cycle carries one word of a slot through each stage
  a_stage_follows :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   side5_q.valid |-> side4_q.valid);

  a_quarter_steps :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   side5_q.valid && side4_q.valid
                   |-> side4_q.quarter == side5_q.quarter + PhaseWidth'(1));

  // one buffer quarter per cycle, in order, rows advancing once per slot
  a_buffer_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   lb_wr_o.valid |=> lb_wr_o.valid
                   && lb_wr_o.quarter == $past(lb_wr_o.quarter) + PhaseWidth'(1));

  a_buffer_row :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   lb_wr_o.valid && lb_wr_o.quarter != LastQuarter
                   |=> lb_wr_o.row == $past(lb_wr_o.row));

  // metadata leaves three cycles after the last activations of its slot
  a_meta_timing :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   act_valid_o && act_quarter_o == LastQuarter |-> ##3 lb_meta_wr_o.valid);

  a_meta_row :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   lb_meta_wr_o.valid |-> lb_meta_wr_o.row == $past(lb_wr_o.row, 4));

  // a slot once suspect stays suspect to its last word
  a_suspect_holds :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   act_valid_o && act_suspect_o && act_quarter_o != LastQuarter
                   |=> act_suspect_o);

  // the lanes' quarter copies agree with the side-band
  for (genvar j = 0; j < LanesPerWord; j++) begin : g_check_quarter
    a_input_quarter :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                     side1.valid |-> g_lane[j].u_lane.input_quarter == side1.quarter);
  end

  a_hold_quarter :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   side4_q.valid |-> u_mask.hold_quarter == side4_q.quarter);

  // a parity hit flags the slot of the word that its register holds
  a_act_hit_owner :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   side3_q.valid && |act_error |-> ##2 act_valid_o && act_suspect_o
                   && act_quarter_o == $past(side3_q.quarter, 2));

  a_act_hit_next_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   side3_q.valid && side3_q.quarter == FirstQuarter && |act_error
                   |=> side4_q.act_suspect && side4_q.raw_suspect
                   && side5_q.act_suspect == $past(side4_q.act_suspect || hit4));

  a_hold_hit_owner :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   side4_q.valid && hold_error |=> act_valid_o && act_suspect_o
                   && act_quarter_o == $past(side4_q.quarter));

  a_out_hit_owner :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   side5_q.valid && out_error |-> act_suspect_o && slot_flags_d.raw_suspect);

  a_framing_once :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   framing_ok_o |-> framing_valid_o);

  // the unsynchronized flag is the one taken with the slot's crossing number in cycle 1
  localparam int unsigned MetaFromCrossing = 7;

  a_meta_unsync :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   lb_meta_wr_o.valid
                   |-> lb_meta_wr_o.meta.unsync == $past(tag_unsync_i, MetaFromCrossing));
  // verilog_format: on
`endif

endmodule
