// cycles of the reads of word 0 in both golden srams
longint ss_word0_reads[2][$];

always @(negedge clk) begin
  if (`BZ_GOLDEN_RAM.req_i === 1'b1 && `BZ_GOLDEN_RAM.we_i === 1'b0 &&
      `BZ_GOLDEN_RAM.addr_i == 0)
    ss_word0_reads[EncoderStore].push_back(env.now());
  if (`BZ_DEC_GOLDEN_RAM.req_i === 1'b1 && `BZ_DEC_GOLDEN_RAM.we_i === 1'b0 &&
      `BZ_DEC_GOLDEN_RAM.addr_i == 0)
    ss_word0_reads[DecoderStore].push_back(env.now());
end

// round length of a store from its last two reads of word 0, 0 when not steady
function automatic longint ss_period(input int store);
  int reads;
  longint last;
  longint previous;
  reads = ss_word0_reads[store].size();
  if (reads < 3) return 0;
  last = ss_word0_reads[store][reads-1] - ss_word0_reads[store][reads-2];
  previous = ss_word0_reads[store][reads-2] - ss_word0_reads[store][reads-3];
  return (last == previous) ? last : 0;
endfunction

// Next read of a word, one round after its last. Both rounds are steady without loads and
// parity reports, so a word is read again exactly one round later.
function automatic longint ss_next_read(input int store, input int address, input longint period);
  if (!golden_read_cycle[store].exists(address)) return -1;
  return golden_read_cycle[store][address] + period;
endfunction

// a pair of words, one per store, whose next reads fall in the same cycle at least margin
// cycles ahead, preferably the same local word, otherwise the earliest pair
function automatic bit ss_find_pair(input longint margin, input int skip[$],
                                   output int encoder_word, output int decoder_word,
                                   output longint cycle);
  int decoder_at[longint];
  longint period_encoder;
  longint period_decoder;
  bit found;
  bit same;
  period_encoder = ss_period(EncoderStore);
  period_decoder = ss_period(DecoderStore);
  if (period_encoder == 0 || period_decoder == 0) return 0;
  for (int address = 0; address < DecParamWords; address++) begin
    longint next;
    if (address inside {skip}) continue;
    next = ss_next_read(DecoderStore, address, period_decoder);
    if (next >= env.now() + margin) decoder_at[next] = address;
  end
  found = 0;
  same = 0;
  for (int address = 0; address < ParamWords; address++) begin
    longint next;
    bit pair_same;
    if (address inside {skip}) continue;
    next = ss_next_read(EncoderStore, address, period_encoder);
    if (!decoder_at.exists(next)) continue;
    pair_same = decoder_at[next] == address;
    if (!found || (pair_same && !same) || (pair_same == same && next < cycle)) begin
      encoder_word = address;
      decoder_word = decoder_at[next];
      cycle = next;
      same = pair_same;
      found = 1;
    end
  end
  return found;
endfunction

// upsets of one or two bits in a word of each store, then the read of both in one cycle
task automatic ss_trial(bz_rng rng, input string name, input int bits, inout int skip[$],
                        output int encoder_word, output int decoder_word);
  longint cycle;
  int tries;
  bit met;
  met = 0;
  // a write-back lengthens the round it falls in, so the rounds are taken again after it
  for (tries = 0; tries < 6 && !met; tries++) begin
    if (!ss_find_pair(200, skip, encoder_word, decoder_word, cycle)) begin
      $display("%s: rounds not steady at cycle %0d, waiting one round", name, env.now());
      env.wait_cycles(ScrubRoundCycles);
      continue;
    end
    skip.push_back(encoder_word);
    skip.push_back(decoder_word);
    golden_note_clean(EncoderStore, encoder_word);
    golden_note_clean(DecoderStore, decoder_word);
    #1ps;
    for (int b = 0; b < bits; b++) begin
      upset_golden(encoder_word, 3 * b + int'(rng.below(3)));
      upset_dec_golden(decoder_word, 5 * b + int'(rng.below(5)));
    end
    env.wait_until(cycle + 1);
    met = golden_error_cycle[EncoderStore].exists(encoder_word) &&
        golden_error_cycle[DecoderStore].exists(decoder_word) &&
        golden_error_cycle[EncoderStore][encoder_word] == cycle &&
        golden_error_cycle[DecoderStore][decoder_word] == cycle;
    $display("%s: encoder word %0d and decoder word %0d upset, both due in cycle %0d: %s", name,
             encoder_word, decoder_word, cycle, met ? "read together" : "not read together");
    if (bits > 1) begin
      // repaired in the sram after their read, so that each is counted once
      #1ps;
      golden_restore(EncoderStore, encoder_word);
      golden_restore(DecoderStore, decoder_word);
    end
  end
  if (!met) env.error($sformatf("%s: the two reads never met in one cycle", name));
endtask

task automatic test_dec_stores_same_cycle();
  bz_rng rng;
  int skip[$];
  int single_words[2];
  int double_words[2];
  int values[NumCounters];
  int extra[NumCounters];
  int indices[$];
  int value;
  logic [7:0] data[$];
  logic [NumSticky-1:0] added;
  logic [NumSticky-1:0] flags;
  rng = new(seed + 2500);
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  env.params.draw_decoder(seed * 7 + 6);

  // both stores from one reset, the decoder enabled in the configuration state
  prepare_both();
  env.write_settings(64);
  env.write_anomaly_mode({2'(ModeEither), 2'(ModeReconstruction)});
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  dec_probe_on = 1'b1;
  golden_to_model = 1'b1;
  env.wait_until(env.now() + 3 * ScrubRoundCycles);
  $display("dec_stores_same_cycle: rounds of %0d and %0d cycles", ss_period(EncoderStore),
           ss_period(DecoderStore));

  // single errors read in one cycle by both sweeps, corrected and written back
  ss_trial(rng, "single", 1, skip, single_words[0], single_words[1]);
  env.wait_cycles(ScrubRoundCycles + 100);

  // double errors read in one cycle by both sweeps
  ss_trial(rng, "double", 2, skip, double_words[0], double_words[1]);
  env.wait_cycles(ScrubRoundCycles + 100);

  // each store counts and logs its own
  env.read_counters(values);
  $display("dec_stores_same_cycle: GOLDEN %0d/%0d, DEC_GOLDEN %0d/%0d, reads seen %0d/%0d and %0d/%0d",
           values[CntGoldenCorrected], values[CntGoldenUncorrectable],
           values[CntDecGoldenCorrected], values[CntDecGoldenUncorrectable],
           golden_single_reads[EncoderStore], golden_double_reads[EncoderStore],
           golden_single_reads[DecoderStore], golden_double_reads[DecoderStore]);
  foreach (extra[i]) extra[i] = 0;
  extra[CntSuspectFrames] = int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames];
  indices = {
    CntTmrCorrected,
    CntGoldenCorrected,
    CntGoldenUncorrectable,
    CntParityHits,
    CntSuspectFrames,
    CntFramingErrors,
    CntRefusedWrites,
    CntDecGoldenCorrected,
    CntDecGoldenUncorrectable,
    CntDecParityHits
  };
  env.check_counters(indices, extra);
  foreach (golden_single_reads[store]) begin
    if (golden_single_reads[store] == 0 || golden_double_reads[store] == 0)
      env.error($sformatf("store %0d: %0d single and %0d double reads", store,
                          golden_single_reads[store], golden_double_reads[store]));
  end
  env.read_register(RegBadAddr, 2, value);
  if (value != int'({1'b1, 3'b000, 12'(double_words[0])}))
    env.error($sformatf("BAD_ADDR is %h, expected word %0d", value, double_words[0]));
  env.read_register(RegDecBadAddr, 2, value);
  if (value != int'({1'b1, 2'b00, 13'(DecParamSpaceBase + double_words[1])}))
    env.error($sformatf("DEC_BAD_ADDR is %h, expected word %0d", value,
                        DecParamSpaceBase + double_words[1]));
  env.reg_check(RegBadAddr, 2);
  env.reg_check(RegDecBadAddr, 2);
  env.read_sticky(flags);
  if (flags[StickyGoldenCorrected] !== 1'b1 || flags[StickyGoldenUncorrectable] !== 1'b1 ||
      flags[StickyDecGoldenCorrected] !== 1'b1 || flags[StickyDecGoldenUncorrectable] !== 1'b1)
    env.error($sformatf("sticky flags %b, both stores' golden flags expected", flags));
  added = '0;
  if (env.suspect_frames_seen > 0) added[StickySuspect] = 1'b1;
  env.check_sticky(added);

  // the decoder's flags cleared by writing one to them, the encoder's kept
  data = {8'h01};
  env.reg_write(RegSticky2, data);
  data = {8'h00, 8'hC0};
  env.reg_write(RegSticky0, data);
  env.check_sticky(added);
  if (dec_probe_slots < 3000)
    env.error($sformatf("only %0d slots of the decoder compared", dec_probe_slots));
  pass_or_fail(3000, 0);
endtask
