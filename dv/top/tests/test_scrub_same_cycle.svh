// working words whose parity is broken right before the sweep rewrites them
localparam int SameCycleWords = 8;

// every bank registers its own copy of the broadcast write, so a word is rewritten one
// cycle after the broadcast
localparam int ParamWriteDelay = 1;

function automatic int up_same_cycle_address(input int target);
  if (target < 4) return ParamDenseWeightBase + 64 + target;
  return ParamConvWeightBase + 10 + target - 4;
endfunction

task automatic up_break_word(input int target, input int bit_index);
  case (target)
    0: `UP_FLIP_WORD(`UP_DENSE_BANK(0), 64, bit_index)
    1: `UP_FLIP_WORD(`UP_DENSE_BANK(0), 65, bit_index)
    2: `UP_FLIP_WORD(`UP_DENSE_BANK(0), 66, bit_index)
    3: `UP_FLIP_WORD(`UP_DENSE_BANK(0), 67, bit_index)
    4: `UP_FLIP_WORD(`UP_CONV_BANK(1), 1, bit_index)
    5: `UP_FLIP_WORD(`UP_CONV_BANK(1), 2, bit_index)
    6: `UP_FLIP_WORD(`UP_CONV_BANK(1), 3, bit_index)
    default: `UP_FLIP_WORD(`UP_CONV_BANK(1), 4, bit_index)
  endcase
endtask

// wait for the broadcast write of an address, false when a round passes without it
task automatic up_wait_write(input int address, output bit seen);
  int waited;
  waited = 0;
  while (!(`UP_PARAM_WR.valid === 1'b1 && `UP_PARAM_WR.addr == ParamAddrWidth'(address)) &&
         waited < 2 * ScrubRoundCycles) begin
    env.wait_cycles(1);
    waited++;
  end
  seen = (waited < 2 * ScrubRoundCycles);
  if (!seen) env.error($sformatf("no broadcast write of word %0d within two rounds", address));
endtask

task automatic test_scrub_same_cycle();
  bz_rng rng;
  bit seen;
  int address;
  int index;
  longint write_cycle;
  longint flip_cycle;
  bit [3:0] broken_phases;
  bit [3:0] stale_phases;
  int broken_trials;
  int stale_trials;
  int flagged_before;
  int flagged_trials;
  logic [15:0] value;
  int indices[$];
  rng = new(seed + 1200);
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  up_start();
  env.wait_cycles(200);

  // bad parity set 0 to 3 cycles before the sweep rewrites the word, so that the rewrite
  // meets the datapath reads at every phase of the slot
  broken_phases  = '0;
  broken_trials  = 0;
  flagged_trials = 0;
  for (int target = 0; target < SameCycleWords; target++) begin
    for (int lead = 0; lead < 4; lead++) begin
      address = up_same_cycle_address(target);
      up_wait_write(address - lead, seen);
      if (!seen) continue;
      env.wait_cycles(ParamWriteDelay);
      flip_cycle = env.now();
      up_open_window(env.now(), 200);
      flagged_before = int'(up_flagged);
      #1ps;
      up_break_word(target, int'(rng.below(8)));
      if (lead > 0) begin
        up_wait_write(address, seen);
        if (!seen) continue;
        env.wait_cycles(ParamWriteDelay);
      end
      write_cycle = env.now();
      broken_phases[env.relative(write_cycle)%4] = 1'b1;
      env.coverage.scrub_rewrite(1'b0, int'(env.relative(write_cycle) % 4));
      broken_trials++;
      $display("scrub_same_cycle: word %0d broken %0d cycles before its rewrite in phase %0d",
               address, write_cycle - flip_cycle, env.relative(write_cycle) % 4);
      env.wait_cycles(250);
      if (int'(up_flagged) > flagged_before) flagged_trials++;
    end
  end

  // stale but well-formed working words: a new golden value by deposit, then every frame
  // must use either the old or the new value, switch once and stay unflagged; the sweep
  // drifts against the slot grid from round to round, so each word is tried in two rounds
  // and trials go on until every phase has been met
  stale_phases = '0;
  stale_trials = 0;
  for (int target = 0; target < 24 && !(target >= 8 && stale_phases == 4'hF); target++) begin
    index   = 200 + target / 2;
    address = ParamDenseWeightBase + index;
    up_wait_write(address - 100, seen);
    if (!seen) continue;
    up_stale_old = env.params.copy();
    up_stale_switched = 1'b0;
    up_stale_first = env.relative(env.now()) / 4 - 12;
    up_stale_last = 64'sh7FFF_FFFF_FFFF_FFFF;
    env.loose_first.push_back(env.relative(env.now()) - 64);
    env.loose_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
    value = 16'(-int'(env.params.dw(index / DenseInputs, index % DenseInputs)) +
                ((env.params.dw(index / DenseInputs, index % DenseInputs) >= 0) ? -60 : 60));
    golden_data = value;
    #1ps;
    `BZ_GOLDEN_MEM[address]   = golden_code;
    env.params.words[address] = value;
    up_wait_write(address, seen);
    if (!seen) continue;
    if (`UP_PARAM_WR.data !== value)
      env.error(
          $sformatf(
          "sweep writes %h to word %0d, the golden word is %h", `UP_PARAM_WR.data, address, value));
    env.wait_cycles(ParamWriteDelay);
    write_cycle = env.now();
    stale_phases[env.relative(write_cycle)%4] = 1'b1;
    env.coverage.scrub_rewrite(1'b1, int'(env.relative(write_cycle) % 4));
    $display("scrub_same_cycle: stale word %0d rewritten in phase %0d", address, env.relative(
             write_cycle) % 4);
    stale_trials++;
    up_stale_last = env.relative(write_cycle) / 4 + 2;
    env.loose_last[$] = env.relative(write_cycle);
    env.wait_until(env.cycle_of(int'(up_stale_last) + 12, 3));
    up_stale_first = -1;
    up_stale_last  = -1;
  end

  env.wait_cycles(400);
  $display("scrub_same_cycle: %0d broken-word trials at phases %b, %0d of them flagged",
           broken_trials, broken_phases, flagged_trials);
  $display(
      "scrub_same_cycle: %0d stale-word trials at phases %b, %0d frames on the old and %0d on the new value",
      stale_trials, stale_phases, up_stale_old_frames, up_stale_new_frames);
  if (broken_trials != 4 * SameCycleWords || broken_phases != 4'hF)
    env.error($sformatf("%0d broken-word trials at phases %b", broken_trials, broken_phases));
  if (stale_trials < 8 || stale_phases != 4'hF)
    env.error($sformatf("%0d stale-word trials at phases %b", stale_trials, stale_phases));
  if (up_stale_old_frames == 0 || up_stale_new_frames == 0)
    env.error("the stale trials did not show both the old and the new value");
  if (up_frames < 3000)
    env.error($sformatf("only %0d frames checked by the upset checker", up_frames));
  indices = {CntFramingErrors, CntSuspectFrames};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  pass_or_fail(3000, 0);
endtask
