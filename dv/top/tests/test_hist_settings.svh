// A bank of a setting: written in the configuration state, which swaps, then frames in the
// run state closed by a snapshot swap and read whole.
task automatic ht_period(input logic [7:0] setup, input int slots);
  env.leave_run();
  env.hist_write_setup(setup);
  env.reg_check(RegHistSetup, 1);
  hist_check_swap($sformatf("HIST_SETUP %h", setup));
  env.enter_run();
  env.wait_cycles(4 * slots);
  hist_snapshot(1);
  hist_check_swap($sformatf("snapshot swap with HIST_SETUP %h", setup));
  env.hist_read_kept(2);
endtask

task automatic test_hist_settings();
  logic [7:0] data[$];
  int planned;
  int seq_before;
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;

  // A setting written before lock swaps at slot 0, and the block locks and runs frames in
  // the configuration state: every frame is suspect, so no bin moves.
  prepare();
  env.write_settings(64);
  env.hist_write_setup(hist_setup_byte(HistSourceScore, 14, 1'b1));
  env.reg_check(RegHistSetup, 1);
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(400, 3));
  hist_check_swap("HIST_SETUP before lock");
  env.hist_swap();
  env.wait_cycles(4 * 12);
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;

  // HIST_SETUP in the run state is refused and swaps nothing; bit 7 is ignored
  env.enter_run();
  env.wait_cycles(4 * 300);
  seq_before = env.chain.hist.state.swaps;
  data = {hist_setup_byte(HistSourceScore, 3, 1'b1)};
  env.reg_write(RegHistSetup, data);
  env.reg_check(RegHistSetup, 2);
  env.wait_cycles(4 * 20);
  hist_snapshot(2);
  hist_check_swap("snapshot swap after a refused HIST_SETUP");
  if (env.chain.hist.state.swaps != seq_before + 1)
    env.error("the refused HIST_SETUP write swapped in the model");
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;

  // shifts that spread the scores over the bins, then 23, which puts them in bins 0 and 1
  ht_period(hist_setup_byte(HistSourceScore, 12, 1'b1) | 8'h80, 250);
  ht_period(hist_setup_byte(HistSourceScore, 16, 1'b1), 250);
  ht_period(hist_setup_byte(HistSourceScore, 23, 1'b1), 150);
  planned += 3 * (2 * HistLatchedValues + HistBankValues);

  // a write of the setting in force swaps nothing
  env.leave_run();
  seq_before = env.chain.hist.state.swaps;
  env.hist_write_setup(hist_setup_byte(HistSourceScore, 23, 1'b1));
  env.wait_cycles(4 * 20);
  hist_check_swap("HIST_SETUP written with the setting in force");
  if (env.chain.hist.state.swaps != seq_before)
    env.error("the model swapped on a HIST_SETUP write of the setting in force");
  env.reg_check(RegHistCtrl, 1);
  planned += HistLatchedValues;

  // counters are read in the run state, where SUSPECT_FRAMES holds still
  env.enter_run();
  env.wait_cycles(4 * 20);
  hist_finish(planned, 2000);
endtask
