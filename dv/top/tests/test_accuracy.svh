// latents, rebuilt grids and err of the accuracy frames for scripts/onnx_accuracy.py

// The accuracy frames in another shape with the words of its case set, latents only. With
// a mask name the settings and DEAD_MASK are those of that mask of a mask set. The latents
// are read from the frame in the set's format, W bits each, on either link.
task automatic acc_shape_pass(input string dir, input string name, ref bz_model_frame frames[$],
                              input string mask_name = "");
  bz_cfg_t cfg;
  string label;
  logic [127:0] seen[int];
  logic [127:0] capture;
  string path;
  int first_slot;
  int written;
  int fd;
  int width;
  int base;

  if (!env.params.load_hex({dir, "/params_", name, ".hex"}))
    $fatal(1, "accuracy: params_%s.hex incomplete", name);
  label = (mask_name == "") ? name : {name, "_", mask_name};
  cfg = bz_model_params::default_cfg();
  if (format_settings({dir, "/settings_", label, ".txt"}, cfg) <= 0)
    $fatal(1, "accuracy: settings_%s.txt unreadable", label);
  if ((mask_name != "") != (cfg.dead_mask != '0))
    $fatal(1, "accuracy: settings_%s.txt and the pass disagree on a mask", label);
  env.forced.delete();
  env.hard_reset(4);
  prepare();
  env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
  env.write_shape(16'(cfg.shape));
  if (cfg.dead_mask != '0) write_dead_mask(cfg.dead_mask);
  if (env.chain.cfg.shape != cfg.shape || env.chain.cfg.dense_shift != cfg.dense_shift ||
      env.chain.cfg.dead_mask != cfg.dead_mask || decoder_enabled(env.chain.cfg))
    $fatal(1, "accuracy: settings of %s did not reach the chain model", label);
  env.enter_run();
  env.start_frames(env.now() + 40);
  env.wait_until(env.now() + 44);

  width = LatentWidth - int'(cfg.shape.latent_bits);
  base = cfg.shape.link_half ? 64 : 128;
  first_slot = env.slot_number + 8;
  foreach (frames[n]) begin
    bz_slot vector;
    vector = new();
    vector.frame = 1'b1;
    vector.fault = FaultNone;
    for (int c = 0; c < NumChannels; c++) vector.samples[12*c+:12] = frames[n].x[c];
    env.forced[first_slot+n] = vector;
  end
  while (env.now() < env.cycle_of(first_slot + frames.size() + 12, 3)) begin
    longint relative;
    @(negedge vif.clk);
    relative = env.relative(env.now());
    if (vif.trig_valid === 1'b1 && relative >= 35) begin
      capture[127-32*int'((relative-35)%4)-:32] = vif.trig_data;
      if ((relative - 35) % 4 == 3) seen[int'((relative-35)/4)] = capture;
    end
  end

  path = {"accuracy_latents_", label, ".txt"};
  fd = $fopen(path, "w");
  if (fd == 0) $fatal(1, "accuracy: cannot write %s", path);
  $fdisplay(fd, "# latents of test_accuracy with SHAPE %h and DEAD_MASK %h, one frame per line",
            16'(cfg.shape), cfg.dead_mask);
  written = 0;
  foreach (frames[n]) begin
    int slot = first_slot + n;
    logic [127:0] frame;
    string line;
    if (seen.exists(slot)) frame = fv_frame_of(seen[slot], cfg.shape.link_half);
    if (!seen.exists(slot) || frame[base-1-:2] != TrigHeaderData ||
        fv_words_of(frame, cfg.shape.link_half) !== seen[slot]) begin
      env.error($sformatf("accuracy: %s, no data frame of the format for slot %0d", label, slot));
      continue;
    end

    // latents past K are written as 0 only when their bits past the field's K x W are 0
    line = "";
    for (int k = 0; k < NumLatents; k++) begin
      int value;
      value = 0;
      if (20 + width * (k + 1) <= base - 12) begin
        value = int'(frame[20+width*k+:6] & ((6'd1 << width) - 1));
        if (value >= (1 << (width - 1))) value -= 1 << width;
      end
      line = {line, $sformatf("%0d ", value)};
    end
    $fdisplay(fd, "%s", line);
    written++;
  end
  $fclose(fd);
  $display("accuracy: SHAPE %h, DEAD_MASK %h, %0d frames of latents written to %s",
           16'(cfg.shape), cfg.dead_mask, written, path);
  if (written != frames.size())
    env.error($sformatf("accuracy: not every frame of %s written", label));
endtask

task automatic test_accuracy();
  localparam int unsigned AccuracyFrames = 10_000;
  // the decoder's mode fields, reconstruction for both anomaly bits
  localparam logic [7:0] AccuracyMode = {4'd0, ModeReconstruction, ModeReconstruction};
  bz_model_frame frames[$];
  bz_cfg_t cfg;
  string dir;
  string frame_path;
  string latent_path;
  string decoder_path;
  int first_slot;
  int written;
  int decoder_written;
  int misplaced;
  int fd;
  logic [127:0] seen[int];
  logic [ActWidth-1:0] grid_seen[int][NumChannels];
  bit [GridSize-1:0] rows_seen[int];
  longint err_seen[int];
  logic [7:0] settings[$];
  logic [7:0] mode[$];
  logic [127:0] capture;

  planned_cycles = 2_000_000;
  if (!$value$plusargs("ACCURACY_FRAMES=%s", frame_path)) frame_path = "accuracy_frames.hex";
  if (!$value$plusargs("ACCURACY_LATENTS=%s", latent_path)) latent_path = "accuracy_latents.txt";
  if (!$value$plusargs("ACCURACY_DECODER=%s", decoder_path))
    decoder_path = "accuracy_decoder.txt";
  dir = cases_dir();
  if (!env.params.load_hex({dir, "/params.hex"})) $fatal(1, "accuracy: params.hex incomplete");
  if (!env.params.load_dec_hex({dir, "/dec_params.hex"}))
    $fatal(1, "accuracy: dec_params.hex incomplete");
  cfg = env.chain.cfg;
  if (bz_model_params::load_settings({dir, "/settings.txt"}, cfg) <= 0)
    $fatal(1, "accuracy: settings.txt unreadable");
  if (bz_model_params::load_settings({dir, "/settings_dec.txt"}, cfg) <= 0)
    $fatal(1, "accuracy: settings_dec.txt unreadable");
  if (load_frames(frame_path, frames) != AccuracyFrames)
    $fatal(
        1,
        "accuracy: %s must hold %0d frames (run onnx_accuracy.py generate)",
        frame_path,
        AccuracyFrames
    );

  // golden words of both stores by deposit, one scrub round, settings and mode over i2c
  prepare();
  @(negedge clk);
  for (int address = 0; address < DecParamWords; address++) begin
    golden_data = env.params.dec_words[address];
    #1ps;
    dut.u_dec_store.u_golden.mem[address] = golden_code;
  end
  settings = bz_model_params::settings_bytes(cfg, 8'd64);
  env.reg_write(RegLatency, settings);
  mode = {AccuracyMode};
  env.reg_write(RegAnomalyMode, mode);
  if (!decoder_enabled(env.chain.cfg) || env.chain.cfg.dec_conv_shift != cfg.dec_conv_shift)
    $fatal(1, "accuracy: decoder settings did not reach the chain model");
  env.enter_run();
  env.start_frames(env.now() + 40);
  env.wait_until(env.now() + 44);

  first_slot = env.slot_number + 8;
  foreach (frames[n]) begin
    bz_slot vector;
    vector = new();
    vector.frame = 1'b1;
    vector.fault = FaultNone;
    for (int c = 0; c < NumChannels; c++) vector.samples[12*c+:12] = frames[n].x[c];
    env.forced[first_slot+n] = vector;
  end

  // Trigger link, rebuilt grid and err by slot. Cycle 0 of slot s is lock-relative cycle
  // 4s + 3, so grid step i is seen at 4s + 24 + i and err at 4s + 31.
  env.quiet = 1'b1;
  misplaced = 0;
  while (env.now() < env.cycle_of(
      first_slot + AccuracyFrames + 12, 3
  )) begin
    longint relative;
    bz_dec_grid_t grid;
    @(negedge vif.clk);
    relative = env.relative(env.now());
    if (vif.trig_valid === 1'b1 && relative >= 35) begin
      capture[127-32*int'((relative-35)%4)-:32] = vif.trig_data;
      if ((relative - 35) % 4 == 3) seen[int'((relative-35)/4)] = capture;
    end

    grid = dut.u_decoder.grid;
    if (grid.valid === 1'b1 && relative >= 24) begin
      longint offset = relative - 24 - longint'(grid.step);
      int slot = int'(offset / 4);
      if (offset < 0 || offset % 4 != 0) begin
        misplaced++;
      end else begin
        if (!rows_seen.exists(slot)) rows_seen[slot] = '0;
        for (int index = 0; index < DecRowsPerStep; index++) begin
          int row = 2 * int'(grid.step) - 1 + index;
          bit complete = (index == 1) || (index == 0 && grid.step != 0) ||
              (index == 2 && grid.step == 3);
          if (complete) begin
            for (int col = 0; col < GridSize; col++) begin
              grid_seen[slot][GridSize*row+col] = grid.rows[index][col];
            end
            rows_seen[slot][row] = 1'b1;
          end
        end
      end
    end

    if (dut.u_decoder.rsp_o.valid === 1'b1 && relative >= 31) begin
      if ((relative - 31) % 4 != 0) misplaced++;
      else err_seen[int'((relative-31)/4)] = longint'(dut.u_decoder.err_q);
    end
  end
  if (misplaced != 0)
    env.error($sformatf("accuracy: %0d grid steps or err values outside their cycle", misplaced));

  // latents of data frames only
  fd = $fopen(latent_path, "w");
  if (fd == 0) $fatal(1, "accuracy: cannot write %s", latent_path);
  $fdisplay(fd, "# latents of test_accuracy, one frame per line");
  written = 0;
  foreach (frames[n]) begin
    int slot = first_slot + n;
    string line;
    if (!seen.exists(slot) || seen[slot][127:126] != TrigHeaderData) begin
      env.error($sformatf("accuracy: no data frame for slot %0d", slot));
      continue;
    end
    line = "";
    for (int k = 0; k < NumLatents; k++) begin
      logic [5:0] bits;
      int value;
      bits  = seen[slot][20+6*k+:6];
      value = int'(bits) - (bits[5] ? 64 : 0);
      line  = {line, $sformatf("%0d ", value)};
    end
    $fdisplay(fd, "%s", line);
    written++;
  end
  $fclose(fd);
  $display("accuracy: %0d frames of latents written to %s", written, latent_path);

  // rebuilt grid, err and the anomaly bits of the trigger frame
  fd = $fopen(decoder_path, "w");
  if (fd == 0) $fatal(1, "accuracy: cannot write %s", decoder_path);
  $fdisplay(fd, "# x' of channels 0-63, err and anomaly bits (bit 1 then bit 0) of test_accuracy");
  decoder_written = 0;
  foreach (frames[n]) begin
    int slot = first_slot + n;
    string line;
    if (!rows_seen.exists(slot) || rows_seen[slot] != '1 || !err_seen.exists(slot) ||
        !seen.exists(slot)) begin
      env.error($sformatf("accuracy: no complete grid and err for slot %0d", slot));
      continue;
    end
    line = "";
    for (int c = 0; c < NumChannels; c++) line = {line, $sformatf("%0d ", grid_seen[slot][c])};
    line = {line, $sformatf("%0d %b", err_seen[slot], seen[slot][117:116])};
    $fdisplay(fd, "%s", line);
    decoder_written++;
  end
  $fclose(fd);
  $display("accuracy: %0d frames of grids and err written to %s", decoder_written, decoder_path);
  if (written != AccuracyFrames || decoder_written != AccuracyFrames)
    env.error("not every frame was written");

  // stride 1 with two filters and 16 latents, stride 2 with four filters and eight latents,
  // the reset shape with the random mask of the mask set, and on the half link 16 latents
  // of 2 bits and 8 latents of 4 bits
  acc_shape_pass(dir, "s1f2k16", frames);
  acc_shape_pass(dir, "s2f4k8", frames);
  acc_shape_pass(dir, "mask", frames, "random");
  acc_shape_pass(dir, "acc_half_w2k16", frames);
  acc_shape_pass(dir, "acc_half_w4k8", frames);
  pass_or_fail(6 * AccuracyFrames, 0);
endtask
