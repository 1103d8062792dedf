// Slots after a relock at which the first and the second reset act, and the last slot
// waited for. A register read takes about 900 slots, and the read between the resets
// starts after the one at slot 30 has ended, so the second reset comes late.
localparam int WdfFirstReset = 400;
localparam int WdfSecondReset = 2000;
localparam int WdfLatency = 40;
localparam int WdfSlots = 2200;

// Accepts on every 16th slot from first to last. At half the transfers a record takes about
// 54 cycles, so the derandomizer has room again for the accepts after the relock.
task automatic wdf_traffic(input int first, input int last, inout int accepts);
  for (int slot = first; slot <= last; slot += 16) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
endtask

// A grid recovery that starts in cycle first, in the cycle after the one in which the ports
// first show FRAME's condition plus one: the other scopes left alone, and the relock on the
// first word 0 after the reset.
task automatic wdf_recovery(input string step, input longint first,
                            input int unsigned recoveries_before[NumScopes]);
  longint word0;
  longint waited;
  if (first < 0) begin
    env.error($sformatf("%s: no grid recovery", step));
    return;
  end
  if (env.frame_trip < 0 || first != env.frame_trip + 2)
    env.error($sformatf("%s: grid recovery from cycle %0d, FRAME's condition at the ports in cycle %0d",
                        step, first, env.frame_trip));
  for (int scope = 0; scope < NumScopes; scope++) begin
    if (env.recoveries[scope] != recoveries_before[scope] + (scope == ScopeGrid))
      env.error($sformatf("%s: %0d recoveries of scope %0d, %0d expected", step,
                          env.recoveries[scope], scope,
                          recoveries_before[scope] + (scope == ScopeGrid)));
  end
  word0 = first + RecoveryCycles + ((env.fe_origin - first - RecoveryCycles) % 4 + 4) % 4;
  waited = 0;
  while (!env.locked && waited < 200) begin
    env.wait_cycles(1);
    waited++;
  end
  if (!env.locked) env.error($sformatf("%s: no relock within 200 cycles of the recovery", step));
  else if (env.lock_cycle != word0)
    env.error($sformatf("%s: relock in cycle %0d, the first word 0 after the reset is in cycle %0d",
                        step, env.lock_cycle, word0));
endtask

// After a relock: training from slot 0, the slots unsynchronized until the later of the two
// resets, accepts with s < L and accepts of slots on both sides of that reset, TAG_UNSYNC
// read while it holds and once it has cleared, and records still completing.
task automatic wdf_after_relock(input string step, input bit crossing_first,
                                input int records_at_recovery);
  int suspect_before;
  int unsync_before;
  int no_data_before;
  int accepts[$];
  env.ro_rx.show_records = $test$plusargs("SHOW_RECORDS");
  suspect_before = int'(env.suspect_frames_seen);
  unsync_before = int'(env.ro_rx.unsync_records);
  no_data_before = int'(env.ro_rx.no_data_records);
  env.command(WdfFirstReset, crossing_first ? FcCrossingReset : FcPeriodReset, 1);
  env.command(WdfSecondReset, crossing_first ? FcPeriodReset : FcCrossingReset, 2);

  // no data before L, four accepts of unsynchronized slots, three of synchronized ones
  accepts = {10, 25, WdfLatency + 5, 300, WdfLatency + WdfFirstReset,
             WdfLatency + WdfSecondReset - 1, WdfLatency + WdfSecondReset,
             WdfLatency + WdfSecondReset + 1, WdfLatency + WdfSecondReset + 60};
  foreach (accepts[i]) env.command(accepts[i], FcAccept, i % 4);

  // the encoder's store restoring after the grid recovery, with two rounds owed
  env.wait_until(env.cycle_of(30, 0));
  if (!env.regs.restoring[0])
    env.error($sformatf("%s: the encoder's store not restoring after the grid recovery", step));
  env.reg_check(RegWatchdog, 1);
  env.wait_until(env.cycle_of(100, 0));
  if (int'(env.records_checked) == records_at_recovery)
    env.error($sformatf("%s: no record completed after the grid recovery", step));

  // TAG_UNSYNC between the two resets and after the second, RESTORING by the rounds owed
  env.wait_until(env.cycle_of(WdfFirstReset + 20, 0));
  if (!env.chain.tag_unsync) env.error($sformatf("%s: the model has TAG_UNSYNC clear between the resets", step));
  env.reg_check(RegWatchdog, 1);
  env.wait_until(env.cycle_of(WdfSlots, 3));
  env.reg_check(RegWatchdog, 1);
  if (env.chain.tag_unsync) env.error($sformatf("%s: the model still holds TAG_UNSYNC", step));

  // data frames from slot 20, after the training, to the second reset suspect
  if (int'(env.suspect_frames_seen) - suspect_before != WdfSecondReset - 20)
    env.error($sformatf("%s: %0d suspect data frames after the relock, %0d expected", step,
                        int'(env.suspect_frames_seen) - suspect_before, WdfSecondReset - 20));
  if (int'(env.ro_rx.unsync_records) - unsync_before != 4 ||
      int'(env.ro_rx.no_data_records) - no_data_before < 2)
    env.error($sformatf("%s: %0d data records with header bit 25 and %0d no-data records, 4 and at least 2 expected",
                        step, int'(env.ro_rx.unsync_records) - unsync_before,
                        int'(env.ro_rx.no_data_records) - no_data_before));
  $display("%s: relock in cycle %0d, %0d suspect frames, %0d records flagged unsynchronized",
           step, env.lock_cycle, int'(env.suspect_frames_seen) - suspect_before,
           int'(env.ro_rx.unsync_records) - unsync_before);
endtask

// Two FRAME faults in the run state, each with traffic on both links: (a) two copies of the
// timing unit's phase moved by one, which misplaces trigger word 0, and (b) two copies of a
// slot's present bit cleared in the encoder's side-band, which sends the slot's data frame
// as an idle frame. Each must start one grid recovery in the cycle the ports give, relock,
// train and flag the slots until both resets.
task automatic test_wd_frame();
  int accepts;
  int unsigned recoveries_before[NumScopes];
  int framing_model;
  int values[NumCounters];
  int left_out[$];
  int records;
  logic [7:0] data[$];
  longint first;
  longint fault_cycle;
  int fault_slot;
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 50;
  bring_up(WdfLatency);
  wd_find_phase();
  wd_find_present();
  accepts = 0;

  // (a) the phase moved in slot F, no command from F - 20 until the relock
  fault_slot = env.slot_number + 80;
  wdf_traffic(env.slot_number + 2, fault_slot - 21, accepts);
  env.wait_until(env.cycle_of(fault_slot, 1));
  recoveries_before = env.recoveries;
  fault_cycle = env.now();
  env.open_fault();
  wd_move_phase(1);
  env.regs.count(CntTmrCorrected);
  wd_wait_recovery(ScopeGrid, 400, first);
  $display("phase fault: moved in cycle %0d, grid recovery from cycle %0d", fault_cycle, first);
  framing_model = env.chain.counter(CntFramingErrors);
  records = int'(env.records_checked);
  wdf_recovery("phase fault", first, recoveries_before);
  wdf_after_relock("phase fault", 1'b0, records);

  // the misplaced slots may count framing errors between the fault and the recovery
  env.read_counters(values);
  if (values[CntFramingErrors] < framing_model ||
      values[CntFramingErrors] > framing_model + int'((first - fault_cycle) / 4) + 1)
    env.error($sformatf("phase fault: FRAMING_ERRORS %0d, the model counts %0d and %0d more slots passed before the recovery",
                        values[CntFramingErrors], framing_model, (first - fault_cycle) / 4 + 1));
  env.chain.counts[CntFramingErrors] += values[CntFramingErrors] - framing_model;
  left_out = {};
  wd_check_counters(left_out);
  env.check_sticky(env.chain.flags());

  // (b) the present bit of a slot cleared in the side-band, WD_FRAME and TMR cleared first
  data = {8'h20};
  env.reg_write(RegSticky2, data);
  data = {8'h01};
  env.reg_write(RegSticky0, data);
  fault_slot = int'(wd_present_slot) + 8 * ((env.slot_number + 80 - int'(wd_present_slot)) / 8);
  wdf_traffic(env.slot_number + 2, fault_slot + 8, accepts);
  recoveries_before = env.recoveries;
  wd_clear_present(fault_slot);
  env.regs.count(CntTmrCorrected);
  wd_wait_recovery(ScopeGrid, 400, first);
  if (first != env.cycle_of(fault_slot, 3) + 36)
    env.error($sformatf("present bit: grid recovery from cycle %0d, cycle 36 of slot %0d is %0d",
                        first, fault_slot, env.cycle_of(fault_slot, 3) + 36));
  records = int'(env.records_checked);
  wdf_recovery("present bit", first, recoveries_before);
  wdf_after_relock("present bit", 1'b1, records);

  left_out = {};
  wd_check_counters(left_out);
  env.check_sticky(env.chain.flags());
  env.drain(40_000);
  expect_recoveries(2, 0);
  pass_or_fail(2 * WdfSlots, accepts);
endtask
