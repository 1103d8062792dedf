// anomaly outcome of every data frame of a slot range, in the mode it was sent with
function automatic void dec_cover_anomaly(input longint first, input longint last,
                                          input logic [3:0] mode);
  for (longint slot = first; slot <= last; slot++) begin
    bz_enc_result result;
    if (!env.chain.history.exists(slot) || !env.chain.history[slot].present) continue;
    if (env.in_window(env.loose_first, env.loose_last, slot, TriggerLatency - 1)) continue;
    result = env.chain.history[slot].enc;
    for (int t = 0; t < NumThresholds; t++)
      env.coverage.anomaly(mode[2*t+:2], result.distance[t], result.recon[t]);
  end
endfunction

// slots of one mode, sampled for coverage as they pass
task automatic dlat_run(input int slots, input logic [3:0] mode);
  int first;
  first = env.slot_number + 2;
  for (int slot = first; slot < first + slots; slot += 256) begin
    int last;
    last = (slot + 256 < first + slots) ? slot + 255 : first + slots - 1;
    env.wait_until(env.cycle_of(last + 9, 3) + 1);
    dec_cover_anomaly(slot, last, mode);
  end
endtask

// reconstruction, either and both modes over more than 5,000 slots, every frame at 32 cycles
task automatic test_dec_latency();
  bz_model_frame frame;
  bz_enc_result result;
  bz_cfg_t cfg;
  longint errors[$];
  longint scores[$];
  longint thresholds[2];
  int slots;
  int indices[$];
  logic [3:0] modes[3];
  int lengths[3] = '{2000, 1600, 1600};
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.params.draw_decoder(seed * 7 + 6);
  modes[0] = {2'(ModeReconstruction), 2'(ModeReconstruction)};
  modes[1] = {2'(ModeBoth), 2'(ModeEither)};
  modes[2] = {2'(ModeEither), 2'(ModeBoth)};

  // frames planned first, so that both thresholds of each score split them
  slots = 5600;
  cfg = bz_model_params::draw_cfg();
  for (int slot = 0; slot < slots; slot++) begin
    bz_slot planned;
    planned = new();
    env.digitizer.plan(planned);
    env.forced[slot] = planned;
    frame = new();
    for (int c = 0; c < NumChannels; c++) frame.x[c] = planned.samples[12*c+:12];
    result = bz_encoder_model::encode(env.params, cfg, frame);
    errors.push_back(result.err);
    scores.push_back(result.score);
  end
  errors.sort();
  scores.sort();
  thresholds[0] = errors[slots/3];
  thresholds[1] = errors[2*slots/3];
  for (int t = 0; t < NumThresholds; t++) begin
    env.params.dec_words[DecRthrBase+2*t] = 16'(thresholds[t]);
    env.params.dec_words[DecRthrBase+2*t+1] = 16'(thresholds[t] >> 16);
    env.params.words[ParamScoreThrBase+2*t] = 16'(scores[(t+1)*slots/4]);
    env.params.words[ParamScoreThrBase+2*t+1] = 16'(scores[(t+1)*slots/4] >> 16);
  end
  $display("dec_latency: errors %0d to %0d, RTHR %0d and %0d, THR %0d and %0d", errors[0],
           errors[slots-1], env.params.rthr(0), env.params.rthr(1), env.params.thr(0),
           env.params.thr(1));

  bring_up_decoder(64, modes[0]);
  dec_probe_on = 1'b1;
  foreach (modes[m]) begin
    if (m > 0) begin
      env.leave_run();
      env.write_anomaly_mode(modes[m]);
      env.enter_run();
    end
    dlat_run(lengths[m], modes[m]);
  end
  env.wait_cycles(200);

  $display("dec_latency: %0d frames received, %0d slots of the decoder compared, %0d differ",
           env.trig_rx.frames, dec_probe_slots, dec_probe_mismatches);
  if (env.trig_rx.frames < 5000)
    env.error($sformatf("%0d frames received", env.trig_rx.frames));
  if (dec_probe_slots < 5000)
    env.error($sformatf("only %0d slots of the decoder compared", dec_probe_slots));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntDecGoldenCorrected,
             CntDecGoldenUncorrectable, CntSuspectFrames};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  pass_or_fail(5000, 0);
endtask
