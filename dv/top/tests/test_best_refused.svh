int br_refused;
int br_writes;

// TRIG_PAYLOAD and REFUSED_WRITES against the expected values and the register model
task automatic br_expect(input int payload, input string name);
  sr_expect(RegTrigPayload, 1, payload, name);
  sr_expect(RegCounterBase + 8'(2 * CntRefusedWrites), 2, br_refused, {name, ": REFUSED_WRITES"});
endtask

// a write that the configuration state takes, bit 0 alone kept
task automatic br_accept(input logic [7:0] value);
  logic [7:0] data[$];
  string name;
  name = $sformatf("TRIG_PAYLOAD write %h", value);
  data = {value};
  env.write_setting(RegTrigPayload, data);
  if (env.chain.cfg.trig_payload != value[0])
    env.error($sformatf("%s did not reach the chain model", name));
  br_writes++;
  br_expect(int'(value[0]), name);
endtask

// a write in the run state: value kept, counted once, REFUSED set until cleared
task automatic br_refuse(input logic [7:0] value, input int kept);
  logic [7:0] data[$];
  string name;
  name = $sformatf("refused TRIG_PAYLOAD write %h", value);
  data = {value};
  env.reg_write(RegTrigPayload, data);
  br_refused++;
  br_writes++;
  br_expect(kept, name);
  sr_expect_flags(1'b1, 1'b0, name);
  sr_clear(1'b1, 1'b0);
endtask

task automatic test_best_refused();
  int indices[$];
  int suspect_before;
  int frames_before;
  int best_before;
  planned_cycles = 150_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  br_refused = 0;
  br_writes = 0;

  // configuration state under traffic, every frame suspect
  bring_up(64, 1'b0, 100);
  sr_expect(RegVersion, 1, 8'h08, "VERSION");
  br_expect(0, "TRIG_PAYLOAD after reset");

  // taken in the configuration state, bits 7:1 ignored and read as 0
  br_accept(8'hFF);
  sr_expect_flags(1'b0, 1'b0, "TRIG_PAYLOAD taken");

  // the run state refuses a write of the latents, the list kept and sent throughout
  env.enter_run();
  env.wait_cycles(500);
  suspect_before = int'(env.suspect_frames_seen);
  frames_before = int'(env.data_frames_checked);
  best_before = int'(env.trig_rx.best_frames);
  br_refuse(8'hFE, 1);
  sr_expect_flags(1'b0, 1'b0, "REFUSED cleared");
  env.wait_cycles(500);
  if (int'(env.suspect_frames_seen) != suspect_before)
    env.error($sformatf("%0d suspect frames in the run state while writes were refused",
                        int'(env.suspect_frames_seen) - suspect_before));
  if (int'(env.trig_rx.best_frames) - best_before < int'(env.data_frames_checked) - frames_before
      || int'(env.data_frames_checked) - frames_before < 500)
    env.error($sformatf("%0d data frames compared, %0d of them decoded as lists, across the refusals",
                        int'(env.data_frames_checked) - frames_before,
                        int'(env.trig_rx.best_frames) - best_before));

  // back to the latents in the configuration state, and a refused write of the list
  env.leave_run();
  br_accept(8'h00);
  env.enter_run();
  env.wait_cycles(500);
  suspect_before = int'(env.suspect_frames_seen);
  best_before = int'(env.trig_rx.best_frames);
  br_refuse(8'h01, 0);
  env.wait_cycles(500);
  if (int'(env.suspect_frames_seen) != suspect_before)
    env.error($sformatf("%0d suspect frames in the run state after a refused write of the list",
                        int'(env.suspect_frames_seen) - suspect_before));
  if (int'(env.trig_rx.best_frames) != best_before)
    env.error($sformatf("%0d frames decoded as lists after a refused write of the list",
                        int'(env.trig_rx.best_frames) - best_before));

  // Counters of the whole run against the models. The model leaves open the frames in
  // flight while the state or the payload changes, so it bounds SUSPECT_FRAMES from above,
  // and the block must count the suspect frames seen at the port.
  if (int'(env.suspect_frames_seen) > env.chain.counts[CntSuspectFrames])
    env.error($sformatf("%0d suspect frames at the port, at most %0d expected",
                        env.suspect_frames_seen, env.chain.counts[CntSuspectFrames]));
  indices = {CntRefusedWrites, CntFramingErrors, CntParityHits, CntGoldenCorrected,
             CntGoldenUncorrectable, CntTmrCorrected, CntSuspectFrames};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  if (br_refused != 2) env.error($sformatf("%0d refusals counted, 2 written", br_refused));
  $display("best_refused: %0d writes, %0d refused, %0d frames compared with the model, %0d lists decoded",
           br_writes, br_refused, env.frames_checked, env.trig_rx.best_frames);
  pass_or_fail(2000, 0);
endtask
