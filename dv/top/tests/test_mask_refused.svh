// DEAD_MASK as the block holds it after each write, and the refusals so far
logic [NumChannels-1:0] mr_mask;
int mr_refused;
int unsigned mr_accepted_writes;

// one read compared byte by byte with the specification's values and with the register model
task automatic mr_expect(input logic [7:0] pointer, input logic [7:0] expected[$],
                         input string name);
  logic [7:0] data[$];
  bit [7:0] modelled[$];
  bit [7:0] none[$];
  env.reg_read(pointer, expected.size(), data);
  env.regs.i2c_write(pointer, none);
  env.regs.i2c_read(expected.size(), modelled);
  foreach (expected[i]) begin
    if (data[i] !== expected[i])
      env.error($sformatf("%s: byte %0d reads %h, expected %h", name, i, data[i], expected[i]));
    if (data[i] !== modelled[i])
      env.error($sformatf("%s: byte %0d reads %h, the register model holds %h", name, i, data[i],
                          modelled[i]));
  end
endtask

function automatic void mr_mask_bytes(input logic [NumChannels-1:0] mask, input int first,
                                      input int count, output logic [7:0] data[$]);
  data = {};
  for (int row = first; row < first + count; row++) data.push_back(mask[GridSize*row+:GridSize]);
endfunction

// all eight DEAD_MASK registers in one transfer and, with singles set, each in one of its own
task automatic mr_expect_mask(input string name, input bit singles = 1'b0);
  logic [7:0] data[$];
  for (int row = 0; singles && row < GridSize; row++) begin
    mr_mask_bytes(mr_mask, row, 1, data);
    mr_expect(RegDeadMask + 8'(row), data, $sformatf("%s, DEAD_MASK%0d", name, row));
  end
  mr_mask_bytes(mr_mask, 0, GridSize, data);
  mr_expect(RegDeadMask, data, {name, ", DEAD_MASK0 to DEAD_MASK7"});
  if (env.chain.cfg.dead_mask !== mr_mask)
    env.error($sformatf("%s: the chain model runs DEAD_MASK %h, the block holds %h", name,
                        env.chain.cfg.dead_mask, mr_mask));
endtask

task automatic mr_expect_refused_count(input string name);
  logic [7:0] data[$];
  data = {8'(mr_refused), 8'(mr_refused >> 8)};
  mr_expect(RegCounterBase + 8'(2 * CntRefusedWrites), data, {name, ", REFUSED_WRITES"});
endtask

// REFUSED as expected, SHAPE_REFUSED and LATENCY_REFUSED clear, the rest as the model holds
task automatic mr_expect_flags(input bit refused, input string name);
  logic [NumSticky-1:0] flags;
  logic [NumSticky-1:0] ignore;
  env.read_sticky(flags);
  if (flags[StickyRefused] !== refused || flags[StickyShapeRefused] !== 1'b0 ||
      flags[StickyLatencyRefused] !== 1'b0)
    env.error($sformatf("%s: REFUSED %b, SHAPE_REFUSED %b and LATENCY_REFUSED %b, expected %b, 0 and 0",
                        name, flags[StickyRefused], flags[StickyShapeRefused],
                        flags[StickyLatencyRefused], refused));
  ignore = '0;
  ignore[StickySuspect] = 1'b1;
  if (((flags ^ env.regs.flag_value()) & ~ignore) != 0)
    env.error($sformatf("%s: sticky flags %b, the model holds %b", name, flags,
                        env.regs.flag_value()));
endtask

// a write taken in the configuration state, under traffic
task automatic mr_accept(input int first, input logic [7:0] values[$]);
  string name;
  name = $sformatf("DEAD_MASK%0d write of %0d bytes", first, values.size());
  env.write_setting(RegDeadMask + 8'(first), values);
  foreach (values[i]) mr_mask[GridSize*(first+i)+:GridSize] = values[i];
  mr_accepted_writes += values.size();
  mr_expect_mask(name);
  mr_expect_refused_count(name);
  mr_expect_flags(1'b0, name);
endtask

// A write in the run state: every byte refused and counted, the mask kept, REFUSED set until
// it is cleared by writing 1 to it.
task automatic mr_refuse(input int first, input logic [7:0] values[$]);
  logic [7:0] data[$];
  string name;
  name = $sformatf("refused DEAD_MASK%0d write of %0d bytes", first, values.size());
  env.reg_write(RegDeadMask + 8'(first), values);
  mr_refused += values.size();
  mr_expect_mask(name);
  mr_expect_refused_count(name);
  mr_expect_flags(1'b1, name);
  data = {8'(1 << (StickyRefused - 8))};
  env.reg_write(RegSticky1, data);
  mr_expect_flags(1'b0, {name, " after clearing"});
endtask

// bytes that differ from the mask in every register they reach
function automatic void mr_other_bytes(bz_rng rng, input int first, input int count,
                                       output logic [7:0] data[$]);
  logic [7:0] value;
  data = {};
  for (int row = first; row < first + count; row++) begin
    do value = 8'(rng.next()); while (value == mr_mask[GridSize*row+:GridSize]);
    data.push_back(value);
  end
endfunction

task automatic test_mask_refused();
  bz_rng rng;
  int indices[$];
  logic [7:0] data[$];
  longint write_first;
  longint write_last;
  longint run_slot;
  int in_flight;
  int clean_after;
  rng = new(seed + 4200);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  mr_refused = 0;
  mr_mask = '0;
  mask_watch = 1'b1;

  // configuration state under traffic, every frame suspect
  bring_up(64, 1'b0, 100);
  data = {8'h09};
  mr_expect(RegVersion, data, "VERSION");
  mr_expect_mask("after reset", 1'b1);
  mr_expect_refused_count("after reset");

  // each register alone, then all eight in one transfer and a transfer from DEAD_MASK5
  for (int row = 0; row < GridSize; row++) begin
    mr_other_bytes(rng, row, 1, data);
    mr_accept(row, data);
  end
  mr_other_bytes(rng, 0, GridSize, data);
  mr_accept(0, data);
  mr_other_bytes(rng, 5, 3, data);
  mr_accept(5, data);
  data = {8'h00, 8'hFF, 8'h81};
  mr_accept(2, data);
  mr_expect_mask("after the writes in the configuration state", 1'b1);

  // the run state with the mask last written, frames exact and clean
  env.enter_run();
  env.wait_cycles(1000);

  // the run state refuses every DEAD_MASK write, one count per byte
  for (int row = 0; row < GridSize; row++) begin
    mr_other_bytes(rng, row, 1, data);
    mr_refuse(row, data);
  end
  mr_other_bytes(rng, 0, GridSize, data);
  mr_refuse(0, data);
  mr_other_bytes(rng, 6, 2, data);
  mr_refuse(6, data);
  mr_expect_mask("after the writes in the run state", 1'b1);
  env.wait_cycles(1000);

  // A mask changed in the configuration state under traffic: every slot in flight in any
  // cycle of the transfer is suspect, and the slots that start well after the return to
  // the run state are clean and run the new mask.
  env.leave_run();
  env.wait_cycles(200);
  mr_other_bytes(rng, 0, GridSize, data);
  write_first = env.now();
  env.write_setting(RegDeadMask, data);
  write_last = env.now();
  foreach (data[i]) mr_mask[GridSize*i+:GridSize] = data[i];
  mr_accepted_writes += GridSize;
  mr_expect_mask("DEAD_MASK written under traffic");
  env.enter_run();
  run_slot = env.relative(env.now()) / 4 + 12;
  env.wait_cycles(2000);
  in_flight = 0;
  clean_after = 0;
  foreach (mask_suspect[slot]) begin
    if (env.cycle_of(int'(slot), 0) <= write_last &&
        env.cycle_of(int'(slot), 3) + 30 >= write_first) begin
      in_flight++;
      if (!mask_suspect[slot])
        env.error($sformatf("slot %0d was in flight during the DEAD_MASK write and is not suspect",
                            slot));
    end
    if (slot >= run_slot) begin
      clean_after++;
      if (mask_suspect[slot]) env.error($sformatf("slot %0d is suspect in the run state", slot));
    end
  end
  if (in_flight == 0) env.error("no frame seen of a slot in flight during the DEAD_MASK write");
  if (clean_after < 200)
    env.error($sformatf("only %0d frames seen after the return to the run state", clean_after));

  // counters and flags of the whole run against the models
  indices = {CntRefusedWrites, CntFramingErrors, CntParityHits, CntGoldenCorrected,
             CntGoldenUncorrectable, CntTmrCorrected};
  env.check_counters(indices);
  $display("mask_refused: %0d bytes accepted, %0d refused, DEAD_MASK %h, %0d slots in flight during the last write, %0d clean frames after it",
           mr_accepted_writes, mr_refused, mr_mask, in_flight, clean_after);
  pass_or_fail(2000, 0);
endtask
