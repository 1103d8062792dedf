// Convolution words of filters 0 and 1 at stride 1, where three filter units read each of
// them. Point p of a filter is a weight for p < 3 and the bias for p = 3.
localparam int S1PointsPerFilter = 4;
// The sweep returns to an address no sooner than ParamWords cycles after its last read, so
// a repair within this many cycles of the upset, well inside that gap, is a priority scrub.
localparam int S1RepairLimit = 100;

// golden reads while a word is upset, listed when its own address is missing
bit s1_logging;
int s1_address;
longint s1_first_read;
string s1_golden_reads[$];

always @(negedge clk) begin
  if (s1_logging && `BZ_GOLDEN_RAM.req_i === 1'b1 && `BZ_GOLDEN_RAM.we_i === 1'b0) begin
    s1_golden_reads.push_back($sformatf("%0d in cycle %0d", `BZ_GOLDEN_RAM.addr_i, env.now()));
    if (int'(`BZ_GOLDEN_RAM.addr_i) == s1_address && s1_first_read < 0)
      s1_first_read = env.now();
  end
end

int s1_first_word;
longint s1_upset_cycle[int];
int s1_touched_frames;
int s1_word_faults;
int s1_retries;
longint s1_largest_repair;

// One bit of a filter-0 or filter-1 word. Every slot that read the word while it failed
// parity must be suspect, slots that read it only while it was good must be clean, and the
// word must be rewritten from its own golden address ahead of the sweep.
task automatic s1_word_upset(input int filter, input int point, bz_rng rng, output bit retry);
  string bank;
  string name;
  int word;
  int address;
  int word_flop;
  int parity_flop;
  int bit_index;
  int touched;
  bit parity_field;
  logic [63:0] value_before;
  logic [63:0] parity_before;
  logic [63:0] expected;
  longint fault_cycle;
  longint repair_cycle;
  longint hits_before;
  longint first_slot;
  longint last_slot;
  retry = 1'b0;
  if (point < S1PointsPerFilter - 1) begin
    word = (s1_first_word + 3 * point) % (KernelSize * KernelSize);
    bank = $sformatf("u_encoder.u_conv.g_filter[%0d].u_filter.u_weight_bank", filter);
    name = $sformatf("CW[%0d][%0d][%0d]", filter, word / KernelSize, word % KernelSize);
  end else begin
    word = 0;
    bank = $sformatf("u_encoder.u_conv.g_filter[%0d].u_filter.u_bias_bank", filter);
    name = $sformatf("CB[%0d]", filter);
  end
  address = campaign_bank_base(bank) + word;
  name = $sformatf("%s at %0d", name, address);
  word_flop = du_flop($sformatf("%s.g_word[%0d].word_q", bank, word));
  parity_flop = du_flop($sformatf("%s.g_word[%0d].parity_q", bank, word));
  if (word_flop < 0 || parity_flop < 0) begin
    env.error($sformatf("%s: no word_q or parity_q in the target list", name));
    return;
  end
  if (env.chain.word_steps(0, address) != 4'b1110)
    env.error($sformatf("%s: the model reads it in steps %b, not 1 to 3", name,
                        env.chain.word_steps(0, address)));

  // The sweep must have read the address in this round, so that it cannot be the repair,
  // and long enough ago that its own write has landed. A word upset before was last read by
  // its own priority scrub, so the sweep's read after that one is waited for.
  while (!golden_read_cycle[EncoderStore].exists(address) ||
         env.now() - golden_read_cycle[EncoderStore][address] < S1RepairLimit ||
         env.now() - golden_read_cycle[EncoderStore][address] >
         longint'(ParamWords) - 2 * S1RepairLimit ||
         (s1_upset_cycle.exists(address) &&
          golden_read_cycle[EncoderStore][address] <= s1_upset_cycle[address] + S1RepairLimit))
    env.wait_cycles(1);
  env.wait_cycles(int'(rng.below(4)));

  du_peek_index[0] = word_flop;
  du_peek_index[1] = parity_flop;
  du_peek_count = 2;
  du_peek_now();
  value_before = du_peek_value[0];
  parity_before = du_peek_value[1];
  expected = 64'(env.params.words[address]) & ((64'd1 << upset_flop_width[word_flop]) - 1);
  if (value_before !== expected)
    env.error($sformatf("%s holds %h before the upset, the loaded word is %h", name,
                        value_before, expected));
  parity_field = rng.chance(20);
  bit_index = parity_field ? 0 : int'(rng.below(32'(upset_flop_width[word_flop])));
  fault_cycle = env.now();
  s1_upset_cycle[address] = fault_cycle;
  hits_before = du_enc_hits;
  up_open_window(fault_cycle, 3 * ScrubRoundCycles);
  du_judge_clean(du_slot_at(fault_cycle) - 12, "before the upset");
  s1_golden_reads = {};
  s1_address = address;
  s1_first_read = -1;
  s1_logging = 1'b1;
  #1ps;
  du_flip(parity_field ? parity_flop : word_flop, bit_index);
  s1_word_faults++;

  // repair seen at the access point
  repair_cycle = -1;
  while (repair_cycle < 0 && env.now() - fault_cycle <= 3 * ScrubRoundCycles) begin
    du_peek_now();
    if (du_peek_value[0] === value_before && du_peek_value[1] === parity_before)
      repair_cycle = env.now();
  end
  du_peek_count = 0;
  s1_logging = 1'b0;
  if (repair_cycle < 0) begin
    env.error($sformatf("%s not repaired after %0d cycles", name, 3 * ScrubRoundCycles));
    repair_cycle = env.now();
  end else if (repair_cycle - fault_cycle > S1RepairLimit) begin
    env.error($sformatf("%s repaired after %0d cycles, not by a priority scrub", name,
                        repair_cycle - fault_cycle));
  end
  if (s1_first_read < 0 || s1_first_read >= repair_cycle) begin
    env.error($sformatf("%s: golden address %0d not read between the upset in cycle %0d and the repair in cycle %0d",
                        name, address, fault_cycle, repair_cycle));
    foreach (s1_golden_reads[i]) if (i < 24) $display("  golden read of %s", s1_golden_reads[i]);
  end
  if (repair_cycle - fault_cycle > s1_largest_repair)
    s1_largest_repair = repair_cycle - fault_cycle;

  // every slot with a read near the fault, judged once its frame is out; step q of a slot
  // reads its weights from cycle q + 2 to q + 4, cycle 0 being that of word 3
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
    for (int step = 1; step < WordsPerFrame; step++) begin
      longint read_first;
      longint read_last;
      read_first = cycle0 + longint'(step + 2);
      read_last  = read_first + 2;
      if (read_first >= fault_cycle + 1 && read_last <= repair_cycle - 2) surely = 1'b1;
      if (read_last >= fault_cycle - 1 && read_first <= repair_cycle) maybe = 1'b1;
    end
    if (surely) begin
      touched++;
      s1_touched_frames++;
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
    $display("shape_stride1_upset: %s repaired %0d cycles after the upset before any slot surely read it",
             name, repair_cycle - fault_cycle);
    s1_retries++;
    retry = 1'b1;
    return;
  end
  if (du_enc_hits == hits_before) env.error($sformatf("%s: no parity hit after the upset", name));
  $display(
      "shape_stride1_upset: %s %s bit %0d upset in slot %0d, %0d slots read it, golden read after %0d cycles, repaired after %0d cycles, %0d hit cycles",
      name, parity_field ? string'("parity") : string'("data"), bit_index, du_slot_at(fault_cycle), touched,
      s1_first_read - fault_cycle, repair_cycle - fault_cycle, du_enc_hits - hits_before);
endtask

task automatic test_shape_stride1_upset();
  bz_rng rng;
  bit retry;
  int counts_before[NumCounters];
  int counts_after[NumCounters];
  int suspect_before;
  longint hits_before;
  logic [NumSticky-1:0] sticky;
  int indices[$];
  rng = new(seed + 3400);
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 100;
  bring_up_shape(64, shape_value(1, 2, 16, 8));
  du_start();
  env.wait_cycles(200);
  du_skip_flight();
  env.read_counters(counts_before);
  suspect_before = int'(env.suspect_frames_seen);
  hits_before = du_enc_hits;

  // filter 0 in units 0 to 2, filter 1 in units 3 to 5
  for (int filter = 0; filter < Stride1Filters; filter++) begin
    s1_first_word = int'(rng.below(3));
    for (int point = 0; point < S1PointsPerFilter; point++) begin
      for (int attempt = 0; attempt < 3; attempt++) begin
        s1_word_upset(filter, point, rng, retry);
        if (!retry) break;
      end
      if (retry)
        env.error($sformatf("filter %0d point %0d never read between its upset and its repair",
                            filter, point));
    end
  end

  // clean frames after the last repair, then the counters
  env.wait_cycles(400);
  du_judge_clean(du_slot_at(env.now()) - 12, "after the last repair");
  env.read_counters(counts_after);
  if (counts_after[CntParityHits] - counts_before[CntParityHits] != int'(du_enc_hits - hits_before))
    env.error($sformatf("PARITY_HITS went from %0d to %0d, %0d hit cycles seen",
                        counts_before[CntParityHits], counts_after[CntParityHits],
                        du_enc_hits - hits_before));
  if (counts_after[CntSuspectFrames] - counts_before[CntSuspectFrames] !=
      int'(env.suspect_frames_seen) - suspect_before)
    env.error($sformatf("SUSPECT_FRAMES went from %0d to %0d, %0d suspect frames seen",
                        counts_before[CntSuspectFrames], counts_after[CntSuspectFrames],
                        int'(env.suspect_frames_seen) - suspect_before));
  if (counts_after[CntDecParityHits] != counts_before[CntDecParityHits] ||
      counts_after[CntGoldenCorrected] != counts_before[CntGoldenCorrected] ||
      counts_after[CntGoldenUncorrectable] != counts_before[CntGoldenUncorrectable])
    env.error("decoder parity or golden counters moved after upsets of working words");
  env.read_sticky(sticky);
  if (sticky[StickyParity] !== 1'b1 || sticky[StickySuspect] !== 1'b1)
    env.error($sformatf("sticky flags %b after the upsets", sticky));
  indices = {CntFramingErrors};
  env.check_counters(indices);
  $display(
      "shape_stride1_upset: %0d word upsets (%0d retried), %0d frames read a failing word and were suspect, largest repair %0d cycles, PARITY_HITS %0d -> %0d, %0d frames judged clean",
      s1_word_faults, s1_retries, s1_touched_frames, s1_largest_repair,
      counts_before[CntParityHits], counts_after[CntParityHits], du_clean_frames);
  pass_or_fail(2000, 0);
endtask
