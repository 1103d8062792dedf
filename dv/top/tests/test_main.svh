task automatic test_main();
  bz_rng rng;
  int first_slot;
  int last_slot;
  int accepts;
  int extra[NumCounters];
  int indices[$];
  rng = new(seed + 100);
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 70;
  bring_up(64, 1'b0, 100);

  // records of slots captured in the configuration state carry raw suspect
  accepts = 0;
  for (int slot = 70; slot < 74; slot++) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end

  // configuration-state slots are suspect, slots across the run entry take either value
  env.wait_cycles(400);
  env.enter_run();

  first_slot = env.slot_number + 2;
  last_slot = first_slot + 3000;
  for (int slot = first_slot; slot < last_slot; slot++) begin
    int pick;
    pick = int'(rng.below(100));
    if (pick < 20 && slot >= first_slot + 64 + 4) begin
      env.command(slot, FcAccept, int'(rng.below(4)));
      accepts++;
    end else if (pick < 23) begin
      env.command(slot, FcCalPulse, int'(rng.below(4)));
    end else if (pick < 26) begin
      bz_slot faulty;
      faulty = new();
      env.digitizer.plan(faulty);
      faulty.fault = frame_fault_e'(1 + rng.below(3));
      faulty.fault_word = int'(rng.below(4));
      faulty.frame = 1'b0;
      env.forced[slot] = faulty;
    end
  end
  env.wait_until(env.cycle_of(last_slot + 12, 3));
  env.drain(20_000);

  extra[CntSuspectFrames] = int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames];
  indices = {
    CntFramingErrors,
    CntAccepts,
    CntDroppedAccepts,
    CntFcCorrected,
    CntFcUncorrectable,
    CntFcUnassigned,
    CntFcReplaced,
    CntFcPrelock,
    CntSuspectFrames,
    CntRefusedWrites,
    CntLostRecords
  };
  env.check_counters(indices, extra);
  pass_or_fail(3000, accepts);
endtask
