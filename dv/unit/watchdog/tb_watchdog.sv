`timescale 1ns / 1ps

module tb_watchdog;
  import bz_pkg::*;

  // reduced bounds, each different so that a monitor wired to another's count shows
  localparam int unsigned LockBound = 5;
  localparam int unsigned ScrubBound = 40;
  localparam int unsigned ReadoutBound = 24;
  localparam int unsigned I2cBound = 32;
  localparam int unsigned NumQueued = ScopeI2c;
  localparam int unsigned TimeoutCycles = 400000;
  localparam int unsigned MaxErrors = 20;
  localparam longint Never = -1000;
  // trigger word 0 of slot 0 leaves 35 cycles after the lock cycle
  localparam int unsigned FirstCheckCycle = 35;

  typedef enum int {
    ReadoutNormal,
    ReadoutIdle,
    ReadoutStuck,
    ReadoutStalled
  } readout_mode_e;

  typedef enum int {
    I2cNormal,
    I2cIdle,
    I2cStuck
  } i2c_mode_e;

  typedef enum int {
    StoreNormal,
    StoreStuck,
    StoreFixed
  } store_mode_e;

  logic clk = 1'b0;
  logic raw_rst_n = 1'b1;
  logic [2:0] rst_n;

  bz_cfg_t cfg;
  bz_cfg_t cfg_next;
  logic fe_valid;
  logic fe_first;
  bz_slot_t slot;
  bz_cmd_t cmd;
  logic trig_first;
  bz_trig_req_t trig_req;
  bz_verdict_t verdict;
  bz_ws_status_t [NumStores-1:0] store_status;
  logic held;
  logic ro_valid;
  logic sda_oe;
  logic [NumScopes-1:0][2:0] recover_n;
  bz_wd_status_t status;
  bz_events_t events;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned compares = 0;
  int unsigned upsets = 0;
  longint n_cycle = 0;

  always #5 clk = !clk;

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $fatal(1, "test hung after %0d cycles", TimeoutCycles);
  end

  bz_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  bz_watchdog #(
      .LockBound   (LockBound),
      .ScrubBound  (ScrubBound),
      .ReadoutBound(ReadoutBound),
      .I2cBound    (I2cBound)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .fe_valid_i    (fe_valid),
      .fe_first_i    (fe_first),
      .slot_i        (slot),
      .cmd_i         (cmd),
      .trig_first_i  (trig_first),
      .trig_req_i    (trig_req),
      .verdict_i     (verdict),
      .store_status_i(store_status),
      .held_i        (held),
      .ro_valid_i    (ro_valid),
      .sda_oe_i      (sda_oe),
      .recover_no    (recover_n),
      .status_o      (status),
      .events_o      (events)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", n_cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  function automatic bit majority(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);
  endfunction

  // reference model of the rules, one step per cycle

  bit m_locked;
  longint m_lock_cycle;
  longint m_low_start[NumScopes];
  longint m_request_end;
  bit [NumQueued-1:0] m_waiting;
  // consecutive steps with the condition held, indexed by monitor, SCRUB of the decoder's
  // store last
  localparam int unsigned RunDecScrub = NumMonitors;
  int run[NumMonitors+1];
  bit m_relock;
  bit m_unsync;
  bit m_crossing_seen;
  bit m_period_seen;
  bit m_slot_tag;
  // round pulses each store owes before its restoring state clears
  int m_rounds[NumStores];

  bit h_fe_valid[longint];
  bit h_fe_first[longint];
  bit h_verdict[longint];
  bit h_request[longint];

  // observed at the outputs, for the directed checks
  longint q_trip[NumMonitors][$];
  longint q_scrub_store[$];
  longint q_low[NumScopes][$];
  longint q_low_end[NumScopes][$];
  longint q_train[$];
  longint q_tag[$];
  bit line_low_before[NumScopes];

  // upsets deposited in the current cycle
  longint tmr_upset_cycle = Never;
  longint line_upset_cycle = Never;
  int line_upset_scope;
  int line_upset_copy;

  function automatic void model_reset();
    m_locked = 1'b0;
    m_lock_cycle = Never;
    foreach (m_low_start[s]) m_low_start[s] = Never;
    m_request_end = Never;
    m_waiting = '0;
    foreach (run[i]) run[i] = 0;
    m_relock = 1'b0;
    m_unsync = 1'b0;
    m_crossing_seen = 1'b0;
    m_period_seen = 1'b0;
    m_slot_tag = 1'b0;
    foreach (m_rounds[i]) m_rounds[i] = 0;
    foreach (line_low_before[s]) line_low_before[s] = 1'b0;
  endfunction

  function automatic bit line_low(input int scope, input longint n);
    return n >= m_low_start[scope] && n <= m_low_start[scope] + 3;
  endfunction

  // from the trip until the last reset cycle of its recovery
  function automatic bit scope_busy(input int scope, input longint n);
    if (scope < NumQueued && m_waiting[scope]) return 1'b1;
    return n >= m_low_start[scope] - 1 && n <= m_low_start[scope] + 3;
  endfunction

  // a slot carried a frame when all four words came with fe_first_i in phase 0 only
  function automatic bit slot_present(input longint first_cycle);
    bit present;
    present = 1'b1;
    for (int p = 0; p < 4; p++) begin
      if (!h_fe_valid.exists(first_cycle + p)) return 1'b0;
      present &= h_fe_valid[first_cycle+p] && (h_fe_first[first_cycle+p] == (p == 0));
    end
    return present;
  endfunction

  function automatic bit slot_any_valid(input longint first_cycle);
    for (int p = 0; p < 4; p++) begin
      if (h_fe_valid.exists(first_cycle + p) && h_fe_valid[first_cycle+p]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit count_step(input int index, input bit clear, input bit hold,
                                    input int bound);
    if (clear || !hold) begin
      run[index] = 0;
    end else if (run[index] == bound - 1) begin
      run[index] = 0;
      return 1'b1;
    end else begin
      run[index]++;
    end
    return 1'b0;
  endfunction

  task automatic model_step();
    longint n;
    longint c;
    bit locked;
    int phase;
    longint slot_number;
    bit slot_step;
    bit [NumScopes-1:0] busy;
    bit grid_hold;
    bit misplaced;
    bit lost;
    bit e_frame;
    bit e_lock;
    bit [NumStores-1:0] e_scrub;
    bit e_readout;
    bit e_i2c;
    bit [NumQueued-1:0] trips;
    bit [NumQueued-1:0] pending;
    bit synced_now;
    bit e_train;
    bit e_tag;
    bit e_sefi;
    bit e_timeout;
    bit [NumStores-1:0] e_restoring;
    bz_events_t other;

    n = n_cycle;
    h_fe_valid[n] = fe_valid;
    h_fe_first[n] = fe_first;
    h_verdict[n] = verdict.valid && verdict.present;
    h_request[n] = trig_req.valid && trig_req.present;

    locked = m_locked;
    c = m_lock_cycle;
    phase = locked ? int'((n - c) % 4) : 0;
    slot_number = locked ? (n - c) / 4 : 0;
    slot_step = locked && phase == 1;
    for (int s = 0; s < NumScopes; s++) busy[s] = scope_busy(s, n);
    grid_hold = n >= m_low_start[ScopeGrid] - 1 && n <= m_low_start[ScopeGrid] + 3;

    // FRAME
    misplaced = locked && n >= c + FirstCheckCycle && (trig_first != (phase == 3));
    lost = slot_step && slot_number >= 9 && h_verdict[c+4*(slot_number-8)+1] &&
        !h_request[c+4*(slot_number-1)+1];
    e_frame = cfg.watchdog[MonFrame] && !busy[ScopeGrid] && (misplaced || lost);

    // LOCK
    e_lock = 1'b0;
    if (!cfg.watchdog[MonLock] || busy[ScopeGrid] || !locked) begin
      run[MonLock] = 0;
    end else if (slot_step && slot_number >= 1) begin
      e_lock = count_step(
          MonLock,
          1'b0,
          slot_any_valid(
              c + 4 * (slot_number - 1)
          ) && !(verdict.valid && verdict.present),
          LockBound
      );
    end

    // SCRUB, READOUT, I2C
    e_scrub[0] = count_step(MonScrub, !cfg.watchdog[MonScrub] || busy[ScopeStore],
                            !store_status[0].round, ScrubBound);
    e_scrub[1] = count_step(
        RunDecScrub,
        !cfg.watchdog[MonScrub] || busy[ScopeDecStore],
        decoder_enabled(
            cfg
        ) && !store_status[1].round,
        ScrubBound
    );
    e_readout = count_step(MonReadout, !cfg.watchdog[MonReadout] || busy[ScopeReadout],
                           held && !ro_valid, ReadoutBound);
    e_i2c = count_step(MonI2c, !cfg.watchdog[MonI2c] || busy[ScopeI2c], sda_oe, I2cBound);

    // outputs of this cycle
    synced_now = (m_crossing_seen || cmd.crossing_reset) && (m_period_seen || cmd.period_reset);
    e_train = m_relock && locked;
    e_tag = slot_step ? m_unsync && !synced_now : m_slot_tag;
    e_sefi = 1'b0;
    for (int s = 0; s < NumQueued; s++) e_sefi |= n == m_low_start[s];
    e_timeout = n == m_low_start[ScopeI2c];
    foreach (m_rounds[i]) e_restoring[i] = m_rounds[i] != 0;

    compares++;
    for (int s = 0; s < NumScopes; s++) begin
      check(majority(recover_n[s]) == !line_low(s, n), $sformatf(
            "scope %0d line %b, expected %0s", s, recover_n[s], line_low(s, n) ? "low" : "high"));
      for (int k = 0; k < 3; k++) begin
        if (!(line_upset_cycle == n && line_upset_scope == s && line_upset_copy == k)) begin
          check(recover_n[s][k] == !line_low(s, n), $sformatf("scope %0d copy %0d", s, k));
        end
      end
    end
    check(events.wd_frame == e_frame, $sformatf("wd_frame %b", events.wd_frame));
    check(events.wd_lock == e_lock, $sformatf("wd_lock %b", events.wd_lock));
    check(events.wd_scrub == |e_scrub, $sformatf("wd_scrub %b", events.wd_scrub));
    check(events.wd_readout == e_readout, $sformatf("wd_readout %b", events.wd_readout));
    check(events.sefi_recovery == e_sefi, $sformatf("sefi_recovery %b", events.sefi_recovery));
    check(events.i2c_timeout == e_timeout, $sformatf("i2c_timeout %b", events.i2c_timeout));
    check(events.tmr_mismatch == (tmr_upset_cycle == n), $sformatf(
          "tmr_mismatch %b", events.tmr_mismatch));
    other = events;
    other.wd_frame = 1'b0;
    other.wd_lock = 1'b0;
    other.wd_scrub = 1'b0;
    other.wd_readout = 1'b0;
    other.sefi_recovery = 1'b0;
    other.i2c_timeout = 1'b0;
    other.tmr_mismatch = 1'b0;
    check(other == '0, "no other event field");
    check(status.train == e_train, $sformatf("train %b", status.train));
    check(status.unsync == m_unsync, $sformatf("unsync %b", status.unsync));
    check(status.restoring == e_restoring, $sformatf(
          "restoring %b, expected %b", status.restoring, e_restoring));
    if (locked) check(status.tag_unsync == e_tag, $sformatf("tag_unsync %b", status.tag_unsync));

    // log for the directed checks
    if (events.wd_frame) q_trip[MonFrame].push_back(n);
    if (events.wd_lock) q_trip[MonLock].push_back(n);
    if (events.wd_scrub) q_trip[MonScrub].push_back(n);
    if (events.wd_readout) q_trip[MonReadout].push_back(n);
    if (e_i2c) q_trip[MonI2c].push_back(n);
    if (e_scrub[1]) q_scrub_store.push_back(n);
    if (status.train) q_train.push_back(n);
    if (slot_step && status.tag_unsync) q_tag.push_back(slot_number);
    for (int s = 0; s < NumScopes; s++) begin
      bit low;
      low = !majority(recover_n[s]);
      if (low && !line_low_before[s]) q_low[s].push_back(n);
      if (!low && line_low_before[s]) q_low_end[s].push_back(n - 1);
      line_low_before[s] = low;
    end

    // next state
    trips[ScopeGrid] = e_frame || e_lock;
    trips[ScopeStore] = e_scrub[0];
    trips[ScopeDecStore] = e_scrub[1];
    trips[ScopeReadout] = e_readout;
    pending = m_waiting | trips;
    if (n >= m_request_end) begin
      m_waiting = '0;
      for (int s = 0; s < NumQueued; s++) begin
        if (pending[s]) begin
          m_low_start[s] = n + 2;
          m_request_end = n + 4;
          m_waiting = pending & ~(NumQueued'(1) << s);
          break;
        end
      end
    end else begin
      m_waiting = pending;
    end
    if (e_i2c) m_low_start[ScopeI2c] = n + 2;

    if (grid_hold) begin
      m_locked = 1'b0;
    end else if (!m_locked && fe_valid && fe_first) begin
      m_locked = 1'b1;
      m_lock_cycle = n;
    end

    if (grid_hold) begin
      m_relock = 1'b1;
      m_unsync = 1'b1;
      m_crossing_seen = 1'b0;
      m_period_seen = 1'b0;
      m_slot_tag = 1'b1;
    end else begin
      if (e_train) m_relock = 1'b0;
      if (slot_step) begin
        m_slot_tag = m_unsync && !synced_now;
        if (m_unsync) begin
          m_crossing_seen |= cmd.crossing_reset;
          m_period_seen |= cmd.period_reset;
          m_unsync = !synced_now;
        end
      end
    end

    // a grid recovery owes two rounds of each enabled store, a store recovery at least one,
    // and no round pays during a grid recovery
    for (int i = 0; i < NumStores; i++) begin
      if (busy[ScopeGrid] && (i == 0 || decoder_enabled(cfg))) begin
        m_rounds[i] = 2;
      end else if (busy[ScopeStore+i]) begin
        if (m_rounds[i] < 1) m_rounds[i] = 1;
      end else if (store_status[i].round && !busy[ScopeGrid] && m_rounds[i] > 0) begin
        m_rounds[i]--;
      end
    end
  endtask

  // sampled at the falling edge, when the inputs driven after the rising edge have settled
  always @(negedge clk) begin
    if (!majority(rst_n)) begin
      model_reset();
    end else begin
      model_step();
    end
    n_cycle++;
  end

  // stimulus, driven one unit after each edge for the cycle that follows it

  bit src_on = 1'b0;
  int src_offset = 0;
  int gap_phase = -1;
  // words of a slot left out at random, at least one sent and one missing
  bit sparse = 1'b0;
  bit [3:0] sparse_mask = '1;
  bit [3:0] sparse_fixed = '0;
  readout_mode_e readout_mode = ReadoutIdle;
  i2c_mode_e i2c_mode = I2cIdle;
  store_mode_e store_mode[NumStores] = '{StoreNormal, StoreNormal};
  int store_timer[NumStores] = '{5, 9};
  longint last_round[NumStores] = '{Never, Never};
  longint misplace_cycle = Never;
  longint lost_slot = -1;
  longint crossing_slot = -1;
  longint period_slot = -1;
  int readout_streak = 0;
  int i2c_burst = 0;

  task automatic drive();
    longint n;
    longint c;
    int phase;
    longint slot_number;
    n = n_cycle;
    c = m_lock_cycle;
    phase = m_locked ? int'((n - c) % 4) : 0;
    slot_number = m_locked ? (n - c) / 4 : 0;

    cfg = cfg_next;
    fe_first = src_on && ((n + src_offset) % 4 == 0);
    if (m_locked && phase == 0) begin
      sparse_mask = (sparse_fixed != '0) ? sparse_fixed : 4'($urandom_range(1, 14));
    end
    fe_valid = src_on && !(m_locked && (phase == gap_phase || (sparse && !sparse_mask[phase])));

    slot = '0;
    slot.locked = m_locked;
    slot.phase = PhaseWidth'(phase);
    cmd = '0;
    verdict = '0;
    trig_req = '0;
    trig_first = 1'b0;
    if (m_locked) begin
      if (phase == 1) begin
        cmd.crossing_reset = slot_number == crossing_slot;
        cmd.period_reset   = slot_number == period_slot;
      end
      if (phase == 1 && slot_number >= 1) begin
        verdict.valid   = 1'b1;
        verdict.present = slot_present(c + 4 * (slot_number - 1));
      end
      if (phase == 1 && slot_number >= 8) begin
        trig_req.valid   = 1'b1;
        trig_req.present = slot_present(c + 4 * (slot_number - 8)) && slot_number - 8 != lost_slot;
      end
      trig_first = n >= c + FirstCheckCycle && phase == 3;
    end
    if (n == misplace_cycle) trig_first = !trig_first;

    // a store restarts its round when its reset ends
    for (int i = 0; i < NumStores; i++) begin
      store_status[i] = '0;
      if (line_low(ScopeStore + i, n)) begin
        store_timer[i] = (store_mode[i] == StoreFixed) ? ScrubBound : ScrubBound - 8;
      end else begin
        store_timer[i]--;
        if (store_timer[i] <= 0) begin
          store_status[i].round = store_mode[i] != StoreStuck;
          if (store_status[i].round) last_round[i] = n;
          store_timer[i] = (store_mode[i] == StoreFixed) ? ScrubBound :
              $urandom_range(2, ScrubBound - 8);
        end
      end
    end

    case (readout_mode)
      ReadoutStuck: begin
        held = 1'b1;
        ro_valid = 1'b0;
      end
      ReadoutStalled: begin
        held = 1'b1;
        ro_valid = 1'b1;
      end
      ReadoutIdle: begin
        held = 1'b0;
        ro_valid = 1'b0;
      end
      default: begin
        held = 1'($urandom_range(0, 3) != 0);
        ro_valid = held && (readout_streak >= 5 || $urandom_range(0, 2) == 0);
      end
    endcase
    readout_streak = (held && !ro_valid) ? readout_streak + 1 : 0;

    case (i2c_mode)
      I2cStuck: sda_oe = 1'b1;
      I2cIdle:  sda_oe = 1'b0;
      default: begin
        if (i2c_burst == 0 && $urandom_range(0, 9) == 0) i2c_burst = $urandom_range(1, 9);
        sda_oe = i2c_burst != 0;
        if (i2c_burst != 0) i2c_burst--;
      end
    endcase
  endtask

  initial begin
    cfg = '0;
    cfg_next = '0;
    cfg_next.watchdog = WatchdogReset;
    fe_valid = 1'b0;
    fe_first = 1'b0;
    slot = '0;
    cmd = '0;
    trig_first = 1'b0;
    trig_req = '0;
    verdict = '0;
    store_status = '0;
    held = 1'b0;
    ro_valid = 1'b0;
    sda_oe = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      drive();
    end
  end

  // scenario helpers: next_cycle returns after the rising edge and the drive, so a mode set
  // then acts from cycle n_cycle + 1

  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) next_cycle();
  endtask

  task automatic wait_until(input longint cycle_number);
    while (n_cycle < cycle_number) next_cycle();
  endtask

  task automatic hard_reset();
    next_cycle();
    raw_rst_n = 1'b0;
    wait_cycles(3);
    raw_rst_n = 1'b1;
    wait_cycles(3);
  endtask

  task automatic clear_logs();
    foreach (q_trip[m]) q_trip[m].delete();
    q_scrub_store.delete();
    foreach (q_low[s]) begin
      q_low[s].delete();
      q_low_end[s].delete();
    end
    q_train.delete();
    q_tag.delete();
  endtask

  function automatic bit no_recoveries();
    foreach (q_low[s]) if (q_low[s].size() != 0) return 1'b0;
    foreach (q_trip[m]) if (q_trip[m].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // recoveries of one scope seen since the last clear, each low exactly four cycles
  function automatic bit lows_are(input int scope, input int count, input longint first = 0,
                                  input longint second = 0);
    longint starts[2];
    starts = '{first, second};
    if (q_low[scope].size() != count || q_low_end[scope].size() != count) return 1'b0;
    for (int i = 0; i < count; i++) begin
      if (q_low[scope][i] != starts[i] || q_low_end[scope][i] != starts[i] + 3) return 1'b0;
    end
    return 1'b1;
  endfunction

  // waits for the grid's own lock after a reset or recovery, returns the lock cycle
  task automatic wait_lock(output longint lock_cycle);
    int guard;
    guard = 0;
    while (!m_locked) begin
      next_cycle();
      guard++;
      if (guard > 100) begin
        check(1'b0, "no lock");
        break;
      end
    end
    lock_cycle = m_lock_cycle;
  endtask

  // scenarios

  int unsigned scenarios = 0;

  task automatic normal_traffic(input int cycles);
    clear_logs();
    readout_mode = ReadoutNormal;
    i2c_mode = I2cNormal;
    store_mode = '{StoreNormal, StoreNormal};
    wait_cycles(cycles);
    check(no_recoveries(), "no trip in normal traffic");
    scenarios++;
  endtask

  task automatic readout_exact();
    longint first;
    longint trip;
    readout_mode = ReadoutIdle;
    wait_cycles(8);
    clear_logs();

    // one cycle short of the bound
    first = n_cycle + 1;
    readout_mode = ReadoutStuck;
    wait_until(first + ReadoutBound - 2);
    readout_mode = ReadoutIdle;
    wait_cycles(10);
    check(q_trip[MonReadout].size() == 0, "READOUT trips one cycle before its bound");

    // the bound, then the same cause again after the recovery
    first = n_cycle + 1;
    trip = first + ReadoutBound - 1;
    readout_mode = ReadoutStuck;
    wait_until(trip + 6 + ReadoutBound + 2);
    readout_mode = ReadoutIdle;
    wait_cycles(10);
    check(
        q_trip[MonReadout].size() == 2 && q_trip[MonReadout][0] == trip &&
              q_trip[MonReadout][1] == trip + 6 + ReadoutBound - 1,
        "READOUT trips at its bound and again after its recovery");
    check(lows_are(ScopeReadout, 2, trip + 2, trip + 6 + ReadoutBound + 1),
          "readout lines low from two cycles after each trip for four cycles");
    check(
        q_low[ScopeGrid].size() == 0 && q_low[ScopeStore].size() == 0 &&
              q_low[ScopeI2c].size() == 0,
        "no other scope reset");

    // a stall with ro_valid_o high never counts
    clear_logs();
    readout_mode = ReadoutStalled;
    wait_cycles(3 * ReadoutBound);
    readout_mode = ReadoutIdle;
    wait_cycles(4);
    check(q_trip[MonReadout].size() == 0, "a stall with valid high counts for READOUT");
    scenarios++;
  endtask

  task automatic i2c_exact();
    longint first;
    longint trip;
    i2c_mode = I2cIdle;
    wait_cycles(4);
    clear_logs();

    first = n_cycle + 1;
    i2c_mode = I2cStuck;
    wait_until(first + I2cBound - 2);
    i2c_mode = I2cIdle;
    wait_cycles(8);
    check(q_trip[MonI2c].size() == 0, "I2C trips one cycle before its bound");

    first = n_cycle + 1;
    trip = first + I2cBound - 1;
    i2c_mode = I2cStuck;
    wait_until(trip + 6 + I2cBound + 2);
    i2c_mode = I2cIdle;
    wait_cycles(8);
    check(
        q_trip[MonI2c].size() == 2 && q_trip[MonI2c][0] == trip &&
              q_trip[MonI2c][1] == trip + 6 + I2cBound - 1,
        "I2C trips at its bound and again after its recovery");
    check(lows_are(ScopeI2c, 2, trip + 2, trip + 6 + I2cBound + 1), "I2C lines low four cycles");
    check(q_low[ScopeGrid].size() == 0 && q_low[ScopeReadout].size() == 0,
          "no other scope reset by I2C");
    scenarios++;
  endtask

  task automatic scrub_exact();
    longint trip;
    cfg_next.anomaly_mode = '0;
    store_mode = '{StoreNormal, StoreNormal};
    wait_cycles(ScrubBound);
    clear_logs();

    // rounds exactly the bound apart never trip
    store_mode[0] = StoreFixed;
    wait_cycles(4 * ScrubBound);
    check(q_trip[MonScrub].size() == 0, "SCRUB trips on rounds the bound apart");

    // the encoder's store stops, trips one bound after its last round and again after
    // its recovery
    store_mode[0] = StoreStuck;
    wait_until(last_round[0] + 1);
    trip = last_round[0] + ScrubBound;
    wait_until(trip + 6 + ScrubBound + 2);
    store_mode[0] = StoreNormal;
    wait_cycles(ScrubBound);
    check(
        q_trip[MonScrub].size() == 2 && q_trip[MonScrub][0] == trip &&
              q_trip[MonScrub][1] == trip + 6 + ScrubBound - 1,
        "SCRUB trips at its bound and again after its recovery");
    check(lows_are(ScopeStore, 2, trip + 2, trip + 6 + ScrubBound + 1),
          "store lines low four cycles");
    check(q_low[ScopeDecStore].size() == 0, "decoder store left alone");

    // the decoder's store counts only while the decoder is enabled
    clear_logs();
    store_mode[1] = StoreStuck;
    wait_cycles(3 * ScrubBound);
    check(q_trip[MonScrub].size() == 0, "a disabled decoder store trips SCRUB");
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    trip = n_cycle + ScrubBound;
    wait_until(trip + 8);
    store_mode[1] = StoreNormal;
    wait_cycles(ScrubBound);
    check(q_scrub_store.size() == 1 && q_scrub_store[0] == trip,
          "decoder store trips one bound after the decoder is enabled");
    check(lows_are(ScopeDecStore, 1, trip + 2) && q_low[ScopeStore].size() == 0,
          "decoder store recovery alone");
    cfg_next.anomaly_mode = '0;
    scenarios++;
  endtask

  task automatic restoring_check();
    longint trip;
    store_mode = '{StoreNormal, StoreNormal};
    wait_cycles(ScrubBound);
    clear_logs();
    check(status.restoring == '0, "nothing restoring before");
    store_mode[0] = StoreStuck;
    wait_until(last_round[0] + 1);
    trip = last_round[0] + ScrubBound;
    wait_until(trip + 1);
    store_mode[0] = StoreNormal;
    check(status.restoring == '0, "restoring before the reset");
    wait_until(trip + 2);
    check(status.restoring == 2'b01, "restoring from the first reset cycle");
    wait_until(trip + 6);
    while (last_round[0] < trip + 6) begin
      check(status.restoring == 2'b01, "restoring until the first round after the reset");
      next_cycle();
    end
    check(last_round[0] == trip + 6 + ScrubBound - 8 - 1, "first round one round after reset");
    next_cycle();
    check(status.restoring == '0, "restoring cleared by the first round");
    scenarios++;
  endtask

  task automatic lock_exact();
    longint lock_cycle;
    longint slot_number;
    longint trip;
    wait_lock(lock_cycle);
    wait_cycles(8);
    clear_logs();

    // four slots with a missing word, one empty slot, four again: no trip
    wait_until(lock_cycle + 4 * ((n_cycle - lock_cycle) / 4 + 1) + 3);
    gap_phase = 2;
    wait_cycles(4 * (LockBound - 1));
    gap_phase = -1;
    src_on = 1'b0;
    wait_cycles(4);
    src_on = 1'b1;
    gap_phase = 2;
    wait_cycles(4 * (LockBound - 1));
    gap_phase = -1;
    wait_cycles(16);
    check(q_trip[MonLock].size() == 0, "LOCK trips below its bound or across an empty slot");

    // the bound: trip in phase 1 of the slot after the last bad one
    slot_number = (n_cycle - lock_cycle) / 4 + 1;
    wait_until(lock_cycle + 4 * slot_number - 1);
    sparse = 1'b1;
    trip   = lock_cycle + 4 * (slot_number + LockBound) + 1;
    wait_until(trip + 1);
    sparse = 1'b0;
    wait_cycles(30);
    check(q_trip[MonLock].size() == 1 && q_trip[MonLock][0] == trip,
          "LOCK trips in phase 1 after its bound of slots");
    check(lows_are(ScopeGrid, 1, trip + 2), "grid lines low four cycles");
    check(q_train.size() == 1 && q_train[0] == m_lock_cycle + 1 && m_lock_cycle >= trip + 6,
          "train pulse in phase 1 of slot 0 of the relock");

    // only the first word of each slot
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 4);
    clear_logs();
    slot_number = (n_cycle - lock_cycle) / 4 + 1;
    wait_until(lock_cycle + 4 * slot_number - 1);
    sparse = 1'b1;
    sparse_fixed = 4'b0001;
    trip = lock_cycle + 4 * (slot_number + LockBound) + 1;
    wait_until(trip + 1);
    sparse = 1'b0;
    sparse_fixed = '0;
    wait_cycles(30);
    check(q_trip[MonLock].size() == 1 && q_trip[MonLock][0] == trip,
          "LOCK counts a slot with its first word only");
    scenarios++;
  endtask

  // slot 0 with the lock word as its only word counts for LOCK, after a FRAME trip and again
  // after the LOCK trip that follows
  task automatic lock_lone_word();
    longint lock_cycle;
    longint frame_trip;
    longint relock[2];
    longint trip[2];
    bit lone;
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 12);
    clear_logs();

    sparse_fixed = 4'b0001;
    sparse_mask = 4'b0001;
    frame_trip = n_cycle + 2;
    misplace_cycle = frame_trip;
    wait_until(frame_trip + 2);
    misplace_cycle = Never;
    sparse = 1'b1;

    for (int i = 0; i < 2; i++) begin
      wait_lock(relock[i]);
      trip[i] = relock[i] + 4 * LockBound + 1;
      wait_until(relock[i] + 8);
      lone = h_fe_first[relock[i]];
      for (int p = 0; p < 8; p++) lone &= h_fe_valid[relock[i]+p] == (p % 4 == 0);
      check(lone, "relock on a lone first word, first words only after it");
      wait_until(trip[i] + 2);
    end
    sparse = 1'b0;
    sparse_fixed = '0;
    wait_cycles(30);

    check(q_trip[MonFrame].size() == 1 && q_trip[MonFrame][0] == frame_trip,
          "FRAME trips once to unlock the grid");
    check(relock[0] >= frame_trip + 6 && relock[1] >= trip[0] + 6, "relock after each reset");
    check(
        q_trip[MonLock].size() == 2 && q_trip[MonLock][0] == trip[0] &&
              q_trip[MonLock][1] == trip[1],
        "LOCK trips in phase 1 after the bound of slots from slot 0 of the relock");
    check(
        q_low[ScopeGrid].size() == 3 && q_low[ScopeGrid][1] == trip[0] + 2 &&
              q_low[ScopeGrid][2] == trip[1] + 2,
        "grid lines low after each LOCK trip");
    scenarios++;
  endtask

  task automatic frame_exact();
    longint lock_cycle;
    longint trip;
    longint slot_number;

    // a grid recovery through a lost frame, then the first checked cycle of the relock
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 12);
    clear_logs();
    slot_number = (n_cycle - lock_cycle) / 4 + 1;
    lost_slot = slot_number;
    trip = lock_cycle + 4 * (slot_number + 9) + 1;
    wait_until(trip + 8);
    lost_slot = -1;
    check(q_trip[MonFrame].size() == 1 && q_trip[MonFrame][0] == trip,
          "FRAME trips in cycle 34 of a slot whose frame reached the framer as idle");
    check(lows_are(ScopeGrid, 1, trip + 2), "grid lines low after FRAME");
    wait_lock(lock_cycle);
    check(lock_cycle >= trip + 6, "relock after the reset");

    // trigger word 0 out of place in the cycle before cycle 32 of slot 0 is not checked, in
    // cycle 32 it trips
    misplace_cycle = lock_cycle + FirstCheckCycle - 1;
    wait_until(misplace_cycle);
    misplace_cycle = lock_cycle + FirstCheckCycle;
    wait_until(misplace_cycle + 8);
    misplace_cycle = Never;
    check(q_trip[MonFrame].size() == 2 && q_trip[MonFrame][1] == lock_cycle + FirstCheckCycle,
          "FRAME trips when word 0 is missing in cycle 32 of slot 0");
    check(lows_are(ScopeGrid, 2, trip + 2, lock_cycle + FirstCheckCycle + 2),
          "grid lines low after the second FRAME trip");

    // word 0 in another phase
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 20);
    clear_logs();
    misplace_cycle = n_cycle + 2;
    trip = misplace_cycle;
    wait_until(trip + 8);
    misplace_cycle = Never;
    check(q_trip[MonFrame].size() == 1 && q_trip[MonFrame][0] == trip,
          "FRAME trips on trigger word 0 out of place");
    scenarios++;
  endtask

  // all four kinds trip in one cycle, start in order back to back, and the I2C runs alone
  task automatic priority_check();
    longint lock_cycle;
    longint trip;
    wait_lock(lock_cycle);
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    readout_mode = ReadoutIdle;
    i2c_mode = I2cIdle;
    store_mode = '{StoreNormal, StoreNormal};
    wait_until(lock_cycle + 4 * 12);
    clear_logs();

    trip = n_cycle + ScrubBound + 20;
    trip = lock_cycle + 4 * ((trip - lock_cycle) / 4) + 2;
    while (n_cycle < trip - ScrubBound) begin
      // keep both stores' last round exactly one bound before the trip
      if (n_cycle == trip - ScrubBound - 1) begin
        store_timer = '{1, 1};
        store_mode  = '{StoreFixed, StoreFixed};
      end
      next_cycle();
    end
    store_mode = '{StoreStuck, StoreStuck};
    wait_until(trip - I2cBound);
    i2c_mode = I2cStuck;
    wait_until(trip - ReadoutBound);
    readout_mode = ReadoutStuck;
    wait_until(trip - 1);
    misplace_cycle = trip;
    wait_until(trip + 1);
    misplace_cycle = Never;
    check(last_round[0] == trip - ScrubBound && last_round[1] == trip - ScrubBound,
          "both stores' last round one bound before the trip");
    store_mode = '{StoreNormal, StoreNormal};
    i2c_mode   = I2cIdle;
    wait_until(trip + 10);
    readout_mode = ReadoutIdle;
    wait_cycles(24);
    check(
        q_trip[MonFrame].size() == 1 && q_trip[MonFrame][0] == trip &&
              q_trip[MonScrub].size() == 1 && q_trip[MonScrub][0] == trip &&
              q_scrub_store.size() == 1 && q_trip[MonReadout].size() == 1 &&
              q_trip[MonReadout][0] == trip && q_trip[MonI2c].size() == 1 &&
              q_trip[MonI2c][0] == trip,
        "five monitors trip in one cycle");
    check(lows_are(ScopeGrid, 1, trip + 2) && lows_are(ScopeStore, 1, trip + 6) && lows_are(
          ScopeDecStore, 1, trip + 10) && lows_are(ScopeReadout, 1, trip + 14) && lows_are(
          ScopeI2c, 1, trip + 2), "grid, store, decoder store, readout in order");

    // a trip during another recovery waits for its end
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 12);
    clear_logs();
    trip = n_cycle + ReadoutBound + 4;
    trip = lock_cycle + 4 * ((trip - lock_cycle) / 4) + 2;
    wait_until(trip - ReadoutBound + 2);
    readout_mode = ReadoutStuck;
    wait_until(trip - 1);
    misplace_cycle = trip;
    wait_until(trip + 1);
    misplace_cycle = Never;
    wait_cycles(12);
    readout_mode = ReadoutIdle;
    wait_cycles(8);
    check(q_trip[MonReadout].size() == 1 && q_trip[MonReadout][0] == trip + 2,
          "READOUT trips during the grid recovery");
    check(lows_are(ScopeGrid, 1, trip + 2) && lows_are(ScopeReadout, 1, trip + 6),
          "a trip during a recovery starts in the cycle after it ends");
    cfg_next.anomaly_mode = '0;
    scenarios++;
  endtask

  task automatic enable_check();
    longint lock_cycle;
    longint trip;

    // each monitor with its bit clear
    clear_logs();
    cfg_next.watchdog = '0;
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    readout_mode = ReadoutStuck;
    i2c_mode = I2cStuck;
    store_mode = '{StoreStuck, StoreStuck};
    gap_phase = 2;
    wait_cycles(3 * ScrubBound);
    gap_phase = -1;
    wait_lock(lock_cycle);
    misplace_cycle = n_cycle + 3;
    wait_cycles(8);
    misplace_cycle = Never;
    check(no_recoveries(), "a disabled monitor trips");

    // enabling one counts from the cycle it is set
    cfg_next.watchdog[MonReadout] = 1'b1;
    trip = n_cycle + ReadoutBound;
    wait_until(trip + 8);
    check(q_trip[MonReadout].size() == 1 && q_trip[MonReadout][0] == trip,
          "READOUT counts from its enable");
    cfg_next.watchdog[MonReadout] = 1'b0;
    cfg_next.watchdog[MonI2c] = 1'b1;
    trip = n_cycle + I2cBound;
    wait_until(trip + 2);
    cfg_next.watchdog[MonI2c] = 1'b0;
    check(q_trip[MonI2c].size() == 1 && q_trip[MonI2c][0] == trip, "I2C counts from its enable");
    cfg_next.watchdog[MonScrub] = 1'b1;
    trip = n_cycle + ScrubBound;
    wait_until(trip + 2);
    cfg_next.watchdog[MonScrub] = 1'b0;
    check(q_trip[MonScrub].size() == 1 && q_trip[MonScrub][0] == trip,
          "SCRUB counts from its enable");
    readout_mode = ReadoutIdle;
    i2c_mode = I2cIdle;
    store_mode = '{StoreNormal, StoreNormal};
    wait_cycles(16);

    // a trip waiting behind another still starts after its bit is cleared
    cfg_next.watchdog = '1;
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 12);
    clear_logs();
    trip = n_cycle + ReadoutBound + 4;
    trip = lock_cycle + 4 * ((trip - lock_cycle) / 4) + 2;
    wait_until(trip - ReadoutBound);
    readout_mode = ReadoutStuck;
    wait_until(trip - 1);
    misplace_cycle = trip;
    wait_until(trip);
    misplace_cycle = Never;
    cfg_next.watchdog[MonReadout] = 1'b0;
    wait_cycles(12);
    readout_mode = ReadoutIdle;
    cfg_next.watchdog[MonReadout] = 1'b1;
    check(q_trip[MonReadout].size() == 1 && q_trip[MonReadout][0] == trip,
          "READOUT trips with the grid");
    check(lows_are(ScopeGrid, 1, trip + 2) && lows_are(ScopeReadout, 1, trip + 6),
          "a waiting recovery starts after its bit is cleared");
    cfg_next.anomaly_mode = '0;
    cfg_next.watchdog = '1;
    scenarios++;
  endtask

  // TAG_UNSYNC in both command orders, and a recovery while it is set
  task automatic tag_check(input bit crossing_first);
    longint lock_cycle;
    longint trip;
    clear_logs();
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 12);
    misplace_cycle = n_cycle + 2;
    trip = misplace_cycle;
    wait_until(trip + 2);
    misplace_cycle = Never;
    check(status.unsync, "TAG_UNSYNC set by the grid recovery");
    wait_lock(lock_cycle);
    q_tag.delete();
    crossing_slot = crossing_first ? 3 : 7;
    period_slot   = crossing_first ? 7 : 3;
    wait_until(lock_cycle + 4 * 10);
    check(q_tag.size() == 7, $sformatf("slots 0 to 6 flagged, %0d flagged", q_tag.size()));
    foreach (q_tag[i]) check(q_tag[i] == i, "flagged slot order");
    check(!status.unsync, "TAG_UNSYNC cleared at the slot of the later reset");

    // a crossing reset before a recovery is forgotten by it
    crossing_slot = -1;
    period_slot   = -1;
    wait_until(lock_cycle + 4 * 16);
    misplace_cycle = n_cycle + 2;
    wait_until(misplace_cycle + 2);
    misplace_cycle = Never;
    wait_lock(lock_cycle);
    crossing_slot = 2;
    wait_until(lock_cycle + 4 * 10);
    misplace_cycle = n_cycle + 2;
    wait_until(misplace_cycle + 2);
    misplace_cycle = Never;
    crossing_slot  = -1;
    wait_lock(lock_cycle);
    q_tag.delete();
    period_slot = 5;
    wait_until(lock_cycle + 4 * 8);
    check(status.unsync && q_tag.size() == 8, "a crossing reset before the recovery counts");
    crossing_slot = 9;
    wait_until(lock_cycle + 4 * 11);
    check(!status.unsync && q_tag.size() == 9, "cleared at the crossing reset after it");
    crossing_slot = -1;
    period_slot   = -1;
    scenarios++;
  endtask

  // restoring after a grid recovery

  longint w_rounds [NumStores] [$];
  longint w_cleared[NumStores];

  task automatic wait_restored();
    int guard;
    guard = 0;
    while (status.restoring != '0 && guard < 8 * ScrubBound) begin
      next_cycle();
      guard++;
    end
    check(status.restoring == '0, "restoring clears");
  endtask

  // round pulses of each store up to stop, and the first cycle seen without restoring
  task automatic watch_restoring(input longint stop);
    foreach (w_rounds[i]) begin
      w_rounds[i].delete();
      w_cleared[i] = Never;
    end
    while (n_cycle < stop) begin
      next_cycle();
      for (int i = 0; i < NumStores; i++) begin
        if (store_status[i].round) w_rounds[i].push_back(n_cycle);
        if (!status.restoring[i] && w_cleared[i] == Never) w_cleared[i] = n_cycle;
      end
    end
  endtask

  task automatic grid_start(input longint lock_cycle);
    readout_mode = ReadoutNormal;
    i2c_mode = I2cNormal;
    store_mode = '{StoreNormal, StoreNormal};
    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 12);
    wait_restored();
    clear_logs();
  endtask

  // rounds exactly the bound apart after the given delays, at most nine cycles, so that no
  // gap since the last random round exceeds the SCRUB bound
  task automatic fixed_rounds(input int delay0, input int delay1);
    store_timer = '{delay0, delay1};
    store_mode  = '{StoreFixed, StoreFixed};
  endtask

  task automatic grid_restoring_check();
    longint lock_cycle;
    longint trip;
    longint after[$];
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    grid_start(lock_cycle);

    // the encoder's store ends a round in the last reset cycle, the decoder's in the cycle after
    trip = n_cycle + 1 + ScrubBound - 5;
    fixed_rounds(1, 2);
    misplace_cycle = trip;
    wait_until(trip + 1);
    misplace_cycle = Never;
    check(status.restoring == '0, "no store restoring in the cycle after a grid trip");
    wait_until(trip + 2);
    check(status.restoring == 2'b11, "a grid recovery sets both stores restoring");
    watch_restoring(trip + 4 + 2 * ScrubBound + 8);
    check(lows_are(ScopeGrid, 1, trip + 2
          ) && q_low[ScopeStore].size() == 0 && q_low[ScopeDecStore].size() == 0,
          "the grid recovery alone");
    check(
        w_rounds[0].size() == 3 && w_rounds[0][0] == trip + 5 &&
              w_rounds[0][1] == trip + 5 + ScrubBound && w_rounds[0][2] == trip + 5 + 2 * ScrubBound,
        "encoder store rounds as driven");
    check(w_cleared[0] == trip + 6 + 2 * ScrubBound,
          "a round in a reset cycle pays nothing, two rounds after the reset clear the state");
    check(
        w_rounds[1].size() >= 2 && w_rounds[1][0] == trip + 6 &&
              w_rounds[1][1] == trip + 6 + ScrubBound,
        "decoder store rounds as driven");
    check(w_cleared[1] == trip + 7 + ScrubBound,
          "the first round after the reset leaves the state set, the second clears it");

    // a disabled decoder store writes no working word, so only the encoder's restores
    cfg_next.anomaly_mode = '0;
    grid_start(lock_cycle);
    trip = n_cycle + 3;
    misplace_cycle = trip;
    wait_until(trip + 2);
    misplace_cycle = Never;
    check(status.restoring == 2'b01, "a grid recovery sets only the enabled store restoring");
    watch_restoring(trip + 6 + 3 * ScrubBound);
    foreach (w_rounds[0][i]) if (w_rounds[0][i] > trip + 5) after.push_back(w_rounds[0][i]);
    check(after.size() >= 2 && w_cleared[0] == after[1] + 1,
          "the encoder store restores until its second round after the reset");
    check(w_cleared[1] == trip + 3, "a disabled decoder store never restores");
    scenarios++;
  endtask

  // a store recovery after one round was paid owes one more, during two owed it keeps two
  task automatic store_during_grid_check();
    longint lock_cycle;
    longint trip;
    longint scrub;
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    grid_start(lock_cycle);

    trip = n_cycle + 1 + ScrubBound - 10;
    store_timer[0] = 1;
    store_mode[0] = StoreFixed;
    misplace_cycle = trip;
    wait_until(trip + 10);
    misplace_cycle = Never;
    check(last_round[0] == trip + 10 && status.restoring[0], "one round paid after the grid");
    store_mode[0] = StoreStuck;
    scrub = trip + 10 + ScrubBound;
    wait_until(scrub + 1);
    check(status.restoring[0], "restoring held until the store recovery");
    wait_until(scrub + 3);
    store_mode[0] = StoreFixed;
    watch_restoring(scrub + 6 + 2 * ScrubBound);
    check(q_trip[MonScrub].size() == 1 && q_trip[MonScrub][0] == scrub && lows_are(
          ScopeStore, 1, scrub + 2), "the store recovery during grid restoring");
    check(w_rounds[0].size() >= 1 && w_rounds[0][0] == scrub + 5 + ScrubBound,
          "store round one bound after its reset");
    check(w_cleared[0] == scrub + 6 + ScrubBound,
          "a store recovery with one round owed clears at its first round");

    grid_start(lock_cycle);
    store_mode[0] = StoreStuck;
    wait_until(last_round[0] + 1);
    scrub = last_round[0] + ScrubBound;
    trip = scrub - 1;
    misplace_cycle = trip;
    wait_until(trip + 6);
    misplace_cycle = Never;
    store_mode[0]  = StoreFixed;
    watch_restoring(trip + 10 + 2 * ScrubBound + 4);
    check(q_trip[MonScrub].size() == 1 && q_trip[MonScrub][0] == scrub && lows_are(
          ScopeGrid, 1, trip + 2) && lows_are(ScopeStore, 1, trip + 6),
          "a store trip waits behind the grid recovery");
    check(
        w_rounds[0].size() >= 2 && w_rounds[0][0] == trip + 9 + ScrubBound &&
              w_rounds[0][1] == trip + 9 + 2 * ScrubBound,
        "store rounds after its reset");
    check(w_cleared[0] == trip + 10 + 2 * ScrubBound,
          "a store recovery with two rounds owed keeps both");
    cfg_next.anomaly_mode = '0;
    scenarios++;
  endtask

  // every copy and bit of the owed rounds flipped in turn while both stores restore
  task automatic restoring_upsets();
    longint lock_cycle;
    longint trip;
    int width;
    int flips;
    int flips_owed;
    width = $bits(dut.u_restoring.g_copy[0].value_q);
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    grid_start(lock_cycle);

    // rounds of the encoder's store in trip+8 and trip+48, of the decoder's in trip+16 and
    // trip+56, a flip in every other cycle from the first reset cycle on
    trip = n_cycle + 1 + ScrubBound - 8;
    fixed_rounds(1, 9);
    misplace_cycle = trip;
    wait_until(trip + 2);
    misplace_cycle = Never;
    flips = 0;
    flips_owed = 0;
    foreach (w_cleared[i]) w_cleared[i] = Never;
    while (n_cycle < trip + 16 + 2 * ScrubBound) begin
      int copy;
      int index;
      for (int i = 0; i < NumStores; i++) begin
        if (!status.restoring[i] && w_cleared[i] == Never) w_cleared[i] = n_cycle;
      end
      if ((n_cycle - trip) % 2 == 0) begin
        copy  = (flips / width) % 3;
        index = flips % width;
        case (copy)
          0: dut.u_restoring.g_copy[0].value_q[index] ^= 1'b1;
          1: dut.u_restoring.g_copy[1].value_q[index] ^= 1'b1;
          default: dut.u_restoring.g_copy[2].value_q[index] ^= 1'b1;
        endcase
        tmr_upset_cycle = n_cycle;
        upsets++;
        flips++;
        if (status.restoring != '0) flips_owed++;
      end
      next_cycle();
    end
    check(flips_owed >= 2 * 3 * width, "each copy and bit flipped twice while restoring");
    check(w_cleared[0] == trip + 9 + ScrubBound && w_cleared[1] == trip + 17 + ScrubBound,
          "upsets of the owed rounds change no clear cycle");
    check(lows_are(ScopeGrid, 1, trip + 2
          ) && q_low[ScopeStore].size() == 0 && q_low[ScopeDecStore].size() == 0,
          "upsets of the owed rounds start no recovery");
    cfg_next.anomaly_mode = '0;
    scenarios++;
  endtask

  // a round of a disabled decoder store during a grid recovery pays nothing
  task automatic disabled_store_grid_check();
    longint lock_cycle;
    longint trip;
    longint round;
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    grid_start(lock_cycle);

    // two rounds owed, one paid, then the decoder disabled with one owed
    round = last_round[1];
    while (last_round[1] == round) next_cycle();
    store_mode[1] = StoreStuck;
    trip = n_cycle + 3;
    misplace_cycle = trip;
    wait_until(trip + 6);
    misplace_cycle = Never;
    store_timer[1] = 2;
    store_mode[1]  = StoreFixed;
    wait_until(trip + 8);
    store_mode[1] = StoreStuck;
    cfg_next.anomaly_mode = '0;
    wait_until(trip + 10);
    check(last_round[1] == trip + 8 && status.restoring[1], "one round owed by the decoder store");

    wait_lock(lock_cycle);
    wait_until(lock_cycle + 4 * 12);
    clear_logs();
    trip = n_cycle + 3;
    misplace_cycle = trip;
    store_timer[1] = 6;
    store_mode[1] = StoreFixed;
    wait_until(trip + 3);
    store_mode[1] = StoreStuck;
    wait_until(trip + 8);
    misplace_cycle = Never;
    check(lows_are(ScopeGrid, 1, trip + 2) && last_round[1] == trip + 3, "round in a reset cycle");
    check(status.restoring == 2'b11, "the disabled store still owes its round");

    // the bench's disabled store still ends rounds, and one outside a recovery pays
    store_mode[1] = StoreNormal;
    wait_restored();
    scenarios++;
  endtask

  // one flipped bit in each triplicated register and each line flop
  `define FLIP_COPY(register) \
  case (copy) \
    0: dut.register.g_copy[0].value_q[bit_index % $bits(dut.register.g_copy[0].value_q)] ^= 1'b1; \
    1: dut.register.g_copy[1].value_q[bit_index % $bits(dut.register.g_copy[1].value_q)] ^= 1'b1; \
    default: \
      dut.register.g_copy[2].value_q[bit_index % $bits(dut.register.g_copy[2].value_q)] ^= 1'b1; \
  endcase

  `define FLIP_LINE(scope) \
  case (copy) \
    0: dut.g_line[scope].g_copy[0].value_q ^= 1'b1; \
    1: dut.g_line[scope].g_copy[1].value_q ^= 1'b1; \
    default: dut.g_line[scope].g_copy[2].value_q ^= 1'b1; \
  endcase

  localparam int unsigned NumRegisters = 10;
  int unsigned register_upsets[NumRegisters + NumScopes];

  task automatic upset_one(input int target);
    int copy;
    int bit_index;
    copy = $urandom_range(0, 2);
    bit_index = $urandom_range(0, 255);
    case (target)
      0: begin
        `FLIP_COPY(u_record)
      end
      1: begin
        `FLIP_COPY(u_verdicts)
      end
      2: begin
        `FLIP_COPY(u_sequencer)
      end
      3: begin
        `FLIP_COPY(u_tag)
      end
      4: begin
        `FLIP_COPY(u_restoring)
      end
      5: begin
        `FLIP_COPY(u_lock.u_count)
      end
      6: begin
        `FLIP_COPY(g_scrub[0].u_scrub.u_count)
      end
      7: begin
        `FLIP_COPY(g_scrub[1].u_scrub.u_count)
      end
      8: begin
        `FLIP_COPY(u_readout.u_count)
      end
      9: begin
        `FLIP_COPY(u_i2c.u_count)
      end
      10: begin
        `FLIP_LINE(0)
      end
      11: begin
        `FLIP_LINE(1)
      end
      12: begin
        `FLIP_LINE(2)
      end
      13: begin
        `FLIP_LINE(3)
      end
      default: begin
        `FLIP_LINE(4)
      end
    endcase
    if (target < NumRegisters) begin
      tmr_upset_cycle = n_cycle;
    end else begin
      line_upset_cycle = n_cycle;
      line_upset_scope = target - NumRegisters;
      line_upset_copy  = copy;
    end
    register_upsets[target]++;
    upsets++;
  endtask

  // upsets under traffic with recoveries now and then, judged by the model in every cycle
  task automatic upset_campaign(input int cycles);
    longint lock_cycle;
    int recoveries_before;
    cfg_next.anomaly_mode[0] = 2'(ModeEither);
    wait_lock(lock_cycle);
    clear_logs();
    readout_mode = ReadoutNormal;
    i2c_mode = I2cNormal;
    store_mode = '{StoreNormal, StoreNormal};
    for (int i = 0; i < cycles; i++) begin
      next_cycle();
      if (i % 500 == 100) readout_mode = ReadoutStuck;
      if (i % 500 == 100 + ReadoutBound + 30) readout_mode = ReadoutNormal;
      if (i % 700 == 300) i2c_mode = I2cStuck;
      if (i % 700 == 300 + I2cBound + 10) i2c_mode = I2cNormal;
      if (i % 900 == 450) gap_phase = 1;
      if (i % 900 == 450 + 4 * LockBound + 12) gap_phase = -1;
      if (i % 1100 == 600) store_mode[i%2] = StoreStuck;
      if (i % 1100 == 600 + ScrubBound + 30) store_mode = '{StoreNormal, StoreNormal};
      // one upset at a time, so each is repaired before the next
      if ($urandom_range(
              0, 6
          ) == 0 && n_cycle > tmr_upset_cycle + 2 && n_cycle > line_upset_cycle + 2) begin
        upset_one($urandom_range(0, NumRegisters + NumScopes - 1));
      end
    end
    readout_mode = ReadoutIdle;
    i2c_mode = I2cIdle;
    gap_phase = -1;
    store_mode = '{StoreNormal, StoreNormal};
    wait_cycles(ScrubBound + 10);
    recoveries_before = 0;
    foreach (q_low[s]) recoveries_before += q_low[s].size();
    check(recoveries_before > 10, "recoveries took place during the upsets");
    foreach (register_upsets[i]) check(register_upsets[i] > 0, $sformatf("target %0d upset", i));
    cfg_next.anomaly_mode = '0;
    scenarios++;
  endtask

  initial begin
    longint lock_cycle;
    cfg_next = '0;
    cfg_next.watchdog = WatchdogReset;

    // reset with the watchdog's flops from a random state
    #1;
    raw_rst_n = 1'b0;
    wait_cycles(4);
    raw_rst_n = 1'b1;
    wait_cycles(3);
    check(recover_n == '1 && status == '0, "lines high and status clear after reset");
    src_on = 1'b1;
    wait_lock(lock_cycle);
    normal_traffic(4000);
    check(q_train.size() == 0, "no train pulse after a hard reset");

    readout_exact();
    i2c_exact();
    scrub_exact();
    restoring_check();
    lock_exact();
    lock_lone_word();
    frame_exact();
    priority_check();
    enable_check();
    tag_check(1'b1);
    tag_check(1'b0);
    grid_restoring_check();
    store_during_grid_check();
    restoring_upsets();
    disabled_store_grid_check();

    // a hard reset clears TAG_UNSYNC and gives no train pulse
    wait_lock(lock_cycle);
    misplace_cycle = n_cycle + 2;
    wait_cycles(4);
    misplace_cycle = Never;
    check(status.unsync, "TAG_UNSYNC set before the hard reset");
    hard_reset();
    clear_logs();
    check(!status.unsync && status.restoring == '0, "hard reset clears TAG_UNSYNC");
    wait_lock(lock_cycle);
    wait_cycles(8);
    check(q_train.size() == 0, "no train pulse after a hard reset");

    upset_campaign(20000);
    normal_traffic(2000);

    $display("model compares %0d, checks %0d, scenarios %0d, upsets %0d, errors %0d", compares,
             checks, scenarios, upsets, errors);
    if (errors == 0 && scenarios == 18 && upsets > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
