// NumPy mask sets against the block, every mask of a set in turn with the decoder enabled

int unsigned mv_compared;
int unsigned mv_mismatches;
int unsigned mv_model_mismatches;
int unsigned mv_records;

// DEAD_MASK in one transfer from DEAD_MASK0 on, then read back with VERSION
task automatic write_dead_mask(input logic [NumChannels-1:0] mask);
  env.write_setting(RegDeadMask, bz_model_params::dead_mask_bytes(mask));
  if (env.chain.cfg.dead_mask !== mask)
    $fatal(1, "DEAD_MASK %h did not reach the chain model", mask);
  env.reg_check(RegDeadMask, GridSize);
  env.reg_check(RegVersion, 1);
endtask

// the model's result of a slot against the NumPy lines of its vector
function automatic int mv_model_check(input string name, input int n, bz_enc_result result,
                                      bz_case_expect expected, bz_dec_expect dec_expected,
                                      input frame_vector_t raw);
  int wrong;
  wrong = 0;
  foreach (result.latent[k]) if (result.latent[k] != expected.latent[k]) wrong++;
  if (result.score != expected.score || result.distance != expected.anomaly) wrong++;
  if (result.esum_raw != expected.esum_raw || result.esum != expected.esum) wrong++;
  foreach (result.recon_grid[c]) if (result.recon_grid[c] != dec_expected.grid[c]) wrong++;
  if (result.err != dec_expected.err || result.recon != dec_expected.recon) wrong++;
  if (result.raw_vector() != raw) wrong++;
  if (wrong != 0)
    env.error($sformatf("mask_vectors %s vector %0d: model and NumPy differ in %0d fields", name,
                        n, wrong));
  return wrong;
endfunction

// Every vector once under the mask in use: trigger frames, rebuilt grids and err against
// NumPy, the model's results against NumPy, and every tenth vector read out, its raw
// values against NumPy. Vector n of this mask is line base + n of the expected files.
task automatic mv_pass(input string name, input int base, ref bz_model_frame frames[$],
                       ref bz_case_expect cases[$], ref bz_dec_expect dec_cases[$],
                       ref frame_vector_t raws[$]);
  logic [127:0] seen[int];
  logic [127:0] capture;
  logic [31:0] record[$];
  logic [31:0] records[$][$];
  bz_enc_result results[int];
  int accepted[$];
  int first_slot;
  int mismatches;
  int model_mismatches;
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

  // at L = 64 over a ready link, one accept in ten slots keeps throttle low
  for (int n = 0; n < frames.size(); n += 10) begin
    env.command(first_slot + n + 64, FcAccept, n % 4);
    accepted.push_back(n);
  end

  // own capture of both links; the model's result is taken while the slot is in its history
  last_cycle = env.cycle_of(first_slot + frames.size() + 12, 3);
  while (env.now() < last_cycle || (records.size() < accepted.size() &&
                                    env.now() < last_cycle + 4000)) begin
    longint relative;
    @(negedge vif.clk);
    #1ps;
    if (vif.ro_valid === 1'b1 && vif.ro_ready === 1'b1) begin
      record.push_back(vif.ro_data);
      if (vif.ro_last === 1'b1) begin
        records.push_back(record);
        record = {};
      end
    end
    relative = env.relative(env.now());
    if (vif.trig_valid === 1'b1 && relative >= 35) begin
      int slot;
      capture[127-32*int'((relative-35)%4)-:32] = vif.trig_data;
      slot = int'((relative - 35) / 4);
      if ((relative - 35) % 4 == 3) begin
        seen[slot] = capture;
        if (env.chain.history.exists(slot)) results[slot] = env.chain.history[slot].enc;
      end
    end
  end

  mismatches = 0;
  model_mismatches = 0;
  compared = 0;
  foreach (frames[n]) begin
    int slot;
    logic [127:0] expected;
    slot = first_slot + n;
    if (!seen.exists(slot) || !results.exists(slot)) begin
      env.error($sformatf("mask_vectors %s vector %0d: no trigger frame", name, n));
      mismatches++;
      continue;
    end

    // NumPy fields with the slot's tag and the anomaly bits of the mode in use
    expected = cases[base+n].frame;
    expected[125:118] = seen[slot][125:118];
    for (int t = 0; t < NumThresholds; t++)
      expected[116+t] = dec_cases[base+n].anomaly[mode[2*t+:2]][t];
    expected = bz_trig_builder::with_throttle(expected, 1'b0);
    if (seen[slot] !== expected) begin
      mismatches++;
      if (mismatches <= 10)
        env.error($sformatf("mask_vectors %s vector %0d slot %0d: frame %h, NumPy %h", name, n,
                            slot, seen[slot], expected));
    end

    if (!dec_probe_grid.exists(slot) || !dec_probe_err.exists(slot)) begin
      env.error($sformatf("mask_vectors %s vector %0d: decoder not probed", name, n));
      mismatches++;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (longint'(dec_probe_grid[slot][ActWidth*c+:ActWidth]) != dec_cases[base+n].grid[c])
        begin
          mismatches++;
          if (mismatches <= 10)
            env.error($sformatf("mask_vectors %s vector %0d: x' of channel %0d is %0d, NumPy %0d",
                                name, n, c, dec_probe_grid[slot][ActWidth*c+:ActWidth],
                                dec_cases[base+n].grid[c]));
        end
      end
      if (dec_probe_err[slot] != dec_cases[base+n].err) begin
        mismatches++;
        if (mismatches <= 10)
          env.error($sformatf("mask_vectors %s vector %0d: err %0d, NumPy %0d", name, n,
                              dec_probe_err[slot], dec_cases[base+n].err));
      end
    end
    if (mv_model_check(name, n, results[slot], cases[base+n], dec_cases[base+n], raws[n]) != 0)
      model_mismatches++;
    compared++;
  end

  // raw values of the accepted vectors, masked channels included, against NumPy
  foreach (records[k]) begin
    int n;
    if (k >= accepted.size()) begin
      env.error($sformatf("mask_vectors %s: record %0d was not expected", name, k));
      break;
    end
    n = accepted[k];
    if (records[k].size() != RecordWords || records[k][0][31:28] != RecData) begin
      env.error($sformatf("mask_vectors %s: record %0d has %0d words, header %h", name, k,
                          records[k].size(), records[k][0]));
      continue;
    end
    for (int w = 0; w < 24; w++) begin
      if (records[k][2+w] !== raws[n][32*w+:32]) begin
        mismatches++;
        env.error($sformatf("mask_vectors %s: record of vector %0d, raw word %0d is %h, NumPy %h",
                            name, n, w, records[k][2+w], raws[n][32*w+:32]));
      end
    end
    mv_records++;
  end
  if (records.size() != accepted.size())
    env.error($sformatf("mask_vectors %s: %0d records of %0d accepted vectors", name,
                        records.size(), accepted.size()));

  mv_compared += compared;
  mv_mismatches += mismatches;
  mv_model_mismatches += model_mismatches;
  $display("mask_vectors: %s, DEAD_MASK %h, mode %b: %0d of %0d vectors compared, %0d differences, %0d model results unlike NumPy, %0d records",
           name, env.chain.cfg.dead_mask, mode, compared, frames.size(), mismatches,
           model_mismatches, records.size());
endtask

task automatic test_mask_vectors();
  string sets[2] = '{"mask", "mask_s1f2k16"};
  string masks[$];
  string dir;
  int indices[$];
  int extra[NumCounters];
  int frame_total;
  int suspect_base;
  planned_cycles = 3_000_000;
  env.ro_rx.ready_percent = 100;
  dir = cases_dir();
  masks = {"corners", "edges", "odd_rows", "even_rows", "adjacent", "isolated", "row", "random"};
  indices = {CntFramingErrors, CntSuspectFrames, CntParityHits, CntDecParityHits,
             CntGoldenCorrected, CntGoldenUncorrectable, CntDecGoldenCorrected,
             CntDecGoldenUncorrectable, CntRefusedWrites, CntDroppedAccepts, CntLostRecords};
  frame_total = 0;

  foreach (sets[set]) begin
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    bz_dec_expect dec_cases[$];
    frame_vector_t raws[$];
    int frame_count;
    string name;
    name = sets[set];

    if (!env.params.load_hex({dir, "/params_", name, ".hex"}) ||
        !env.params.load_dec_hex({dir, "/dec_params_", name, ".hex"}))
      $fatal(1, "mask_vectors: words of set %s incomplete", name);
    frame_count = load_frames({dir, "/frames_", name, ".hex"}, frames);
    if (frame_count < 100 || load_raw({dir, "/raw_", name, ".hex"}, raws) != frame_count ||
        load_expected({dir, "/expected_", name, ".txt"}, cases) != masks.size() * frame_count ||
        load_dec_expected({dir, "/expected_dec_", name, ".txt"}, dec_cases) !=
        masks.size() * frame_count)
      $fatal(1, "mask_vectors: set %s does not hold %0d masks of %0d frames", name, masks.size(),
             frame_count);

    // a bring-up of its own for the set; the block is reset first so that the receivers
    // expect the link to go down
    dec_probe_on = 1'b0;
    dec_probe_hidden.delete();
    dec_probe_grid.delete();
    dec_probe_err.delete();
    env.forced.delete();
    if (env.lock_cycle >= 0) env.hard_reset(4);
    prepare_both();
    suspect_base = int'(env.suspect_frames_seen);

    foreach (masks[m]) begin
      bz_cfg_t cfg;
      cfg = bz_model_params::default_cfg();
      if (bz_model_params::load_settings({dir, "/settings_", name, "_", masks[m], ".txt"}, cfg)
          != frame_count)
        $fatal(1, "mask_vectors: settings of %s %s unreadable", name, masks[m]);
      if (!decoder_enabled(cfg) || cfg.dead_mask == '0)
        $fatal(1, "mask_vectors: %s %s leaves the decoder off or masks nothing", name, masks[m]);

      // settings, mode and mask in the configuration state, SHAPE once per set
      if (m > 0) env.leave_run();
      env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
      if (m == 0) env.write_shape(16'(cfg.shape));
      env.write_anomaly_mode(cfg.anomaly_mode);
      write_dead_mask(cfg.dead_mask);
      if (env.chain.cfg.shape != cfg.shape || env.chain.cfg.anomaly_mode != cfg.anomaly_mode ||
          env.chain.cfg.esum_shift != cfg.esum_shift)
        $fatal(1, "mask_vectors: settings of %s %s did not reach the chain model", name, masks[m]);
      env.enter_run();
      if (m == 0) begin
        env.start_frames(env.now() + 40);
        env.wait_until(env.now() + 44);
        dec_probe_on = 1'b1;
      end
      mv_pass({name, " ", masks[m]}, m * frame_count, frames, cases, dec_cases, raws);
      frame_total += frame_count;
    end
    env.wait_cycles(64);
    env.drain(4000);

    // suspect frames of the configuration-state windows as the link showed them
    foreach (extra[i]) extra[i] = 0;
    extra[CntSuspectFrames] =
        int'(env.suspect_frames_seen) - suspect_base - env.chain.counts[CntSuspectFrames];
    env.check_counters(indices, extra);
  end

  $display("mask_vectors: %0d vectors of %0d masks in 2 shapes compared with NumPy, %0d differences, %0d model results unlike NumPy, %0d records, %0d decoder slots with the model",
           mv_compared, masks.size(), mv_mismatches, mv_model_mismatches, mv_records,
           dec_probe_slots);
  if (mv_compared != frame_total || frame_total < 2 * masks.size() * 100)
    env.error("not every vector of every mask was compared");
  if (mv_mismatches != 0 || mv_model_mismatches != 0)
    env.error("outputs differ from NumPy");
  pass_or_fail(frame_total, mv_records);
endtask
