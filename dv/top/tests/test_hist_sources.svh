// Every frame of the last frozen bank in EXCLUDED and none in a bin, by the model and so,
// once compared, by the block
function automatic void hsrc_expect_excluded(input string what);
  bz_hist_period period;
  period = env.chain.hist.frozen();
  for (int w = 0; w < HistBins; w++) begin
    if (period.counts[w] != 0) env.error($sformatf("%s: bin %0d counts %0d", what, w,
                                                   period.counts[w]));
  end
  if (period.counts[HistExcluded] == 0) env.error($sformatf("%s: nothing excluded", what));
endfunction

task automatic test_hist_sources();
  int planned;
  int window;
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;

  // the reconstruction error selected while the decoder is disabled: every frame excluded
  env.params.draw_decoder(seed * 7 + 6);
  prepare_both();
  env.write_settings(64);
  env.hist_write_setup(hist_setup_byte(HistSourceError, 15, 1'b1));
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(300, 3));
  hist_snapshot(0);
  hist_check_swap("error source, decoder disabled");
  env.hist_read_kept(2);
  hsrc_expect_excluded("error source with the decoder disabled");
  planned += HistLatchedValues + HistBankValues;

  // The decoder enabled for anomaly bit 1, the error counted in its bins. Until its sweep
  // has filled the working copy the recon bits are left open; those frames are suspect.
  env.leave_run();
  window = env.open_loose();
  env.write_anomaly_mode({ModeReconstruction, ModeDistance});
  env.enter_run();
  env.close_loose(window);
  env.wait_cycles(4 * 250);
  hist_snapshot(1);
  hist_check_swap("error source, decoder enabled");
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;

  // a narrower error bin, the score at shift 0 beside the decoder, and the error at 23
  ht_period(hist_setup_byte(HistSourceError, 13, 1'b1), 200);
  ht_period(hist_setup_byte(HistSourceScore, 0, 1'b1), 150);
  ht_period(hist_setup_byte(HistSourceError, 23, 1'b1), 150);
  planned += 3 * (2 * HistLatchedValues + HistBankValues);
  hist_finish(planned, 1500);
endtask
