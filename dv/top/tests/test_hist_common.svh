// values one kept read compares: two HIST_SEQ, three latched values, six unmapped bytes and,
// for a whole bank, the 33 words
localparam int HistLatchedValues = 11;
localparam int HistBankValues = HistLatchedValues + HistWords;

// the latched values after a swap, read again when another swap falls in the read
task automatic hist_check_swap(input string what);
  bit kept;
  kept = 1'b0;
  for (int i = 0; i < 3 && !kept; i++) env.hist_read_latched(kept);
  if (!kept) env.error($sformatf("%s: no read of the latched values kept", what));
  else if (!env.quiet) $display("%s: HIST_SEQ %0d", what, env.chain.hist.seq());
endtask

// a snapshot command acting two slots on, waited for until its slot's frames are counted
task automatic hist_snapshot(input int phase = 0);
  int slot;
  slot = env.slot_number + 2;
  env.command(slot, FcSnapshot, phase);
  env.wait_until(env.cycle_of(slot + 12, 3));
endtask

// flags 18 to 20 against the model, the others left to the tests that raise them
task automatic hist_check_flags();
  logic [NumSticky-1:0] ignore;
  ignore = '1;
  ignore[StickyHistCorrected] = 1'b0;
  ignore[StickyHistUncorrectable] = 1'b0;
  ignore[StickyHistParity] = 1'b0;
  env.check_sticky('0, ignore);
endtask

task automatic hist_finish(input int planned, input int min_frames);
  int indices[$];
  int extra[NumCounters];
  extra[CntSuspectFrames] = int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames];
  indices = {CntHistCorrected, CntHistUncorrectable, CntHistParityHits, CntSuspectFrames,
             CntFramingErrors, CntRefusedWrites, CntParityHits};
  env.check_counters(indices, extra);
  hist_check_flags();
  $display("%s: %0d histogram values compared (%0d planned), %0d reads kept, %0d discarded, %0d swaps",
           test_name, env.hist_values_compared, planned, env.hist_reads_kept,
           env.hist_reads_discarded, env.chain.hist.state.swaps);
  if (env.hist_values_compared < planned)
    env.error($sformatf("only %0d histogram values compared, %0d planned",
                        env.hist_values_compared, planned));
  pass_or_fail(min_frames, 0);
endtask
