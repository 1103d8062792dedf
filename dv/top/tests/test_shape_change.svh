// Trigger frames at the port by slot: word 0 must come 32 cycles after word 3 of its slot,
// and the frames must follow each other slot by slot.
bit sc_watch;
longint sc_last_slot = -1;
int unsigned sc_frames;
logic [127:0] sc_frame;
int sc_words = 4;
bit sc_suspect[longint];

always @(negedge clk) begin
  if (sc_watch && env.lock_cycle >= 0 && env.now() > env.reset_until &&
      vif.trig_valid === 1'b1) begin
    longint offset;
    offset = env.relative(env.now()) - 3 - longint'(TriggerLatency);
    if (vif.trig_first === 1'b1) begin
      sc_words = 0;
      if (offset < 0 || offset % 4 != 0)
        env.error($sformatf("trigger word 0 %0d cycles after lock, off the 32-cycle grid",
                            env.relative(env.now())));
    end
    if (sc_words < 4) sc_frame[127-32*sc_words-:32] = vif.trig_data;
    sc_words++;
    if (sc_words == 4 && offset >= 3) begin
      longint slot;
      slot = (offset - 3) / 4;
      if (slot != sc_last_slot + 1)
        env.error($sformatf("frame of slot %0d follows that of slot %0d", slot, sc_last_slot));
      sc_last_slot = slot;
      sc_frames++;
      if (sc_frame[127:126] == TrigHeaderData) sc_suspect[slot] = sc_frame[9];
    end
  end
end

// configuration-state windows, by absolute cycle, and the run windows between them
longint sc_config_first[$];
longint sc_config_last[$];
longint sc_run_first[$];
longint sc_run_last[$];

// a slot is in flight from its phase 0 to cycle 30
function automatic bit sc_in_flight(input longint slot, input longint first, input longint last);
  longint start;
  start = env.cycle_of(int'(slot), 0);
  return start <= last && start + 30 >= first;
endfunction

// the block is in the run state until the write of CTRL and in configuration after it
task automatic sc_leave();
  sc_run_last.push_back(env.now());
  env.leave_run();
  sc_config_first.push_back(env.now());
endtask

task automatic sc_enter();
  sc_config_last.push_back(env.now());
  env.enter_run();
  sc_run_first.push_back(env.now());
endtask

task automatic test_shape_change();
  int indices[$];
  int across;
  int configured;
  int clean;
  int wrong;
  logic [15:0] shapes[3];
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  shapes = '{16'(ShapeReset), shape_value(1, 2, 13, 3), shape_value(2, 5, 14, 7)};

  // the reset shape reads every word, so the later shapes run on random words as well
  bring_up_shape(64, shapes[0], {2'(ModeReconstruction), 2'(ModeEither)});
  sc_watch = 1'b1;
  dec_probe_on = 1'b1;
  sc_run_first.push_back(env.now());
  env.wait_cycles(6000);
  for (int i = 1; i < 3; i++) begin
    sc_leave();
    env.write_shape(shapes[i]);
    sc_enter();
    env.wait_cycles(6000);
  end
  sc_run_last.push_back(env.now() - 100);
  env.wait_cycles(200);

  // Slots in flight during the configuration state must be suspect, those across the
  // leave among them. Slots wholly inside a run, away from the writes, must not be.
  across = 0;
  configured = 0;
  clean = 0;
  wrong = 0;
  foreach (sc_suspect[slot]) begin
    bit in_config;
    bit in_run;
    in_config = 1'b0;
    foreach (sc_config_first[i]) begin
      if (sc_in_flight(slot, sc_config_first[i], sc_config_last[i])) begin
        in_config = 1'b1;
        if (sc_in_flight(slot, sc_config_first[i], sc_config_first[i])) across++;
        else configured++;
      end
    end
    in_run = 1'b0;
    foreach (sc_run_first[i]) begin
      if (env.cycle_of(int'(slot), 0) > sc_run_first[i] &&
          env.cycle_of(int'(slot), 0) + 30 < sc_run_last[i])
        in_run = 1'b1;
    end
    if (in_config && !sc_suspect[slot]) begin
      wrong++;
      env.error($sformatf("slot %0d in flight in the configuration state is not suspect", slot));
    end
    if (in_run) begin
      clean++;
      if (sc_suspect[slot]) begin
        wrong++;
        env.error($sformatf("slot %0d computed in the run state is suspect", slot));
      end
    end
  end
  if (across < 2 * 7) env.error($sformatf("only %0d slots in flight across a leave", across));
  if (configured == 0 || clean < 2000)
    env.error($sformatf("%0d configuration-state slots and %0d run-state slots judged", configured,
                        clean));
  if (env.chain.cfg.shape != bz_shape_t'(shapes[2][ShapeWidth-1:0]))
    env.error("the chain model does not run the last shape");

  indices = {CntFramingErrors, CntParityHits, CntDecParityHits, CntGoldenCorrected,
             CntGoldenUncorrectable, CntDecGoldenCorrected, CntDecGoldenUncorrectable,
             CntRefusedWrites, CntTmrCorrected};
  env.check_counters(indices);
  if (dec_probe_mismatches != 0)
    env.error($sformatf("%0d decoder slots differ from the model", dec_probe_mismatches));
  $display("shape_change: 3 shapes, %0d frames in order at 32 cycles, %0d slots across a leave and %0d inside the configuration state suspect, %0d run-state slots clean, %0d wrong, %0d decoder slots compared",
           sc_frames, across, configured, clean, wrong, dec_probe_slots);
  pass_or_fail(4000, 0);
endtask
