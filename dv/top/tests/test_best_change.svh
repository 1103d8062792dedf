localparam int BestChangeRuns = 5;
localparam int BestChangeSlots = 300;

task automatic test_best_change();
  bz_rng rng;
  int indices[$];
  logic [15:0] shapes[BestChangeRuns];
  bit payloads[BestChangeRuns];
  longint first[BestChangeRuns];
  longint last[BestChangeRuns];
  int reset_slots[BestChangeRuns];
  int data[BestChangeRuns];
  int crafted[BestChangeRuns];
  int in_config;
  int window_data;
  rng = new(seed + 6200);
  planned_cycles = 110_000;
  env.ro_rx.ready_percent = 80;

  // latents, list and latents on the full link, then list and latents on the half link
  shapes = '{BestFullShape, BestFullShape, BestFullShape, BestHalfShape, BestHalfShape};
  payloads = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
  bc_low_thresholds(rng);
  bc_bring_up(shapes[0], payloads[0], {2'(ModeReconstruction), 2'(ModeEither)});
  lk_watch = 1'b1;
  lk_run_first.push_back(env.now());
  lk_traffic();
  bc_start_crafting(rng, 5);
  foreach (shapes[i]) begin
    reset_slots[i] = -1;
    if (i > 0) begin
      lk_leave();
      if (shapes[i] != shapes[i-1]) begin
        env.write_shape(shapes[i]);
        reset_slots[i] = lk_link_reset();
      end
      bc_write_payload(payloads[i]);
      lk_enter();
    end
    first[i] = env.slot_number + 1;
    last[i]  = first[i] + BestChangeSlots - 1;
    env.wait_until(env.cycle_of(int'(last[i]) + 1, 0));
  end
  lk_run_last.push_back(env.now());
  lk_traffic_on = 1'b0;
  bc_stop_crafting();
  env.wait_cycles(300);
  env.drain(20_000);

  // every data frame in flight in the configuration state is suspect
  in_config = 0;
  for (longint slot = 0; slot <= lk_last_slot; slot++) begin
    logic [127:0] frame;
    int width;
    if (!lk_words.exists(slot)) continue;
    width = lk_decode(lk_words[slot]);
    if (width == LinkUndecodable) begin
      env.error($sformatf("slot %0d decodes in no single width: %h", slot, lk_words[slot]));
      continue;
    end
    frame = lk_frame(lk_words[slot], width == LinkHalf);
    foreach (lk_config_first[i]) begin
      if (i < lk_config_last.size() && lk_in_flight(slot, lk_config_first[i], lk_config_last[i])
          && ((width == LinkHalf) ? frame[63:62] : frame[127:126]) == TrigHeaderData) begin
        in_config++;
        if (frame[9] !== 1'b1)
          env.error($sformatf("slot %0d in flight in the configuration state is not suspect",
                              slot));
      end
    end
  end
  if (in_config < 4 * (BestChangeRuns - 1))
    env.error($sformatf("only %0d data frames in flight in the configuration state", in_config));

  // each run clean in its payload, the lists of crafted frames as specified
  foreach (shapes[i]) begin
    lk_check_run($sformatf("run %0d, SHAPE %h, TRIG_PAYLOAD %0d", i, shapes[i], payloads[i]),
                 first[i], last[i], shapes[i], -1, data[i], window_data);
    crafted[i] = 0;
    if (payloads[i])
      crafted[i] = bc_check_crafted($sformatf("run %0d", i), first[i], last[i], shapes[i][14]);
    if (data[i] != BestChangeSlots)
      env.error($sformatf("run %0d: %0d clean data frames in %0d slots", i, data[i],
                          BestChangeSlots));
    if (payloads[i] && crafted[i] < BestChangeSlots / 5 - 2)
      env.error($sformatf("run %0d: only %0d crafted lists judged", i, crafted[i]));
    $display("best_change: run %0d, SHAPE %h, TRIG_PAYLOAD %0d, %0d clean data frames in slots %0d to %0d, link reset at slot %0d, %0d crafted lists as specified",
             i, shapes[i], payloads[i], data[i], first[i], last[i], reset_slots[i], crafted[i]);
  end

  // the model compared every frame, the receiver decoded the lists of the list runs
  if (env.frames_checked + 12 < lk_frames || env.full_frames_checked < 3 * BestChangeSlots ||
      env.half_frames_checked < 2 * BestChangeSlots)
    env.error($sformatf("%0d frames at the port, %0d compared (%0d full, %0d half)", lk_frames,
                        env.frames_checked, env.full_frames_checked, env.half_frames_checked));
  if (env.trig_rx.list_errors != 0 || env.trig_rx.best_frames < 2 * BestChangeSlots)
    env.error($sformatf("receiver: %0d lists out of rule in %0d best-choice frames",
                        env.trig_rx.list_errors, env.trig_rx.best_frames));
  if (env.trig_rx.mixed_frames != 0 || env.trig_rx.undecodable_frames != 0)
    env.error($sformatf("receiver: %0d mixed and %0d undecodable frames", env.trig_rx.mixed_frames,
                        env.trig_rx.undecodable_frames));
  if (lk_misplaced != 0)
    env.error($sformatf("%0d words misplaced", lk_misplaced));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntLinkResets, CntTrainingFrames,
             CntAccepts, CntDroppedAccepts, CntLostRecords, CntRefusedWrites, CntTmrCorrected,
             CntSuspectFrames};
  check_counters_with(indices, CntSuspectFrames, lk_suspect_extra("best_change", 0));
  $display("best_change: %0d frames, %0d data frames suspect in the configuration state, %0d of open format in the model, %0d lists decoded",
           lk_frames, in_config, env.format_open_frames, env.trig_rx.best_frames);
  pass_or_fail(BestChangeRuns * BestChangeSlots, int'(lk_accepts) / 2);
endtask
