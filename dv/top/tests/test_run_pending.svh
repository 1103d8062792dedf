// state changes while the weight store has priority scrubs waiting

// the dense weights of the last four latents are kept broken by a storm: every slot a word
// that holds its clean value again is flipped, so that parity reports outrun the round's
// scrub budget and the store stays busy until the storm stops
localparam int RpFirstLatent = 12;
localparam int RpLatents = 4;

localparam int RpStatusLocked = 0;
localparam int RpStatusRun = 1;
localparam int RpStatusPending = 2;
localparam int RpStatusBusy = 5;

`define RP_SERIALIZER_CRC dut.u_readout.u_serializer.u_crc

event rp_snapshot;
event rp_storm_tick;
logic [15:0] rp_clean[RpLatents][DenseInputs];
int unsigned rp_storm_flips;
bit rp_storm_on;
int rp_written[3] = '{-1, -1, -1};

// addresses broadcast at the last three edges
always @(posedge clk) begin
  rp_written[2] = rp_written[1];
  rp_written[1] = rp_written[0];
  rp_written[0] = `UP_PARAM_WR.valid ? int'(`UP_PARAM_WR.addr) : -1;
end

for (genvar k = 0; k < RpLatents; k++) begin : g_rp_latent
  for (genvar i = 0; i < DenseInputs; i++) begin : g_rp_word
    always @(rp_snapshot) begin
      rp_clean[k][i] = 16'(`UP_DENSE_BANK(RpFirstLatent + k).g_word[i].word_q);
    end

    localparam int Address = ParamDenseWeightBase + DenseInputs * (RpFirstLatent + k) + i;

    // no flip next to a broadcast write of the word, because the bank asserts that a written
    // word is still clean in the following cycle
    always @(rp_storm_tick) begin
      if (16'(`UP_DENSE_BANK(RpFirstLatent + k).g_word[i].word_q) == rp_clean[k][i] &&
          !(Address inside {rp_written})) begin
        `UP_FLIP_WORD(`UP_DENSE_BANK(RpFirstLatent + k), i, 0)
        rp_storm_flips++;
      end
    end
  end
end

task automatic rp_storm();
  while (rp_storm_on) begin
    #1ps;
    ->rp_storm_tick;
    env.wait_cycles(4);
  end
endtask

task automatic rp_storm_start();
  rp_storm_on = 1'b1;
  fork
    rp_storm();
  join_none
endtask

// loose and uncertain windows from a cycle until closed
function automatic int rp_open_window(input longint cycle);
  up_open_window(cycle, 64'sh7FFF_FFFF);
  return env.loose_last.size() - 1;
endfunction

function automatic void rp_close_window(input int index, input longint cycle);
  longint last;
  last = env.relative(cycle);
  env.loose_last[index] = last;
  foreach (env.uncertain_first[i]) begin
    if (env.uncertain_first[i] == env.loose_first[index] && env.uncertain_last[i] > last)
      env.uncertain_last[i] = last;
  end
endfunction

// STATUS against the state the bench knows, with the request pending only while the
// store has work
task automatic rp_read_status(input string step, output logic [7:0] status);
  env.read_status(status);
  $display("%s: STATUS %b at cycle %0d, store %s", step, status, env.now(),
           dut.ws_status.idle ? "idle" : "busy");
  if (status[RpStatusLocked] !== 1'b1) env.error($sformatf("%s: STATUS %b not locked", step, status));
  if (status[RpStatusRun] === 1'b1 && status[RpStatusPending] !== 1'b0)
    env.error($sformatf("%s: STATUS %b shows a pending request in the run state", step, status));
  if (status[RpStatusPending] === 1'b1 && status[RpStatusBusy] !== 1'b1)
    env.error($sformatf("%s: STATUS %b shows a request pending on an idle store", step, status));
endtask

// PARITY_HITS must settle once every broken word has been scrubbed
task automatic rp_expect_repaired(input string step);
  int hits_before;
  int hits_after;
  env.wait_cycles(ScrubRoundCycles + 2 * TriggerLatency);
  up_read16(up_counter_pointer(CntParityHits), hits_before);
  env.wait_cycles(ScrubRoundCycles);
  up_read16(up_counter_pointer(CntParityHits), hits_after);
  if (hits_after != hits_before)
    env.error($sformatf("%s: PARITY_HITS still rising (%0d then %0d)", step, hits_before,
                        hits_after));
  $display("%s: PARITY_HITS %0d and settled", step, hits_after);
endtask

// the parity flop of the crc register is flipped, so the record and its crc stay those of
// the model and only trailer bit 28 is added
task automatic rp_serializer_upset();
  int slot;
  int waited;
  slot = int'(env.relative(env.now()) / 4) + 8;
  env.command(slot + 64, FcAccept, 1);
  env.command(slot + 72, FcAccept, 1);
  env.trailer_flags[0] = 4'b0001;
  env.trailer_flags[1] = 4'b0000;
  waited = 0;
  while (!(vif.ro_valid === 1'b1 && vif.ro_first === 1'b1) && waited < 2000) begin
    env.wait_cycles(1);
    waited++;
  end
  if (waited >= 2000) env.error("no record started after the accept");
  env.wait_cycles(6);
  #1ps;
  `RP_SERIALIZER_CRC.parity_q ^= 1'b1;
  env.wait_until(env.cycle_of(slot + 72, 3) + 200);
  env.drain(2000);
  if (env.trailer_flags_checked != 2)
    env.error($sformatf("%0d trailers checked, 2 expected", env.trailer_flags_checked));
endtask

task automatic test_run_pending();
  int window;
  int hits;
  int hits_end;
  int busy_reads;
  int polls;
  longint requested;
  logic [7:0] status;
  logic [7:0] data[$];
  int indices[$];
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  up_start();
  env.wait_cycles(200);
  ->rp_snapshot;
  #1ps;

  // leave the run state with the store busy
  up_read16(up_counter_pointer(CntParityHits), hits);
  window = rp_open_window(env.now());
  rp_storm_start();
  env.wait_cycles(16);
  env.leave_run();
  rp_read_status("after leaving", status);
  if (status[RpStatusRun] !== 1'b0 || status[RpStatusPending] !== 1'b0)
    env.error($sformatf("after leaving: STATUS %b still in the run state or pending", status));
  if (status[RpStatusBusy] !== 1'b1)
    env.error($sformatf("after leaving: STATUS %b shows the store idle during the storm", status));

  // request the run state with the store busy, stop the storm after two busy reads
  requested = env.now();
  env.uncertain_first.push_back(env.relative(requested));
  env.uncertain_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
  data = {8'h01};
  env.reg_write(RegCtrl, data);
  busy_reads = 0;
  polls = 0;
  do begin
    rp_read_status($sformatf("request poll %0d", polls), status);
    polls++;
    if (status[RpStatusRun] !== 1'b1) begin
      if (status[RpStatusPending] !== 1'b1)
        env.error($sformatf("request poll %0d: STATUS %b neither run nor pending", polls, status));
      if (status[RpStatusBusy] === 1'b1) busy_reads++;
      if (rp_storm_on && busy_reads >= 2) begin
        rp_storm_on = 1'b0;
        $display("storm stopped at cycle %0d after %0d flips", env.now(), rp_storm_flips);
      end
    end else if (rp_storm_on) begin
      env.error($sformatf("request poll %0d: run state entered during the storm", polls));
    end
  end while (status[RpStatusRun] !== 1'b1 && polls < 30);
  rp_storm_on = 1'b0;
  if (status[RpStatusRun] !== 1'b1) env.error("run state not entered");
  if (busy_reads < 2)
    env.error($sformatf("only %0d reads found the request pending on a busy store", busy_reads));
  env.regs.enter_run();
  env.chain.note_run(env.relative(env.now()), 1'b1);
  env.uncertain_last[$] = env.relative(env.now());

  // the repaired words give clean frames in the run state
  rp_expect_repaired("run entered");
  rp_close_window(window, env.now());
  rp_read_status("repaired", status);
  if (status[RpStatusRun] !== 1'b1 || status[RpStatusBusy] !== 1'b0)
    env.error($sformatf("repaired: STATUS %b expected run and idle store", status));
  up_read16(up_counter_pointer(CntParityHits), hits_end);
  if (hits_end <= hits)
    env.error($sformatf("PARITY_HITS %0d did not rise from %0d", hits_end, hits));

  // crc register of the serializer flipped halfway through a data record, the next record clean
  rp_serializer_upset();
  env.wait_cycles(800);

  indices = {CntSuspectFrames, CntFramingErrors};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  if (up_frames < 1500)
    env.error($sformatf("only %0d frames checked by the upset checker", up_frames));
  $display("run_pending: %0d storm flips, %0d frames checked, %0d suspect, %0d wrong and suspect",
           rp_storm_flips, up_frames, up_flagged, up_wrong_flagged);
  pass_or_fail(2000, 2);
endtask
