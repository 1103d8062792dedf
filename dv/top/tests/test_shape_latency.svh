localparam int ShapeLatencySlots = 2000;

// Word 0 of every trigger frame seen at the port, which must come 32 cycles after word 3
// of its slot and follow the frame of the slot before.
bit sl_watch;
longint sl_last_slot = -1;
int unsigned sl_frames;
int unsigned sl_misplaced;

always @(negedge clk) begin
  if (sl_watch && env.lock_cycle >= 0 && env.now() > env.reset_until &&
      vif.trig_first === 1'b1) begin
    longint offset;
    offset = env.relative(env.now()) - 3 - longint'(TriggerLatency);
    if (offset < 0 || offset % 4 != 0) begin
      sl_misplaced++;
      env.error($sformatf("trigger word 0 %0d cycles after lock, off the 32-cycle grid",
                          env.relative(env.now())));
    end else begin
      if (offset / 4 != sl_last_slot + 1)
        env.error($sformatf("frame of slot %0d follows that of slot %0d", offset / 4,
                            sl_last_slot));
      sl_last_slot = offset / 4;
      sl_frames++;
    end
  end
end

// slots run in each shape, by the order of the runs
logic [15:0] sl_shapes[$];
longint sl_first[$];
longint sl_last[$];

// a run of at least the given number of slots in one shape, the block entering the run
// state with it
task automatic sl_run(input logic [15:0] shape, input int slots);
  longint first;
  if (sl_shapes.size() > 0) begin
    env.leave_run();
    env.write_shape(shape);
    env.enter_run();
  end
  first = env.relative(env.now()) / 4 + 1;
  env.wait_until(env.cycle_of(int'(first + slots), 0));
  sl_shapes.push_back(shape);
  sl_first.push_back(first);
  sl_last.push_back(first + slots - 1);
endtask

task automatic test_shape_latency();
  int indices[$];
  int long_runs;
  logic [15:0] long_shapes[6];
  logic [15:0] short_shapes[11];
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 100;

  // Six shapes of at least 2,000 slots each, the decoder enabled throughout, and short
  // runs between them that bring every field value into the run state once.
  long_shapes = '{
      16'(ShapeReset),
      shape_value(1, 2, 16, 4),
      shape_value(1, 1, 7, 2),
      shape_value(2, 4, 8, 6),
      shape_value(2, 3, 1, 1),
      shape_value(1, 2, 12, 3)
  };
  short_shapes = '{
      shape_value(2, 1, 2, 5),
      shape_value(2, 2, 3, 7),
      shape_value(2, 5, 4, 8),
      shape_value(2, 6, 5, 1),
      shape_value(2, 7, 6, 2),
      shape_value(1, 1, 9, 3),
      shape_value(2, 8, 10, 4),
      shape_value(1, 2, 11, 5),
      shape_value(2, 3, 13, 6),
      shape_value(2, 4, 14, 7),
      shape_value(2, 6, 15, 8)
  };

  // the reset shape reads every word, so later shapes also meet random words they do not read
  bring_up_shape(64, long_shapes[0], {2'(ModeEither), 2'(ModeReconstruction)});
  sl_watch = 1'b1;
  dec_probe_on = 1'b1;
  foreach (long_shapes[i]) begin
    sl_run(long_shapes[i], ShapeLatencySlots);
    for (int j = 2 * i; j < 2 * i + 2 && j < 11; j++) sl_run(short_shapes[j], 64);
  end
  env.wait_cycles(200);

  // each run ended in the run state, every slot of it with its frame at 32 cycles
  long_runs = 0;
  foreach (sl_shapes[i]) begin
    if (sl_last[i] - sl_first[i] + 1 >= ShapeLatencySlots) long_runs++;
    if (sl_last[i] > sl_last_slot)
      env.error($sformatf("SHAPE %h: slot %0d ran but the last frame seen is of slot %0d",
                          sl_shapes[i], sl_last[i], sl_last_slot));
  end
  if (long_runs != 6) env.error($sformatf("%0d shapes ran %0d slots", long_runs, ShapeLatencySlots));
  if (sl_frames < 6 * ShapeLatencySlots)
    env.error($sformatf("only %0d frames seen", sl_frames));
  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntGoldenCorrected,
             CntGoldenUncorrectable, CntDecGoldenCorrected, CntDecGoldenUncorrectable,
             CntRefusedWrites, CntTmrCorrected};
  env.check_counters(indices);
  $display("shape_latency: %0d shapes, %0d of them over %0d slots, %0d frames at 32 cycles, %0d misplaced, %0d decoder slots compared (%0d differ)",
           sl_shapes.size(), long_runs, ShapeLatencySlots, sl_frames, sl_misplaced,
           dec_probe_slots, dec_probe_mismatches);
  if (dec_probe_mismatches != 0)
    env.error($sformatf("%0d decoder slots differ from the model", dec_probe_mismatches));
  pass_or_fail(6 * ShapeLatencySlots, 0);
endtask
