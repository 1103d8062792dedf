`define SZ_DEC_DENSE_BANK(f) dut.u_decoder.u_dense.g_group[f].u_group.u_weight_bank

// parity-hit cycles of both parts, from the event bus of the block
bit sz_watch;
longint sz_hit_cycles[2][$];

always @(negedge clk) begin
  if (sz_watch && vif.rst_n === 1'b1) begin
    if (dut.events.parity_hit === 1'b1) sz_hit_cycles[EncoderStore].push_back(env.now());
    if (dut.events.dec_parity_hit === 1'b1) sz_hit_cycles[DecoderStore].push_back(env.now());
  end
end

// a golden word of either store with one or two bits flipped, noted for the read monitor
task automatic sz_golden_fault(input int store, input int address, input int first_bit,
                               input int second_bit);
  golden_note_clean(store, address);
  #1ps;
  if (store == EncoderStore) begin
    upset_golden(address, first_bit);
    if (second_bit >= 0) upset_golden(address, second_bit);
  end else begin
    upset_dec_golden(address, first_bit);
    if (second_bit >= 0) upset_dec_golden(address, second_bit);
  end
endtask

// wait until the sweep has read the word with its error, at most two rounds
task automatic sz_wait_read(input int store, input bit double_error, input int reads_before,
                            input string name);
  int waited;
  waited = 0;
  while ((double_error ? golden_double_reads[store] : golden_single_reads[store]) ==
         reads_before && waited < 2 * ScrubRoundCycles) begin
    env.wait_cycles(1);
    waited++;
  end
  if (waited >= 2 * ScrubRoundCycles) env.error($sformatf("%s: never read by the sweep", name));
  else $display("shape_zero_load: %s read %0d cycles after the upset", name, waited);
endtask

// PARITY_HITS with SUSPECT_FRAMES, and DEC_PARITY_HITS, in two short reads
task automatic sz_read_hits(output int values[3]);
  logic [7:0] data[$];
  env.reg_read(RegCounterBase + 8'(2 * CntParityHits), 4, data);
  values[0] = {data[1], data[0]};
  values[1] = {data[3], data[2]};
  env.reg_read(RegCounterBase + 8'(2 * CntDecParityHits), 2, data);
  values[2] = {data[1], data[0]};
endtask

// One working word flipped under traffic. The word is read once per slot, so every read
// while it fails parity is one hit cycle and one suspect frame, counted by its own part
// only. The repair must come well within a round.
task automatic sz_working_fault(input int store, input string name, output int hits);
  int first_read[3];
  int second_read[3];
  int own;
  int other;
  int suspect_before;
  int bus_before;
  logic [15:0] word_before;
  logic parity_before;
  longint fault_cycle;
  longint repair_cycle;
  sz_read_hits(first_read);
  suspect_before = int'(env.suspect_frames_seen);
  bus_before = sz_hit_cycles[store].size();
  word_before = (store == EncoderStore) ? 16'(`UP_DENSE_BANK(2).g_word[37].word_q) :
      16'(`SZ_DEC_DENSE_BANK(1).g_word[69].word_q);
  parity_before = (store == EncoderStore) ? `UP_DENSE_BANK(2).g_word[37].parity_q :
      `SZ_DEC_DENSE_BANK(1).g_word[69].parity_q;
  fault_cycle = env.now();
  up_open_window(fault_cycle, ScrubRoundCycles);
  #1ps;
  if (store == EncoderStore) `UP_FLIP_WORD(`UP_DENSE_BANK(2), 37, 3)
  else `UP_FLIP_WORD(`SZ_DEC_DENSE_BANK(1), 69, 5)
  repair_cycle = -1;
  while (repair_cycle < 0 && env.now() - fault_cycle < ScrubRoundCycles) begin
    env.wait_cycles(1);
    if (store == EncoderStore) begin
      if (16'(`UP_DENSE_BANK(2).g_word[37].word_q) === word_before &&
          `UP_DENSE_BANK(2).g_word[37].parity_q === parity_before)
        repair_cycle = env.now();
    end else if (16'(`SZ_DEC_DENSE_BANK(1).g_word[69].word_q) === word_before &&
                 `SZ_DEC_DENSE_BANK(1).g_word[69].parity_q === parity_before) begin
      repair_cycle = env.now();
    end
  end
  if (repair_cycle < 0) begin
    env.error($sformatf("%s: not repaired within a round", name));
    repair_cycle = env.now();
  end
  env.wait_cycles(200);

  // hit cycles on the event bus only while the word was bad
  for (int i = bus_before; i < sz_hit_cycles[store].size(); i++) begin
    if (sz_hit_cycles[store][i] <= fault_cycle || sz_hit_cycles[store][i] > repair_cycle + 2)
      env.error($sformatf("%s: parity hit in cycle %0d, the word was bad from %0d to %0d", name,
                          sz_hit_cycles[store][i], fault_cycle, repair_cycle));
  end

  sz_read_hits(second_read);
  hits = int'(env.suspect_frames_seen) - suspect_before;
  own = second_read[2*store] - first_read[2*store];
  other = second_read[2-2*store] - first_read[2-2*store];
  if (hits == 0) env.error($sformatf("%s: no frame flagged", name));
  if (own != hits || other != 0 || second_read[1] - first_read[1] != hits)
    env.error($sformatf("%s: %0d frames flagged, its counter rose by %0d, the other part's by %0d and SUSPECT_FRAMES by %0d",
                        name, hits, own, other, second_read[1] - first_read[1]));
  $display("shape_zero_load: %s repaired %0d cycles after the flip (lock-relative %0d), %0d frames flagged, %0d hit cycles on the event bus, PARITY_HITS %0d -> %0d, DEC_PARITY_HITS %0d -> %0d",
           name, repair_cycle - fault_cycle, env.relative(fault_cycle), hits,
           sz_hit_cycles[store].size() - bus_before, first_read[0], second_read[0],
           first_read[2], second_read[2]);
endtask

task automatic test_shape_zero_load();
  bz_shape_t shape;
  int indices[$];
  int extra[NumCounters];
  int values[NumCounters];
  int enc_hits;
  int dec_hits;
  int value;
  longint start;
  logic [NumSticky-1:0] added;
  logic [NumSticky-1:0] ignore;
  int enc_single = ParamDenseWeightBase + DenseInputs * 3 + 20;
  int enc_double = ParamConvBiasBase + 1;
  int dec_single = DecWeightBase + NumLatents * 35 + 6;
  int dec_double = DecBiasBase + 50;
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  shape = bz_shape_t'(shape_value(1, 2, 8, 4));

  // every faulted word is one that the shape reads
  if (!shape_word_read(shape, 1'b1, 0, enc_single) || !shape_word_read(shape, 1'b1, 0, enc_double) ||
      !shape_word_read(shape, 1'b1, 0, ParamDenseWeightBase + DenseInputs * 2 + 37) ||
      !shape_word_read(shape, 1'b1, 1, dec_single) || !shape_word_read(shape, 1'b1, 1, dec_double) ||
      !shape_word_read(shape, 1'b1, 1, DecWeightBase + NumLatents * 20 + 5))
    env.error("a faulted word is not read by the shape");

  // both stores with 0 in every word the shape does not read
  bring_up_shape(64, 16'(shape), {2'(ModeEither), 2'(ModeBoth)});
  golden_to_model = 1'b1;
  sz_watch = 1'b1;
  start = env.now();

  // golden single errors, corrected and written back once read
  env.wait_until(start + 500);
  sz_golden_fault(EncoderStore, enc_single, 6, -1);
  sz_wait_read(EncoderStore, 1'b0, 0, "encoder single error");
  sz_golden_fault(DecoderStore, dec_single, 19, -1);
  sz_wait_read(DecoderStore, 1'b0, 0, "decoder single error");

  // golden double errors, repaired in the sram after their first read so each counts once
  sz_golden_fault(EncoderStore, enc_double, 2, 13);
  sz_wait_read(EncoderStore, 1'b1, 0, "encoder double error");
  #1ps;
  golden_restore(EncoderStore, enc_double);
  sz_golden_fault(DecoderStore, dec_double, 0, 21);
  sz_wait_read(DecoderStore, 1'b1, 0, "decoder double error");
  #1ps;
  golden_restore(DecoderStore, dec_double);

  // one working word of each part
  env.wait_cycles(300);
  sz_working_fault(EncoderStore, "encoder word DW[2][37]", enc_hits);
  sz_working_fault(DecoderStore, "decoder word EW[20][5]", dec_hits);
  env.wait_until(start + 22_000);
  sz_watch = 1'b0;

  // every counter sees the injected faults and nothing of the words left at 0
  env.read_counters(values);
  if (values[CntGoldenCorrected] != 1 || values[CntDecGoldenCorrected] != 1)
    env.error($sformatf("GOLDEN_CORRECTED %0d and DEC_GOLDEN_CORRECTED %0d, one single error each",
                        values[CntGoldenCorrected], values[CntDecGoldenCorrected]));
  if (values[CntGoldenUncorrectable] != int'(golden_double_reads[EncoderStore]) ||
      values[CntDecGoldenUncorrectable] != int'(golden_double_reads[DecoderStore]))
    env.error($sformatf("GOLDEN_UNCORRECTABLE %0d and DEC_GOLDEN_UNCORRECTABLE %0d, %0d and %0d reads of the double errors",
                        values[CntGoldenUncorrectable], values[CntDecGoldenUncorrectable],
                        golden_double_reads[EncoderStore], golden_double_reads[DecoderStore]));
  if (values[CntParityHits] != enc_hits || values[CntDecParityHits] != dec_hits)
    env.error($sformatf("PARITY_HITS %0d and DEC_PARITY_HITS %0d, the flips flagged %0d and %0d frames",
                        values[CntParityHits], values[CntDecParityHits], enc_hits, dec_hits));
  foreach (extra[i]) extra[i] = 0;
  extra[CntParityHits] = enc_hits;
  extra[CntDecParityHits] = dec_hits;
  extra[CntSuspectFrames] = int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames];
  indices = {CntGoldenCorrected, CntGoldenUncorrectable, CntParityHits, CntDecGoldenCorrected,
             CntDecGoldenUncorrectable, CntDecParityHits, CntTmrCorrected, CntFramingErrors,
             CntRefusedWrites, CntSuspectFrames};
  env.check_counters(indices, extra);
  env.read_register(RegBadAddr, 2, value);
  if (value != int'({1'b1, 3'b000, 12'(enc_double)}))
    env.error($sformatf("BAD_ADDR is %h, expected word %0d", value, enc_double));
  env.read_register(RegDecBadAddr, 2, value);
  if (value != int'({1'b1, 2'b00, 13'(DecParamSpaceBase + dec_double)}))
    env.error($sformatf("DEC_BAD_ADDR is %h, expected word %0d", value,
                        DecParamSpaceBase + dec_double));
  env.reg_check(RegBadAddr, 2);
  env.reg_check(RegDecBadAddr, 2);
  added = '0;
  added[StickyParity] = 1'b1;
  added[StickyDecParity] = 1'b1;
  ignore = '0;
  ignore[StickySuspect] = 1'b1;
  env.check_sticky(added, ignore);
  $display("shape_zero_load: SHAPE %h over %0d cycles, GOLDEN %0d/%0d, DEC_GOLDEN %0d/%0d, PARITY_HITS %0d, DEC_PARITY_HITS %0d, BAD_ADDR %0d, DEC_BAD_ADDR %0d",
           16'(shape), env.now() - start, values[CntGoldenCorrected],
           values[CntGoldenUncorrectable], values[CntDecGoldenCorrected],
           values[CntDecGoldenUncorrectable], values[CntParityHits], values[CntDecParityHits],
           enc_double, DecParamSpaceBase + dec_double);
  pass_or_fail(5000, 0);
endtask
