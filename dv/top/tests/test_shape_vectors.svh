// NumPy shape sets against the block, one bring-up per set with the decoder enabled

int unsigned sv_compared;
int unsigned sv_mismatches;

// every vector of a set once, trigger frames, rebuilt grids and err against NumPy
task automatic sv_pass(input string name, ref bz_model_frame frames[$],
                       ref bz_case_expect cases[$], ref bz_dec_expect dec_cases[$]);
  logic [127:0] seen[int];
  logic [127:0] capture;
  int first_slot;
  int mismatches;
  int compared;
  longint last_cycle;
  logic [3:0] mode;

  mode = env.chain.cfg.anomaly_mode;
  first_slot = env.slot_number + 8;
  foreach (frames[n]) begin
    bz_slot vector;
    vector = new();
    vector.frame = 1'b1;
    vector.fault = FaultNone;
    for (int c = 0; c < NumChannels; c++) vector.samples[12*c+:12] = frames[n].x[c];
    env.forced[first_slot+n] = vector;
  end

  last_cycle = env.cycle_of(first_slot + frames.size() + 12, 3);
  while (env.now() < last_cycle) begin
    longint relative;
    @(negedge vif.clk);
    #1ps;
    relative = env.relative(env.now());
    if (vif.trig_valid === 1'b1 && relative >= 35) begin
      capture[127-32*int'((relative-35)%4)-:32] = vif.trig_data;
      if ((relative - 35) % 4 == 3) seen[int'((relative-35)/4)] = capture;
    end
  end

  mismatches = 0;
  compared   = 0;
  foreach (frames[n]) begin
    int slot;
    logic [127:0] expected;
    slot = first_slot + n;
    if (!seen.exists(slot)) begin
      env.error($sformatf("shape_vectors %s vector %0d: no trigger frame", name, n));
      mismatches++;
      continue;
    end

    // NumPy fields with the slot's tag and the anomaly bits of the set's mode
    expected = cases[n].frame;
    expected[125:118] = seen[slot][125:118];
    for (int t = 0; t < NumThresholds; t++)
      expected[116+t] = dec_cases[n].anomaly[mode[2*t+:2]][t];
    expected = bz_trig_builder::with_throttle(expected, 1'b0);
    if (seen[slot] !== expected) begin
      mismatches++;
      if (mismatches <= 10)
        env.error($sformatf("shape_vectors %s vector %0d slot %0d: frame %h, NumPy %h", name, n,
                            slot, seen[slot], expected));
    end

    if (!dec_probe_grid.exists(slot) || !dec_probe_err.exists(slot)) begin
      env.error($sformatf("shape_vectors %s vector %0d: decoder not probed", name, n));
      mismatches++;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (longint'(dec_probe_grid[slot][ActWidth*c+:ActWidth]) != dec_cases[n].grid[c]) begin
          mismatches++;
          if (mismatches <= 10)
            env.error($sformatf("shape_vectors %s vector %0d: x' of channel %0d is %0d, NumPy %0d",
                                name, n, c, dec_probe_grid[slot][ActWidth*c+:ActWidth],
                                dec_cases[n].grid[c]));
        end
      end
      if (dec_probe_err[slot] != dec_cases[n].err) begin
        mismatches++;
        if (mismatches <= 10)
          env.error($sformatf("shape_vectors %s vector %0d: err %0d, NumPy %0d", name, n,
                              dec_probe_err[slot], dec_cases[n].err));
      end
    end
    compared++;
  end
  sv_compared += compared;
  sv_mismatches += mismatches;
  $display("shape_vectors: %s, SHAPE %h, mode %b: %0d of %0d vectors compared, %0d differences",
           name, 16'(env.chain.cfg.shape), mode, compared, frames.size(), mismatches);
endtask

task automatic test_shape_vectors();
  string names[4] = '{"s1f2k16", "s1f1", "s2f4k8", "k1"};
  string dir;
  int indices[$];
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  dir = cases_dir();
  indices = {CntFramingErrors, CntSuspectFrames, CntParityHits, CntDecParityHits,
             CntGoldenCorrected, CntGoldenUncorrectable, CntDecGoldenCorrected,
             CntDecGoldenUncorrectable, CntRefusedWrites};

  foreach (names[set]) begin
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    bz_dec_expect dec_cases[$];
    bz_cfg_t cfg;
    int frame_count;
    string name;
    name = names[set];

    // every word of both stores from the set's files, unread words 0 apart from the
    // step-0 dense words at stride 1, which stay random
    if (!env.params.load_hex({dir, "/params_", name, ".hex"}) ||
        !env.params.load_dec_hex({dir, "/dec_params_", name, ".hex"}))
      $fatal(1, "shape_vectors: words of set %s incomplete", name);
    cfg = bz_model_params::default_cfg();
    frame_count = bz_model_params::load_settings({dir, "/settings_", name, ".txt"}, cfg);
    if (frame_count < 100 || load_frames({dir, "/frames_", name, ".hex"}, frames) != frame_count ||
        load_expected({dir, "/expected_", name, ".txt"}, cases) != frame_count ||
        load_dec_expected({dir, "/expected_dec_", name, ".txt"}, dec_cases) != frame_count)
      $fatal(1, "shape_vectors: set %s does not match its %0d frames", name, frame_count);
    if (!decoder_enabled(cfg)) $fatal(1, "shape_vectors: set %s leaves the decoder off", name);

    // a bring-up of its own, settings, SHAPE and mode before the run state and the lock;
    // the block is reset first so that the receivers expect the link to go down
    dec_probe_on = 1'b0;
    dec_probe_hidden.delete();
    dec_probe_grid.delete();
    dec_probe_err.delete();
    env.forced.delete();
    if (env.lock_cycle >= 0) env.hard_reset(4);
    prepare_both();
    env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
    env.write_shape(16'(cfg.shape));
    env.write_anomaly_mode(cfg.anomaly_mode);
    if (env.chain.cfg.shape != cfg.shape || env.chain.cfg.anomaly_mode != cfg.anomaly_mode ||
        env.chain.cfg.conv_shift != cfg.conv_shift)
      $fatal(1, "shape_vectors: settings of set %s did not reach the chain model", name);
    env.enter_run();
    env.start_frames(env.now() + 40);
    env.wait_until(env.now() + 44);
    dec_probe_on = 1'b1;
    sv_pass(name, frames, cases, dec_cases);
    env.wait_cycles(64);

    // no parity hit, golden error or suspect frame in words that hold no fault
    env.check_counters(indices);
  end

  $display("shape_vectors: %0d vectors of 4 shapes compared with NumPy, %0d differences, %0d decoder slots with the model",
           sv_compared, sv_mismatches, dec_probe_slots);
  if (sv_compared != 4 * 160) env.error("not every vector of every shape was compared");
  pass_or_fail(160, 0);
endtask
