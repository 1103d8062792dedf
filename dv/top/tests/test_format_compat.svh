// SHAPE values that the previous register map accepted: the reset value, the campaign's shape
// and the legal values of the earlier refusal test. The case sets' values follow from their
// settings files.
localparam int FcOldShapes = 7;
localparam logic [15:0] FcOldShape[FcOldShapes] = '{
    16'h07FF, 16'h0371, 16'h0000, 16'h07F1, 16'h0288, 16'h000F, 16'h05A1
};

int unsigned fc_shapes;

// a bring-up of its own after a hard reset, SHAPE read at its reset value first
task automatic fc_bring_up(input logic [15:0] shape, input logic [3:0] mode,
                           input bit vectors, input bz_cfg_t cfg);
  bz_shape_t fields;
  fields = bz_shape_t'(shape[ShapeWidth-1:0]);
  if (shape[15:11] != 0) env.error($sformatf("SHAPE %h was not a value of the earlier map", shape));
  if (env.lock_cycle >= 0) begin
    env.wait_cycles(64);
    env.hard_reset(4);
  end
  if (!vectors) begin
    env.params.draw(seed * 7 + 5 + 16 * fc_shapes);
    env.params.draw_decoder(seed * 7 + 6 + 16 * fc_shapes);
    env.params.zero_unread(fields);
  end
  prepare_both();
  sr_expect(RegShape, 2, 16'h07FF, "SHAPE after a hard reset");
  if (vectors) env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
  else env.write_settings(64);
  env.write_shape(shape);
  env.write_anomaly_mode(mode);
  sr_expect(RegShape, 2, int'(shape), $sformatf("SHAPE %h read back", shape));
  if (env.chain.cfg.shape != fields || shape_format(env.chain.cfg.shape) != TrigFormatReset)
    env.error($sformatf("SHAPE %h did not reach the chain model in the reset format", shape));
  env.enter_run();
  env.start_frames(env.now() + 40);
  env.wait_until(env.now() + 44);
  fc_shapes++;
endtask

// every frame of a run on the full link and equal to the model, which the environment
// compares as they arrive
task automatic fc_expect_full(input logic [15:0] shape, input int frames_before,
                              input int half_before, input int min_frames);
  int indices[$];
  indices = {CntFramingErrors, CntSuspectFrames, CntParityHits, CntDecParityHits,
             CntGoldenCorrected, CntGoldenUncorrectable, CntRefusedWrites};
  env.check_counters(indices);
  if (int'(env.full_frames_checked) - frames_before < min_frames)
    env.error($sformatf("SHAPE %h: %0d full-link frames compared, %0d needed", shape,
                        int'(env.full_frames_checked) - frames_before, min_frames));
  if (int'(env.trig_rx.half_frames) != half_before)
    env.error($sformatf("SHAPE %h: %0d half-link frames received", shape,
                        int'(env.trig_rx.half_frames) - half_before));
endtask

task automatic test_format_compat();
  string names[4] = '{"s1f2k16", "s1f1", "s2f4k8", "k1"};
  logic [3:0] modes[4] = '{4'h0, {2'(ModeEither), 2'(ModeBoth)}, 4'h0, {2'(ModeBoth), 2'(ModeDistance)}};
  string dir;
  int frames_before;
  int half_before;
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  dir = cases_dir();
  fc_shapes = 0;
  sr_refused = 0;

  // random traffic in each earlier value, compared with the model in the reset format
  foreach (FcOldShape[i]) begin
    frames_before = int'(env.full_frames_checked);
    half_before = int'(env.trig_rx.half_frames);
    fc_bring_up(FcOldShape[i], modes[i%4], 1'b0, bz_model_params::default_cfg());
    env.wait_cycles(4 * 400);
    fc_expect_full(FcOldShape[i], frames_before, half_before, 350);
  end

  // the NumPy sets, whose expectations predate the latent width
  foreach (names[set]) begin
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    bz_dec_expect dec_cases[$];
    bz_cfg_t cfg;
    int frame_count;
    string name;
    name = names[set];
    env.wait_cycles(64);
    env.hard_reset(4);
    if (!env.params.load_hex({dir, "/params_", name, ".hex"}) ||
        !env.params.load_dec_hex({dir, "/dec_params_", name, ".hex"}))
      $fatal(1, "format_compat: words of set %s incomplete", name);
    cfg = bz_model_params::default_cfg();
    frame_count = bz_model_params::load_settings({dir, "/settings_", name, ".txt"}, cfg);
    if (frame_count < 100 || load_frames({dir, "/frames_", name, ".hex"}, frames) != frame_count ||
        load_expected({dir, "/expected_", name, ".txt"}, cases) != frame_count ||
        load_dec_expected({dir, "/expected_dec_", name, ".txt"}, dec_cases) != frame_count)
      $fatal(1, "format_compat: set %s does not match its %0d frames", name, frame_count);

    dec_probe_on = 1'b0;
    dec_probe_hidden.delete();
    dec_probe_grid.delete();
    dec_probe_err.delete();
    env.forced.delete();
    frames_before = int'(env.full_frames_checked);
    half_before = int'(env.trig_rx.half_frames);
    fc_bring_up(16'(cfg.shape), cfg.anomaly_mode, 1'b1, cfg);
    if (env.chain.cfg.conv_shift != cfg.conv_shift || env.chain.cfg.anomaly_mode != cfg.anomaly_mode)
      $fatal(1, "format_compat: settings of set %s did not reach the chain model", name);
    dec_probe_on = 1'b1;
    sv_pass(name, frames, cases, dec_cases);
    env.wait_cycles(64);
    fc_expect_full(16'(cfg.shape), frames_before, half_before, frame_count);
  end
  dec_probe_on = 1'b0;

  // a half-link module after a hard reset is back at 0x07FF and the full link
  env.wait_cycles(64);
  env.hard_reset(4);
  bring_up_shape(64, 16'(make_format_shape(2, 4, 8, 4, 4, 1'b1)));
  env.wait_cycles(4 * 200);
  if (env.half_frames_checked < 150)
    env.error($sformatf("only %0d half-link frames before the hard reset", env.half_frames_checked));
  env.wait_cycles(64);
  env.hard_reset(4);
  prepare();
  sr_expect(RegShape, 2, 16'h07FF, "SHAPE after a hard reset on the half link");
  frames_before = int'(env.full_frames_checked);
  half_before = int'(env.trig_rx.half_frames);
  env.write_settings(64);
  env.enter_run();
  env.start_frames(env.now() + 40);
  env.wait_cycles(4 * 300);
  fc_expect_full(16'h07FF, frames_before, half_before, 250);

  $display("format_compat: %0d earlier SHAPE values and %0d NumPy sets, %0d vectors compared with NumPy (%0d differences), %0d full-link frames compared with the model, %0d half-link frames received",
           FcOldShapes, 4, sv_compared, sv_mismatches, env.full_frames_checked,
           env.trig_rx.half_frames);
  if (sv_compared != 4 * 160) env.error("not every vector of every set was compared");
  if (fc_shapes != FcOldShapes + 4) env.error($sformatf("%0d bring-ups", fc_shapes));
  pass_or_fail(3000, 0);
endtask
