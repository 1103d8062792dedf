`timescale 1ns / 1ps

module tb_super;
  import bz_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogCycles = 30000;
  localparam int unsigned MinTakes = 1500;
  localparam int unsigned EnergyMax = (1 << EnergyWidth) - 1;
  localparam int unsigned CellLanes = SuperSize * SuperSize;
  localparam int unsigned HalfLanes = CellLanes / 2;
  localparam int unsigned SumMax = CellLanes * EnergyMax;
  localparam int unsigned SmallSums = 1 << SuperMantWidth;
  localparam int unsigned FieldWidth = $bits(bz_super_field_t);

  // cycles counted from the energy cycle of a slot's word 0
  localparam int TakeOffset = 19;

  typedef enum int {
    PatRandom,
    PatSpread,
    PatSum,
    PatOne,
    PatTieHalf,
    PatTieCross,
    PatEqual,
    PatSaturated,
    PatZero
  } pattern_e;
  localparam int NumPatterns = 9;

  typedef enum int {
    RegEnergy,
    RegHalf,
    RegHeld,
    RegCells0,
    RegCells1,
    RegHold0,
    RegHold1,
    RegHold2
  } par_reg_e;
  localparam int NumParRegs = 8;

  typedef enum int {
    CtlEnergy,
    CtlWord,
    CtlHeld,
    CtlCells,
    CtlLinkHalf,
    CtlHold
  } ctl_reg_e;
  localparam int NumCtlRegs = 6;

  typedef struct {
    int cycle;
    par_reg_e register;
    bit parity;
  } flip_t;

  typedef struct {
    int first;
    int last;
    par_reg_e register;
    bit seen;
  } hit_window_t;

  typedef struct {
    logic [NumChannels-1:0][EnergyWidth-1:0] energy;
    logic [NumChannels-1:0] dead;
    pattern_e pattern;
  } frame_t;

  logic clk = 1'b0;
  logic raw_rst_n = 1'b1;
  logic [2:0] rst_n;
  logic [LanesPerWord-1:0][EnergyWidth-1:0] energy = '0;
  logic [LanesPerWord-1:0] dead = '0;
  logic [PhaseWidth-1:0] quarter = '0;
  logic valid = 1'b0;
  logic link_half = 1'b0;
  logic take = 1'b0;
  bz_super_field_t field;
  logic field_error;
  logic parity_hit;
  logic mismatch;

  always #5 clk = !clk;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung after %0d cycles", WatchdogCycles);
  end

  bz_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  // named as in the encoder
  bz_super_cells u_super (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .energy_i     (energy),
      .dead_i       (dead),
      .quarter_i    (quarter),
      .valid_i      (valid),
      .link_half_i  (link_half),
      .take_i       (take),
      .field_o      (field),
      .field_error_o(field_error),
      .parity_hit_o (parity_hit),
      .mismatch_o   (mismatch)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  int cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  function automatic bit chance(input int per_mille);
    return $urandom_range(0, 999) < per_mille;
  endfunction

  // reference
  // The frame functions stay out of line, because inlined at each call they made the C++ of
  // the bench several times larger.
  function automatic int channel_of(input int k, input int position);
    int row;
    int column;
    row = SuperSize * (k / 2) + position / SuperSize;
    column = SuperSize * (k % 2) + position % SuperSize;
    return GridSize * row + column;
  endfunction

  function automatic int unsigned live_energy(input frame_t frame, input int channel);
    return frame.dead[channel] ? 0 : int'(frame.energy[channel]);
  endfunction

  function automatic int unsigned frame_energy(input frame_t frame);
    /*verilator no_inline_task*/
    int unsigned total;
    total = 0;
    for (int c = 0; c < NumChannels; c++) total += live_energy(frame, c);
    return total;
  endfunction

  // the first position with the highest energy, so a tie goes to the lower position
  function automatic bz_super_field_t reference_cells(input frame_t frame);
    /*verilator no_inline_task*/
    bz_super_field_t cells;
    int unsigned level;
    int unsigned top;
    int unsigned sum;
    for (int k = 0; k < SuperCells; k++) begin
      sum = 0;
      top = 0;
      cells[k].peak = '0;
      for (int position = 0; position < CellLanes; position++) begin
        level = live_energy(frame, channel_of(k, position));
        sum += level;
        if (level > top) begin
          top = level;
          cells[k].peak = SuperPeakWidth'(position);
        end
      end
      cells[k].sum = SuperSumWidth'(sum);
    end
    return cells;
  endfunction

  function automatic int leading_one(input int unsigned value);
    /*verilator no_inline_task*/
    int lead;
    lead = -1;
    while (value != 0) begin
      value >>= 1;
      lead++;
    end
    return lead;
  endfunction

  function automatic logic [SuperCodeWidth-1:0] sum_code(input int unsigned sum);
    /*verilator no_inline_task*/
    int lead;
    if (sum < SmallSums) return SuperCodeWidth'(sum);
    lead = leading_one(sum);
    return {SuperExpWidth'(lead - 2), SuperMantWidth'(sum >> (lead - 3))};
  endfunction

  // lowest sum of a code
  function automatic int unsigned code_floor(input logic [SuperCodeWidth-1:0] code);
    /*verilator no_inline_task*/
    int unsigned exponent;
    int unsigned mantissa;
    exponent = code >> SuperMantWidth;
    mantissa = code % SmallSums;
    if (exponent == 0) return mantissa;
    return (SmallSums + mantissa) << (exponent - 1);
  endfunction

  function automatic logic [FieldWidth-1:0] expected_field(input bz_super_field_t cells,
                                                           input bit half);
    /*verilator no_inline_task*/
    logic [FieldWidth-1:0] result;
    if (!half) return cells;
    result = '0;
    for (int k = 0; k < SuperCells; k++) begin
      result[SuperCodeWidth*k+:SuperCodeWidth] = sum_code(cells[k].sum);
    end
    return result;
  endfunction

  // stimulus
  function automatic frame_t blank_frame(input pattern_e pattern);
    frame_t frame;
    frame.energy = '0;
    frame.dead = '0;
    frame.pattern = pattern;
    return frame;
  endfunction

  function automatic int unsigned draw_sum();
    int lead;
    int unsigned high;
    lead = $urandom_range(0, SuperSumWidth - 1);
    if (lead == 0) return $urandom_range(0, 1);
    high = (2 << lead) - 1;
    if (high > SumMax) high = SumMax;
    return $urandom_range(1 << lead, high);
  endfunction

  // spreads a sum over the live lanes of a cell in random order
  function automatic void fill_cell(ref frame_t frame, input int k, input int unsigned target,
                                    input int dead_lanes);
    /*verilator no_inline_task*/
    int order[$];
    int unsigned left;
    int unsigned rest;
    int unsigned low;
    int unsigned high;
    int channel;
    for (int p = 0; p < CellLanes; p++) order.push_back(p);
    order.shuffle();
    if (target > (CellLanes - dead_lanes) * EnergyMax) dead_lanes = 0;
    left = target;
    for (int i = 0; i < CellLanes; i++) begin
      channel = channel_of(k, order[i]);
      if (i < dead_lanes) begin
        frame.dead[channel]   = 1'b1;
        frame.energy[channel] = EnergyWidth'($urandom);
      end else begin
        rest = CellLanes - 1 - i;
        low = (left > rest * EnergyMax) ? left - rest * EnergyMax : 0;
        high = (left < EnergyMax) ? left : EnergyMax;
        frame.energy[channel] = EnergyWidth'($urandom_range(low, high));
        left -= frame.energy[channel];
      end
    end
  endfunction

  // two or more lanes share the cell's highest energy, inside one word or across both
  function automatic void tie_cell(ref frame_t frame, input int k, input bit across);
    /*verilator no_inline_task*/
    int unsigned top;
    int first;
    int second;
    int half;
    top = $urandom_range(1, EnergyMax);
    for (int p = 0; p < CellLanes; p++) begin
      frame.energy[channel_of(k, p)] = EnergyWidth'($urandom_range(0, top - 1));
    end
    if (across) begin
      first  = $urandom_range(0, HalfLanes - 1);
      second = $urandom_range(HalfLanes, CellLanes - 1);
    end else begin
      half   = $urandom_range(0, 1);
      first  = HalfLanes * half + $urandom_range(0, HalfLanes - 1);
      second = HalfLanes * half + (first + $urandom_range(1, HalfLanes - 1)) % HalfLanes;
    end
    frame.energy[channel_of(k, first)]  = EnergyWidth'(top);
    frame.energy[channel_of(k, second)] = EnergyWidth'(top);
    if (chance(300)) begin
      frame.energy[channel_of(k, $urandom_range(0, CellLanes - 1))] = EnergyWidth'(top);
    end
    // the lower rows one above the upper ones, which they must win
    if (across && top < EnergyMax && chance(250)) begin
      frame.energy[channel_of(k, second)] = EnergyWidth'(top + 1);
    end
  endfunction

  function automatic frame_t draw_frame(input pattern_e pattern);
    /*verilator no_inline_task*/
    frame_t frame;
    int unsigned value;
    int width;
    frame = blank_frame(pattern);
    case (pattern)
      PatRandom: begin
        for (int c = 0; c < NumChannels; c++) frame.energy[c] = EnergyWidth'($urandom);
      end
      PatSpread: begin
        for (int c = 0; c < NumChannels; c++) begin
          width = $urandom_range(0, EnergyWidth);
          frame.energy[c] = EnergyWidth'($urandom & ((1 << width) - 1));
        end
      end
      PatSum: begin
        for (int k = 0; k < SuperCells; k++) fill_cell(frame, k, draw_sum(), 0);
      end
      PatOne: begin
        frame.energy[$urandom_range(0, NumChannels - 1)] =
            EnergyWidth'($urandom_range(1, EnergyMax));
      end
      PatTieHalf, PatTieCross: begin
        for (int k = 0; k < SuperCells; k++) tie_cell(frame, k, pattern == PatTieCross);
      end
      PatEqual: begin
        value = chance(200) ? EnergyMax : $urandom_range(0, EnergyMax);
        for (int c = 0; c < NumChannels; c++) frame.energy[c] = EnergyWidth'(value);
      end
      PatSaturated: begin
        for (int c = 0; c < NumChannels; c++) frame.energy[c] = EnergyWidth'(EnergyMax);
      end
      default: ;
    endcase
    return frame;
  endfunction

  // masked lanes, often the cell's highest, all carrying at least the cell's top energy
  function automatic void mask_frame(ref frame_t frame, input int rate, input int top_rate);
    /*verilator no_inline_task*/
    int unsigned top;
    int best;
    int channel;
    for (int k = 0; k < SuperCells; k++) begin
      top  = 0;
      best = 0;
      for (int p = 0; p < CellLanes; p++) begin
        channel = channel_of(k, p);
        if (frame.energy[channel] > top) begin
          top  = frame.energy[channel];
          best = channel;
        end
        if (chance(rate)) frame.dead[channel] = 1'b1;
      end
      if (top != 0 && chance(top_rate)) frame.dead[best] = 1'b1;
      for (int p = 0; p < CellLanes; p++) begin
        channel = channel_of(k, p);
        if (frame.dead[channel]) begin
          frame.energy[channel] = EnergyWidth'($urandom_range(top, EnergyMax));
        end
      end
    end
  endfunction

  // crafted frames
  function automatic frame_t one_channel(input int channel);
    /*verilator no_inline_task*/
    frame_t frame;
    frame = blank_frame(PatOne);
    frame.energy[channel] = EnergyWidth'($urandom_range(1, EnergyMax));
    return frame;
  endfunction

  // sums 0 to 15, and the lowest, a random and the highest sum of every leading-one position
  function automatic void push_sum_frames();
    int unsigned targets[$];
    int unsigned high;
    frame_t frame;
    for (int s = 0; s < 2 * SmallSums; s++) targets.push_back(s);
    for (int lead = SuperMantWidth + 1; lead < SuperSumWidth; lead++) begin
      high = (2 << lead) - 1;
      if (high > SumMax) high = SumMax;
      targets.push_back(1 << lead);
      targets.push_back($urandom_range(1 << lead, high));
      targets.push_back(high);
    end
    targets.shuffle();
    while (targets.size() % SuperCells != 0) targets.push_back(draw_sum());
    while (targets.size() > 0) begin
      frame = blank_frame(PatSum);
      for (int k = 0; k < SuperCells; k++) begin
        fill_cell(frame, k, targets.pop_front(), chance(300) ? $urandom_range(1, 4) : 0);
      end
      crafted.push_back(frame);
    end
  endfunction

  function automatic void push_crafted();
    frame_t frame;
    for (int c = 0; c < NumChannels; c++) crafted.push_back(one_channel(c));
    crafted.push_back(draw_frame(PatSaturated));
    crafted.push_back(draw_frame(PatZero));
    push_sum_frames();
  endfunction

  // stimulus settings, rates per mille
  pattern_e pattern = PatRandom;
  int dead_rate = 0;
  int top_mask_rate = 0;
  int tmr_upset_rate = 0;
  frame_t crafted[$];

  // grid
  bit grid_set = 1'b0;
  int grid = 0;
  int reset_left = 0;
  int quiet_until = 0;
  int last_tmr_upset = -10;

  // slot records, by slot number from the grid
  frame_t frames[int];
  bz_super_field_t expected[int];
  bit tainted[int];
  hit_window_t hit_windows[$];
  bit expect_mismatch[int];
  flip_t flips[$];

  // coverage, per link
  int unsigned takes_checked[2];
  int unsigned takes_quiet = 0;
  int unsigned pattern_checked[2][NumPatterns];
  bit channel_alone[2][NumChannels];
  int unsigned peak_seen[SuperCells][CellLanes];
  int unsigned small_seen[SmallSums];
  int unsigned lead_seen[SuperSumWidth];
  int unsigned saturated_cells[2];
  int unsigned empty_cells[2];
  int unsigned ties_within = 0;
  int unsigned ties_across = 0;
  int unsigned lower_peaks = 0;
  int unsigned masked_cells = 0;
  int unsigned masked_tops = 0;
  int unsigned sum_checks = 0;
  int unsigned link_changes = 0;
  int unsigned parity_upsets[2][NumParRegs][2];
  int unsigned hits_seen = 0;
  int unsigned hits_expected = 0;
  int unsigned takes_tainted = 0;
  int unsigned tmr_upsets[2][NumCtlRegs];
  int unsigned mismatches_seen = 0;

  function automatic string counts(input int unsigned values[]);
    string text;
    text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  function automatic frame_t next_frame();
    frame_t frame;
    if (crafted.size() > 0) return crafted.pop_front();
    frame = draw_frame(pattern);
    mask_frame(frame, dead_rate, top_mask_rate);
    return frame;
  endfunction

  // upsets
  `define FLIP_PAR(register) \
  if (parity) begin \
    index = $urandom_range(0, $bits(register.parity_q) - 1); \
    register.parity_q[index] = !register.parity_q[index]; \
  end else begin \
    index = $urandom_range(0, $bits(register.data_q) - 1); \
    register.data_q[index] = !register.data_q[index]; \
  end

  task automatic flip_par(input par_reg_e register, input bit parity);
    int index;
    case (register)
      RegEnergy: begin
        `FLIP_PAR(u_super.u_energy_reg)
      end
      RegHalf: begin
        `FLIP_PAR(u_super.u_half_reg)
      end
      RegHeld: begin
        `FLIP_PAR(u_super.u_held_reg)
      end
      RegCells0: begin
        `FLIP_PAR(u_super.g_cells[0].u_cells_reg)
      end
      RegCells1: begin
        `FLIP_PAR(u_super.g_cells[1].u_cells_reg)
      end
      RegHold0: begin
        `FLIP_PAR(u_super.g_hold[0].u_hold_reg)
      end
      RegHold1: begin
        `FLIP_PAR(u_super.g_hold[1].u_hold_reg)
      end
      default: begin
        `FLIP_PAR(u_super.g_hold[2].u_hold_reg)
      end
    endcase
  endtask

  `define FLIP_TMR(register) \
  index = $urandom_range(0, $bits(register.g_copy[0].value_q) - 1); \
  case (copy) \
    0: register.g_copy[0].value_q[index] = !register.g_copy[0].value_q[index]; \
    1: register.g_copy[1].value_q[index] = !register.g_copy[1].value_q[index]; \
    default: register.g_copy[2].value_q[index] = !register.g_copy[2].value_q[index]; \
  endcase

  task automatic flip_tmr(input ctl_reg_e register);
    int copy;
    int index;
    copy = $urandom_range(0, 2);
    case (register)
      CtlEnergy: begin
        `FLIP_TMR(u_super.u_energy_ctl)
      end
      CtlWord: begin
        `FLIP_TMR(u_super.u_word_ctl)
      end
      CtlHeld: begin
        `FLIP_TMR(u_super.u_held_ctl)
      end
      CtlCells: begin
        `FLIP_TMR(u_super.u_cells_ctl)
      end
      CtlLinkHalf: begin
        `FLIP_TMR(u_super.u_link_half)
      end
      default: begin
        `FLIP_TMR(u_super.u_hold_ctl)
      end
    endcase
    tmr_upsets[link_half][register]++;
  endtask

  // inputs of this cycle, then the upsets due in it
  task automatic drive();
    int offset;
    int slot;
    int phase;
    raw_rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;
    if (!grid_set && raw_rst_n && rst_n == 3'b111) begin
      grid = cycle + $urandom_range(1, 6);
      grid_set = 1'b1;
    end

    for (int j = 0; j < LanesPerWord; j++) energy[j] = EnergyWidth'($urandom);
    dead = LanesPerWord'($urandom);
    quarter = PhaseWidth'($urandom);
    valid = 1'b0;
    take = 1'b0;
    if (grid_set && cycle >= grid) begin
      offset = cycle - grid;
      slot   = offset / WordsPerFrame;
      phase  = offset % WordsPerFrame;
      take   = phase == WordsPerFrame - 1;
      if (!frames.exists(slot)) begin
        frames[slot]   = next_frame();
        expected[slot] = reference_cells(frames[slot]);
      end
      valid = 1'b1;
      quarter = PhaseWidth'(phase);
      energy = frames[slot].energy[LanesPerWord*phase+:LanesPerWord];
      dead = frames[slot].dead[LanesPerWord*phase+:LanesPerWord];
    end

    while (flips.size() > 0 && flips[0].cycle == cycle) begin
      flip_par(flips[0].register, flips[0].parity);
      void'(flips.pop_front());
    end
    // one upset at a time, because the refresh assertion forbids a mismatch in two cycles
    if (grid_set && reset_left == 0 && cycle > last_tmr_upset + 1 && chance(tmr_upset_rate)) begin
      flip_tmr(ctl_reg_e'($urandom_range(0, NumCtlRegs - 1)));
      expect_mismatch[cycle] = 1'b1;
      last_tmr_upset = cycle;
    end
  endtask

  function automatic void count_frame(input frame_t frame, input bz_super_field_t cells,
                                      input bit half);
    int unsigned level;
    int unsigned raw_top;
    int unsigned ties_upper;
    int unsigned ties_lower;
    int unsigned live_top;
    bit any_dead;
    pattern_checked[half][frame.pattern]++;
    if (frame.pattern == PatOne) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (frame.energy[c] != 0 && !frame.dead[c]) channel_alone[half][c] = 1'b1;
      end
    end
    for (int k = 0; k < SuperCells; k++) begin
      if (cells[k].sum == SumMax) saturated_cells[half]++;
      if (cells[k].sum == 0) empty_cells[half]++;
      if (half) begin
        if (cells[k].sum < SmallSums) small_seen[cells[k].sum]++;
        else lead_seen[leading_one(cells[k].sum)]++;
        continue;
      end
      if (cells[k].sum != 0) peak_seen[k][cells[k].peak]++;
      live_top = 0;
      raw_top  = 0;
      any_dead = 1'b0;
      for (int p = 0; p < CellLanes; p++) begin
        level = live_energy(frame, channel_of(k, p));
        any_dead |= frame.dead[channel_of(k, p)];
        if (level > live_top) live_top = level;
        if (frame.energy[channel_of(k, p)] > raw_top) raw_top = frame.energy[channel_of(k, p)];
      end
      ties_upper = 0;
      ties_lower = 0;
      for (int p = 0; p < CellLanes; p++) begin
        if (live_top != 0 && live_energy(frame, channel_of(k, p)) == live_top) begin
          if (p < HalfLanes) ties_upper++;
          else ties_lower++;
        end
      end
      if (ties_upper > 1 || ties_lower > 1) ties_within++;
      if (ties_upper > 0 && ties_lower > 0) ties_across++;
      if (cells[k].peak >= HalfLanes) lower_peaks++;
      if (any_dead) masked_cells++;
      if (live_top != 0 && raw_top > live_top) masked_tops++;
    end
  endfunction

  task automatic check_outputs();
    bit hit_due;
    bit mismatch_due;
    int slot;
    int unsigned total;
    int unsigned seen_total;
    logic [FieldWidth-1:0] wanted;
    // each upset owes one hit inside its window
    hit_due = 1'b0;
    foreach (hit_windows[i]) begin
      if (parity_hit === 1'b1 && !hit_due && !hit_windows[i].seen &&
          cycle >= hit_windows[i].first && cycle <= hit_windows[i].last) begin
        hit_windows[i].seen = 1'b1;
        hit_due = 1'b1;
        hits_seen++;
      end
    end
    check(parity_hit === hit_due, $sformatf("parity_hit_o %b without an upset", parity_hit));
    while (hit_windows.size() > 0 && hit_windows[0].last <= cycle) begin
      check(hit_windows[0].seen, $sformatf("parity_hit_o low after an upset of %s",
                                           hit_windows[0].register.name()));
      void'(hit_windows.pop_front());
    end

    mismatch_due = expect_mismatch.exists(cycle);
    check(mismatch === mismatch_due, $sformatf("mismatch_o %b, expected %b", mismatch,
                                               mismatch_due));
    if (mismatch && mismatch_due) mismatches_seen++;
    expect_mismatch.delete(cycle);

    if (!take || cycle - grid < TakeOffset) return;
    slot = (cycle - grid - TakeOffset) / WordsPerFrame;
    if (!frames.exists(slot)) begin
      check(1'b0, $sformatf("slot %0d: take without a frame", slot));
      return;
    end

    if (tainted.exists(slot)) begin
      check(field_error === 1'b1, $sformatf("slot %0d: field_error_o low after a parity upset",
                                            slot));
      takes_tainted++;
    end else begin
      check(field_error === 1'b0, $sformatf("slot %0d: field_error_o set", slot));
    end

    if (tainted.exists(slot) || cycle < quiet_until) begin
      takes_quiet++;
    end else begin
      wanted = expected_field(expected[slot], link_half);
      check(field === wanted, $sformatf(
            "slot %0d, %s link, pattern %s: field_o %h, expected %h", slot,
            link_half ? "half" : "full", frames[slot].pattern.name(), field, wanted));

      // the four sums against the energy of all 64 channels
      total = frame_energy(frames[slot]);
      seen_total = 0;
      for (int k = 0; k < SuperCells; k++) begin
        seen_total += link_half ? expected[slot][k].sum : field[k].sum;
      end
      check(seen_total == total, $sformatf("slot %0d: cell sums add up to %0d, frame energy %0d",
                                           slot, seen_total, total));
      for (int k = 0; k < SuperCells; k++) begin
        check(sum_code(expected[slot][k].sum) == super_code(expected[slot][k].sum), $sformatf(
              "sum %0d: reference code %h, super_code %h", expected[slot][k].sum,
              sum_code(expected[slot][k].sum), super_code(expected[slot][k].sum)));
      end
      sum_checks++;
      count_frame(frames[slot], expected[slot], link_half);
      takes_checked[link_half]++;
    end
    frames.delete(slot);
    expected.delete(slot);
    tainted.delete(slot);
  endtask

  // one process drives and checks every cycle, so its code is built once
  event stepped;

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      #1;
      drive();
      #1;
      check_outputs();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic run_slots(input int count);
    repeat (WordsPerFrame * count) step();
  endtask

  task automatic run_crafted();
    while (crafted.size() > 0) step();
  endtask

  task automatic settle();
    while (!grid_set || cycle < grid + TakeOffset + 2 * WordsPerFrame) step();
  endtask

  // the setting changes between runs, and the slots in flight across it are not compared
  task automatic set_link(input bit half);
    link_half   = half;
    quiet_until = cycle + TakeOffset + 2 * WordsPerFrame;
    link_changes++;
    run_slots(8);
  endtask

  // A data or parity bit of one register flips in a random cycle in which it holds a later
  // slot's data still to be read. Offsets are one above the slot cycles of the unit's register
  // table. The hit is due in the cycle that reads the register, which for g_hold[2] is the take.
  task automatic parity_upset(input par_reg_e register, input bit parity);
    int slot;
    int first;
    int last;
    hit_window_t window;
    flip_t flip;
    slot = (cycle - grid) / WordsPerFrame + 2;
    case (register)
      RegEnergy: begin
        first = 1;
        last  = 4;
      end
      RegHalf: begin
        first = 2;
        last  = 5;
      end
      RegHeld: begin
        first = 3 + 2 * $urandom_range(0, 1);
        last  = first;
      end
      RegCells0: begin
        first = 4;
        last  = 7;
      end
      RegCells1: begin
        first = 6;
        last  = 7;
      end
      default: begin
        first = 8 + WordsPerFrame * (register - RegHold0);
        last  = first + WordsPerFrame - 1;
      end
    endcase
    flip.cycle = grid + WordsPerFrame * slot + $urandom_range(first, last);
    flip.register = register;
    flip.parity = parity;
    window.first = grid + WordsPerFrame * slot + last;
    // the word registers are read in the cycle of the flip
    if (register inside {RegEnergy, RegHalf, RegHeld}) window.first = flip.cycle;
    window.last = window.first;
    window.register = register;
    window.seen = 1'b0;
    flips.push_back(flip);
    hit_windows.push_back(window);
    tainted[slot]   = 1'b1;
    hits_expected++;
    parity_upsets[link_half][register][parity]++;
    while (cycle < grid + WordsPerFrame * slot + TakeOffset + 1) step();
  endtask

  task automatic run_upsets(input int count);
    pattern = PatRandom;
    for (int n = 0; n < count; n++) begin
      for (int r = 0; r < NumParRegs; r++) begin
        parity_upset(par_reg_e'(r), 1'b0);
        parity_upset(par_reg_e'(r), 1'b1);
      end
    end
    run_slots(6);

    // single copies of the triplicated control
    tmr_upset_rate = 150;
    run_slots(100);
    tmr_upset_rate = 0;
    run_slots(4);
  endtask

  task automatic run_patterns(input int slots, input int masked_slots);
    for (int p = 0; p < NumPatterns; p++) begin
      pattern = pattern_e'(p);
      run_slots(slots);
    end
    dead_rate = 150;
    top_mask_rate = 500;
    for (int p = 0; p < NumPatterns; p++) begin
      pattern = pattern_e'(p);
      run_slots(masked_slots);
    end
    dead_rate = 1000;
    pattern = PatRandom;
    run_slots(4);
    dead_rate = 0;
    top_mask_rate = 0;
  endtask

  // the reference on its own
  task automatic check_reference();
    frame_t frame;
    bz_super_field_t cells;
    logic [SuperCodeWidth-1:0] code;
    logic [SuperCodeWidth-1:0] code_before;
    int unsigned floor;
    int unsigned exponent;
    int unsigned bad_codes;
    int unsigned bad_package;
    int unsigned target;
    int position;

    // the code against its stated properties, over every sum
    code_before = '0;
    bad_codes   = 0;
    bad_package = 0;
    for (int unsigned s = 0; s <= SumMax; s++) begin
      code = sum_code(s);
      exponent = code >> SuperMantWidth;
      floor = code_floor(code);
      if (code < code_before) bad_codes++;
      if (s < 2 * SmallSums && floor != s) bad_codes++;
      if (exponent > 0 && (floor > s || s >= floor + (1 << (exponent - 1)))) bad_codes++;
      if (code != super_code(SuperSumWidth'(s))) begin
        if (bad_package < 4) $display("sum %0d: code %h, super_code %h", s, code, super_code(s));
        bad_package++;
      end
      code_before = code;
    end
    check(bad_codes == 0, $sformatf("reference code breaks its rule at %0d sums", bad_codes));
    check(bad_package == 0, $sformatf("super_code differs from the reference at %0d sums",
                                      bad_package));
    check(sum_code(0) == 8'h00 && sum_code(7) == 8'h07 && sum_code(8) == 8'h08 &&
          sum_code(15) == 8'h0F && sum_code(16) == 8'h10 && sum_code(17) == 8'h10,
          "codes below 18");
    check(sum_code(65535) == 8'h6F && code_floor(8'h6F) == 61440, "code of 65,535");
    check(SumMax == 1048560 && sum_code(SumMax) == 8'h8F && code_floor(8'h8F) == 983040,
          "code of 1,048,560");
    check(sum_code(1 << 19) == 8'h88 && sum_code((1 << 19) - 1) == 8'h87, "codes at 2^19");

    // energy = channel number: cell 2a + b sums to 512a + 64b + 216, peak 15
    frame = blank_frame(PatRandom);
    for (int c = 0; c < NumChannels; c++) frame.energy[c] = EnergyWidth'(c);
    cells = reference_cells(frame);
    for (int k = 0; k < SuperCells; k++) begin
      check(cells[k].sum == 512 * (k / 2) + 64 * (k % 2) + 216 && cells[k].peak == 15, $sformatf(
            "reference cell %0d of a ramp: sum %0d peak %0d", k, cells[k].sum, cells[k].peak));
    end
    check(frame_energy(frame) == 2016, "energy of a ramp");

    // one channel, by row and column
    for (int c = 0; c < NumChannels; c++) begin
      frame = blank_frame(PatOne);
      frame.energy[c] = 16'd1000;
      cells = reference_cells(frame);
      for (int k = 0; k < SuperCells; k++) begin
        if (k == 2 * ((c / GridSize) / SuperSize) + (c % GridSize) / SuperSize) begin
          position = SuperSize * ((c / GridSize) % SuperSize) + (c % GridSize) % SuperSize;
          check(cells[k].sum == 1000 && cells[k].peak == position,
                $sformatf("reference of channel %0d alone, cell %0d", c, k));
        end else begin
          check(cells[k] == '0, $sformatf("reference of channel %0d alone, cell %0d", c, k));
        end
      end
      // masked, it leaves nothing
      frame.dead[c] = 1'b1;
      check(reference_cells(frame) == '0, $sformatf("reference of channel %0d masked", c));
    end

    // ties go to the lower position, and a cell without energy has peak 0
    frame = blank_frame(PatTieCross);
    frame.energy[channel_of(1, 5)] = 16'd300;
    frame.energy[channel_of(1, 12)] = 16'd300;
    frame.energy[channel_of(2, 9)] = 16'd300;
    frame.energy[channel_of(2, 3)] = 16'd299;
    frame.energy[channel_of(3, 2)] = 16'd50;
    frame.energy[channel_of(3, 7)] = 16'd50;
    frame.dead[channel_of(3, 0)] = 1'b1;
    frame.energy[channel_of(3, 0)] = 16'd60;
    cells = reference_cells(frame);
    check(cells[0] == '0 && cells[1].peak == 5 && cells[2].peak == 9 && cells[3].peak == 2 &&
          cells[3].sum == 100, "reference ties");

    frame = draw_frame(PatSaturated);
    cells = reference_cells(frame);
    for (int k = 0; k < SuperCells; k++) begin
      check(cells[k].sum == SumMax && cells[k].peak == 0, "saturated cells");
    end
    check(expected_field(cells, 1'b1) == {64'h0, 32'h8F8F_8F8F}, "saturated half-link field");
    check(expected_field(cells, 1'b0) == {4{4'h0, 20'd1048560}}, "saturated full-link field");

    // crafted sums arrive as drawn
    for (int n = 0; n < 200; n++) begin
      frame  = blank_frame(PatSum);
      target = draw_sum();
      fill_cell(frame, n % SuperCells, target, $urandom_range(0, 4));
      cells = reference_cells(frame);
      check(cells[n%SuperCells].sum == target, $sformatf("crafted sum %0d gives %0d", target,
                                                          cells[n%SuperCells].sum));
    end
  endtask

  bit covered;
  par_reg_e register_kind;
  ctl_reg_e control_kind;
  pattern_e pattern_kind;

  function automatic void require(input bit ok, input string what);
    if (!ok) $display("coverage missed: %s", what);
    covered &= ok;
  endfunction

  int unsigned seed;

  initial begin
    // the synchronizers are reset before the first edge
    #1 raw_rst_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    check_reference();

    reset_left = 3;
    settle();

    // full link
    push_crafted();
    run_crafted();
    run_patterns(60, 15);
    run_upsets(4);

    // half link
    set_link(1'b1);
    push_crafted();
    run_crafted();
    run_patterns(30, 10);
    run_upsets(2);

    // and back
    set_link(1'b0);
    pattern = PatRandom;
    run_slots(28);

    $display("takes: %0d full link, %0d half link, %0d not compared; %0d sum checks",
             takes_checked[0], takes_checked[1], takes_quiet, sum_checks);
    $display("patterns full %s, half %s", counts(pattern_checked[0]), counts(pattern_checked[1]));
    $display("sums 0 to 7 %s", counts(small_seen));
    $display("leading ones %s", counts(lead_seen));
    $display("cells: %0d and %0d saturated, %0d and %0d empty", saturated_cells[0],
             saturated_cells[1], empty_cells[0], empty_cells[1]);
    $display("ties: %0d within a word, %0d across words, %0d peaks in the lower rows", ties_within,
             ties_across, lower_peaks);
    $display("masked: %0d cells, %0d with the highest lane masked; link changes %0d", masked_cells,
             masked_tops, link_changes);
    for (int h = 0; h < 2; h++) begin
      $display("%s link: parity upsets, data and parity bit: %s; tmr upsets %s",
               h ? "half" : "full",
               counts('{parity_upsets[h][RegEnergy][0], parity_upsets[h][RegEnergy][1],
                        parity_upsets[h][RegHalf][0], parity_upsets[h][RegHalf][1],
                        parity_upsets[h][RegHeld][0], parity_upsets[h][RegHeld][1],
                        parity_upsets[h][RegCells0][0], parity_upsets[h][RegCells0][1],
                        parity_upsets[h][RegCells1][0], parity_upsets[h][RegCells1][1],
                        parity_upsets[h][RegHold0][0], parity_upsets[h][RegHold0][1],
                        parity_upsets[h][RegHold1][0], parity_upsets[h][RegHold1][1],
                        parity_upsets[h][RegHold2][0], parity_upsets[h][RegHold2][1]}),
               counts(tmr_upsets[h]));
    end
    $display("hits %0d of %0d, flagged takes %0d, mismatches %0d", hits_seen, hits_expected,
             takes_tainted, mismatches_seen);

    covered = 1'b1;
    require(takes_checked[0] + takes_checked[1] >= MinTakes, "takes checked");
    require(link_changes == 2, "link changes");
    require(takes_tainted == hits_expected, "flagged takes");
    require(hits_seen == hits_expected, "parity hits");
    require(mismatches_seen > 0, "mismatches");
    foreach (parity_upsets[h, r, p]) begin
      register_kind = par_reg_e'(r);
      require(parity_upsets[h][r][p] > 0, $sformatf("upsets of %s", register_kind.name()));
    end
    foreach (tmr_upsets[h, r]) begin
      control_kind = ctl_reg_e'(r);
      require(tmr_upsets[h][r] > 0, $sformatf("upsets of %s", control_kind.name()));
    end
    foreach (pattern_checked[h, p]) begin
      pattern_kind = pattern_e'(p);
      require(pattern_checked[h][p] > 0, pattern_kind.name());
    end
    foreach (channel_alone[h, c]) require(channel_alone[h][c], $sformatf("channel %0d alone", c));
    foreach (peak_seen[k, p]) require(peak_seen[k][p] > 0, $sformatf("peak %0d of cell %0d", p, k));
    foreach (small_seen[s]) require(small_seen[s] > 0, $sformatf("sum %0d", s));
    for (int lead = SuperMantWidth; lead < SuperSumWidth; lead++) begin
      require(lead_seen[lead] > 0, $sformatf("leading one at %0d", lead));
    end
    require(saturated_cells[0] > 0 && saturated_cells[1] > 0, "saturated cells");
    require(empty_cells[0] > 0 && empty_cells[1] > 0, "empty cells");
    require(ties_within > 0 && ties_across > 0 && lower_peaks > 0, "ties");
    require(masked_cells > 0 && masked_tops > 0, "masked cells");
    if (covered) $display("checks %0d, errors %0d, coverage met", checks, errors);
    else $display("checks %0d, errors %0d, coverage missed", checks, errors);
    if (errors == 0 && covered) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
