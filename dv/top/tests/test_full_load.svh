task automatic test_full_load();
  logic [15:0] words[$];
  int indices[$];
  int chunk;
  int accepts;
  watchdog_limit = 6_500_000;
  env.ro_rx.ready_percent = 80;
  vif.rst_n = 1'b0;
  env.hard_reset(8);
  env.wait_cycles(ScrubRoundCycles + 100);
  env.write_settings(48);

  chunk = 128;
  for (int first = 0; first < ParamWords; first += chunk) begin
    words = {};
    for (int i = first; i < first + chunk && i < ParamWords; i++)
    words.push_back(env.params.words[i]);
    env.param_load(first, words);
  end
  for (int first = 0; first < ParamWords; first += chunk) begin
    env.param_check(first, (first + chunk <= ParamWords) ? chunk : ParamWords - first);
  end
  $display("full_load: load and readback done at cycle %0d", env.now());

  env.enter_run();
  env.start_frames(env.now() + 50);
  env.wait_until(env.now() + 54);
  accepts = 0;
  for (int slot = 60; slot < 600; slot += 5) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(612, 3));
  env.drain(10_000);
  indices = {CntRefusedWrites, CntAccepts, CntFramingErrors};
  env.check_counters(indices);
  pass_or_fail(600, accepts);
endtask
