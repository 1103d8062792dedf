// monitors with their WATCHDOG bit clear, and the WATCHDOG register

localparam logic [NumMonitors-1:0] WddAll = '1;

function automatic logic [NumMonitors-1:0] wdd_without(input int monitor);
  logic [NumMonitors-1:0] enables;
  enables = WddAll;
  enables[monitor] = 1'b0;
  return enables;
endfunction

// nothing tripped, recovered or counted since the numbers given
function automatic void wdd_expect_quiet(input string step, input int trips[NumMonitors],
                                         input int recoveries[NumScopes], input int sefi,
                                         input int timeouts);
  for (int m = 0; m < NumMonitors; m++) begin
    if (m != MonI2c && wt_trips[m].size() != trips[m])
      env.error($sformatf("%s: %s tripped with its bit clear", step, wt_monitor_names[m]));
  end
  for (int s = 0; s < NumScopes; s++) begin
    if (wt_recovery_first[s].size() != recoveries[s])
      env.error($sformatf("%s: %s recovered with the bit clear", step, wt_scope_names[s]));
  end
  if (wt_sefi_events.size() != sefi || wt_timeout_events.size() != timeouts)
    env.error($sformatf("%s: recovery events counted with the bit clear", step));
endfunction

// snapshot of the trips and recoveries so far
function automatic void wdd_snapshot(output int trips[NumMonitors], output int recoveries[NumScopes]);
  foreach (trips[m]) trips[m] = wt_trips[m].size();
  foreach (recoveries[s]) recoveries[s] = wt_recovery_first[s].size();
endfunction

// reset value, write and readback in the configuration state, bits 7:5 ignored, and the
// refusal in the run state
task automatic wdd_register();
  logic [7:0] value;
  logic [7:0] data[$];
  int refused_before;
  int refused_after;
  logic [7:0] sticky;
  int indices[$];
  wt_read_watchdog(value);
  if (value !== WtWatchdogBits) env.error($sformatf("WATCHDOG reset value %h", value));
  env.reg_check(RegWatchdog, 1);
  env.write_watchdog('0);
  wt_read_watchdog(value);
  if (value !== 8'h00) env.error($sformatf("WATCHDOG reads %h after writing 00", value));
  data = {8'hFF};
  env.reg_write(RegWatchdog, data);
  wt_read_watchdog(value);
  if (value !== WtWatchdogBits) env.error($sformatf("WATCHDOG reads %h after writing FF", value));
  env.reg_check(RegWatchdog, 1);
  data = {8'hEA};
  env.reg_write(RegWatchdog, data);
  wt_read_watchdog(value);
  if (value !== 8'h0A) env.error($sformatf("WATCHDOG reads %h after writing EA", value));

  // refused in the run state, counted once and flagged
  env.enter_run();
  up_read16(up_counter_pointer(CntRefusedWrites), refused_before);
  env.write_watchdog(5'b10101);
  wt_read_watchdog(value);
  up_read16(up_counter_pointer(CntRefusedWrites), refused_after);
  env.reg_read(RegSticky1, 1, data);
  sticky = data[0];
  $display("register: WATCHDOG %h in the run state, REFUSED_WRITES %0d -> %0d, STICKY1 %h", value,
           refused_before, refused_after, sticky);
  if (value !== 8'h0A) env.error($sformatf("WATCHDOG changed to %h in the run state", value));
  if (refused_after != refused_before + 1)
    env.error($sformatf("REFUSED_WRITES %0d -> %0d for one refused WATCHDOG write",
                        refused_before, refused_after));
  if (sticky[StickyRefused-8] !== 1'b1) env.error("REFUSED flag clear after a refused WATCHDOG write");
  env.reg_check(RegWatchdog, 1);
  indices = {CntRefusedWrites};
  env.check_counters(indices);
  env.leave_run();
  env.write_watchdog(WddAll);
  env.reg_check(RegWatchdog, 1);
endtask

// I2C held past its bound with its bit clear, then the transfer finished: the target still
// answers and nothing was counted
task automatic wdd_i2c();
  longint held_from;
  bit sampled;
  logic [7:0] value;
  int trips[NumMonitors];
  int recoveries[NumScopes];
  wdd_snapshot(trips, recoveries);
  env.write_watchdog(wdd_without(MonI2c));
  wi_hold(1'b1, held_from);
  if (held_from < 0) return;
  env.wait_until(held_from + longint'(I2cBoundCycles) + 2000);
  if (vif.sda_oe !== 1'b1) env.error("I2C: SDA released with the monitor disabled");
  wdd_expect_quiet("I2C disabled", trips, recoveries, 0, 0);
  env.i2c.clock_bit(1'b1, 1'b1, 1'b0, sampled);
  if (sampled !== 1'b0) env.error("I2C: the held acknowledge was not a 0");
  env.i2c.receive_byte(1'b1, value);
  env.i2c.stop();
  $display("I2C disabled: SDA held %0d cycles, then ID read as %h", env.now() - held_from, value);
  if (value !== IdValue) env.error($sformatf("I2C: ID read as %h after the hold", value));
  env.write_watchdog(WddAll);
  env.reg_check(RegWatchdog, 1);
endtask

// SCRUB held past its bound with its bit clear, then the bit set again with the fault held:
// the trip comes one bound after the write that set it
task automatic wdd_scrub(bz_rng rng, inout int sefi);
  longint write_first;
  longint write_last;
  longint trip;
  longint first;
  int trips[NumMonitors];
  int recoveries[NumScopes];
  wdd_snapshot(trips, recoveries);
  env.write_watchdog(wdd_without(MonScrub));
  wt_stop_sweep(WtEncoder);
  env.wait_cycles(ScrubBoundCycles + ScrubRoundCycles + int'(rng.below(200)));
  wdd_expect_quiet("SCRUB disabled", trips, recoveries, sefi, 0);
  write_first = env.now();
  env.write_watchdog(WddAll);
  write_last = env.now();
  wt_wait_trip(MonScrub, trips[MonScrub] + 1, write_last + ScrubBoundCycles + 64, trip);
  if (trip < 0) begin
    env.error("SCRUB: no trip after the bit was set again");
    wt_release_sweep(WtEncoder);
    return;
  end
  $display("SCRUB enabled again in cycles %0d to %0d, trip in %0d", write_first, write_last, trip);
  if (trip < write_first + ScrubBoundCycles || trip > write_last + ScrubBoundCycles + 1)
    env.error($sformatf("SCRUB tripped in cycle %0d, the bit was set in cycles %0d to %0d", trip,
                        write_first, write_last));
  wt_wait_recovery(ScopeStore, trip + 8, first);
  wt_release_sweep(WtEncoder);
  env.wait_until(first + RecoveryCycles + 1);
  wt_check_recovery("SCRUB enabled again", ScopeStore, recoveries[ScopeStore], trip);
  wt_check_restored("SCRUB enabled again", WtEncoder, first, write_first);
  sefi++;
endtask

// first cycle at least ahead cycles from now in the given phase of the block's slots
function automatic longint wdd_phase_cycle(input int phase, input int ahead);
  longint cycle;
  cycle = env.now() + ahead;
  while ((cycle - env.lock_cycle) % 4 != phase) cycle++;
  return cycle;
endfunction

// LOCK with the front end moved one cycle late against the block's slots for more than the
// bound, with its bit clear, and moved back; then the bit set and the front end moved
// again: the trip, a grid recovery and the relock on the moved front end
task automatic wdd_lock(inout int sefi);
  longint moved;
  longint trip;
  int trips[NumMonitors];
  int recoveries[NumScopes];
  wdd_snapshot(trips, recoveries);
  env.write_watchdog(wdd_without(MonLock));
  moved = wdd_phase_cycle(1, 16);
  env.move_front_end(moved);
  env.wait_until(moved + SlotCycles * (LockBoundSlots + 16));
  wdd_expect_quiet("LOCK disabled", trips, recoveries, sefi, 0);
  env.move_front_end(wdd_phase_cycle(0, 16));
  env.wait_cycles(SlotCycles * 40);
  wdd_expect_quiet("LOCK disabled, front end back", trips, recoveries, sefi, 0);

  env.write_watchdog(WddAll);
  env.lock_trip = -1;
  env.grid_monitor = MonLock;
  moved = wdd_phase_cycle(1, 16);
  env.move_front_end(moved);
  wt_wait_trip(MonLock, trips[MonLock] + 1, moved + SlotCycles * (LockBoundSlots + 8), trip);
  $display("LOCK enabled again: front end moved in cycle %0d, trip in %0d, expected in %0d", moved,
           trip, env.lock_trip);
  if (trip < 0 || trip != env.lock_trip)
    env.error($sformatf("LOCK tripped in cycle %0d, expected in %0d", trip, env.lock_trip));
  env.wait_recoveries(ScopeGrid, recoveries[ScopeGrid] + 1, 64);
  if (trip >= 0) begin
    env.wait_until(trip + 2 + RecoveryCycles + 1);
    wt_check_recovery("LOCK enabled again", ScopeGrid, recoveries[ScopeGrid], trip);
  end
  sefi++;

  while (!env.locked) env.wait_cycles(1);
  wdd_resync();
endtask

// READOUT with two copies of the serializer's state held idle while accepts arrive, past the
// bound with its bit clear, then released: the held records leave late and unchanged. Then
// the bit is set and the fault repeated, which must trip.
task automatic wdd_readout(inout int accepts, inout int sefi);
  int trips[NumMonitors];
  int recoveries[NumScopes];
  int first_slot;
  longint decision;
  wdd_snapshot(trips, recoveries);
  env.write_watchdog(wdd_without(MonReadout));
  env.readout_trip = -1;
  wd_sample_idle_readout();
  wd_hold_serializer(1'b1);
  first_slot = env.slot_number + 3;
  for (int i = 0; i < 12; i++) begin
    env.command(first_slot + 4 * i, FcAccept, i % 4);
    accepts++;
  end
  decision = env.cycle_of(first_slot, 1);
  env.wait_until(decision + ReadoutBoundCycles + 600);
  $display("READOUT disabled: first accept decided in cycle %0d, the ports show the condition for 1,024 cycles in %0d",
           decision, env.readout_trip);
  if (env.readout_trip < 0) env.error("READOUT disabled: the condition never held for the bound");
  wdd_expect_quiet("READOUT disabled", trips, recoveries, sefi, 0);
  wd_hold_serializer(1'b0);
  env.drain(30_000);
  wdd_expect_quiet("READOUT disabled, released", trips, recoveries, sefi, 0);
  env.write_watchdog(WddAll);
  wdr_fault("READOUT enabled again", 1'b1, 1'b0, 1'b0, accepts);
  sefi++;
endtask

// the crossing-counter and period resets that end TAG_UNSYNC after a relock
task automatic wdd_resync();
  int slot;
  env.wait_cycles(200);
  slot = env.slot_number + 4;
  env.command(slot, FcCrossingReset);
  env.command(slot + 3, FcPeriodReset);
  env.wait_until(env.cycle_of(slot + 6, 3));
  if (dut.wd_status.unsync !== 1'b0) env.error("TAG_UNSYNC still set after both resets");
endtask

// FRAME with two copies of a slot's present bit cleared in the side-band, so its data frame
// leaves as an idle frame, with the bit clear; then with the bit set, which must trip
task automatic wdd_frame(inout int sefi);
  int trips[NumMonitors];
  int recoveries[NumScopes];
  int slot;
  longint first;
  longint expected_first;
  wdd_snapshot(trips, recoveries);
  env.write_watchdog(wdd_without(MonFrame));
  wd_find_present();
  slot = int'(wd_present_slot) + 8 * ((env.slot_number + 40 - int'(wd_present_slot)) / 8);
  wd_clear_present(slot);
  env.regs.count(CntTmrCorrected);
  env.wait_until(env.cycle_of(slot + 40, 3));
  wdd_expect_quiet("FRAME disabled", trips, recoveries, sefi, 0);

  env.write_watchdog(WddAll);
  env.grid_monitor = MonFrame;
  slot = int'(wd_present_slot) + 8 * ((env.slot_number + 40 - int'(wd_present_slot)) / 8);
  wd_clear_present(slot);
  env.regs.count(CntTmrCorrected);
  expected_first = env.cycle_of(slot, 3) + 36;
  wd_wait_recovery(ScopeGrid, 400, first);
  $display("FRAME enabled again: slot %0d sent idle, grid recovery from cycle %0d", slot, first);
  if (first < 0 || first != expected_first)
    env.error($sformatf("FRAME: grid recovery from cycle %0d, cycle 36 of slot %0d is %0d", first,
                        slot, expected_first));
  // the lines are timed once the recovery has ended
  if (first >= 0) env.wait_until(first + RecoveryCycles + 1);
  if (wt_trips[MonFrame].size() != trips[MonFrame] + 1)
    env.error("FRAME: no trip event after the bit was set again");
  else wt_check_recovery("FRAME enabled again", ScopeGrid, recoveries[ScopeGrid], wt_trips[MonFrame][$]);
  sefi++;
  while (!env.locked) env.wait_cycles(1);
  wdd_resync();
endtask

// Each monitor's fault with its WATCHDOG bit clear: no recovery, nothing counted, no flag.
// SCRUB and LOCK are then enabled with their fault held and must trip. I2C has a test of
// its own, because its bound is long.
task automatic test_wd_disabled();
  bz_rng rng;
  int sefi;
  int accepts;
  int left_out[$];
  rng = new(seed + 7300);
  planned_cycles = 800_000;
  env.ro_rx.ready_percent = 100;
  prepare();
  env.quiet = 1'b1;
  sefi = 0;
  wdd_register();
  wt_expect_counts("register", 0, 0, 5'b00000);

  env.write_settings(64);
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  accepts = wt_plan_accepts(rng, env.slot_number + 70, 2000, 3);
  env.wait_cycles(400);

  wdd_scrub(rng, sefi);
  wt_expect_counts("SCRUB", sefi, 0, 5'b00100);
  wdd_readout(accepts, sefi);
  wt_expect_counts("READOUT", sefi, 0, 5'b01100);
  wdd_frame(sefi);
  wt_expect_counts("FRAME", sefi, 0, 5'b01101);
  wdd_lock(sefi);
  wt_expect_counts("LOCK", sefi, 0, 5'b01111);

  env.enter_run();
  env.wait_cycles(2000);
  expect_recoveries(sefi, 0);
  env.wait_until(env.cycle_of(env.slot_number + 80, 3));
  env.drain(20_000);

  // The held copies mismatch the third copy in cycles the bench does not predict. The model
  // takes each state change at the end of its transfer and the block at its byte, so the
  // suspect frames are counted as the ports showed them. The framer counts a frame at its
  // request, so a grid recovery may cut off up to two counted frames, all suspect in the
  // configuration state.
  left_out = {CntTmrCorrected, CntSuspectFrames};
  wd_check_counters(left_out);
  begin
    logic [7:0] data[$];
    int counted;
    int cut_limit;
    env.reg_read(RegCounterBase + 8'(2 * CntSuspectFrames), 2, data);
    counted = int'({data[1], data[0]});
    cut_limit = 2 * int'(env.recoveries[ScopeGrid]);
    if (counted < int'(env.suspect_frames_seen) ||
        counted > int'(env.suspect_frames_seen) + cut_limit)
      env.error($sformatf("SUSPECT_FRAMES %0d, %0d suspect data frames seen and %0d grid recoveries",
                          counted, env.suspect_frames_seen, env.recoveries[ScopeGrid]));
    $display("disabled: SUSPECT_FRAMES %0d, %0d seen at the ports", counted,
             env.suspect_frames_seen);
  end
  env.check_sticky(env.chain.flags(), 1 << StickyTmr);
  $display("disabled: %0d recoveries after the bits were set again, %0d accepts", sefi, accepts);
  pass_or_fail(1000, accepts / 2);
endtask

// I2C held past its bound with its bit clear, with the block idle
task automatic test_wd_i2c_disabled();
  planned_cycles = 3_000_000;
  prepare();
  env.quiet = 1'b1;
  wdd_i2c();
  wt_expect_counts("I2C disabled", 0, 0, 5'b00000);
  expect_recoveries(0, 0);
  pass_or_fail(0, 0);
endtask
