module bz_watchdog
  import bz_pkg::*;
#(
    parameter int unsigned LockBound = LockBoundSlots,
    parameter int unsigned ScrubBound = ScrubBoundCycles,
    parameter int unsigned ReadoutBound = ReadoutBoundCycles,
    parameter int unsigned I2cBound = I2cBoundCycles
) (
    input  logic                               clk_i,
    input  logic          [          2:0]      rst_ni,
    // only the enables and the anomaly modes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t                            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               fe_valid_i,
    input  logic                               fe_first_i,
    // the grid is the watchdog's own, the timing unit's lock is read by an assertion only
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_slot_t                           slot_i,
    input  bz_cmd_t                            cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               trig_first_i,
    // only valid and present are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_trig_req_t                       trig_req_i,
    input  bz_ws_status_t [NumStores-1:0]      store_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bz_verdict_t                        verdict_i,
    input  logic                               held_i,
    input  logic                               ro_valid_i,
    input  logic                               sda_oe_i,
    output logic          [NumScopes-1:0][2:0] recover_no,
    output bz_wd_status_t                      status_o,
    output bz_events_t                         events_o
);

  localparam logic [PhaseWidth-1:0] PhaseVerdict = PhaseWidth'(1);
  localparam logic [PhaseWidth-1:0] PhaseLast = PhaseWidth'(WordsPerFrame - 1);
  // trigger word 0 of slot 0 leaves in phase 3 of slot 8
  localparam int unsigned TriggerLatency = 32;
  localparam int unsigned FirstCheckSlot = TriggerLatency / WordsPerFrame;
  localparam int unsigned AgeWidth = $clog2(FirstCheckSlot + 2);
  localparam logic [AgeWidth-1:0] AgeFirstCheck = AgeWidth'(FirstCheckSlot);
  localparam logic [AgeWidth-1:0] AgeMax = AgeWidth'(FirstCheckSlot + 1);
  // recoveries of the first three kinds queue, the I2C one runs beside them
  localparam int unsigned NumQueued = ScopeI2c;
  localparam int unsigned ScopeWidth = $clog2(NumQueued);
  localparam int unsigned StepWidth = $clog2(RecoveryCycles);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(RecoveryCycles - 1);
  localparam int unsigned NumTmr = 5;
  // round pulses a store still owes before it stops restoring
  localparam int unsigned RoundsWidth = 2;
  localparam logic [RoundsWidth-1:0] RoundsAfterStore = RoundsWidth'(1);
  localparam logic [RoundsWidth-1:0] RoundsAfterGrid = RoundsWidth'(2);

  typedef struct packed {
    logic locked;
    logic [PhaseWidth-1:0] phase;
    logic [AgeWidth-1:0] age;
    logic fe_seen;
    logic fe_seen_last;
  } record_t;

  typedef struct packed {
    logic [VerdictDelaySlots-1:0] present;
    logic requested;
  } verdicts_t;

  typedef struct packed {
    logic [NumQueued-1:0] waiting;
    logic active;
    logic [ScopeWidth-1:0] scope;
    logic [StepWidth-1:0] step;
    logic i2c_active;
    logic [StepWidth-1:0] i2c_step;
    logic [NumScopes-1:0] held;
    logic sefi_recovery;
    logic i2c_timeout;
  } sequencer_t;

  typedef struct packed {
    logic unsync;
    logic crossing_seen;
    logic period_seen;
    logic slot_unsync;
    logic relock;
  } tag_t;

  record_t record_d;
  record_t record_q;
  verdicts_t verdicts_d;
  verdicts_t verdicts_q;
  sequencer_t sequencer_d;
  sequencer_t sequencer_q;
  tag_t tag_d;
  tag_t tag_q;
  logic [NumStores-1:0][RoundsWidth-1:0] rounds_d;
  logic [NumStores-1:0][RoundsWidth-1:0] rounds_q;
  logic [NumStores-1:0] restoring;
  logic [NumTmr-1:0] mismatch;
  logic [NumStores-1:0] scrub_mismatch;
  logic lock_mismatch;
  logic readout_mismatch;
  logic i2c_mismatch;

  logic [NumScopes-1:0] request;
  logic [NumScopes-1:0] busy;
  logic [NumScopes-1:0] line_voted;
  logic grid_hold;

  logic lock_now;
  logic slot_step;
  logic frame_checked;
  logic frame_misplaced;
  logic frame_lost;
  logic frame_trip;
  logic lock_trip;
  logic [NumStores-1:0] store_enabled;
  logic [NumStores-1:0] scrub_trip;
  logic readout_trip;
  logic i2c_trip;
  logic [NumQueued-1:0] trips;
  logic [NumQueued-1:0] pending;
  logic [ScopeWidth-1:0] next_scope;
  logic slot_synced;
  logic train;

  // scope state
  always_comb begin
    for (int s = 0; s < NumQueued; s++) begin
      request[s] = sequencer_q.active && 32'(sequencer_q.scope) == s;
    end
    request[ScopeI2c] = sequencer_q.i2c_active;
    busy = request | sequencer_q.held;
    busy[NumQueued-1:0] |= sequencer_q.waiting;
  end

  // the grid's own record is cleared from the cycle after the request to the end of the reset
  assign grid_hold = request[ScopeGrid] || sequencer_q.held[ScopeGrid];

  // locked phase, locking in the same cycle as the timing unit
  assign lock_now  = !record_q.locked && fe_valid_i && fe_first_i;
  assign slot_step = record_q.locked && record_q.phase == PhaseVerdict;

  always_comb begin
    record_d = record_q;
    if (grid_hold) begin
      record_d = '0;
    end else if (lock_now) begin
      record_d = '{
          locked: 1'b1,
          phase: PhaseWidth'(1),
          age: '0,
          fe_seen: 1'b1,
          fe_seen_last: 1'b0
      };
    end else if (record_q.locked) begin
      record_d.phase = record_q.phase + 1'b1;
      if (record_q.phase == PhaseLast) begin
        record_d.age = (record_q.age == AgeMax) ? AgeMax : record_q.age + 1'b1;
        record_d.fe_seen_last = record_q.fe_seen || fe_valid_i;
        record_d.fe_seen = 1'b0;
      end else begin
        record_d.fe_seen = record_q.fe_seen || fe_valid_i;
      end
    end
  end

  bz_tmr_reg #(
      .T         (record_t),
      .ResetValue('0)
  ) u_record (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (record_d),
      .q_o       (record_q),
      .mismatch_o(mismatch[0])
  );

  // capture's verdict of cycle 2, eight slots on, against the framer's request of cycle 30
  always_comb begin
    verdicts_d = verdicts_q;
    if (grid_hold || !record_q.locked) begin
      verdicts_d = '0;
    end else if (slot_step) begin
      verdicts_d.present = {
        verdicts_q.present[VerdictDelaySlots-2:0],
        record_q.age != '0 && verdict_i.valid && verdict_i.present
      };
      verdicts_d.requested = trig_req_i.valid && trig_req_i.present;
    end
  end

  bz_tmr_reg #(
      .T         (verdicts_t),
      .ResetValue('0)
  ) u_verdicts (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (verdicts_d),
      .q_o       (verdicts_q),
      .mismatch_o(mismatch[1])
  );

  // FRAME
  assign frame_checked = record_q.locked &&
      (record_q.age == AgeMax || (record_q.age == AgeFirstCheck && record_q.phase == PhaseLast));
  assign frame_misplaced = frame_checked && (trig_first_i != (record_q.phase == PhaseLast));
  assign frame_lost = slot_step && verdicts_q.present[VerdictDelaySlots-1] && !verdicts_q.requested;
  assign frame_trip = cfg_i.watchdog[MonFrame] && !busy[ScopeGrid] &&
      (frame_misplaced || frame_lost);

  // LOCK, one step per slot in phase 1 for the slot before
  bz_wd_monitor #(
      .Bound(LockBound)
  ) u_lock (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (!cfg_i.watchdog[MonLock] || busy[ScopeGrid] || !record_q.locked),
      .step_i    (slot_step),
      .hold_i    (record_q.fe_seen_last && !(verdict_i.valid && verdict_i.present)),
      .trip_o    (lock_trip),
      .mismatch_o(lock_mismatch)
  );

  // SCRUB, one monitor per store
  assign store_enabled = {decoder_enabled(cfg_i), 1'b1};

  for (genvar i = 0; i < NumStores; i++) begin : g_scrub
    bz_wd_monitor #(
        .Bound(ScrubBound)
    ) u_scrub (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .clear_i   (!cfg_i.watchdog[MonScrub] || busy[ScopeStore+i]),
        .step_i    (1'b1),
        .hold_i    (store_enabled[i] && !store_status_i[i].round),
        .trip_o    (scrub_trip[i]),
        .mismatch_o(scrub_mismatch[i])
    );
  end

  // READOUT
  bz_wd_monitor #(
      .Bound(ReadoutBound)
  ) u_readout (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (!cfg_i.watchdog[MonReadout] || busy[ScopeReadout]),
      .step_i    (1'b1),
      .hold_i    (held_i && !ro_valid_i),
      .trip_o    (readout_trip),
      .mismatch_o(readout_mismatch)
  );

  // I2C
  bz_wd_monitor #(
      .Bound(I2cBound)
  ) u_i2c (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (!cfg_i.watchdog[MonI2c] || busy[ScopeI2c]),
      .step_i    (1'b1),
      .hold_i    (sda_oe_i),
      .trip_o    (i2c_trip),
      .mismatch_o(i2c_mismatch)
  );

  // recovery sequencer
  assign trips[ScopeGrid] = frame_trip || lock_trip;
  assign trips[ScopeStore] = scrub_trip[0];
  assign trips[ScopeDecStore] = scrub_trip[1];
  assign trips[ScopeReadout] = readout_trip;
  assign pending = sequencer_q.waiting | trips;

  always_comb begin
    next_scope = '0;
    for (int s = NumQueued - 1; s >= 0; s--) begin
      if (pending[s]) next_scope = ScopeWidth'(s);
    end
  end

  always_comb begin
    sequencer_d = sequencer_q;

    if (sequencer_q.active && sequencer_q.step != LastStep) begin
      sequencer_d.step = sequencer_q.step + 1'b1;
      sequencer_d.waiting = pending;
    end else if (|pending) begin
      sequencer_d.active = 1'b1;
      sequencer_d.scope = next_scope;
      sequencer_d.step = '0;
      sequencer_d.waiting = pending & ~(NumQueued'(1) << next_scope);
    end else begin
      sequencer_d.active = 1'b0;
      sequencer_d.step = '0;
      sequencer_d.waiting = '0;
    end

    if (sequencer_q.i2c_active && sequencer_q.i2c_step != LastStep) begin
      sequencer_d.i2c_step = sequencer_q.i2c_step + 1'b1;
    end else begin
      sequencer_d.i2c_active = i2c_trip;
      sequencer_d.i2c_step   = '0;
    end

    // the units' reset follows the request by one cycle, counted in its first cycle
    sequencer_d.held = request;
    sequencer_d.sefi_recovery = sequencer_q.active && sequencer_q.step == '0;
    sequencer_d.i2c_timeout = sequencer_q.i2c_active && sequencer_q.i2c_step == '0;
  end

  bz_tmr_reg #(
      .T         (sequencer_t),
      .ResetValue('0)
  ) u_sequencer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (sequencer_d),
      .q_o       (sequencer_q),
      .mismatch_o(mismatch[2])
  );

  // one registered copy of the voted request per reset line
  for (genvar s = 0; s < NumScopes; s++) begin : g_line
    for (genvar k = 0; k < 3; k++) begin : g_copy
      (* keep *) logic value_q;

      (* keep *) always_ff @(posedge clk_i or negedge rst_ni[k]) begin
        if (!rst_ni[k]) begin
          value_q <= 1'b1;
        end else begin
          value_q <= !request[s];
        end
      end

      assign recover_no[s][k] = value_q;
    end

    assign line_voted[s] = (recover_no[s][0] & recover_no[s][1]) |
        (recover_no[s][0] & recover_no[s][2]) | (recover_no[s][1] & recover_no[s][2]);
  end

  // TAG_UNSYNC, cleared at the slot at which the later of both counter resets acts
  assign slot_synced = (tag_q.crossing_seen || cmd_i.crossing_reset) &&
      (tag_q.period_seen || cmd_i.period_reset);
  assign train = tag_q.relock && record_q.locked;

  always_comb begin
    tag_d = tag_q;
    // The slot flag is left as it is. No unit reads tag_unsync before the record has
    // locked, and the first locked cycle is a slot step, which forms the flag again.
    if (grid_hold) begin
      tag_d.unsync = 1'b1;
      tag_d.crossing_seen = 1'b0;
      tag_d.period_seen = 1'b0;
      tag_d.relock = 1'b1;
    end else begin
      if (slot_step && tag_q.unsync) begin
        tag_d.crossing_seen = tag_q.crossing_seen || cmd_i.crossing_reset;
        tag_d.period_seen = tag_q.period_seen || cmd_i.period_reset;
        tag_d.unsync = !slot_synced;
      end
      if (slot_step) begin
        tag_d.slot_unsync = tag_q.unsync && !slot_synced;
      end
      if (train) begin
        tag_d.relock = 1'b0;
      end
    end
  end

  bz_tmr_reg #(
      .T         (tag_t),
      .ResetValue('0)
  ) u_tag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (tag_d),
      .q_o       (tag_q),
      .mismatch_o(mismatch[3])
  );

  // restoring, as round pulses still owed
  // A grid recovery leaves the sweeps where they were, so the first round after it may
  // have begun before it, and two are owed.
  // No round during a grid recovery pays, also not that of a disabled store, whose count
  // the recovery leaves as it was.
  always_comb begin
    for (int i = 0; i < NumStores; i++) begin
      rounds_d[i] = rounds_q[i];
      if (busy[ScopeGrid] && store_enabled[i]) begin
        rounds_d[i] = RoundsAfterGrid;
      end else if (busy[ScopeStore+i]) begin
        if (rounds_q[i] < RoundsAfterStore) rounds_d[i] = RoundsAfterStore;
      end else if (store_status_i[i].round && !busy[ScopeGrid] && rounds_q[i] != '0) begin
        rounds_d[i] = rounds_q[i] - 1'b1;
      end
    end
  end

  bz_tmr_reg #(
      .T         (logic [NumStores-1:0][RoundsWidth-1:0]),
      .ResetValue('0)
  ) u_restoring (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (rounds_d),
      .q_o       (rounds_q),
      .mismatch_o(mismatch[4])
  );

  always_comb begin
    for (int i = 0; i < NumStores; i++) restoring[i] = rounds_q[i] != '0;
  end

  // outputs
  always_comb begin
    status_o = '0;
    status_o.train = train;
    status_o.tag_unsync = slot_step ? tag_q.unsync && !slot_synced : tag_q.slot_unsync;
    status_o.unsync = tag_q.unsync;
    status_o.restoring = restoring;
  end

  always_comb begin
    events_o = '0;
    events_o.sefi_recovery = sequencer_q.sefi_recovery;
    events_o.i2c_timeout = sequencer_q.i2c_timeout;
    events_o.wd_frame = frame_trip;
    events_o.wd_lock = lock_trip;
    events_o.wd_scrub = |scrub_trip;
    events_o.wd_readout = readout_trip;
    events_o.tmr_mismatch = |{mismatch, scrub_mismatch, lock_mismatch, readout_mismatch,
                              i2c_mismatch};
  end

`ifndef SYNTHESIS
  logic assert_rst_n;
  logic [NumScopes-1:0][2:0] check_low_cycles;
  logic [NumQueued-1:0] check_owed;
  logic [NumQueued-1:0] check_start;
  logic [NumScopes-1:0] check_next;

  bz_rst_vote u_assert_rst (
      .rst_ni,
      .rst_no(assert_rst_n)
  );

  assign check_next = NumScopes'(1) << next_scope;

  // low cycles of each voted line, and trips not yet started, kept apart from the sequencer
  always_ff @(posedge clk_i) begin
    if (!assert_rst_n) begin
      check_low_cycles <= '0;
      check_owed <= '0;
    end else begin
      for (int s = 0; s < NumScopes; s++) begin
        check_low_cycles[s] <= line_voted[s] ? 3'd0 : check_low_cycles[s] + 3'd1;
      end
      check_owed <= (check_owed | trips) & ~check_start;
    end
  end

  always_comb begin
    for (int s = 0; s < NumQueued; s++) begin
      check_start[s] = request[s] && sequencer_q.step == '0;
    end
  end

  // verible splits system calls inside properties, so this block keeps its own layout
  // verilog_format: off

  for (genvar s = 0; s < NumScopes; s++) begin : g_check
    a_line_low_four :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        $rose(line_voted[s]) |-> check_low_cycles[s] == 3'(RecoveryCycles));

    a_line_low_at_most_four :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        32'(check_low_cycles[s]) <= RecoveryCycles);

    a_line_follows_request :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        line_voted[s] == !$past(request[s]));

    for (genvar k = 0; k < 3; k++) begin : g_copy
      a_copy_follows_vote :
      assert property (@(posedge clk_i) disable iff (!assert_rst_n)
          recover_no[s][k] != line_voted[s] |=> recover_no[s][k] == line_voted[s]);
    end

    // a line only moves just after a rising clock edge, with the clock still high, so no
    // unit sees a runt reset
    always @(line_voted[s]) begin
      if (rst_ni == '1) begin
        a_line_on_edge : assert (clk_i == 1'b1);
      end
    end
  end

  for (genvar s = 0; s < NumQueued; s++) begin : g_check_start
    a_start_after_trip :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        check_start[s] |-> $past(check_owed[s] || trips[s]));
  end

  a_i2c_start_after_trip :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      $rose(sequencer_q.i2c_active) |-> $past(i2c_trip));

  // an idle sequencer starts a trip at once, so the line is low from two cycles after it
  a_trip_resets_two_later :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      !sequencer_q.active && trips != '0 |->
      ##2 (line_voted & $past(check_next, 2)) == '0);

  a_i2c_trip_resets_two_later :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      i2c_trip |-> ##2 !line_voted[ScopeI2c]);

  a_trips_enabled :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      (!frame_trip || cfg_i.watchdog[MonFrame]) && (!lock_trip || cfg_i.watchdog[MonLock]) &&
      (scrub_trip == '0 || cfg_i.watchdog[MonScrub]) &&
      (!readout_trip || cfg_i.watchdog[MonReadout]) && (!i2c_trip || cfg_i.watchdog[MonI2c]));

  a_one_recovery :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      $countones(~line_voted[NumQueued-1:0]) <= 1);

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      $countones(request[NumQueued-1:0]) <= 1);

  a_unsync_by_grid :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      $rose(tag_q.unsync) |-> $past(grid_hold));

  for (genvar i = 0; i < NumStores; i++) begin : g_check_store
    a_restoring_by_store :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        $rose(restoring[i]) |-> $past(busy[ScopeStore+i] || busy[ScopeGrid]));

    a_rounds_at_most_two :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        rounds_q[i] <= RoundsAfterGrid);

    a_rounds_rise_by_recovery :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        rounds_q[i] > $past(rounds_q[i]) |->
        $past(busy[ScopeStore+i] || (busy[ScopeGrid] && store_enabled[i])));

    // a round ending in a reset cycle pays nothing
    a_rounds_fall_by_round :
    assert property (@(posedge clk_i) disable iff (!assert_rst_n)
        rounds_q[i] < $past(rounds_q[i]) |->
        $past(store_status_i[i].round && !busy[ScopeGrid] && !busy[ScopeStore+i]) &&
        rounds_q[i] == $past(rounds_q[i]) - 1'b1);
  end

  a_train_once :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      train |-> record_q.phase == PhaseVerdict && record_q.age == '0 ##1 !train);

  a_lock_with_timing :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      $rose(slot_i.locked) |-> $rose(record_q.locked));

  // verilog_format: on
`endif

endmodule
