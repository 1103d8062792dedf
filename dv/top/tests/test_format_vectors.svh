// NumPy format sets against the block: latent widths, the half link and the reset format

int unsigned fv_compared;
int unsigned fv_mismatches;
int unsigned fv_model_mismatches;
int unsigned fv_half_frames;

// Settings of a case set as scripts/gen_cases.py writes them, the format fields included
// (latent_bits holds W in bits, link_half 0 or 1). Returns the frame count, -1 when the file
// is missing or a line is unreadable or unknown.
function automatic int format_settings(input string path, ref bz_cfg_t cfg);
  int fd;
  int frames;
  int value;
  bit [NumChannels-1:0] mask;
  string line;
  string name;
  fd = $fopen(path, "r");
  if (fd == 0) return -1;
  frames = 0;
  while (!$feof(fd)) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() == 0 || line[0] == "#" || $sscanf(line, "%s", name) != 1) continue;
    if (name == "dead_mask") begin
      if ($sscanf(line, "%s %h", name, mask) != 2) frames = -1;
      cfg.dead_mask = mask;
      continue;
    end
    if ($sscanf(line, "%s %d", name, value) != 2) begin
      frames = -1;
      continue;
    end
    case (name)
      "act_shift": cfg.act_shift = 5'(value);
      "conv_shift": cfg.conv_shift = 5'(value);
      "dense_shift": cfg.dense_shift = 5'(value);
      "esum_shift": cfg.esum_shift = 4'(value);
      "dec_dense_shift": cfg.dec_dense_shift = 5'(value);
      "dec_conv_shift": cfg.dec_conv_shift = 5'(value);
      "anomaly_mode": cfg.anomaly_mode = 4'(value);
      "conv_stride": cfg.shape.conv_stride = (value == 2);
      "conv_filters": cfg.shape.conv_filters = FilterCountWidth'(value - 1);
      "latents": cfg.shape.latents = LatentCountWidth'(value - 1);
      "dec_filters": cfg.shape.dec_filters = FilterCountWidth'(value - 1);
      "latent_bits": cfg.shape.latent_bits = LatentBitsWidth'(LatentWidth - value);
      "link_half": cfg.shape.link_half = (value != 0);
      "frames": if (frames >= 0) frames = value;
      default: frames = -1;
    endcase
  end
  $fclose(fd);
  return frames;
endfunction

// a link-word frame as the frame it carries, half frames in bits 63:0
function automatic logic [127:0] fv_frame_of(input logic [127:0] words, input bit half);
  if (!half) return words;
  return {64'd0, words[111:96], words[79:64], words[47:32], words[15:0]};
endfunction

function automatic logic [127:0] fv_words_of(input logic [127:0] frame, input bit half);
  if (!half) return frame;
  return {16'd0, frame[63:48], 16'd0, frame[47:32], 16'd0, frame[31:16], 16'd0, frame[15:0]};
endfunction

// the CRC-8 of the half frame is the full CRC of the frame with 64 zero bits in front
function automatic logic [127:0] fv_with_crc(input logic [127:0] frame);
  logic [127:0] result;
  result = frame;
  result[7:0] = crc8_frame(frame);
  return result;
endfunction

// SHAPE read over i2c, the register model's pointer moved along with the block's
task automatic fv_read_shape(output logic [15:0] value);
  logic [7:0] data[$];
  bit [7:0] none[$];
  bit [7:0] mirrored[$];
  env.reg_read(RegShape, 2, data);
  env.regs.i2c_write(RegShape, none);
  env.regs.i2c_read(2, mirrored);
  value = (data.size() == 2) ? {data[1], data[0]} : 'x;
endtask

// every vector of a set once: link words, the fields they carry, rebuilt grids and err
// against NumPy, and the model's results against NumPy
task automatic fv_pass(input string name, input bz_cfg_t cfg, ref bz_model_frame frames[$],
                       ref bz_case_expect cases[$], ref bz_dec_expect dec_cases[$]);
  logic [127:0] seen[int];
  logic [127:0] capture;
  logic [7:0] tags[int];
  bz_enc_result results[int];
  int first_slot;
  int mismatches;
  int model_mismatches;
  int compared;
  int width;
  int latents;
  int field_base;
  bit half;
  longint last_cycle;
  logic [3:0] mode;

  mode = cfg.anomaly_mode;
  half = cfg.shape.link_half;
  width = LatentWidth - int'(cfg.shape.latent_bits);
  latents = int'(cfg.shape.latents) + 1;
  field_base = half ? 64 : 128;
  first_slot = env.slot_number + 8;
  foreach (frames[n]) begin
    bz_slot vector;
    vector = new();
    vector.frame = 1'b1;
    vector.fault = FaultNone;
    for (int c = 0; c < NumChannels; c++) vector.samples[12*c+:12] = frames[n].x[c];
    env.forced[first_slot+n] = vector;
  end

  // own capture of the four link words of each slot, the tag and the model's result taken
  // from the slot's history while it is there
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
    int wrong;
    logic [127:0] numpy;
    logic [127:0] expected;
    logic [127:0] frame;
    slot = first_slot + n;
    if (!seen.exists(slot) || !tags.exists(slot)) begin
      env.error($sformatf("format_vectors %s vector %0d: no trigger frame", name, n));
      mismatches++;
      continue;
    end

    // NumPy link words: the format's word layout and a good CRC-8 before any change
    numpy = fv_frame_of(cases[n].frame, half);
    if (fv_words_of(numpy, half) !== cases[n].frame || fv_with_crc(numpy) !== numpy)
      $fatal(1, "format_vectors %s vector %0d: NumPy words %h are not a frame of the format",
             name, n, cases[n].frame);

    // the slot's tag, the anomaly bits of the set's mode, no suspect and no throttle
    expected = numpy;
    expected[field_base-3-:8] = tags[slot];
    for (int t = 0; t < NumThresholds; t++)
      expected[field_base-12+t] = dec_cases[n].anomaly[mode[2*t+:2]][t];
    expected[9:8] = 2'b00;
    expected = fv_words_of(fv_with_crc(expected), half);
    wrong = 0;
    if (seen[slot] !== expected) begin
      wrong++;
      if (mismatches < 10)
        env.error($sformatf("format_vectors %s vector %0d slot %0d: link words %h, NumPy %h",
                            name, n, slot, seen[slot], expected));
    end

    // the fields of the frame one by one, for the message
    frame = fv_frame_of(seen[slot], half);
    for (int k = 0; k < NumLatents; k++) begin
      longint value;
      value = 0;
      if (k < latents) begin
        value = longint'(frame[20+width*k+:6] & ((6'd1 << width) - 1));
        if (value >= (longint'(1) << (width - 1))) value -= longint'(1) << width;
      end
      if (value != cases[n].latent[k]) begin
        wrong++;
        if (mismatches < 10)
          env.error($sformatf("format_vectors %s vector %0d: latent %0d is %0d, NumPy %0d", name,
                              n, k, value, cases[n].latent[k]));
      end
    end
    numpy = fv_frame_of(expected, half);
    if (frame[field_base-11-:2] !== numpy[field_base-11-:2] ||
        longint'(frame[19:10]) != cases[n].esum) begin
      wrong++;
      if (mismatches < 10)
        env.error($sformatf("format_vectors %s vector %0d: anomaly bits %b esum %0d, NumPy %b %0d",
                            name, n, frame[field_base-11-:2], frame[19:10],
                            numpy[field_base-11-:2], cases[n].esum));
    end

    // rebuilt grid and err, taken by the decoder probes of tb_top
    if (!dec_probe_grid.exists(slot) || !dec_probe_err.exists(slot)) begin
      env.error($sformatf("format_vectors %s vector %0d: decoder not probed", name, n));
      wrong++;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (longint'(dec_probe_grid[slot][ActWidth*c+:ActWidth]) != dec_cases[n].grid[c]) begin
          wrong++;
          if (mismatches < 10)
            env.error($sformatf("format_vectors %s vector %0d: x' of channel %0d is %0d, NumPy %0d",
                                name, n, c, dec_probe_grid[slot][ActWidth*c+:ActWidth],
                                dec_cases[n].grid[c]));
        end
      end
      if (dec_probe_err[slot] != dec_cases[n].err) begin
        wrong++;
        if (mismatches < 10)
          env.error($sformatf("format_vectors %s vector %0d: err %0d, NumPy %0d", name, n,
                              dec_probe_err[slot], dec_cases[n].err));
      end
    end
    if (wrong != 0) mismatches++;

    // the model's latents, score, energy sum, grid and err against NumPy
    if (!results.exists(slot)) begin
      env.error($sformatf("format_vectors %s vector %0d: no model result", name, n));
      model_mismatches++;
    end else begin
      int differ;
      differ = 0;
      foreach (cases[n].latent[k]) if (results[slot].latent[k] != cases[n].latent[k]) differ++;
      if (results[slot].score != cases[n].score || results[slot].distance != cases[n].anomaly)
        differ++;
      if (results[slot].esum_raw != cases[n].esum_raw || results[slot].esum != cases[n].esum)
        differ++;
      foreach (results[slot].recon_grid[c])
        if (results[slot].recon_grid[c] != dec_cases[n].grid[c]) differ++;
      if (results[slot].err != dec_cases[n].err || results[slot].recon != dec_cases[n].recon)
        differ++;
      if (differ != 0) begin
        model_mismatches++;
        if (model_mismatches <= 5)
          env.error($sformatf("format_vectors %s vector %0d: model and NumPy differ in %0d fields",
                              name, n, differ));
      end
    end
    if (half) fv_half_frames++;
    compared++;
  end
  fv_compared += compared;
  fv_mismatches += mismatches;
  fv_model_mismatches += model_mismatches;
  $display("format_vectors: %s, SHAPE %h, W %0d, %s link, mode %b, DEAD_MASK %h: %0d of %0d vectors compared, %0d differ from NumPy, %0d model results unlike NumPy",
           name, 16'(cfg.shape), width, half ? "half" : "full", mode, cfg.dead_mask, compared,
           frames.size(), mismatches, model_mismatches);
endtask

task automatic test_format_vectors();
  // the plain set in the reset format first, then the format sets
  string names[7] = '{"", "full_w4k16", "half_w2k16", "half_w6k5m", "half_w4k8", "half_w3k10",
                      "half_w5k6"};
  // the plain set's settings carry no mode: either for bit 0, reconstruction for bit 1
  localparam logic [3:0] PlainMode = 4'b01_10;
  string dir;
  int indices[$];
  int total;
  planned_cycles = 1_500_000;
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
    logic [15:0] readback;
    string name;
    string suffix;
    int frame_count;
    name = (names[set] == "") ? "plain" : names[set];
    suffix = (names[set] == "") ? "" : {"_", names[set]};

    if (!env.params.load_hex({dir, "/params", suffix, ".hex"}) ||
        !env.params.load_dec_hex({dir, "/dec_params", suffix, ".hex"}))
      $fatal(1, "format_vectors: words of set %s incomplete", name);
    cfg = bz_model_params::default_cfg();
    frame_count = format_settings({dir, "/settings", suffix, ".txt"}, cfg);
    if (names[set] == "") begin
      if (format_settings({dir, "/settings_dec.txt"}, cfg) != frame_count) frame_count = -1;
      cfg.anomaly_mode = PlainMode;
    end
    if (frame_count < 100 || load_frames({dir, "/frames", suffix, ".hex"}, frames) != frame_count ||
        load_expected({dir, "/expected", suffix, ".txt"}, cases) != frame_count ||
        load_dec_expected({dir, "/expected_dec", suffix, ".txt"}, dec_cases) != frame_count)
      $fatal(1, "format_vectors: set %s does not match its %0d frames", name, frame_count);
    if (!decoder_enabled(cfg) || !shape_legal(cfg.shape))
      $fatal(1, "format_vectors: set %s leaves the decoder off or has SHAPE %h refused", name,
             16'(cfg.shape));

    // a bring-up of its own after a hard reset, SHAPE written in the configuration state
    // before the run state and the lock, so every frame of the set is in its format
    dec_probe_on = 1'b0;
    dec_probe_hidden.delete();
    dec_probe_grid.delete();
    dec_probe_err.delete();
    env.forced.delete();
    if (env.lock_cycle >= 0) env.hard_reset(4);
    prepare_both();
    fv_read_shape(readback);
    if (readback !== 16'(ShapeReset))
      env.error($sformatf("format_vectors %s: SHAPE reads %h after the hard reset", name,
                          readback));
    env.write_setting(RegLatency, bz_model_params::settings_bytes(cfg, 8'd64));
    env.write_shape(16'(cfg.shape));
    env.write_anomaly_mode(cfg.anomaly_mode);
    if (cfg.dead_mask != '0) write_dead_mask(cfg.dead_mask);
    fv_read_shape(readback);
    if (readback !== 16'(cfg.shape))
      env.error($sformatf("format_vectors %s: SHAPE reads %h, %h written", name, readback,
                          16'(cfg.shape)));
    if (env.chain.cfg.shape != cfg.shape || env.chain.cfg.anomaly_mode != cfg.anomaly_mode ||
        env.chain.cfg.dense_shift != cfg.dense_shift || env.chain.cfg.dead_mask != cfg.dead_mask)
      $fatal(1, "format_vectors: settings of set %s did not reach the chain model", name);
    env.enter_run();
    env.start_frames(env.now() + 40);
    env.wait_until(env.now() + 44);
    dec_probe_on = 1'b1;
    fv_pass(name, cfg, frames, cases, dec_cases);
    total += frame_count;
    env.wait_cycles(64);

    // no parity hit, golden error, refused write or suspect frame
    env.check_counters(indices);
  end

  $display("format_vectors: %0d vectors of %0d sets compared with NumPy (%0d on the half link), %0d differ, %0d model results unlike NumPy, %0d decoder slots with the model",
           fv_compared, $size(names), fv_half_frames, fv_mismatches, fv_model_mismatches,
           dec_probe_slots);
  if (fv_compared != total) env.error("not every vector of every set was compared");
  if (fv_mismatches != 0 || fv_model_mismatches != 0) env.error("outputs differ from NumPy");
  pass_or_fail(total, 0);
endtask
