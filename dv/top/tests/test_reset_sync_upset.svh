// one synchronizer copy held low across one rising edge, copies 3 to 5 are the store's
task automatic up_force_reset_copy(input int point);
  #1ps;
  case (point)
    0: force `UP_RST_SYNC.g_sync[0].stage_q = '0;
    1: force `UP_RST_SYNC.g_sync[1].stage_q = '0;
    2: force `UP_RST_SYNC.g_sync[2].stage_q = '0;
    3: force `UP_RST_SYNC_STORE.g_sync[0].stage_q = '0;
    4: force `UP_RST_SYNC_STORE.g_sync[1].stage_q = '0;
    default: force `UP_RST_SYNC_STORE.g_sync[2].stage_q = '0;
  endcase
  env.wait_cycles(1);
  #1ps;
  case (point)
    0: release `UP_RST_SYNC.g_sync[0].stage_q;
    1: release `UP_RST_SYNC.g_sync[1].stage_q;
    2: release `UP_RST_SYNC.g_sync[2].stage_q;
    3: release `UP_RST_SYNC_STORE.g_sync[0].stage_q;
    4: release `UP_RST_SYNC_STORE.g_sync[1].stage_q;
    default: release `UP_RST_SYNC_STORE.g_sync[2].stage_q;
  endcase
endtask

task automatic test_reset_sync_upset();
  bz_rng rng;
  int first_slot;
  int last_slot;
  int accepts;
  int forces;
  int tmr_before;
  int tmr_after;
  logic [7:0] status;
  logic [7:0] sticky;
  int indices[$];
  rng = new(seed + 1400);
  planned_cycles = 200_000;
  env.ro_rx.ready_percent = 60;
  bring_up(48);

  // accepts over the whole test, so entries are queued at every upset
  first_slot = env.slot_number + 4;
  last_slot = first_slot + 1200;
  accepts = 0;
  for (int slot = first_slot + 48; slot < last_slot; slot++) begin
    if (rng.chance(35)) begin
      env.command(slot, FcAccept, int'(rng.below(4)));
      accepts++;
    end
  end
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // each copy of both synchronizers, with traffic and queued records
  forces = 0;
  for (int store = 0; store < 2; store++) begin
    for (int copy = 0; copy < 3; copy++) begin
      env.wait_cycles(300 + int'(rng.below(4)));
      if (env.chain.readout.pending_records() == 0)
        env.error("no record queued at the synchronizer upset");
      $display("reset_sync_upset: copy %0d of the %0s synchronizer low at cycle %0d, phase %0d",
               copy, store != 0 ? "store" : "main", env.now(), env.relative(env.now()) % 4);
      up_force_reset_copy(3 * store + copy);
      forces++;
    end
  end

  env.wait_until(env.cycle_of(last_slot + 12, 3));
  env.drain(30_000);

  // state, settings and flags after the upsets
  env.read_status(status);
  if (status[1:0] !== 2'b11)
    env.error($sformatf("STATUS %h after the upsets, expected lock and run", status));
  env.reg_check(RegLatency, 6);
  env.reg_check(RegPeriodLen, 2);
  env.reg_check(RegCtrl, 1);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  up_read8(RegSticky0, sticky);
  $display("reset_sync_upset: %0d forces, TMR_CORRECTED %0d -> %0d", forces, tmr_before, tmr_after);
  if (tmr_after - tmr_before < forces)
    env.error(
        $sformatf(
        "TMR_CORRECTED rose by %0d for %0d synchronizer upsets", tmr_after - tmr_before, forces));
  if (sticky[StickyTmr] !== 1'b1) env.error($sformatf("TMR flag clear, STICKY0 %h", sticky));
  indices = {
    CntAccepts, CntFramingErrors, CntDroppedAccepts, CntLostRecords, CntParityHits, CntSuspectFrames
  };
  env.check_counters(indices);
  pass_or_fail(1200, accepts);
endtask
