// codeword of a count by the extended Hamming rule: data in 23:0, the Hamming checks above
// it and the overall parity on top
function automatic logic [HistCodeWidth-1:0] hu_codeword(input longint count);
  logic [HistCountWidth-1:0] data;
  logic [HistCodeWidth-HistCountWidth-2:0] hamming;
  data = HistCountWidth'(count);
  for (int j = 0; j < HistCodeWidth - HistCountWidth - 1; j++)
    hamming[j] = ^(data & HistCountWidth'(secded_mask(HistCountWidth, j)));
  return {^{hamming, data}, hamming, data};
endfunction

function automatic logic [HistCodeWidth-1:0] hu_bits(input int bits[$]);
  logic [HistCodeWidth-1:0] mask;
  mask = '0;
  foreach (bits[i]) mask[bits[i]] = 1'b1;
  return mask;
endfunction

// a bank word set to the codeword of a count with some bits inverted, noted in the model
task automatic hu_deposit(input int bank, input int word, input longint count,
                          input logic [HistCodeWidth-1:0] flips);
  `BZ_HIST.bank_q[bank][word] = hu_codeword(count) ^ flips;
  env.chain.hist.deposit(env.relative(env.now()), bank, word, 1'b1, count, flips);
endtask

// stored bits of a bank word inverted in one cycle
task automatic hu_flip_word(input int bank, input int word, input int bits[$]);
  foreach (bits[i]) hist_flip(bank, word, bits[i]);
endtask

// just after the falling edge of a lock-relative cycle, which must not have passed
task automatic hu_at(input longint cycle, input string what);
  env.wait_until(env.lock_cycle + cycle);
  if (env.relative(env.now()) != cycle)
    env.error($sformatf("%s: cycle %0d already passed, now %0d", what, cycle,
                        env.relative(env.now())));
  #1ps;
endtask

// first lock-relative cycle of the phase at least ahead cycles from now
function automatic longint hu_next(input int phase, input int ahead = 4);
  longint cycle;
  cycle = env.relative(env.now()) + ahead;
  while (cycle % 4 != phase) cycle++;
  return cycle;
endfunction

// The bank the model counts in. It lags the block by about nine slots, so a test asks only
// well after the last swap.
function automatic int hu_active_bank();
  return env.chain.hist.state.swaps % HistBanks;
endfunction

function automatic int hu_frozen_bank();
  return (env.chain.hist.state.swaps + 1) % HistBanks;
endfunction

// bins of the model's active period from the most frames to the fewest, marked ones left out
function automatic void hu_busiest(output int ranked[$]);
  bz_hist_period period;
  period = env.chain.hist.state.active();
  ranked = {};
  for (int w = 0; w < HistBins; w++) begin
    if (period.marks[w] || period.counts[w] == 0) continue;
    ranked.push_back(w);
  end
  for (int i = 1; i < ranked.size(); i++) begin
    for (int j = i; j > 0 && period.counts[ranked[j]] > period.counts[ranked[j-1]]; j--) begin
      int moved;
      moved = ranked[j];
      ranked[j] = ranked[j-1];
      ranked[j-1] = moved;
    end
  end
endfunction

// a snapshot command acting two slots on with HIST_SNAPSHOT set, waited for until the
// frames of its bank are counted; returns the swap's slot
task automatic hu_snapshot(input int phase, output int slot);
  slot = env.slot_number + 2;
  env.command(slot, FcSnapshot, phase);
  env.wait_until(env.cycle_of(slot + 12, 3));
endtask

// frames of the slots whose updates fall in [first, last] that the model sends to a word
function automatic int hu_frames_to(input int word, input longint first_update,
                                    input longint last_update, input bz_hist_setup_t setting);
  int frames;
  frames = 0;
  for (longint slot = first_update - 8; slot <= last_update - 8; slot++) begin
    bz_slot_out out;
    int target;
    if (!env.chain.history.exists(slot)) continue;
    out = env.chain.history[slot];
    if (!out.present) continue;
    target = hist_bin(setting.source ? out.enc.err : out.enc.score, setting);
    if (out.suspect || (setting.source && !out.decoder_on)) target = HistExcluded;
    if (target == word) frames++;
  end
  return frames;
endfunction

// flop of the generated target list, with its width checked unless it is negative
function automatic int hu_flop(input string name, input int width = -1);
  int index;
  index = du_flop(name);
  if (index < 0) begin
    env.error($sformatf("%s is not in the design", name));
    return -1;
  end
  if (width >= 0 && upset_flop_width[index] != width) begin
    env.error($sformatf("%s has %0d bits, %0d expected", name, upset_flop_width[index], width));
    return -1;
  end
  return index;
endfunction

task automatic hu_peek(input int index, output logic [63:0] value);
  upset_peek_flop(index, value);
endtask

// the model's histogram counter against the number of events a test planned, so that a
// case which never took place does not pass
function automatic void hu_expect_model(input int index, input int planned, input string what);
  if (env.chain.hist.counter(index) != planned)
    env.error($sformatf("%s: the model counts %0d in counter %0d, the test planned %0d", what,
                        env.chain.hist.counter(index), index, planned));
endfunction

// Counters 22 to 24 and the others a histogram test touches, with TMR_CORRECTED raised by
// the test's own flips, in one read of the counters; then flags 18 to 20 and the number of
// values compared against the plan
task automatic hu_finish(input int planned, input int min_frames, input int tmr_flips);
  int indices[$];
  int extra[NumCounters];
  extra[CntSuspectFrames] = int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames];
  extra[CntTmrCorrected] = tmr_flips;
  indices = {CntTmrCorrected, CntHistCorrected, CntHistUncorrectable, CntHistParityHits,
             CntSuspectFrames, CntFramingErrors, CntRefusedWrites, CntParityHits};
  env.check_counters(indices, extra);
  hist_check_flags();
  $display("%s: %0d histogram values compared (%0d planned), %0d reads kept, %0d discarded, %0d swaps",
           test_name, env.hist_values_compared, planned, env.hist_reads_kept,
           env.hist_reads_discarded, env.chain.hist.state.swaps);
  if (env.hist_values_compared < planned)
    env.error($sformatf("only %0d histogram values compared, %0d planned",
                        env.hist_values_compared, planned));
  pass_or_fail(min_frames, 0);
endtask
