// NumPy vector sets with the decoder: frames, rebuilt grids and err in every anomaly mode

bz_model_frame dv_frames[$];
bz_case_expect dv_cases[$];
bz_dec_expect dv_dec_cases[$];
string dv_dir;
int dv_frame_count;
int unsigned dv_compared;

// thresholds of a pass: -1 keeps the NumPy bits, otherwise the bits follow from the NumPy
// score and err with this threshold
longint dv_thr[2] = '{-1, -1};
longint dv_rthr[2] = '{-1, -1};

task automatic dv_load_set(input string suffix);
  dv_cases.delete();
  dv_dec_cases.delete();
  if (load_expected({dv_dir, "/expected", (suffix == "_full") ? "" : suffix, ".txt"}, dv_cases)
      != dv_frame_count ||
      load_dec_expected({dv_dir, "/expected_dec", suffix, ".txt"}, dv_dec_cases) != dv_frame_count)
    $fatal(1, "dec_vectors: set%s does not match frames.hex", suffix);
endtask

// two threshold words of a 24-bit threshold, loaded over i2c in the configuration state
task automatic dv_load_threshold(input int address, input longint value);
  logic [15:0] words[$];
  words = {16'(value), 16'(value >> 16)};
  env.load_setting_words(address, words);
endtask

// one pass over every vector in one mode
task automatic dv_pass(input string name, input logic [3:0] mode);
  logic [127:0] seen[int];
  logic [127:0] capture;
  int first_slot;
  int mismatches;
  longint last_cycle;

  first_slot = env.slot_number + 8;
  foreach (dv_frames[n]) begin
    bz_slot vector;
    vector = new();
    vector.frame = 1'b1;
    vector.fault = FaultNone;
    for (int c = 0; c < NumChannels; c++) vector.samples[12*c+:12] = dv_frames[n].x[c];
    env.forced[first_slot+n] = vector;
  end

  // own capture of the trigger link, frames keyed by slot
  last_cycle = env.cycle_of(first_slot + dv_frame_count + 12, 3);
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
  foreach (dv_frames[n]) begin
    int slot;
    logic [127:0] expected;
    bit [NumThresholds-1:0] distance;
    bit [NumThresholds-1:0] recon;
    bit [NumThresholds-1:0] anomaly;
    slot = first_slot + n;
    for (int t = 0; t < NumThresholds; t++) begin
      distance[t] = (dv_thr[t] < 0) ? dv_dec_cases[n].distance[t] : dv_cases[n].score > dv_thr[t];
      recon[t] = (dv_rthr[t] < 0) ? dv_dec_cases[n].recon[t] : dv_dec_cases[n].err > dv_rthr[t];
    end
    anomaly = anomaly_bits(mode, distance, recon);

    // the NumPy anomaly bits of a mode used in both fields
    if (dv_thr[0] < 0 && dv_thr[1] < 0 && dv_rthr[0] < 0 && dv_rthr[1] < 0) begin
      for (int t = 0; t < NumThresholds; t++) begin
        if (anomaly[t] != dv_dec_cases[n].anomaly[mode[2*t+:2]][t])
          env.error($sformatf("%s vector %0d: anomaly bit %0d by the mode rule %0d, NumPy %0d",
                              name, n, t, anomaly[t], dv_dec_cases[n].anomaly[mode[2*t+:2]][t]));
      end
    end
    if (dv_cases[n].anomaly != distance && dv_thr[0] < 0 && dv_thr[1] < 0)
      env.error($sformatf("%s vector %0d: NumPy files disagree on the distance bits", name, n));

    if (!seen.exists(slot)) begin
      env.error($sformatf("%s vector %0d: no trigger frame", name, n));
      continue;
    end
    expected = dv_cases[n].frame;
    expected[125:118] = seen[slot][125:118];
    expected[117:116] = anomaly;
    expected = bz_trig_builder::with_throttle(expected, 1'b0);
    if (seen[slot] !== expected) begin
      mismatches++;
      if (mismatches <= 10)
        env.error($sformatf("%s vector %0d slot %0d: frame %h, NumPy %h", name, n, slot,
                            seen[slot], expected));
    end

    // rebuilt grid and err of the probes against NumPy
    if (!dec_probe_grid.exists(slot) || !dec_probe_err.exists(slot)) begin
      env.error($sformatf("%s vector %0d: decoder not probed", name, n));
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (longint'(dec_probe_grid[slot][ActWidth*c+:ActWidth]) != dv_dec_cases[n].grid[c]) begin
          mismatches++;
          if (mismatches <= 10)
            env.error($sformatf("%s vector %0d: x' of channel %0d is %0d, NumPy %0d", name, n, c,
                                dec_probe_grid[slot][ActWidth*c+:ActWidth],
                                dv_dec_cases[n].grid[c]));
        end
      end
      if (dec_probe_err[slot] != dv_dec_cases[n].err) begin
        mismatches++;
        env.error($sformatf("%s vector %0d: err %0d, NumPy %0d", name, n, dec_probe_err[slot],
                            dv_dec_cases[n].err));
      end
    end
    for (int t = 0; t < NumThresholds; t++)
      env.coverage.anomaly(mode[2*t+:2], distance[t], recon[t]);
    dv_compared++;
  end
  $display("dec_vectors: %s, mode %b: %0d frames compared, %0d differences", name, mode,
           dv_frame_count, mismatches);
endtask

// settings of a set and its mode, written in the configuration state
task automatic dv_configure(input string suffix, input logic [3:0] mode, input bit first);
  bz_cfg_t cfg;
  cfg = env.chain.cfg;
  if (bz_model_params::load_settings({dv_dir, "/settings", (suffix == "_full") ? "" : suffix,
                                      ".txt"}, cfg) != dv_frame_count ||
      bz_model_params::load_settings({dv_dir, "/settings_dec.txt"}, cfg) != dv_frame_count)
    $fatal(1, "dec_vectors: settings of set%s incomplete", suffix);
  if (!first) env.leave_run();
  env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
  env.write_anomaly_mode(mode);
  if (env.chain.cfg.dec_conv_shift != cfg.dec_conv_shift || env.chain.cfg.anomaly_mode != mode)
    $fatal(1, "dec_vectors: settings did not reach the chain model");
endtask

task automatic test_dec_vectors();
  logic [3:0] modes[4];
  string set_suffixes[2] = '{"_zero", "_odd"};
  int order[$];
  int low;
  int high;
  int window;
  planned_cycles = 900_000;
  env.ro_rx.ready_percent = 100;
  dv_dir = cases_dir();
  if (!env.params.load_hex({dv_dir, "/params.hex"})) $fatal(1, "dec_vectors: params.hex incomplete");
  if (!env.params.load_dec_hex({dv_dir, "/dec_params.hex"}))
    $fatal(1, "dec_vectors: dec_params.hex incomplete");
  dv_frame_count = load_frames({dv_dir, "/frames.hex"}, dv_frames);
  if (dv_frame_count < 200) $fatal(1, "dec_vectors: %0d frames in frames.hex", dv_frame_count);
  dv_load_set("");

  // each field of ANOMALY_MODE in each mode, the decoder enabled in every pass
  modes[0] = {2'(ModeReconstruction), 2'(ModeDistance)};
  modes[1] = {2'(ModeEither), 2'(ModeReconstruction)};
  modes[2] = {2'(ModeBoth), 2'(ModeEither)};
  modes[3] = {2'(ModeDistance), 2'(ModeBoth)};
  prepare_both();
  dv_configure("", modes[0], 1'b1);
  env.enter_run();
  env.start_frames(env.now() + 40);
  env.wait_until(env.now() + 44);
  dec_probe_on = 1'b1;
  foreach (modes[m]) begin
    if (m > 0) begin
      env.leave_run();
      env.write_anomaly_mode(modes[m]);
      env.enter_run();
    end
    dv_pass("set", modes[m]);
  end

  // thresholds one below and equal to the err and score of chosen frames: the frames of
  // the median and the largest err, and of the median and third-quartile score; every
  // threshold is used one below and equal in one of the four passes
  for (int n = 0; n < dv_frame_count; n++) order.push_back(n);
  order.sort() with (dv_dec_cases[item].err);
  low  = order[dv_frame_count/2];
  high = order[dv_frame_count-1];
  for (int pass = 0; pass < 4; pass++) begin
    int err_frame;
    int score_frame;
    order.sort() with (dv_cases[item].score);
    err_frame = (pass < 2) ? low : high;
    score_frame = (pass < 2) ? order[dv_frame_count/2] : order[3*dv_frame_count/4];
    if (pass < 2) begin
      dv_rthr = '{dv_dec_cases[err_frame].err - 1, dv_dec_cases[err_frame].err};
      dv_thr = '{dv_cases[score_frame].score - 1, dv_cases[score_frame].score};
    end else begin
      dv_rthr = '{dv_dec_cases[err_frame].err, dv_dec_cases[err_frame].err - 1};
      dv_thr = '{dv_cases[score_frame].score, dv_cases[score_frame].score - 1};
    end
    env.leave_run();
    for (int t = 0; t < NumThresholds; t++) begin
      dv_load_threshold(DecParamSpaceBase + DecRthrBase + 2 * t, dv_rthr[t]);
      dv_load_threshold(ParamScoreThrBase + 2 * t, dv_thr[t]);
    end
    env.write_anomaly_mode((pass % 2 == 0) ? {2'(ModeDistance), 2'(ModeReconstruction)} :
                                             {2'(ModeReconstruction), 2'(ModeDistance)});
    env.enter_run();
    $display("dec_vectors: RTHR %0d and %0d at frame %0d, THR %0d and %0d at frame %0d",
             dv_rthr[0], dv_rthr[1], err_frame, dv_thr[0], dv_thr[1], score_frame);
    dv_pass($sformatf("thresholds %0d", pass), env.chain.cfg.anomaly_mode);
  end

  // thresholds of the NumPy files again, then the sets with other encoder shifts
  env.leave_run();
  begin
    bz_model_params numpy_words;
    numpy_words = new();
    void'(numpy_words.load_hex({dv_dir, "/params.hex"}));
    void'(numpy_words.load_dec_hex({dv_dir, "/dec_params.hex"}));
    for (int t = 0; t < NumThresholds; t++) begin
      dv_load_threshold(DecParamSpaceBase + DecRthrBase + 2 * t, numpy_words.rthr(t));
      dv_load_threshold(ParamScoreThrBase + 2 * t, numpy_words.thr(t));
    end
  end
  dv_thr  = '{-1, -1};
  dv_rthr = '{-1, -1};
  foreach (set_suffixes[i]) begin
    dv_load_set(set_suffixes[i]);
    dv_configure(set_suffixes[i], modes[1], 1'b1);
    env.enter_run();
    dv_pass({"set", set_suffixes[i]}, modes[1]);
    env.leave_run();
  end

  // full-scale decoder words by deposit in the configuration state, copied by the sweep
  dv_load_set("_full");
  if (!env.params.load_dec_hex({dv_dir, "/dec_params_full.hex"}))
    $fatal(1, "dec_vectors: dec_params_full.hex incomplete");
  window = env.open_loose();
  deposit_dec_golden();
  dv_configure("_full", modes[2], 1'b1);
  env.wait_cycles(2 * ScrubRoundCycles);
  env.close_loose(window);
  env.enter_run();
  dv_pass("set_full", modes[2]);

  env.wait_cycles(100);
  $display("dec_vectors: %0d frames compared with NumPy, %0d decoder slots with the model",
           dv_compared, dec_probe_slots);
  if (dv_compared < 11 * dv_frame_count) env.error("not every pass compared every vector");
  pass_or_fail(11 * dv_frame_count, 0);
endtask
