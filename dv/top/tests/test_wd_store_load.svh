// a load of SCALE meeting a store recovery in the configuration state

// golden writes and broadcast writes of the watched word, by cycle
int wl_address = -1;
longint wl_golden_writes[$];
longint wl_working_writes[$];
logic [ParamDataWidth-1:0] wl_working_data[$];

always @(negedge clk) begin
  if (wl_address >= 0 && vif.rst_n === 1'b1) begin
    if (`BZ_GOLDEN_RAM.req_i === 1'b1 && `BZ_GOLDEN_RAM.we_i === 1'b1 &&
        int'(`BZ_GOLDEN_RAM.addr_i) == wl_address)
      wl_golden_writes.push_back(longint'(vif.cycle));
    if (dut.param_wr.valid === 1'b1 && int'(dut.param_wr.addr) == wl_address) begin
      wl_working_writes.push_back(longint'(vif.cycle));
      wl_working_data.push_back(dut.param_wr.data);
    end
  end
end

// first broadcast of a value of the watched word after a cycle, -1 for none
function automatic longint wl_first_working(input longint after, input logic [15:0] value);
  foreach (wl_working_writes[i]) begin
    if (wl_working_writes[i] > after && wl_working_data[i] == value) return wl_working_writes[i];
  end
  return -1;
endfunction

// The load of one SCALE word started in cycle start. Returns the cycle in which the store
// wrote it to the golden SRAM, -1 when it never did.
task automatic wl_load(input longint start, input logic [15:0] value, output longint take);
  int seen;
  logic [15:0] words[$];
  env.wait_until(start);
  if (env.now() != start)
    env.error($sformatf("load planned for cycle %0d, already at %0d", start, env.now()));
  seen = wl_golden_writes.size();
  words = {value};
  env.param_load(ParamScaleAddr, words);
  env.wait_cycles(16);
  take = (wl_golden_writes.size() > seen) ? wl_golden_writes[seen] : -1;
endtask

// Run request written at once, with the bookkeeping of enter_run, and the state read while
// the store restores
task automatic wl_request_run(output longint requested);
  logic [7:0] data[$];
  logic [7:0] status;
  bit shown;
  requested = env.now();
  env.uncertain_first.push_back(env.relative(requested));
  env.uncertain_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
  env.chain.note_open(env.relative(requested), 64'sh7FFF_FFFF_FFFF_FFFF);
  data = {8'h01};
  env.reg_write(RegCtrl, data);
  env.read_status(status);
  $display("run requested in cycle %0d, STATUS %b at cycle %0d", requested, status, env.now());
  if (status[StatusRun] !== 1'b0 || status[StatusPending] !== 1'b1)
    env.error($sformatf("STATUS %b while the store restores, expected the request pending",
                        status));
  wt_check_restoring_read("run request", WtEncoder, shown);
  if (!shown) env.error("RESTORING not shown while the run request waits");
endtask

// STATUS polled until the run state, then the models told of it
task automatic wl_await_run(input longint requested);
  logic [7:0] status;
  int polls;
  polls = 0;
  do begin
    env.read_status(status);
    polls++;
  end while (status[StatusRun] !== 1'b1 && polls < 8);
  if (status[StatusRun] !== 1'b1) env.error("run state not entered after the round");
  env.regs.enter_run();
  env.chain.note_run(env.relative(env.now()), 1'b1);
  env.uncertain_last[$] = env.relative(env.now());
  env.chain.open_last[$] = env.relative(env.now());
endtask

// W3. A SCALE load in the configuration state is taken in the last cycles before a store
// recovery, so its priority scrub is lost, and the run state is requested at once. The
// sweep is held through that recovery, so the store keeps restoring while STATUS and
// WATCHDOG are read, and is released at the next one. The run state must wait for the
// round after it, and no frame after the run entry may read the old word. Then a load
// whose commit falls in the reset cycles of a recovery must be taken after them.
task automatic test_wd_store_load();
  bz_rng rng;
  longint first;
  longint offset;
  longint start;
  longint calibration;
  longint take;
  longint take_offset;
  longint scrub_delay;
  longint round;
  longint trip;
  longint requested;
  longint release_first;
  longint run_entry;
  longint working;
  logic [15:0] old_value;
  logic [15:0] new_value;
  logic [15:0] late_value;
  int window;
  int accepts;
  int scope_counts[NumScopes];
  int trip_counts[NumMonitors];
  int indices[$];
  int sefi;
  rng = new(seed + 7400);
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;
  wl_address = ParamScaleAddr;
  bring_up(64, 1'b0);
  accepts = wt_plan_accepts(rng, env.slot_number + 70, 9000, 3);
  env.wait_cycles(400);

  // the cycles from a round to the trip, from one stuck sweep
  wt_scrub_fault("bound", WtEncoder, 1, rng, first, offset);
  if (first < 0) pass_or_fail(0, 0);
  env.wait_until(first + ScrubRoundCycles + 64);

  // the cycles from the start of a load's transfer to its golden write and to its scrub, from
  // a load of the value the word already holds
  old_value = env.params.words[ParamScaleAddr];
  calibration = env.now() + 4;
  wl_load(calibration, old_value, take);
  if (take < 0) begin
    env.error("the calibration load was never written");
    pass_or_fail(0, 0);
  end
  take_offset = take - calibration;
  working = wl_first_working(take - 1, old_value);
  scrub_delay = (working >= 0) ? working - take : 2;
  $display("load: golden write %0d cycles after the start of the transfer, broadcast %0d cycles after it",
           take_offset, scrub_delay);
  if (working < 0) env.error("the calibration load was never scrubbed to the working copy");

  // the load taken in the middle of the cycles in which its scrub cannot finish before the
  // recovery in trip + 2
  new_value = old_value ^ 16'h0055;
  wt_wait_round(WtEncoder, env.now() + 2 * ScrubRoundCycles, round);
  wt_stop_sweep(WtEncoder);
  trip = round + offset;
  start = trip + 2 - ((scrub_delay / 2 > 1) ? scrub_delay / 2 : 1) - take_offset;
  window = env.open_loose();
  wl_load(start, new_value, take);
  $display("W3 load: golden write in cycle %0d, trip expected in %0d", take, trip);
  if (wt_trips[MonScrub].size() != 2 || wt_trips[MonScrub][$] != trip)
    env.error($sformatf("W3 load: SCRUB trip not in cycle %0d", trip));
  if (take < 0 || take > trip + 1)
    env.error($sformatf("W3 load: golden write in cycle %0d, not before the recovery in %0d", take,
                        trip + 2));
  working = wl_first_working(take, new_value);
  if (working >= 0 && working < trip + 2)
    env.error($sformatf("W3 load: scrubbed to the working copy in cycle %0d, before the recovery, so the case was not reached",
                        working));

  // run request at once, then the sweep released at the next recovery
  wl_request_run(requested);
  if (dut.cfg.run !== 1'b0) env.error("run state entered while the store restores");
  wt_wait_recovery(ScopeStore, env.now() + ScrubBoundCycles + 64, release_first);
  if (release_first < 0) env.error("no further recovery with the sweep held");
  wt_release_sweep(WtEncoder);
  wl_await_run(requested);
  run_entry = (wt_run_entries.size() > 0) ? wt_run_entries[$] : -1;
  if (run_entry >= 0) env.loose_last[window] = env.relative(run_entry);
  else env.close_loose(window);
  working = wl_first_working(take, new_value);
  $display("W3 load: released at the recovery in cycle %0d, new word broadcast in %0d, run state from %0d",
           release_first, working, run_entry);
  if (working < 0 || working <= release_first + RecoveryCycles - 1)
    env.error($sformatf("W3 load: new word broadcast in cycle %0d, the last recovery ended in %0d",
                        working, release_first + RecoveryCycles - 1));
  if (run_entry < 0 || working < 0 || run_entry <= working)
    env.error($sformatf("W3 load: run state from cycle %0d, new word in the working copy from %0d",
                        run_entry, working));
  if (wt_restoring_clear[WtEncoder].size() == 0 ||
      run_entry < wt_restoring_clear[WtEncoder][$])
    env.error("W3 load: run state entered before RESTORING cleared");
  if (8'(`WT_SCALE_WORD) !== new_value[7:0])
    env.error($sformatf("W3 load: working SCALE %h, loaded %h", 8'(`WT_SCALE_WORD), new_value[7:0]));
  wt_check_restored("W3 load", WtEncoder, release_first, requested - ScrubBoundCycles);
  env.wait_cycles(800);

  // a commit in the reset cycles, taken after them
  env.leave_run();
  late_value = new_value ^ 16'h0022;
  wt_wait_round(WtEncoder, env.now() + 2 * ScrubRoundCycles, round);
  wt_stop_sweep(WtEncoder);
  trip = round + offset;
  start = trip + 3 - take_offset;
  window = env.open_loose();
  fork
    wl_load(start, late_value, take);
    begin
      wt_wait_recovery(ScopeStore, trip + 8, release_first);
      wt_release_sweep(WtEncoder);
    end
  join
  $display("held load: recovery from cycle %0d, golden write in %0d, planned for %0d", release_first,
           take, trip + 3);
  if (release_first != trip + 2)
    env.error($sformatf("held load: recovery from cycle %0d, expected %0d", release_first, trip + 2));
  if (take < release_first + RecoveryCycles || take > release_first + RecoveryCycles + 8)
    env.error($sformatf("held load: golden write in cycle %0d, the reset cycles end in %0d", take,
                        release_first + RecoveryCycles - 1));
  env.wait_until(release_first + ScrubRoundCycles + 64);
  working = wl_first_working(take - 1, late_value);
  if (working < 0) env.error("held load: the new word never reached the working copy");
  else env.loose_last[window] = env.relative(working) + 8;
  env.param_check(ParamScaleAddr, 1);
  env.enter_run();
  env.wait_cycles(2000);

  sefi = wt_recovery_first[ScopeStore].size();
  scope_counts = '{0, sefi, 0, 0, 0};
  trip_counts = '{0, 0, sefi, 0, 0};
  if (sefi < 4) env.error($sformatf("only %0d store recoveries", sefi));
  wt_expect_recoveries_seen("store_load", scope_counts, trip_counts);
  wt_expect_counts("store_load", sefi, 0, 5'b00100);
  expect_recoveries(sefi, 0);
  env.wait_until(env.cycle_of(env.slot_number + 80, 3));
  env.drain(20_000);
  // the model takes each state change at the end of its transfer and the block at its byte,
  // so the frames sent meanwhile are counted as the ports showed them
  indices = {CntSuspectFrames, CntFramingErrors, CntAccepts, CntRefusedWrites};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  $display("store_load: %0d store recoveries, %0d accepts planned", sefi, accepts);
  pass_or_fail(3000, accepts / 2);
endtask
