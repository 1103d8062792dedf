// NumPy best-choice sets against the block, the list in the latent field of both links

int unsigned bv_compared;
int unsigned bv_mismatches;
int unsigned bv_model_mismatches;

// the latent field of a frame in its own width, at bit 0
function automatic logic [95:0] bv_field(input logic [127:0] frame, input bit half);
  return half ? 96'(frame[51:20]) : frame[115:20];
endfunction

// every vector of a set once: the link words against NumPy, and the model's list too
task automatic bv_pass(input string name, input bz_cfg_t cfg, ref bz_model_frame frames[$],
                       ref bz_case_expect cases[$], ref bz_dec_expect dec_cases[$]);
  logic [127:0] seen[int];
  logic [127:0] capture;
  logic [7:0] tags[int];
  bz_enc_result results[int];
  int first_slot;
  int mismatches;
  int model_mismatches;
  int compared;
  int field_base;
  int lists_before;
  bit half;
  longint last_cycle;
  logic [3:0] mode;

  mode = cfg.anomaly_mode;
  half = cfg.shape.link_half;
  field_base = half ? 64 : 128;
  first_slot = env.slot_number + 8;
  lists_before = int'(env.trig_rx.best_frames);
  foreach (frames[n]) begin
    bz_slot vector;
    vector = new();
    vector.frame = 1'b1;
    vector.fault = FaultNone;
    for (int c = 0; c < NumChannels; c++) vector.samples[12*c+:12] = frames[n].x[c];
    env.forced[first_slot+n] = vector;
  end

  // link words of each slot, with the tag and the model's result from the slot's history
  last_cycle = env.cycle_of(first_slot + frames.size() + 12, 3);
  while (env.now() < last_cycle) begin
    longint relative;
    @(negedge vif.clk);
    #1ps;
    relative = env.relative(env.now());
    if (vif.trig_valid === 1'b1 && relative >= 35) begin
      int slot;
      capture[127-32*int'((relative-35)%4)-:32] = vif.trig_data;
      slot = int'((relative - 35) / 4);
      if ((relative - 35) % 4 == 3) begin
        seen[slot] = capture;
        if (env.chain.history.exists(slot)) begin
          tags[slot] = env.chain.history[slot].crossing[7:0];
          results[slot] = env.chain.history[slot].enc;
        end
      end
    end
  end

  mismatches = 0;
  model_mismatches = 0;
  compared = 0;
  foreach (frames[n]) begin
    int slot;
    logic [127:0] numpy;
    logic [127:0] expected;
    slot = first_slot + n;
    if (!seen.exists(slot) || !tags.exists(slot) || !results.exists(slot)) begin
      env.error($sformatf("best_vectors %s vector %0d: no trigger frame", name, n));
      mismatches++;
      continue;
    end

    // NumPy words with the slot's tag and the set's anomaly bits, no suspect, no throttle
    numpy = fv_frame_of(cases[n].frame, half);
    if (fv_words_of(numpy, half) !== cases[n].frame || fv_with_crc(numpy) !== numpy)
      $fatal(1, "best_vectors %s vector %0d: NumPy words %h are not a frame of the link",
             name, n, cases[n].frame);
    expected = numpy;
    expected[field_base-3-:8] = tags[slot];
    for (int t = 0; t < NumThresholds; t++)
      expected[field_base-12+t] = dec_cases[n].anomaly[mode[2*t+:2]][t];
    expected[9:8] = 2'b00;
    expected = fv_words_of(fv_with_crc(expected), half);
    if (seen[slot] !== expected) begin
      mismatches++;
      if (mismatches <= 10)
        env.error($sformatf("best_vectors %s vector %0d slot %0d: link words %h, NumPy %h (list %h, NumPy %h)",
                            name, n, slot, seen[slot], expected,
                            bv_field(fv_frame_of(seen[slot], half), half),
                            bv_field(numpy, half)));
    end

    // the model's list, energy sum, score and err against NumPy
    if (results[slot].best_field(half) != bv_field(numpy, half) ||
        results[slot].esum != cases[n].esum || results[slot].score != cases[n].score ||
        results[slot].distance != cases[n].anomaly || results[slot].err != dec_cases[n].err ||
        results[slot].recon != dec_cases[n].recon) begin
      model_mismatches++;
      if (model_mismatches <= 5)
        env.error($sformatf("best_vectors %s vector %0d: model list %h esum %0d score %0d err %0d, NumPy %h %0d %0d %0d",
                            name, n, results[slot].best_field(half), results[slot].esum,
                            results[slot].score, results[slot].err, bv_field(numpy, half),
                            cases[n].esum, cases[n].score, dec_cases[n].err));
    end
    compared++;
  end

  if (int'(env.trig_rx.best_frames) - lists_before < frames.size())
    env.error($sformatf("best_vectors %s: the receiver decoded %0d lists for %0d vectors", name,
                        int'(env.trig_rx.best_frames) - lists_before, frames.size()));
  bv_compared += compared;
  bv_mismatches += mismatches;
  bv_model_mismatches += model_mismatches;
  $display("best_vectors: %s, SHAPE %h, %s link, mode %b, DEAD_MASK %h: %0d of %0d vectors compared, %0d differ from NumPy, %0d model lists unlike NumPy",
           name, 16'(cfg.shape), half ? "half" : "full", cfg.anomaly_mode, cfg.dead_mask,
           compared, frames.size(), mismatches, model_mismatches);
endtask

task automatic test_best_vectors();
  string names[2] = '{"best_full", "best_half"};
  string dir;
  int indices[$];
  int total;
  logic [7:0] payload[$];
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  dir = cases_dir();
  indices = {CntFramingErrors, CntSuspectFrames, CntParityHits, CntDecParityHits,
             CntGoldenCorrected, CntGoldenUncorrectable, CntDecGoldenCorrected,
             CntDecGoldenUncorrectable, CntRefusedWrites};
  total = 0;

  foreach (names[set]) begin
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    bz_dec_expect dec_cases[$];
    bz_cfg_t cfg;
    string name;
    int frame_count;
    name = names[set];

    if (!env.params.load_hex({dir, "/params_", name, ".hex"}) ||
        !env.params.load_dec_hex({dir, "/dec_params_", name, ".hex"}))
      $fatal(1, "best_vectors: words of set %s incomplete", name);
    cfg = bz_model_params::default_cfg();
    frame_count = bz_model_params::load_settings({dir, "/settings_", name, ".txt"}, cfg);
    if (frame_count < 50 || load_frames({dir, "/frames_", name, ".hex"}, frames) != frame_count ||
        load_expected({dir, "/expected_", name, ".txt"}, cases) != frame_count ||
        load_dec_expected({dir, "/expected_dec_", name, ".txt"}, dec_cases) != frame_count)
      $fatal(1, "best_vectors: set %s does not match its %0d frames", name, frame_count);
    if (!cfg.trig_payload || !decoder_enabled(cfg) || !model_shape_accepted(16'(cfg.shape)) ||
        cfg.dead_mask == '0)
      $fatal(1, "best_vectors: set %s is not a best-choice set with the decoder and a mask",
             name);

    // bring-up after a hard reset, every setting written before the run state and the lock
    env.forced.delete();
    if (env.lock_cycle >= 0) env.hard_reset(4);
    prepare_both();
    env.reg_check(RegTrigPayload, 1);
    env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
    env.write_shape(16'(cfg.shape));
    env.write_anomaly_mode(4'(cfg.anomaly_mode));
    write_dead_mask(cfg.dead_mask);
    payload = {8'h01};
    env.write_setting(RegTrigPayload, payload);
    env.reg_check(RegTrigPayload, 1);
    if (env.chain.cfg.shape != cfg.shape || env.chain.cfg.anomaly_mode != cfg.anomaly_mode ||
        env.chain.cfg.dense_shift != cfg.dense_shift || env.chain.cfg.dead_mask != cfg.dead_mask ||
        !env.chain.cfg.trig_payload || !env.trig_rx.best)
      $fatal(1, "best_vectors: settings of set %s did not reach the models", name);
    env.enter_run();
    env.start_frames(env.now() + 40);
    env.wait_until(env.now() + 44);
    bv_pass(name, cfg, frames, cases, dec_cases);
    total += frame_count;
    env.wait_cycles(64);

    // no parity hit, golden error, refused write or suspect frame
    env.check_counters(indices);
  end

  $display("best_vectors: %0d vectors of %0d sets compared with NumPy, %0d differ, %0d model lists unlike NumPy, %0d lists decoded by the receiver, %0d out of rule",
           bv_compared, $size(names), bv_mismatches, bv_model_mismatches,
           env.trig_rx.best_frames, env.trig_rx.list_errors);
  if (bv_compared != total) env.error("not every vector of every set was compared");
  if (bv_mismatches != 0 || bv_model_mismatches != 0) env.error("outputs differ from NumPy");
  pass_or_fail(total, 0);
endtask
