localparam int PayloadChangeRuns = 9;
localparam int PayloadChangeSlots = 150;
localparam int PayloadCraftStep = 5;

task automatic test_payload_change();
  bz_rng rng;
  int indices[$];
  logic [15:0] shapes[PayloadChangeRuns];
  int payloads[PayloadChangeRuns];
  longint first[PayloadChangeRuns];
  longint last[PayloadChangeRuns];
  int reset_slots[PayloadChangeRuns];
  int data[PayloadChangeRuns];
  int crafted[PayloadChangeRuns];
  int in_config;
  int window_data;
  int esum_judged;
  int unsaturated;
  int judged;
  int unsaturated_total;
  int lists;
  rng = new(seed + 6200);
  planned_cycles = 130_000;
  env.ro_rx.ready_percent = 80;

  // every change between two payloads on the full link, then the super cells and the list
  // on the half link; ESUM_SHIFT 0, so that small crafted sums show in the energy sum
  shapes = '{BestFullShape, BestFullShape, BestFullShape, BestFullShape, BestFullShape,
             BestFullShape, BestFullShape, BestHalfShape, BestHalfShape};
  payloads = '{PayloadLatents, PayloadBest, PayloadSuper, PayloadLatents, PayloadSuper,
               PayloadBest, PayloadLatents, PayloadSuper, PayloadBest};
  sp_params(rng);
  sp_bring_up(shapes[0], payloads[0], {2'(ModeReconstruction), 2'(ModeEither)}, 0);
  lk_watch = 1'b1;
  lk_run_first.push_back(env.now());
  lk_traffic();
  sp_start_crafting(rng, PayloadCraftStep);
  foreach (shapes[i]) begin
    reset_slots[i] = -1;
    if (i > 0) begin
      lk_leave();
      if (shapes[i] != shapes[i-1]) begin
        env.write_shape(shapes[i]);
        reset_slots[i] = lk_link_reset();
      end
      sp_write_payload(payloads[i]);
      lk_enter();
    end
    first[i] = env.slot_number + 1;
    last[i]  = first[i] + PayloadChangeSlots - 1;
    env.wait_until(env.cycle_of(int'(last[i]) + 1, 0));
  end
  lk_run_last.push_back(env.now());
  lk_traffic_on = 1'b0;
  sp_stop_crafting();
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
  if (in_config < 4 * (PayloadChangeRuns - 1))
    env.error($sformatf("only %0d data frames in flight in the configuration state", in_config));

  // each run clean in its payload, the fields of crafted frames as specified, and the
  // cells of the full link against the energy sum
  esum_judged = 0;
  unsaturated_total = 0;
  foreach (shapes[i]) begin
    lk_check_run($sformatf("run %0d, SHAPE %h, TRIG_PAYLOAD %0d", i, shapes[i], payloads[i]),
                 first[i], last[i], shapes[i], -1, data[i], window_data);
    crafted[i] = 0;
    if (payloads[i] != PayloadLatents)
      crafted[i] = sp_check_crafted($sformatf("run %0d", i), first[i], last[i], shapes[i][14],
                                    payloads[i]);
    if (payloads[i] == PayloadSuper && !shapes[i][14]) begin
      esum_judged += sp_check_esum($sformatf("run %0d", i), first[i], last[i], judged);
      unsaturated_total += judged;
    end
    if (data[i] != PayloadChangeSlots)
      env.error($sformatf("run %0d: %0d clean data frames in %0d slots", i, data[i],
                          PayloadChangeSlots));
    if (payloads[i] != PayloadLatents && crafted[i] < PayloadChangeSlots / PayloadCraftStep - 2)
      env.error($sformatf("run %0d: only %0d crafted fields judged", i, crafted[i]));
    $display("payload_change: run %0d, SHAPE %h, TRIG_PAYLOAD %0d, %0d clean data frames in slots %0d to %0d, link reset at slot %0d, %0d crafted fields as specified",
             i, shapes[i], payloads[i], data[i], first[i], last[i], reset_slots[i], crafted[i]);
  end
  if (esum_judged != 2 * PayloadChangeSlots || unsaturated_total == 0)
    env.error($sformatf("%0d full-link frames of the super cells judged against their energy sum, %0d below 1023",
                        esum_judged, unsaturated_total));

  // the model compared every frame, the receiver decoded the lists of the list runs
  lists = 0;
  foreach (payloads[i]) if (payloads[i] == PayloadBest) lists += PayloadChangeSlots;
  if (env.frames_checked + 12 < lk_frames || env.full_frames_checked < 7 * PayloadChangeSlots ||
      env.half_frames_checked < 2 * PayloadChangeSlots)
    env.error($sformatf("%0d frames at the port, %0d compared (%0d full, %0d half)", lk_frames,
                        env.frames_checked, env.full_frames_checked, env.half_frames_checked));
  if (env.trig_rx.list_errors != 0 || env.trig_rx.best_frames < lists)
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
  check_counters_with(indices, CntSuspectFrames, lk_suspect_extra("payload_change", 0));
  $display("payload_change: %0d frames, %0d data frames suspect in the configuration state, %0d of open format in the model, %0d lists decoded, %0d cell sets added up to their energy sum",
           lk_frames, in_config, env.format_open_frames, env.trig_rx.best_frames, esum_judged);
  pass_or_fail(PayloadChangeRuns * PayloadChangeSlots, int'(lk_accepts) / 2);
endtask
