// golden words as deposited, with the loads that were taken on top
bz_model_params dl_initial;
logic [15:0] dl_loaded[int];
int dl_refused;
logic [GoldenCodeWidth-1:0] dl_golden[2][GoldenWords];

// expected readback of a software address, 0 outside both stores
function automatic logic [15:0] dl_expected(input int address);
  if (dl_loaded.exists(address)) return dl_loaded[address];
  if (address < ParamWords) return dl_initial.words[address];
  if (address >= DecParamSpaceBase && address < DecParamSpaceBase + DecParamWords)
    return dl_initial.dec_words[address-DecParamSpaceBase];
  return 16'h0000;
endfunction

function automatic bit dl_in_range(input int address);
  return address < ParamWords ||
      (address >= DecParamSpaceBase && address < DecParamSpaceBase + DecParamWords);
endfunction

task automatic dl_expect_param_addr(input string step, input int expected);
  int value;
  $display("dec_loads: %s done at cycle %0d", step, env.now());
  env.read_register(RegParamAddr, 2, value);
  if (value != expected)
    env.error($sformatf("%s: PARAM_ADDR is %0d, expected %0d", step, value, expected));
  env.reg_check(RegParamAddr, 2);
endtask

// a stream of loads from one address; the ones taken are those in range in the
// configuration state, and PARAM_ADDR stops at the first refused one
task automatic dl_load(input string step, input int first, input logic [15:0] words[$]);
  int address;
  bit run;
  run = env.regs.cfg.run;
  address = first;
  env.param_load(first, words);
  foreach (words[i]) begin
    if (run || !dl_in_range(address)) begin
      dl_refused++;
    end else begin
      dl_loaded[address] = words[i];
      address = (address + 1) % (1 << ParamSpaceWidth);
    end
  end
  dl_expect_param_addr(step, address);
endtask

// a readback stream against the deposits and loads, and against the register model
task automatic dl_readback(input string step, input int first, input int count);
  logic [15:0] words[$];
  bit ok;
  int address;
  env.i2c.read_words(first, count, words, ok);
  if (!ok || words.size() != count) env.error($sformatf("%s: readback not acknowledged", step));
  foreach (words[i]) begin
    address = (first + i) % (1 << ParamSpaceWidth);
    if (words[i] !== dl_expected(address))
      env.error($sformatf("%s: word %0d reads %h, expected %h", step, address, words[i],
                          dl_expected(address)));
  end

  // the register model follows the same transfer
  begin
    bit [7:0] address_bytes[$];
    bit [7:0] expected[$];
    address_bytes = {8'(first), 8'(first >> 8)};
    env.regs.i2c_write(RegParamAddr, address_bytes);
    env.regs.i2c_read(2 * count, expected);
    foreach (words[i]) begin
      if (words[i] !== {expected[2*i+1], expected[2*i]})
        env.error($sformatf("%s: word %0d reads %h, register model %h", step, first + i,
                            words[i], {expected[2*i+1], expected[2*i]}));
    end
  end
  dl_expect_param_addr(step, (first + count) % (1 << ParamSpaceWidth));
endtask

// both golden srams unchanged by refused loads, compared row by row
task automatic dl_snapshot();
  for (int row = 0; row < GoldenWords; row++) begin
    dl_golden[EncoderStore][row] = `BZ_GOLDEN_MEM[row];
    dl_golden[DecoderStore][row] = `BZ_DEC_GOLDEN_MEM[row];
  end
endtask

task automatic dl_compare_snapshot(input string step);
  int changed;
  changed = 0;
  for (int row = 0; row < GoldenWords; row++) begin
    if (`BZ_GOLDEN_MEM[row] !== dl_golden[EncoderStore][row] ||
        `BZ_DEC_GOLDEN_MEM[row] !== dl_golden[DecoderStore][row]) begin
      if (changed < 4) env.error($sformatf("%s: golden row %0d changed by a refused load", step, row));
      changed++;
    end
  end
endtask

function automatic logic [15:0] dl_word(bz_rng rng);
  return 16'(rng.next());
endfunction

task automatic test_dec_loads();
  bz_rng rng;
  logic [15:0] words[$];
  logic [7:0] data[$];
  logic [NumSticky-1:0] flags;
  int values[NumCounters];
  int refused_addresses[6] = '{2373, 3000, 4095, 6349, 7000, 8191};
  int value;
  int indices[$];
  rng = new(seed + 2400);
  planned_cycles = 1_500_000;
  env.params.draw_decoder(seed * 7 + 6);
  prepare_both();
  dl_initial = env.params.copy();
  dl_refused = 0;

  // decoder words in the configuration state with the decoder disabled, first and last
  words = {dl_word(rng), dl_word(rng), dl_word(rng), dl_word(rng)};
  dl_load("first decoder words", DecParamSpaceBase, words);
  words = {dl_word(rng), dl_word(rng), dl_word(rng), dl_word(rng)};
  dl_load("last decoder words", DecParamSpaceBase + DecParamWords - 4, words);
  dl_readback("decoder ends", DecParamSpaceBase, 4);
  dl_readback("decoder ends", DecParamSpaceBase + DecParamWords - 4, 4);

  // streams across the last word of each store: two words taken, the third refused
  dl_snapshot();
  words = {dl_word(rng), dl_word(rng), dl_word(rng)};
  dl_load("across word 2372", ParamWords - 2, words);
  words = {dl_word(rng), dl_word(rng), dl_word(rng)};
  dl_load("across word 6348", DecParamSpaceBase + DecParamWords - 2, words);
  if (dl_refused != 2) env.error($sformatf("%0d refusals counted by the bench, 2 expected", dl_refused));

  // single loads between the stores and above the decoder's words
  foreach (refused_addresses[i]) begin
    dl_snapshot();
    words = {dl_word(rng)};
    dl_load($sformatf("load at %0d", refused_addresses[i]), refused_addresses[i], words);
    dl_compare_snapshot($sformatf("load at %0d", refused_addresses[i]));
  end

  // readback streams over the ends of both ranges and the wrap of PARAM_ADDR
  dl_readback("over word 2372", ParamWords - 3, 6);
  dl_readback("over word 4096", DecParamSpaceBase - 2, 4);
  dl_readback("over word 6348", DecParamSpaceBase + DecParamWords - 3, 5);
  dl_readback("over the wrap", (1 << ParamSpaceWidth) - 2, 4);
  dl_readback("inside the gap", 3500, 2);

  // the decoder enabled in the configuration state, loads and readback as before
  env.write_anomaly_mode({2'(ModeReconstruction), 2'(ModeEither)});
  words = {dl_word(rng), dl_word(rng), dl_word(rng)};
  dl_load("enabled decoder words", DecParamSpaceBase + DecBiasBase + 5, words);
  dl_readback("enabled decoder words", DecParamSpaceBase + DecBiasBase + 4, 5);
  env.reg_check(RegAnomalyMode, 1);
  env.reg_check(RegDecDenseShift, 2);

  // run state: decoder loads and decoder settings refused, readback of both stores allowed
  env.enter_run();
  dl_snapshot();
  words = {dl_word(rng), dl_word(rng)};
  dl_load("decoder load in run", DecParamSpaceBase + 200, words);
  dl_compare_snapshot("decoder load in run");
  dl_readback("readback in run", DecParamSpaceBase + 199, 3);
  dl_readback("readback in run", 100, 2);
  data = {8'h00};
  env.reg_write(RegAnomalyMode, data);
  data = {8'd3, 8'd4};
  env.reg_write(RegDecDenseShift, data);
  dl_refused += 3;
  env.reg_check(RegAnomalyMode, 1);
  env.reg_check(RegDecDenseShift, 2);
  env.reg_check(RegStatus, 1, 8'h06);

  // an unmapped write is ignored and not refused, DEC_BAD_ADDR and STICKY2 still clear
  data = {8'h5A};
  env.reg_write(8'h60, data);
  env.read_register(RegDecBadAddr, 2, value);
  if (value != 0) env.error($sformatf("DEC_BAD_ADDR is %h without a decoder golden error", value));
  env.reg_check(RegDecBadAddr, 2);
  env.reg_check(RegSticky2, 1);

  // refusals counted once each, with the REFUSED flag
  env.read_counters(values);
  $display("dec_loads: REFUSED_WRITES %0d, %0d refusals made", values[CntRefusedWrites],
           dl_refused);
  if (values[CntRefusedWrites] != dl_refused)
    env.error($sformatf("REFUSED_WRITES is %0d after %0d refusals", values[CntRefusedWrites],
                        dl_refused));
  indices = {
    CntRefusedWrites,
    CntGoldenCorrected,
    CntGoldenUncorrectable,
    CntDecGoldenCorrected,
    CntDecGoldenUncorrectable,
    CntDecParityHits
  };
  env.check_counters(indices);
  env.read_sticky(flags);
  if (flags[StickyRefused] !== 1'b1) env.error($sformatf("REFUSED flag clear, flags %b", flags));
  env.check_sticky();
  pass_or_fail(0, 0);
endtask
