// Slots after the relock at which the crossing-counter reset and the period reset act, and
// the last slot judged. The crossing-counter reset acts at a multiple of 256 slots, so the
// tag of every slot stays the low byte of its slot number. Each register read takes about
// 650 slots, and the reads of STATUS and WATCHDOG must both end before the period reset.
localparam int WgfLeadSlots = 300;
localparam int WgfCrossingReset = 512;
localparam int WgfPeriodReset = 1500;
localparam int WgfLastSlot = 2100;
localparam int WgfAcceptStep = 13;
localparam int WgfCraftStep = 5;

// Slots first to last of the unsynchronized run after the relock: half-link data frames
// with their tag and the suspect bit set. Returns the frames judged.
function automatic int wgf_check_unsync(input longint first, input longint last);
  int judged;
  int wrong;
  judged = 0;
  wrong = 0;
  for (longint slot = first; slot <= last; slot++) begin
    logic [127:0] frame;
    if (!lk_words.exists(slot) || lk_decode(lk_words[slot]) != LinkHalf) begin
      if (wrong < 8)
        env.error($sformatf("unsynchronized slot %0d: no half-link frame at the port (%h)", slot,
                            lk_words.exists(slot) ? lk_words[slot] : 'x));
      wrong++;
      continue;
    end
    frame = lk_frame(lk_words[slot], 1'b1);
    if (frame[63:62] != TrigHeaderData || frame[61:54] != 8'(slot) || frame[9] !== 1'b1) begin
      if (wrong < 8)
        env.error($sformatf("unsynchronized slot %0d: frame %h, a suspect data frame with tag %h expected",
                            slot, frame[63:0], 8'(slot)));
      wrong++;
      continue;
    end
    judged++;
  end
  return judged;
endfunction

// A grid recovery in the run state on the half link with the best-choice list. LOCK trips
// on a front end moved by two cycles, as in wd_lock. The fault is at the ports and moves
// no copy of the slot phase or of the best-choice unit's control, so every slot gives one
// final list, which a_take_slot rests on, and the design's assertions stay on before,
// during and after the recovery. After the relock the framer must train and send
// half-link lists again from SHAPE and TRIG_PAYLOAD, which the recovery leaves alone.
task automatic test_wd_grid_format();
  bz_rng rng;
  int accepts;
  int unsigned recoveries_before[NumScopes];
  int framing_before;
  int framing_burst;
  int move_slot;
  int after[$];
  int left_out[$];
  int suspect_before;
  int unsync_before;
  int unsync_expected;
  int frames_before;
  int lk_frames_before;
  int lists_before;
  int training;
  int unsync_frames;
  int clean_frames;
  int ignored;
  int crafted;
  longint first;
  longint word0;
  logic [7:0] status;
  logic [23:0] first_event;
  planned_cycles = 80_000;
  rng = new(seed + 7300);
  env.ro_rx.ready_percent = 60;
  env.grid_monitor = MonLock;

  // half link, 16 latents of 2 bits, the list, the run state before the first lock
  bc_low_thresholds(rng);
  bc_bring_up(BestHalfShape, 1'b1, {2'(ModeEither), 2'(ModeDistance)});
  if (env.regs.cfg.period_len < WgfLastSlot)
    $fatal(1, "wd_grid_format: PERIOD_LEN %0d wraps the crossing number inside the test",
           env.regs.cfg.period_len);
  accepts = 0;

  // accepts before and during the burst of framing errors
  move_slot = env.slot_number + WgfLeadSlots;
  for (int slot = env.slot_number + 2; slot < move_slot + 60; slot += 3) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end

  // word 0 in phase 2 from slot M on, the 64th framing error trips LOCK
  env.wait_until(env.cycle_of(move_slot, 0));
  framing_before = env.chain.counter(CntFramingErrors);
  recoveries_before = env.recoveries;
  env.lock_trip = -1;
  env.move_front_end(env.cycle_of(move_slot, 2));
  wd_wait_recovery(ScopeGrid, 4 * (LockBoundSlots + 8), first);
  framing_burst = env.chain.counter(CntFramingErrors) - framing_before;
  $display("wd_grid_format: front end moved in cycle %0d, LOCK's condition in cycle %0d, grid recovery from cycle %0d",
           env.cycle_of(move_slot, 2), env.lock_trip, first);
  if (first < 0 || env.lock_trip < 0 || first != env.lock_trip + 2)
    env.error($sformatf("grid recovery from cycle %0d, LOCK's condition held for 64 slots in cycle %0d",
                        first, env.lock_trip));
  if (env.lock_trip != env.cycle_of(move_slot + LockBoundSlots - 1, 3) + 2)
    env.error($sformatf("the 64th slot's verdict in cycle %0d, %0d expected", env.lock_trip,
                        env.cycle_of(move_slot + LockBoundSlots - 1, 3) + 2));
  if (framing_burst != LockBoundSlots)
    env.error($sformatf("%0d framing errors before the recovery, %0d expected", framing_burst,
                        LockBoundSlots));
  for (int scope = 0; scope < NumScopes; scope++) begin
    if (env.recoveries[scope] != recoveries_before[scope] + (scope == ScopeGrid))
      env.error($sformatf("%0d recoveries of scope %0d", env.recoveries[scope], scope));
  end
  if (!env.chain.cfg.run) env.error("the recovery did not come in the run state");

  // relock on the moved front end's next word 0
  word0 = first + RecoveryCycles + ((env.fe_origin - first - RecoveryCycles) % 4 + 4) % 4;
  env.wait_until(word0 + 1);
  if (!env.locked || env.lock_cycle != word0)
    env.error($sformatf("relock in cycle %0d, word 0 after the reset in cycle %0d",
                        env.locked ? env.lock_cycle : -1, word0));
  lk_restart();
  lk_watch = 1'b1;
  frames_before = int'(env.frames_checked);
  lk_frames_before = int'(lk_frames);
  lists_before = int'(env.trig_rx.best_frames);
  suspect_before = int'(env.suspect_frames_seen);
  unsync_before = int'(env.ro_rx.unsync_records);
  first_event = env.chain.readout.next_event;
  bc_start_crafting(rng, WgfCraftStep);

  // accepts from before L to after the later reset, then both resets
  for (int slot = 5; slot < WgfLastSlot - 80; slot += WgfAcceptStep) begin
    if (slot == WgfCrossingReset || slot == WgfPeriodReset) continue;
    env.command(slot, FcAccept, slot % 4);
    after.push_back(slot);
    accepts++;
  end
  env.command(WgfCrossingReset, FcCrossingReset, 1);
  env.command(WgfPeriodReset, FcPeriodReset, 2);

  // the run state and the lock kept, the stores restoring
  env.wait_until(env.cycle_of(30, 0));
  if (!env.regs.restoring[0])
    env.error("the encoder's store not restoring after the grid recovery");
  env.read_status(status);
  if (status[StatusRun] !== 1'b1 || status[StatusLocked] !== 1'b1)
    env.error($sformatf("STATUS %h after the relock, locked and in the run state expected", status));

  // TAG_UNSYNC between the resets and after the later one
  env.wait_until(env.cycle_of(WgfCrossingReset + 20, 0));
  if (!env.chain.tag_unsync) env.error("the model has TAG_UNSYNC clear between the resets");
  env.reg_check(RegWatchdog, 1);
  if (env.now() >= env.cycle_of(WgfPeriodReset, 0))
    env.error("the WATCHDOG read between the resets ended after the period reset");
  env.wait_until(env.cycle_of(WgfPeriodReset + 20, 0));
  env.reg_check(RegWatchdog, 1);
  if (env.chain.tag_unsync) env.error("the model still holds TAG_UNSYNC after both resets");
  env.wait_until(env.cycle_of(WgfLastSlot + 1, 0));
  bc_stop_crafting();
  env.wait_cycles(300);
  env.drain(30_000);
  lk_watch = 1'b0;

  // training on the half link from slot 0, suspect lists to the period reset, clean after
  lk_check_run("training after the relock", 0, TrainingSlots - 1, BestHalfShape, 0, ignored,
               training);
  if (training != TrainingSlots)
    env.error($sformatf("%0d training frames after the relock, %0d expected", training,
                        TrainingSlots));
  unsync_frames = wgf_check_unsync(TrainingSlots, WgfPeriodReset - 1);
  if (unsync_frames != WgfPeriodReset - TrainingSlots)
    env.error($sformatf("%0d suspect data frames with their tag before the period reset, %0d expected",
                        unsync_frames, WgfPeriodReset - TrainingSlots));
  lk_check_run("after both resets", WgfPeriodReset, WgfLastSlot, BestHalfShape, -1, clean_frames,
               ignored);
  if (clean_frames != WgfLastSlot - WgfPeriodReset + 1)
    env.error($sformatf("%0d clean data frames from the period reset on, %0d expected",
                        clean_frames, WgfLastSlot - WgfPeriodReset + 1));
  if (int'(env.suspect_frames_seen) - suspect_before != WgfPeriodReset - TrainingSlots)
    env.error($sformatf("%0d suspect data frames after the relock, %0d expected",
                        int'(env.suspect_frames_seen) - suspect_before,
                        WgfPeriodReset - TrainingSlots));

  // each slot's own list from the first data frame after the recovery, by the specification
  // and by the receiver's rule
  crafted = bc_check_crafted("after the relock", TrainingSlots, WgfLastSlot, 1'b1);
  if (crafted < (WgfLastSlot - TrainingSlots) / WgfCraftStep - 2)
    env.error($sformatf("only %0d crafted lists judged after the relock", crafted));
  if (int'(env.trig_rx.best_frames) - lists_before < WgfLastSlot + 1 - TrainingSlots ||
      env.trig_rx.list_errors != 0)
    env.error($sformatf("%0d lists decoded after the relock, %0d out of rule",
                        int'(env.trig_rx.best_frames) - lists_before, env.trig_rx.list_errors));
  if (env.trig_rx.full_frames != 0 || env.trig_rx.training_frames(0) != 0 ||
      env.trig_rx.mixed_frames != 0 || env.trig_rx.undecodable_frames != 0)
    env.error($sformatf("receiver: %0d full-link frames (%0d training), %0d mixed and %0d undecodable",
                        env.trig_rx.full_frames, env.trig_rx.training_frames(0),
                        env.trig_rx.mixed_frames, env.trig_rx.undecodable_frames));
  if (int'(env.frames_checked) - frames_before + 12 < int'(lk_frames) - lk_frames_before ||
      lk_misplaced != 0)
    env.error($sformatf("%0d frames at the port after the relock, %0d compared with the model, %0d words misplaced",
                        int'(lk_frames) - lk_frames_before, int'(env.frames_checked) - frames_before,
                        lk_misplaced));

  // records of the accepts after the relock by the rule, an empty record for a drop
  unsync_expected = 0;
  foreach (after[i]) begin
    rec_type_e kind;
    bit unsync;
    wdl_record(first_event + 24'(i), kind, unsync);
    if (kind == RecEmpty) continue;
    if (after[i] < int'(env.chain.cfg.latency) ? kind != RecNoData :
        kind != RecData || unsync != (after[i] - int'(env.chain.cfg.latency) < WgfPeriodReset))
      env.error($sformatf("accept at slot %0d gives record type %h with header bit 25 %0b",
                          after[i], kind, unsync));
    if (kind == RecData && unsync) unsync_expected++;
  end
  if (unsync_expected == 0 || int'(env.ro_rx.unsync_records) - unsync_before != unsync_expected)
    env.error($sformatf("%0d records with header bit 25 after the relock, %0d expected",
                        int'(env.ro_rx.unsync_records) - unsync_before, unsync_expected));

  left_out = {};
  wd_check_counters(left_out);
  env.check_sticky(env.chain.flags());
  $display("wd_grid_format: relock in cycle %0d, %0d training, %0d suspect and %0d clean half-link frames, %0d crafted lists, %0d records with header bit 25",
           env.lock_cycle, training, unsync_frames, clean_frames, crafted, unsync_expected);
  expect_recoveries(1, 0);
  pass_or_fail(WgfLeadSlots + WgfLastSlot, accepts / 2);
endtask
