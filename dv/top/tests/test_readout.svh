task automatic test_readout();
  bz_rng rng;
  int first_slot;
  int accepts;
  int indices[$];
  rng = new(seed + 200);
  planned_cycles = 150_000;
  env.ro_rx.ready_percent = 45;
  env.digitizer.fault_percent = 2;
  bring_up(40);
  first_slot = env.slot_number + 2;
  accepts = 0;
  for (int slot = first_slot; slot < first_slot + 5000; slot++) begin
    if (rng.chance(12) || (slot % 400 < 6)) begin
      env.command(slot, FcAccept, int'(rng.below(4)));
      accepts++;
    end
  end
  env.wait_until(env.cycle_of(first_slot + 5000, 3));
  env.digitizer.fault_percent = 0;
  env.wait_until(env.cycle_of(first_slot + 5000 + 12, 3));
  env.ro_rx.ready_percent = 100;
  env.drain(20_000);
  indices = {
    CntAccepts,
    CntDroppedAccepts,
    CntLostRecords,
    CntFramingErrors,
    CntBufferCorrected,
    CntBufferUncorrectable
  };
  env.check_counters(indices);
  pass_or_fail(5000, accepts);
endtask
