`define CS_SHIFT(filter) dut.u_encoder.u_conv.g_filter[filter].u_filter.u_shift

// one copy of one filter's shift setting, the bit index taken modulo the shift width
task automatic cs_flip_shift(input int filter, input int copy, input int bit_index);
  case (filter)
    0: `BZ_FLIP_COPY(`CS_SHIFT(0), copy, bit_index)
    1: `BZ_FLIP_COPY(`CS_SHIFT(1), copy, bit_index)
    2: `BZ_FLIP_COPY(`CS_SHIFT(2), copy, bit_index)
    3: `BZ_FLIP_COPY(`CS_SHIFT(3), copy, bit_index)
    4: `BZ_FLIP_COPY(`CS_SHIFT(4), copy, bit_index)
    5: `BZ_FLIP_COPY(`CS_SHIFT(5), copy, bit_index)
    6: `BZ_FLIP_COPY(`CS_SHIFT(6), copy, bit_index)
    default: `BZ_FLIP_COPY(`CS_SHIFT(7), copy, bit_index)
  endcase
endtask

task automatic test_conv_shift_upset();
  bz_rng rng;
  int flips;
  int tmr_before;
  int tmr_after;
  int indices[$];
  rng = new(seed + 1700);
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  up_start();
  env.wait_cycles(200);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // Every filter and copy in turn, in every phase of the slot, far enough apart that each
  // flip is its own mismatch cycle. No window is opened, so every frame must still match
  // the model exactly and without suspect.
  flips = 0;
  for (int i = 0; i < 96; i++) begin
    env.wait_cycles(37 + int'(rng.below(4)));
    #1ps;
    cs_flip_shift(i % NumFilters, (i / NumFilters) % 3, int'(rng.below(ShiftWidth)));
    flips++;
  end
  env.wait_cycles(400);

  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("TMR_CORRECTED rose by %0d for %0d flips", tmr_after - tmr_before, flips));
  indices = {CntSuspectFrames, CntFramingErrors, CntParityHits};
  env.check_counters(indices);

  // frames keep arriving during the counter reads, so the frame checks come last
  if (up_frames < 900) env.error($sformatf("only %0d frames checked", up_frames));
  if (up_wrong != 0 || up_flagged != 0)
    env.error($sformatf(
              "%0d frames differ and %0d are suspect after voted flips", up_wrong, up_flagged));
  $display("conv_shift_upset: %0d flips, TMR_CORRECTED %0d -> %0d, %0d frames checked, %0d suspect",
           flips, tmr_before, tmr_after, up_frames, up_flagged);
  pass_or_fail(900, 0);
endtask
