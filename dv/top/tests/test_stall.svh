task automatic test_stall();
  int first_slot;
  int accepts;
  int indices[$];
  planned_cycles = 60_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  first_slot = env.slot_number + 70;
  env.ro_rx.stall_from = env.cycle_of(first_slot, 0) - 8;
  env.ro_rx.stall_until = env.cycle_of(first_slot, 0) + 1200;
  accepts = 0;
  for (int slot = first_slot; slot < first_slot + 320; slot++) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(first_slot + 320 + 12, 3));
  env.drain(30_000);
  if (env.chain.readout.counts[CntDroppedAccepts] < 267)
    env.error($sformatf("only %0d accepts dropped", env.chain.readout.counts[CntDroppedAccepts]));
  indices = {CntAccepts, CntDroppedAccepts, CntLostRecords};
  env.check_counters(indices);
  env.regs.sticky[StickyDrop] = 1'b1;
  env.reg_check(RegSticky1, 1, 8'h30);
  pass_or_fail(400, accepts);
endtask
