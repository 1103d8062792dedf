// decoder working words upset by dec_param_upset: bank, word in the bank, address in the
// decoder's store, and the cycles of a slot in which the decoder reads the word, as the
// first read, the number of reads (one per step) and the cycles a read may take after it
localparam int DuWordPoints = 13;

function automatic void du_point(input int point, output string bank, output int word,
                                 output int address, output int first_read, output int reads,
                                 output int spread);
  int n;
  int k;
  int f;
  reads  = 1;
  spread = 0;
  case (point)
    0, 1, 2, 3: begin
      // EW[n][k] with n in row i = point, read with the products of that row
      n = (point == 0) ? 2 : (point == 1) ? 53 : (point == 2) ? 91 : 124;
      k = (point == 0) ? 4 : (point == 1) ? 9 : (point == 2) ? 15 : 0;
      f = n / 16;
      bank = $sformatf("u_decoder.u_dense.g_group[%0d].u_group.u_weight_bank", f);
      word = 16 * (n - 16 * f) + k;
      address = DecWeightBase + NumLatents * n + k;
      first_read = 14 + (n % 16) / 4;
    end
    4, 5: begin
      // EB[n], added in one of the adder-tree stages of its row
      n = (point == 4) ? 106 : 17;
      f = n / 16;
      bank = $sformatf("u_decoder.u_dense.g_group[%0d].u_group.u_bias_bank", f);
      word = n - 16 * f;
      address = DecBiasBase + n;
      first_read = 14 + (n % 16) / 4;
      spread = 3;
    end
    6, 7: begin
      // TW[f][u][v] with u of 1 or 2, used in every step
      f = (point == 6) ? 5 : 0;
      word = (point == 6) ? 5 : 4;
      bank = $sformatf("u_decoder.u_tconv.g_filter[%0d].u_filter.u_weight_bank", f);
      address = DecConvWeightBase + KernelSize * KernelSize * f + word;
      first_read = 18;
      reads = 4;
    end
    8: begin
      bank = "u_decoder.u_tconv.u_bias_bank";
      word = 0;
      address = DecConvBiasAddr;
      first_read = 19;
      reads = 4;
      spread = 1;
    end
    default: begin
      // RTHR[t] low and high words, compared in cycle 27
      bank = $sformatf("u_decoder.u_error.g_threshold[%0d].%s", (point - 9) / 2,
                       ((point - 9) % 2 == 0) ? string'("u_low_bank") : string'("u_high_bank"));
      word = 0;
      address = DecRthrBase + point - 9;
      first_read = 27;
    end
  endcase
endfunction

// flop registers of the generated target list, looked up by name
function automatic int du_flop(input string name);
  for (int i = 0; i < UpsetFlops; i++) begin
    if (upset_flop_name[i] == name) return i;
  end
  return -1;
endfunction

function automatic bit du_contains(input string text, input string part);
  for (int i = 0; i + part.len() <= text.len(); i++) begin
    if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
  end
  return 1'b0;
endfunction

// the last field of a register name, with the bit range of a partial register dropped
function automatic string du_field(input string name);
  int stop;
  int start;
  stop = name.len() - 1;
  if (name[stop] == "]") begin
    while (stop > 0 && name[stop] != "[") stop--;
    stop--;
  end
  start = stop;
  while (start > 0 && name[start-1] != ".") start--;
  return name.substr(start, stop);
endfunction

// Single flops are read at each falling edge from this one process, so that every
// reader sees the same cycle. The list holds the flops a test asks for and the words
// of deposited golden values waiting for their rewrite.
localparam int DuPeekMax = 8;
int du_peek_count = 0;
int du_peek_index[DuPeekMax];
logic [63:0] du_peek_value[DuPeekMax];
longint du_peek_cycle = -1;
bit du_peeking = 1'b0;

int du_entry_address[$];
int du_entry_flop[$];
logic [ParamDataWidth-1:0] du_entry_old[$];
logic [ParamDataWidth-1:0] du_entry_new[$];
longint du_entry_write[$];
int du_entry_other[$];

initial begin
  forever begin
    int indices[$];
    logic [63:0] values[$];
    int entries[$];
    int count;
    // the peeks wait for the processes that serve them, so the count is taken first and
    // the entry queues are left alone until the pass ends
    @(negedge clk);
    du_peeking = 1'b1;
    count = du_peek_count;
    indices = {};
    entries = {};
    for (int i = 0; i < count; i++) indices.push_back(du_peek_index[i]);
    foreach (du_entry_flop[e]) begin
      if (du_entry_write[e] < 0) begin
        indices.push_back(du_entry_flop[e]);
        entries.push_back(e);
      end
    end
    values = {};
    foreach (indices[i]) begin
      logic [63:0] value;
      upset_peek_flop(indices[i], value);
      values.push_back(value);
    end
    for (int i = 0; i < count; i++) du_peek_value[i] = values[i];
    foreach (entries[i]) begin
      logic [63:0] mask;
      int e;
      e = entries[i];
      mask = (64'd1 << upset_flop_width[du_entry_flop[e]]) - 1;
      if (values[count+i] === (64'(du_entry_new[e]) & mask)) begin
        du_entry_write[e] = longint'(vif.cycle);
      end else if (values[count+i] !== (64'(du_entry_old[e]) & mask)) begin
        du_entry_other[e]++;
      end
    end
    du_peek_cycle = longint'(vif.cycle);
    du_peeking = 1'b0;
  end
end

// the flops asked for, as they stand at the falling edge of this cycle
task automatic du_peek_now();
  @(negedge clk);
  wait (du_peek_cycle == longint'(vif.cycle));
endtask

// parity-hit events as the counters take them, at the rising edge
longint du_dec_hits = 0;
longint du_enc_hits = 0;

always @(posedge clk) begin
  if (dut.events.dec_parity_hit === 1'b1) du_dec_hits++;
  if (dut.events.parity_hit === 1'b1) du_enc_hits++;
end

// one flop bit through the campaign's flip process
task automatic du_flip(input int index, input int bit_index);
  flip_in_flop = 1'b1;
  flip_index = index;
  flip_address = 0;
  flip_bit = bit_index;
  flip_request = 1'b1;
  wait (!flip_request);
  if ((flip_window[0] ^ flip_window[1]) !== 64'd1 << (bit_index % 64))
    env.error($sformatf("flip of %s bit %0d changed %h to %h", upset_flop_name[index], bit_index,
                        flip_window[0], flip_window[1]));
endtask

// every data frame against the model: suspect bit and whether bits 117:10 match
logic [767:0] du_samples[longint];
bit du_present[longint];
bit du_frame_ok[longint];
bit du_frame_suspect[longint];
longint du_last_slot = -1;
bit du_running;

task automatic du_input_monitor();
  longint relative;
  int phase;
  forever begin
    @(posedge clk);
    if (env.lock_cycle < 0 || env.now() < env.inputs_from) continue;
    relative = env.relative(env.now());
    if (relative < 0) continue;
    phase = int'(relative % 4);
    if (phase == 0) begin
      du_samples[relative/4] = '0;
      du_present[relative/4] = 1'b1;
    end
    if (!du_samples.exists(relative / 4)) continue;
    du_samples[relative/4][192*phase+:192] = vif.fe_data;
    if (vif.fe_valid !== 1'b1 || vif.fe_first !== (phase == 0)) du_present[relative/4] = 1'b0;
  end
endtask

function automatic logic [117:10] du_expected(longint slot);
  bz_model_frame frame;
  bz_enc_result  result;
  frame = new();
  for (int c = 0; c < NumChannels; c++) frame.x[c] = du_samples[slot][12*c+:12];
  result = bz_encoder_model::encode(env.params, env.chain.cfg, frame);
  return {result.anomaly, result.latent_bits(), 10'(result.esum)};
endfunction

task automatic du_trigger_monitor();
  longint relative;
  longint slot;
  int word;
  logic [127:0] frame;
  forever begin
    @(negedge clk);
    if (env.lock_cycle < 0 || env.now() <= env.reset_until) continue;
    relative = env.relative(env.now()) - longint'(TriggerLatency) - 3;
    if (relative < 0 || vif.trig_valid !== 1'b1) continue;
    word = int'(relative % 4);
    frame[127-32*word-:32] = vif.trig_data;
    if (word != 3) continue;
    slot = relative / 4;
    if (frame[127:126] == TrigHeaderData && du_samples.exists(slot) && du_present[slot]) begin
      du_frame_ok[slot] = (frame[117:10] == du_expected(slot));
      du_frame_suspect[slot] = frame[9];
      if (!du_frame_ok[slot] && !frame[9])
        env.error($sformatf("slot %0d frame %h differs from the model (%h) without suspect",
                            slot, frame, du_expected(slot)));
    end
    du_samples.delete(slot);
    du_present.delete(slot);
    if (du_frame_ok.exists(slot - 4000)) begin
      du_frame_ok.delete(slot - 4000);
      du_frame_suspect.delete(slot - 4000);
    end
    du_last_slot = slot;
  end
endtask

task automatic du_start();
  if (du_running) return;
  du_running = 1'b1;
  fork
    du_input_monitor();
    du_trigger_monitor();
  join_none
endtask

function automatic longint du_slot_at(input longint cycle);
  longint relative;
  relative = env.relative(cycle);
  return (relative < 0) ? 0 : relative / 4;
endfunction

task automatic du_wait_frames(input longint slot);
  while (du_last_slot < slot) env.wait_cycles(1);
endtask

// every slot judged so far outside a fault window must be clean
longint du_judged = -1;
int du_clean_frames;

function automatic void du_judge_clean(input longint last, input string reason);
  for (longint slot = du_judged + 1; slot <= last; slot++) begin
    if (!du_frame_ok.exists(slot)) continue;
    du_clean_frames++;
    if (du_frame_suspect[slot])
      env.error($sformatf("slot %0d suspect %s", slot, reason));
  end
  if (last > du_judged) du_judged = last;
endfunction

// frames in flight around a state change are suspect by rule and not judged here
task automatic du_skip_flight();
  longint last;
  last = du_slot_at(env.now()) + 2;
  du_wait_frames(last);
  if (last > du_judged) du_judged = last;
endtask

task automatic du_clear_sticky();
  logic [7:0] data[$];
  data = {8'hFF, 8'hFF};
  env.reg_write(RegSticky0, data);
  data = {8'h01};
  env.reg_write(RegSticky2, data);
endtask

// counters that must not move, and the expected change of the others
task automatic du_check_deltas(input string phase, input int counts_before[NumCounters],
                               input int counts_after[NumCounters], input int expected[NumCounters],
                               input int indices[$]);
  foreach (indices[i]) begin
    if (counts_after[indices[i]] - counts_before[indices[i]] != expected[indices[i]])
      env.error($sformatf("%s: counter %0d went from %0d to %0d, expected a change of %0d", phase,
                          indices[i], counts_before[indices[i]], counts_after[indices[i]],
                          expected[indices[i]]));
  end
endtask

function automatic bit du_is_bank_word(string name);
  for (int i = 0; i + 7 <= name.len(); i++) begin
    if (name.substr(i, i + 6) == ".g_word") return 1'b1;
  end
  return 1'b0;
endfunction

// decoder datapath registers (bz_par_reg data_q and parity_q), taken from the target list
function automatic void du_datapath_registers(ref int registers[$]);
  string field;
  registers = {};
  for (int i = 0; i < UpsetFlops; i++) begin
    if (upset_flop_name[i].substr(0, 9) != "u_decoder.") continue;
    // the working words of the banks are upset in the word phase
    if (du_is_bank_word(upset_flop_name[i])) continue;
    field = du_field(upset_flop_name[i]);
    if (field == "data_q" || field == "parity_q") registers.push_back(i);
  end
endfunction

int du_word_faults;
int du_word_retries;
int du_register_faults;
int du_register_hits;
int du_register_flagged;
int du_touched_frames;
longint du_largest_repair;

// One bit of a decoder working word. With the decoder enabled every slot that read the word
// while it failed parity must be suspect, the word must be repaired within one round and
// slots that read it outside must be clean. With the decoder disabled nothing may happen,
// and the word stays as upset because the decoder's store does not sweep.
task automatic du_word_upset(input int point, input bit enabled, bz_rng rng, output bit retry);
  string bank;
  int word;
  int address;
  int first_read;
  int reads;
  int spread;
  int word_flop;
  int parity_flop;
  logic [63:0] value_before;
  logic [63:0] parity_before;
  logic [63:0] expected;
  longint fault_cycle;
  longint repair_cycle;
  longint hits_before;
  longint first_slot;
  longint last_slot;
  int touched;
  int bit_index;
  bit parity_field;
  string name;
  retry = 1'b0;
  du_point(point, bank, word, address, first_read, reads, spread);
  name = $sformatf("decoder word %0d (%s word %0d)", DecParamSpaceBase + address, bank, word);
  word_flop = du_flop($sformatf("%s.g_word[%0d].word_q", bank, word));
  parity_flop = du_flop($sformatf("%s.g_word[%0d].parity_q", bank, word));
  if (word_flop < 0 || parity_flop < 0) begin
    env.error($sformatf("%s: no word_q or parity_q in the target list", name));
    return;
  end

  // flip one cycle after a read of a word read once per slot, so that the next slot reads
  // it three cycles after the flip
  if (reads == 1 && spread == 0) begin
    while ((env.relative(env.now() + 1) - 3 - longint'(first_read)) % 4 != 1) env.wait_cycles(1);
  end else begin
    env.wait_cycles(int'(rng.below(4)));
  end
  du_peek_index[0] = word_flop;
  du_peek_index[1] = parity_flop;
  du_peek_count = 2;
  du_peek_now();
  value_before = du_peek_value[0];
  parity_before = du_peek_value[1];
  expected = 64'(env.params.dec_words[address]) & ((64'd1 << upset_flop_width[word_flop]) - 1);
  if (enabled && value_before !== expected)
    env.error($sformatf("%s holds %h before the upset, the loaded word is %h", name,
                        value_before, expected));
  parity_field = rng.chance(20);
  bit_index = parity_field ? 0 : int'(rng.below(32'(upset_flop_width[word_flop])));
  fault_cycle = env.now();
  hits_before = du_dec_hits;
  if (enabled) up_open_window(fault_cycle, 3 * ScrubRoundCycles);
  du_judge_clean(du_slot_at(fault_cycle) - 12, "before the upset");
  #1ps;
  du_flip(parity_field ? parity_flop : word_flop, bit_index);
  du_word_faults++;

  if (!enabled) begin
    // nothing rewrites the working copy while the decoder is disabled
    repeat (400) begin
      du_peek_now();
      if (du_peek_value[0] === value_before && du_peek_value[1] === parity_before) begin
        env.error($sformatf("%s rewritten at cycle %0d while the decoder is disabled", name,
                            env.now()));
        break;
      end
    end
    du_peek_count = 0;
    $display("dec_param_upset: %s %s bit %0d upset with the decoder disabled", name,
             parity_field ? "parity" : "data", bit_index);
    return;
  end

  // repair seen at the access point
  repair_cycle = -1;
  while (repair_cycle < 0 && env.now() - fault_cycle <= 3 * ScrubRoundCycles) begin
    du_peek_now();
    if (du_peek_value[0] === value_before && du_peek_value[1] === parity_before)
      repair_cycle = env.now();
  end
  du_peek_count = 0;
  if (repair_cycle < 0) begin
    env.error($sformatf("%s not repaired %0d cycles after the upset", name, 3 * ScrubRoundCycles));
    repair_cycle = env.now();
  end else if (repair_cycle - fault_cycle > ScrubRoundCycles) begin
    env.error($sformatf("%s repaired after %0d cycles", name, repair_cycle - fault_cycle));
  end
  if (repair_cycle - fault_cycle > du_largest_repair)
    du_largest_repair = repair_cycle - fault_cycle;

  // every slot with a read near the fault, judged once its frame is out
  first_slot = du_judged + 1;
  last_slot = du_slot_at(repair_cycle) + 3;
  du_wait_frames(last_slot);
  env.wait_cycles(8);
  touched = 0;
  for (longint slot = first_slot; slot <= last_slot; slot++) begin
    longint cycle0;
    bit surely;
    bit maybe;
    if (slot < 0 || !du_frame_ok.exists(slot)) continue;
    cycle0 = env.cycle_of(int'(slot), 3);
    surely = 1'b0;
    maybe  = 1'b0;
    for (int step = 0; step < reads; step++) begin
      longint read_first;
      longint read_last;
      read_first = cycle0 + longint'(first_read + step);
      read_last  = read_first + longint'(spread);
      if (read_first >= fault_cycle + 1 && read_last <= repair_cycle - 2) surely = 1'b1;
      if (read_last >= fault_cycle - 1 && read_first <= repair_cycle) maybe = 1'b1;
    end
    if (surely) begin
      touched++;
      du_touched_frames++;
      if (!du_frame_suspect[slot])
        env.error($sformatf("%s: slot %0d read the word while it failed parity and is not suspect",
                            name, slot));
    end else if (!maybe && du_frame_suspect[slot]) begin
      env.error($sformatf("%s: slot %0d is suspect but read the word only while it was good",
                          name, slot));
    end
  end
  if (last_slot > du_judged) du_judged = last_slot;
  env.loose_last[$] = env.relative(repair_cycle) + 40;
  env.uncertain_last[$] = env.relative(repair_cycle) + 40;

  if (touched == 0) begin
    // the sweep can rewrite the word in the cycle of the flip, which leaves nothing to judge
    $display("dec_param_upset: %s repaired %0d cycles after the upset before any slot read it",
             name, repair_cycle - fault_cycle);
    du_word_retries++;
    retry = 1'b1;
    return;
  end
  if (du_dec_hits == hits_before)
    env.error($sformatf("%s: no decoder parity hit after the upset", name));
  $display(
      "dec_param_upset: %s %s bit %0d upset in slot %0d, %0d slots read it, repaired after %0d cycles, %0d hit cycles",
      name, parity_field ? "parity" : "data", bit_index, du_slot_at(fault_cycle), touched,
      repair_cycle - fault_cycle, du_dec_hits - hits_before);
endtask

// One bit of a decoder datapath register. A parity hit must flag a slot in flight and a
// flagged slot must come with a hit; with the decoder disabled neither may happen.
task automatic du_register_upset(input int index, input bit enabled, bz_rng rng);
  longint fault_cycle;
  longint hits_before;
  longint first_slot;
  longint last_slot;
  int flagged;
  int bit_index;
  env.wait_cycles(int'(rng.below(4)));
  fault_cycle = env.now();
  hits_before = du_dec_hits;
  if (enabled) up_open_window(fault_cycle, 80);
  // a slot is in flight from its phase 0 to its cycle 30
  first_slot = du_slot_at(fault_cycle - 33);
  last_slot = du_slot_at(fault_cycle + 8) + 1;
  du_judge_clean(first_slot - 2, "before the upset");
  bit_index = int'(rng.below(32'(upset_flop_width[index])));
  #1ps;
  du_flip(index, bit_index);
  du_register_faults++;
  du_wait_frames(last_slot + 3);
  env.wait_cycles(8);
  flagged = 0;
  for (longint slot = first_slot - 1; slot <= last_slot + 3; slot++) begin
    if (!du_frame_ok.exists(slot) || !du_frame_suspect[slot]) continue;
    if (!enabled || slot < first_slot || slot > last_slot)
      env.error($sformatf("%s bit %0d upset at cycle %0d: slot %0d suspect", upset_flop_name[index],
                          bit_index, fault_cycle, slot));
    flagged++;
  end
  if (last_slot + 3 > du_judged) du_judged = last_slot + 3;
  if (enabled) begin
    if (du_dec_hits > hits_before) du_register_hits++;
    if (flagged > 0) du_register_flagged++;
    if (du_dec_hits > hits_before && flagged == 0)
      env.error($sformatf("%s bit %0d upset at cycle %0d: parity hit without a suspect slot",
                          upset_flop_name[index], bit_index, fault_cycle));
    if (du_dec_hits == hits_before && flagged > 0)
      env.error($sformatf("%s bit %0d upset at cycle %0d: suspect slot without a parity hit",
                          upset_flop_name[index], bit_index, fault_cycle));
  end
endtask

// a golden single error and a golden double error in the decoder's store
task automatic du_golden_upsets(input int single_address, input int double_address);
  #1ps;
  `BZ_DEC_GOLDEN_MEM[single_address][5] = ~`BZ_DEC_GOLDEN_MEM[single_address][5];
  `BZ_DEC_GOLDEN_MEM[double_address][3] = ~`BZ_DEC_GOLDEN_MEM[double_address][3];
  `BZ_DEC_GOLDEN_MEM[double_address][17] = ~`BZ_DEC_GOLDEN_MEM[double_address][17];
endtask

// the double error taken out again, so that later sweep reads find the word good
task automatic du_golden_repair(input int double_address);
  #1ps;
  `BZ_DEC_GOLDEN_MEM[double_address][3] = ~`BZ_DEC_GOLDEN_MEM[double_address][3];
  `BZ_DEC_GOLDEN_MEM[double_address][17] = ~`BZ_DEC_GOLDEN_MEM[double_address][17];
endtask

function automatic logic [GoldenCodeWidth-1:0] du_golden(input int address);
  return `BZ_DEC_GOLDEN_MEM[address];
endfunction

task automatic test_dec_param_upset();
  bz_rng rng;
  int registers[$];
  int counts_before[NumCounters];
  int counts_after[NumCounters];
  int expected[NumCounters];
  int unchanged[$];
  int indices[$];
  logic [NumSticky-1:0] sticky;
  longint dec_hits_before;
  longint enc_hits_before;
  int suspect_before;
  int bad_address;
  int dec_bad_address;
  int dec_bad_before;
  bit retry;
  int single_address;
  int double_address;
  int double_flop;
  int double_parity_flop;
  logic [63:0] double_word;
  logic [63:0] double_parity;
  logic [GoldenCodeWidth-1:0] code;
  int activation_registers;
  rng = new(seed + 3100);
  planned_cycles = 2_000_000;
  env.ro_rx.ready_percent = 100;
  campaign_bring_up_decoder(64, {ModeBoth, ModeReconstruction});
  du_start();
  env.wait_cycles(200);
  du_datapath_registers(registers);
  activation_registers = 0;
  foreach (registers[i]) begin
    if (du_contains(upset_flop_name[registers[i]], "act")) activation_registers++;
  end
  $display("dec_param_upset: %0d decoder datapath registers (data_q and parity_q), %0d named for activations",
           registers.size(), activation_registers);
  if (registers.size() == 0) env.error("no decoder datapath register in the target list");
  du_skip_flight();
  unchanged = {CntTmrCorrected, CntGoldenCorrected, CntGoldenUncorrectable, CntParityHits,
               CntDecGoldenCorrected, CntDecGoldenUncorrectable, CntDecParityHits,
               CntSuspectFrames};

  // working words with the decoder enabled
  du_clear_sticky();
  env.read_counters(counts_before);
  dec_hits_before = du_dec_hits;
  enc_hits_before = du_enc_hits;
  suspect_before = int'(env.suspect_frames_seen);
  for (int point = 0; point < DuWordPoints; point++) begin
    for (int attempt = 0; attempt < 3; attempt++) begin
      du_word_upset(point, 1'b1, rng, retry);
      if (!retry) break;
    end
    if (retry) env.error($sformatf("word point %0d never read between its upset and its repair", point));
  end

  // datapath registers with the other anomaly bit in either mode
  env.leave_run();
  env.write_anomaly_mode({ModeEither, ModeReconstruction});
  env.enter_run();
  du_skip_flight();
  foreach (registers[i]) du_register_upset(registers[i], 1'b1, rng);
  env.wait_cycles(200);
  du_judge_clean(du_slot_at(env.now()) - 12, "without a fault");
  env.read_counters(counts_after);
  foreach (expected[i]) expected[i] = 0;
  expected[CntDecParityHits] = int'(du_dec_hits - dec_hits_before);
  expected[CntSuspectFrames] = int'(env.suspect_frames_seen) - suspect_before;
  du_check_deltas("decoder enabled", counts_before, counts_after, expected, unchanged);
  if (du_dec_hits == dec_hits_before) env.error("no decoder parity hit with the decoder enabled");
  if (du_enc_hits != enc_hits_before)
    $display("dec_param_upset: note: %0d encoder parity-hit cycles on the event net",
             du_enc_hits - enc_hits_before);
  env.read_sticky(sticky);
  if (sticky[StickyDecParity] !== 1'b1 || sticky[StickySuspect] !== 1'b1 ||
      sticky[StickyParity] !== 1'b0 || sticky[StickyGoldenCorrected] !== 1'b0 ||
      sticky[StickyGoldenUncorrectable] !== 1'b0 || sticky[StickyDecGoldenCorrected] !== 1'b0 ||
      sticky[StickyDecGoldenUncorrectable] !== 1'b0)
    env.error($sformatf("sticky flags %b after the decoder upsets", sticky));
  $display(
      "dec_param_upset: decoder enabled, %0d word upsets (%0d retried), %0d frames read a failing word, largest repair %0d cycles",
      du_word_faults, du_word_retries, du_touched_frames, du_largest_repair);
  $display(
      "dec_param_upset: %0d register upsets, %0d with a parity hit, %0d with a suspect frame, %0d hit cycles in all",
      du_register_faults, du_register_hits, du_register_flagged, du_dec_hits - dec_hits_before);

  // golden errors in the decoder's store leave the encoder's counters and log alone
  single_address = DecBiasBase + 52;
  double_address = DecWeightBase + 1000;
  double_flop = du_flop("u_decoder.u_dense.g_group[3].u_group.u_weight_bank.g_word[232].word_q");
  double_parity_flop =
      du_flop("u_decoder.u_dense.g_group[3].u_group.u_weight_bank.g_word[232].parity_q");
  if (double_flop < 0 || double_parity_flop < 0)
    env.error("working word 1000 of the decoder is not in the target list");
  du_peek_index[0] = (double_flop < 0) ? 0 : double_flop;
  du_peek_index[1] = (double_parity_flop < 0) ? 0 : double_parity_flop;
  du_peek_count = 2;
  du_peek_now();
  double_word = du_peek_value[0];
  double_parity = du_peek_value[1];
  du_clear_sticky();
  env.read_counters(counts_before);
  suspect_before = int'(env.suspect_frames_seen);
  du_golden_upsets(single_address, double_address);
  env.wait_cycles(2 * ScrubRoundCycles + 100);
  du_peek_now();
  du_peek_count = 0;
  // The sweep counts the double error once in every round for as long as it stays in the
  // golden copy, and the burst read of the counters at 1 Mbit/s takes about 27,000 cycles,
  // or ten more rounds. The error is removed at the end of the two rounds to avoid them.
  du_golden_repair(double_address);
  if (du_peek_value[0] !== double_word || du_peek_value[1] !== double_parity)
    env.error($sformatf("working word %0d changed from %h to %h after a golden double error",
                        DecParamSpaceBase + double_address, double_word, du_peek_value[0]));
  golden_data = env.params.dec_words[single_address];
  #1ps;
  code = du_golden(single_address);
  if (code !== golden_code)
    env.error($sformatf("decoder golden word %0d is %h after the write-back, expected %h",
                        single_address, code, golden_code));
  env.read_counters(counts_after);
  foreach (expected[i]) expected[i] = 0;
  expected[CntDecGoldenCorrected] = 1;
  expected[CntSuspectFrames] = int'(env.suspect_frames_seen) - suspect_before;
  indices = {CntTmrCorrected, CntGoldenCorrected, CntGoldenUncorrectable, CntParityHits,
             CntDecGoldenCorrected, CntDecParityHits, CntSuspectFrames};
  du_check_deltas("decoder golden errors", counts_before, counts_after, expected, indices);
  if (counts_after[CntDecGoldenUncorrectable] - counts_before[CntDecGoldenUncorrectable] < 1 ||
      counts_after[CntDecGoldenUncorrectable] - counts_before[CntDecGoldenUncorrectable] > 3)
    env.error($sformatf("DEC_GOLDEN_UNCORRECTABLE went from %0d to %0d over two rounds",
                        counts_before[CntDecGoldenUncorrectable], counts_after[CntDecGoldenUncorrectable]));
  up_read16(RegDecBadAddr, dec_bad_address);
  if (dec_bad_address !== {1'b1, 2'b00, 13'(DecParamSpaceBase + double_address)})
    env.error($sformatf("DEC_BAD_ADDR is %h, expected valid %0d", dec_bad_address,
                        DecParamSpaceBase + double_address));
  up_read16(RegBadAddr, bad_address);
  if (bad_address[15] !== 1'b0)
    env.error($sformatf("BAD_ADDR is %h after golden errors in the decoder's store only",
                        bad_address));
  env.read_sticky(sticky);
  if (sticky[StickyDecGoldenCorrected] !== 1'b1 || sticky[StickyDecGoldenUncorrectable] !== 1'b1 ||
      sticky[StickyGoldenCorrected] !== 1'b0 || sticky[StickyGoldenUncorrectable] !== 1'b0 ||
      sticky[StickyParity] !== 1'b0 || sticky[StickyDecParity] !== 1'b0)
    env.error($sformatf("sticky flags %b after the golden errors of the decoder", sticky));
  $display("dec_param_upset: DEC_GOLDEN_UNCORRECTABLE %0d, DEC_BAD_ADDR %h, BAD_ADDR %h",
           counts_after[CntDecGoldenUncorrectable] - counts_before[CntDecGoldenUncorrectable], dec_bad_address,
           bad_address);

  // the same upsets with the decoder disabled change nothing
  env.leave_run();
  env.write_anomaly_mode({ModeDistance, ModeDistance});
  env.enter_run();
  du_skip_flight();
  du_clear_sticky();
  env.read_counters(counts_before);
  up_read16(RegDecBadAddr, dec_bad_before);
  dec_hits_before = du_dec_hits;
  for (int point = 0; point < DuWordPoints; point++) du_word_upset(point, 1'b0, rng, retry);
  foreach (registers[i]) du_register_upset(registers[i], 1'b0, rng);
  single_address = DecBiasBase + 77;
  double_address = DecWeightBase + 1500;
  du_golden_upsets(single_address, double_address);
  env.wait_cycles(2 * ScrubRoundCycles + 100);
  du_judge_clean(du_slot_at(env.now()) - 12, "with the decoder disabled");
  golden_data = env.params.dec_words[single_address];
  #1ps;
  code = du_golden(single_address);
  if (code === golden_code)
    env.error($sformatf("decoder golden word %0d written back while the decoder is disabled",
                        single_address));
  env.read_counters(counts_after);
  foreach (expected[i]) expected[i] = 0;
  du_check_deltas("decoder disabled", counts_before, counts_after, expected, unchanged);
  if (du_dec_hits != dec_hits_before)
    $display("dec_param_upset: note: %0d decoder parity-hit cycles on the event net while disabled",
             du_dec_hits - dec_hits_before);
  up_read16(RegDecBadAddr, dec_bad_address);
  if (dec_bad_address !== dec_bad_before)
    env.error($sformatf("DEC_BAD_ADDR changed from %h to %h with the decoder disabled",
                        dec_bad_before, dec_bad_address));
  up_read16(RegBadAddr, bad_address);
  if (bad_address[15] !== 1'b0) env.error($sformatf("BAD_ADDR is %h", bad_address));
  env.read_sticky(sticky);
  if (sticky[StickyDecParity] !== 1'b0 || sticky[StickySuspect] !== 1'b0 ||
      sticky[StickyParity] !== 1'b0 || sticky[StickyDecGoldenCorrected] !== 1'b0 ||
      sticky[StickyDecGoldenUncorrectable] !== 1'b0)
    env.error($sformatf("sticky flags %b with the decoder disabled", sticky));

  indices = {CntFramingErrors};
  env.check_counters(indices);
  $display("dec_param_upset: %0d frames judged clean outside the fault windows", du_clean_frames);
  pass_or_fail(5000, 0);
endtask
