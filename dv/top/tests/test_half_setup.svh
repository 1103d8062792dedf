localparam int HalfSetupSlots = 500;

task automatic test_half_setup();
  int indices[$];
  int values[NumCounters];
  logic [15:0] shape;
  logic [7:0] readback[$];
  longint before_first;
  longint before_last;
  longint first;
  longint last;
  int reset_slot;
  int data;
  int training;
  int full_before;
  int half_view_good;
  int half_view_training;
  int early_half;
  int early_full;
  int from_reset;
  int unsigned seen_before;
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;
  shape = 16'(make_format_shape(2, 8, 8, 8, 4, 1'b1));

  // a half-link module running, then a hard reset
  bring_up_shape(64, shape);
  lk_watch = 1'b1;
  lk_run_first.push_back(env.now());
  first = env.slot_number + 1;
  env.wait_until(env.cycle_of(int'(first) + 300, 0) + 40);
  lk_check_run("before the hard reset", first, first + 299, shape, -1, data, training);
  if (data != 300) env.error($sformatf("%0d clean half-link frames before the hard reset", data));
  env.hard_reset(8);
  seen_before = env.suspect_frames_seen;
  lk_restart();
  lk_run_last.push_back(env.now());
  lk_config_first.push_back(env.now());

  // SHAPE back at the full link, frames in the configuration state
  env.wait_cycles(100);
  env.reg_check(RegShape, 2);
  env.write_settings(64);
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(300, 0));

  // the set-up: SHAPE, then a link reset, then the run state once training is over
  before_first = 0;
  before_last  = env.slot_number - 1;
  lk_change(shape, reset_slot);
  env.reg_check(RegShape, 2);
  env.wait_until(env.cycle_of(reset_slot + TrainingSlots + 20, 0));
  lk_enter();
  first = env.slot_number + 1;
  last  = first + HalfSetupSlots - 1;
  env.wait_until(env.cycle_of(int'(last) + 1, 0));
  env.wait_cycles(200);

  // Frames before the write are full-link frames. A half-link receiver sees only bits 15:0
  // of each word, and it must never take one of them for a training frame.
  full_before = 0;
  half_view_good = 0;
  half_view_training = 0;
  for (longint slot = before_first; slot <= before_last; slot++) begin
    logic [63:0] seen;
    if (!lk_words.exists(slot)) begin
      env.error($sformatf("no frame of slot %0d at the port", slot));
      continue;
    end
    if (lk_decode(lk_words[slot]) != LinkFull || lk_format[slot] != TrigFormatReset) begin
      env.error($sformatf("slot %0d after the hard reset: %h is no full-link frame (format %h)",
                          slot, lk_words[slot], lk_format[slot]));
      continue;
    end
    full_before++;
    seen = lk_low_halves(lk_words[slot]);
    if (lk_good({64'd0, seen}, 1'b1)) begin
      half_view_good++;
      if (seen[63:62] == TrigHeaderControl && seen[53:52] != 2'(CtrlIdle)) half_view_training++;
    end
  end
  if (full_before < 250)
    env.error($sformatf("only %0d full-link frames before the SHAPE write", full_before));
  if (half_view_training != 0 || half_view_good * 50 > full_before)
    env.error($sformatf("a half-link receiver decodes %0d of %0d full-link frames, %0d as training frames",
                        half_view_good, full_before, half_view_training));

  // between the write and the link reset each frame takes the format of its cycle 29
  early_half = 0;
  early_full = 0;
  for (longint slot = before_last + 1; slot < reset_slot; slot++) begin
    int width;
    if (!lk_words.exists(slot)) begin
      env.error($sformatf("no frame of slot %0d at the port", slot));
      continue;
    end
    width = lk_decode(lk_words[slot]);
    if (width == LinkUndecodable || (width == LinkHalf) != lk_format[slot].link_half)
      env.error($sformatf("slot %0d during the SHAPE write: %h decodes on the %s link, LINK_HALF %b in cycle 29",
                          slot, lk_words[slot], lk_width_name(width), lk_format[slot].link_half));
    else if (width == LinkHalf) early_half++;
    else early_full++;
  end

  // from the first training frame on, every frame decodes on the half-link receiver
  from_reset = 0;
  for (longint slot = reset_slot; slot <= last; slot++) begin
    if (!lk_words.exists(slot) || lk_decode(lk_words[slot]) != LinkHalf ||
        !lk_upper_zero(lk_words[slot]))
      env.error($sformatf("slot %0d after the link reset does not decode on the half link: %h",
                          slot, lk_words.exists(slot) ? lk_words[slot] : 'x));
    else from_reset++;
  end
  lk_check_run("training", reset_slot, reset_slot + TrainingSlots - 1, shape, reset_slot, data,
               training);
  if (training != TrainingSlots)
    env.error($sformatf("%0d training frames after the link reset", training));
  lk_check_run("run", first, last, shape, -1, data, training);
  if (data != HalfSetupSlots)
    env.error($sformatf("%0d clean data frames in the run after the set-up", data));

  // counters since the hard reset
  env.read_counters(values);
  if (values[CntLinkResets] != 1 || values[CntTrainingFrames] != TrainingSlots)
    env.error($sformatf("LINK_RESETS %0d and TRAINING_FRAMES %0d after one link reset",
                        values[CntLinkResets], values[CntTrainingFrames]));
  indices = {CntLinkResets, CntTrainingFrames, CntFramingErrors, CntSuspectFrames,
             CntRefusedWrites, CntParityHits};
  check_counters_with(indices, CntSuspectFrames, lk_suspect_extra("half_setup", seen_before));
  if (env.trig_rx.mixed_frames != 0 || env.trig_rx.undecodable_frames != 0 ||
      env.full_frames_checked < 250 || env.half_frames_checked < 300 + HalfSetupSlots)
    env.error($sformatf("receiver: %0d mixed, %0d undecodable, %0d full and %0d half frames compared",
                        env.trig_rx.mixed_frames, env.trig_rx.undecodable_frames,
                        env.full_frames_checked, env.half_frames_checked));
  $display("half_setup: %0d full-link frames after the hard reset (%0d pass a half-link CRC check, %0d as training), %0d full and %0d half during the write, %0d half-link frames from the link reset in slot %0d, %0d clean in the run",
           full_before, half_view_good, half_view_training, early_full, early_half, from_reset,
           reset_slot, data);
  pass_or_fail(300 + HalfSetupSlots, 0);
endtask
