localparam int WdfullDrops = 40;

// The link stalls with ro_ready_i low while 8 + 40 accepts arrive, so all eight entries are
// held and 40 drops are counted on the youngest; ro_valid_o stays high with the first word.
// Two copies of the serializer's link word are then held at its idle value, ro_valid_o
// falls, READOUT trips after 1,024 cycles and the readout recovers. LOST_RECORDS grows by
// exactly 8 + 40, and the next record's event number follows the lost ones.
task automatic wdfull_part(input string step, input bit run_state, inout int accepts);
  int unsigned recoveries_before[NumScopes];
  int lost_before;
  int dropped_before;
  int values_before[NumCounters];
  int values_after[NumCounters];
  int first_slot;
  int records;
  longint first;
  longint held;
  logic [23:0] event_before;
  if (run_state && !env.chain.cfg.run) env.enter_run();
  if (!run_state && env.chain.cfg.run) env.leave_run();
  env.readout_trip = -1;
  recoveries_before = env.recoveries;
  wd_sample_idle_readout();
  event_before = env.ro_rx.last_event;
  env.read_counters(values_before);
  lost_before = env.chain.readout.counts[CntLostRecords];
  dropped_before = env.chain.readout.counts[CntDroppedAccepts];

  // stalled link, one accept in every slot
  first_slot = env.slot_number + 3;
  env.ro_rx.stall_from = env.cycle_of(first_slot, 0);
  env.ro_rx.stall_until = 64'sh7FFF_FFFF_FFFF_FFFF;
  for (int i = 0; i < DerandEntries + WdfullDrops; i++) begin
    env.command(first_slot + i, FcAccept, i % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(first_slot + DerandEntries + WdfullDrops + 4, 0));
  if (vif.ro_valid !== 1'b1) env.error($sformatf("%s: ro_valid_o low on the stalled link", step));
  if (env.chain.readout.counts[CntDroppedAccepts] - dropped_before != WdfullDrops ||
      env.chain.readout.in_use(env.relative(env.now())) != DerandEntries)
    env.error($sformatf("%s: %0d drops and %0d entries in use, %0d and 8 intended", step,
                        env.chain.readout.counts[CntDroppedAccepts] - dropped_before,
                        env.chain.readout.in_use(env.relative(env.now())), WdfullDrops));

  // the link word held idle, so ro_valid_o falls with every entry held
  held = env.now();
  wd_hold_link(1'b1);
  wd_wait_recovery(ScopeReadout, ReadoutBoundCycles + 200, first);
  wd_hold_link(1'b0);
  env.ro_rx.stall_until = env.now();
  $display("%s: link word held in cycle %0d, READOUT's condition for 1,024 cycles in %0d, readout recovery from %0d",
           step, held, env.readout_trip, first);
  // the hold takes effect within the cycle in which it is placed
  if (env.readout_trip < held + ReadoutBoundCycles - 1 || env.readout_trip > held + ReadoutBoundCycles)
    env.error($sformatf("%s: link word held in cycle %0d, READOUT's condition held 1,024 cycles in %0d",
                        step, held, env.readout_trip));
  if (first < 0 || env.readout_trip < 0 || first != env.readout_trip + 2)
    env.error($sformatf("%s: readout recovery from cycle %0d, READOUT's condition held 1,024 cycles in %0d",
                        step, first, env.readout_trip));
  for (int scope = 0; scope < NumScopes; scope++) begin
    if (env.recoveries[scope] != recoveries_before[scope] + (scope == ScopeReadout))
      env.error($sformatf("%s: %0d recoveries of scope %0d", step, env.recoveries[scope], scope));
  end

  // the lost records, and the gap in the event numbers of the next record
  for (int i = 0; i < 4; i++) begin
    env.command(env.slot_number + 3 + 4 * i, FcAccept, i % 4);
    accepts++;
  end
  records = int'(env.ro_rx.records);
  while (int'(env.ro_rx.records) == records && env.now() < first + 2000) env.wait_cycles(1);
  if (env.ro_rx.last_event != event_before + 24'(DerandEntries + WdfullDrops) + 24'd1)
    env.error($sformatf("%s: first record after the recovery has event %0d, %0d lost after event %0d",
                        step, env.ro_rx.last_event, DerandEntries + WdfullDrops, event_before));
  env.wait_until(env.now() + 300);
  env.drain(20_000);
  env.read_counters(values_after);
  if (values_after[CntLostRecords] - values_before[CntLostRecords] != DerandEntries + WdfullDrops)
    env.error($sformatf("%s: LOST_RECORDS grew by %0d, %0d expected", step,
                        values_after[CntLostRecords] - values_before[CntLostRecords],
                        DerandEntries + WdfullDrops));
  if (env.chain.readout.counts[CntLostRecords] - lost_before != DerandEntries + WdfullDrops)
    env.error($sformatf("%s: the model lost %0d records", step,
                        env.chain.readout.counts[CntLostRecords] - lost_before));
  $display("%s: LOST_RECORDS %0d to %0d", step, values_before[CntLostRecords],
           values_after[CntLostRecords]);
endtask

task automatic test_wd_readout_full();
  int accepts;
  int left_out[$];
  int extra[NumCounters];
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  bring_up(WdfLatency);
  accepts = 0;
  for (int slot = env.slot_number + 2; slot < env.slot_number + 60; slot += 4) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(env.slot_number + 70, 0));
  env.drain(10_000);
  wdfull_part("all entries held, run", 1'b1, accepts);
  wdfull_part("all entries held, configuration", 1'b0, accepts);

  // the held copies mismatch the third copy in cycles the bench does not predict
  // SUSPECT_FRAMES against the suspect frames sent, because the run state is entered and
  // left at a cycle the bench knows only within the i2c transfer. The run state is entered
  // first, so that no suspect frame is counted while the counters are read, and the frames
  // in flight then are let out before the frames sent are counted.
  env.enter_run();
  env.wait_cycles(4 * 20);
  left_out = {CntTmrCorrected};
  extra[CntSuspectFrames] = int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames];
  wd_check_counters(left_out, extra);
  env.check_sticky(env.chain.flags(), 1 << StickyTmr);
  expect_recoveries(2, 0);
  pass_or_fail(1000, accepts - 2 * (DerandEntries + WdfullDrops));
endtask
