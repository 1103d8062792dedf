localparam string McMaskCopies = "u_encoder.u_capture.u_mask.u_dead_mask";
localparam int McPasses = 3;

// accepts on random slots while the copies are flipped, so that records are compared too
bz_rng mc_accept_rng;
bit mc_traffic;
int mc_accepts;

// the three copies of the mask stage's DEAD_MASK, each against the mask written
task automatic mc_expect_copies(input int copies[3], input logic [NumChannels-1:0] mask,
                                input string name);
  logic [63:0] value;
  for (int copy = 0; copy < 3; copy++) begin
    upset_peek_flop(copies[copy], value);
    if (value !== 64'(mask))
      env.error($sformatf("%s: copy %0d of the mask stage's DEAD_MASK holds %h, DEAD_MASK is %h",
                          name, copy, value, mask));
  end
endtask

task automatic test_mask_copy_upset();
  bz_rng rng;
  logic [NumChannels-1:0] mask;
  int copies[3];
  int masked[$];
  int unmasked[$];
  int flips;
  int masked_flips;
  int tmr_before;
  int tmr_after;
  int indices[$];
  bit missing;
  rng = new(seed + 4300);
  mc_accept_rng = new(seed + 4310);
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;
  mask = mask_corners_edges() | mask_clusters();
  for (int c = 0; c < NumChannels; c++) begin
    if (mask[c]) masked.push_back(c);
    else unmasked.push_back(c);
  end

  // the copies from the generated target list
  missing = 1'b0;
  for (int copy = 0; copy < 3; copy++) begin
    copies[copy] = du_flop($sformatf("%s.g_copy[%0d].value_q", McMaskCopies, copy));
    if (copies[copy] < 0) begin
      env.error($sformatf("%s.g_copy[%0d].value_q is not in the design", McMaskCopies, copy));
      missing = 1'b1;
    end else if (upset_flop_width[copies[copy]] != NumChannels) begin
      env.error($sformatf("%s.g_copy[%0d].value_q has %0d bits", McMaskCopies, copy,
                          upset_flop_width[copies[copy]]));
      missing = 1'b1;
    end
  end
  if (missing) pass_or_fail(0, 0);

  mask_bring_up(16'(ShapeReset), {2'(ModeBoth), 2'(ModeEither)}, mask);
  up_start();
  mc_traffic = 1'b1;
  fork
    begin
      int slot;
      slot = env.slot_number + 4;
      while (mc_traffic) begin
        if (mc_accept_rng.chance(20)) begin
          env.command(slot, FcAccept, int'(mc_accept_rng.below(4)));
          mc_accepts++;
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 3, 0));
      end
    end
  join_none
  env.wait_cycles(200);
  mc_expect_copies(copies, mask, "before the flips");
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // Each copy in turn, two bits of masked channels and two of unmasked ones each time, in
  // every phase of the slot and far enough apart that each flip is its own mismatch cycle.
  // No window is opened, so every frame and record must still match the model exactly and
  // without suspect.
  flips = 0;
  masked_flips = 0;
  for (int pass = 0; pass < McPasses; pass++) begin
    for (int copy = 0; copy < 3; copy++) begin
      for (int pick = 0; pick < 4; pick++) begin
        int channel;
        channel = (pick < 2) ? masked[rng.below(masked.size())] :
            unmasked[rng.below(unmasked.size())];
        env.wait_cycles(37 + int'(rng.below(4)));
        while (env.relative(env.now()) % 4 != flips % 4) env.wait_cycles(1);
        #1ps;
        du_flip(copies[copy], channel);
        flips++;
        if (pick < 2) masked_flips++;
      end
    end
  end
  env.wait_cycles(400);
  mc_expect_copies(copies, mask, "after the flips");

  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("TMR_CORRECTED rose by %0d for %0d flips", tmr_after - tmr_before, flips));
  mc_traffic = 1'b0;
  env.wait_cycles(200);
  env.drain(5_000);
  indices = {CntSuspectFrames, CntFramingErrors, CntParityHits, CntDecParityHits, CntAccepts};
  env.check_counters(indices);

  // frames keep arriving during the counter reads, so the frame checks come last
  if (up_frames < 1000) env.error($sformatf("only %0d frames checked", up_frames));
  if (up_wrong != 0 || up_flagged != 0)
    env.error($sformatf(
              "%0d frames differ and %0d are suspect after voted flips", up_wrong, up_flagged));
  $display(
      "mask_copy_upset: %0d flips (%0d in bits of masked channels), TMR_CORRECTED %0d -> %0d, %0d frames checked, %0d suspect, %0d differ, %0d accepts",
      flips, masked_flips, tmr_before, tmr_after, up_frames, up_flagged, up_wrong, mc_accepts);
  pass_or_fail(1000, mc_accepts / 2);
endtask
