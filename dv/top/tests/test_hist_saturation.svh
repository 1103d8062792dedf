localparam int HsatShift = 14;

// the codeword rule of the bench against the encoder instance in tb_top
task automatic hsat_check_codewords(bz_rng rng);
  longint values[$];
  values = {0, 1, HistCountMax, HistCountMax - 1, 24'h555555, 24'hAAAAAA};
  for (int i = 0; i < 8; i++) values.push_back(longint'(rng.next()) & HistCountMax);
  foreach (values[i]) begin
    hist_data = HistCountWidth'(values[i]);
    #1ps;
    if (hist_code !== hu_codeword(values[i]))
      env.error($sformatf("count %0d: codeword %h by the extended Hamming rule, %h from bz_secded_enc",
                          values[i], hu_codeword(values[i]), hist_code));
  end
endtask

// the frozen bank whole or only the saturated words, which must read 16,777,215
task automatic hsat_read(input int words[$], input bit whole, inout int planned);
  logic [31:0] value;
  hist_check_swap("saturation swap");
  planned += HistLatchedValues;
  if (whole) begin
    env.hist_read_kept(2);
    planned += HistBankValues;
  end
  foreach (words[i]) begin
    env.hist_read_word(words[i], value);
    if (value !== 32'(HistCountMax))
      env.error($sformatf("word %0d reads %h after its count passed the limit", words[i], value));
    planned++;
  end
endtask

// A bin and EXCLUDED brought close to the limit by a deposit in the active bank, then
// counted past it by traffic. A second bin is deposited at the limit with one data bit
// inverted, so its next update corrects it and the count stays at the limit.
task automatic test_hist_saturation();
  bz_rng rng;
  bz_hist_setup_t setting;
  int planned;
  int ranked[$];
  int bank;
  int flipped;
  int slot;
  int frames;
  int flips[$];
  int words[$];
  longint deposit_cycle;
  rng = new(seed + 4500);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;
  hsat_check_codewords(rng);

  // score bins at a shift that spreads them
  setting = bz_hist_setup_t'(hist_setup_byte(HistSourceScore, HsatShift, 1'b1));
  prepare();
  env.write_settings(64);
  env.hist_write_setup(8'(setting));
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(150, 3));

  // the busiest bin two frames short of the limit, the next one at the limit with a flip
  hu_busiest(ranked);
  if (ranked.size() < 2) begin
    env.error($sformatf("only %0d bins hold frames at shift %0d", ranked.size(), HsatShift));
    pass_or_fail(0, 0);
  end
  bank = hu_active_bank();
  flipped = int'(rng.below(HistCountWidth));
  deposit_cycle = hu_next(0);
  hu_at(deposit_cycle, "deposit");
  hu_deposit(bank, ranked[0], HistCountMax - 2, '0);
  flips = {flipped};
  hu_deposit(bank, ranked[1], HistCountMax, hu_bits(flips));
  env.wait_cycles(4 * 250);
  hu_snapshot(1, slot);
  frames = hu_frames_to(ranked[0], deposit_cycle / 4, slot, setting);
  $display("hist_saturation: bin %0d at %0d less 2 in bank %0d, %0d frames to it after the deposit; bin %0d at the limit with data bit %0d inverted",
           ranked[0], HistCountMax, bank, frames, ranked[1], flipped);
  if (frames < 3)
    env.error($sformatf("bin %0d took only %0d frames after the deposit", ranked[0], frames));
  if (hu_frames_to(ranked[1], deposit_cycle / 4, slot, setting) == 0)
    env.error($sformatf("bin %0d took no frame after the deposit", ranked[1]));
  words = {ranked[0], ranked[1]};
  hsat_read(words, 1'b1, planned);
  hu_expect_model(CntHistCorrected, 1, "corrected word at the limit");

  // every frame in EXCLUDED: the error source while the decoder is disabled, and a host
  // swap so that EXCLUDED counts in the other bank than the bin did
  setting = bz_hist_setup_t'(hist_setup_byte(HistSourceError, HsatShift, 1'b1));
  env.leave_run();
  env.hist_write_setup(8'(setting));
  hist_check_swap("error source, decoder disabled");
  env.hist_swap();
  env.wait_cycles(4 * 12);
  hist_check_swap("host swap");
  planned += 2 * HistLatchedValues;
  env.enter_run();
  env.wait_cycles(4 * 40);
  bank = hu_active_bank();
  deposit_cycle = hu_next(0);
  hu_at(deposit_cycle, "deposit");
  hu_deposit(bank, HistExcluded, HistCountMax - 3, '0);
  env.wait_cycles(4 * 60);
  hu_snapshot(2, slot);
  frames = hu_frames_to(HistExcluded, deposit_cycle / 4, slot, setting);
  $display("hist_saturation: EXCLUDED at %0d less 3 in bank %0d, %0d frames to it after the deposit",
           HistCountMax, bank, frames);
  if (frames < 4) env.error($sformatf("EXCLUDED took only %0d frames after the deposit", frames));
  words = {HistExcluded};
  hsat_read(words, 1'b0, planned);
  hu_expect_model(CntHistCorrected, 1, "EXCLUDED at the limit");
  hu_expect_model(CntHistUncorrectable, 0, "saturation");
  hu_finish(planned, 800, 0);
endtask
