task automatic test_fast_commands();
  int slot;
  int indices[$];
  planned_cycles = 80_000;
  env.ro_rx.ready_percent = 90;
  prepare();
  env.write_settings(64);
  env.enter_run();

  // three bytes before lock are counted and dropped
  env.timing.send_byte(env.now() + 20, fc_encode(FcAccept));
  env.timing.send_byte(env.now() + 31, fc_encode(FcCalPulse));
  env.timing.send_byte(env.now() + 45, 8'hFF);
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);

  // single errors in each bit, on accepts and calibration pulses
  slot = 80;
  for (int flip = 0; flip < 8; flip++) begin
    env.command(slot, FcAccept, flip % 4, flip);
    env.command(slot + 3, FcCalPulse, 3 - flip % 4, flip);
    slot += 7;
  end

  // double errors are discarded
  for (int flip = 0; flip < 8; flip++) begin
    env.command(slot, FcAccept, flip % 4, flip, (flip + 3) % 8);
    env.command(slot + 2, FcCalPulse, 1, flip, (flip + 1) % 8);
    slot += 5;
  end

  // idle acts as no command
  env.command(slot, FcIdle, 2);
  slot += 2;

  // unassigned codes
  for (int code = 7; code < 16; code++) begin
    env.command(slot, 4'(code), code % 4);
    slot += 2;
  end

  // two and three bytes in one slot, the last one acts
  env.timing.send_byte(env.cycle_of(slot - 1, 0), fc_encode(FcCalPulse));
  env.timing.send_byte(env.cycle_of(slot - 1, 2), fc_encode(FcAccept));
  slot += 3;
  env.timing.send_byte(env.cycle_of(slot - 1, 1), fc_encode(FcAccept));
  env.timing.send_byte(env.cycle_of(slot - 1, 2), fc_encode(FcSnapshot));
  env.timing.send_byte(env.cycle_of(slot - 1, 3), fc_encode(FcCalPulse));
  slot += 3;

  // phase 3 of slot s and phase 0 of slot s + 1
  env.timing.send_byte(env.cycle_of(slot - 1, 3), fc_encode(FcCalPulse));
  env.timing.send_byte(env.cycle_of(slot, 0), fc_encode(FcAccept));
  slot += 4;

  // link reset, a second one during training, and a corrected one
  env.command(slot, FcLinkReset, 2);
  env.command(slot + 10, FcLinkReset, 0);
  env.command(slot + 50, FcLinkReset, 1, 6);
  env.command(slot + 80, FcSnapshot, 3);
  env.command(slot + 81, FcAccept, 3);
  slot += 100;

  env.wait_until(env.cycle_of(slot + 12, 3));
  env.drain(10_000);
  indices = {
    CntFcCorrected,
    CntFcUncorrectable,
    CntFcUnassigned,
    CntFcReplaced,
    CntFcPrelock,
    CntLinkResets,
    CntTrainingFrames,
    CntAccepts,
    CntFramingErrors
  };
  env.check_counters(indices);
  env.regs.snap_crossing = env.chain.snap_crossing;
  env.regs.snap_period   = env.chain.snap_period;
  env.reg_check(RegSnapCrossing, 4);
  env.regs.sticky[StickyFcCorrected] = 1'b1;
  env.regs.sticky[StickyFcError] = 1'b1;
  env.reg_check(RegSticky0, 2, 8'h80);
  env.reg_check(RegSticky1, 1, 8'h01);
  pass_or_fail(slot, 11);
endtask
