// the expected record of an event number: its kind, RecEmpty when the model holds none, and
// header bit 25
task automatic wdl_record(input logic [23:0] number, output rec_type_e kind, output bit unsync);
  kind = RecEmpty;
  unsync = 1'b0;
  foreach (env.chain.readout.stream[i]) begin
    if (env.chain.readout.stream[i].event_number == number) begin
      kind = env.chain.readout.stream[i].kind;
      unsync = env.chain.readout.stream[i].words[0][25];
    end
  end
endtask

// The front end moves by two cycles, so word 0 arrives in phase 2 of every slot: each slot
// is a framing error with front-end words, its frame is idle and its buffer row empty. LOCK
// trips at the verdict of the 64th such slot, the grid recovers and locks to the moved front
// end, and every frame and record after it matches the model.
task automatic test_wd_lock();
  int accepts;
  int unsigned recoveries_before[NumScopes];
  int framing_before;
  int framing_burst;
  int left_out[$];
  int move_slot;
  int after[$];
  int suspect_before;
  int unsync_before;
  int unsync_expected;
  longint first;
  longint word0;
  logic [23:0] first_event;
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 60;
  env.grid_monitor = MonLock;
  bring_up(WdfLatency);
  accepts = 0;

  // accepts before and during the burst, the last ones reading empty rows
  move_slot = env.slot_number + 100;
  for (int slot = env.slot_number + 2; slot < move_slot + 60; slot += 3) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end

  // word 0 in phase 2 from slot M on; slot M holds words 0 and 1 of one frame and word 0 of
  // the next, so it is the first framing error
  env.wait_until(env.cycle_of(move_slot, 0));
  framing_before = env.chain.counter(CntFramingErrors);
  recoveries_before = env.recoveries;
  env.lock_trip = -1;
  env.move_front_end(env.cycle_of(move_slot, 2));
  wd_wait_recovery(ScopeGrid, 4 * (LockBoundSlots + 8), first);
  framing_burst = env.chain.counter(CntFramingErrors) - framing_before;
  $display("lock: front end moved in cycle %0d, LOCK's condition in cycle %0d, grid recovery from cycle %0d, %0d framing errors",
           env.cycle_of(move_slot, 2), env.lock_trip, first, framing_burst);
  if (first < 0 || env.lock_trip < 0 || first != env.lock_trip + 2)
    env.error($sformatf("lock: grid recovery from cycle %0d, LOCK's condition held for 64 slots in cycle %0d",
                        first, env.lock_trip));
  if (env.lock_trip != env.cycle_of(move_slot + LockBoundSlots - 1, 3) + 2)
    env.error($sformatf("lock: the 64th slot's verdict in cycle %0d, %0d expected", env.lock_trip,
                        env.cycle_of(move_slot + LockBoundSlots - 1, 3) + 2));
  if (framing_burst != LockBoundSlots)
    env.error($sformatf("lock: %0d framing errors before the recovery, %0d expected", framing_burst,
                        LockBoundSlots));
  for (int scope = 0; scope < NumScopes; scope++) begin
    if (env.recoveries[scope] != recoveries_before[scope] + (scope == ScopeGrid))
      env.error($sformatf("lock: %0d recoveries of scope %0d", env.recoveries[scope], scope));
  end

  // relock on the moved front end's next word 0
  word0 = first + RecoveryCycles + ((env.fe_origin - first - RecoveryCycles) % 4 + 4) % 4;
  env.wait_until(word0 + 1);
  if (!env.locked || env.lock_cycle != word0)
    env.error($sformatf("lock: relock in cycle %0d, word 0 after the reset in cycle %0d",
                        env.locked ? env.lock_cycle : -1, word0));

  // after the relock: no data before L, data after it, both resets, frames at latency 32
  suspect_before = int'(env.suspect_frames_seen);
  unsync_before = int'(env.ro_rx.unsync_records);
  first_event = env.chain.readout.next_event;
  for (int slot = 5; slot < 300; slot += 7) begin
    env.command(slot, FcAccept, slot % 4);
    after.push_back(slot);
    accepts++;
  end
  env.command(150, FcPeriodReset, 3);
  env.command(200, FcCrossingReset, 0);
  env.wait_until(env.cycle_of(320, 3));
  env.drain(30_000);
  if (env.chain.tag_unsync) env.error("lock: TAG_UNSYNC still set in the model after both resets");
  env.reg_check(RegWatchdog, 1);

  // data frames from slot 20, after the training, to the crossing-counter reset suspect
  if (int'(env.suspect_frames_seen) - suspect_before != 200 - 20)
    env.error($sformatf("lock: %0d suspect data frames after the relock, %0d expected",
                        int'(env.suspect_frames_seen) - suspect_before, 200 - 20));

  // records of the accepts after the relock by the rule, an empty record for a drop
  unsync_expected = 0;
  foreach (after[i]) begin
    rec_type_e kind;
    bit unsync;
    wdl_record(first_event + 24'(i), kind, unsync);
    if (kind == RecEmpty) continue;
    if (after[i] < WdfLatency ? kind != RecNoData :
        kind != RecData || unsync != (after[i] - WdfLatency < 200))
      env.error($sformatf("lock: accept at slot %0d gives record type %h with header bit 25 %0b",
                          after[i], kind, unsync));
    if (kind == RecData && unsync) unsync_expected++;
  end
  if (unsync_expected == 0 ||
      int'(env.ro_rx.unsync_records) - unsync_before != unsync_expected)
    env.error($sformatf("lock: %0d records with header bit 25 after the relock, %0d expected",
                        int'(env.ro_rx.unsync_records) - unsync_before, unsync_expected));

  left_out = {};
  wd_check_counters(left_out);
  env.check_sticky(env.chain.flags());
  expect_recoveries(1, 0);
  pass_or_fail(400, accepts);
endtask
