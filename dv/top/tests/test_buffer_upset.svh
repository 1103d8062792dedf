task automatic test_buffer_upset();
  int slots  [5] = '{300, 340, 380, 420, 460};
  bit [3:0] flags[5] = '{4'b0010, 4'b0010, 4'b0010, 4'b1000, 4'b0100};
  int indices[$];
  int extra[NumCounters];
  int events;
  planned_cycles = 80_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);

  events = 0;
  foreach (slots[i]) begin
    env.command(slots[i] + 64, FcAccept, 1);
    env.command(slots[i] + 65, FcAccept, 2);
    env.trailer_flags[events]   = flags[i];
    env.trailer_flags[events+1] = 4'b0000;
    events += 2;
  end

  // rows are slot numbers modulo 256, written by cycle 8 of their slot
  env.wait_until(env.cycle_of(slots[0], 3) + 20);
  #1ps;
  upset_bank(1, slots[0] % LbRows, 17);
  env.wait_until(env.cycle_of(slots[1], 3) + 20);
  #1ps;
  upset_meta(slots[1] % LbRows, 3);
  env.wait_until(env.cycle_of(slots[2], 3) + 20);
  #1ps;
  upset_bank(3, slots[2] % LbRows, 200);

  // two check bits of one codeword, so the record is uncorrectable but its data intact
  env.wait_until(env.cycle_of(slots[3], 3) + 20);
  #1ps;
  upset_bank(2, slots[3] % LbRows, 200);
  upset_bank(2, slots[3] % LbRows, 202);
  env.wait_until(env.cycle_of(slots[4], 3) + 20);
  #1ps;
  upset_meta(slots[4] % LbRows, MetaDataWidth + 1);
  upset_meta(slots[4] % LbRows, MetaDataWidth + 3);

  env.wait_until(env.cycle_of(slots[4] + 80, 3));
  env.drain(5_000);
  if (env.trailer_flags_checked != events)
    env.error($sformatf("%0d trailers checked, %0d expected", env.trailer_flags_checked, events));
  indices = {CntBufferCorrected, CntBufferUncorrectable, CntAccepts};
  foreach (extra[i]) extra[i] = 0;
  extra[CntBufferCorrected] = 3;
  extra[CntBufferUncorrectable] = 2;
  env.check_counters(indices, extra);
  pass_or_fail(400, events);
endtask
