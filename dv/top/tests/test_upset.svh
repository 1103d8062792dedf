task automatic test_upset();
  bz_rng rng;
  int values[NumCounters];
  int indices[$];
  logic [7:0] data[$];
  int single_address;
  int double_address;
  int flips;
  bit storm;
  rng = new(seed + 600);
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  single_address = ParamDenseWeightBase + 517;
  double_address = ParamConvWeightBase + 11;

  // one copy at a time, far enough apart that every flip is its own mismatch cycle
  flips = 0;
  for (int point = 0; point < NumTmrPoints; point++) begin
    for (int copy = 0; copy < 3; copy++) begin
      env.wait_cycles(37);
      #1ps;
      upset_tmr(point, copy, int'(rng.below(1024)));
      flips++;
    end
  end

  // one copy of the settings wrong in every other cycle while the block leaves and
  // re-enters the run state, twice with the flips one cycle apart, so that a flip lands on
  // the transition cycle in one of the passes; a flip in two cycles in a row would trip
  // the one-cycle repair assertion of the register
  // two flips in one cycle would count once, so the storm starts two cycles later
  env.wait_cycles(2);
  for (int pass = 0; pass < 2; pass++) begin
    storm = 1'b1;
    fork
      begin
        env.wait_cycles(pass);
        while (storm) begin
          #1ps;
          upset_tmr(1, flips % 3, int'(rng.below(1024)));
          flips++;
          env.wait_cycles(2);
        end
      end
    join_none
    env.leave_run();
    env.enter_run();
    storm = 1'b0;
    env.wait_cycles(4);
  end

  env.wait_cycles(100);
  #1ps;
  upset_golden(single_address, 5);
  env.wait_cycles(2 * ScrubRoundCycles);
  #1ps;
  upset_golden(double_address, 2);
  upset_golden(double_address, 9);
  env.wait_cycles(2 * ScrubRoundCycles);

  env.read_counters(values);
  if (values[CntTmrCorrected] != flips)
    env.error($sformatf("TMR_CORRECTED is %0d after %0d flips", values[CntTmrCorrected], flips));
  if (values[CntGoldenCorrected] != 1)
    env.error($sformatf("GOLDEN_CORRECTED is %0d after one flip", values[CntGoldenCorrected]));
  if (values[CntGoldenUncorrectable] < 1) env.error("double error not counted");
  env.reg_read(RegBadAddr, 2, data);
  if ({data[1], data[0]} !== {1'b1, 3'b000, 12'(double_address)})
    env.error($sformatf("BAD_ADDR is %h", {data[1], data[0]}));
  data = {8'(double_address), 8'(double_address >> 8)};
  env.reg_write(RegParamAddr, data);
  env.reg_read(RegParamStatus, 1, data);
  if (data[0][1:0] !== 2'b11)
    env.error($sformatf("PARAM_STATUS is %h with PARAM_ADDR on an uncorrectable word", data[0]));
  env.reg_read(RegSticky0, 1, data);
  if (data[0][2:0] !== 3'b111) env.error($sformatf("STICKY0 is %h", data[0]));
  indices = {CntFramingErrors, CntSuspectFrames, CntParityHits};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  pass_or_fail(1000, 0);
endtask
