localparam int LinkChangeRuns = 5;
localparam int LinkChangeSlots = 700;

task automatic test_link_change();
  int indices[$];
  logic [15:0] shapes[LinkChangeRuns];
  longint first[LinkChangeRuns];
  longint last[LinkChangeRuns];
  int reset_slots[LinkChangeRuns];
  int data[LinkChangeRuns];
  int training[LinkChangeRuns];
  int across[$];
  int widths[3];
  int in_config;
  int wrong_width;
  int undecoded;
  int missing;
  int half_runs;
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 80;

  // full link, then half and full in turn, each change with a new latent width
  shapes[0] = 16'(ShapeReset);
  shapes[1] = 16'(make_format_shape(2, 8, 6, 8, 5, 1'b1));
  shapes[2] = 16'(make_format_shape(2, 8, 16, 8, 4, 1'b0));
  shapes[3] = 16'(make_format_shape(2, 8, 16, 8, 2, 1'b1));
  shapes[4] = 16'(ShapeReset);
  bring_up_shape(64, shapes[0], {2'(ModeEither), 2'(ModeReconstruction)});
  lk_watch = 1'b1;
  dec_probe_on = 1'b1;
  lk_run_first.push_back(env.now());
  lk_traffic();
  reset_slots[0] = -1;
  foreach (shapes[i]) begin
    if (i > 0) begin
      lk_change(shapes[i], reset_slots[i]);
      lk_enter();
    end
    first[i] = env.slot_number + 1;
    last[i]  = first[i] + LinkChangeSlots - 1;
    env.wait_until(env.cycle_of(int'(last[i]) + 1, 0));
  end
  lk_run_last.push_back(env.now());
  lk_traffic_on = 1'b0;
  env.wait_cycles(300);
  env.drain(20_000);

  // Every slot's frame at the port decodes wholly in one width, the width that the
  // register held in cycle 29 of the slot, and a data frame in flight during the
  // configuration state is suspect.
  widths = '{0, 0, 0};
  in_config = 0;
  wrong_width = 0;
  undecoded = 0;
  missing = 0;
  for (longint slot = 0; slot <= lk_last_slot - 2; slot++) begin
    int width;
    bit half;
    logic [127:0] frame;
    if (!lk_words.exists(slot) || !lk_format.exists(slot)) begin
      missing++;
      env.error($sformatf("slot %0d: no frame or no format seen", slot));
      continue;
    end
    width = lk_decode(lk_words[slot]);
    widths[width]++;
    half = lk_format[slot].link_half;
    if (width == LinkUndecodable) begin
      undecoded++;
      env.error($sformatf("slot %0d decodes in no single width: %h", slot, lk_words[slot]));
      continue;
    end
    if ((width == LinkHalf) != half) begin
      wrong_width++;
      env.error($sformatf("slot %0d is a %s-link frame, SHAPE held LINK_HALF %b in cycle 29", slot,
                          lk_width_name(width), half));
      continue;
    end
    frame = lk_frame(lk_words[slot], half);
    foreach (lk_config_first[i]) begin
      if (i < lk_config_last.size() &&
          lk_in_flight(slot, lk_config_first[i], lk_config_last[i]) &&
          (half ? frame[63:62] : frame[127:126]) == TrigHeaderData) begin
        in_config++;
        if (frame[9] !== 1'b1)
          env.error($sformatf("slot %0d in flight in the configuration state is not suspect",
                              slot));
      end
    end
  end

  // every slot in flight while the register's format changed is suspect
  foreach (lk_changes[i]) begin
    longint change;
    int count;
    change = env.lock_cycle + lk_changes[i];
    count = 0;
    for (longint slot = (lk_changes[i] - 33) / 4; slot <= lk_changes[i] / 4; slot++) begin
      logic [127:0] frame;
      bit half;
      if (slot < 0 || !lk_words.exists(slot) || !lk_in_flight(slot, change, change)) continue;
      if (lk_decode(lk_words[slot]) == LinkUndecodable) continue;
      half = lk_decode(lk_words[slot]) == LinkHalf;
      frame = lk_frame(lk_words[slot], half);
      if ((half ? frame[63:62] : frame[127:126]) != TrigHeaderData) continue;
      count++;
      if (frame[9] !== 1'b1)
        env.error($sformatf("slot %0d in flight across the format change in cycle %0d is not suspect",
                            slot, lk_changes[i]));
    end
    across.push_back(count);
  end
  if (lk_changes.size() != LinkChangeRuns - 1)
    env.error($sformatf("%0d format changes of the register seen, %0d written", lk_changes.size(),
                        LinkChangeRuns - 1));
  foreach (across[i]) begin
    if (across[i] < 4)
      env.error($sformatf("only %0d data frames in flight across change %0d", across[i], i));
  end

  // the training after each change and the run after it, in the new format and clean
  half_runs = 0;
  foreach (shapes[i]) begin
    int window_data;
    lk_check_run($sformatf("run %0d, SHAPE %h", i, shapes[i]), first[i], last[i], shapes[i], -1,
                 data[i], window_data);
    training[i] = 0;
    if (i > 0)
      lk_check_run($sformatf("training %0d, SHAPE %h", i, shapes[i]), reset_slots[i],
                   reset_slots[i] + TrainingSlots - 1, shapes[i], reset_slots[i], window_data,
                   training[i]);
    if (data[i] != LinkChangeSlots || (i > 0 && training[i] != TrainingSlots))
      env.error($sformatf("run %0d: %0d clean data frames and %0d training frames", i, data[i],
                          training[i]));
    if (shapes[i][14]) half_runs++;
    $display("link_change: run %0d, SHAPE %h, %0d training frames from slot %0d, %0d clean data frames in slots %0d to %0d",
             i, shapes[i], training[i], reset_slots[i], data[i], first[i], last[i]);
  end

  // the model compared every frame in the width the receiver decoded
  if (env.trig_rx.mixed_frames != 0 || env.trig_rx.undecodable_frames != 0)
    env.error($sformatf("receiver: %0d mixed and %0d undecodable frames", env.trig_rx.mixed_frames,
                        env.trig_rx.undecodable_frames));
  if (env.frames_checked + 12 < lk_frames || env.full_frames_checked < 3 * LinkChangeSlots ||
      env.half_frames_checked < 2 * LinkChangeSlots)
    env.error($sformatf("%0d frames at the port, %0d compared (%0d full, %0d half)", lk_frames,
                        env.frames_checked, env.full_frames_checked, env.half_frames_checked));
  if (lk_misplaced != 0 || missing != 0 || half_runs != 2)
    env.error($sformatf("%0d words misplaced, %0d slots missing", lk_misplaced, missing));
  if (dec_probe_mismatches != 0)
    env.error($sformatf("%0d decoder slots differ from the model", dec_probe_mismatches));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntLinkResets, CntTrainingFrames,
             CntAccepts, CntDroppedAccepts, CntLostRecords, CntRefusedWrites, CntTmrCorrected,
             CntSuspectFrames};
  check_counters_with(indices, CntSuspectFrames, lk_suspect_extra("link_change", 0));
  $display("link_change: %0d frames, %0d full and %0d half, %0d undecodable, %0d in the wrong width, %0d data frames suspect in the configuration state, %0d format changes with %p data frames across them, %0d open in the model",
           lk_frames, widths[LinkFull], widths[LinkHalf], undecoded, wrong_width, in_config,
           lk_changes.size(), across, env.format_open_frames);
  pass_or_fail(LinkChangeRuns * LinkChangeSlots, int'(lk_accepts) / 2);
endtask
