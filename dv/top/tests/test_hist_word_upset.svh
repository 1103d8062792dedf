localparam int HwuShift = 14;

// two distinct bits of a word, data bits unless check is set
function automatic void hwu_two_bits(bz_rng rng, input bit check, output int bits[$]);
  int first;
  int second;
  first = check ? HistCountWidth + int'(rng.below(HistCodeWidth - HistCountWidth)) :
      int'(rng.below(HistCountWidth));
  do second = int'(rng.below(HistCountWidth)); while (second == first);
  bits = {first, second};
endfunction

// a word of the frozen bank read twice after one stored bit was inverted, then once more
// after a second one
task automatic hwu_frozen(bz_rng rng, input int word, inout int planned);
  logic [31:0] value;
  int bits[$];
  int bank;
  bank = hu_frozen_bank();
  if (env.chain.hist.frozen().counts[word] == 0)
    env.error($sformatf("frozen word %0d holds no count to upset", word));
  hwu_two_bits(rng, 1'b0, bits);
  env.wait_cycles(1);
  #1ps;
  hist_flip(bank, word, bits[0]);
  for (int i = 0; i < 2; i++) begin
    env.hist_read_word(word, value);
    if (value[HistUncorrectableBit])
      env.error($sformatf("frozen word %0d with one upset bit reads %h", word, value));
  end
  env.wait_cycles(1);
  #1ps;
  hist_flip(bank, word, bits[1]);
  env.hist_read_word(word, value);
  if (!value[HistUncorrectableBit])
    env.error($sformatf("frozen word %0d with two upset bits reads %h", word, value));
  $display("hist_word_upset: frozen word %0d of bank %0d, bit %0d then bit %0d, read as %h", word,
           bank, bits[0], bits[1], value);
  planned += 3;
endtask

// Single and double errors in bank words. Bins take them in the active bank (the next
// update corrects or marks the word) and in the frozen bank (reads only). EXCLUDED takes
// two in the active bank once the marked bin sends frames to it, so that they are then
// counted nowhere, then two in the frozen bank, and one in the active bank while every
// frame is excluded.
task automatic test_hist_word_upset();
  bz_rng rng;
  bz_hist_period period;
  logic [31:0] value;
  int planned;
  int ranked[$];
  int bank;
  int single_bits[2];
  int double_bits[$];
  int excluded_bits[$];
  int slot;
  longint cycle;
  rng = new(seed + 4600);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;

  prepare();
  env.write_settings(64);
  env.hist_write_setup(hist_setup_byte(HistSourceScore, HwuShift, 1'b1));
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(150, 3));

  // active bank: one data bit of the busiest bin, one check bit of the third, two bits of
  // the second, each before the next update of its word, then two bits of EXCLUDED
  hu_busiest(ranked);
  if (ranked.size() < 3) begin
    env.error($sformatf("only %0d bins hold frames at shift %0d", ranked.size(), HwuShift));
    pass_or_fail(0, 0);
  end
  bank = hu_active_bank();
  single_bits[0] = int'(rng.below(HistCountWidth));
  single_bits[1] = HistCountWidth + int'(rng.below(HistCodeWidth - HistCountWidth));
  hwu_two_bits(rng, rng.chance(30), double_bits);
  hwu_two_bits(rng, rng.chance(30), excluded_bits);
  hu_at(hu_next(0), "single errors");
  hist_flip(bank, ranked[0], single_bits[0]);
  hist_flip(bank, ranked[2], single_bits[1]);
  env.wait_cycles(4 * 20 + 2);
  cycle = hu_next(int'(rng.below(3)));
  hu_at(cycle, "double error");
  hu_flip_word(bank, ranked[1], double_bits);
  env.wait_cycles(4 * 60);
  hu_at(hu_next(int'(rng.below(3))), "double error in EXCLUDED");
  hu_flip_word(bank, HistExcluded, excluded_bits);
  $display("hist_word_upset: bank %0d, bin %0d bit %0d, bin %0d bit %0d, bin %0d bits %0d and %0d in phase %0d, EXCLUDED bits %0d and %0d",
           bank, ranked[0], single_bits[0], ranked[2], single_bits[1], ranked[1], double_bits[0],
           double_bits[1], cycle % 4, excluded_bits[0], excluded_bits[1]);
  env.wait_cycles(4 * 150);
  hu_snapshot(3, slot);
  hist_check_swap("snapshot swap after bin upsets");
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;

  // the model must have seen each case: two corrections, two marks, frames excluded for
  // the marked bin and then counted nowhere
  period = env.chain.hist.frozen();
  if (period.flips[ranked[0]] != 0 || period.flips[ranked[2]] != 0)
    env.error("a word with a single error saw no update in its period");
  if (!period.marks[ranked[1]]) env.error($sformatf("bin %0d was not marked", ranked[1]));
  if (!period.marks[HistExcluded]) env.error("EXCLUDED was not marked");
  if (period.exclusions[HistExcludedMarkedBin] == 0)
    env.error($sformatf("no frame of marked bin %0d went to EXCLUDED", ranked[1]));
  if (period.exclusions[HistCountedNowhere] == 0)
    env.error("no frame was counted nowhere after EXCLUDED was marked");
  hu_expect_model(CntHistCorrected, 2, "single errors in active bins");
  hu_expect_model(CntHistUncorrectable, 2, "double errors in an active bin and EXCLUDED");

  // Every frame to EXCLUDED: the error source while the decoder is disabled. The swap of
  // the setting freezes bank 0 with the frames counted since the snapshot, so the frozen
  // bank's upsets go there: a bin and EXCLUDED, one bit then two, read and not counted.
  env.leave_run();
  env.hist_write_setup(hist_setup_byte(HistSourceError, HwuShift, 1'b1));
  hist_check_swap("error source, decoder disabled");
  planned += HistLatchedValues;
  hwu_frozen(rng, ranked[0], planned);
  hwu_frozen(rng, HistExcluded, planned);
  hu_expect_model(CntHistCorrected, 2, "upsets in the frozen bank");
  hu_expect_model(CntHistUncorrectable, 2, "upsets in the frozen bank");

  // one bit of the active EXCLUDED, corrected by the next frame
  env.enter_run();
  env.wait_cycles(4 * 40);
  bank = hu_active_bank();
  single_bits[0] = int'(rng.below(HistCodeWidth));
  hu_at(hu_next(int'(rng.below(3))), "single error in EXCLUDED");
  hist_flip(bank, HistExcluded, single_bits[0]);
  $display("hist_word_upset: bank %0d, EXCLUDED bit %0d", bank, single_bits[0]);
  env.wait_cycles(4 * 40);
  hu_snapshot(0, slot);
  hist_check_swap("snapshot swap after the EXCLUDED upset");
  env.hist_read_word(HistExcluded, value);
  planned += HistLatchedValues + 1;
  if (env.chain.hist.frozen().flips[HistExcluded] != 0)
    env.error("the active EXCLUDED with a single error saw no update");
  hu_expect_model(CntHistCorrected, 3, "single error in the active EXCLUDED");
  hu_finish(planned, 800, 0);
endtask
