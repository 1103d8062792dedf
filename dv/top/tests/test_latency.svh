task automatic test_latency();
  int first_slot;
  int accepts;
  int indices[$];
  logic [7:0] data[$];
  planned_cycles = 80_000;
  env.ro_rx.ready_percent = 80;
  bring_up(250);

  // bursts of consecutive accepts, the second one across row 255
  first_slot = env.slot_number + 2;
  accepts = 0;
  for (int slot = 250; slot < 256; slot++) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  for (int slot = 505; slot < 513; slot++) begin
    env.command(slot, FcAccept, 3 - slot % 4);
    accepts++;
  end
  for (int slot = 700; slot < 708; slot++) begin
    env.command(slot, FcAccept, 0);
    accepts++;
  end
  env.wait_until(env.cycle_of(720, 3));
  env.drain(10_000);

  // shortest latency, set in the configuration state
  env.leave_run();
  data = {8'd32};
  env.reg_write(RegLatency, data);
  env.enter_run();
  first_slot = int'(env.relative(env.now()) / 4) + 32 + 12;
  for (int slot = first_slot; slot < first_slot + 300; slot++) begin
    if (slot % 3 != 0 || (slot >= first_slot + 250 && slot < first_slot + 262)) begin
      env.command(slot, FcAccept, slot % 4);
      accepts++;
    end
  end
  env.wait_until(env.cycle_of(first_slot + 300 + 12, 3));
  env.drain(20_000);
  indices = {CntAccepts, CntDroppedAccepts, CntLostRecords};
  env.check_counters(indices);
  pass_or_fail(1000, accepts);
endtask
