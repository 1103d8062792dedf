// tasks shared by the watchdog tests in the test_wd files included after this one

`define WT_ENC_SWEEP dut.u_store.u_sweep.u_pointer
`define WT_DEC_SWEEP dut.u_dec_store.u_sweep.u_pointer
`define WT_SCALE_WORD dut.u_encoder.u_capture.u_scale_bank.g_word[0].word_q
`define WT_DEC_BIAS_WORD dut.u_decoder.u_tconv.u_bias_bank.g_word[0].word_q

localparam int WtEncoder = 0;
localparam int WtDecoder = 1;
// anomaly bit 0 from either score and bit 1 from the reconstruction, so both stores sweep
localparam logic [3:0] WtDecoderMode = 4'b0110;
localparam logic [7:0] WtWatchdogBits = 8'h1F;
localparam int WtRestoringBit = 6;

string wt_scope_names[NumScopes] = '{"grid", "store", "decoder store", "readout", "I2C"};
string wt_monitor_names[NumMonitors] = '{"FRAME", "LOCK", "SCRUB", "READOUT", "I2C"};

function automatic logic wt_majority(input logic [2:0] lines);
  return (lines[0] & lines[1]) | (lines[1] & lines[2]) | (lines[0] & lines[2]);
endfunction

function automatic logic [2:0] wt_scope_lines(input int scope);
  case (scope)
    ScopeGrid: return dut.grid_rst_n;
    ScopeStore: return dut.store_rst_n;
    ScopeDecStore: return dut.dec_store_rst_n;
    ScopeReadout: return dut.readout_rst_n;
    default: return dut.i2c_rst_n;
  endcase
endfunction

// the hard reset that a scope's lines are formed from, all three copies
function automatic logic [2:0] wt_hard_lines(input int scope);
  if (scope == ScopeStore || scope == ScopeDecStore) return dut.rst_store_n;
  return dut.rst_n;
endfunction

function automatic bit wt_in_recovery(input int scope);
  return !wt_majority(wt_scope_lines(scope)) && wt_majority(wt_hard_lines(scope));
endfunction

function automatic int wt_store_scope(input int store);
  return (store == WtEncoder) ? ScopeStore : ScopeDecStore;
endfunction

// Trips, recovery events, recoveries of each scope and the store states as the falling
// edge of each cycle shows them. A recovery is a run of cycles with the majority of a
// scope's lines low and the hard reset high.
longint wt_trips[NumMonitors][$];
longint wt_sefi_events[$];
longint wt_timeout_events[$];
longint wt_recovery_first[NumScopes][$];
int wt_recovery_cycles[NumScopes][$];
longint wt_low_since[NumScopes] = '{default: -1};
int unsigned wt_single_lows[NumScopes];
int unsigned wt_buffer_read_mismatches;
longint wt_rounds[NumStores][$];
longint wt_restoring_set[NumStores][$];
longint wt_restoring_clear[NumStores][$];
longint wt_run_entries[$];
logic [NumStores-1:0] wt_restoring_last = '0;
logic wt_run_last = 1'b0;

function automatic logic wt_trip_event(input int monitor);
  case (monitor)
    MonFrame: return dut.events.wd_frame;
    MonLock: return dut.events.wd_lock;
    MonScrub: return dut.events.wd_scrub;
    MonReadout: return dut.events.wd_readout;
    default: return 1'b0;
  endcase
endfunction

always @(negedge clk) begin
  longint cycle;
  bit grid_or_readout;
  cycle = longint'(vif.cycle);
  if (vif.rst_n === 1'b1 && wt_majority(dut.rst_n) === 1'b1) begin
    for (int m = 0; m < NumMonitors; m++) if (wt_trip_event(m) === 1'b1) wt_trips[m].push_back(cycle);
    if (dut.events.sefi_recovery === 1'b1) wt_sefi_events.push_back(cycle);
    if (dut.events.i2c_timeout === 1'b1) wt_timeout_events.push_back(cycle);

    for (int s = 0; s < NumScopes; s++) begin
      if (wt_in_recovery(s)) begin
        if (wt_low_since[s] < 0) begin
          wt_low_since[s] = cycle;
          wt_recovery_first[s].push_back(cycle);
        end
      end else begin
        if (wt_low_since[s] >= 0) wt_recovery_cycles[s].push_back(int'(cycle - wt_low_since[s]));
        wt_low_since[s] = -1;
        if (wt_scope_lines(s) !== 3'b111 && wt_hard_lines(s) === 3'b111) wt_single_lows[s]++;
      end
    end

    // the read sequencer is reset by both recoveries that reach it
    grid_or_readout = wt_in_recovery(ScopeGrid) || wt_in_recovery(ScopeReadout);
    if (!wt_majority(dut.buffer_read_rst_n) != grid_or_readout) wt_buffer_read_mismatches++;

    if (dut.ws_status.round === 1'b1) wt_rounds[WtEncoder].push_back(cycle);
    if (dut.dec_ws_status.round === 1'b1) wt_rounds[WtDecoder].push_back(cycle);
    for (int s = 0; s < NumStores; s++) begin
      if (dut.wd_status.restoring[s] === 1'b1 && !wt_restoring_last[s])
        wt_restoring_set[s].push_back(cycle);
      if (dut.wd_status.restoring[s] === 1'b0 && wt_restoring_last[s])
        wt_restoring_clear[s].push_back(cycle);
    end
    if (dut.cfg.run === 1'b1 && !wt_run_last) wt_run_entries.push_back(cycle);
  end
  wt_restoring_last = dut.wd_status.restoring;
  wt_run_last = dut.cfg.run;
end

// registers

task automatic wt_read_watchdog(output logic [7:0] value);
  logic [7:0] data[$];
  env.reg_read(RegWatchdog, 1, data);
  value = data[0];
endtask

task automatic wt_read_recoveries(output int sefi, output int timeouts);
  logic [7:0] data[$];
  env.reg_read(RegWdCounterBase, 4, data);
  sefi = int'({data[1], data[0]});
  timeouts = int'({data[3], data[2]});
endtask

// WD_FRAME to WD_I2C in monitor order, from STICKY2 bits 7:5 and STICKY3 bits 1:0
task automatic wt_read_flags(output logic [NumMonitors-1:0] flags);
  logic [7:0] data[$];
  env.reg_read(RegSticky2, 1, data);
  flags[2:0] = data[0][7:5];
  env.reg_read(RegSticky3, 1, data);
  flags[4:3] = data[0][1:0];
endtask

task automatic wt_clear_flags();
  logic [7:0] data[$];
  data = {8'hE0};
  env.reg_write(RegSticky2, data);
  data = {8'h03};
  env.reg_write(RegSticky3, data);
endtask

// The counters and flags of the watchdog against what the test caused and against the
// events seen at the falling edges.
task automatic wt_expect_counts(input string step, input int sefi, input int timeouts,
                                input logic [NumMonitors-1:0] flags);
  int sefi_read;
  int timeouts_read;
  logic [NumMonitors-1:0] flags_read;
  wt_read_recoveries(sefi_read, timeouts_read);
  wt_read_flags(flags_read);
  $display("%s: SEFI_RECOVERIES %0d, I2C_TIMEOUTS %0d, flags WD_I2C to WD_FRAME %b", step,
           sefi_read, timeouts_read, flags_read);
  if (sefi_read != sefi || timeouts_read != timeouts)
    env.error($sformatf("%s: SEFI_RECOVERIES %0d and I2C_TIMEOUTS %0d, expected %0d and %0d",
                        step, sefi_read, timeouts_read, sefi, timeouts));
  if (wt_sefi_events.size() != sefi || wt_timeout_events.size() != timeouts)
    env.error($sformatf("%s: %0d recovery and %0d time-out events seen, expected %0d and %0d",
                        step, wt_sefi_events.size(), wt_timeout_events.size(), sefi, timeouts));
  if (flags_read !== flags)
    env.error($sformatf("%s: watchdog flags %b, expected %b (bit 0 WD_FRAME)", step, flags_read,
                        flags));
endtask

// trips and recoveries so far, against the numbers a test expects
function automatic void wt_expect_recoveries_seen(input string step, input int scope_counts[NumScopes],
                                                  input int trip_counts[NumMonitors]);
  for (int s = 0; s < NumScopes; s++) begin
    if (wt_recovery_first[s].size() != scope_counts[s])
      env.error($sformatf("%s: %0d %s recoveries, expected %0d", step, wt_recovery_first[s].size(),
                          wt_scope_names[s], scope_counts[s]));
  end
  for (int m = 0; m < NumMonitors; m++) begin
    if (m != MonI2c && wt_trips[m].size() != trip_counts[m])
      env.error($sformatf("%s: %0d %s trips, expected %0d", step, wt_trips[m].size(),
                          wt_monitor_names[m], trip_counts[m]));
  end
  if (wt_buffer_read_mismatches != 0)
    env.error($sformatf("%s: the read sequencer's reset differed from the grid and readout recoveries in %0d cycles",
                        step, wt_buffer_read_mismatches));
endfunction

// Recovery number index of a scope after a trip in cycle trip: lines low in trip + 2 to
// trip + 5 and its event in the first of them.
function automatic void wt_check_recovery(input string step, input int scope, input int index,
                                          input longint trip);
  longint first;
  bit found;
  if (wt_recovery_first[scope].size() <= index || wt_recovery_cycles[scope].size() <= index) begin
    env.error($sformatf("%s: %s recovery %0d not seen", step, wt_scope_names[scope], index));
    return;
  end
  first = wt_recovery_first[scope][index];
  if (first != trip + 2)
    env.error($sformatf("%s: %s recovery from cycle %0d, trip in %0d", step, wt_scope_names[scope],
                        first, trip));
  if (wt_recovery_cycles[scope][index] != RecoveryCycles)
    env.error($sformatf("%s: %s lines low for %0d cycles", step, wt_scope_names[scope],
                        wt_recovery_cycles[scope][index]));
  found = 0;
  if (scope == ScopeI2c) foreach (wt_timeout_events[i]) found |= wt_timeout_events[i] == first;
  else foreach (wt_sefi_events[i]) found |= wt_sefi_events[i] == first;
  if (!found)
    env.error($sformatf("%s: no %s event in the first reset cycle %0d", step,
                        (scope == ScopeI2c) ? "I2C time-out" : "recovery", first));
endfunction

// sweep faults

logic [63:0] wt_enc_hold;
logic [63:0] wt_dec_hold;
bit wt_sweep_held[NumStores];

// Two copies of a store's sweep pointer held at the voted value, so the sweep stops. The
// copies' own assertion presumes no upset and fails in every cycle of the hold. The
// simulator ignores the scope of assertion control, so every assert and assume directive is
// off while a sweep is held. Cover directives stay on (directive type 5 leaves out covers),
// because $assertoff would also stop the cover points of the trips.
task automatic wt_stop_sweep(input int store);
  #1ps;
  $assertcontrol(4, 15, 5);
  if (store == WtEncoder) begin
    wt_enc_hold = 64'(`WT_ENC_SWEEP.g_copy[0].value_q);
    force `WT_ENC_SWEEP.g_copy[0].value_q = $bits(`WT_ENC_SWEEP.g_copy[0].value_q)'(wt_enc_hold);
    force `WT_ENC_SWEEP.g_copy[1].value_q = $bits(`WT_ENC_SWEEP.g_copy[1].value_q)'(wt_enc_hold);
  end else begin
    wt_dec_hold = 64'(`WT_DEC_SWEEP.g_copy[0].value_q);
    force `WT_DEC_SWEEP.g_copy[0].value_q = $bits(`WT_DEC_SWEEP.g_copy[0].value_q)'(wt_dec_hold);
    force `WT_DEC_SWEEP.g_copy[1].value_q = $bits(`WT_DEC_SWEEP.g_copy[1].value_q)'(wt_dec_hold);
  end
  wt_sweep_held[store] = 1'b1;
endtask

task automatic wt_release_sweep(input int store);
  #1ps;
  if (store == WtEncoder) begin
    release `WT_ENC_SWEEP.g_copy[0].value_q;
    release `WT_ENC_SWEEP.g_copy[1].value_q;
  end else begin
    release `WT_DEC_SWEEP.g_copy[0].value_q;
    release `WT_DEC_SWEEP.g_copy[1].value_q;
  end
  wt_sweep_held[store] = 1'b0;
  if (wt_sweep_held == '{default: 1'b0}) $assertcontrol(3, 15, 5);
endtask

// The first cycle of a scope's next recovery, -1 when none comes by the limit. The lines
// are read at each falling edge, so a force released here still meets reset cycles.
task automatic wt_wait_recovery(input int scope, input longint limit, output longint first);
  first = -1;
  while (env.now() < limit) begin
    if (wt_in_recovery(scope)) begin
      first = env.now();
      return;
    end
    env.wait_cycles(1);
  end
endtask

task automatic wt_wait_trip(input int monitor, input int count, input longint limit,
                            output longint trip);
  while (wt_trips[monitor].size() < count && env.now() < limit) env.wait_cycles(1);
  trip = (wt_trips[monitor].size() >= count) ? wt_trips[monitor][count-1] : -1;
endtask

// a new round pulse of a store, returned by its cycle
task automatic wt_wait_round(input int store, input longint limit, output longint round);
  int seen;
  seen = wt_rounds[store].size();
  while (wt_rounds[store].size() == seen && env.now() < limit) env.wait_cycles(1);
  round = (wt_rounds[store].size() > seen) ? wt_rounds[store][$] : -1;
endtask

// Accepts over a span of slots, each slot taking one with the given chance in percent,
// from a slot late enough that its target was stored.
function automatic int wt_plan_accepts(bz_rng rng, input int first_slot, input int slots,
                                       input int percent);
  int planned;
  planned = 0;
  for (int slot = first_slot; slot < first_slot + slots; slot++) begin
    if (rng.chance(percent)) begin
      env.command(slot, FcAccept, int'(rng.below(4)));
      planned++;
    end
  end
  return planned;
endfunction

// a store's restoring state in a cycle, from the edges seen
function automatic bit wt_restoring_at(input int store, input longint cycle);
  longint set_cycle;
  longint clear_cycle;
  set_cycle = -1;
  clear_cycle = -1;
  foreach (wt_restoring_set[store][i]) if (wt_restoring_set[store][i] <= cycle) set_cycle = wt_restoring_set[store][i];
  foreach (wt_restoring_clear[store][i])
    if (wt_restoring_clear[store][i] <= cycle) clear_cycle = wt_restoring_clear[store][i];
  return set_cycle > clear_cycle;
endfunction

// RESTORING read over I2C against the store's state in the cycles of the read, which decides
// the value only when it held in all of them
task automatic wt_check_restoring_read(input string step, input int store, output bit value_read);
  logic [7:0] value;
  longint first;
  longint last;
  int set_cycles;
  first = env.now();
  wt_read_watchdog(value);
  last = env.now();
  set_cycles = 0;
  for (longint cycle = first; cycle <= last; cycle++) set_cycles += wt_restoring_at(store, cycle);
  value_read = value[WtRestoringBit];
  $display("%s: WATCHDOG %h read in cycles %0d to %0d, the store restoring in %0d of them", step,
           value, first, last, set_cycles);
  if (value[4:0] !== dut.cfg.watchdog)
    env.error($sformatf("%s: WATCHDOG bits 4:0 read %b, the setting is %b", step, value[4:0],
                        dut.cfg.watchdog));
  if (value[7] !== 1'b0) env.error($sformatf("%s: WATCHDOG bit 7 set", step));
  if (set_cycles == last - first + 1 && value[WtRestoringBit] !== 1'b1)
    env.error($sformatf("%s: RESTORING clear while the store restored through the read", step));
  if (set_cycles == 0 && value[WtRestoringBit] !== 1'b0)
    env.error($sformatf("%s: RESTORING set with no store restoring", step));
  if (set_cycles != 0 && set_cycles != last - first + 1)
    $display("%s: the store's state changed during the read, RESTORING not judged", step);
endtask

// SCRUB fault: the sweep stopped right after a round and held through the given number of
// bounds, then released in the first reset cycle of the last recovery. Returns the first
// reset cycle of the last recovery and the cycles from the last round to the first trip.
task automatic wt_scrub_fault(input string step, input int store, input int bounds,
                              bz_rng rng, output longint last_first, output longint offset);
  int scope;
  longint round;
  longint reference;
  longint trip;
  longint first;
  int index;
  scope = wt_store_scope(store);
  last_first = -1;
  offset = -1;
  wt_wait_round(store, env.now() + 2 * ScrubRoundCycles, round);
  if (round < 0) begin
    env.error($sformatf("%s: no round of the %s before the fault", step, wt_scope_names[scope]));
    return;
  end
  env.wait_cycles(int'(rng.below(64)));
  reference = wt_rounds[store][$];
  wt_stop_sweep(store);
  $display("%s: %s sweep stopped at cycle %0d, last round in %0d", step, wt_scope_names[scope],
           env.now(), reference);
  for (int b = 0; b < bounds; b++) begin
    index = wt_recovery_first[scope].size();
    wt_wait_trip(MonScrub, wt_trips[MonScrub].size() + 1, reference + ScrubBoundCycles + 64, trip);
    if (trip < 0) begin
      env.error($sformatf("%s: no SCRUB trip within %0d cycles of cycle %0d", step,
                          ScrubBoundCycles + 64, reference));
      wt_release_sweep(store);
      return;
    end
    $display("%s: SCRUB trip %0d in cycle %0d, %0d cycles after cycle %0d", step, b + 1, trip,
             trip - reference, reference);
    if (b == 0) offset = trip - reference;
    if (trip - reference < ScrubBoundCycles || trip - reference > ScrubBoundCycles + 1)
      env.error($sformatf("%s: SCRUB tripped %0d cycles after %s, bound %0d", step,
                          trip - reference, (b == 0) ? "the last round" : "the recovery",
                          ScrubBoundCycles));
    wt_wait_recovery(scope, trip + 8, first);
    if (first < 0) begin
      env.error($sformatf("%s: no %s recovery after the trip", step, wt_scope_names[scope]));
      wt_release_sweep(store);
      return;
    end
    if (b == bounds - 1) wt_release_sweep(store);
    env.wait_until(first + RecoveryCycles + 1);
    wt_check_recovery(step, scope, index, trip);
    // the count starts again in the cycle after the last reset cycle
    reference = first + RecoveryCycles - 1;
    last_first = first;
  end
endtask

// After the last recovery of a SCRUB fault: RESTORING set by it, cleared at the first round
// after its end, which comes within one round.
task automatic wt_check_restored(input string step, input int store, input longint first,
                                 input longint set_from);
  longint last_reset;
  longint round;
  last_reset = first + RecoveryCycles - 1;
  while (env.now() < last_reset + ScrubRoundCycles + 64 &&
         (wt_rounds[store].size() == 0 || wt_rounds[store][$] <= last_reset))
    env.wait_cycles(1);
  round = -1;
  foreach (wt_rounds[store][i]) if (round < 0 && wt_rounds[store][i] > last_reset) round = wt_rounds[store][i];
  if (round < 0) begin
    env.error($sformatf("%s: no round within %0d cycles of the recovery", step, ScrubRoundCycles + 64));
    return;
  end
  env.wait_cycles(4);
  env.note_restored(store);
  $display("%s: first round %0d cycles after the recovery", step, round - last_reset);
  if (round - last_reset > ScrubRoundCycles)
    env.error($sformatf("%s: first round %0d cycles after the recovery, more than %0d", step,
                        round - last_reset, ScrubRoundCycles));
  if (wt_restoring_set[store].size() == 0 || wt_restoring_set[store][$] < set_from ||
      wt_restoring_set[store][$] > first + 1)
    env.error($sformatf("%s: RESTORING not set by the recovery in cycle %0d", step, first));
  if (wt_restoring_clear[store].size() == 0 || wt_restoring_clear[store][$] <= last_reset ||
      wt_restoring_clear[store][$] > round + 1)
    env.error($sformatf("%s: RESTORING not cleared at the round in cycle %0d", step, round));
endtask

// working words flipped after a recovery, repaired by the store

logic [63:0] wt_repair_clean;
longint wt_repaired_cycle;

task automatic wt_watch_repair(input int store, input longint limit);
  wt_repaired_cycle = -1;
  while (env.now() < limit) begin
    logic [63:0] value;
    value = (store == WtEncoder) ? 64'(`UP_DENSE_BANK(7).g_word[104].word_q) : 64'(`WT_DEC_BIAS_WORD);
    if (value == wt_repair_clean) begin
      wt_repaired_cycle = env.now();
      return;
    end
    env.wait_cycles(1);
  end
endtask

// One bit of a working word the datapath reads in every slot (dense weight 104 of latent 7,
// or the decoder's TB) flipped: frames that read it are flagged, the hit is counted and the
// word holds its clean value again within one round.
task automatic wt_repair(input string step, input int store, bz_rng rng);
  longint fault_cycle;
  int counter;
  int hits_before;
  int hits_after;
  int hits_later;
  int flagged_before;
  int bit_index;
  logic [7:0] data[$];
  counter = (store == WtEncoder) ? CntParityHits : CntDecParityHits;
  up_read16(up_counter_pointer(counter), hits_before);
  flagged_before = int'(up_flagged);
  fault_cycle = env.now();
  up_open_window(fault_cycle, ScrubRoundCycles);
  bit_index = int'(rng.below(8));
  #1ps;
  if (store == WtEncoder) begin
    wt_repair_clean = 64'(`UP_DENSE_BANK(7).g_word[104].word_q);
    `UP_FLIP_WORD(`UP_DENSE_BANK(7), 104, bit_index)
  end else begin
    wt_repair_clean = 64'(`WT_DEC_BIAS_WORD);
    `WT_DEC_BIAS_WORD[bit_index] ^= 1'b1;
  end
  wt_watch_repair(store, fault_cycle + ScrubRoundCycles + 1);
  if (wt_repaired_cycle < 0)
    env.error($sformatf("%s: working word not repaired within %0d cycles", step, ScrubRoundCycles));
  env.wait_until(fault_cycle + 200);
  up_read16(up_counter_pointer(counter), hits_after);
  env.wait_until(fault_cycle + ScrubRoundCycles + 2 * TriggerLatency);
  up_read16(up_counter_pointer(counter), hits_later);
  $display("%s: word repaired %0d cycles after the flip, counter %0d: %0d -> %0d -> %0d, %0d frames flagged",
           step, wt_repaired_cycle - fault_cycle, counter, hits_before, hits_after, hits_later,
           int'(up_flagged) - flagged_before);
  if (hits_after <= hits_before)
    env.error($sformatf("%s: counter %0d did not rise from %0d", step, counter, hits_before));
  if (hits_later != hits_after)
    env.error($sformatf("%s: counter %0d still rising (%0d then %0d)", step, counter, hits_after,
                        hits_later));
  if (int'(up_flagged) <= flagged_before) env.error($sformatf("%s: no frame flagged", step));
endtask

// SCRUB on each store in both states: the run state with one bound per store, the
// configuration state with the encoder's fault held through two bounds
task automatic test_wd_scrub();
  bz_rng rng;
  int accepts;
  int scope_counts[NumScopes];
  int trip_counts[NumMonitors];
  int indices[$];
  longint first;
  longint set_from;
  int sefi;
  bit shown;
  longint offset;
  rng = new(seed + 7100);
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  bring_up_decoder(64, WtDecoderMode);
  up_start();
  accepts = wt_plan_accepts(rng, env.slot_number + 70, 14_000, 4);
  env.wait_cycles(400);
  sefi = 0;

  // the run state
  for (int store = 0; store < NumStores; store++) begin
    string step;
    step = $sformatf("run state, %s", wt_scope_names[wt_store_scope(store)]);
    set_from = env.now();
    wt_scrub_fault(step, store, 1, rng, first, offset);
    sefi++;
    if (first >= 0) begin
      wt_repair(step, store, rng);
      wt_check_restored(step, store, first, set_from);
    end
  end

  // the configuration state
  env.leave_run();
  for (int store = 0; store < NumStores; store++) begin
    string step;
    int bounds;
    bounds = (store == WtEncoder) ? 2 : 1;
    step = $sformatf("configuration state, %s", wt_scope_names[wt_store_scope(store)]);
    set_from = env.now();
    wt_scrub_fault(step, store, bounds, rng, first, offset);
    sefi += bounds;
    if (first >= 0) begin
      wt_check_restoring_read(step, store, shown);
      if (!shown) env.error($sformatf("%s: RESTORING not shown after the recovery", step));
      wt_check_restored(step, store, first, set_from);
      wt_check_restoring_read({step, ", after the round"}, store, shown);
    end
  end
  env.enter_run();
  env.wait_cycles(2000);

  scope_counts = '{0, 3, 2, 0, 0};
  trip_counts = '{0, 0, sefi, 0, 0};
  wt_expect_recoveries_seen("scrub", scope_counts, trip_counts);
  wt_expect_counts("scrub", sefi, 0, 5'b00100);
  expect_recoveries(sefi, 0);
  env.wait_until(env.cycle_of(env.slot_number + 80, 3));
  env.drain(20_000);
  indices = {CntSuspectFrames, CntFramingErrors, CntAccepts, CntLostRecords, CntDroppedAccepts};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  $display("scrub: %0d recoveries, %0d accepts planned, %0d frames checked by the upset checker, %0d flagged",
           sefi, accepts, up_frames, up_flagged);
  pass_or_fail(4000, accepts / 2);
endtask
