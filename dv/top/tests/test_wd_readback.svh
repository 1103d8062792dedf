// readbacks of the encoder's store as its port shows them, by cycle
longint wr_offered[$];
longint wr_taken[$];
longint wr_answered[$];
bit wr_offer_last;

always @(negedge clk) begin
  bit offer;
  offer = vif.rst_n === 1'b1 && dut.ws_req.valid === 1'b1 && dut.ws_req.write === 1'b0;
  if (offer && !wr_offer_last) wr_offered.push_back(longint'(vif.cycle));
  if (offer && dut.ws_status.ready === 1'b1) wr_taken.push_back(longint'(vif.cycle));
  if (vif.rst_n === 1'b1 && dut.ws_rsp.valid === 1'b1) wr_answered.push_back(longint'(vif.cycle));
  wr_offer_last = offer && dut.ws_status.ready !== 1'b1;
end

function automatic longint wr_first_after(input longint cycles[$], input longint after);
  foreach (cycles[i]) if (cycles[i] >= after) return cycles[i];
  return -1;
endfunction

// cycles from the start of an aimed transfer to its first readback's offer, the same for a
// PARAM_ADDR write and a read of words, which both begin with that write, and from the
// phase fault to the first reset cycle of its grid recovery
longint wr_offset = -1;
longint wr_grid_delay = -1;
int wr_address;
int wr_lost;

// PARAM_ADDR written from cycle start, returning the offer of its readback
task automatic wr_write_address(input longint start, input int address, output longint offered);
  logic [7:0] data[$];
  int seen;
  env.wait_until(start);
  if (env.now() != start)
    env.error($sformatf("PARAM_ADDR write planned for cycle %0d, already at %0d", start, env.now()));
  seen = wr_offered.size();
  data = {8'(address), 8'(address >> 8)};
  env.reg_write(RegParamAddr, data);
  offered = (wr_offered.size() > seen) ? wr_offered[seen] : -1;
endtask

// Two words read in one transfer from cycle start, which writes PARAM_ADDR first; the
// model is told of it by the caller
task automatic wr_read_words(input longint start, input int address, output logic [15:0] words[$],
                             output longint offered);
  int seen;
  bit ok;
  env.wait_until(start);
  if (env.now() != start)
    env.error($sformatf("readback planned for cycle %0d, already at %0d", start, env.now()));
  seen = wr_offered.size();
  env.i2c.read_words(address, 2, words, ok);
  if (!ok) env.error($sformatf("parameter readback at %0d not acknowledged", address));
  offered = (wr_offered.size() > seen) ? wr_offered[seen] : -1;
endtask

// the words of wr_read_words against the model, the first readback lost when told
function automatic void wr_compare_words(input string step, input int address,
                                         input logic [15:0] words[$], input bit lost);
  bit [7:0] address_bytes[$];
  bit [7:0] expected[$];
  address_bytes = {8'(address), 8'(address >> 8)};
  env.regs.i2c_write(RegParamAddr, address_bytes);
  if (lost) env.regs.lose_readback();
  env.regs.i2c_read(4, expected);
  foreach (words[i]) begin
    if (words[i] !== {expected[2*i+1], expected[2*i]})
      env.error($sformatf("%s: word %0d of the readback at %0d reads %h, expected %h", step, i,
                          address, words[i], {expected[2*i+1], expected[2*i]}));
  end
endfunction

// PARAM_STATUS, one word through PARAM_DATA and PARAM_STATUS again, each against the model
task automatic wr_check_register();
  env.reg_check(RegParamStatus, 1);
  env.reg_check(RegParamData, 2);
  env.reg_check(RegParamStatus, 1);
endtask

// a word read from a fresh address
task automatic wr_check_words(input string step);
  int seen;
  seen = wr_taken.size();
  wr_address = (wr_address + 37) % (ParamWords - 4);
  env.param_check(wr_address, 1);
  if (wr_taken.size() - seen != 2)
    env.error($sformatf("%s: %0d readbacks taken by the store, 2 made", step,
                        wr_taken.size() - seen));
endtask

// The readback offered in cycle offered, judged against a recovery from cycle first. A
// store recovery loses a readback taken before it and not yet answered. The case must be
// the one planned: taken in the last four cycles before the recovery.
function automatic bit wr_judge(input string step, input longint offered, input longint first,
                                input bit store_reset);
  longint taken;
  longint answered;
  bit lost;
  taken = (offered >= 0) ? wr_first_after(wr_taken, offered) : -1;
  answered = (taken >= 0) ? wr_first_after(wr_answered, taken + 1) : -1;
  lost = store_reset && taken >= 0 && taken < first && (answered < 0 || answered >= first);
  $display("%s: readback offered in cycle %0d, taken in %0d, answered in %0d, recovery from %0d, lost %b",
           step, offered, taken, answered, first, lost);
  if (offered < 0 || taken < 0 || first < 0) begin
    env.error($sformatf("%s: readback or recovery missing", step));
    return 1'b0;
  end
  if (taken >= first || taken + 4 < first)
    env.error($sformatf("%s: readback taken in cycle %0d, not in flight at the recovery from %0d",
                        step, taken, first));
  if (store_reset && !lost)
    env.error($sformatf("%s: readback answered in cycle %0d across a store recovery from %0d",
                        step, answered, first));
  if (!store_reset && answered < 0)
    env.error($sformatf("%s: readback never answered across a grid recovery", step));
  if (lost) wr_lost++;
  return lost;
endfunction

// the encoder's store restoring at the take of the first readback offered after a cycle
function automatic void wr_expect_restoring(input string step, input longint after);
  longint taken;
  bit restoring;
  taken = wr_first_after(wr_taken, after);
  restoring = taken >= 0 && wt_restoring_at(WtEncoder, taken);
  $display("%s: readback taken in cycle %0d, RESTORING %b", step, taken, restoring);
  if (!restoring)
    env.error($sformatf("%s: no readback taken while the store restored", step));
endfunction

// The aimed readback: in the run state two words read in one transfer, so that the second
// readback falls in the restoring state, in the configuration state a PARAM_ADDR write
// followed by PARAM_STATUS and PARAM_DATA reads.
task automatic wr_aimed(input longint start, input bit run_state, output longint offered,
                        output logic [15:0] words[$]);
  if (run_state) wr_read_words(start, wr_address, words, offered);
  else wr_write_address(start, wr_address, offered);
endtask

task automatic wr_after_aimed(input string step, input bit run_state, input longint offered,
                              input longint first, input bit store_reset,
                              input logic [15:0] words[$]);
  bit lost;
  lost = wr_judge(step, offered, first, store_reset);
  if (run_state) begin
    wr_compare_words(step, wr_address, words, lost);
    wr_expect_restoring({step, ", second word"}, first);
    env.reg_check(RegParamStatus, 1);
  end else begin
    if (lost) env.regs.lose_readback();
    wr_check_register();
  end
endtask

// A grid recovery from a phase fault at phase 1 of a slot. Once the delay to the recovery is
// known, the fault is placed so that the aimed readback is taken two cycles before the first
// reset cycle, and the store restores while the readbacks after it are made.
task automatic wr_grid(input string step, input bit run_state);
  int unsigned recoveries_before[NumScopes];
  logic [15:0] words[$];
  longint fault;
  longint first;
  longint start;
  longint offered;
  wr_check_words({step, ", before"});
  wr_address = (wr_address + 37) % (ParamWords - 4);
  fault = env.cycle_of(env.slot_number + 650, 1);
  start = (wr_grid_delay >= 0) ? fault + wr_grid_delay - 3 - wr_offset : fault - 1200;
  offered = -1;
  first = -1;
  recoveries_before = env.recoveries;
  fork
    wr_aimed(start, run_state, offered, words);
    begin
      env.wait_until(fault);
      env.open_fault();
      wd_move_phase(1);
      env.regs.count(CntTmrCorrected);
      wd_wait_recovery(ScopeGrid, 400, first);
    end
  join
  if (first < 0) begin
    env.error($sformatf("%s: no grid recovery after the phase fault", step));
    return;
  end
  for (int scope = 0; scope < NumScopes; scope++) begin
    if (env.recoveries[scope] != recoveries_before[scope] + (scope == ScopeGrid))
      env.error($sformatf("%s: %0d recoveries of scope %0d", step, env.recoveries[scope], scope));
  end
  if (wr_grid_delay < 0) begin
    wr_grid_delay = first - fault;
    $display("%s: grid recovery %0d cycles after the phase fault", step, wr_grid_delay);
    if (run_state) begin
      wr_compare_words(step, wr_address, words, 1'b0);
      env.reg_check(RegParamStatus, 1);
    end else begin
      wr_check_register();
    end
  end else begin
    if (first != fault + wr_grid_delay)
      env.error($sformatf("%s: grid recovery from cycle %0d, planned for %0d", step, first,
                          fault + wr_grid_delay));
    wr_after_aimed(step, run_state, offered, first, 1'b0, words);
  end
endtask

// A store recovery from the sweep held after a round, which trips SCRUB one bound after the
// round. The aimed readback is taken two cycles before the first reset cycle, so it is
// lost. The sweep is released in the first reset cycle.
task automatic wr_store(input string step, input bit run_state);
  logic [15:0] words[$];
  longint round;
  longint trip;
  longint first;
  longint offered;
  wr_check_words({step, ", before"});
  wr_address = (wr_address + 37) % (ParamWords - 4);
  wt_wait_round(WtEncoder, env.now() + 2 * ScrubRoundCycles, round);
  if (round < 0) begin
    env.error($sformatf("%s: no round of the store", step));
    return;
  end
  wt_stop_sweep(WtEncoder);
  offered = -1;
  first = -1;
  trip = round + ScrubBoundCycles;
  fork
    wr_aimed(trip + 2 - 3 - wr_offset, run_state, offered, words);
    begin
      wt_wait_recovery(ScopeStore, trip + 8, first);
      wt_release_sweep(WtEncoder);
    end
  join
  if (first != trip + 2)
    env.error($sformatf("%s: store recovery from cycle %0d, one bound after the round is %0d",
                        step, first, trip + 2));
  wr_after_aimed(step, run_state, offered, first, 1'b1, words);
endtask

// Parameter readbacks just before, across and after grid and store recoveries in both
// states, every word and PARAM_STATUS against the model. The first grid recovery finds its
// delay, and each later recovery meets a readback taken two cycles before its first reset
// cycle: across the grid recovery it must complete, across the store recovery it must be
// lost, with PARAM_STATUS bit 1 clear and the register holding its last word.
task automatic test_wd_readback();
  bz_rng rng;
  logic [15:0] words[$];
  longint start;
  longint offered;
  int scope_counts[NumScopes];
  int trip_counts[NumMonitors];
  planned_cycles = 130_000;
  rng = new(seed + 7600);
  env.ro_rx.ready_percent = 100;
  bring_up(WdfLatency);
  wd_find_phase();
  wr_address = int'(rng.below(ParamWords - 4));
  wr_lost = 0;

  // the offer of the first readback of an aimed transfer, from its start
  start = env.now() + 2;
  wr_read_words(start, wr_address, words, offered);
  wr_offset = offered - start;
  wr_compare_words("calibration", wr_address, words, 1'b0);
  env.reg_check(RegParamStatus, 1);
  $display("readback offered %0d cycles after the start of its transfer", wr_offset);
  if (offered < 0) begin
    env.error("no readback offered by the first transfer");
    pass_or_fail(0, 0);
  end

  // the run state, then the configuration state
  wr_grid("run state, first grid recovery", 1'b1);
  wr_grid("run state, grid recovery", 1'b1);
  wr_store("run state, store recovery", 1'b1);
  env.leave_run();
  wr_grid("configuration state, grid recovery", 1'b0);
  wr_store("configuration state, store recovery", 1'b0);
  env.enter_run();
  wr_check_words("run state, after the recoveries");
  env.reg_check(RegParamStatus, 1);

  if (wr_lost != 2) env.error($sformatf("%0d readbacks lost, 2 planned", wr_lost));
  scope_counts = '{3, 2, 0, 0, 0};
  trip_counts = '{3, 0, 2, 0, 0};
  wt_expect_recoveries_seen("readback", scope_counts, trip_counts);
  wt_expect_counts("readback", 5, 0, 5'b00101);
  expect_recoveries(5, 0);
  env.wait_until(env.cycle_of(env.slot_number + 80, 3));
  pass_or_fail(2000, 0);
endtask
