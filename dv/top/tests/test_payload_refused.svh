int pr_refused;
int pr_writes;

// TRIG_PAYLOAD and REFUSED_WRITES against the expected values and the register model
task automatic pr_expect(input int payload, input string name);
  sr_expect(RegTrigPayload, 1, payload, name);
  sr_expect(RegCounterBase + 8'(2 * CntRefusedWrites), 2, pr_refused, {name, ": REFUSED_WRITES"});
endtask

// a write that the configuration state takes, bits 1:0 kept, and REFUSED clear if asked
task automatic pr_accept(input logic [7:0] value, input bit flags = 1'b0);
  logic [7:0] data[$];
  string name;
  name = $sformatf("TRIG_PAYLOAD write %h", value);
  data = {value};
  env.write_setting(RegTrigPayload, data);
  if (env.chain.cfg.trig_payload != value[1:0])
    env.error($sformatf("%s did not reach the chain model", name));
  pr_writes++;
  pr_expect(int'(value[1:0]), name);
  if (flags) sr_expect_flags(1'b0, 1'b0, name);
endtask

// Writes that are refused, each counted once: the value is kept and REFUSED is set until
// cleared. In the run state every value is refused, and in the configuration state 3 in
// bits 1:0. The last write differs from the value kept, so a write taken shows.
task automatic pr_refuse(input logic [7:0] values[$], input int kept);
  string name;
  name = $sformatf("refused TRIG_PAYLOAD writes %p", values);
  foreach (values[i]) begin
    logic [7:0] data[$];
    data = {values[i]};
    env.reg_write(RegTrigPayload, data);
    pr_refused++;
    pr_writes++;
  end
  if (int'(env.chain.cfg.trig_payload) != kept)
    env.error($sformatf("%s: the chain model holds TRIG_PAYLOAD %0d, %0d kept", name,
                        env.chain.cfg.trig_payload, kept));
  pr_expect(kept, name);
  sr_expect_flags(1'b1, 1'b0, name);
  sr_clear(1'b1, 1'b0);
endtask

// The run state in the payload with refused writes: no frame suspect, every data frame
// compared
task automatic pr_run(input logic [7:0] values[$], input int kept);
  int suspect_before;
  int frames_before;
  env.enter_run();
  env.wait_cycles(400);
  suspect_before = int'(env.suspect_frames_seen);
  frames_before = int'(env.data_frames_checked);
  pr_refuse(values, kept);
  env.wait_cycles(400);
  if (int'(env.suspect_frames_seen) != suspect_before)
    env.error($sformatf("%0d suspect frames in the run state while TRIG_PAYLOAD %0d was kept",
                        int'(env.suspect_frames_seen) - suspect_before, kept));
  if (int'(env.data_frames_checked) - frames_before < 400)
    env.error($sformatf("%0d data frames compared across the refusals with TRIG_PAYLOAD %0d",
                        int'(env.data_frames_checked) - frames_before, kept));
endtask

task automatic test_payload_refused();
  int indices[$];
  int lists_before;
  logic [7:0] values[$];
  planned_cycles = 175_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  pr_refused = 0;
  pr_writes = 0;

  // configuration state under traffic, every frame suspect
  bring_up(64, 1'b0, 100);
  sr_expect(RegVersion, 1, 8'h09, "VERSION");
  pr_expect(PayloadLatents, "TRIG_PAYLOAD after reset");

  // 0xFE taken as the super cells, bits 7:2 ignored; 3 and 0xFF refused for their value
  pr_accept(8'hFE, 1'b1);
  values = {8'h03, 8'hFF};
  pr_refuse(values, PayloadSuper);

  // every value refused in the run state with the super cells, the cells sent throughout
  values = {8'h02, 8'h03, 8'h00, 8'h01};
  pr_run(values, PayloadSuper);

  // the list, and a refused write of the super cells
  env.leave_run();
  pr_accept(8'h01);
  lists_before = int'(env.trig_rx.best_frames);
  values = {8'h02};
  pr_run(values, PayloadBest);
  if (int'(env.trig_rx.best_frames) - lists_before < 800)
    env.error($sformatf("%0d frames decoded as lists while the list was kept",
                        int'(env.trig_rx.best_frames) - lists_before));

  // the latents, and a refused write of the super cells; the test ends in the run state,
  // where no suspect frame comes while the counters are read
  env.leave_run();
  pr_accept(8'h00);
  lists_before = int'(env.trig_rx.best_frames);
  pr_run(values, PayloadLatents);
  if (int'(env.trig_rx.best_frames) != lists_before)
    env.error($sformatf("%0d frames decoded as lists with the latents kept",
                        int'(env.trig_rx.best_frames) - lists_before));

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
  if (pr_refused != 8) env.error($sformatf("%0d refusals counted, 8 written", pr_refused));
  $display("payload_refused: %0d writes, %0d refused, %0d frames compared with the model, %0d lists decoded",
           pr_writes, pr_refused, env.frames_checked, env.trig_rx.best_frames);
  pass_or_fail(2000, 0);
endtask
