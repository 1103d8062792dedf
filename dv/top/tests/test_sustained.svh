task automatic test_sustained();
  int first_slot;
  int indices[$];
  planned_cycles = 70_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  bring_up(64);
  first_slot = env.slot_number;
  env.wait_until(env.cycle_of(first_slot + 5000 + 12, 3));
  if (env.trig_rx.frames < 5000) env.error($sformatf("%0d frames received", env.trig_rx.frames));
  indices = {CntFramingErrors, CntSuspectFrames, CntParityHits, CntAccepts};
  env.check_counters(indices);
  pass_or_fail(5000, 0);
endtask
