module formal_watchdog
  import bz_pkg::*;
#(
    parameter int unsigned LockBound = 2,
    parameter int unsigned ScrubBound = 3,
    parameter int unsigned ReadoutBound = 3,
    parameter int unsigned I2cBound = 4
) (
    input  logic                               clk_i,
    input  bz_cfg_t                            cfg_i,
    input  logic                               fe_valid_i,
    input  logic                               fe_first_i,
    input  bz_slot_t                           slot_i,
    input  bz_cmd_t                            cmd_i,
    input  logic                               trig_first_i,
    input  bz_trig_req_t                       trig_req_i,
    input  bz_verdict_t                        verdict_i,
    input  bz_ws_status_t [NumStores-1:0]      store_status_i,
    input  logic                               held_i,
    input  logic                               ro_valid_i,
    input  logic                               sda_oe_i,
    output logic          [NumScopes-1:0][2:0] recover_no,
    output bz_wd_status_t                      status_o,
    output bz_events_t                         events_o
);

  localparam int unsigned NumQueued = ScopeI2c;
  localparam int unsigned RunWidth = 8;
  localparam int unsigned AgeWidth = 4;
  localparam int unsigned FirstCheckSlot = 8;
  // a recovery's countdown from its start: 5 in the cycle after, the lines low from 4 to 1
  localparam logic [2:0] CountStart = 3'd5;
  localparam logic [2:0] CountLowFirst = 3'd4;
  localparam logic [2:0] CountLastRequest = 3'd2;

  // The initial value stands for power-up, the proof starts from it and resets once.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic started = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */
  logic [2:0] rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = {3{started}};

  // every input is free in every cycle
  bz_watchdog #(
      .LockBound   (LockBound),
      .ScrubBound  (ScrubBound),
      .ReadoutBound(ReadoutBound),
      .I2cBound    (I2cBound)
  ) u_watchdog (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .fe_valid_i    (fe_valid_i),
      .fe_first_i    (fe_first_i),
      .slot_i        (slot_i),
      .cmd_i         (cmd_i),
      .trig_first_i  (trig_first_i),
      .trig_req_i    (trig_req_i),
      .verdict_i     (verdict_i),
      .store_status_i(store_status_i),
      .held_i        (held_i),
      .ro_valid_i    (ro_valid_i),
      .sda_oe_i      (sda_oe_i),
      .recover_no    (recover_no),
      .status_o      (status_o),
      .events_o      (events_o)
  );

  // reference of the rules, written as countdowns per scope
  logic [NumScopes-1:0][2:0] count_q;
  logic [NumQueued-1:0] waiting_q;
  logic [NumScopes-1:0] blocked;
  logic [NumScopes-1:0] expected_low;
  logic sequencer_free;

  always_comb begin
    sequencer_free = 1'b1;
    for (int s = 0; s < NumScopes; s++) begin
      expected_low[s] = count_q[s] != '0 && count_q[s] <= CountLowFirst;
      blocked[s] = count_q[s] != '0;
      if (s < NumQueued) begin
        blocked[s] |= waiting_q[s];
        sequencer_free &= count_q[s] <= CountLastRequest;
      end
    end
  end

  // grid record: lock, phase, slots since lock, words seen in this and the last slot
  logic locked_q;
  logic [1:0] phase_q;
  logic [AgeWidth-1:0] age_q;
  logic seen_q;
  logic seen_last_q;
  logic [VerdictDelaySlots-1:0] present_q;
  logic requested_q;
  logic grid_hold;
  logic slot_step;

  assign grid_hold = count_q[ScopeGrid] != '0;
  assign slot_step = locked_q && phase_q == 2'd1;

  // monitors
  logic [RunWidth-1:0] run_lock_q;
  logic [RunWidth-1:0] run_readout_q;
  logic [RunWidth-1:0] run_i2c_q;
  logic [NumStores-1:0][RunWidth-1:0] run_scrub_q;
  logic frame_trip;
  logic lock_bad;
  logic lock_trip;
  logic readout_trip;
  logic i2c_trip;
  logic [NumStores-1:0] scrub_trip;
  logic [NumStores-1:0] scrub_hold;
  logic [NumQueued-1:0] trips;
  logic [NumQueued-1:0] pending;
  logic [NumQueued-1:0] chosen;
  logic [NumStores-1:0] store_enabled;

  assign frame_trip = cfg_i.watchdog[MonFrame] && !blocked[ScopeGrid] && locked_q && (
      ((age_q > AgeWidth'(FirstCheckSlot) ||
        (age_q == AgeWidth'(FirstCheckSlot) && phase_q == 2'd3)) &&
       trig_first_i != (phase_q == 2'd3)) ||
      (slot_step && present_q[VerdictDelaySlots-1] && !requested_q));

  assign lock_bad = seen_last_q && !(verdict_i.valid && verdict_i.present);
  assign lock_trip = cfg_i.watchdog[MonLock] && !blocked[ScopeGrid] && locked_q && slot_step &&
      age_q != '0 && lock_bad && 32'(run_lock_q) == LockBound - 1;

  assign store_enabled = {decoder_enabled(cfg_i), 1'b1};
  assign scrub_hold = store_enabled & ~{store_status_i[1].round, store_status_i[0].round};

  for (genvar i = 0; i < NumStores; i++) begin : g_scrub
    assign scrub_trip[i] = cfg_i.watchdog[MonScrub] && !blocked[ScopeStore+i] && scrub_hold[i] &&
        32'(run_scrub_q[i]) == ScrubBound - 1;
  end

  assign readout_trip = cfg_i.watchdog[MonReadout] && !blocked[ScopeReadout] && held_i &&
      !ro_valid_i && 32'(run_readout_q) == ReadoutBound - 1;
  assign i2c_trip = cfg_i.watchdog[MonI2c] && !blocked[ScopeI2c] && sda_oe_i &&
      32'(run_i2c_q) == I2cBound - 1;

  assign trips = {readout_trip, scrub_trip, frame_trip || lock_trip};
  assign pending = waiting_q | trips;
  assign chosen = sequencer_free ? pending & (~pending + 1'b1) : '0;

  // restoring: a grid recovery owes the round in progress and a full one, a store recovery a
  // full one, and a round pulse outside the store's and the grid's recoveries pays the older
  // debt
  logic [NumStores-1:0] owe_partial_q;
  logic [NumStores-1:0] owe_full_q;

  always_ff @(posedge clk_i) begin
    if (!started) begin
      owe_partial_q <= '0;
      owe_full_q <= '0;
    end else begin
      for (int i = 0; i < NumStores; i++) begin
        if (blocked[ScopeGrid] && store_enabled[i]) begin
          owe_partial_q[i] <= 1'b1;
          owe_full_q[i] <= 1'b1;
        end else if (blocked[ScopeStore+i]) begin
          owe_full_q[i] <= 1'b1;
        end else if (store_status_i[i].round && !blocked[ScopeGrid]) begin
          if (owe_partial_q[i]) owe_partial_q[i] <= 1'b0;
          else owe_full_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!started) begin
      count_q <= '0;
      waiting_q <= '0;
      locked_q <= 1'b0;
      phase_q <= '0;
      age_q <= '0;
      seen_q <= 1'b0;
      seen_last_q <= 1'b0;
      present_q <= '0;
      requested_q <= 1'b0;
      run_lock_q <= '0;
      run_readout_q <= '0;
      run_i2c_q <= '0;
      run_scrub_q <= '0;
    end else begin
      // recoveries
      for (int s = 0; s < NumScopes; s++) begin
        if (count_q[s] != '0) count_q[s] <= count_q[s] - 3'd1;
      end
      for (int s = 0; s < NumQueued; s++) begin
        if (chosen[s]) count_q[s] <= CountStart;
      end
      if (i2c_trip) count_q[ScopeI2c] <= CountStart;
      waiting_q <= pending & ~chosen;

      // grid
      if (grid_hold) begin
        locked_q <= 1'b0;
        phase_q <= '0;
        age_q <= '0;
        seen_q <= 1'b0;
        seen_last_q <= 1'b0;
        present_q <= '0;
        requested_q <= 1'b0;
      end else if (!locked_q) begin
        if (fe_valid_i && fe_first_i) begin
          locked_q <= 1'b1;
          phase_q  <= 2'd1;
          seen_q   <= 1'b1;
        end
      end else begin
        phase_q <= phase_q + 2'd1;
        seen_q  <= (phase_q == 2'd3) ? 1'b0 : seen_q || fe_valid_i;
        if (phase_q == 2'd3) begin
          seen_last_q <= seen_q || fe_valid_i;
          if (age_q <= AgeWidth'(FirstCheckSlot)) age_q <= age_q + 1'b1;
        end
        if (slot_step) begin
          present_q <= {
            present_q[VerdictDelaySlots-2:0], age_q != '0 && verdict_i.valid && verdict_i.present
          };
          requested_q <= trig_req_i.valid && trig_req_i.present;
        end
      end

      // counts
      if (!cfg_i.watchdog[MonLock] || blocked[ScopeGrid] || !locked_q || lock_trip) begin
        run_lock_q <= '0;
      end else if (slot_step && age_q != '0) begin
        run_lock_q <= lock_bad ? run_lock_q + 1'b1 : '0;
      end
      for (int i = 0; i < NumStores; i++) begin
        if (!cfg_i.watchdog[MonScrub] || blocked[ScopeStore+i] || !scrub_hold[i] ||
            scrub_trip[i]) begin
          run_scrub_q[i] <= '0;
        end else begin
          run_scrub_q[i] <= run_scrub_q[i] + 1'b1;
        end
      end
      if (!cfg_i.watchdog[MonReadout] || blocked[ScopeReadout] || !held_i || ro_valid_i ||
          readout_trip) begin
        run_readout_q <= '0;
      end else begin
        run_readout_q <= run_readout_q + 1'b1;
      end
      if (!cfg_i.watchdog[MonI2c] || blocked[ScopeI2c] || !sda_oe_i || i2c_trip) begin
        run_i2c_q <= '0;
      end else begin
        run_i2c_q <= run_i2c_q + 1'b1;
      end
    end
  end

  // low cycles of each voted line, from the outputs alone
  logic [NumScopes-1:0] line;
  logic [NumScopes-1:0] line_before_q;
  logic [NumScopes-1:0][2:0] low_cycles_q;

  for (genvar s = 0; s < NumScopes; s++) begin : g_line
    assign line[s] = (recover_no[s][0] & recover_no[s][1]) | (recover_no[s][0] & recover_no[s][2]) |
        (recover_no[s][1] & recover_no[s][2]);
  end

  always_ff @(posedge clk_i) begin
    if (!started) begin
      line_before_q <= '1;
      low_cycles_q  <= '0;
    end else begin
      line_before_q <= line;
      for (int s = 0; s < NumScopes; s++) begin
        low_cycles_q[s] <= line[s] ? 3'd0 : low_cycles_q[s] + 3'd1;
      end
    end
  end

  // properties
  logic sefi_expected;

  always_comb begin
    sefi_expected = 1'b0;
    for (int s = 0; s < NumQueued; s++) sefi_expected |= count_q[s] == CountLowFirst;
  end

  always_comb begin
    if (started) begin
      // each monitor trips exactly when its condition has held for its bound
      assert (events_o.wd_frame == frame_trip);
      assert (events_o.wd_lock == lock_trip);
      assert (events_o.wd_scrub == |scrub_trip);
      assert (events_o.wd_readout == readout_trip);

      // recoveries start two cycles after the trip or after the one before, counted once
      for (int s = 0; s < NumScopes; s++) begin
        assert (line[s] == !expected_low[s]);
        for (int k = 0; k < 3; k++) assert (recover_no[s][k] == line[s]);
      end
      assert (events_o.sefi_recovery == sefi_expected);
      assert (events_o.i2c_timeout == (count_q[ScopeI2c] == CountLowFirst));

      // each line low for exactly four cycles, one recovery of the first three kinds at once
      for (int s = 0; s < NumScopes; s++) begin
        assert (32'(low_cycles_q[s]) <= RecoveryCycles);
        if (line[s] && !line_before_q[s]) assert (32'(low_cycles_q[s]) == RecoveryCycles);
      end
      assert ($countones(~line[NumQueued-1:0]) <= 1);

      // a store restores until the rounds owed by its own and the grid's recoveries are paid
      for (int i = 0; i < NumStores; i++) begin
        assert (status_o.restoring[i] == (owe_partial_q[i] || owe_full_q[i]));
      end
    end
  end

endmodule
