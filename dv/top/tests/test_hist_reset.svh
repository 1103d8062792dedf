// A hard reset under traffic with both banks holding counts, a read in the first cycle the
// block takes inputs, and a swap requested before lock that waits for slot 0.
task automatic test_hist_reset();
  bz_rng rng;
  int planned;
  int indices[$];
  rng = new(seed + 4300);
  planned_cycles = 1_000_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  planned = 0;

  // counts in both banks: a host swap, then frames in the new active bank
  prepare();
  env.write_settings(64);
  env.hist_write_setup(hist_setup_byte(HistSourceScore, 14, 1'b1));
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(200, 3));
  env.hist_swap();
  env.wait_cycles(4 * 12);
  hist_check_swap("host swap before the reset");
  planned += HistLatchedValues;
  env.wait_cycles(4 * rng.range(50, 150));

  // reset in mid-traffic; the first input cycle after it starts the read
  env.junk_until = 64'sh7FFF_FFFF_FFFF_FFFF;
  env.hard_reset(5);
  env.junk_until = env.inputs_from;
  env.wait_until(env.inputs_from);
  env.hist_read_kept(1);
  env.reg_check(RegHistSetup, 2);
  indices = {CntHistCorrected, CntHistUncorrectable, CntHistParityHits};
  env.check_counters(indices);
  planned += HistBankValues;

  // the active bank of the reset: a swap requested before lock, taken at slot 0, shows it
  // cleared with the reset setting and the numbers of slot 0
  env.write_settings(64);
  env.hist_swap();
  env.start_frames(env.now() + 200);
  env.wait_until(env.now() + 204);
  env.wait_until(env.cycle_of(300, 3));
  env.hist_read_kept(2);
  planned += HistBankValues;

  // counting resumes in the bank made active at slot 0
  env.enter_run();
  env.wait_cycles(4 * 300);
  hist_snapshot(2);
  hist_check_swap("snapshot swap after the reset");
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;
  hist_finish(planned, 700);
endtask
