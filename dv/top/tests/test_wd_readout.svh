localparam int WdrAccepts = 40;

// One READOUT fault: the serializer's state or the derandomizer's copy control held in two
// copies at its idle value, then accepts every fourth slot. Entries fill with ro_valid_o low
// until READOUT trips 1,024 cycles after the first entry was taken; the readout recovers,
// every record owed is lost, and the next record shows the gap in event numbers.
task automatic wdr_fault(input string step, input bit serializer, input bit follow,
                         input bit run_state, inout int accepts);
  int unsigned recoveries_before[NumScopes];
  int lost_before;
  int owed;
  int first_slot;
  int records;
  int frames;
  longint first;
  longint decision;
  logic [23:0] event_before;
  if (run_state && !env.chain.cfg.run) env.enter_run();
  if (!run_state && env.chain.cfg.run) env.leave_run();
  env.ro_rx.follow_valid = follow;
  env.ro_rx.ready_percent = 100;
  env.readout_trip = -1;
  recoveries_before = env.recoveries;

  // held while the readout is idle, so the first accept after it starts the condition
  wd_sample_idle_readout();
  if (serializer) wd_hold_serializer(1'b1);
  else wd_hold_derand(1'b1);
  event_before = env.ro_rx.last_event;
  first_slot = env.slot_number + 3;
  for (int i = 0; i < WdrAccepts; i++) begin
    env.command(first_slot + 4 * i, FcAccept, i % 4);
    accepts++;
  end
  decision = env.cycle_of(first_slot, 1);
  lost_before = env.chain.readout.counts[CntLostRecords];
  frames = int'(env.frames_checked);
  wd_wait_recovery(ScopeReadout, ReadoutBoundCycles + 4 * WdrAccepts * 4 + 200, first);
  $display("%s: READOUT's condition held %0d cycles at the recovery by the bench's count", step,
           env.readout_run);
  if (serializer) wd_hold_serializer(1'b0);
  else wd_hold_derand(1'b0);
  owed = env.chain.readout.counts[CntLostRecords] - lost_before;
  $display("%s: first accept decided in cycle %0d, READOUT's condition for 1,024 cycles in %0d, readout recovery from %0d, %0d records lost",
           step, decision, env.readout_trip, first, owed);
  if (first < 0) begin
    env.error($sformatf("%s: no readout recovery", step));
    return;
  end
  if (env.readout_trip != decision + ReadoutBoundCycles || first != env.readout_trip + 2)
    env.error($sformatf("%s: readout recovery from cycle %0d, the first entry in use from %0d",
                        step, first, decision + 1));
  for (int scope = 0; scope < NumScopes; scope++) begin
    if (env.recoveries[scope] != recoveries_before[scope] + (scope == ScopeReadout))
      env.error($sformatf("%s: %0d recoveries of scope %0d", step, env.recoveries[scope], scope));
  end
  if (owed < DerandEntries)
    env.error($sformatf("%s: %0d records lost, all eight entries were held", step, owed));
  if (int'(env.frames_checked) == frames)
    env.error($sformatf("%s: no trigger frame compared across the recovery", step));

  // the next record carries the event number after every lost one
  for (int i = 0; i < 4; i++) begin
    env.command(env.slot_number + 3 + 5 * i, FcAccept, i % 4);
    accepts++;
  end
  records = int'(env.ro_rx.records);
  while (int'(env.ro_rx.records) == records && env.now() < first + 40 * 4 * WdrAccepts)
    env.wait_cycles(1);
  if (int'(env.ro_rx.records) == records)
    env.error($sformatf("%s: no record after the recovery", step));
  else if (env.ro_rx.last_event != event_before + 24'(owed) + 24'd1)
    env.error($sformatf("%s: first record after the recovery has event %0d, %0d lost after event %0d",
                        step, env.ro_rx.last_event, owed, event_before));
  env.wait_until(env.now() + 200);
  env.drain(20_000);
  env.ro_rx.follow_valid = 1'b0;
endtask

// READOUT faults in the serializer and in the derandomizer, each with a receiver that holds
// ro_ready_i high and one that raises it only after it sees ro_valid_o, in the run and the
// configuration state; no trigger frame may change.
task automatic test_wd_readout();
  int accepts;
  int left_out[$];
  int extra[NumCounters];
  planned_cycles = 200_000;
  bring_up(WdfLatency);
  accepts = 0;
  for (int slot = env.slot_number + 2; slot < env.slot_number + 100; slot += 5) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(env.slot_number + 110, 0));
  env.drain(10_000);

  wdr_fault("serializer, ready held high, run", 1'b1, 1'b0, 1'b1, accepts);
  wdr_fault("serializer, ready after valid, configuration", 1'b1, 1'b1, 1'b0, accepts);
  wdr_fault("derandomizer, ready held high, configuration", 1'b0, 1'b0, 1'b0, accepts);
  wdr_fault("derandomizer, ready after valid, run", 1'b0, 1'b1, 1'b1, accepts);

  $display("wd_readout: %0d suspect frames seen, the model counts %0d", env.suspect_frames_seen,
           env.chain.counts[CntSuspectFrames]);
  // the held copies mismatch the third copy in cycles the bench does not predict
  // SUSPECT_FRAMES against the suspect frames sent, because the run state is entered and
  // left at a cycle the bench knows only within the i2c transfer
  left_out = {CntTmrCorrected};
  extra[CntSuspectFrames] = int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames];
  wd_check_counters(left_out, extra);
  env.check_sticky(env.chain.flags(), 1 << StickyTmr);
  expect_recoveries(4, 0);
  pass_or_fail(1000, accepts - 4 * WdrAccepts);
endtask
