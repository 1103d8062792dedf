`timescale 1ns / 1ps

module tb_timing;
  import bz_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned RandomSlots = 3000;
  localparam int unsigned ShortPeriod = 5;
  localparam int unsigned DecodeCases = 16 * (1 + 8 + 28);
  localparam int ByteBits = FcWidth;
  localparam int PeriodSlots = 1 << PeriodWidth;
  localparam int CountLimit = 256;

  logic clk = 1'b0;
  logic raw_rst_n = 1'b1;
  logic [2:0] rst_n;
  // grid recovery lines, registered like the watchdog's copies, and their state per cycle
  logic [2:0] recover_n = '1;
  logic [2:0] recover_next = '1;
  logic [2:0] grid_rst_n;
  bit grid_low = 1'b0;
  bit next_grid_low = 1'b0;
  int unsigned mismatch_mask_until = 0;
  logic fe_valid = 1'b0;
  logic fe_first = 1'b0;
  logic fc_valid = 1'b0;
  logic [FcWidth-1:0] fc_data = '0;
  bz_cfg_t cfg;
  bz_slot_t slot;
  bz_cmd_t cmd;
  logic cal_pulse;
  logic [CrossingWidth-1:0] snap_crossing;
  logic [PeriodWidth-1:0] snap_period;
  bz_events_t events;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned compares = 0;
  int unsigned decode_checks = 0;
  int unsigned upsets = 0;
  int unsigned last_upset_cycle = 0;
  int unsigned cycle = 0;
  bit period_wrapped = 1'b0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung after %0d cycles", WatchdogCycles);
  end

  // the reset path of the block, so the first taken edge is E+2
  bz_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  assign grid_rst_n = rst_n & recover_n;

  bz_timing dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .grid_rst_ni    (grid_rst_n),
      .fe_valid_i     (fe_valid),
      .fe_first_i     (fe_first),
      .fc_valid_i     (fc_valid),
      .fc_data_i      (fc_data),
      .cfg_i          (cfg),
      .slot_o         (slot),
      .cmd_o          (cmd),
      .cal_pulse_o    (cal_pulse),
      .snap_crossing_o(snap_crossing),
      .snap_period_o  (snap_period),
      .events_o       (events)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  // codeword bits as written in the fast-command encoding table
  function automatic logic [FcWidth-1:0] encode(input logic [3:0] d);
    logic [FcWidth-1:0] b;
    b[1] = d[0] ^ d[1] ^ d[3];
    b[2] = d[0] ^ d[2] ^ d[3];
    b[3] = d[0];
    b[4] = d[1] ^ d[2] ^ d[3];
    b[5] = d[1];
    b[6] = d[2];
    b[7] = d[3];
    b[0] = ^b[7:1];
    return b;
  endfunction

  typedef struct {
    bit present;
    int code;
    bit corrected;
    bit uncorrectable;
  } decoded_t;

  // syndrome and parity as written in the decoding rule
  function automatic decoded_t spec_decode(input logic [FcWidth-1:0] byte_in);
    decoded_t result;
    logic [FcWidth-1:0] b;
    int syndrome;
    bit parity;
    b = byte_in;
    syndrome = 4 * int'(b[4] ^ b[5] ^ b[6] ^ b[7]) + 2 * int'(b[2] ^ b[3] ^ b[6] ^ b[7])
        + int'(b[1] ^ b[3] ^ b[5] ^ b[7]);
    parity = ^b;
    result.present = 1'b1;
    result.corrected = parity;
    result.uncorrectable = !parity && syndrome != 0;
    if (parity) b[syndrome] = !b[syndrome];
    result.code = int'({b[7], b[6], b[5], b[3]});
    return result;
  endfunction

  // reference model: slot numbers and commands per slot, counted from the lock cycle
  int m_edges = 0;
  bit m_locked = 1'b0;
  int m_cycle = 0;
  int m_bytes[int];
  logic [FcWidth-1:0] m_last[int];
  decoded_t m_decoded[int];
  int m_command[int];
  int m_crossing[int];
  int m_period[int];

  bz_slot_t e_slot;
  bz_cmd_t e_cmd;
  logic [CrossingWidth-1:0] e_snap_crossing;
  logic [PeriodWidth-1:0] e_snap_period;
  bz_events_t e_events;
  int cur_phase = -1;
  int cur_slot = -1;
  int dut_event_totals[string];

  function automatic void model_reset();
    m_locked = 1'b0;
    m_bytes.delete();
    m_last.delete();
    m_decoded.delete();
    m_command.delete();
    m_crossing.delete();
    m_period.delete();
    e_slot = '0;
    e_cmd = '0;
    e_snap_crossing = '0;
    e_snap_period = '0;
    e_events = '0;
    cur_phase = -1;
    cur_slot = -1;
  endfunction

  // a grid recovery ends every slot and keeps the snapshot
  function automatic void model_grid_reset();
    m_locked = 1'b0;
    m_bytes.delete();
    m_last.delete();
    m_decoded.delete();
    m_command.delete();
    m_crossing.delete();
    m_period.delete();
    cur_phase = -1;
    cur_slot  = -1;
  endfunction

  function automatic int majority(input logic [2:0] lines);
    return int'((lines[0] & lines[1]) | (lines[0] & lines[2]) | (lines[1] & lines[2]));
  endfunction

  function automatic void model_close_slot(input int s);
    decoded_t dec;
    int command;
    bit wrap;
    dec = '{present: 1'b0, code: 0, corrected: 1'b0, uncorrectable: 1'b0};
    if (m_bytes.exists(s)) dec = spec_decode(m_last[s]);
    command = (dec.present && !dec.uncorrectable) ? dec.code : -1;
    wrap = m_crossing[s] == int'(cfg.period_len);
    m_decoded[s+1] = dec;
    m_command[s+1] = command;
    m_crossing[s+1] = (command == int'(FcCrossingReset) || wrap) ? 0 : (m_crossing[s] + 1) % 4096;
    if (command == int'(FcPeriodReset)) m_period[s+1] = 0;
    else if (wrap) m_period[s+1] = (m_period[s] + 1) % 65536;
    else m_period[s+1] = m_period[s];
  endfunction

  always @(posedge clk) begin
    int c;
    int s;
    int n;
    int shown;
    decoded_t dec;
    bz_events_t ev;
    ev = '0;
    grid_low = next_grid_low;
    next_grid_low = majority(recover_next) == 0;
    recover_n <= recover_next;
    if (!raw_rst_n) begin
      m_edges = 0;
      model_reset();
    end else begin
      m_edges++;
      // edges E and E+1 still reset the block, and a grid recovery takes no byte into a slot
      if (m_edges >= 3 && grid_low) begin
        model_grid_reset();
        ev.fc_prelock = fc_valid;
      end else if (m_edges >= 3) begin
        c = -1;
        if (m_locked) begin
          c = m_cycle + 1;
        end else if (fe_valid && fe_first) begin
          c = 0;
          m_locked = 1'b1;
          m_crossing[0] = 0;
          m_period[0] = 0;
          m_command[0] = -1;
          m_decoded[0] = '{present: 1'b0, code: 0, corrected: 1'b0, uncorrectable: 1'b0};
        end

        if (c < 0) begin
          ev.fc_prelock = fc_valid;
        end else begin
          m_cycle = c;
          s = c / 4;
          if (fc_valid) begin
            if (!m_bytes.exists(s)) m_bytes[s] = 0;
            m_bytes[s]++;
            m_last[s] = fc_data;
            ev.fc_replaced = m_bytes[s] > 1;
          end
          if (c % 4 == 3) model_close_slot(s);

          // outputs of the next cycle
          n = c + 1;
          cur_slot = n / 4;
          cur_phase = n % 4;
          shown = (cur_phase == 0) ? cur_slot - 1 : cur_slot;
          e_slot.locked = 1'b1;
          e_slot.phase = PhaseWidth'(cur_phase);
          e_slot.index = LbRowAddrWidth'(shown % 256);
          e_slot.count = SlotCountWidth'((shown > 256) ? 256 : shown);
          e_slot.crossing = CrossingWidth'(m_crossing[shown]);
          e_slot.period = PeriodWidth'(m_period[shown]);
          e_cmd = '0;
          if (cur_phase == 1) begin
            dec = m_decoded[cur_slot];
            e_cmd.accept = m_command[cur_slot] == int'(FcAccept);
            e_cmd.link_reset = m_command[cur_slot] == int'(FcLinkReset);
            e_cmd.cal_pulse = m_command[cur_slot] == int'(FcCalPulse);
            e_cmd.snapshot = m_command[cur_slot] == int'(FcSnapshot);
            e_cmd.crossing_reset = m_command[cur_slot] == int'(FcCrossingReset);
            e_cmd.period_reset = m_command[cur_slot] == int'(FcPeriodReset);
            ev.fc_corrected = dec.present && dec.corrected;
            ev.fc_uncorrectable = dec.present && dec.uncorrectable;
            ev.fc_unassigned = m_command[cur_slot] > int'(FcSnapshot);
            ev.accept = e_cmd.accept;
            ev.link_reset = e_cmd.link_reset;
          end
          if (cur_phase == 2 && m_command[cur_slot] == int'(FcSnapshot)) begin
            e_snap_crossing = CrossingWidth'(m_crossing[cur_slot]);
            e_snap_period   = PeriodWidth'(m_period[cur_slot]);
          end
        end
      end
      // the grid registers are held in reset through the next cycle, the events are not
      if (next_grid_low) begin
        e_slot = '0;
        e_cmd = '0;
        ev.accept = 1'b0;
        ev.link_reset = 1'b0;
      end
    end
    e_events = ev;
  end

  // every output against the model, once a cycle
  always @(negedge clk) begin
    compares++;
    check(slot == e_slot, $sformatf("slot %p, expected %p", slot, e_slot));
    check(cmd == e_cmd, $sformatf("cmd %b, expected %b", cmd, e_cmd));
    check(cal_pulse == e_cmd.cal_pulse, "cal_pulse_o");
    check(snap_crossing == e_snap_crossing && snap_period == e_snap_period, $sformatf(
          "snapshot %0d/%0d, expected %0d/%0d",
          snap_crossing,
          snap_period,
          e_snap_crossing,
          e_snap_period
          ));
    // one recovery line low for a cycle resets one copy, which differs until the edge after
    if (cycle <= mismatch_mask_until) begin
      bz_events_t masked;
      masked = events;
      masked.tmr_mismatch = 1'b0;
      check(masked == e_events, $sformatf("events %b, expected %b", masked, e_events));
    end else begin
      check(events == e_events, $sformatf("events %b, expected %b", events, e_events));
    end
    if (events.fc_corrected) dut_event_totals["fc_corrected"]++;
    if (events.fc_uncorrectable) dut_event_totals["fc_uncorrectable"]++;
    if (events.fc_unassigned) dut_event_totals["fc_unassigned"]++;
    if (events.fc_replaced) dut_event_totals["fc_replaced"]++;
    if (events.fc_prelock) dut_event_totals["fc_prelock"]++;
    if (events.link_reset) dut_event_totals["link_reset"]++;
    if (events.accept) dut_event_totals["accept"]++;
  end

  // stimulus, applied after each negedge for the cycle that follows
  task automatic drive(input bit valid, input bit first, input bit command,
                       input logic [FcWidth-1:0] data);
    fe_valid = valid;
    fe_first = first;
    fc_valid = command;
    fc_data  = data;
    @(negedge clk);
  endtask

  task automatic frame_cycle();
    drive(1'b1, cur_phase == 0, 1'b0, FcWidth'($urandom));
  endtask

  task automatic send(input logic [FcWidth-1:0] data);
    drive(1'b1, cur_phase == 0, 1'b1, data);
  endtask

  task automatic wait_phase(input int phase);
    while (cur_phase != phase) frame_cycle();
  endtask

  task automatic wait_slot_phase(input int target_slot, input int phase);
    while (!(cur_slot == target_slot && cur_phase == phase)) frame_cycle();
  endtask

  task automatic hard_reset(input int unsigned cycles);
    #1;
    raw_rst_n = 1'b0;
    repeat (cycles) drive(1'($urandom), 1'($urandom), 1'($urandom), FcWidth'($urandom));
    raw_rst_n = 1'b1;
  endtask

  task automatic lock_now();
    drive(1'b1, 1'b1, 1'b0, '0);
    check(cur_slot == 0 && cur_phase == 1, "lock at the first fe_first_i");
  endtask

  // Grid recovery: the lines are low in the four cycles after the one in which this is called,
  // with random traffic and bytes in every cycle, and the first cycle after them is next.
  int unsigned recoveries = 0;
  int unsigned reset_bytes = 0;
  int unsigned reset_bytes_at_first = 0;
  int unsigned relocks_checked = 0;
  int unsigned line_upsets = 0;

  task automatic grid_recovery(input bit first_in_last_cycle);
    logic [CrossingWidth-1:0] crossing_before;
    logic [  PeriodWidth-1:0] period_before;
    recover_next = '0;
    drive(1'($urandom), 1'($urandom), 1'b1, FcWidth'($urandom));
    crossing_before = snap_crossing;
    period_before   = snap_period;
    for (int i = 0; i < 4; i++) begin
      check(!slot.locked && cmd == '0 && !cal_pulse, "grid held in reset");
      check(snap_crossing == crossing_before && snap_period == period_before,
            "snapshot kept through a grid recovery");
      if (i == 3) recover_next = '1;
      if (i == 2) drive(1'b1, 1'b1, 1'b1, FcWidth'($urandom));
      else if (i == 3) drive(1'b1, first_in_last_cycle, 1'b1, FcWidth'($urandom));
      else drive(1'($urandom), 1'($urandom), 1'($urandom), FcWidth'($urandom));
    end
    recoveries++;
  endtask

  // one copy of the lines low for one cycle resets one copy of each register only
  task automatic line_upset();
    int unsigned copy;
    copy = $urandom_range(0, 2);
    recover_next = '1;
    recover_next[copy] = 1'b0;
    mismatch_mask_until = cycle + 2;
    frame_cycle();
    recover_next = '1;
    check(events.tmr_mismatch, $sformatf("mismatch after recovery line %0d fell alone", copy));
    frame_cycle();
    line_upsets++;
  endtask

  always @(posedge clk) begin
    if (grid_low && raw_rst_n && fc_valid) begin
      reset_bytes++;
      if (fe_valid && fe_first) reset_bytes_at_first++;
    end
  end

  // flip one bit of one copy of a triplicated register and expect a one-cycle mismatch
  `define FLIP_COPY(register, copy) \
  bit_index = $urandom_range(0, $bits(dut.register.g_copy[0].value_q) - 1); \
  case (copy) \
    0: dut.register.g_copy[0].value_q[bit_index] = !dut.register.g_copy[0].value_q[bit_index]; \
    1: dut.register.g_copy[1].value_q[bit_index] = !dut.register.g_copy[1].value_q[bit_index]; \
    default: \
      dut.register.g_copy[2].value_q[bit_index] = !dut.register.g_copy[2].value_q[bit_index]; \
  endcase

  task automatic upset_one();
    int register;
    int copy;
    int bit_index;
    register = $urandom_range(0, 6);
    copy = $urandom_range(0, 2);
    // stay clear of the negedge check and of the next posedge
    #1;
    case (register)
      0: begin
        `FLIP_COPY(u_grid, copy)
      end
      1: begin
        `FLIP_COPY(u_held, copy)
      end
      2: begin
        `FLIP_COPY(u_last, copy)
      end
      3: begin
        `FLIP_COPY(u_cmd, copy)
      end
      4: begin
        `FLIP_COPY(u_numbers, copy)
      end
      5: begin
        `FLIP_COPY(u_snap, copy)
      end
      default: begin
        `FLIP_COPY(u_events, copy)
      end
    endcase
    #1;
    check(events.tmr_mismatch, $sformatf("tmr_mismatch after an upset in register %0d", register));
    upsets++;
    last_upset_cycle = cycle;
  endtask

  initial begin
    cfg = '0;
    cfg.period_len = PeriodLenReset;
    fe_valid = 1'b0;
    // a falling edge, so the reset reaches flops that start from a random state
    #1;
    raw_rst_n = 1'b0;
    repeat (3) @(negedge clk);

    // reset release: the cycle ending at E+1 is ignored, the one ending at E+2 is taken
    raw_rst_n = 1'b1;
    @(negedge clk);
    drive(1'b1, 1'b1, 1'b1, encode(FcAccept));
    check(!slot.locked && events == '0, "inputs ignored before edge E+2");
    drive(1'b0, 1'b0, 1'b1, encode(FcAccept));
    check(events.fc_prelock && !slot.locked, "byte at edge E+2 counted before lock");

    // no lock without both fe_valid_i and fe_first_i
    drive(1'b1, 1'b0, 1'b0, '0);
    drive(1'b0, 1'b1, 1'b1, encode(FcCalPulse));
    drive(1'b1, 1'b0, 1'b1, encode(FcSnapshot));
    check(!slot.locked, "no lock without fe_valid_i and fe_first_i");
    lock_now();
    check(slot.index == 0 && slot.count == 0 && slot.crossing == 0 && slot.period == 0,
          "slot 0 numbers");

    // the grid never realigns
    repeat (10) drive(1'b1, 1'b1, 1'b0, '0);

    // every codeword with no, one and two errors, the byte in each phase in turn
    cfg.period_len = CrossingWidth'(ShortPeriod);
    begin
      int case_index;
      case_index = 0;
      for (int code = 0; code < 16; code++) begin
        for (int first = -1; first < ByteBits; first++) begin
          for (int second = first + 1; second <= ByteBits; second++) begin
            logic [FcWidth-1:0] pattern;
            int errors_in;
            int target;
            bit good;
            if (first < 0 && second != ByteBits) continue;
            pattern   = '0;
            errors_in = 0;
            if (first >= 0) begin
              pattern[first] = 1'b1;
              errors_in++;
            end
            if (first >= 0 && second < ByteBits) begin
              pattern[second] = 1'b1;
              errors_in++;
            end
            wait_phase(case_index % 4);
            target = cur_slot + 1;
            send(encode(4'(code)) ^ pattern);
            wait_slot_phase(target, 1);
            good = errors_in < 2;
            check(
                events.fc_corrected == (errors_in == 1) &&
                  events.fc_uncorrectable == (errors_in == 2) &&
                  events.fc_unassigned == (good && code > FcSnapshot),
                $sformatf("decode events for code %0d pattern %b", code, pattern));
            check(
                cmd.accept == (good && code == FcAccept) && events.accept == cmd.accept &&
                  cmd.link_reset == (good && code == FcLinkReset) &&
                  events.link_reset == cmd.link_reset &&
                  cmd.cal_pulse == (good && code == FcCalPulse) && cal_pulse == cmd.cal_pulse &&
                  cmd.snapshot == (good && code == FcSnapshot) &&
                  cmd.crossing_reset == (good && code == FcCrossingReset) &&
                  cmd.period_reset == (good && code == FcPeriodReset),
                $sformatf("command for code %0d pattern %b", code, pattern));
            if (good && code == FcCrossingReset) check(slot.crossing == 0, "crossing reset");
            if (good && code == FcPeriodReset) check(slot.period == 0, "period reset");
            decode_checks++;
            case_index++;
          end
        end
      end
    end

    // crossing wraps after PERIOD_LEN and bumps the period
    begin
      int previous_crossing;
      int previous_period;
      int wraps;
      wraps = 0;
      wait_phase(1);
      previous_crossing = slot.crossing;
      previous_period   = slot.period;
      repeat (4 * 20) begin
        frame_cycle();
        if (cur_phase == 1) begin
          if (previous_crossing == ShortPeriod) begin
            check(slot.crossing == 0 && slot.period == PeriodWidth'(previous_period + 1), "wrap");
            wraps++;
          end else begin
            check(
                slot.crossing == CrossingWidth'(previous_crossing + 1) && slot.period == previous_period,
                "crossing step");
          end
          previous_crossing = slot.crossing;
          previous_period   = slot.period;
        end
      end
      check(wraps >= 3, "crossing wraps seen");
    end

    // phase 3 of slot s acts at s+1, phase 0 of s+1 acts at s+2
    begin
      int target;
      wait_phase(3);
      target = cur_slot + 1;
      send(encode(FcCalPulse));
      send(encode(FcSnapshot));
      check(cur_slot == target && cur_phase == 1 && cmd.cal_pulse && cal_pulse && !cmd.snapshot,
            "byte in phase 3 acts at the next slot");
      frame_cycle();
      check(!cal_pulse, "calibration pulse lasts one cycle");
      wait_slot_phase(target + 1, 1);
      check(cmd.snapshot && !cmd.cal_pulse, "byte in phase 0 acts at the slot after next");
      frame_cycle();
      check(snap_crossing == slot.crossing && snap_period == slot.period,
            "snapshot holds the numbers of its slot");
    end

    // later bytes replace earlier ones, and a bad last byte leaves no command
    begin
      int target;
      wait_phase(0);
      target = cur_slot + 1;
      send(encode(FcAccept));
      check(!events.fc_replaced, "first byte of a slot is not replaced");
      send(encode(FcLinkReset));
      check(events.fc_replaced, "second byte counted as replaced");
      send(encode(FcCalPulse));
      check(events.fc_replaced, "third byte counted as replaced");
      wait_slot_phase(target, 1);
      check(cmd == bz_cmd_t'{cal_pulse: 1'b1, default: 1'b0},
            "only the last byte of a slot acts");
      wait_phase(1);
      target = cur_slot + 1;
      send(encode(FcAccept));
      send(encode(FcAccept) ^ 8'b0001_0100);
      wait_slot_phase(target, 1);
      check(cmd == '0 && events.fc_uncorrectable, "uncorrectable last byte leaves no command");
    end

    // crossing and period resets leave earlier slots alone
    begin
      int target;
      int crossing_before;
      int period_before;
      wait_phase(1);
      target = cur_slot + 1;
      crossing_before = slot.crossing;
      send(encode(FcCrossingReset));
      wait_slot_phase(target, 0);
      check(slot.crossing == crossing_before, "slot before a crossing reset keeps its number");
      frame_cycle();
      check(slot.crossing == 0, "crossing reset");
      wait_slot_phase(target + 2, 1);
      target = cur_slot + 1;
      period_before = slot.period;
      crossing_before = slot.crossing;
      send(encode(FcPeriodReset));
      wait_slot_phase(target, 0);
      check(slot.period == period_before, "slot before a period reset keeps its number");
      frame_cycle();
      check(
          slot.period == 0 && slot.crossing == (crossing_before == ShortPeriod ? 0 : crossing_before + 1),
          "period reset leaves the crossing number");
    end

    // Grid recoveries in mid-traffic. The snapshot stays, bytes in the reset cycles count as
    // before lock, and the grid locks to fe_first_i in the first cycle after the reset.
    begin
      wait_phase(2);
      send(encode(FcSnapshot));
      wait_slot_phase(cur_slot + 1, 2);
      check(snap_crossing == slot.crossing && snap_crossing != '0, "snapshot before a recovery");
      for (int phase = 0; phase < 4; phase++) begin
        wait_phase(phase);
        send(encode(FcCalPulse));
        grid_recovery(1'b1);
        check(!slot.locked, "no lock from the last reset cycle");
        drive(1'b1, 1'b1, 1'b1, encode(FcAccept));
        check(
            slot.locked && cur_slot == 0 && cur_phase == 1 && slot.index == 0 &&
                slot.count == 0 && slot.crossing == 0 && slot.period == 0,
            "relock in the first cycle after a grid recovery");
        relocks_checked++;
        wait_slot_phase(1, 1);
        check(cmd.accept && events.accept, "byte of the relock cycle acts at slot 1");
        repeat (9) frame_cycle();
      end

      // no fe_first_i in the first cycle after it, so the next one locks
      grid_recovery(1'b0);
      repeat (3) begin
        drive(1'b1, 1'b0, 1'b1, encode(FcAccept));
        check(!slot.locked && events.fc_prelock, "byte before the relock counts as before lock");
      end
      drive(1'b1, 1'b1, 1'b0, '0);
      check(slot.locked && cur_slot == 0 && cur_phase == 1, "relock at the next fe_first_i");
      relocks_checked++;

      // a recovery while a command pulse is due drops the pulse and its count together
      wait_phase(1);
      send(encode(FcLinkReset));
      wait_phase(3);
      frame_cycle();
      recover_next = '0;
      frame_cycle();
      check(!slot.locked && cmd == '0 && !events.link_reset, "dropped command not counted");
      repeat (3) frame_cycle();
      recover_next = '1;
      repeat (5) frame_cycle();
      lock_now();

      repeat (6) begin
        repeat ($urandom_range(3, 9)) frame_cycle();
        line_upset();
      end
      repeat (8) frame_cycle();
    end

    // random traffic with upsets and one hard reset in the middle
    for (int step = 0; step < 4 * RandomSlots; step++) begin
      logic [FcWidth-1:0] data;
      int kind;
      data = encode(4'($urandom_range(0, 8)));
      kind = $urandom_range(0, 9);
      if (kind == 0) data[$urandom_range(0, 7)] ^= 1'b1;
      if (kind == 1) data ^= 8'b1000_0001 << $urandom_range(0, 1);
      if (step == 2 * RandomSlots) begin
        // command in the first taken cycle after a hard reset ends
        hard_reset(3);
        cfg.period_len = CrossingWidth'($urandom_range(3, 40));
        @(negedge clk);
        drive(1'b1, 1'b1, 1'b1, encode(FcCalPulse));
        check(!slot.locked, "no lock from the cycle ending at E+1");
        drive(1'b1, 1'b1, 1'b1, encode(FcAccept));
        check(slot.locked && cur_slot == 0 && cur_phase == 1, "lock in the first taken cycle");
        wait_slot_phase(1, 1);
        check(cmd.accept && !cmd.cal_pulse, "command from the first taken cycle acts at slot 1");
      end
      if ($urandom_range(0, 299) == 0) grid_recovery(1'($urandom));
      else if ($urandom_range(0, 299) == 0) line_upset();
      drive(1'($urandom_range(0, 7) != 0), 1'($urandom), 1'($urandom_range(0, 2) == 0), data);
      if ($urandom_range(0, 49) == 0 && cycle > last_upset_cycle + 2) upset_one();
    end
    repeat (8) frame_cycle();

    // PERIOD_LEN of 0 bumps the period in every slot, so the 16-bit period wraps
    hard_reset(2);
    cfg.period_len = '0;
    @(negedge clk);
    repeat (2) frame_cycle();
    lock_now();
    wait_slot_phase(PeriodSlots - 1, 1);
    check(slot.crossing == 0 && slot.period == PeriodWidth'(PeriodSlots - 1), "last period");
    wait_slot_phase(PeriodSlots, 1);
    check(slot.crossing == 0 && slot.period == 0 && slot.index == 0 && slot.count == CountLimit,
          "period wraps");
    period_wrapped = 1'b1;
    repeat (8) frame_cycle();

    foreach (dut_event_totals[name]) $display("events %s: %0d", name, dut_event_totals[name]);
    $display("model compares %0d, checks %0d, decode cases %0d, upsets %0d, errors %0d", compares,
             checks, decode_checks, upsets, errors);
    $display("grid recoveries %0d, relocks checked %0d, single line upsets %0d", recoveries,
             relocks_checked, line_upsets);
    $display("bytes in reset cycles %0d, %0d of them with fe_first_i", reset_bytes,
             reset_bytes_at_first);
    if (errors == 0 && decode_checks == DecodeCases && upsets > 0 && period_wrapped &&
        compares > 4 * RandomSlots && recoveries >= 8 && relocks_checked == 5 &&
        reset_bytes_at_first >= 5 && line_upsets >= 8)
    begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
