// Snapshot commands in every slot around a host swap command, so that whichever boundary
// takes the command also swaps for a snapshot. The take-over window that the environment
// notes must lie inside the run.
task automatic hs_merged_swap();
  longint start;
  int first_slot;
  int last_slot;
  start = env.relative(env.now());
  first_slot = int'((start + 1200) / 4);
  last_slot = int'((start + 2600) / 4);
  for (int slot = first_slot; slot <= last_slot; slot++) env.command(slot, FcSnapshot, slot % 4);
  env.hist_swap();
  if (!env.chain.hist.pending || env.chain.hist.pending_first < first_slot ||
      env.chain.hist.pending_last > last_slot)
    env.error($sformatf("host swap window of slots %0d to %0d not inside the snapshots of %0d to %0d",
                        env.chain.hist.pending_first, env.chain.hist.pending_last, first_slot,
                        last_slot));
  env.wait_until(env.cycle_of(last_slot + 12, 3));
  hist_check_swap("host swap among snapshot swaps");
  $display("hist_swaps: host swap met %0d snapshot swaps, %0d candidate boundaries",
           last_slot - first_slot + 1, env.chain.hist.resolved_candidates);
endtask

task automatic test_hist_swaps();
  bz_rng rng;
  bit kept;
  int planned;
  int discarded;
  int straddle_slot;
  int seq_before;
  rng = new(seed + 4100);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;

  // reset setting: score, shift 0, snapshot swaps; every frame not suspect goes to bin 31
  bring_up(64);
  env.reg_check(RegHistSetup, 2);
  env.wait_until(env.cycle_of(200, 3));

  // frames in flight in the configuration state are suspect and go to EXCLUDED
  env.leave_run();
  env.wait_cycles(600);
  env.enter_run();
  env.wait_until(env.cycle_of(env.slot_number + 150, 3));
  hist_snapshot(1);
  hist_check_swap("first snapshot swap");
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;

  // snapshot and host swaps in turn, the latched values after each
  for (int i = 0; i < 5; i++) begin
    env.wait_cycles(4 * rng.range(40, 120));
    env.hist_swap();
    env.wait_cycles(4 * 12);
    hist_check_swap($sformatf("host swap %0d", i));
    env.wait_cycles(4 * rng.range(20, 80));
    hist_snapshot(rng.range(0, 3));
    hist_check_swap($sformatf("snapshot swap %0d", i));
    planned += 2 * HistLatchedValues;
  end

  // a read across a snapshot swap is discarded by its two HIST_SEQ and read again
  discarded = env.hist_reads_discarded;
  straddle_slot = int'((env.relative(env.now()) + 40_000) / 4);
  env.command(straddle_slot, FcSnapshot, 2);
  env.hist_read(kept);
  if (kept || env.hist_reads_discarded != discarded + 1)
    env.error($sformatf("a read across the swap of slot %0d was not discarded", straddle_slot));
  env.hist_read_kept(2);
  planned += HistBankValues;

  // a host swap met by a snapshot swap at its boundary is one swap
  hs_merged_swap();
  planned += HistLatchedValues;

  // with HIST_SNAPSHOT clear a snapshot command does not swap; the setting change swaps
  env.leave_run();
  env.hist_write_setup(hist_setup_byte(HistSourceScore, 14, 1'b0));
  hist_check_swap("HIST_SNAPSHOT cleared");
  env.enter_run();
  seq_before = env.chain.hist.state.swaps;
  for (int i = 0; i < 3; i++) begin
    env.wait_cycles(4 * rng.range(30, 90));
    hist_snapshot(i);
  end
  hist_check_swap("snapshots with HIST_SNAPSHOT clear");
  if (env.chain.hist.state.swaps != seq_before)
    env.error("the model swapped on a snapshot with HIST_SNAPSHOT clear");
  env.hist_swap();
  env.wait_cycles(4 * 12);
  hist_check_swap("host swap after ignored snapshots");
  env.hist_read_kept(2);
  planned += 3 * HistLatchedValues + HistBankValues;

  // a snapshot command acts again once the setting has HIST_SNAPSHOT set
  env.leave_run();
  env.hist_write_setup(hist_setup_byte(HistSourceScore, 12, 1'b1));
  hist_check_swap("HIST_SNAPSHOT set");
  env.enter_run();
  env.wait_cycles(4 * 200);
  hist_snapshot(3);
  hist_check_swap("snapshot swap at shift 12");
  env.hist_read_kept(2);
  planned += 2 * HistLatchedValues + HistBankValues;
  hist_finish(planned, 3000);
endtask
