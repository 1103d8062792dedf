`timescale 1ns / 1ps

module tb_best;
  import bz_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned MinTakes = 2000;
  localparam int unsigned NumExponents = 11;
  localparam int unsigned EnergyMax = (1 << EnergyWidth) - 1;
  localparam int unsigned HoldFlagBit = BestEntries * BestEntryWidth;
  localparam int unsigned UpsetsPerKind = 6;

  // cycles counted from the energy cycle of a slot's word 0
  localparam int TakeOffset = 19;
  localparam int HoldFirst = 8;

  typedef enum int {
    RegCode,
    RegQuad,
    RegWord,
    RegList,
    RegHold0,
    RegHold1,
    RegHold2
  } par_reg_e;
  localparam int NumParRegs = 7;

  typedef enum int {
    CtlCode,
    CtlQuad,
    CtlWord,
    CtlList,
    CtlHold
  } ctl_reg_e;
  localparam int NumCtlRegs = 5;

  typedef enum int {
    PatRandom,
    PatExponent,
    PatFewCodes,
    PatSparse,
    PatEqual,
    PatOne,
    PatRising,
    PatFalling,
    PatWordTie,
    PatBin,
    PatSaturated,
    PatZero
  } pattern_e;
  localparam int NumPatterns = 12;

  typedef struct {
    logic [NumChannels-1:0][EnergyWidth-1:0] energy;
    logic [NumChannels-1:0] dead;
    pattern_e pattern;
    bit top_masked;
  } frame_t;

  typedef struct {
    int cycle;
    par_reg_e register;
    bit parity;
  } flip_t;

  logic clk = 1'b0;
  logic raw_rst_n = 1'b1;
  logic [2:0] rst_n;
  logic [LanesPerWord-1:0][EnergyWidth-1:0] energy = '0;
  logic [LanesPerWord-1:0] dead = '0;
  logic [PhaseWidth-1:0] quarter = '0;
  logic valid = 1'b0;
  logic take = 1'b0;
  bz_best_list_t list;
  logic list_error;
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

  // named as in the encoder, so the access points keep their names
  bz_best_choice u_best (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .energy_i    (energy),
      .dead_i      (dead),
      .quarter_i   (quarter),
      .valid_i     (valid),
      .take_i      (take),
      .list_o      (list),
      .list_error_o(list_error),
      .parity_hit_o(parity_hit),
      .mismatch_o  (mismatch)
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
  function automatic logic [BestCodeWidth-1:0] energy_code(input logic [EnergyWidth-1:0] level);
    int lead;
    if (level < 64) return BestCodeWidth'(level);
    lead = $clog2(int'(level) + 1) - 1;
    return {BestExpWidth'(lead - 5), BestMantWidth'(level >> (lead - 6))};
  endfunction

  function automatic logic [BestCodeWidth-1:0] channel_code(input frame_t frame, input int channel);
    return frame.dead[channel] ? '0 : energy_code(frame.energy[channel]);
  endfunction

  // the highest remaining key, six times
  function automatic bz_best_list_t reference_list(input frame_t frame);
    bz_best_list_t result;
    logic [NumChannels-1:0] taken;
    logic [BestKeyWidth-1:0] key;
    logic [BestKeyWidth-1:0] best_key;
    int best;
    taken = '0;
    for (int k = 0; k < BestEntries; k++) begin
      best = -1;
      best_key = '0;
      for (int c = 0; c < NumChannels; c++) begin
        key = {channel_code(frame, c), ChannelWidth'(NumChannels - 1 - c)};
        if (!taken[c] && (best < 0 || key > best_key)) begin
          best = c;
          best_key = key;
        end
      end
      taken[best] = 1'b1;
      result[k].channel = ChannelWidth'(best);
      result[k].code = channel_code(frame, best);
      if (result[k].code == '0) result[k] = '0;
    end
    return result;
  endfunction

  // stimulus
  function automatic logic [EnergyWidth-1:0] draw_exponent(input int exponent);
    int unsigned low;
    if (exponent == 0) return EnergyWidth'($urandom_range(0, 63));
    low = $urandom & ((1 << (exponent - 1)) - 1);
    return EnergyWidth'(((64 + $urandom_range(0, 63)) << (exponent - 1)) | low);
  endfunction

  // lowest energy of the code bin of level
  function automatic int unsigned bin_floor(input logic [EnergyWidth-1:0] level);
    int lead;
    if (level < 128) return level;
    lead = $clog2(int'(level) + 1) - 1;
    return (int'(level) >> (lead - 6)) << (lead - 6);
  endfunction

  function automatic frame_t blank_frame(input pattern_e pattern);
    frame_t frame;
    frame.energy = '0;
    frame.dead = '0;
    frame.pattern = pattern;
    frame.top_masked = 1'b0;
    return frame;
  endfunction

  function automatic frame_t draw_frame(input pattern_e pattern);
    frame_t frame;
    logic [EnergyWidth-1:0] values[3];
    int unsigned value;
    int unsigned base;
    int unsigned step;
    int unsigned floor;
    int unsigned count;
    int boundary;
    int channel;
    int position;
    frame = blank_frame(pattern);
    case (pattern)
      PatRandom: begin
        for (int c = 0; c < NumChannels; c++) frame.energy[c] = EnergyWidth'($urandom);
      end
      PatExponent: begin
        for (int c = 0; c < NumChannels; c++) begin
          frame.energy[c] = draw_exponent($urandom_range(0, NumExponents - 1));
        end
      end
      PatFewCodes: begin
        // three code bins, energies spread inside each bin
        foreach (values[i]) values[i] = draw_exponent($urandom_range(0, NumExponents - 1));
        for (int c = 0; c < NumChannels; c++) begin
          value = values[$urandom_range(0, 2)];
          floor = bin_floor(EnergyWidth'(value));
          frame.energy[c] = EnergyWidth'(floor + (value - floor) * $urandom_range(0, 1));
        end
      end
      PatSparse: begin
        count = $urandom_range(1, 8);
        repeat (count) begin
          frame.energy[$urandom_range(0, NumChannels - 1)] =
              draw_exponent($urandom_range(0, NumExponents - 1));
        end
      end
      PatEqual: begin
        value = chance(200) ? EnergyMax : $urandom_range(0, EnergyMax);
        for (int c = 0; c < NumChannels; c++) frame.energy[c] = EnergyWidth'(value);
      end
      PatOne: begin
        frame.energy[$urandom_range(0, NumChannels - 1)] =
            EnergyWidth'($urandom_range(1, EnergyMax));
      end
      PatRising, PatFalling: begin
        step = $urandom_range(1, 1000);
        base = $urandom_range(0, EnergyMax - 63 * step);
        for (int c = 0; c < NumChannels; c++) begin
          channel = (pattern == PatRising) ? c : NumChannels - 1 - c;
          frame.energy[channel] = EnergyWidth'(base + c * step);
        end
      end
      PatWordTie: begin
        // the last lane of one word and the first of the next share the top code, the
        // higher channel with the higher untruncated energy
        boundary = LanesPerWord * $urandom_range(1, WordsPerFrame - 1);
        value = draw_exponent($urandom_range(4, NumExponents - 1));
        floor = bin_floor(EnergyWidth'(value));
        for (int c = 0; c < NumChannels; c++) begin
          frame.energy[c] = EnergyWidth'($urandom_range(0, floor - 1));
        end
        frame.energy[boundary-1] = EnergyWidth'(floor);
        frame.energy[boundary] = EnergyWidth'(value);
        // and a pair inside one word, one bin lower
        position = $urandom_range(0, NumChannels - 1);
        channel = $urandom_range(0, NumChannels - 1);
        channel = LanesPerWord * (position / LanesPerWord) + channel % LanesPerWord;
        if (position != channel && position != boundary && position != boundary - 1 &&
            channel != boundary && channel != boundary - 1) begin
          frame.energy[position] = EnergyWidth'(bin_floor(EnergyWidth'(floor - 1)));
          frame.energy[channel] = EnergyWidth'(floor - 1);
        end
      end
      PatBin: begin
        // seven or more channels in one bin, untruncated energies rising with the channel
        value = draw_exponent($urandom_range(5, NumExponents - 1));
        floor = bin_floor(EnergyWidth'(value));
        for (int c = 0; c < NumChannels; c++) begin
          frame.energy[c] = EnergyWidth'($urandom_range(0, floor - 1));
        end
        count = $urandom_range(BestEntries + 1, 12);
        position = 0;
        for (int c = 0; c < NumChannels && count > 0; c++) begin
          if (chance(300) || NumChannels - c <= count) begin
            frame.energy[c] = EnergyWidth'(floor + position);
            position++;
            count--;
          end
        end
      end
      PatSaturated: begin
        for (int c = 0; c < NumChannels; c++) frame.energy[c] = EnergyWidth'(EnergyMax);
      end
      default: ;
    endcase
    return frame;
  endfunction

  // masked channels, some of them the frame's highest
  function automatic void mask_frame(ref frame_t frame, input int rate, input int top_rate);
    int top;
    top = 0;
    for (int c = 0; c < NumChannels; c++) begin
      if (chance(rate)) frame.dead[c] = 1'b1;
      if (frame.energy[c] > frame.energy[top]) top = c;
    end
    if (frame.energy[top] != '0 && chance(top_rate)) begin
      frame.dead[top] = 1'b1;
      frame.top_masked = 1'b1;
    end
    // masked lanes carry energy the unit must ignore
    for (int c = 0; c < NumChannels; c++) begin
      if (frame.dead[c] && frame.energy[c] == '0) frame.energy[c] = EnergyWidth'($urandom);
    end
  endfunction

  // stimulus settings, rates per mille
  pattern_e pattern = PatRandom;
  int dead_rate = 0;
  int top_mask_rate = 0;
  int tmr_upset_rate = 0;
  int gap_rate = 0;
  frame_t crafted[$];

  // grid
  bit grid_set = 1'b0;
  int grid = 0;
  int reset_left = 0;
  int gap_left = 0;
  int streak = 0;
  int last_tmr_upset = -10;

  // slot records, by slot number from the grid
  frame_t frames[int];
  bz_best_list_t expected[int];
  bit complete[int];
  bit tainted[int];
  bit expect_hit[int];
  bit expect_mismatch[int];
  flip_t flips[$];

  // coverage
  int unsigned takes_checked = 0;
  int unsigned takes_tainted = 0;
  int unsigned pattern_checked[NumPatterns];
  int unsigned exponent_seen[NumExponents];
  int unsigned ties_within = 0;
  int unsigned ties_across = 0;
  int unsigned ties_boundary = 0;
  int unsigned zero_entries = 0;
  int unsigned empty_lists = 0;
  int unsigned full_lists = 0;
  int unsigned masked_lists = 0;
  int unsigned top_masked_lists = 0;
  int unsigned parity_upsets[NumParRegs][2];
  int unsigned hits_seen = 0;
  int unsigned hits_expected = 0;
  int unsigned tmr_upsets[NumCtlRegs];
  int unsigned mismatches_seen = 0;
  int unsigned resets = 0;
  int unsigned gaps = 0;

  function automatic string counts(input int unsigned values[]);
    string text;
    text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  function automatic void clear_records();
    frames.delete();
    expected.delete();
    complete.delete();
    tainted.delete();
    expect_hit.delete();
    expect_mismatch.delete();
    flips.delete();
    grid_set = 1'b0;
    streak = 0;
    gap_left = 0;
  endfunction

  function automatic frame_t next_frame();
    frame_t frame;
    if (crafted.size() > 0) return crafted.pop_front();
    frame = draw_frame(pattern);
    mask_frame(frame, dead_rate, top_mask_rate);
    return frame;
  endfunction

  // upsets and deposits
  `define FLIP_PAR(register) \
  if (parity) begin \
    index = $urandom_range(0, $bits(register.parity_q) - 1); \
    register.parity_q[index] = !register.parity_q[index]; \
  end else begin \
    index = $urandom_range(0, $bits(register.data_q) - 1); \
    register.data_q[index] = !register.data_q[index]; \
  end

  // a hold entry's error flag is flipped in half of its data upsets
  `define FLIP_HOLD(register) \
  if (!parity && chance(500)) begin \
    register.data_q[HoldFlagBit] = !register.data_q[HoldFlagBit]; \
  end else begin \
    `FLIP_PAR(register) \
  end

  task automatic flip_par(input par_reg_e register, input bit parity);
    int index;
    case (register)
      RegCode: begin
        `FLIP_PAR(u_best.u_code_reg)
      end
      RegQuad: begin
        `FLIP_PAR(u_best.u_select.u_quad_reg)
      end
      RegWord: begin
        `FLIP_PAR(u_best.u_select.u_word_reg)
      end
      RegList: begin
        `FLIP_PAR(u_best.u_select.u_list_reg)
      end
      RegHold0: begin
        `FLIP_HOLD(u_best.g_hold[0].u_hold_reg)
      end
      RegHold1: begin
        `FLIP_HOLD(u_best.g_hold[1].u_hold_reg)
      end
      default: begin
        `FLIP_HOLD(u_best.g_hold[2].u_hold_reg)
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
      CtlCode: begin
        `FLIP_TMR(u_best.u_code_ctl)
      end
      CtlQuad: begin
        `FLIP_TMR(u_best.u_select.u_quad_ctl)
      end
      CtlWord: begin
        `FLIP_TMR(u_best.u_select.u_word_ctl)
      end
      CtlList: begin
        `FLIP_TMR(u_best.u_select.u_list_ctl)
      end
      default: begin
        `FLIP_TMR(u_best.u_hold_ctl)
      end
    endcase
    tmr_upsets[register]++;
  endtask

  // inputs of this cycle, then the upsets due in it
  task automatic drive();
    int offset;
    int slot;
    int phase;
    raw_rst_n = reset_left == 0;
    if (reset_left > 0) begin
      reset_left--;
      clear_records();
    end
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
      slot = offset / WordsPerFrame;
      phase = offset % WordsPerFrame;
      take = phase == WordsPerFrame - 1;
      if (gap_left == 0 && chance(gap_rate)) begin
        gap_left = $urandom_range(1, 9);
        gaps++;
      end
      if (gap_left > 0) begin
        gap_left--;
        streak = 0;
      end else begin
        if (!frames.exists(slot)) begin
          frames[slot] = next_frame();
          expected[slot] = reference_list(frames[slot]);
        end
        valid = 1'b1;
        quarter = PhaseWidth'(phase);
        energy = frames[slot].energy[LanesPerWord*phase+:LanesPerWord];
        dead = frames[slot].dead[LanesPerWord*phase+:LanesPerWord];
        streak++;
        if (phase == WordsPerFrame - 1) complete[slot] = streak >= WordsPerFrame;
      end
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

  function automatic bit checkable(input int slot);
    for (int s = slot; s < slot + 3; s++) begin
      if (!complete.exists(s) || !complete[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void count_list(input frame_t frame, input bz_best_list_t result);
    int word_now;
    int word_next;
    pattern_checked[frame.pattern]++;
    if (frame.dead != '0) masked_lists++;
    if (frame.top_masked) top_masked_lists++;
    if (result == '0) empty_lists++;
    if (result[BestEntries-1].code != '0) full_lists++;
    for (int k = 0; k < BestEntries; k++) begin
      if (result[k] == '0) begin
        zero_entries++;
      end else begin
        exponent_seen[result[k].code >> BestMantWidth]++;
      end
      if (k + 1 < BestEntries && result[k+1].code != '0 && result[k].code == result[k+1].code) begin
        word_now  = result[k].channel / LanesPerWord;
        word_next = result[k+1].channel / LanesPerWord;
        if (word_now == word_next) ties_within++;
        else ties_across++;
        if (result[k].channel % LanesPerWord == LanesPerWord - 1 &&
            result[k+1].channel == result[k].channel + 1) begin
          ties_boundary++;
        end
      end
    end
  endfunction

  task automatic check_outputs();
    int slot;
    check(parity_hit === expect_hit.exists(cycle), $sformatf(
          "parity_hit_o %b, expected %b", parity_hit, expect_hit.exists(cycle)));
    if (parity_hit && expect_hit.exists(cycle)) hits_seen++;
    check(mismatch === expect_mismatch.exists(cycle), $sformatf(
          "mismatch_o %b, expected %b", mismatch, expect_mismatch.exists(cycle)));
    if (mismatch && expect_mismatch.exists(cycle)) mismatches_seen++;
    expect_hit.delete(cycle);
    expect_mismatch.delete(cycle);

    if (!take || cycle - grid < TakeOffset) return;
    slot = (cycle - grid - TakeOffset) / WordsPerFrame;

    // a take after a cut or a reset reads an older slot's list and is not checked
    if (checkable(slot) && tainted.exists(slot)) begin
      check(list_error === 1'b1, $sformatf("slot %0d: list_error_o low after a parity upset", slot));
      takes_tainted++;
    end else if (checkable(slot)) begin
      check(list_error === 1'b0, $sformatf("slot %0d: list_error_o set", slot));
      check(list === expected[slot], $sformatf("slot %0d: list %h, expected %h", slot, list,
                                               expected[slot]));
      count_list(frames[slot], expected[slot]);
      takes_checked++;
    end
    frames.delete(slot);
    expected.delete(slot);
    complete.delete(slot - 1);
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    #1;
    drive();
    #1;
    check_outputs();
  endtask

  task automatic run_slots(input int count);
    repeat (WordsPerFrame * count) step();
  endtask

  task automatic settle();
    while (!grid_set || cycle < grid + TakeOffset + 2 * WordsPerFrame) step();
  endtask

  // a data or parity bit of one register at a random cycle in which it holds a later slot
  task automatic parity_upset(input par_reg_e register, input bit parity);
    int slot;
    int first;
    int last;
    int hit;
    flip_t flip;
    slot = (cycle - grid) / WordsPerFrame + 2;
    case (register)
      RegCode: begin
        first = 1;
        last  = 4;
      end
      RegQuad: begin
        first = 2;
        last  = 5;
      end
      RegWord: begin
        first = 3;
        last  = 6;
      end
      RegList: begin
        first = 4;
        last  = 7;
      end
      default: begin
        first = HoldFirst + WordsPerFrame * (register - RegHold0);
        last  = first + WordsPerFrame - 1;
      end
    endcase
    flip.cycle = grid + WordsPerFrame * slot + $urandom_range(first, last);
    flip.register = register;
    flip.parity = parity;
    // the hold entries are checked only as the chain moves, in the last cycle of each
    hit = (register >= RegHold0) ? grid + WordsPerFrame * slot + last : flip.cycle;
    flips.push_back(flip);
    expect_hit[hit] = 1'b1;
    tainted[slot] = 1'b1;
    hits_expected++;
    parity_upsets[register][parity]++;
    while (cycle < grid + WordsPerFrame * slot + TakeOffset + 1) step();
  endtask

  task automatic hard_reset();
    reset_left = $urandom_range(1, 4);
    resets++;
    step();
    settle();
  endtask

  frame_t frame;
  bz_best_list_t reference;
  bit covered;
  int unsigned seed;
  logic [BestCodeWidth-1:0] code_before;

  initial begin
    // the synchronizers are reset before the first edge
    #1 raw_rst_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    // the code against its stated properties
    check(energy_code(0) == 0 && energy_code(63) == 63 && energy_code(64) == 64, "code below 128");
    check(energy_code(127) == 127 && energy_code(128) == 128 && energy_code(129) == 128,
          "code at 128");
    check(energy_code(16'hFFFF) == 703, "code of 65,535");
    code_before = '0;
    for (int e = 1; e <= EnergyMax; e++) begin
      if (energy_code(EnergyWidth'(e)) < code_before) check(1'b0, $sformatf("code falls at %0d", e));
      code_before = energy_code(EnergyWidth'(e));
      if (code_before >= 64 && ((64 + int'(code_before % 64)) << (code_before / 64 - 1)) !=
                                   bin_floor(EnergyWidth'(e))) begin
        check(1'b0, $sformatf("code %0d does not stand for the floor of %0d", code_before, e));
      end
    end

    // channels 0 to 5 at 128 and channel 6 at 129 send channels 0 to 5
    frame = blank_frame(PatBin);
    for (int c = 0; c < 6; c++) frame.energy[c] = 128;
    frame.energy[6] = 129;
    reference = reference_list(frame);
    for (int k = 0; k < BestEntries; k++) check(reference[k].channel == k, "reference of 128 and 129");
    crafted.push_back(frame);
    frame = blank_frame(PatSaturated);
    frame.energy = '1;
    crafted.push_back(frame);
    frame = blank_frame(PatZero);
    crafted.push_back(frame);

    reset_left = 3;
    settle();

    // every pattern at full rate, then with masked channels
    for (int p = 0; p < NumPatterns; p++) begin
      pattern = pattern_e'(p);
      run_slots(100);
    end
    dead_rate = 150;
    top_mask_rate = 500;
    for (int p = 0; p < NumPatterns; p++) begin
      pattern = pattern_e'(p);
      run_slots(25);
    end
    dead_rate = 1000;
    pattern = PatRandom;
    run_slots(4);
    dead_rate = 0;
    top_mask_rate = 0;

    // parity upsets of every checked register, a data bit and the parity bit
    pattern = PatExponent;
    for (int n = 0; n < UpsetsPerKind; n++) begin
      for (int r = 0; r < NumParRegs; r++) begin
        parity_upset(par_reg_e'(r), 1'b0);
        parity_upset(par_reg_e'(r), 1'b1);
      end
    end
    run_slots(8);

    // single copies of the triplicated control
    pattern = PatFewCodes;
    tmr_upset_rate = 150;
    run_slots(150);
    tmr_upset_rate = 0;
    run_slots(4);

    // words cut off by a loss of lock
    pattern = PatExponent;
    gap_rate = 15;
    run_slots(250);
    gap_rate = 0;
    run_slots(6);

    // resets in mid-traffic
    pattern = PatRandom;
    for (int n = 0; n < 6; n++) begin
      run_slots($urandom_range(3, 12));
      repeat ($urandom_range(0, 3)) step();
      hard_reset();
    end
    run_slots(20);

    $display("takes: %0d checked, %0d flagged; lists: %0d empty, %0d full, %0d zero entries",
             takes_checked, takes_tainted, empty_lists, full_lists, zero_entries);
    $display("patterns %s", counts(pattern_checked));
    $display("exponents %s", counts(exponent_seen));
    $display("ties: %0d within a word, %0d across words, %0d at a word boundary", ties_within,
             ties_across, ties_boundary);
    $display("masked: %0d lists, %0d with the highest channel masked", masked_lists,
             top_masked_lists);
    $display("parity upsets, data and parity bit: %s, hits %0d of %0d",
             counts('{parity_upsets[RegCode][0], parity_upsets[RegCode][1], parity_upsets[RegQuad][0],
                      parity_upsets[RegQuad][1], parity_upsets[RegWord][0], parity_upsets[RegWord][1],
                      parity_upsets[RegList][0], parity_upsets[RegList][1], parity_upsets[RegHold0][0],
                      parity_upsets[RegHold0][1], parity_upsets[RegHold1][0], parity_upsets[RegHold1][1],
                      parity_upsets[RegHold2][0], parity_upsets[RegHold2][1]}),
             hits_seen, hits_expected);
    $display("tmr upsets %s, mismatches %0d; gaps %0d, resets %0d", counts(tmr_upsets),
             mismatches_seen, gaps, resets);

    covered = takes_checked >= MinTakes && takes_tainted == hits_expected &&
        hits_seen == hits_expected;
    foreach (pattern_checked[p]) covered &= pattern_checked[p] > 0;
    foreach (exponent_seen[x]) covered &= exponent_seen[x] > 0;
    foreach (parity_upsets[r, p]) covered &= parity_upsets[r][p] > 0;
    foreach (tmr_upsets[r]) covered &= tmr_upsets[r] > 0;
    covered &= ties_within > 0 && ties_across > 0 && ties_boundary > 0 && zero_entries > 0 &&
        empty_lists > 0 && full_lists > 0 && masked_lists > 0 && top_masked_lists > 0 &&
        mismatches_seen > 0 && gaps > 0 && resets >= 6;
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
