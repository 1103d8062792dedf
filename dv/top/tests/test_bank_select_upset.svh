// one copy of the triplicated word select in a capture, convolution, dense and scorer bank
localparam int BsBanks = 4;
localparam int BsBankBase[BsBanks] = '{
    ParamPedestalBase,
    ParamConvWeightBase + 4 * KernelSize * KernelSize,
    ParamDenseWeightBase + 7 * DenseInputs,
    ParamScoreThrBase
};
localparam int BsBankWords[BsBanks] = '{64, 9, 128, 1};
localparam string BsBankName[BsBanks] = '{"pedestal", "conv filter 4", "dense latent 7",
                                          "threshold 0 low"};

task automatic bs_flip(input int bank, input int copy, input int bit_index);
  case (bank)
    0: `BZ_FLIP_COPY(`UP_PED_BANK.u_select, copy, bit_index)
    1: `BZ_FLIP_COPY(`UP_CONV_BANK(4).u_select, copy, bit_index)
    2: `BZ_FLIP_COPY(`UP_DENSE_BANK(7).u_select, copy, bit_index)
    default: `BZ_FLIP_COPY(`UP_THR_BANK(0, u_low_bank).u_select, copy, bit_index)
  endcase
endtask

function automatic int bs_width(input int bank);
  case (bank)
    0: return $bits(`UP_PED_BANK.u_select.g_copy[0].value_q);
    1: return $bits(`UP_CONV_BANK(4).u_select.g_copy[0].value_q);
    2: return $bits(`UP_DENSE_BANK(7).u_select.g_copy[0].value_q);
    default: return $bits(`UP_THR_BANK(0, u_low_bank).u_select.g_copy[0].value_q);
  endcase
endfunction

function automatic bit bs_in_bank(input int bank, input bz_param_wr_t write);
  return write.valid === 1'b1 && int'(write.addr) >= BsBankBase[bank] &&
      int'(write.addr) < BsBankBase[bank] + BsBankWords[bank];
endfunction

// Each bit of the select is flipped once while the copies hold a write to the bank and once
// while they hold none, in a different copy each time. Every flip is outvoted, so the words
// stay those of the model, every frame stays exact and each flip is one TMR_CORRECTED cycle.
task automatic test_bank_select_upset();
  bz_rng rng;
  int flips;
  int bank_flips;
  int tmr_before;
  int tmr_after;
  int width;
  int offset;
  bit found;
  bz_param_wr_t previous;
  logic [7:0] sticky;
  int indices[$];
  rng = new(seed + 2000);
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  up_start();
  env.wait_cycles(200);
  sw_expect_banks_clean("before the flips");
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  flips = 0;
  for (int bank = 0; bank < BsBanks; bank++) begin
    width = bs_width(bank);
    bank_flips = 0;

    // the bank writes a word in the cycle after its broadcast, from the voted select
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      offset = (2 * bit_index) % BsBankWords[bank];
      sw_wait_write(BsBankBase[bank] + offset, '0, 1'b0, 2 * ScrubRoundCycles, found);
      if (!found) env.error($sformatf("%s: no write of word %0d seen", BsBankName[bank], offset));
      env.wait_cycles(1);
      #1ps;
      bs_flip(bank, (flips + bank) % 3, bit_index);
      flips++;
      bank_flips++;
    end

    // cycles in which the copies hold no write to the bank
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      env.wait_cycles(5 + int'(rng.below(40)));
      previous = `UP_PARAM_WR;
      env.wait_cycles(1);
      while (bs_in_bank(bank, previous)) begin
        previous = `UP_PARAM_WR;
        env.wait_cycles(1);
      end
      #1ps;
      bs_flip(bank, (flips + bank) % 3, bit_index);
      flips++;
      bank_flips++;
    end

    env.wait_cycles(2 * TriggerLatency);
    sw_expect_banks_clean(BsBankName[bank]);
    up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
    up_read8(RegSticky0, sticky);
    $display("bank_select_upset: %s select of %0d bits, %0d flips, TMR_CORRECTED %0d -> %0d",
             BsBankName[bank], width, bank_flips, tmr_before, tmr_after);
    if (tmr_after - tmr_before != bank_flips)
      env.error($sformatf("%s: TMR_CORRECTED rose by %0d for %0d flips", BsBankName[bank],
                          tmr_after - tmr_before, bank_flips));
    if (sticky[StickyTmr] !== 1'b1)
      env.error($sformatf("%s: TMR flag clear, STICKY0 %h", BsBankName[bank], sticky));
    up_clear_sticky0(8'h1 << StickyTmr);
    up_read8(RegSticky0, sticky);
    if (sticky[StickyTmr] !== 1'b0)
      env.error($sformatf("%s: TMR flag not cleared, STICKY0 %h", BsBankName[bank], sticky));
    tmr_before = tmr_after;
  end

  // a further round of sweep writes through the repaired copies
  env.wait_cycles(ScrubRoundCycles);
  sw_expect_banks_clean("after a round");

  indices = {CntSuspectFrames, CntFramingErrors, CntParityHits};
  env.check_counters(indices);

  // frames keep arriving during the counter reads, so the frame checks come last
  if (up_frames < 2000) env.error($sformatf("only %0d frames checked", up_frames));
  if (up_wrong != 0 || up_flagged != 0)
    env.error($sformatf(
              "%0d frames differ and %0d are suspect after voted flips", up_wrong, up_flagged));
  $display("bank_select_upset: %0d flips, %0d frames checked, %0d suspect, %0d differ", flips,
           up_frames, up_flagged, up_wrong);
  pass_or_fail(2000, 0);
endtask
