// NumPy vector sets against the block
task automatic test_vectors();
  string set_names[3] = '{"", "_zero", "_odd"};
  bz_model_frame frames[$];
  bz_case_expect cases[$];
  bz_cfg_t cfg;
  string dir;
  int frame_count;
  int first_slot;
  int compared;
  int mismatches;
  logic [127:0] seen[int];
  trig_frame_t model_frames[int];
  logic [127:0] capture;
  logic [15:0] threshold_words[$];
  logic [15:0] readback[$];
  logic [7:0] settings[$];
  bit ok;
  frame_vector_t raws[$];
  int accepted[$];
  logic [31:0] record[$];
  logic [31:0] records[$][$];
  int data_records;
  longint last_cycle;

  planned_cycles = 400_000;
  dir = cases_dir();
  if (!env.params.load_hex({dir, "/params.hex"})) $fatal(1, "vectors: params.hex incomplete");
  frame_count = load_frames({dir, "/frames.hex"}, frames);
  if (frame_count < 200) $fatal(1, "vectors: %0d frames in frames.hex", frame_count);
  if (load_raw({dir, "/raw.hex"}, raws) != frame_count)
    $fatal(1, "vectors: raw.hex does not match frames.hex");

  // thresholds go in over i2c, so the golden copy starts with them cleared
  for (int i = 0; i < 4; i++) begin
    threshold_words.push_back(env.params.words[ParamScoreThrBase+i]);
    env.params.words[ParamScoreThrBase+i] = '0;
  end
  prepare();

  // loads in the configuration state, mirrored in the register model
  begin
    logic [7:0] data[$];
    data = {8'(ParamScoreThrBase), 8'(ParamScoreThrBase >> 8)};
    foreach (threshold_words[i]) begin
      data.push_back(threshold_words[i][7:0]);
      data.push_back(threshold_words[i][15:8]);
    end
    env.reg_write(RegParamAddr, data);
  end
  foreach (threshold_words[i]) begin
    if (env.params.words[ParamScoreThrBase+i] != threshold_words[i])
      $fatal(1, "vectors: register model did not take threshold word %0d", i);
  end
  env.i2c.read_words(ParamScoreThrBase - 4, 8, readback, ok);
  if (!ok || readback.size() != 8) env.error("parameter readback not acknowledged");
  foreach (readback[i]) begin
    if (readback[i] !== env.params.words[ParamScoreThrBase-4+i])
      env.error($sformatf(
                "readback of word %0d is %h expected %h",
                ParamScoreThrBase - 4 + i,
                readback[i],
                env.params.words[ParamScoreThrBase-4+i]
                ));
  end

  env.ro_rx.ready_percent = 100;
  foreach (set_names[set]) begin
    cfg = env.chain.cfg;
    cases.delete();
    if (bz_model_params::load_settings(
            {dir, "/settings", set_names[set], ".txt"}, cfg
        ) != frame_count || load_expected(
            {dir, "/expected", set_names[set], ".txt"}, cases
        ) != frame_count)
      $fatal(1, "vectors: set%s does not match frames.hex", set_names[set]);

    // shifts of the set, written in the configuration state. Each byte takes effect in the
    // block as it arrives but in the model at the end of the transfer, so the latents of
    // frames in flight meanwhile are left open (these frames are suspect anyway).
    if (set > 0) begin
      env.loose_first.push_back(env.relative(env.now()));
      env.loose_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
      env.leave_run();
    end
    settings = bz_model_params::settings_bytes(cfg, 8'd64);
    env.reg_write(RegLatency, settings);
    if (set > 0) env.loose_last[env.loose_last.size()-1] = env.relative(env.now()) + 8;
    if (env.chain.cfg.act_shift != cfg.act_shift || env.chain.cfg.dense_shift != cfg.dense_shift)
      $fatal(1, "vectors: settings did not reach the chain model");
    env.enter_run();
    if (set == 0) begin
      env.start_frames(env.now() + 40);
      env.wait_until(env.now() + 44);
    end

    // one vector per slot after a short run-in
    first_slot = env.slot_number + 8;
    foreach (frames[n]) begin
      bz_slot vector;
      vector = new();
      vector.frame = 1'b1;
      vector.fault = FaultNone;
      for (int c = 0; c < NumChannels; c++) vector.samples[12*c+:12] = frames[n].x[c];
      env.forced[first_slot+n] = vector;
    end

    // in the first set every eighth vector is accepted at L = 64 over a ready link. A data
    // record takes 27 cycles, so one accept in 32 cycles keeps throttle low.
    if (set == 0) begin
      for (int n = 0; n < frame_count; n += 8) begin
        env.command(first_slot + n + 64, FcAccept, n % 4);
        accepted.push_back(n);
      end
    end

    // own capture of both links, trigger frames keyed by slot
    last_cycle = env.cycle_of(first_slot + frame_count + 100, 3);
    while (env.now() < last_cycle || (records.size() < accepted.size() &&
                                      env.now() < last_cycle + 2000)) begin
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
        capture[127-32*int'((relative-35)%4)-:32] = vif.trig_data;
        if ((relative - 35) % 4 == 3) begin
          if (!env.chain.throttle_known((relative - 35) / 4))
            env.error($sformatf("model frame of slot %0d not final", (relative - 35) / 4));
          seen[int'((relative-35)/4)] = capture;
          model_frames[int'((relative-35)/4)] = env.chain.frame((relative - 35) / 4);
        end
      end
    end

    compared   = 0;
    mismatches = 0;
    foreach (frames[n]) begin
      int slot = first_slot + n;
      logic [127:0] frame;
      trig_frame_t model;
      logic [127:0] expected;
      if (!seen.exists(slot)) begin
        env.error($sformatf("set%s vector %0d: no trigger frame", set_names[set], n));
        continue;
      end
      frame = seen[slot];
      model = model_frames[slot];

      // NumPy fields with the slot's own tag, no suspect and no throttle
      expected = cases[n].frame;
      expected[125:118] = model[125:118];
      expected = bz_trig_builder::with_throttle(expected, 1'b0);
      if (frame !== expected) begin
        mismatches++;
        if (mismatches <= 10)
          env.error($sformatf(
                    "set%s vector %0d slot %0d: frame %h, NumPy %h",
                    set_names[set],
                    n,
                    slot,
                    frame,
                    expected
                    ));
      end
      if (frame !== model)
        env.error($sformatf("set%s vector %0d: frame %h, model %h", set_names[set], n, frame, model
                  ));
      if (model !== expected)
        env.error(
            $sformatf(
            "set%s vector %0d: model %h and NumPy %h disagree", set_names[set], n, model, expected
            ));
      compared++;
    end
    $display("vectors: set%s %0d of %0d frames compared, %0d differ from NumPy", set_names[set],
             compared, frame_count, mismatches);
    if (compared < frame_count) env.error("not every vector was compared");
  end

  // raw values of the accepted vectors against NumPy
  data_records = 0;
  foreach (records[k]) begin
    int n;
    if (k >= accepted.size()) begin
      env.error($sformatf("record %0d was not expected", k));
      break;
    end
    n = accepted[k];
    if (records[k].size() != RecordWords || records[k][0] !== {RecData, 4'd0, 24'(k)}) begin
      env.error($sformatf("record %0d: %0d words, header %h", k, records[k].size(), records[k][0]));
      continue;
    end
    for (int w = 0; w < 24; w++) begin
      if (records[k][2+w] !== raws[n][32*w+:32])
        env.error($sformatf(
                  "record %0d of vector %0d: raw word %0d is %h, NumPy %h",
                  k,
                  n,
                  w,
                  records[k][2+w],
                  raws[n][32*w+:32]
                  ));
    end
    data_records++;
  end
  $display("vectors: %0d of %0d accepted vectors read out and compared", data_records,
           accepted.size());
  if (data_records != accepted.size()) env.error("not every accepted vector was read out");
  if (env.chain.readout.pending_records() != 0) env.error("records still expected by the model");
  pass_or_fail(3 * frame_count, accepted.size());
endtask
