localparam logic [15:0] SrShapeMask = 16'((1 << ShapeWidth) - 1);

// SHAPE and REFUSED_WRITES as the block holds them after each write
logic [15:0] sr_shape;
int sr_refused;
int unsigned sr_accepted_writes;
int unsigned sr_refused_writes;

// one read compared with the specification's value and with the register model
task automatic sr_expect(input logic [7:0] pointer, input int count, input int expected,
                         input string name);
  logic [7:0] data[$];
  bit [7:0] modelled[$];
  bit [7:0] none[$];
  int value;
  int model_value;
  env.reg_read(pointer, count, data);
  env.regs.i2c_write(pointer, none);
  env.regs.i2c_read(count, modelled);
  value = (count > 1) ? int'({data[1], data[0]}) : int'(data[0]);
  model_value = (count > 1) ? int'({modelled[1], modelled[0]}) : int'(modelled[0]);
  if (value != expected) env.error($sformatf("%s reads %h, expected %h", name, value, expected));
  if (value != model_value)
    env.error($sformatf("%s reads %h, the register model holds %h", name, value, model_value));
endtask

// REFUSED and SHAPE_REFUSED against the expected state and the model, suspect left out
task automatic sr_expect_flags(input bit refused, input bit shape_refused, input string name);
  logic [NumSticky-1:0] flags;
  logic [NumSticky-1:0] ignore;
  env.read_sticky(flags);
  if (flags[StickyRefused] !== refused || flags[StickyShapeRefused] !== shape_refused)
    env.error($sformatf("%s: REFUSED %b and SHAPE_REFUSED %b, expected %b and %b", name,
                        flags[StickyRefused], flags[StickyShapeRefused], refused,
                        shape_refused));
  ignore = '0;
  ignore[StickySuspect] = 1'b1;
  if (((flags ^ env.regs.flag_value()) & ~ignore) != 0)
    env.error($sformatf("%s: sticky flags %b, the model holds %b", name, flags,
                        env.regs.flag_value()));
endtask

task automatic sr_clear(input bit refused, input bit shape_refused);
  logic [7:0] data[$];
  if (refused) begin
    data = {8'(1 << (StickyRefused - 8))};
    env.reg_write(RegSticky1, data);
  end
  if (shape_refused) begin
    data = {8'(1 << (StickyShapeRefused - 16))};
    env.reg_write(RegSticky2, data);
  end
endtask

// A write that the block takes. It is made under traffic, so the frames in flight across
// it are left open.
task automatic sr_accept(input logic [15:0] value);
  logic [7:0] data[$];
  string name;
  name = $sformatf("SHAPE write %h", value);
  data = {value[7:0], value[15:8]};
  env.write_setting(RegShape, data);
  sr_shape = value & SrShapeMask;
  sr_accepted_writes++;
  sr_expect(RegShape, 2, int'(sr_shape), name);
  sr_expect(RegCounterBase + 8'(2 * CntRefusedWrites), 2, sr_refused, {name, ": REFUSED_WRITES"});
  sr_expect_flags(1'b0, 1'b0, name);
endtask

// A refused write: SHAPE kept, counted once, REFUSED and, when expected, SHAPE_REFUSED set
// until each is cleared by writing 1 to it. With split set, REFUSED is cleared first and
// SHAPE_REFUSED must stay.
task automatic sr_refuse(input logic [15:0] value, input bit shape_refused, input bit split);
  logic [7:0] data[$];
  string name;
  name = $sformatf("refused SHAPE write %h", value);
  data = {value[7:0], value[15:8]};
  env.reg_write(RegShape, data);
  sr_refused++;
  sr_refused_writes++;
  sr_expect(RegShape, 2, int'(sr_shape), name);
  sr_expect(RegCounterBase + 8'(2 * CntRefusedWrites), 2, sr_refused, {name, ": REFUSED_WRITES"});
  sr_expect_flags(1'b1, shape_refused, name);
  if (split && shape_refused) begin
    sr_clear(1'b1, 1'b0);
    sr_expect_flags(1'b0, 1'b1, {name, " after REFUSED cleared"});
  end
  sr_clear(1'b1, shape_refused);
  sr_expect_flags(1'b0, 1'b0, {name, " after clearing"});
endtask

task automatic test_shape_refused();
  bz_rng rng;
  int indices[$];
  logic [15:0] value;
  rng = new(seed + 3100);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  sr_refused = 0;

  // configuration state under traffic, every frame suspect
  bring_up(64, 1'b0, 100);
  sr_shape = 16'(ShapeReset);
  sr_expect(RegVersion, 1, 8'h09, "VERSION");
  sr_expect(RegShape, 2, 16'h07FF, "SHAPE after reset");
  sr_expect(RegCounterBase + 8'(2 * CntRefusedWrites), 2, 0, "REFUSED_WRITES after reset");

  // legal shapes at both strides
  sr_accept(shape_value(1, 1, 1, 1));
  sr_accept(shape_value(1, 2, 16, 8));
  sr_accept(shape_value(2, 1, 9, 3));
  sr_accept(shape_value(2, 8, 1, 1));

  // Bits 15:11 all set, which earlier maps ignored, are refused for LATENT_BITS 7. A
  // stride-2 value is used so that the latent width is the only cause.
  sr_refuse(16'hFC1B, 1'b1, 1'b0);

  // stride 1 with three to eight filters, each refused in the configuration state
  for (int filters = 3; filters <= 8; filters++) begin
    int latents;
    int dec_filters;
    latents = rng.range(1, 16);
    dec_filters = rng.range(1, 8);
    if (latents == int'(sr_shape[7:4]) + 1) latents = latents % 16 + 1;
    sr_refuse(shape_value(1, filters, latents, dec_filters), 1'b1, filters == 3);
  end
  sr_accept(shape_value(1, 2, 11, 6));

  // the run state refuses every SHAPE write with REFUSED alone, whatever its value
  env.enter_run();
  env.wait_cycles(1000);
  sr_refuse(shape_value(2, 4, 8, 2), 1'b0, 1'b0);
  sr_refuse(shape_value(1, 5, 3, 7), 1'b0, 1'b0);
  value = shape_value(1, 1, 16, 8);
  sr_refuse(value, 1'b0, 1'b0);
  env.wait_cycles(1000);

  // counters and flags of the whole run against the models
  indices = {CntRefusedWrites, CntFramingErrors, CntParityHits, CntGoldenCorrected,
             CntGoldenUncorrectable, CntTmrCorrected};
  env.check_counters(indices);
  if (env.chain.cfg.shape != bz_shape_t'(sr_shape[ShapeWidth-1:0]))
    env.error($sformatf("the chain model runs SHAPE %h, the block holds %h",
                        16'(env.chain.cfg.shape), sr_shape));
  $display("shape_refused: %0d writes accepted, %0d refused, REFUSED_WRITES %0d, SHAPE %h",
           sr_accepted_writes, sr_refused_writes, sr_refused, sr_shape);
  pass_or_fail(2000, 0);
endtask
