// encoder words that saturate the activations of a full-scale frame
function automatic void dfs_draw_encoder(bz_rng rng);
  for (int c = 0; c < NumChannels; c++) begin
    env.params.words[ParamPedestalBase+c] = 16'(rng.range(0, 80));
    env.params.words[ParamGainBase+c] = 16'(rng.range(300, 1023));
    env.params.words[ParamZsThresholdBase+c] = 16'h0000;
  end
  env.params.words[ParamScaleAddr] = 16'(rng.range(100, 255));
  for (int i = 0; i < 72; i++) env.params.words[ParamConvWeightBase+i] = 16'(rng.range(-128, 127));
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

// decoder words at full range: h' and x' run into both clamps
function automatic void dfs_draw_decoder(bz_rng rng);
  for (int i = 0; i < DenseInputs * NumLatents; i++)
  env.params.dec_words[DecWeightBase+i] = 16'(rng.range(-128, 127));
  for (int n = 0; n < DenseInputs; n++)
  env.params.dec_words[DecBiasBase+n] = 16'(rng.range(-32768, 32767));
  for (int i = 0; i < NumFilters * KernelSize * KernelSize; i++)
  env.params.dec_words[DecConvWeightBase+i] = 16'(rng.range(-128, 127));
  env.params.dec_words[DecConvBiasAddr] = 16'(rng.range(-32768, 32767));
endfunction

// the transposed convolution's words all at one value, loaded over i2c
task automatic dfs_load_tconv(input logic [15:0] weight, input logic [15:0] bias);
  logic [15:0] words[$];
  for (int i = 0; i < NumFilters * KernelSize * KernelSize; i++) words.push_back(weight);
  words.push_back(bias);
  env.dec_param_load(DecConvWeightBase, words);
endtask

task automatic dfs_load_rthr(input longint low, input longint high);
  logic [15:0] words[$];
  words = {16'(low), 16'(low >> 16), 16'(high), 16'(high >> 16)};
  env.dec_param_load(DecRthrBase, words);
endtask

// slots of one kind of frame, forced from the next slot on
task automatic dfs_frames(bz_rng rng, input int kind, input int count, output int first);
  first = env.slot_number + 8;
  for (int slot = first; slot < first + count; slot++) begin
    bz_slot forced;
    forced = new();
    forced.frame = 1'b1;
    forced.fault = FaultNone;
    case (kind)
      0: forced.samples = {768{1'b1}};
      1: forced.samples = '0;
      2: forced.samples = env.digitizer.shower(1'b1);
      default: begin
        for (int c = 0; c < NumChannels; c++) forced.samples[12*c+:12] = 12'(rng.range(0, 4095));
      end
    endcase
    env.forced[slot] = forced;
  end
  env.wait_until(env.cycle_of(first + count + 9, 3) + 1);
endtask

// slots of a range whose probed err is the largest, and whose frame met its model
function automatic int dfs_count_err_max(input int first, input int count);
  int found;
  found = 0;
  for (int slot = first; slot < first + count; slot++) begin
    if (!dec_probe_err.exists(slot)) continue;
    if (dec_probe_err[slot] == ErrMax && env.chain.history[slot].enc.err == ErrMax) found++;
  end
  return found;
endfunction

task automatic test_dec_full_scale();
  bz_rng rng;
  bz_cfg_t cfg;
  logic [7:0] data[$];
  int first;
  int count;
  int hidden_zero;
  int hidden_max;
  int recon_zero;
  int recon_max;
  int found;
  int indices[$];
  rng = new(seed + 2200);
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  dfs_draw_encoder(rng);
  dfs_draw_decoder(rng);
  cfg = bz_model_params::draw_cfg();
  cfg.act_shift = 5'd10;
  cfg.dense_shift = 5'd7;

  // RTHR at the middle of the error range for the mixed frames
  env.params.dec_words[DecRthrBase+0] = 16'h0000;
  env.params.dec_words[DecRthrBase+1] = 16'h0010;
  env.params.dec_words[DecRthrBase+2] = 16'h0000;
  env.params.dec_words[DecRthrBase+3] = 16'h0020;
  prepare_both();
  data = {8'd64, 8'(cfg.act_shift), 8'(cfg.conv_shift), 8'(cfg.dense_shift), 8'(cfg.esum_shift)};
  env.reg_write(RegLatency, data);
  env.write_dec_shifts(5'd4, 5'd6);
  env.write_anomaly_mode({2'(ModeReconstruction), 2'(ModeReconstruction)});
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  dec_probe_on = 1'b1;

  // mixed frames at full range: every clamp reached, every slot equal to the model
  dfs_frames(rng, 3, 300, first);
  dfs_frames(rng, 2, 300, count);
  dfs_frames(rng, 0, 100, count);
  hidden_zero = 0;
  hidden_max = 0;
  recon_zero = 0;
  recon_max = 0;
  for (int slot = first; slot < first + 700; slot++) begin
    if (!dec_probe_grid.exists(slot) || !dec_probe_hidden.exists(slot)) continue;
    for (int n = 0; n < DenseInputs; n++) begin
      hidden_zero += dec_probe_hidden[slot][DecHiddenWidth*n+:DecHiddenWidth] == 0;
      hidden_max += dec_probe_hidden[slot][DecHiddenWidth*n+:DecHiddenWidth] == 255;
    end
    for (int c = 0; c < NumChannels; c++) begin
      recon_zero += dec_probe_grid[slot][ActWidth*c+:ActWidth] == 0;
      recon_max += dec_probe_grid[slot][ActWidth*c+:ActWidth] == 255;
    end
  end
  $display("dec_full_scale: h' at 0 %0d and at 255 %0d times, x' at 0 %0d and at 255 %0d times",
           hidden_zero, hidden_max, recon_zero, recon_max);
  if (hidden_zero == 0 || hidden_max == 0 || recon_zero == 0 || recon_max == 0)
    env.error("the mixed frames do not reach every clamp of h' and x'");

  // every x' at 0 against activations at 255: the largest err, RTHR[0] one below it and
  // RTHR[1] equal to it
  env.leave_run();
  dfs_load_tconv(16'hFF80, 16'h8000);
  dfs_load_rthr(ErrMax - 1, ErrMax);
  env.enter_run();
  dfs_frames(rng, 0, 100, first);
  found = dfs_count_err_max(first, 100);
  $display("dec_full_scale: %0d full-scale frames with err %0d against x' at 0", found, ErrMax);
  if (found < 90) env.error($sformatf("only %0d of 100 frames at the largest err", found));
  for (int slot = first; slot < first + 100; slot++) begin
    if (env.chain.history[slot].enc.recon != 2'b01)
      env.error($sformatf("slot %0d: reconstruction bits %b in the model, 01 expected", slot,
                          env.chain.history[slot].enc.recon));
  end

  // every x' at 255 against activations at 0, with the conv shift at 0
  env.leave_run();
  dfs_load_tconv(16'h007F, 16'h7FFF);
  env.write_dec_shifts(5'd4, 5'd0);
  env.enter_run();
  dfs_frames(rng, 1, 100, first);
  found = dfs_count_err_max(first, 100);
  $display("dec_full_scale: %0d empty frames with err %0d against x' at 255", found, ErrMax);
  if (found < 90) env.error($sformatf("only %0d of 100 frames at the largest err", found));

  env.wait_cycles(100);
  $display("dec_full_scale: %0d decoder slots compared, %0d differ", dec_probe_slots,
           dec_probe_mismatches);
  if (dec_probe_slots < 850)
    env.error($sformatf("only %0d slots of the decoder compared", dec_probe_slots));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntSuspectFrames};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  pass_or_fail(900, 0);
endtask
