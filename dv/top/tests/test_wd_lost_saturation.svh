`define WLS_LOST_COUNT(copy) dut.u_seu.g_counter[CntLostRecords].u_count.g_copy[copy].value_q

// LOST_RECORDS is 20 short of 65,535 when the readout recovers with 8 entries and 40 drops
localparam int WlsHeadroom = 20;

// every value of copy 0 of LOST_RECORDS from the first reset cycle on, by cycle
int wls_values[$];
bit wls_watch;

always @(negedge clk) begin
  if (wls_watch) wls_values.push_back(int'(`WLS_LOST_COUNT(0)));
end

// one counter read on its own against the models, saturated as the counter is
task automatic wls_check_counter(input int index);
  int value;
  int expected;
  env.read_register(env.regs.counter_address(index), 2, value);
  expected = env.chain.counter(index) + env.regs.counts[index];
  if (expected > 65535) expected = 65535;
  $display("counter %0d reads %0d, the model has %0d", index, value, expected);
  if (value != expected) env.error($sformatf("counter %0d is %0d expected %0d", index, value, expected));
endtask

// The link stalls while 8 + 40 accepts arrive, as in wd_readout_full, after all three copies
// of LOST_RECORDS were set to 65,515 and the model raised by the same amount. The readout
// recovery then counts 48 lost records one per cycle: the counter must rise to 65,535 and
// stay there without wrapping, and LOST must be set, both equal to the model.
task automatic test_wd_lost_saturation();
  logic [NumSticky-1:0] flags;
  int first_slot;
  int accepts;
  int deposit;
  int base;
  longint held;
  longint first;
  planned_cycles = 70_000;
  env.ro_rx.ready_percent = 100;
  bring_up(WdfLatency);
  accepts = 0;
  for (int slot = env.slot_number + 2; slot < env.slot_number + 30; slot += 4) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(env.slot_number + 40, 0));
  env.drain(10_000);
  wd_sample_idle_readout();

  // the counter set near its limit, in the model too
  env.read_register(env.regs.counter_address(CntLostRecords), 2, base);
  // the counter's own assertion presumes a rise by one event, so it is off over the deposit
  deposit = 65535 - WlsHeadroom;
  $assertcontrol(4, 15, 5, 0, dut.u_seu);
  #1ps;
  `WLS_LOST_COUNT(0) = CounterWidth'(deposit);
  `WLS_LOST_COUNT(1) = CounterWidth'(deposit);
  `WLS_LOST_COUNT(2) = CounterWidth'(deposit);
  env.regs.counts[CntLostRecords] += deposit - base;
  env.wait_cycles(2);
  $assertcontrol(3, 15, 5, 0, dut.u_seu);
  wls_check_counter(CntLostRecords);
  env.check_sticky(env.chain.flags(), 1 << StickyTmr);

  // all entries held on a stalled link, then the link word held idle
  first_slot = env.slot_number + 3;
  env.ro_rx.stall_from = env.cycle_of(first_slot, 0);
  env.ro_rx.stall_until = 64'sh7FFF_FFFF_FFFF_FFFF;
  for (int i = 0; i < DerandEntries + WdfullDrops; i++) begin
    env.command(first_slot + i, FcAccept, i % 4);
    accepts++;
  end
  env.wait_until(env.cycle_of(first_slot + DerandEntries + WdfullDrops + 4, 0));
  if (env.chain.readout.in_use(env.relative(env.now())) != DerandEntries)
    env.error($sformatf("%0d entries in use, 8 intended",
                        env.chain.readout.in_use(env.relative(env.now()))));
  held = env.now();
  wd_hold_link(1'b1);
  wd_wait_recovery(ScopeReadout, ReadoutBoundCycles + 200, first);
  wls_watch = 1'b1;
  wd_hold_link(1'b0);
  env.ro_rx.stall_until = env.now();
  $display("link word held in cycle %0d, readout recovery from %0d", held, first);
  if (first < 0) env.error("no readout recovery with the link word held");
  env.wait_cycles(RecoveryCycles + DerandEntries + WdfullDrops + 16);
  wls_watch = 1'b0;

  // the count seen in every cycle: rising by at most one, never falling, ending at the limit
  foreach (wls_values[i]) begin
    if (i > 0 && (wls_values[i] < wls_values[i-1] || wls_values[i] > wls_values[i-1] + 1))
      env.error($sformatf("LOST_RECORDS went from %0d to %0d in one cycle", wls_values[i-1],
                          wls_values[i]));
  end
  if (wls_values.size() == 0 || wls_values[$] != 65535)
    env.error($sformatf("LOST_RECORDS %0d after the recovery, 65535 expected",
                        (wls_values.size() > 0) ? wls_values[$] : -1));
  if (env.chain.readout.counts[CntLostRecords] != DerandEntries + WdfullDrops)
    env.error($sformatf("the model lost %0d records, %0d intended",
                        env.chain.readout.counts[CntLostRecords], DerandEntries + WdfullDrops));

  // counters and flags against the model; the held copies mismatch the third copy in
  // cycles the bench does not predict
  env.wait_cycles(300);
  env.drain(20_000);
  wls_check_counter(CntLostRecords);
  wls_check_counter(CntDroppedAccepts);
  wls_check_counter(CntAccepts);
  flags = env.chain.flags();
  if (!flags[StickyLost]) env.error("the model has LOST clear after the recovery");
  env.check_sticky(env.chain.flags(), 1 << StickyTmr);
  expect_recoveries(1, 0);
  pass_or_fail(300, accepts - DerandEntries - WdfullDrops);
endtask

`undef WLS_LOST_COUNT
