`define PU_PHASE dut.u_encoder.u_phase

localparam int PuRepeats = 4;

// One copy of the encoder's slot phase is flipped before lock and then in every input phase,
// copy and bit under traffic, far enough apart that each flip is its own mismatch cycle. No
// window is opened, so every frame must match the model at its own cycle and without suspect.
task automatic test_phase_upset();
  bz_rng rng;
  int flips;
  int width;
  int phase;
  int tmr_lock;
  int tmr_after;
  logic [7:0] sticky;
  int indices[$];
  rng = new(seed + 2100);
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;
  width = $bits(`PU_PHASE.g_copy[0].value_q);

  prepare();
  env.write_settings(64);
  env.enter_run();

  // before lock
  flips = 0;
  for (int copy = 0; copy < 3; copy++) begin
    env.wait_cycles(37);
    #1ps;
    `BZ_FLIP_COPY(`PU_PHASE, copy, copy)
    flips++;
  end
  env.wait_cycles(8);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_lock);
  if (tmr_lock != flips)
    env.error($sformatf("TMR_CORRECTED is %0d after %0d flips before lock", tmr_lock, flips));

  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  up_start();
  env.wait_cycles(200);

  // under traffic, every input phase with every copy and bit
  for (int repeat_index = 0; repeat_index < PuRepeats; repeat_index++) begin
    for (int copy = 0; copy < 3; copy++) begin
      for (int bit_index = 0; bit_index < width; bit_index++) begin
        for (phase = 0; phase < 4; phase++) begin
          env.wait_cycles(37 + int'(rng.below(4)));
          while (env.relative(env.now()) % 4 != phase) env.wait_cycles(1);
          #1ps;
          `BZ_FLIP_COPY(`PU_PHASE, copy, bit_index)
          flips++;
        end
      end
    end
  end
  env.wait_cycles(400);

  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  up_read8(RegSticky0, sticky);
  if (tmr_after != flips)
    env.error($sformatf("TMR_CORRECTED is %0d after %0d flips", tmr_after, flips));
  if (sticky[StickyTmr] !== 1'b1) env.error($sformatf("TMR flag clear, STICKY0 %h", sticky));
  indices = {CntSuspectFrames, CntFramingErrors, CntParityHits};
  env.check_counters(indices);

  // frames keep arriving during the counter reads, so the frame checks come last
  if (up_frames < 900) env.error($sformatf("only %0d frames checked", up_frames));
  if (up_wrong != 0 || up_flagged != 0)
    env.error($sformatf(
              "%0d frames differ and %0d are suspect after voted flips", up_wrong, up_flagged));
  $display("phase_upset: %0d flips, TMR_CORRECTED %0d, %0d frames checked, %0d suspect, %0d differ",
           flips, tmr_after, up_frames, up_flagged, up_wrong);
  pass_or_fail(900, 0);
endtask
