task automatic test_lost();
  int first_slot;
  int accepts;
  int indices[$];
  planned_cycles = 900_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  first_slot = env.slot_number + 70;
  accepts = 8 + 65535 + 5;
  env.ro_rx.stall_from = env.cycle_of(first_slot, 0) - 8;
  env.ro_rx.stall_until = env.cycle_of(first_slot + accepts + 4, 0);
  for (int slot = first_slot; slot < first_slot + accepts; slot++) begin
    env.command(slot, FcAccept, slot % 4);
  end
  env.wait_until(env.cycle_of(first_slot + accepts + 12, 3));
  env.drain(300_000);
  if (env.chain.readout.counts[CntLostRecords] != 5)
    env.error($sformatf("model counts %0d lost records", env.chain.readout.counts[CntLostRecords]));
  indices = {CntAccepts, CntDroppedAccepts, CntLostRecords};
  env.check_counters(indices);
  env.regs.sticky[StickyDrop] = 1'b1;
  env.regs.sticky[StickyLost] = 1'b1;
  env.reg_check(RegSticky1, 1, 8'h30);
  pass_or_fail(accepts, 8 + 65535);
endtask
