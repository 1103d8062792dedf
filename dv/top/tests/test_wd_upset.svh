// single upsets in the watchdog and its recovery lines under traffic

function automatic bit wu_in_watchdog(input string name);
  return name.len() > 11 && name.substr(0, 10) == "u_watchdog.";
endfunction

// Copies of the watchdog's triplicated registers, and the flops of its recovery lines: each
// line is one copy of a one-bit register per scope (g_line[s]), whose copy k drives line k.
function automatic void wu_find(output int copies[$], output int lines[NumScopes][3]);
  copies = {};
  foreach (lines[s, k]) lines[s][k] = -1;
  for (int i = 0; i < UpsetFlops; i++) begin
    if (!wu_in_watchdog(upset_flop_name[i]) || !du_contains(upset_flop_name[i], ".g_copy[")) continue;
    if (!du_contains(upset_flop_name[i], ".g_line[")) begin
      copies.push_back(i);
      continue;
    end
    for (int s = 0; s < NumScopes; s++) begin
      for (int k = 0; k < 3; k++) begin
        if (upset_flop_name[i] == $sformatf("u_watchdog.g_line[%0d].g_copy[%0d].value_q", s, k))
          lines[s][k] = i;
      end
    end
  end
endfunction

// Every copy of every triplicated register of the watchdog flipped once under traffic, far
// apart so each flip is its own mismatch cycle, then one line of each scope lowered for one
// cycle by flipping its flop just after a rising edge. Nothing may recover or trip, no
// output may change, and only TMR_CORRECTED counts.
task automatic test_wd_upset();
  bz_rng rng;
  int copies[$];
  int lines[NumScopes][3];
  int accepts;
  int flips;
  int line_flips;
  int tmr_start;
  int tmr_copies;
  int tmr_end;
  int scope_counts[NumScopes];
  int trip_counts[NumMonitors];
  int indices[$];
  logic [7:0] data[$];
  rng = new(seed + 7500);
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 70;
  wu_find(copies, lines);
  $display("upset: %0d watchdog copies besides the recovery lines", copies.size());
  if (copies.size() == 0 || copies.size() % 3 != 0)
    env.error($sformatf("%0d watchdog copies found, a multiple of three expected", copies.size()));
  foreach (lines[s, k]) begin
    if (lines[s][k] < 0 || upset_flop_width[lines[s][k]] != 1)
      env.error($sformatf("recovery line %0d of scope %0d not found as a one-bit copy", k, s));
  end

  bring_up_decoder(64, WtDecoderMode);
  accepts = wt_plan_accepts(rng, env.slot_number + 70, 5000, 20);
  env.wait_cycles(400);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_start);

  // every copy, at a phase that turns with every flip
  flips = 0;
  foreach (copies[i]) begin
    env.wait_cycles(37 + int'(rng.below(8)));
    while (env.relative(env.now()) % 4 != flips % 4) env.wait_cycles(1);
    #1ps;
    du_flip(copies[i], int'(rng.below(upset_flop_width[copies[i]])));
    flips++;
  end
  env.wait_cycles(40);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_copies);

  // one line of each scope, copy chosen at random, flipped just after a rising edge so the
  // line is low for the rest of the cycle
  line_flips = 0;
  for (int scope = 0; scope < NumScopes; scope++) begin
    int copy;
    copy = int'(rng.below(3));
    if (lines[scope][copy] < 0) continue;
    env.wait_cycles(37 + int'(rng.below(8)));
    @(posedge clk);
    #1ps;
    du_flip(lines[scope][copy], 0);
    $display("line %0d of scope %0d flipped in cycle %0d", copy, scope, env.now());
    line_flips++;
    env.wait_cycles(2);
    if (wt_single_lows[scope] != 1)
      env.error($sformatf("%s line %0d flipped, %0d cycles seen with one line low",
                          wt_scope_names[scope], copy, wt_single_lows[scope]));
  end
  env.wait_cycles(40);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_end);

  env.wait_until(env.cycle_of(env.slot_number + 80, 3));
  env.drain(20_000);

  // a line copy mismatches for a cycle, and the copies of the scope's registers that it
  // resets mismatch until the vote repairs them
  $display("upset: %0d copy flips raised TMR_CORRECTED by %0d, %0d line flips by %0d", flips,
           tmr_copies - tmr_start, line_flips, tmr_end - tmr_copies);
  if (tmr_copies - tmr_start != flips)
    env.error($sformatf("TMR_CORRECTED rose by %0d for %0d copy flips", tmr_copies - tmr_start,
                        flips));
  if (tmr_end - tmr_copies < line_flips || tmr_end - tmr_copies > 3 * line_flips)
    env.error($sformatf("TMR_CORRECTED rose by %0d for %0d line flips", tmr_end - tmr_copies,
                        line_flips));
  env.reg_read(RegSticky0, 1, data);
  if (data[0][StickyTmr] !== 1'b1) env.error($sformatf("TMR flag clear, STICKY0 %h", data[0]));

  scope_counts = '{0, 0, 0, 0, 0};
  trip_counts = '{0, 0, 0, 0, 0};
  wt_expect_recoveries_seen("upset", scope_counts, trip_counts);
  wt_expect_counts("upset", 0, 0, 5'b00000);
  expect_recoveries(0, 0);
  env.regs.count(CntTmrCorrected, tmr_end - tmr_start);
  env.check_sticky(env.chain.flags());
  indices = {CntTmrCorrected, CntSuspectFrames, CntFramingErrors, CntAccepts, CntParityHits,
             CntDecParityHits, CntLostRecords, CntDroppedAccepts};
  env.check_counters(indices);
  pass_or_fail(2000, accepts / 2);
endtask
