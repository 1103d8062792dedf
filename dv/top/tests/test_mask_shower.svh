// digitizer showers with fixed dead and saturated channels, all of them masked

task automatic test_mask_shower();
  localparam int ShowerSlots = 2400;
  localparam int DeadChannels = 3;
  localparam int SaturatedChannels = 3;
  localparam int Latency = 64;
  localparam logic [3:0] ShowerMode = {ModeEither, ModeDistance};
  bz_rng rng;
  int dead[$];
  int saturated[$];
  logic [NumChannels-1:0] mask;
  logic [127:0] capture;
  logic [31:0] record[$];
  logic [31:0] records[$][$];
  frame_vector_t accepted_raw[int];
  int accepted[$];
  bit accepted_slot[int];
  int first_slot;
  int last_slot;
  int data_frames;
  int esum_equal;
  int saturated_frames;
  int shown_gone;
  int raw_kept;
  int extra[NumCounters];
  int indices[$];

  planned_cycles = 400_000;
  rng = new(seed * 7 + 9);
  env.ro_rx.ready_percent = 80;

  // fixed channels of the digitizer, dead ones at 0 and saturated ones at 4095 in every frame
  mask = '0;
  while (dead.size() + saturated.size() < DeadChannels + SaturatedChannels) begin
    int channel = int'(rng.below(NumChannels));
    if (mask[channel]) continue;
    mask[channel] = 1'b1;
    if (dead.size() < DeadChannels) dead.push_back(channel);
    else saturated.push_back(channel);
  end
  $display("mask_shower: dead channels %p, saturated channels %p, DEAD_MASK %h", dead,
           saturated, mask);
  for (int slot = 0; slot < ShowerSlots + 40; slot++) begin
    bz_slot planned;
    planned = new();
    env.digitizer.plan(planned);
    foreach (dead[i]) planned.samples[12*dead[i]+:12] = 12'h000;
    foreach (saturated[i]) planned.samples[12*saturated[i]+:12] = 12'hFFF;
    env.forced[slot] = planned;
  end

  // drawn words in both stores, settings, mode and mask before the run state and the lock
  env.params.draw_decoder(seed * 7 + 6);
  prepare_both();
  env.write_settings(Latency);
  env.write_anomaly_mode(ShowerMode);
  write_dead_mask(mask);
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  dec_probe_on = 1'b1;

  // accepts at least twelve slots apart, so that none is dropped
  first_slot = Latency + 8;
  last_slot = ShowerSlots;
  for (int slot = first_slot; slot < last_slot; slot += 12 + int'(rng.below(12))) begin
    env.command(slot, FcAccept, int'(rng.below(4)));
    accepted.push_back(slot - Latency);
    accepted_slot[slot-Latency] = 1'b1;
  end

  // each data frame against the model, and its energy sum against the one with the
  // saturated channels counted
  data_frames = 0;
  esum_equal = 0;
  saturated_frames = 0;
  shown_gone = 0;
  while (env.now() < env.cycle_of(last_slot + 12, 3) || (records.size() < accepted.size() &&
                                                          env.now() <
                                                          env.cycle_of(last_slot + 500, 3))) begin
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
      if ((relative - 35) % 4 == 3 && env.chain.history.exists(slot)) begin
        bz_enc_result result;
        longint counted;
        longint saturated_energy;
        result = env.chain.history[slot].enc;
        if (accepted_slot.exists(slot)) accepted_raw[slot] = env.chain.history[slot].raw;
        if (capture[127:126] == TrigHeaderData) begin
          data_frames++;
          saturated_energy = 0;
          foreach (saturated[i]) saturated_energy += result.e[saturated[i]];
          counted = clamp((result.esum_raw + saturated_energy) >>> env.chain.cfg.esum_shift, 0,
                          1023);
          if (longint'(capture[19:10]) == result.esum) esum_equal++;
          else
            env.error($sformatf("mask_shower slot %0d: energy sum %0d, model %0d", slot,
                                capture[19:10], result.esum));
          if (saturated_energy > 0) saturated_frames++;
          if (longint'(capture[19:10]) == result.esum && counted != result.esum) shown_gone++;
        end
      end
    end
  end
  env.drain(20_000);

  // raw values of the masked channels in the records, the saturated ones not 0
  raw_kept = 0;
  foreach (records[k]) begin
    int slot;
    bit kept;
    frame_vector_t vector;
    if (k >= accepted.size()) begin
      env.error($sformatf("mask_shower: record %0d was not expected", k));
      break;
    end
    slot = accepted[k];
    if (!accepted_raw.exists(slot) || records[k].size() != RecordWords) begin
      env.error($sformatf("mask_shower: record %0d of slot %0d not checked", k, slot));
      continue;
    end
    for (int w = 0; w < 24; w++) vector[32*w+:32] = records[k][2+w];
    kept = 1'b1;
    foreach (dead[i]) begin
      if (vector[12*dead[i]+:12] != accepted_raw[slot][12*dead[i]+:12]) kept = 1'b0;
    end
    foreach (saturated[i]) begin
      if (vector[12*saturated[i]+:12] != accepted_raw[slot][12*saturated[i]+:12] ||
          vector[12*saturated[i]+:12] == 0)
        kept = 1'b0;
    end
    if (kept) raw_kept++;
    else env.error($sformatf("mask_shower: record of slot %0d changes a masked raw value", slot));
  end

  $display("mask_shower: %0d data frames, %0d energy sums equal to the model, %0d with saturated energy, %0d showing the masked saturated channels gone from the sum",
           data_frames, esum_equal, saturated_frames, shown_gone);
  $display("mask_shower: %0d of %0d records keep the raw values of the masked channels",
           raw_kept, accepted.size());
  if (shown_gone == 0) env.error("no frame shows a masked saturated channel gone from the sum");
  if (records.size() != accepted.size() || raw_kept != accepted.size())
    env.error($sformatf("mask_shower: %0d records, %0d accepted", records.size(), accepted.size()));

  foreach (extra[i]) extra[i] = 0;
  indices = {CntFramingErrors, CntAccepts, CntDroppedAccepts, CntSuspectFrames, CntParityHits,
             CntDecParityHits, CntRefusedWrites, CntLostRecords, CntTmrCorrected};
  env.check_counters(indices, extra);
  pass_or_fail(ShowerSlots, accepted.size());
endtask
