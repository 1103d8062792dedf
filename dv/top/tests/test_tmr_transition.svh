// cycles in which copy 0 of the settings register changes, seen at the falling edge
longint up_cfg_changes[$];
bit up_cfg_watch;

task automatic up_watch_cfg();
  logic [$bits(`BZ_TMR_CFG.g_copy[0].value_q)-1:0] previous;
  previous = `BZ_TMR_CFG.g_copy[0].value_q;
  forever begin
    @(negedge clk);
    if (up_cfg_watch && `BZ_TMR_CFG.g_copy[0].value_q !== previous)
      up_cfg_changes.push_back(env.now());
    previous = `BZ_TMR_CFG.g_copy[0].value_q;
  end
endtask

// leave and re-enter the run state with one flip of one settings copy at the given offset
// from the start of the run request, or no flip for a negative copy
task automatic up_run_cycle(input longint offset, input int copy, input int bit_index);
  longint start;
  env.leave_run();
  env.wait_cycles(200);
  start = env.now();
  if (copy >= 0) begin
    fork
      begin
        env.wait_until(start + offset);
        #1ps;
        upset_tmr(1, copy, bit_index);
      end
    join_none
  end
  env.enter_run();
  env.wait_cycles(100);
endtask

task automatic test_tmr_transition();
  bz_rng rng;
  longint changes[$];
  int flips;
  int tmr_before;
  int tmr_after;
  int slot;
  int accepts;
  int indices[$];
  int snap_crossing;
  int snap_period;
  rng = new(seed + 1500);
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  fork
    up_watch_cfg();
  join_none
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // find the cycles in which the settings register changes during a run request
  up_cfg_watch = 1'b1;
  env.leave_run();
  env.wait_cycles(200);
  up_cfg_changes.delete();
  begin
    longint start;
    start = env.now();
    env.enter_run();
    foreach (up_cfg_changes[i]) changes.push_back(up_cfg_changes[i] - start);
  end
  up_cfg_watch = 1'b0;
  if (changes.size() == 0) env.error("the settings register did not change on the run request");
  foreach (changes[i])
    $display("tmr_transition: settings change %0d cycles after the request", changes[i]);

  // one flip per run entry, on each change cycle and its neighbours, every copy in turn
  flips = 0;
  foreach (changes[i]) begin
    for (int delta = -2; delta <= 2; delta++) begin
      up_run_cycle(changes[i] + delta, flips % 3, int'(rng.below(1024)));
      flips++;
    end
  end

  // timing numbers on the slot of a crossing-counter reset, one flip per reset, at each
  // cycle from the phase 3 before the slot to its phase 3
  accepts = 0;
  slot = env.slot_number + 20;
  for (int phase = -1; phase <= 3; phase++) begin
    for (int copy = 0; copy < 3; copy++) begin
      env.command(slot, FcCrossingReset, int'(rng.below(4)));
      env.command(slot + 3, FcSnapshot, 0);
      env.command(slot + 64 + 2, FcAccept, 1);
      env.command(slot + 64 + 3, FcAccept, 2);
      accepts += 2;
      env.wait_until(env.cycle_of(slot, 0) + phase);
      #1ps;
      upset_tmr(0, copy, int'(rng.below(1024)));
      flips++;
      slot += 90;
    end
  end
  env.wait_until(env.cycle_of(slot + 80, 3));
  env.drain(10_000);

  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  $display("tmr_transition: %0d flips, TMR_CORRECTED %0d -> %0d", flips, tmr_before, tmr_after);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("TMR_CORRECTED rose by %0d for %0d flips", tmr_after - tmr_before, flips));
  env.reg_check(RegCtrl, 1);
  env.reg_check(RegLatency, 6);
  env.reg_check(RegPeriodLen, 2);
  up_read16(RegSnapCrossing, snap_crossing);
  up_read16(RegSnapPeriod, snap_period);
  if (snap_crossing != int'(env.chain.snap_crossing) || snap_period != int'(env.chain.snap_period))
    env.error($sformatf(
              "snapshot reads crossing %0d period %0d, expected %0d and %0d",
              snap_crossing,
              snap_period,
              env.chain.snap_crossing,
              env.chain.snap_period
              ));
  indices = {CntAccepts, CntFramingErrors, CntRefusedWrites, CntParityHits};
  env.check_counters(indices);
  pass_or_fail(1500, accepts);
endtask
