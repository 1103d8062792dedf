localparam int SuperLatencySlots = 2000;
localparam int SuperCraftStep = 4;

// TRIG_PAYLOAD written with 3 in the configuration state, refused and the super cells kept
task automatic sl_refuse_three();
  logic [7:0] data[$];
  data = {8'h03};
  env.reg_write(RegTrigPayload, data);
  if (env.chain.cfg.trig_payload != PayloadSuper)
    env.error($sformatf("TRIG_PAYLOAD %0d in the model after a write of 3",
                        env.chain.cfg.trig_payload));
endtask

task automatic test_super_latency();
  bz_rng rng;
  int indices[$];
  logic [15:0] shapes[2];
  longint first[2];
  longint last[2];
  int reset_slots[2];
  int data[2];
  int training[2];
  int crafted[2];
  int esum_judged;
  int unsaturated;
  int window_data;
  int total;
  rng = new(seed + 8100);
  planned_cycles = 80_000;
  env.ro_rx.ready_percent = 80;

  // the full link at the reset ESUM_SHIFT, then the half link after SHAPE and a link reset
  shapes[0] = BestFullShape;
  shapes[1] = BestHalfShape;
  sp_params(rng);
  sp_bring_up(shapes[0], PayloadSuper, {2'(ModeEither), 2'(ModeDistance)}, int'(EsumShiftReset));
  lk_watch = 1'b1;
  lk_run_first.push_back(env.now());
  lk_traffic();
  sp_start_crafting(rng, SuperCraftStep);
  reset_slots[0] = -1;
  foreach (shapes[i]) begin
    if (i > 0) begin
      lk_change(shapes[i], reset_slots[i]);
      sl_refuse_three();
      lk_enter();
    end
    first[i] = env.slot_number + 1;
    last[i]  = first[i] + SuperLatencySlots - 1;
    env.wait_until(env.cycle_of(int'(last[i]) + 1, 0));
  end
  lk_traffic_on = 1'b0;
  sp_stop_crafting();
  env.wait_cycles(300);
  env.drain(20_000);

  // every slot of each run on time, in its width and clean, crafted fields as specified
  total = 0;
  foreach (shapes[i]) begin
    lk_check_run($sformatf("SHAPE %h", shapes[i]), first[i], last[i], shapes[i], -1, data[i],
                 window_data);
    training[i] = 0;
    if (i > 0) begin
      lk_check_run($sformatf("SHAPE %h training", shapes[i]), reset_slots[i],
                   reset_slots[i] + TrainingSlots - 1, shapes[i], reset_slots[i], window_data,
                   training[i]);
      if (training[i] != TrainingSlots)
        env.error($sformatf("SHAPE %h: %0d training frames after the link reset", shapes[i],
                            training[i]));
    end
    crafted[i] = sp_check_crafted($sformatf("SHAPE %h", shapes[i]), first[i], last[i],
                                  shapes[i][14], PayloadSuper);
    if (data[i] != SuperLatencySlots)
      env.error($sformatf("SHAPE %h: %0d clean data frames in %0d slots", shapes[i], data[i],
                          SuperLatencySlots));
    if (crafted[i] < SuperLatencySlots / SuperCraftStep - 2)
      env.error($sformatf("SHAPE %h: only %0d crafted frames judged", shapes[i], crafted[i]));
    total += int'(last[i] - first[i]) + 1;
    $display("super_latency: SHAPE %h, %0d clean data frames in slots %0d to %0d, %0d training frames from slot %0d, %0d crafted fields as specified",
             shapes[i], data[i], first[i], last[i], training[i], reset_slots[i], crafted[i]);
  end

  // the cells of every full-link frame against its energy sum
  esum_judged = sp_check_esum("super_latency", first[0], last[0], unsaturated);
  if (esum_judged != SuperLatencySlots || unsaturated < SuperLatencySlots / 2)
    env.error($sformatf("%0d full-link frames judged against their energy sum, %0d of them unsaturated",
                        esum_judged, unsaturated));

  // the model saw every frame
  if (env.full_frames_checked < SuperLatencySlots || env.half_frames_checked < SuperLatencySlots)
    env.error($sformatf("%0d full and %0d half frames compared with the model",
                        env.full_frames_checked, env.half_frames_checked));
  if (env.frames_checked + 12 < lk_frames)
    env.error($sformatf("%0d frames at the port, %0d compared with the model", lk_frames,
                        env.frames_checked));
  if (env.trig_rx.mixed_frames != 0 || env.trig_rx.undecodable_frames != 0)
    env.error($sformatf("receiver: %0d mixed and %0d undecodable frames", env.trig_rx.mixed_frames,
                        env.trig_rx.undecodable_frames));
  if (lk_misplaced != 0 || lk_frames < total)
    env.error($sformatf("%0d frames at the port, %0d words misplaced", lk_frames, lk_misplaced));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntLinkResets, CntTrainingFrames,
             CntAccepts, CntDroppedAccepts, CntLostRecords, CntSuspectFrames, CntRefusedWrites,
             CntTmrCorrected};
  check_counters_with(indices, CntSuspectFrames, lk_suspect_extra("super_latency", 0));
  $display("super_latency: %0d frames at the port in cycles 32 to 35 of their slots, %0d compared with the model (%0d full, %0d half), %0d full-link frames add up to their energy sum (%0d unsaturated), crafted kinds %p, %0d accepts, %0d records",
           lk_frames, env.frames_checked, env.full_frames_checked, env.half_frames_checked,
           esum_judged, unsaturated, sp_craft_count, lk_accepts, env.records_checked);
  pass_or_fail(2 * SuperLatencySlots, int'(lk_accepts) / 2);
endtask
