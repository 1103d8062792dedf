// link resets of the test with the ALIGN_LEN and PRBS_LEN in force when each acts
int ht_resets[$];
int ht_align[$];
int ht_prbs[$];

task automatic ht_lengths(input int align, input int prbs);
  logic [7:0] data[$];
  lk_leave();
  data = {8'(align), 8'(prbs), 8'(prbs >> 8)};
  env.write_setting(RegAlignLen, data);
  lk_enter();
  if (int'(env.chain.cfg.align_len) != align || int'(env.chain.cfg.prbs_len) != prbs)
    env.error($sformatf("ALIGN_LEN %0d and PRBS_LEN %0d did not reach the model", align, prbs));
endtask

function automatic void ht_reset_at(input int slot);
  ht_resets.push_back(slot);
  ht_align.push_back(int'(env.chain.cfg.align_len));
  ht_prbs.push_back(int'(env.chain.cfg.prbs_len));
  env.command(slot, FcLinkReset, ht_resets.size() % 4);
endfunction

// the frame a slot must carry from the resets alone: 0 data, 1 alignment, 2 PRBS, with
// the frame's index in its part of the training
function automatic ctrl_type_e ht_expected(input longint slot, output int index);
  int last;
  longint offset;
  last = -1;
  foreach (ht_resets[i]) if (ht_resets[i] <= slot) last = i;
  index = 0;
  if (last < 0) return CtrlIdle;
  offset = slot - ht_resets[last];
  if (offset < ht_align[last]) begin
    index = int'(offset);
    return CtrlAlign;
  end
  if (offset < ht_align[last] + ht_prbs[last]) begin
    index = int'(offset) - ht_align[last];
    return CtrlPrbs;
  end
  return CtrlIdle;
endfunction

task automatic test_half_training();
  int indices[$];
  int values[NumCounters];
  int slot;
  int first_slot;
  int last_slot;
  int expected_training;
  int align_seen;
  int prbs_seen;
  int data_seen;
  int restarts;
  logic [15:0] shape;
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;
  shape = 16'(make_format_shape(2, 8, 8, 8, 4, 1'b1));
  bring_up_shape(64, shape);
  lk_watch = 1'b1;
  lk_run_first.push_back(env.now());

  // a whole training at the reset lengths, after 20 data frames
  env.wait_until(env.cycle_of(20, 0));
  slot = env.slot_number + 6;
  first_slot = slot - 20;
  ht_reset_at(slot);
  env.wait_until(env.cycle_of(slot + 40, 0));

  // Six alignment and 20 PRBS frames, restarted in a PRBS frame, in an alignment frame and
  // in the last PRBS frame, the last training then left to run out.
  ht_lengths(6, 20);
  slot = env.slot_number + 6;
  ht_reset_at(slot);
  ht_reset_at(slot + 6 + 7);
  ht_reset_at(slot + 6 + 7 + 3);
  ht_reset_at(slot + 6 + 7 + 3 + 6 + 20 - 1);
  env.wait_until(env.cycle_of(ht_resets[$] + 26 + 30, 0));

  // PRBS frames only, then alignment frames only with a restart in the first of them
  ht_lengths(0, 5);
  slot = env.slot_number + 6;
  ht_reset_at(slot);
  env.wait_until(env.cycle_of(slot + 20, 0));
  ht_lengths(3, 0);
  slot = env.slot_number + 6;
  ht_reset_at(slot);
  ht_reset_at(slot + 1);
  env.wait_until(env.cycle_of(slot + 20, 0));
  last_slot = env.slot_number - 12;
  env.wait_cycles(200);

  // every frame of the span against the resets, on the half link
  align_seen = 0;
  prbs_seen = 0;
  data_seen = 0;
  for (longint s = first_slot; s <= last_slot; s++) begin
    ctrl_type_e kind;
    int index;
    logic [127:0] frame;
    if (!lk_words.exists(s)) begin
      env.error($sformatf("no frame of slot %0d at the port", s));
      continue;
    end
    if (lk_decode(lk_words[s]) != LinkHalf) begin
      env.error($sformatf("slot %0d does not decode on the half link: %h", s, lk_words[s]));
      continue;
    end
    frame = lk_frame(lk_words[s], 1'b1);
    kind = ht_expected(s, index);
    if (kind == CtrlIdle) begin
      if (frame[63:62] != TrigHeaderData)
        env.error($sformatf("slot %0d outside training carries %h, not a data frame", s,
                            frame[63:0]));
      else data_seen++;
    end else if (lk_training_good(s, frame, 1'b1, kind, index)) begin
      if (kind == CtrlAlign) align_seen++;
      else prbs_seen++;
    end
  end

  // a training runs until its last frame or the next reset
  expected_training = 0;
  restarts = 0;
  foreach (ht_resets[i]) begin
    int length;
    length = ht_align[i] + ht_prbs[i];
    if (i + 1 < ht_resets.size() && ht_resets[i+1] - ht_resets[i] < length) begin
      length = ht_resets[i+1] - ht_resets[i];
      restarts++;
    end
    expected_training += length;
  end
  if (align_seen + prbs_seen != expected_training)
    env.error($sformatf("%0d alignment and %0d PRBS frames at the port, %0d training frames expected",
                        align_seen, prbs_seen, expected_training));
  void'(lk_check_steps("half_training"));
  if (restarts != 4 || align_seen < 20 || prbs_seen < 40 || data_seen < 100)
    env.error($sformatf("%0d restarts, %0d alignment, %0d PRBS and %0d data frames judged", restarts,
                        align_seen, prbs_seen, data_seen));

  // both counters read at the port against the resets, then against the models
  env.read_counters(values);
  if (values[CntLinkResets] != ht_resets.size())
    env.error($sformatf("LINK_RESETS is %0d after %0d link resets", values[CntLinkResets],
                        ht_resets.size()));
  if (values[CntTrainingFrames] != expected_training)
    env.error($sformatf("TRAINING_FRAMES is %0d, %0d frames were replaced",
                        values[CntTrainingFrames], expected_training));
  indices = {CntLinkResets, CntTrainingFrames, CntFramingErrors, CntFcReplaced, CntRefusedWrites};
  env.check_counters(indices);
  if (env.trig_rx.payload_errors != 0 || env.trig_rx.prbs_frames_half != prbs_seen ||
      env.trig_rx.align_frames_half != align_seen || env.full_frames_checked != 0)
    env.error($sformatf("receiver: %0d payload errors, %0d alignment and %0d PRBS half frames, %0d full frames compared",
                        env.trig_rx.payload_errors, env.trig_rx.align_frames_half,
                        env.trig_rx.prbs_frames_half, env.full_frames_checked));
  $display("half_training: %0d link resets (%0d of them restarts), %0d alignment and %0d PRBS half-link frames, %0d data frames, counters %0d and %0d",
           ht_resets.size(), restarts, align_seen, prbs_seen, data_seen,
           values[CntLinkResets], values[CntTrainingFrames]);
  pass_or_fail(last_slot - first_slot, 0);
endtask
