// NumPy super-cell sets against the block, the cells or their codes in the latent field

int unsigned scv_compared;
int unsigned scv_mismatches;
int unsigned scv_model_mismatches;
int unsigned scv_energy_checks;
int unsigned scv_code_checks;
int unsigned scv_sum_checks;
int unsigned scv_check_failures;

// every vector of a set once: the link words against NumPy, the energy field or the codes
// against the cells, and the model's cells against NumPy
task automatic scv_pass(input string name, input bz_cfg_t cfg, ref bz_model_frame frames[$],
                       ref bz_case_expect cases[$], ref bz_dec_expect dec_cases[$],
                       ref bz_super_expect cells[$]);
  logic [127:0] seen[int];
  logic [127:0] capture;
  logic [7:0] tags[int];
  bz_enc_result results[int];
  int first_slot;
  int mismatches;
  int model_mismatches;
  int failures;
  int compared;
  int field_base;
  int super_before;
  int cell_errors_before;
  bit half;
  longint last_cycle;
  logic [3:0] mode;

  mode = cfg.anomaly_mode;
  half = cfg.shape.link_half;
  field_base = half ? 64 : 128;
  first_slot = env.slot_number + 8;
  super_before = int'(env.trig_rx.super_frames);
  cell_errors_before = int'(env.trig_rx.cell_errors);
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
  failures = 0;
  compared = 0;
  foreach (frames[n]) begin
    int slot;
    logic [127:0] numpy;
    logic [127:0] expected;
    logic [127:0] frame;
    logic [95:0] field;
    bz_enc_result result;
    longint total;
    slot = first_slot + n;
    if (!seen.exists(slot) || !tags.exists(slot) || !results.exists(slot)) begin
      env.error($sformatf("super_vectors %s vector %0d: no trigger frame", name, n));
      mismatches++;
      continue;
    end
    result = results[slot];

    // NumPy words with the slot's tag and the set's anomaly bits, no suspect, no throttle
    numpy = fv_frame_of(cases[n].frame, half);
    if (fv_words_of(numpy, half) !== cases[n].frame || fv_with_crc(numpy) !== numpy)
      $fatal(1, "super_vectors %s vector %0d: NumPy words %h are not a frame of the link",
             name, n, cases[n].frame);
    expected = numpy;
    expected[field_base-3-:8] = tags[slot];
    for (int t = 0; t < NumThresholds; t++)
      expected[field_base-12+t] = dec_cases[n].anomaly[mode[2*t+:2]][t];
    expected[9:8] = 2'b00;
    expected = fv_words_of(fv_with_crc(expected), half);
    frame = fv_frame_of(seen[slot], half);
    field = bv_field(frame, half);
    if (seen[slot] !== expected) begin
      mismatches++;
      if (mismatches <= 10)
        env.error($sformatf("super_vectors %s vector %0d slot %0d: link words %h, NumPy %h (field %h, NumPy %h)",
                            name, n, slot, seen[slot], expected, field, bv_field(numpy, half)));
    end

    // The energy field against the block's own cells on the full link, and each code against
    // the code of the model's sum on the half link.
    if (!half) begin
      total = 0;
      for (int k = 0; k < SuperCells; k++)
        total += longint'(field[SuperCellWidth*k+:SuperSumWidth]);
      scv_energy_checks++;
      if (longint'(frame[19:10]) != clamp(total >>> cfg.esum_shift, 0, 1023)) begin
        failures++;
        env.error($sformatf("super_vectors %s vector %0d: energy field %0d, the cells add up to %0d at ESUM_SHIFT %0d",
                            name, n, frame[19:10], total, cfg.esum_shift));
      end
    end else begin
      for (int k = 0; k < SuperCells; k++) begin
        scv_code_checks++;
        if (int'(field[SuperCodeWidth*k+:SuperCodeWidth]) != super_code_of(result.super_sum[k]))
            begin
          failures++;
          env.error($sformatf("super_vectors %s vector %0d cell %0d: code %h, the model's sum %0d has %h",
                              name, n, k, field[SuperCodeWidth*k+:SuperCodeWidth],
                              result.super_sum[k], super_code_of(result.super_sum[k])));
        end
      end
      if (field[95:32] != '0) begin
        failures++;
        env.error($sformatf("super_vectors %s vector %0d: field %h above bit 31", name, n,
                            field));
      end
    end

    // the model's cells add up to its energy sum, and equal NumPy's with the rest of the slot
    total = 0;
    for (int k = 0; k < SuperCells; k++) total += result.super_sum[k];
    scv_sum_checks++;
    if (total != result.esum_raw) begin
      failures++;
      env.error($sformatf("super_vectors %s vector %0d: the model's cells add up to %0d, its energy sum is %0d",
                          name, n, total, result.esum_raw));
    end
    if (result.super_field(half) != bv_field(numpy, half) ||
        result.super_sum != cells[n].sum || result.super_peak != cells[n].peak ||
        result.esum_raw != cases[n].esum_raw || result.esum != cases[n].esum ||
        result.score != cases[n].score || result.distance != cases[n].anomaly ||
        result.err != dec_cases[n].err || result.recon != dec_cases[n].recon) begin
      model_mismatches++;
      if (model_mismatches <= 5)
        env.error($sformatf("super_vectors %s vector %0d: model field %h sums %p peaks %p esum %0d score %0d err %0d, NumPy %h %p %p %0d %0d %0d",
                            name, n, result.super_field(half), result.super_sum,
                            result.super_peak, result.esum, result.score, result.err,
                            bv_field(numpy, half), cells[n].sum, cells[n].peak, cases[n].esum,
                            cases[n].score, dec_cases[n].err));
    end
    compared++;
  end

  if (int'(env.trig_rx.super_frames) - super_before < frames.size() ||
      int'(env.trig_rx.cell_errors) != cell_errors_before)
    env.error($sformatf("super_vectors %s: the receiver decoded %0d frames of cells for %0d vectors, %0d out of rule",
                        name, int'(env.trig_rx.super_frames) - super_before, frames.size(),
                        int'(env.trig_rx.cell_errors) - cell_errors_before));
  scv_compared += compared;
  scv_mismatches += mismatches;
  scv_model_mismatches += model_mismatches;
  scv_check_failures += failures;
  $display("super_vectors: %s, SHAPE %h, %s link, ESUM_SHIFT %0d, mode %b, DEAD_MASK %h: %0d of %0d vectors compared, %0d differ from NumPy, %0d model results unlike NumPy, %0d checks of the cells failed",
           name, 16'(cfg.shape), half ? "half" : "full", cfg.esum_shift, cfg.anomaly_mode,
           cfg.dead_mask, compared, frames.size(), mismatches, model_mismatches, failures);
endtask

task automatic test_super_vectors();
  string names[3] = '{"super_full", "super_full_s0", "super_half"};
  string dir;
  int indices[$];
  int total;
  bit shift_zero;
  bit shift_reset;
  bit half_met;
  logic [7:0] payload[$];
  planned_cycles = 220_000;
  env.ro_rx.ready_percent = 100;
  dir = cases_dir();
  indices = {CntFramingErrors, CntSuspectFrames, CntParityHits, CntDecParityHits,
             CntGoldenCorrected, CntGoldenUncorrectable, CntDecGoldenCorrected,
             CntDecGoldenUncorrectable, CntRefusedWrites};
  total = 0;
  shift_zero = 0;
  shift_reset = 0;
  half_met = 0;

  foreach (names[set]) begin
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    bz_dec_expect dec_cases[$];
    bz_super_expect cells[$];
    bz_cfg_t cfg;
    string name;
    int frame_count;
    name = names[set];

    if (!env.params.load_hex({dir, "/params_", name, ".hex"}) ||
        !env.params.load_dec_hex({dir, "/dec_params_", name, ".hex"}))
      $fatal(1, "super_vectors: words of set %s incomplete", name);
    cfg = bz_model_params::default_cfg();
    frame_count = bz_model_params::load_settings({dir, "/settings_", name, ".txt"}, cfg);
    if (frame_count < 50 || load_frames({dir, "/frames_", name, ".hex"}, frames) != frame_count ||
        load_expected({dir, "/expected_", name, ".txt"}, cases) != frame_count ||
        load_super_expected({dir, "/expected_", name, ".txt"}, cells) != frame_count ||
        load_dec_expected({dir, "/expected_dec_", name, ".txt"}, dec_cases) != frame_count)
      $fatal(1, "super_vectors: set %s does not match its %0d frames", name, frame_count);
    if (cfg.trig_payload != PayloadSuper || !decoder_enabled(cfg) ||
        !model_shape_accepted(16'(cfg.shape)) || cfg.dead_mask == '0)
      $fatal(1, "super_vectors: set %s is not a super-cell set with the decoder and a mask",
             name);
    if (!cfg.shape.link_half) begin
      shift_zero |= cfg.esum_shift == 0;
      shift_reset |= cfg.esum_shift == EsumShiftReset;
    end
    half_met |= cfg.shape.link_half;

    // bring-up after a hard reset, every setting written before the run state and the lock
    env.forced.delete();
    if (env.lock_cycle >= 0) env.hard_reset(4);
    prepare_both();
    env.reg_check(RegTrigPayload, 1);
    env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
    env.write_shape(16'(cfg.shape));
    env.write_anomaly_mode(4'(cfg.anomaly_mode));
    write_dead_mask(cfg.dead_mask);
    payload = {8'h02};
    env.write_setting(RegTrigPayload, payload);
    env.reg_check(RegTrigPayload, 1);
    if (env.chain.cfg.shape != cfg.shape || env.chain.cfg.anomaly_mode != cfg.anomaly_mode ||
        env.chain.cfg.esum_shift != cfg.esum_shift || env.chain.cfg.dead_mask != cfg.dead_mask ||
        env.chain.cfg.trig_payload != PayloadSuper || env.trig_rx.payload != PayloadSuper ||
        env.trig_rx.esum_shift != cfg.esum_shift)
      $fatal(1, "super_vectors: settings of set %s did not reach the models", name);
    env.enter_run();
    env.start_frames(env.now() + 40);
    env.wait_until(env.now() + 44);
    scv_pass(name, cfg, frames, cases, dec_cases, cells);
    total += frame_count;
    env.wait_cycles(64);

    // no parity hit, golden error, refused write or suspect frame
    env.check_counters(indices);
  end

  $display("super_vectors: %0d vectors of %0d sets compared with NumPy, %0d differ, %0d model results unlike NumPy, %0d energy fields and %0d codes checked against the cells, %0d cell sums against the energy sum, %0d checks failed, %0d frames of cells decoded by the receiver, %0d out of rule",
           scv_compared, $size(names), scv_mismatches, scv_model_mismatches, scv_energy_checks,
           scv_code_checks, scv_sum_checks, scv_check_failures, env.trig_rx.super_frames,
           env.trig_rx.cell_errors);
  if (!shift_zero || !shift_reset || !half_met)
    env.error("the sets do not cover the full link at ESUM_SHIFT 0 and at its reset value and the half link");
  if (scv_compared != total || scv_sum_checks != total) env.error("not every vector of every set was compared");
  if (scv_energy_checks == 0 || scv_code_checks == 0) env.error("no energy field or code was checked");
  if (scv_mismatches != 0 || scv_model_mismatches != 0) env.error("outputs differ from NumPy");
  if (scv_check_failures != 0) env.error("cells unlike the energy field or the model's sums");
  pass_or_fail(total, 0);
endtask
