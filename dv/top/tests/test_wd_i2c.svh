// I2C target held in a read with SCL stopped low while it pulls SDA

// first cycle of the latest run of sda_oe_o high, seen at the falling edges
longint wi_sda_rise = -1;
logic wi_sda_last = 1'b0;

always @(negedge clk) begin
  if (vif.sda_oe === 1'b1 && wi_sda_last !== 1'b1) wi_sda_rise = longint'(vif.cycle);
  wi_sda_last = vif.sda_oe;
end

// Held on the acknowledge of the read address (ack_hold) or on data bit 6 of ID (8'hB2),
// the first 0 of the byte. Returns the first cycle with sda_oe_o high, -1 when the target
// never pulled SDA.
task automatic wi_hold(input bit ack_hold, output longint held_from);
  bit ack;
  bit sampled;
  logic [7:0] address;
  held_from = -1;
  env.i2c.start();
  env.i2c.send_byte({env.i2c.target, 1'b0}, ack);
  if (!ack) env.error("hold: address not acknowledged");
  env.i2c.send_byte(RegId, ack);
  if (!ack) env.error("hold: pointer not acknowledged");
  env.i2c.start();
  address = {env.i2c.target, 1'b1};
  if (ack_hold) begin
    for (int i = 7; i >= 0; i--) env.i2c.clock_bit(address[i], (i == 0) ? 1'b1 : address[i-1], 1'b1, sampled);
  end else begin
    env.i2c.send_byte(address, ack);
    if (!ack) env.error("hold: read address not acknowledged");
    env.i2c.clock_bit(1'b1, 1'b1, 1'b1, sampled);
    if (sampled !== IdValue[7]) env.error($sformatf("hold: ID bit 7 read as %b", sampled));
  end
  env.i2c.wait_ns(env.i2c.low_ns() / 2);
  for (int i = 0; i < 64 && vif.sda_oe !== 1'b1; i++) env.wait_cycles(1);
  if (vif.sda_oe !== 1'b1) begin
    env.error("hold: the target does not pull SDA with SCL held low");
    return;
  end
  held_from = wi_sda_rise;
endtask

localparam longint WiHoldLimit = longint'(I2cBoundCycles) + 64;

// One hold through the I2C bound: the trip 2^21 cycles after SDA was first pulled, one I2C
// recovery, SDA released within it and the target answering the next START.
task automatic wi_timeout(input string step, input bit ack_hold, input int timeouts);
  longint held_from;
  longint first;
  longint released;
  int index;
  logic [7:0] data[$];
  index = wt_recovery_first[ScopeI2c].size();
  wi_hold(ack_hold, held_from);
  if (held_from < 0) return;
  $display("%s: SDA held from cycle %0d", step, held_from);
  wt_wait_recovery(ScopeI2c, held_from + WiHoldLimit, first);
  if (first < 0) begin
    env.error($sformatf("%s: no I2C recovery within %0d cycles of the hold", step, WiHoldLimit));
    return;
  end
  released = -1;
  for (int i = 0; i < RecoveryCycles + 2; i++) begin
    if (vif.sda_oe === 1'b0 && released < 0) released = env.now();
    env.wait_cycles(1);
  end
  // the trip is two cycles before the first reset cycle, and the hold counts from the first
  // cycle with sda_oe_o high
  $display("%s: I2C recovery from cycle %0d, SDA held %0d cycles up to the trip, released in cycle %0d",
           step, first, first - 2 - held_from + 1, released);
  if (first - 2 - held_from + 1 < longint'(I2cBoundCycles) ||
      first - 2 - held_from + 1 > longint'(I2cBoundCycles) + 1)
    env.error($sformatf("%s: I2C tripped after %0d cycles of SDA held, bound %0d", step,
                        first - 2 - held_from + 1, I2cBoundCycles));
  if (released < 0 || released > first + 1)
    env.error($sformatf("%s: SDA not released in the first reset cycles (%0d)", step, released));
  wt_check_recovery(step, ScopeI2c, index, first - 2);
  for (int s = 0; s < ScopeI2c; s++)
    if (wt_recovery_first[s].size() != 0)
      env.error($sformatf("%s: %s recovered", step, wt_scope_names[s]));

  // the bus is free: SCL is still low, the next START raises it first
  env.wait_cycles(40);
  if (vif.sda_oe !== 1'b0) env.error($sformatf("%s: SDA pulled after the recovery", step));
  env.reg_read(RegVersion, 1, data);
  if (data[0] !== VersionValue)
    env.error($sformatf("%s: VERSION reads %h after the recovery", step, data[0]));
  env.reg_check(RegId, 2);
  wt_expect_counts(step, 0, timeouts, 5'b10000);
endtask

// The I2C monitor in the configuration state, then in the run state, with the block idle and
// unlocked so that the 2^21 cycles of each hold run fast. A byte written and a low byte
// staged before the first hold must survive it.
task automatic test_wd_i2c();
  logic [7:0] data[$];
  planned_cycles = 6_000_000;
  prepare();
  env.quiet = 1'b1;
  data = {8'd77};
  env.reg_write(RegLatency, data);
  data = {8'h34};
  env.reg_write(RegPeriodLen, data);

  wi_timeout("configuration state", 1'b1, 1);
  data = {8'h05};
  env.reg_write(RegPeriodLen + 1, data);
  env.reg_check(RegLatency, 1);
  env.reg_check(RegPeriodLen, 2);

  env.enter_run();
  wi_timeout("run state", 1'b0, 2);
  env.reg_check(RegCtrl, 2);
  env.reg_check(RegLatency, 1);

  wt_expect_counts("i2c", 0, 2, 5'b10000);

  // the flags cleared by writing 1, the counter kept
  wt_clear_flags();
  wt_expect_counts("i2c, flags cleared", 0, 2, 5'b00000);
  expect_recoveries(0, 2);
  $display("i2c: %0d cycles simulated", env.now());
  pass_or_fail(0, 0);
endtask
