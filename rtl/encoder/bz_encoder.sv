module bz_encoder
  import bz_pkg::*;
(
    input  logic                              clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            [            2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                              fe_valid_i,
    input  logic                              fe_first_i,
    input  logic            [FeDataWidth-1:0] fe_data_i,
    input  bz_slot_t                          slot_i,
    input  bz_cfg_t                           cfg_i,
    // only the slot's unsynchronized flag is taken from the watchdog
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_wd_status_t                     wd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_param_wr_t                      param_wr_i,
    output bz_param_hit_t                     param_hit_o,
    output bz_lb_wr_t                         lb_wr_o,
    output bz_lb_meta_wr_t                    lb_meta_wr_o,
    output bz_trig_req_t                      trig_req_o,
    output bz_verdict_t                       verdict_o,
    output bz_dec_latents_t                   dec_latents_o,
    output bz_dec_act_t                       dec_act_o,
    // err is the histogram's, the encoder takes valid, recon and suspect
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_dec_rsp_t                       dec_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bz_hist_score_t                    hist_score_o,
    output bz_events_t                        events_o
);

  // A slot that is t cycles past its word 3 sits in side-band entry (t + 3 - phase) / 4.
  // Entry 1 takes the slot at cycle 1 and entry 8 hands it to the framer at cycle 30.
  localparam int unsigned SlotEntries = 8;
  localparam int unsigned EntryFirst = 1;
  localparam int unsigned EntryPresent = 1;
  localparam int unsigned EntryActFirst = 1;
  localparam int unsigned EntryActLast = 2;
  localparam int unsigned EntryConv = 2;
  localparam int unsigned EntryLatents = 4;
  localparam int unsigned EntryScore = 5;
  localparam int unsigned EntryDecoder = 7;
  localparam int unsigned EntryRequest = 8;
  localparam logic [PhaseWidth-1:0] PhaseLast = PhaseWidth'(WordsPerFrame - 1);
  localparam logic [PhaseWidth-1:0] PhaseLatents = PhaseWidth'(0);
  localparam logic [PhaseWidth-1:0] PhaseScore = PhaseWidth'(1);
  localparam logic [PhaseWidth-1:0] PhaseEsum = PhaseWidth'(1);
  localparam logic [PhaseWidth-1:0] PhaseResponse = PhaseWidth'(3);
  localparam logic [PhaseWidth-1:0] PhaseAnomaly = PhaseWidth'(0);

  // a slot is in flight from its phase 0 (cycle -3) to the request in cycle 30
  localparam int unsigned RunWindow = 33;
  localparam int unsigned RunCountWidth = $clog2(RunWindow + 1);
  localparam logic [RunCountWidth-1:0] RunCountMax = '1;

  localparam int unsigned AlignEntries = 3;
  localparam int unsigned AlignPointerWidth = $clog2(AlignEntries);
  localparam int unsigned EsumEntries = 2;

  typedef struct packed {
    logic exists;
    logic present;
    logic [TagWidth-1:0] tag;
    logic suspect;
  } slot_record_t;

  typedef slot_record_t [SlotEntries:EntryFirst] slot_records_t;

  typedef struct packed {
    logic [NumLatents-1:0][LatentWidth-1:0] latents;
    logic [NumThresholds-1:0] anomaly;
    logic [EsumWidth-1:0] esum;
  } result_t;

  typedef struct packed {
    logic [NumThresholds-1:0] distance;
    logic [NumThresholds-1:0] recon;
  } score_pair_t;

  // capture
  logic [LanesPerWord-1:0][ActWidth-1:0] act;
  logic [PhaseWidth-1:0] act_quarter;
  logic act_valid;
  logic act_suspect;
  logic [EsumRawWidth-1:0] esum_raw;
  logic esum_valid;
  logic esum_suspect;
  logic [LanesPerWord-1:0][EnergyWidth-1:0] energy;
  logic [LanesPerWord-1:0] energy_dead;
  logic [PhaseWidth-1:0] energy_quarter;
  logic energy_valid;
  logic framing_valid;
  logic framing_ok;
  bz_param_hit_t capture_hit;
  bz_events_t capture_events;

  // Own copy of the slot phase for the enables of the holding registers and the side-band,
  // which together load several hundred flops. The phase steps by one in every cycle after
  // lock, and the copy reads 1 before lock, when nothing is in flight.
  logic [PhaseWidth-1:0] phase_q;
  logic phase_mismatch;

  bz_tmr_reg #(
      .T         (logic [PhaseWidth-1:0]),
      .ResetValue('0)
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (slot_i.locked ? slot_i.phase + 1'b1 : PhaseWidth'(1)),
      .q_o       (phase_q),
      .mismatch_o(phase_mismatch)
  );

  bz_capture u_capture (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fe_valid_i      (fe_valid_i),
      .fe_first_i      (fe_first_i),
      .fe_data_i       (fe_data_i),
      .slot_i          (slot_i),
      .tag_unsync_i    (wd_i.tag_unsync),
      .cfg_i           (cfg_i),
      .param_wr_i      (param_wr_i),
      .param_hit_o     (capture_hit),
      .act_o           (act),
      .act_quarter_o   (act_quarter),
      .act_valid_o     (act_valid),
      .act_suspect_o   (act_suspect),
      .esum_o          (esum_raw),
      .esum_valid_o    (esum_valid),
      .esum_suspect_o  (esum_suspect),
      .energy_o        (energy),
      .energy_dead_o   (energy_dead),
      .energy_quarter_o(energy_quarter),
      .energy_valid_o  (energy_valid),
      .framing_valid_o (framing_valid),
      .framing_ok_o    (framing_ok),
      .lb_wr_o         (lb_wr_o),
      .lb_meta_wr_o    (lb_meta_wr_o),
      .events_o        (capture_events)
  );

  // Framing verdict for the watchdog, registered apart from the side-band so that an upset
  // side-band present bit and the verdict cannot fail together.
  bz_verdict_t verdict_d;
  logic verdict_mismatch;

  assign verdict_d = '{valid: framing_valid, present: framing_ok};

  bz_tmr_reg #(
      .T         (bz_verdict_t),
      .ResetValue('0)
  ) u_verdict (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (verdict_d),
      .q_o       (verdict_o),
      .mismatch_o(verdict_mismatch)
  );

  // convolution
  logic [ConvRowOutputs-1:0][ActWidth-1:0] conv_out;
  logic [PhaseWidth-1:0] conv_row;
  logic conv_valid;
  logic conv_suspect;
  bz_param_hit_t conv_hit;
  bz_events_t conv_events;

  bz_conv u_conv (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .act_i        (act),
      .act_quarter_i(act_quarter),
      .act_valid_i  (act_valid),
      .act_suspect_i(act_suspect),
      .cfg_i        (cfg_i),
      .param_wr_i   (param_wr_i),
      .param_hit_o  (conv_hit),
      .out_o        (conv_out),
      .out_row_o    (conv_row),
      .out_valid_o  (conv_valid),
      .out_suspect_o(conv_suspect),
      .events_o     (conv_events)
  );

  // dense layer
  logic [NumLatents-1:0][LatentWidth-1:0] latents;
  logic latents_valid;
  logic latents_suspect;
  bz_param_hit_t dense_hit;
  bz_events_t dense_events;

  bz_dense u_dense (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_i             (conv_out),
      .in_row_i         (conv_row),
      .in_valid_i       (conv_valid),
      .in_suspect_i     (conv_suspect),
      .cfg_i            (cfg_i),
      .param_wr_i       (param_wr_i),
      .param_hit_o      (dense_hit),
      .latents_o        (latents),
      .latents_valid_o  (latents_valid),
      .latents_suspect_o(latents_suspect),
      .events_o         (dense_events)
  );

  // decoder inputs
  assign dec_latents_o = '{valid: latents_valid, latents: latents};
  assign dec_act_o = '{valid: act_valid, quarter: act_quarter, act: act};

  // energy sum, held from cycle 6 to cycle 13 in two entries used in turn, with
  // the capture register's own parity verdict kept beside it
  logic [EsumEntries-1:0][EsumRawWidth-1:0] esum_held;
  logic [EsumEntries-1:0] esum_held_suspect;
  logic [EsumEntries-1:0] esum_held_error;
  logic esum_pointer_q;
  logic esum_pointer_mismatch;
  logic esum_write;
  logic esum_error;

  assign esum_write = phase_q == PhaseEsum;

  for (genvar i = 0; i < EsumEntries; i++) begin : g_esum
    bz_par_reg #(
        .Width(EsumRawWidth + 1)
    ) u_esum_reg (
        .clk_i  (clk_i),
        .en_i   (esum_write && (esum_pointer_q == 1'(i))),
        .d_i    ({esum_suspect, esum_raw}),
        .q_o    ({esum_held_suspect[i], esum_held[i]}),
        .error_o(esum_held_error[i])
    );
  end

  bz_tmr_reg #(
      .T(logic),
      .ResetValue(1'b0)
  ) u_esum_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (esum_write),
      .d_i       (!esum_pointer_q),
      .q_o       (esum_pointer_q),
      .mismatch_o(esum_pointer_mismatch)
  );

  assign esum_error = latents_valid &&
      (esum_held_error[esum_pointer_q] || esum_held_suspect[esum_pointer_q]);

  // scorer
  logic [NumLatents-1:0][LatentWidth-1:0] score_latents;
  logic [NumThresholds-1:0] anomaly;
  logic [ScoreWidth-1:0] score;
  logic [EsumWidth-1:0] esum;
  logic score_valid;
  logic score_suspect;
  bz_param_hit_t scorer_hit;
  bz_events_t scorer_events;

  bz_scorer u_scorer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .latents_i        (latents),
      .latents_valid_i  (latents_valid),
      .latents_suspect_i(latents_suspect || esum_error),
      .esum_i           (esum_held[esum_pointer_q]),
      .cfg_i            (cfg_i),
      .param_wr_i       (param_wr_i),
      .param_hit_o      (scorer_hit),
      .latents_o        (score_latents),
      .anomaly_o        (anomaly),
      .score_o          (score),
      .esum_o           (esum),
      .valid_o          (score_valid),
      .suspect_o        (score_suspect),
      .events_o         (scorer_events)
  );

  assign hist_score_o = '{valid: score_valid, score: score};

  // Own copy of TRIG_PAYLOAD, which picks the field of the alignment entry. Both payload
  // units run in every payload, and what an unselected unit reports is neither flagged nor
  // counted.
  logic [TrigPayloadWidth-1:0] payload_q;
  logic payload_mismatch;
  logic best_selected;
  logic super_selected;

  bz_tmr_reg #(
      .T         (logic [TrigPayloadWidth-1:0]),
      .ResetValue(PayloadLatents)
  ) u_payload (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (cfg_i.trig_payload),
      .q_o       (payload_q),
      .mismatch_o(payload_mismatch)
  );

  assign best_selected = payload_q == PayloadBest;
  assign super_selected = payload_q == PayloadSuper;

  // best-choice list
  bz_best_list_t best_list;
  logic best_take;
  logic best_list_error;
  logic best_parity_hit;
  logic best_mismatch;

  // the phase copy reads 1 before lock, so the take waits for lock
  assign best_take = phase_q == PhaseScore && slot_i.locked;

  bz_best_choice u_best (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .energy_i    (energy),
      .dead_i      (energy_dead),
      .quarter_i   (energy_quarter),
      .valid_i     (energy_valid),
      .take_i      (best_take),
      .list_o      (best_list),
      .list_error_o(best_list_error),
      .parity_hit_o(best_parity_hit),
      .mismatch_o  (best_mismatch)
  );

  // super cells
  bz_super_field_t super_field;
  logic super_field_error;
  logic super_parity_hit;
  logic super_mismatch;

  bz_super_cells u_super (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .energy_i     (energy),
      .dead_i       (energy_dead),
      .quarter_i    (energy_quarter),
      .valid_i      (energy_valid),
      .link_half_i  (cfg_i.shape.link_half),
      .take_i       (best_take),
      .field_o      (super_field),
      .field_error_o(super_field_error),
      .parity_hit_o (super_parity_hit),
      .mismatch_o   (super_mismatch)
  );

  // Alignment delay. The result of a slot is written in cycle 18 and read in cycle 30, the
  // same phase, so three entries used in turn hold the three slots in between.
  result_t score_result;
  result_t [AlignEntries-1:0] aligned;
  logic [AlignEntries-1:0] aligned_error;
  logic align_step;
  logic [AlignPointerWidth-1:0] align_pointer_d;
  logic [AlignPointerWidth-1:0] align_pointer_q;
  logic align_pointer_mismatch;
  result_t request_result;
  logic request_error;

  always_comb begin
    score_result = '{latents: score_latents, anomaly: anomaly, esum: esum};
    if (best_selected) score_result.latents = best_list;
    if (super_selected) score_result.latents = super_field;
  end

  assign align_step = phase_q == PhaseScore;

  for (genvar i = 0; i < AlignEntries; i++) begin : g_align
    bz_par_reg #(
        .Width($bits(result_t))
    ) u_align_reg (
        .clk_i  (clk_i),
        .en_i   (align_step && (align_pointer_q == AlignPointerWidth'(i))),
        .d_i    (score_result),
        .q_o    (aligned[i]),
        .error_o(aligned_error[i])
    );
  end

  assign align_pointer_d = (align_pointer_q >= AlignPointerWidth'(AlignEntries - 1)) ? '0 :
      align_pointer_q + 1'b1;

  bz_tmr_reg #(
      .T(logic [AlignPointerWidth-1:0]),
      .ResetValue('0)
  ) u_align_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (align_step),
      .d_i       (align_pointer_d),
      .q_o       (align_pointer_q),
      .mismatch_o(align_pointer_mismatch)
  );

  // an upset pointer can name the unused code, which reads as entry 0 and is flagged
  always_comb begin
    request_result = aligned[0];
    request_error  = aligned_error[0];
    for (int i = 1; i < AlignEntries; i++) begin
      if (align_pointer_q == AlignPointerWidth'(i)) begin
        request_result = aligned[i];
        request_error  = aligned_error[i];
      end
    end
    if (align_pointer_q >= AlignPointerWidth'(AlignEntries)) request_error = 1'b1;
  end

  // Anomaly bits. The pointer names the slot's entry from cycle 27 to 30, so its distance
  // bits are taken with the decoder's response in cycle 28 and the anomaly bits are
  // registered in cycle 29. The request then carries them straight from a register, and
  // the entry's own parity is still checked at the request.
  logic decoder_on;
  logic response_step;
  logic anomaly_step;
  score_pair_t pair_d;
  score_pair_t pair_q;
  logic pair_error;
  logic pair_hit;
  logic [NumThresholds-1:0] anomaly_d;
  logic [NumThresholds-1:0] anomaly_q;
  logic anomaly_error;
  logic decoder_suspect;

  assign decoder_on = decoder_enabled(cfg_i);
  assign response_step = phase_q == PhaseResponse;
  assign anomaly_step = phase_q == PhaseAnomaly;

  assign pair_d = '{
          distance: request_result.anomaly,
          recon: (decoder_on && dec_rsp_i.valid) ? dec_rsp_i.recon : '0
      };

  bz_par_reg #(
      .Width($bits(score_pair_t))
  ) u_pair (
      .clk_i  (clk_i),
      .en_i   (response_step),
      .d_i    (pair_d),
      .q_o    (pair_q),
      .error_o(pair_error)
  );

  assign anomaly_d = anomaly_bits(cfg_i.anomaly_mode, pair_q.distance, pair_q.recon);

  bz_par_reg #(
      .Width(NumThresholds)
  ) u_anomaly (
      .clk_i  (clk_i),
      .en_i   (anomaly_step),
      .d_i    (anomaly_d),
      .q_o    (anomaly_q),
      .error_o(anomaly_error)
  );

  // a missing response counts as a suspect one
  assign decoder_suspect = response_step && decoder_on && (!dec_rsp_i.valid || dec_rsp_i.suspect);

  // configuration state during a slot in flight
  logic [RunCountWidth-1:0] run_count_d;
  logic [RunCountWidth-1:0] run_count_q;
  logic run_count_mismatch;
  logic run_suspect;

  assign run_count_d = !cfg_i.run ? '0 :
      (run_count_q == RunCountMax) ? RunCountMax : run_count_q + 1'b1;

  bz_tmr_reg #(
      .T(logic [RunCountWidth-1:0]),
      .ResetValue('0)
  ) u_run_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (run_count_d),
      .q_o       (run_count_q),
      .mismatch_o(run_count_mismatch)
  );

  // run_count_q counts the cycles since the run flag was last low, up to the current one
  assign run_suspect = !cfg_i.run || (run_count_q < RunCountWidth'(RunWindow));

  // slot side-band
  slot_records_t records_d;
  slot_records_t records_q;
  slot_records_t records_updated;
  logic records_mismatch;

  // only a slot in flight is checked, the register is never loaded before the first one
  assign pair_hit = anomaly_step && records_q[EntryRequest].exists && pair_error;

  always_comb begin
    records_updated = records_q;

    if (slot_i.phase == '0) begin
      records_updated[EntryPresent].present = framing_valid && framing_ok;
    end

    if (act_valid && act_suspect) begin
      if (slot_i.phase == '0) records_updated[EntryActLast].suspect = 1'b1;
      else records_updated[EntryActFirst].suspect = 1'b1;
    end
    if (conv_valid && conv_suspect) records_updated[EntryConv].suspect = 1'b1;
    if (latents_valid && (latents_suspect || esum_error)) begin
      records_updated[EntryLatents].suspect = 1'b1;
    end
    if (score_valid && score_suspect) records_updated[EntryScore].suspect = 1'b1;
    if (best_take && best_selected && best_list_error) records_updated[EntryScore].suspect = 1'b1;
    if (best_take && super_selected && super_field_error) begin
      records_updated[EntryScore].suspect = 1'b1;
    end
    if (decoder_suspect) records_updated[EntryDecoder].suspect = 1'b1;
    if (pair_hit) records_updated[EntryRequest].suspect = 1'b1;

    records_d = records_updated;
    if (phase_q == PhaseLast) begin
      records_d[EntryFirst] = '{
          exists: slot_i.locked,
          present: 1'b0,
          tag: slot_i.crossing[TagWidth-1:0],
          suspect: wd_i.tag_unsync
      };
      for (int i = EntryFirst + 1; i <= SlotEntries; i++) records_d[i] = records_updated[i-1];
    end
  end

  bz_tmr_reg #(
      .T(slot_records_t),
      .ResetValue('0)
  ) u_records (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (records_d),
      .q_o       (records_q),
      .mismatch_o(records_mismatch)
  );

  // request to the framer in cycle 30
  logic request;

  assign request = (phase_q == PhaseScore) && records_q[EntryRequest].exists;

  always_comb begin
    trig_req_o = '0;
    trig_req_o.valid = request;
    trig_req_o.present = records_q[EntryRequest].present;
    trig_req_o.tag = records_q[EntryRequest].tag;
    trig_req_o.anomaly = anomaly_q;
    trig_req_o.latents = request_result.latents;
    trig_req_o.esum = request_result.esum;
    trig_req_o.suspect = records_q[EntryRequest].suspect || request_error || anomaly_error ||
        run_suspect;
  end

  // parity reports, one per cycle in fixed order
  bz_param_hit_t hit_d;
  logic hit_mismatch;

  always_comb begin
    if (capture_hit.valid) hit_d = capture_hit;
    else if (conv_hit.valid) hit_d = conv_hit;
    else if (dense_hit.valid) hit_d = dense_hit;
    else hit_d = scorer_hit;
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
    events_o = capture_events | conv_events | dense_events | scorer_events;
    events_o.parity_hit = events_o.parity_hit || (latents_valid && esum_held_error[esum_pointer_q]) ||
        pair_hit || (request && (request_error || anomaly_error)) ||
        (best_selected && best_parity_hit) || (super_selected && super_parity_hit);
    events_o.tmr_mismatch = events_o.tmr_mismatch || esum_pointer_mismatch ||
        align_pointer_mismatch || run_count_mismatch || records_mismatch || hit_mismatch ||
        phase_mismatch || verdict_mismatch || payload_mismatch || best_mismatch ||
        super_mismatch;
  end

`ifndef SYNTHESIS
  // unit outputs land in the phases the side-band expects
  a_framing_phase :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      framing_valid |-> slot_i.phase == '0);

  a_esum_phase :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      esum_valid |-> slot_i.phase == PhaseEsum);

  a_latents_phase :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      latents_valid |-> slot_i.phase == PhaseLatents);

  a_score_phase :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      score_valid |-> slot_i.phase == PhaseScore);

  a_phase_copy :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      slot_i.locked |-> phase_q == slot_i.phase);

  // once requests start, one leaves every slot
  a_request_every_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      trig_req_o.valid |-> ##4 trig_req_o.valid);

  a_request_spacing :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      trig_req_o.valid |=> !trig_req_o.valid ##1 !trig_req_o.valid ##1 !trig_req_o.valid);

  a_align_pointer_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      align_pointer_q < AlignPointerWidth'(AlignEntries));

  a_response_phase :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      dec_rsp_i.valid |-> slot_i.phase == PhaseResponse);

  // anomaly bits against the entry read at the request and the response two cycles back
  logic [NumThresholds-1:0][1:0] check_mode;
  logic [1:0][NumThresholds-1:0] check_recon;
  logic check_pair_hit;

  always_ff @(posedge clk_i) begin
    check_mode <= cfg_i.anomaly_mode;
    check_recon <= {check_recon[0], (decoder_on && dec_rsp_i.valid) ? dec_rsp_i.recon : '0};
    check_pair_hit <= pair_hit;
  end

  a_anomaly_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && !request_error && !anomaly_error && !check_pair_hit |->
      trig_req_o.anomaly == anomaly_bits(check_mode, request_result.anomaly, check_recon[1]));

  a_distance_mode :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && check_mode == '0 && !request_error && !anomaly_error && !check_pair_hit |->
      trig_req_o.anomaly == request_result.anomaly);

  a_decoder_suspect :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && $past(
      decoder_on && (!dec_rsp_i.valid || dec_rsp_i.suspect), 2
  ) |-> trig_req_o.suspect);

  // the slot of every request had its score out in cycle 18
  localparam int unsigned ScoreToRequest = 12;

  /* verilator lint_off TICKCOUNT */
  a_score_before_request :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request |-> $past(hist_score_o.valid, ScoreToRequest));
  /* verilator lint_on TICKCOUNT */

  // the request carries the field written in cycle 18, the latents, the list or the cells
  /* verilator lint_off TICKCOUNT */
  a_request_latents :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && !request_error && $past(align_step && payload_q == PayloadLatents, ScoreToRequest)
      |-> trig_req_o.latents == $past(score_latents, ScoreToRequest));

  a_request_best_list :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && !request_error && $past(align_step && best_selected, ScoreToRequest) |->
      trig_req_o.latents == $past(best_list, ScoreToRequest));

  a_request_super_field :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && !request_error && $past(align_step && super_selected, ScoreToRequest) |->
      trig_req_o.latents == $past(super_field, ScoreToRequest));

  a_best_error_suspect :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && $past(best_take && best_selected && best_list_error, ScoreToRequest) |->
      trig_req_o.suspect);

  a_super_error_suspect :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && $past(best_take && super_selected && super_field_error, ScoreToRequest) |->
      trig_req_o.suspect);
  /* verilator lint_on TICKCOUNT */

  // TRIG_PAYLOAD is a setting, so the copy changes only in the configuration state, and the
  // register file refuses the unused code
  a_payload_legal :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      payload_q inside {PayloadLatents, PayloadBest, PayloadSuper});

  a_payload_in_configuration :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      payload_q != $past(payload_q) && $past(rst_ni == 3'b111, 2) |-> !$past(cfg_i.run, 2));

  a_anomaly_loaded_before_request :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request |-> $past(anomaly_step) && $past(response_step, 2));

  // one framing verdict per slot, in cycle 2
  a_verdict_phase :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      verdict_o.valid |-> slot_i.locked && slot_i.phase == PhaseWidth'(1));

  a_verdict_every_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      verdict_o.valid |=> !verdict_o.valid ##1 !verdict_o.valid ##1 !verdict_o.valid ##1
      verdict_o.valid);

  // a slot taken with its numbers unsynchronized leaves suspect
  localparam int unsigned EntryToRequest = 30;

  /* verilator lint_off TICKCOUNT */
  a_unsync_suspect :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      request && $past(phase_q == PhaseLast && wd_i.tag_unsync, EntryToRequest)
      |-> trig_req_o.suspect);
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
