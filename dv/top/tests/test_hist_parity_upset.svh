localparam int HparScoreShift = 14;
localparam int HparErrorShift = 13;
localparam int HparErrorRegister = 3;

int hpar_data[4];
int hpar_parity[4];
int hpar_hits;
int hpar_quiet_flips;
// the bins of the frames a period's upsets met, in the setting of that period
bit hpar_bins[int];

function automatic bit hpar_find_registers();
  bit found;
  found = 1'b1;
  for (int i = 0; i < 4; i++) begin
    string name;
    name = (i == HparErrorRegister) ? "u_hist.u_err_bin_reg" :
        $sformatf("u_hist.g_score_bin[%0d].u_bin_reg", i);
    hpar_data[i] = hu_flop({name, ".data_q"}, HistBinWidth + 1);
    hpar_parity[i] = hu_flop({name, ".parity_q"}, 1);
    found &= hpar_data[i] >= 0 && hpar_parity[i] >= 0;
  end
  return found;
endfunction

function automatic string hpar_name(input int register);
  return (register == HparErrorRegister) ? "u_err_bin_reg" :
      $sformatf("g_score_bin[%0d].u_bin_reg", register);
endfunction

// Cycle of a slot's frame in which a bin register holds its bin: score register i from
// cycle 19 + 4i to 22 + 4i, the error's register in cycles 29 and 30. Cycle c of the frame
// of slot s is lock-relative cycle 4s + 3 + c.
function automatic longint hpar_cycle(input longint slot, input int register);
  if (register == HparErrorRegister) return 4 * slot + 3 + 29;
  return 4 * slot + 3 + 20 + 4 * register;
endfunction

// One bit of bin registers while they hold the bin of the frame of a slot a few slots
// ahead: data bit bits[i] of register registers[i], or its parity bit for a negative bit.
// A register of the source in use that holds a present frame's bin must exclude the frame
// and count once; any other flip counts nothing.
task automatic hpar_upset(input int registers[$], input int bits[$], input bit no_frame,
                          input bz_hist_setup_t setting);
  longint slot;
  bit counted;
  string text;
  slot = env.relative(env.now()) / 4 + 2;
  counted = 1'b0;
  if (no_frame) begin
    bz_slot faulty;
    faulty = new();
    env.digitizer.plan(faulty);
    faulty.fault = FaultNoFrame;
    faulty.fault_word = 0;
    faulty.frame = 1'b0;
    env.forced[int'(slot)] = faulty;
  end
  foreach (registers[i])
    counted |= !no_frame && ((registers[i] == HparErrorRegister) == setting.source);
  if (counted) begin
    env.chain.hist.bin_parity_hit(slot);
    hpar_hits++;
  end else begin
    hpar_quiet_flips += registers.size();
  end
  text = "";
  foreach (registers[i]) begin
    logic [63:0] held;
    int register;
    int expected;
    register = registers[i];
    hu_at(hpar_cycle(slot, register), "bin register upset");

    // the model has stepped the slot by now
    if (i == 0 && !no_frame)
      hpar_bins[hist_bin(setting.source ? env.chain.history[slot].enc.err :
                         env.chain.history[slot].enc.score, setting)] = 1'b1;

    // before the first flip, a register of the source in use holds the frame's bin
    hu_peek(hpar_data[register], held);
    if (i == 0 && !no_frame && ((register == HparErrorRegister) == setting.source)) begin
      expected = hist_bin(setting.source ? env.chain.history[slot].enc.err :
                          env.chain.history[slot].enc.score, setting);
      if (held[HistBinWidth:0] !== (HistBinWidth + 1)'(expected))
        env.error($sformatf("%s holds %h in cycle %0d of slot %0d's frame, bin %0d expected",
                            hpar_name(register), held[HistBinWidth:0],
                            hpar_cycle(slot, register) - 4 * slot - 3, slot, expected));
    end
    if (bits[i] < 0) du_flip(hpar_parity[register], 0);
    else du_flip(hpar_data[register], bits[i]);
    if (bits[i] < 0) text = {text, " ", hpar_name(register), " parity"};
    else text = {text, $sformatf(" %s bit %0d", hpar_name(register), bits[i])};
  end
  if (no_frame) text = {text, ", no frame"};
  if (!env.quiet)
    $display("hist_parity_upset: slot %0d,%s, %0d counted", slot, text, counted);
  env.wait_cycles(4 * 6);
endtask

// a data bit of a bin register or, one time in three, its parity bit (-1)
function automatic int hpar_bit(bz_rng rng);
  if (rng.below(3) == 0) return -1;
  return int'(rng.below(HistBinWidth + 1));
endfunction

// The upsets of one setting, then the swap. The frozen bank is read whole, or as EXCLUDED
// and the bins of the frames that the upsets met.
task automatic hpar_period(bz_rng rng, input bz_hist_setup_t setting, input bit whole,
                           inout int planned);
  int used[$];
  int unused[$];
  int registers[$];
  int bits[$];
  int slot;
  if (setting.source) begin
    used = {HparErrorRegister};
    unused = {0, 1, 2};
  end else begin
    used = {0, 1, 2};
    unused = {HparErrorRegister};
  end

  // each register of the source in use, a data bit and then the parity bit
  foreach (used[i]) begin
    for (int pass = 0; pass < 2; pass++) begin
      registers = {used[i]};
      bits = {(pass == 0) ? int'(rng.below(HistBinWidth + 1)) : -1};
      hpar_upset(registers, bits, 1'b0, setting);
    end
  end

  // two registers holding one frame's bin count once
  if (used.size() > 1) begin
    registers = {used[0], used[$]};
    bits = {hpar_bit(rng), hpar_bit(rng)};
    hpar_upset(registers, bits, 1'b0, setting);
  end

  // the other source's registers, then a slot without a frame
  foreach (unused[i]) begin
    registers = {unused[i]};
    bits = {hpar_bit(rng)};
    hpar_upset(registers, bits, 1'b0, setting);
  end
  foreach (used[i]) begin
    registers = {used[i]};
    bits = {hpar_bit(rng)};
    hpar_upset(registers, bits, 1'b1, setting);
  end

  env.wait_cycles(4 * 20);
  hu_snapshot(1, slot);
  hist_check_swap($sformatf("snapshot swap with HIST_SETUP %h", 8'(setting)));
  planned += HistLatchedValues;
  if (whole) begin
    env.hist_read_kept(2);
    planned += HistBankValues;
  end else begin
    logic [31:0] value;
    hpar_bins[HistExcluded] = 1'b1;
    foreach (hpar_bins[word]) env.hist_read_word(word, value);
    planned += hpar_bins.num();
  end
  hpar_bins.delete();
endtask

// Parity upsets in the bin registers under traffic with the decoder enabled, first with
// the score source and then with the error source.
task automatic test_hist_parity_upset();
  bz_rng rng;
  bz_hist_setup_t setting;
  int planned;
  rng = new(seed + 4800);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;
  hpar_hits = 0;
  hpar_quiet_flips = 0;
  if (!hpar_find_registers()) pass_or_fail(0, 0);

  setting = bz_hist_setup_t'(hist_setup_byte(HistSourceScore, HparScoreShift, 1'b1));
  env.params.draw_decoder(seed * 7 + 6);
  prepare_both();
  env.write_settings(64);
  env.write_anomaly_mode({ModeReconstruction, ModeDistance});
  env.hist_write_setup(8'(setting));
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(100, 3));
  hpar_period(rng, setting, 1'b1, planned);
  if (env.chain.hist.frozen().exclusions[HistExcludedParity] != 7)
    env.error($sformatf("the model excluded %0d frames for parity hits with the score source, 7 planned",
                        env.chain.hist.frozen().exclusions[HistExcludedParity]));

  setting = bz_hist_setup_t'(hist_setup_byte(HistSourceError, HparErrorShift, 1'b1));
  env.leave_run();
  env.hist_write_setup(8'(setting));
  hist_check_swap("error source");
  planned += HistLatchedValues;
  env.enter_run();
  env.wait_cycles(4 * 60);
  hpar_period(rng, setting, 1'b0, planned);
  if (env.chain.hist.frozen().exclusions[HistExcludedParity] != 2)
    env.error($sformatf("the model excluded %0d frames for parity hits with the error source, 2 planned",
                        env.chain.hist.frozen().exclusions[HistExcludedParity]));

  $display("hist_parity_upset: %0d frames hit in a bin register in use, %0d flips in registers holding no frame's bin",
           hpar_hits, hpar_quiet_flips);
  hu_expect_model(CntHistParityHits, hpar_hits, "bin register parity hits");
  hu_finish(planned, 800, 0);
endtask
