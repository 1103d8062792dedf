// kind of the expected record with an event number, RecEmpty when the model holds none
function automatic rec_type_e wdg_kind(input logic [23:0] number);
  foreach (env.chain.readout.stream[i])
    if (env.chain.readout.stream[i].event_number == number) return env.chain.readout.stream[i].kind;
  return RecEmpty;
endfunction

// A grid recovery by the side-band fault while a record is on the readout link, while the
// copy of an accept decided two cycles before the reset is in flight, and in the middle of
// a histogram read. The record on the link completes, the cut copy gives a no-data record
// with its own event number, an accept 42 cycles before the reset still gives its data
// record, and the histogram read and a second one return every value of the model.
task automatic wdg_part(input string step, input bit run_state, inout int accepts);
  int fault_slot;
  int unsigned recoveries_before[NumScopes];
  int records;
  int words_on_link;
  longint first;
  logic [23:0] cut_event;
  bit kept;
  bit read_done;
  if (run_state && !env.chain.cfg.run) env.enter_run();
  if (!run_state && env.chain.cfg.run) env.leave_run();
  env.ro_rx.ready_percent = 35;

  // a period in the frozen bank to read
  hist_snapshot();
  hist_check_swap(step);

  // the fault about 20,000 cycles into a read of the whole bank
  fault_slot = env.slot_number + 5000;
  fault_slot = int'(wd_present_slot) + 8 * ((fault_slot - int'(wd_present_slot)) / 8);
  // Five records ahead of the fault, so that one is on the link at the recovery and the
  // derandomizer still has room for the two accepts around it. A record takes about 77
  // cycles at 35 percent ready.
  for (int slot = fault_slot - 40; slot < fault_slot - 4; slot += 8) begin
    env.command(slot, FcAccept, slot % 4);
    accepts++;
  end
  env.command(fault_slot - 1, FcAccept, 2);
  env.command(fault_slot + 9, FcAccept, 1);
  accepts += 2;
  read_done = 1'b0;
  fork
    begin
      env.hist_read(kept);
      read_done = 1'b1;
    end
  join_none
  env.wait_until(env.cycle_of(fault_slot, 0));
  if (read_done) env.error($sformatf("%s: the histogram read ended before the fault", step));
  recoveries_before = env.recoveries;
  cut_event = env.chain.readout.next_event;
  wd_clear_present(fault_slot);
  env.regs.count(CntTmrCorrected);
  wd_wait_recovery(ScopeGrid, 200, first);
  words_on_link = env.ro_rx.words.size();
  records = int'(env.ro_rx.records);
  if (first != env.cycle_of(fault_slot, 3) + 36 || first != env.frame_trip + 2)
    env.error($sformatf("%s: grid recovery from cycle %0d, cycle 36 of slot %0d is %0d", step, first,
                        fault_slot, env.cycle_of(fault_slot, 3) + 36));
  for (int scope = 0; scope < NumScopes; scope++) begin
    if (env.recoveries[scope] != recoveries_before[scope] + (scope == ScopeGrid))
      env.error($sformatf("%s: %0d recoveries of scope %0d", step, env.recoveries[scope], scope));
  end
  if (words_on_link == 0)
    env.error($sformatf("%s: no record on the readout link at the recovery", step));
  wait (read_done);
  if (!kept) env.error($sformatf("%s: the histogram read across the recovery was not kept", step));

  // nothing cleared: the frozen bank read again, then the bank that counted across the
  // recovery, frozen by a snapshot after the relock
  env.hist_read_kept(2);
  env.command(env.slot_number + 2, FcCrossingReset, 0);
  env.command(env.slot_number + 3, FcPeriodReset, 0);
  env.wait_until(env.cycle_of(env.slot_number + 6, 0));
  hist_snapshot();
  hist_check_swap(step);
  env.hist_read_kept(3);
  env.drain(40_000);
  if (int'(env.ro_rx.records) == records)
    env.error($sformatf("%s: no record completed after the recovery", step));
  if (wdg_kind(cut_event) != RecNoData || wdg_kind(cut_event - 24'd1) != RecData)
    env.error($sformatf("%s: event %0d gives record type %h, event %0d type %h, no data and data expected",
                        step, cut_event, wdg_kind(cut_event), cut_event - 24'd1,
                        wdg_kind(cut_event - 24'd1)));
  $display("%s: recovery from cycle %0d with %0d words of a record on the link, event %0d cut to no data",
           step, first, words_on_link, cut_event);
endtask

task automatic test_wd_grid_inflight();
  int accepts;
  int left_out[$];
  // a read of the whole bank takes about 87,500 cycles, and each part makes at least three
  planned_cycles = 1_200_000;
  env.quiet = 1'b1;
  bring_up(WdfLatency);
  wd_find_present();
  accepts = 0;
  wdg_part("grid recovery in flight, run", 1'b1, accepts);
  wdg_part("grid recovery in flight, configuration", 1'b0, accepts);
  left_out = {};
  wd_check_counters(left_out);
  env.check_sticky(env.chain.flags());
  expect_recoveries(2, 0);
  pass_or_fail(5000, accepts);
endtask
