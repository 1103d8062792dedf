task automatic test_reset();
  bz_rng rng;
  int first_slot;
  int accepts;
  int waited;
  longint first_input;
  bit i2c_done;
  int indices[$];
  rng = new(seed + 300);
  planned_cycles = 60_000;
  env.ro_rx.ready_percent = 60;
  bring_up(40);
  first_slot = env.slot_number + 2;
  for (int slot = first_slot; slot < first_slot + 400; slot++) begin
    if (rng.chance(30)) env.command(slot, FcAccept, int'(rng.below(4)));
  end

  // reset while a data record is half sent
  env.wait_until(env.cycle_of(first_slot + 200, 0));
  waited = 0;
  while (!(env.ro_rx.words.size() > 4 && env.ro_rx.words.size() < 20) && waited < 5000) begin
    env.wait_cycles(1);
    waited++;
  end
  if (waited >= 5000) env.error("no record in flight for the reset");
  env.junk_until = 64'sh7FFF_FFFF_FFFF_FFFF;
  env.hard_reset(5);

  // frame word 0, fast command, ro_ready_i and i2c start all in the first cycle taken;
  // the bytes and frame words of the cycle before must be ignored
  first_input = env.inputs_from;
  env.junk_until = first_input;
  env.start_frames(first_input);
  env.timing.send_byte(first_input - 1, fc_encode(FcCalPulse));
  env.timing.send_byte(first_input, fc_encode(FcAccept));
  env.ro_rx.ready_percent = 100;

  // accepts while L = 64 is more than the slots since lock, then after
  accepts = 1;
  for (int slot = 4; slot < 140; slot++) begin
    if (slot % 3 == 0) begin
      env.timing.command(first_input, slot, FcAccept, slot % 4);
      accepts++;
    end
  end
  env.wait_until(first_input);
  i2c_done = 1'b0;
  fork
    begin
      env.reg_check(RegId, 2);
      i2c_done = 1'b1;
    end
  join_none
  env.wait_until(env.cycle_of(152, 3));
  env.drain(20_000);
  wait (i2c_done);
  indices = {CntAccepts, CntFcPrelock, CntFramingErrors, CntDroppedAccepts};
  env.check_counters(indices);
  pass_or_fail(150, accepts);
endtask
