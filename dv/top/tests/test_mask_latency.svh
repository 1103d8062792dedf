// dead-channel masks, bit c for channel c at grid row c / 8 and column c % 8
function automatic logic [NumChannels-1:0] mask_of(input int channels[$]);
  logic [NumChannels-1:0] mask;
  mask = '0;
  foreach (channels[i]) mask[channels[i]] = 1'b1;
  return mask;
endfunction

function automatic bit mask_channel_live(input logic [NumChannels-1:0] mask, input int row,
                                         input int column);
  if (row < 0 || row >= GridSize || column < 0 || column >= GridSize) return 1'b0;
  return !mask[GridSize*row+column];
endfunction

function automatic int mask_live_neighbors(input logic [NumChannels-1:0] mask,
                                           input int channel);
  int row;
  int column;
  row = channel / GridSize;
  column = channel % GridSize;
  return int'(mask_channel_live(mask, row - 1, column)) +
      int'(mask_channel_live(mask, row + 1, column)) +
      int'(mask_channel_live(mask, row, column - 1)) +
      int'(mask_channel_live(mask, row, column + 1));
endfunction

// eight distinct channels
function automatic logic [NumChannels-1:0] mask_random(bz_rng rng);
  logic [NumChannels-1:0] mask;
  mask = '0;
  while ($countones(mask) < 8) mask[rng.below(NumChannels)] = 1'b1;
  return mask;
endfunction

// DEAD_MASK0 to DEAD_MASK7 in one transfer, as a setting under traffic
task automatic mask_write(input logic [NumChannels-1:0] mask);
  logic [7:0] data[$];
  for (int row = 0; row < GridSize; row++) data.push_back(mask[GridSize*row+:GridSize]);
  env.write_setting(RegDeadMask, data);
  if (env.chain.cfg.dead_mask !== mask)
    env.error($sformatf("DEAD_MASK %h written, the chain model runs %h", mask,
                        env.chain.cfg.dead_mask));
endtask

// Both stores deposited during reset, then the settings, SHAPE, ANOMALY_MODE and DEAD_MASK,
// and the run state before the first frame. A shape other than the reset one has 0 in the
// words it does not read.
task automatic mask_bring_up(input logic [15:0] shape, input logic [3:0] mode,
                             input logic [NumChannels-1:0] mask);
  bz_shape_t fields;
  fields = bz_shape_t'(shape[ShapeWidth-1:0]);
  env.params.draw_decoder(seed * 7 + 6);
  env.params.zero_unread(fields);
  prepare_both();
  env.write_settings(64);
  env.write_shape(shape);
  env.write_anomaly_mode(mode);
  mask_write(mask);
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
endtask

// masks of the mask tests: corners and edges, with rows 1 and 6 holding a channel whose
// lower or upper neighbor is in another word; four masked neighbors around channel 27
// (n = 0), a masked pair at a corner (n = 1 and 2) and channels 14 and 45 with four live
// neighbors; row 4 whole, a pair across words 0 and 1 and a pair on the bottom edge
function automatic logic [NumChannels-1:0] mask_corners_edges();
  int channels[$];
  channels = {0, 3, 7, 9, 24, 39, 50, 56, 60, 63};
  return mask_of(channels);
endfunction

function automatic logic [NumChannels-1:0] mask_clusters();
  int channels[$];
  channels = {0, 1, 14, 19, 26, 27, 28, 35, 45};
  return mask_of(channels);
endfunction

function automatic logic [NumChannels-1:0] mask_row_pairs();
  int channels[$];
  channels = {32, 33, 34, 35, 36, 37, 38, 39, 10, 18, 58, 59};
  return mask_of(channels);
endfunction

// suspect bit of every data frame, and type and raw-suspect bit of every record, seen at
// the ports, by slot and by event number
bit mask_watch;
bit mask_data_frame;
bit mask_suspect[longint];
bit mask_raw_suspect[int];
logic [3:0] mask_record_kind[int];

always @(negedge clk) begin
  if (mask_watch && env.lock_cycle >= 0 && env.now() > env.reset_until &&
      vif.trig_valid === 1'b1) begin
    longint relative;
    relative = env.relative(env.now()) - longint'(TriggerLatency) - 3;
    if (relative >= 0 && relative % 4 == 0)
      mask_data_frame = vif.trig_data[31:30] == TrigHeaderData;
    if (relative >= 0 && relative % 4 == 3 && mask_data_frame)
      mask_suspect[relative/4] = vif.trig_data[9];
  end
end

always @(posedge clk) begin
  if (mask_watch && vif.rst_n === 1'b1 && vif.ro_valid === 1'b1 && vif.ro_ready === 1'b1 &&
      vif.ro_first === 1'b1) begin
    mask_record_kind[int'(vif.ro_data[23:0])] = vif.ro_data[31:28];
    if (vif.ro_data[31:28] == RecData) mask_raw_suspect[int'(vif.ro_data[23:0])] = vif.ro_data[27];
  end
end

localparam int MaskLatencySlots = 2000;
localparam int MaskShortSlots = 200;

// Word 0 of every trigger frame seen at the port, which must come 32 cycles after word 3
// of its slot and follow the frame of the slot before.
bit ml_watch;
longint ml_last_slot = -1;
int unsigned ml_frames;
int unsigned ml_misplaced;

always @(negedge clk) begin
  if (ml_watch && env.lock_cycle >= 0 && env.now() > env.reset_until &&
      vif.trig_first === 1'b1) begin
    longint offset;
    offset = env.relative(env.now()) - 3 - longint'(TriggerLatency);
    if (offset < 0 || offset % 4 != 0) begin
      ml_misplaced++;
      env.error($sformatf("trigger word 0 %0d cycles after lock, off the 32-cycle grid",
                          env.relative(env.now())));
    end else begin
      if (offset / 4 != ml_last_slot + 1)
        env.error($sformatf("frame of slot %0d follows that of slot %0d", offset / 4,
                            ml_last_slot));
      ml_last_slot = offset / 4;
      ml_frames++;
    end
  end
end

// Every fourth complete slot in the run state is encoded by the model with the mask in use
// and with none, so that a run shows how many of its frames the mask changes.
logic [767:0] ml_samples[longint];
bit ml_present[longint];
int unsigned ml_compared;
int unsigned ml_changed;

function automatic logic [ErrWidth+117:10] ml_outputs(input bz_cfg_t cfg, input longint slot);
  bz_model_frame frame;
  bz_enc_result result;
  frame = new();
  for (int c = 0; c < NumChannels; c++) frame.x[c] = ml_samples[slot][12*c+:12];
  result = bz_encoder_model::encode(env.params, cfg, frame);
  return {ErrWidth'(result.err), result.anomaly, result.latent_bits(), 10'(result.esum)};
endfunction

always @(posedge clk) begin
  if (ml_watch && env.lock_cycle >= 0 && env.now() >= env.inputs_from &&
      env.relative(env.now()) >= 0) begin
    longint relative;
    longint slot;
    int phase;
    relative = env.relative(env.now());
    slot = relative / 4;
    phase = int'(relative % 4);
    if (phase == 0) begin
      ml_samples[slot] = '0;
      ml_present[slot] = 1'b1;
    end
    if (ml_samples.exists(slot)) begin
      ml_samples[slot][192*phase+:192] = vif.fe_data;
      if (vif.fe_valid !== 1'b1 || vif.fe_first !== (phase == 0)) ml_present[slot] = 1'b0;
      if (phase == 3) begin
        if (ml_present[slot] && slot % 4 == 0 && env.chain.cfg.run &&
            env.chain.cfg.dead_mask != '0) begin
          bz_cfg_t unmasked;
          unmasked = env.chain.cfg;
          unmasked.dead_mask = '0;
          ml_compared++;
          if (ml_outputs(env.chain.cfg, slot) != ml_outputs(unmasked, slot)) ml_changed++;
        end
        ml_samples.delete(slot);
        ml_present.delete(slot);
      end
    end
  end
end

// runs in the order made: shape, mask, first and last slot, and the slots the mask changed
logic [15:0] ml_shapes[$];
logic [NumChannels-1:0] ml_masks[$];
longint ml_first[$];
longint ml_last[$];
int unsigned ml_run_compared[$];
int unsigned ml_run_changed[$];

// a run of the given number of slots with one shape and mask, entered from the
// configuration state after the first run
task automatic ml_run(input logic [15:0] shape, input logic [NumChannels-1:0] mask,
                      input int slots);
  longint first;
  int unsigned compared;
  int unsigned changed;
  if (ml_shapes.size() > 0) begin
    env.leave_run();
    env.write_shape(shape);
    mask_write(mask);
    env.enter_run();
  end
  first = env.relative(env.now()) / 4 + 1;
  compared = ml_compared;
  changed = ml_changed;
  env.wait_until(env.cycle_of(int'(first + slots), 0));
  ml_shapes.push_back(shape);
  ml_masks.push_back(mask);
  ml_first.push_back(first);
  ml_last.push_back(first + slots - 1);
  ml_run_compared.push_back(ml_compared - compared);
  ml_run_changed.push_back(ml_changed - changed);
endtask

task automatic test_mask_latency();
  bz_rng rng;
  int indices[$];
  int long_runs;
  logic [15:0] stride1;
  logic [NumChannels-1:0] corners_edges;
  logic [NumChannels-1:0] clusters;
  logic [NumChannels-1:0] row_pairs;
  logic [4:0] live_seen;
  logic [GridSize-1:0] rows_seen;
  logic [GridSize-1:0] columns_seen;
  bit next_word_seen;
  rng = new(seed + 4100);
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 100;
  stride1 = shape_value(1, 2, 16, 8);

  corners_edges = mask_corners_edges();
  clusters = mask_clusters();
  row_pairs = mask_row_pairs();

  // the reset shape reads every word, so the stride-1 runs also meet random words they do
  // not read
  mask_bring_up(16'(ShapeReset), {2'(ModeEither), 2'(ModeReconstruction)}, corners_edges);
  ml_watch = 1'b1;
  dec_probe_on = 1'b1;
  ml_run(16'(ShapeReset), corners_edges, MaskLatencySlots);
  ml_run(16'(ShapeReset), clusters, MaskLatencySlots);
  ml_run(16'(ShapeReset), row_pairs, MaskLatencySlots);
  ml_run(stride1, mask_random(rng), MaskLatencySlots);
  ml_run(stride1, corners_edges | clusters, MaskLatencySlots);

  // every channel masked, so every activation is 0, and the mask cleared again
  ml_run(stride1, '1, MaskShortSlots);
  ml_run(16'(ShapeReset), '0, MaskShortSlots);
  env.wait_cycles(200);

  // each run ended in the run state, every slot of it with its frame at 32 cycles
  long_runs = 0;
  foreach (ml_shapes[i]) begin
    $display("mask_latency: SHAPE %h DEAD_MASK %h, slots %0d to %0d, the mask changes %0d of %0d frames sampled",
             ml_shapes[i], ml_masks[i], ml_first[i], ml_last[i], ml_run_changed[i],
             ml_run_compared[i]);
    if (ml_last[i] - ml_first[i] + 1 >= MaskLatencySlots && ml_masks[i] != '0) long_runs++;
    if (ml_last[i] > ml_last_slot)
      env.error($sformatf("run %0d: slot %0d ran but the last frame seen is of slot %0d", i,
                          ml_last[i], ml_last_slot));
    if (ml_masks[i] != '0 && ml_run_changed[i] == 0)
      env.error($sformatf("run %0d: DEAD_MASK %h changes none of %0d frames in the model", i,
                          ml_masks[i], ml_run_compared[i]));
  end
  // the masks reach every n from 0 to 4, every row and column, and a live lower neighbor
  // in the next word
  live_seen = '0;
  rows_seen = '0;
  columns_seen = '0;
  next_word_seen = 1'b0;
  foreach (ml_masks[i]) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (!ml_masks[i][c]) continue;
      live_seen[mask_live_neighbors(ml_masks[i], c)] = 1'b1;
      rows_seen[c/GridSize] = 1'b1;
      columns_seen[c%GridSize] = 1'b1;
      if ((c / GridSize) % 2 == 1 && mask_channel_live(ml_masks[i], c / GridSize + 1, c % GridSize))
        next_word_seen = 1'b1;
    end
  end
  if (live_seen != '1 || rows_seen != '1 || columns_seen != '1 || !next_word_seen)
    env.error($sformatf("the masks give n %b, rows %b, columns %b, next word %b", live_seen,
                        rows_seen, columns_seen, next_word_seen));
  if (long_runs != 5)
    env.error($sformatf("%0d masked runs of %0d slots, 5 expected", long_runs, MaskLatencySlots));
  if (ml_frames < 5 * MaskLatencySlots + 2 * MaskShortSlots)
    env.error($sformatf("only %0d frames seen", ml_frames));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntGoldenCorrected,
             CntGoldenUncorrectable, CntDecGoldenCorrected, CntDecGoldenUncorrectable,
             CntRefusedWrites, CntTmrCorrected};
  env.check_counters(indices);
  $display("mask_latency: %0d runs, %0d masked over %0d slots, %0d frames at 32 cycles, %0d misplaced, %0d decoder slots compared (%0d differ)",
           ml_shapes.size(), long_runs, MaskLatencySlots, ml_frames, ml_misplaced,
           dec_probe_slots, dec_probe_mismatches);
  if (dec_probe_mismatches != 0)
    env.error($sformatf("%0d decoder slots differ from the model", dec_probe_mismatches));
  pass_or_fail(5 * MaskLatencySlots, 0);
endtask
