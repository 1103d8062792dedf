// strong model: every gain above 256, weights near the rails, so full-scale frames
// saturate the energies, the activations, the energy sum and the latents
function automatic void up_draw_strong(bz_rng rng);
  for (int c = 0; c < NumChannels; c++) begin
    env.params.words[ParamPedestalBase+c] = 16'(rng.chance(50) ? 0 : rng.range(1, 80));
    env.params.words[ParamGainBase+c] = 16'(rng.range(257, 1023));
    env.params.words[ParamZsThresholdBase+c] = 16'(rng.chance(80) ? 0 : rng.range(0, 65535));
  end
  env.params.words[ParamScaleAddr] = 16'(rng.range(100, 255));
  for (int i = 0; i < 72; i++)
  env.params.words[ParamConvWeightBase+i] =
      16'(rng.chance(50) ? rng.range(100, 127) : rng.range(-128, 127));
  for (int f = 0; f < NumFilters; f++)
  env.params.words[ParamConvBiasBase+f] = 16'(rng.range(-32768, 32767));
  for (int i = 0; i < NumLatents * DenseInputs; i++)
  env.params.words[ParamDenseWeightBase+i] = 16'(rng.range(-128, 127));
  for (int k = 0; k < NumLatents; k++) begin
    env.params.words[ParamDenseBiasBase+k] = 16'(rng.range(-32768, 32767));
    env.params.words[ParamMeanBase+k] = 16'(rng.range(-32, 31));
    env.params.words[ParamInvVarBase+k] = 16'(rng.range(0, 255));
  end
endfunction

// every sample at 4095, or a shower with a random number of saturated channels
function automatic bz_slot up_strong_slot(bz_rng rng, input int kind);
  bz_slot slot;
  slot = new();
  slot.frame = 1'b1;
  slot.fault = FaultNone;
  case (kind)
    0: slot.samples = {768{1'b1}};
    1: slot.samples = env.digitizer.shower(1'b1);
    2: begin
      slot.samples = env.digitizer.shower(1'b0);
      for (int c = 0; c < NumChannels; c++) if (rng.chance(30)) slot.samples[12*c+:12] = 12'hFFF;
    end
    default: begin
      for (int c = 0; c < NumChannels; c++) slot.samples[12*c+:12] = 12'(rng.range(0, 4095));
    end
  endcase
  return slot;
endfunction

task automatic test_full_scale();
  bz_rng rng;
  bz_cfg_t cfg;
  logic [7:0] data[$];
  longint scores[$];
  longint thresholds[2];
  int first_slot;
  int slots;
  int accepts;
  int esum_full;
  int latent_rails;
  int anomalies[2];
  int indices[$];
  rng = new(seed + 1600);
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  up_draw_strong(rng);
  cfg = bz_model_params::draw_cfg();
  cfg.act_shift = 5'd12;
  cfg.dense_shift = 5'd7;
  cfg.esum_shift = 4'd6;

  // frames planned first, so the thresholds can split their scores
  first_slot = 4;
  slots = 1500;
  for (int slot = first_slot; slot < first_slot + slots; slot++) begin
    bz_model_frame frame;
    bz_enc_result  result;
    env.forced[slot] = up_strong_slot(rng, int'(rng.below(4)));
    frame = new();
    for (int c = 0; c < NumChannels; c++) frame.x[c] = env.forced[slot].samples[12*c+:12];
    result = bz_encoder_model::encode(env.params, cfg, frame);
    scores.push_back(result.score);
  end
  scores = scores.unique();
  scores.sort();
  thresholds[0] = scores[scores.size()/3];
  thresholds[1] = scores[2*scores.size()/3];
  env.params.words[ParamScoreThrBase+0] = 16'(thresholds[0]);
  env.params.words[ParamScoreThrBase+1] = {8'hAB, 8'(thresholds[0] >> 16)};
  env.params.words[ParamScoreThrBase+2] = 16'(thresholds[1]);
  env.params.words[ParamScoreThrBase+3] = {8'h5C, 8'(thresholds[1] >> 16)};
  $display("full_scale: scores from %0d to %0d, thresholds %0d and %0d", scores[0],
           scores[scores.size()-1], env.params.thr(0), env.params.thr(1));

  prepare();
  data = {8'd64, 8'(cfg.act_shift), 8'(cfg.conv_shift), 8'(cfg.dense_shift), 8'(cfg.esum_shift)};
  env.reg_write(RegLatency, data);
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  up_start();
  accepts = 0;
  for (int slot = first_slot + 70; slot < first_slot + slots; slot++) begin
    if (rng.chance(10)) begin
      env.command(slot, FcAccept, int'(rng.below(4)));
      accepts++;
    end
  end

  // saturation counted in the model, so the frames compared really reach the rails
  esum_full = 0;
  latent_rails = 0;
  anomalies = '{0, 0};
  for (int slot = first_slot; slot < first_slot + slots; slot += 8) begin
    env.wait_until(env.cycle_of(slot + 8, 3) + 1);
    for (int s = slot; s < slot + 8; s++) begin
      bz_enc_result result;
      result = env.chain.history[s].enc;
      if (result.esum == 1023) esum_full++;
      for (int k = 0; k < NumLatents; k++) begin
        if (result.latent[k] == 31 || result.latent[k] == -32) latent_rails++;
      end
      for (int t = 0; t < 2; t++) if (result.anomaly[t]) anomalies[t]++;
    end
  end
  env.wait_until(env.cycle_of(first_slot + slots + 12, 3));
  env.drain(20_000);
  $display(
      "full_scale: %0d frames with the energy sum at 1023, %0d latents on a rail, %0d and %0d anomaly bits",
      esum_full, latent_rails, anomalies[0], anomalies[1]);
  if (esum_full < slots / 4)
    env.error($sformatf("only %0d frames with the energy sum at 1023", esum_full));
  if (latent_rails < slots) env.error($sformatf("only %0d saturated latents", latent_rails));
  if (anomalies[0] == 0 || anomalies[0] == slots || anomalies[1] == 0 || anomalies[1] == slots ||
      anomalies[0] == anomalies[1])
    env.error("anomaly bits do not take both values or do not differ");
  if (up_frames < slots) env.error($sformatf("only %0d frames seen by the checker", up_frames));
  indices = {CntAccepts, CntFramingErrors, CntParityHits, CntSuspectFrames};
  env.check_counters(indices);
  pass_or_fail(slots, accepts);
endtask
