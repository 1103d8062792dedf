task automatic test_i2c();
  bz_rng rng;
  logic [7:0] data[$];
  logic [15:0] words[$];
  bit ok;
  int address;
  int indices[$];
  int rates[6] = '{1000, 1000, 1000, 1000, 400, 100};
  int skews[6] = '{0, 16, -16, 0, 100, 300};
  int glitches[6] = '{0, 0, 0, 20, 20, 0};
  rng = new(seed + 500);
  planned_cycles = 1_500_000;
  vif.i2c_addr = 3'b011;
  env.i2c.target = {I2cAddrBase, 3'b011};
  prepare();

  // identity and reset values
  env.reg_check(RegId, 3);
  env.reg_check(RegSticky0, 2);
  env.reg_check(RegLatency, 10);
  env.reg_check(RegPeriodLen, 2);

  for (int mode = 0; mode < 6; mode++) begin
    env.i2c.set_rate(rates[mode]);
    env.i2c.skew_ns = skews[mode];
    env.i2c.glitch_percent = glitches[mode];
    $display("i2c mode %0d: %0d kbit/s, data change %0d ns from scl fall, glitches %0d%%", mode,
             rates[mode], skews[mode], glitches[mode]);
    data = {
      8'(rng.range(32, 250)),
      8'(rng.below(32)),
      8'(rng.below(32)),
      8'(rng.below(32)),
      8'(rng.below(16)),
      8'(rng.below(9)),
      8'(rng.below(40)),
      8'h00
    };
    env.reg_write(RegLatency, data);
    env.reg_check(RegLatency, 8);
    address = int'(rng.below(ParamWords - 8));
    words   = {};
    for (int i = 0; i < 6; i++) words.push_back(16'(rng.next()));
    env.param_load(address, words);
    env.param_check(address, 6);
    env.reg_check(RegParamAddr, 2);
    env.reg_check(RegId, 2);
  end
  env.i2c.set_rate(1000);
  env.i2c.skew_ns = 100;
  env.i2c.glitch_percent = 0;

  // another target address is ignored
  env.i2c.target = {I2cAddrBase, 3'b101};
  data = {8'd99};
  env.i2c.write_bytes(RegLatency, data, ok);
  if (ok) env.error("transfer for another address acknowledged");
  env.i2c.target = {I2cAddrBase, 3'b011};
  env.reg_check(RegLatency, 1);

  // read-only and unmapped writes are ignored and not refused
  data = {8'h5A};
  env.reg_write(RegId, data);
  env.reg_write(8'h19, data);
  env.reg_check(RegId, 1);
  env.reg_check(8'h19, 1);

  // a load past the last word in the configuration state
  words = {16'hBEEF};
  env.param_load(ParamWords, words);
  env.reg_check(RegParamAddr, 2);

  // latency outside 32 to 250, then settings and a load in the run state
  data = {8'd31};
  env.reg_write(RegLatency, data);
  data = {8'd251};
  env.reg_write(RegLatency, data);
  env.reg_check(RegLatency, 1);
  env.reg_check(RegSticky1, 1, 8'h0C);
  env.enter_run();
  data = {8'd40, 8'd3};
  env.reg_write(RegLatency, data);
  words = {16'h1234};
  env.param_load(10, words);
  data = {8'd77, 8'd1};
  env.reg_write(RegPeriodLen, data);
  env.reg_check(RegPeriodLen, 2);
  env.param_check(8, 4);
  env.reg_check(RegLatency, 5);
  indices = {CntRefusedWrites};
  env.check_counters(indices);
  env.reg_check(RegSticky1, 1, 8'h0C);

  // write one to clear
  data = {8'h00, 8'h0C};
  env.reg_write(RegSticky0, data);
  env.reg_check(RegSticky1, 1, 8'h0C);

  // clear the counters and keep the run state
  data = {8'h03};
  env.reg_write(RegCtrl, data);
  env.check_counters(indices);
  env.reg_check(RegCtrl, 1);

  // unmapped addresses
  env.reg_check(8'h19, 2);
  env.reg_check(8'h54, 4);
  pass_or_fail(0, 0);
endtask
