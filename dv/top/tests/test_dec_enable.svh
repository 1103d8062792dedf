// cycles of the decoder enable and the run entry, from the register bus and the state nets
bit de_watch;
longint de_mode_cycle = -1;
longint de_request_cycle = -1;
longint de_swept_cycle = -1;
longint de_run_cycle = -1;
longint de_disable_cycle = -1;
int unsigned de_run_without_swept;

// reads requested this close to the disable may finish on either side of it
localparam int DisableMargin = 8;

always @(negedge clk) begin
  if (de_watch) begin
    if (de_mode_cycle < 0 && dut.reg_req.valid === 1'b1 && dut.reg_req.write === 1'b1 &&
        dut.reg_req.addr == RegAnomalyMode && dut.reg_req.wdata[3:0] != 4'd0)
      de_mode_cycle = env.now();
    if (de_mode_cycle >= 0 && de_request_cycle < 0 && dut.reg_req.valid === 1'b1 &&
        dut.reg_req.write === 1'b1 && dut.reg_req.addr == RegCtrl && dut.reg_req.wdata[0])
      de_request_cycle = env.now();
    if (de_mode_cycle >= 0 && de_swept_cycle < 0 && dut.dec_ws_status.swept === 1'b1)
      de_swept_cycle = env.now();
    if (de_run_cycle >= 0 && de_disable_cycle < 0 && dut.reg_req.valid === 1'b1 &&
        dut.reg_req.write === 1'b1 && dut.reg_req.addr == RegAnomalyMode &&
        dut.reg_req.wdata[3:0] == 4'd0)
      de_disable_cycle = env.now();
    if (de_request_cycle >= 0 && de_run_cycle < 0 && dut.cfg.run === 1'b1) begin
      de_run_cycle = env.now();
      if (dut.dec_ws_status.swept !== 1'b1) de_run_without_swept++;
    end
  end
end

// Random codewords in the decoder's golden sram: half of them with two bits flipped and a
// tenth with one, the rest clean. The clean codewords are kept for the read monitor.
task automatic de_fill_decoder_golden(bz_rng rng, output int doubles, output int singles);
  logic [GoldenCodeWidth-1:0] code;
  int first_bit;
  int second_bit;
  doubles = 0;
  singles = 0;
  for (int address = 0; address < GoldenWords; address++) begin
    int kind;
    kind = int'(rng.below(100));
    golden_data = 16'(rng.next());
    #1ps;
    code = golden_code;
    golden_clean[DecoderStore][address] = code;
    first_bit = int'(rng.below(GoldenCodeWidth));
    second_bit = (first_bit + 1 + int'(rng.below(GoldenCodeWidth - 1))) % GoldenCodeWidth;
    if (kind < 50) begin
      code[first_bit]  = ~code[first_bit];
      code[second_bit] = ~code[second_bit];
      if (address < DecParamWords) doubles++;
    end else if (kind < 60) begin
      code[first_bit] = ~code[first_bit];
      if (address < DecParamWords) singles++;
    end
    `BZ_DEC_GOLDEN_MEM[address] = code;
  end
endtask

// an encoder golden word upset by one or two bits, noted for the read monitor
task automatic de_golden_upset(input int address, input int first_bit, input int second_bit);
  golden_note_clean(EncoderStore, address);
  #1ps;
  upset_golden(address, first_bit);
  if (second_bit >= 0) upset_golden(address, second_bit);
  $display("dec_enable: encoder golden word %0d upset in bit %0d%s at cycle %0d", address,
           first_bit, (second_bit >= 0) ? $sformatf(" and %0d", second_bit) : "", env.now());
endtask

// a working word of the encoder flipped, PARITY_HITS read before and after
task automatic de_working_flip(input int point, input int bit_index, inout int hits);
  int after;
  env.uncertain_first.push_back(env.relative(env.now()));
  env.uncertain_last.push_back(env.relative(env.now()) + ScrubRoundCycles);
  env.loose_first.push_back(env.relative(env.now()));
  env.loose_last.push_back(env.relative(env.now()) + ScrubRoundCycles);
  #1ps;
  case (point)
    0: `UP_FLIP_WORD(`UP_DENSE_BANK(5), 17, bit_index)
    1: `UP_FLIP_WORD(`UP_CONV_BANK(2), 4, bit_index)
    default: `UP_FLIP_WORD(`UP_PED_BANK, 9, bit_index)
  endcase
  env.wait_cycles(300);
  env.read_register(up_counter_pointer(CntParityHits), 2, after);
  $display("dec_enable: working word flip %0d, PARITY_HITS %0d -> %0d", point, hits, after);
  if (after <= hits)
    env.error($sformatf("working word flip %0d: PARITY_HITS %0d did not rise from %0d", point,
                        after, hits));
  hits = after;
endtask

task automatic test_dec_enable();
  bz_rng rng;
  int values[NumCounters];
  int indices[$];
  int doubles;
  int singles;
  int hits;
  int hits_later;
  int value;
  int dec_requests;
  int window;
  int uncertain_window;
  int late_single;
  int late_double;
  longint start;
  logic [7:0] status;
  logic [7:0] data[$];
  logic [NumSticky-1:0] flags;
  logic [NumSticky-1:0] added;
  int enc_single[2] = '{ParamDenseWeightBase + 300, ParamConvBiasBase + 2};
  int enc_double[2] = '{ParamDenseWeightBase + 900, ParamMeanBase + 3};
  rng = new(seed + 2300);
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;

  // encoder words by deposit, the decoder's golden sram random
  vif.rst_n = 1'b0;
  env.wait_cycles(4);
  deposit_golden();
  de_fill_decoder_golden(rng, doubles, singles);
  $display("dec_enable: decoder golden words random, %0d uncorrectable and %0d with one error",
           doubles, singles);
  env.hard_reset(8);
  golden_requests[DecoderStore] = 0;
  env.wait_cycles(ScrubRoundCycles + 100);
  env.write_settings(64);
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  start = env.now();

  // encoder faults over 20,000 cycles in the run state with the decoder disabled
  env.read_register(up_counter_pointer(CntParityHits), 2, hits);
  if (hits != 0) env.error($sformatf("PARITY_HITS is %0d before any fault", hits));
  env.wait_until(start + 1000);
  de_golden_upset(enc_single[0], int'(rng.below(16)), -1);
  env.wait_until(start + 3000);
  de_golden_upset(enc_single[1], 16 + int'(rng.below(6)), -1);
  env.wait_until(start + 5000);
  de_golden_upset(enc_double[0], 1, 12);
  env.wait_until(start + 7000);
  de_golden_upset(enc_double[1], 0, 20);
  env.wait_until(start + 9000);
  de_working_flip(0, int'(rng.below(8)), hits);
  env.wait_until(start + 12000);
  de_working_flip(1, int'(rng.below(8)), hits);
  env.wait_until(start + 15000);
  de_working_flip(2, int'(rng.below(12)), hits);

  // the double errors repaired in the sram, so that their count stops with the reads so far
  env.wait_until(start + 17500);
  #1ps;
  golden_restore(EncoderStore, enc_double[0]);
  golden_restore(EncoderStore, enc_double[1]);
  env.wait_until(start + 20000);
  env.read_register(up_counter_pointer(CntParityHits), 2, hits_later);
  if (hits_later != hits)
    env.error($sformatf("PARITY_HITS still rising (%0d then %0d)", hits, hits_later));

  // only the encoder's faults show, nothing of the decoder
  env.read_counters(values);
  $display("dec_enable: %0d single and %0d double golden reads seen, counters %0d and %0d",
           golden_single_reads[EncoderStore], golden_double_reads[EncoderStore],
           values[CntGoldenCorrected], values[CntGoldenUncorrectable]);
  if (golden_single_reads[EncoderStore] != 2)
    env.error($sformatf("%0d reads of the single errors, each should be read once and written back",
                        golden_single_reads[EncoderStore]));
  if (golden_double_reads[EncoderStore] < 2)
    env.error($sformatf("only %0d reads of the double errors", golden_double_reads[EncoderStore]));
  if (values[CntGoldenCorrected] != int'(golden_single_reads[EncoderStore]))
    env.error($sformatf("GOLDEN_CORRECTED is %0d, %0d reads with a single error",
                        values[CntGoldenCorrected], golden_single_reads[EncoderStore]));
  if (values[CntGoldenUncorrectable] != int'(golden_double_reads[EncoderStore]))
    env.error($sformatf("GOLDEN_UNCORRECTABLE is %0d, %0d reads with a double error",
                        values[CntGoldenUncorrectable], golden_double_reads[EncoderStore]));
  foreach (enc_single[i]) begin
    golden_data = env.params.words[enc_single[i]];
    #1ps;
    if (`BZ_GOLDEN_MEM[enc_single[i]] !== golden_code)
      env.error($sformatf("golden word %0d not written back", enc_single[i]));
  end
  if (values[CntTmrCorrected] != 0)
    env.error($sformatf("TMR_CORRECTED is %0d without an upset", values[CntTmrCorrected]));
  if (values[CntDecGoldenCorrected] != 0 || values[CntDecGoldenUncorrectable] != 0 ||
      values[CntDecParityHits] != 0)
    env.error($sformatf("decoder counters %0d %0d %0d with the decoder disabled",
                        values[CntDecGoldenCorrected], values[CntDecGoldenUncorrectable],
                        values[CntDecParityHits]));
  env.read_register(RegBadAddr, 2, value);
  if (value != int'({1'b1, 3'b000, 12'(golden_last_double[EncoderStore])}))
    env.error($sformatf("BAD_ADDR is %h, the last uncorrectable read was of word %0d", value,
                        golden_last_double[EncoderStore]));
  env.read_register(RegDecBadAddr, 2, value);
  if (value != 0) env.error($sformatf("DEC_BAD_ADDR is %h with the decoder disabled", value));
  added = '0;
  added[StickyGoldenCorrected] = 1'b1;
  added[StickyGoldenUncorrectable] = 1'b1;
  added[StickyParity] = 1'b1;
  if (env.suspect_frames_seen > 0) added[StickySuspect] = 1'b1;
  env.check_sticky(added);
  dec_requests = int'(golden_requests[DecoderStore]);
  if (dec_requests != 0)
    env.error($sformatf("%0d requests to the decoder's golden sram with the decoder disabled",
                        dec_requests));
  indices = {CntFramingErrors, CntRefusedWrites, CntSuspectFrames};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);

  // Reconstruction mode and a run request in the configuration state: the request waits
  // for the decoder's round. The decoder words are random, so its frames are left open.
  env.leave_run();
  env.loose_first.push_back(env.relative(env.now()));
  env.loose_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
  env.uncertain_first.push_back(env.relative(env.now()));
  env.uncertain_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
  window = env.loose_last.size() - 1;
  uncertain_window = env.uncertain_last.size() - 1;
  de_watch = 1'b1;
  env.write_anomaly_mode({2'(ModeReconstruction), 2'(ModeReconstruction)});
  data = {8'h01};
  env.reg_write(RegCtrl, data);
  env.read_status(status);
  $display("dec_enable: STATUS %b after the request, cycle %0d", status, env.now());
  if (status[StatusRun] !== 1'b1) begin
    if (status[StatusPending] !== 1'b1 || status[StatusDecSwept] !== 1'b0 ||
        status[StatusDecEnabled] !== 1'b1)
      env.error($sformatf("STATUS %b before the run state, expected pending and not swept",
                          status));
  end else if (status[StatusDecSwept] !== 1'b1 || status[StatusPending] !== 1'b0) begin
    env.error($sformatf("STATUS %b in the run state, expected swept and not pending", status));
  end
  env.wait_until(env.now() + 3 * ScrubRoundCycles);
  $display("dec_enable: mode written in cycle %0d, run requested %0d, DEC_SWEPT %0d, run %0d",
           de_mode_cycle, de_request_cycle, de_swept_cycle, de_run_cycle);
  if (de_mode_cycle < 0 || de_request_cycle < 0 || de_swept_cycle < 0 || de_run_cycle < 0) begin
    env.error("the decoder enable, the request, DEC_SWEPT or the run state was not seen");
  end else begin
    if (de_run_without_swept != 0) env.error("run state entered without DEC_SWEPT");
    if (de_swept_cycle - de_mode_cycle < DecParamWords)
      env.error($sformatf("DEC_SWEPT %0d cycles after the mode write, a round reads %0d words",
                          de_swept_cycle - de_mode_cycle, DecParamWords));
    if (de_run_cycle - de_mode_cycle < DecParamWords || de_run_cycle < de_swept_cycle)
      env.error($sformatf("run state %0d cycles after the mode write, before the round",
                          de_run_cycle - de_mode_cycle));
    if (de_run_cycle - de_mode_cycle > ScrubRoundCycles)
      env.error($sformatf("run state %0d cycles after the mode write, more than %0d",
                          de_run_cycle - de_mode_cycle, ScrubRoundCycles));
  end
  env.read_status(status);
  if (status[StatusRun] !== 1'b1 || status[StatusDecSwept] !== 1'b1 ||
      status[StatusDecEnabled] !== 1'b1)
    env.error($sformatf("STATUS %b after the round, expected run, enabled and swept", status));
  env.regs.enter_run();
  env.chain.note_run(env.relative(env.now()), 1'b1);

  // Back to distance mode: the decoder's store stops and its counts stand. A read whose
  // request is in the last cycles before the disable may or may not be counted.
  env.wait_cycles(2000);
  env.leave_run();
  env.write_anomaly_mode({2'(ModeDistance), 2'(ModeDistance)});
  if (de_disable_cycle < 0) env.error("the write of distance mode was not seen");
  dec_requests = int'(golden_requests[DecoderStore]);
  env.wait_cycles(ScrubRoundCycles);
  if (int'(golden_requests[DecoderStore]) != dec_requests)
    env.error($sformatf("%0d requests to the decoder's golden sram after the disable",
                        int'(golden_requests[DecoderStore]) - dec_requests));
  env.read_status(status);
  if (status[StatusDecEnabled] !== 1'b0 || status[StatusDecSwept] !== 1'b0)
    env.error($sformatf("STATUS %b with the decoder disabled", status));
  env.read_counters(values);
  $display("dec_enable: decoder store %0d single and %0d double reads, counters %0d and %0d",
           golden_single_reads[DecoderStore], golden_double_reads[DecoderStore],
           values[CntDecGoldenCorrected], values[CntDecGoldenUncorrectable]);
  if (golden_double_reads[DecoderStore] == 0) env.error("no uncorrectable decoder word was read");
  late_single = 0;
  late_double = 0;
  foreach (golden_single_cycles[DecoderStore][i])
    if (golden_single_cycles[DecoderStore][i] + DisableMargin >= de_disable_cycle) late_single++;
  foreach (golden_double_cycles[DecoderStore][i])
    if (golden_double_cycles[DecoderStore][i] + DisableMargin >= de_disable_cycle) late_double++;
  if (late_single + late_double > 0)
    $display("dec_enable: %0d decoder reads within %0d cycles of the disable, counted either way",
             late_single + late_double, DisableMargin);
  if (values[CntDecGoldenCorrected] > int'(golden_single_reads[DecoderStore]) ||
      values[CntDecGoldenCorrected] < int'(golden_single_reads[DecoderStore]) - late_single)
    env.error($sformatf("DEC_GOLDEN_CORRECTED is %0d, %0d reads with a single error",
                        values[CntDecGoldenCorrected], golden_single_reads[DecoderStore]));
  if (values[CntDecGoldenUncorrectable] > int'(golden_double_reads[DecoderStore]) ||
      values[CntDecGoldenUncorrectable] < int'(golden_double_reads[DecoderStore]) - late_double)
    env.error($sformatf("DEC_GOLDEN_UNCORRECTABLE is %0d, %0d reads with a double error",
                        values[CntDecGoldenUncorrectable], golden_double_reads[DecoderStore]));
  env.read_register(RegDecBadAddr, 2, value);
  if (late_double == 0 &&
      value != int'({1'b1, 2'b00, 13'(DecParamSpaceBase + golden_last_double[DecoderStore])}))
    env.error($sformatf("DEC_BAD_ADDR is %h, the last uncorrectable read was of decoder word %0d",
                        value, golden_last_double[DecoderStore]));
  env.read_sticky(flags);
  if (flags[StickyDecGoldenUncorrectable] !== 1'b1 ||
      flags[StickyDecGoldenCorrected] !== (golden_single_reads[DecoderStore] > 0))
    env.error($sformatf("sticky flags %b after the decoder's round", flags));

  env.wait_cycles(200);
  env.loose_last[window] = env.relative(env.now());
  env.uncertain_last[uncertain_window] = env.relative(env.now());
  env.enter_run();
  env.wait_cycles(1000);
  pass_or_fail(4000, 0);
endtask
