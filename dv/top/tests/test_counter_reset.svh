task automatic test_counter_reset();
  bz_rng rng;
  logic [7:0] data[$];
  int indices[$];
  int accepts;
  rng = new(seed + 400);
  planned_cycles = 60_000;
  env.ro_rx.ready_percent = 85;
  prepare();
  env.write_settings(36);
  data = {8'd23, 8'd0};
  env.reg_write(RegPeriodLen, data);
  env.enter_run();
  env.start_frames(env.now() + 60);
  env.wait_until(env.now() + 64);

  accepts = 0;
  for (int slot = 40; slot < 900; slot++) begin
    int pick;
    pick = int'(rng.below(100));
    if (pick < 4) env.command(slot, FcCrossingReset, 1 + int'(rng.below(2)));
    else if (pick < 7) env.command(slot, FcPeriodReset, 1 + int'(rng.below(2)));
    else if (pick < 9) env.command(slot, FcSnapshot, int'(rng.below(4)));
    else if (pick < 25) begin
      env.command(slot, FcAccept, int'(rng.below(4)));
      accepts++;
    end
  end

  // a crossing reset in the slot after a wrap-around and one with a single error
  env.command(905, FcCrossingReset, 2, 4);
  env.command(906, FcSnapshot, 0);

  // period resets sent at both frame edges
  env.command(908, FcPeriodReset, 0);
  env.command(910, FcPeriodReset, 3);
  env.wait_until(env.cycle_of(920, 3));
  env.drain(10_000);
  env.regs.snap_crossing = env.chain.snap_crossing;
  env.regs.snap_period   = env.chain.snap_period;
  env.reg_check(RegSnapCrossing, 4);
  indices = {CntAccepts, CntFcCorrected, CntFramingErrors};
  env.check_counters(indices);
  pass_or_fail(900, accepts);
endtask
