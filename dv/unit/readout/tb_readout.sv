`timescale 1ns / 1ps

module tb_readout;
  import bz_pkg::*;

  localparam int unsigned WatchdogCycles = 1_200_000;
  localparam int unsigned DrainLimit = 400_000;
  localparam int unsigned FrameVectorBits = FrameBits;
  localparam logic [15:0] CrcPoly = 16'h1021;
  localparam logic [15:0] CrcInit = 16'hFFFF;
  localparam int unsigned DropLimit = 65535;

  // record kinds in the model
  localparam int KindData = 0;
  localparam int KindNoData = 1;
  localparam int KindEmpty = 2;

  logic clk = 1'b0;
  logic [2:0] rst_n = 3'b000;
  logic [2:0] recover_readout_n = 3'b111;
  logic [2:0] recover_grid_n = 3'b111;
  logic [2:0] readout_rst_n;
  logic [2:0] grid_rst_n;
  logic [2:0] read_rst_n;
  bit readout_hold = 1'b0;
  bit grid_hold = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #1 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  bz_slot_t slot;
  bz_cmd_t cmd;
  bz_cfg_t cfg;
  bz_lb_wr_t lb_wr;
  bz_lb_meta_wr_t lb_meta_wr;
  bz_lb_rd_req_t rd_req;
  bz_lb_rd_rsp_t rd_rsp;
  bz_events_t lb_events;
  bz_events_t ro_events;
  logic throttle;
  logic held;
  logic ro_valid;
  logic ro_ready;
  logic ro_first;
  logic ro_last;
  logic [RoWidth-1:0] ro_data;

  // Recovery lines as the watchdog drives them: a flop per copy, ANDed with the hard
  // reset, so they fall and rise on a clock edge.
  always @(posedge clk) begin
    recover_readout_n <= readout_hold ? 3'b000 : 3'b111;
    recover_grid_n <= grid_hold ? 3'b000 : 3'b111;
  end

  assign readout_rst_n = rst_n & recover_readout_n;
  assign grid_rst_n = rst_n & recover_grid_n;
  assign read_rst_n = rst_n & recover_grid_n & recover_readout_n;

  bz_latency_buffer u_lb (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .grid_rst_ni (grid_rst_n),
      .read_rst_ni (read_rst_n),
      .slot_i      (slot),
      .lb_wr_i     (lb_wr),
      .lb_meta_wr_i(lb_meta_wr),
      .rd_req_i    (rd_req),
      .rd_rsp_o    (rd_rsp),
      .events_o    (lb_events)
  );

  bz_readout u_ro (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .readout_rst_ni(readout_rst_n),
      .slot_i        (slot),
      .cmd_i         (cmd),
      .cfg_i         (cfg),
      .rd_req_o      (rd_req),
      .rd_rsp_i      (rd_rsp),
      .throttle_o    (throttle),
      .held_o        (held),
      .ro_valid_o    (ro_valid),
      .ro_ready_i    (ro_ready),
      .ro_first_o    (ro_first),
      .ro_last_o     (ro_last),
      .ro_data_o     (ro_data),
      .events_o      (ro_events)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  // bit-serial crc-16, msb first
  function automatic logic [15:0] crc_bits(input logic [15:0] crc, input logic [31:0] data,
                                           input int width);
    for (int i = width - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ CrcPoly;
    end
    return crc;
  endfunction

  // expected contents of one derandomizer entry
  class Entry;
    int kind;
    int unsigned event_number;
    int accept_slot;
    int target_slot;
    logic [FrameVectorBits-1:0] data;
    bz_meta_t meta;
    logic [3:0] flags;
    int unsigned drops;
    int unsigned decision_cycle;
  endclass

  // slot grid and stimulus
  bit grid_on = 1'b0;
  int unsigned grid_cycle = 0;
  logic [FrameVectorBits-1:0] frames[int];
  bz_meta_t metas[int];
  int latency = 64;

  int accept_mode = 0;  // 0 none, 1 random, 2 every slot, 3 listed slots
  int accept_percent = 0;
  bit accept_at[int];
  int ready_mode = 1;  // 0 low, 1 high, 2 random, 3 only after valid
  int ready_percent = 100;
  bit valid_waiting = 1'b0;

  // flips applied in phase 0 of the accepting slot: data row bits per quarter and metadata bits
  int inject_data_quarter[int][$];
  int inject_data_bit[int][$];
  int inject_meta_bit[int][$];

  // model of the derandomizer and the record stream
  Entry pending[$];
  Entry youngest;
  Entry current;
  int unsigned used = 0;
  int unsigned next_event = 0;
  int unsigned empties_left = 0;
  int unsigned last_event = 0;
  logic [31:0] words[$];
  int last_data_word = -1;
  int word_position = 0;
  int record_kind = KindEmpty;
  int unsigned records_seen[3] = '{0, 0, 0};
  Entry recent_data[$];

  // event tallies: expected from the model, observed on events_o
  int unsigned expect_dropped = 0;
  int unsigned expect_lost = 0;
  int unsigned expect_corrected = 0;
  int unsigned expect_uncorrectable = 0;
  int unsigned seen_dropped = 0;
  int unsigned seen_lost = 0;
  int unsigned seen_corrected = 0;
  int unsigned seen_uncorrectable = 0;
  int unsigned seen_parity = 0;
  int unsigned seen_mismatch = 0;
  int unsigned seen_lb_events = 0;
  bit in_reset = 1'b1;

  // Readout recovery: the records owed when it starts, and the accepts in its reset
  // cycles, go to the lost queue in its first cycle after the release. Lost drops join
  // the same queue, which sends one lost_record event per cycle.
  bit readout_live_before = 1'b1;
  int unsigned owed_at_recovery = 0;
  int unsigned empties_at_recovery = 0;
  int unsigned lost_queue = 0;
  int unsigned expect_lost_drops = 0;
  int unsigned expect_lost_owed = 0;
  int unsigned empties_lost = 0;
  int unsigned recoveries = 0;
  int unsigned first_event_after = 0;
  bit first_record_pending = 1'b0;
  int unsigned first_record_checked = 0;
  int unsigned accepts_in_recovery = 0;

  // grid recovery: cut pulses seen and the entries it turned into no-data records
  localparam int unsigned CopyCycles = 5;
  bit grid_live_before = 1'b1;
  bit cut_owed = 1'b0;
  int unsigned cuts_seen = 0;
  int unsigned cut_entries = 0;
  int unsigned held_errors = 0;

  function automatic int grid_slot();
    return int'(grid_cycle / 4);
  endfunction

  function automatic int grid_phase();
    return int'(grid_cycle % 4);
  endfunction

  function automatic logic [FrameVectorBits-1:0] new_frame();
    logic [FrameVectorBits-1:0] frame;
    for (int i = 0; i < FrameVectorBits / 32; i++) frame[32*i+:32] = $urandom;
    return frame;
  endfunction

  // build the words of the next record in order
  function automatic void build_trailer(input logic [3:0] flags);
    logic [15:0] crc;
    logic [31:0] trailer;
    crc = CrcInit;
    for (int i = 0; i < words.size(); i++) crc = crc_bits(crc, words[i], 32);
    trailer = {flags, 12'h000, 16'h0000};
    crc = crc_bits(crc, {16'h0000, trailer[31:16]}, 16);
    words.push_back({trailer[31:16], crc});
  endfunction

  function automatic bit next_record();
    logic [31:0] header;
    words.delete();
    word_position = 0;
    if (empties_left > 0) begin
      empties_left--;
      last_event = (last_event + 1) % (1 << EventNumberWidth);
      words.push_back({RecEmpty, 4'h0, last_event[23:0]});
      build_trailer(4'h0);
      last_data_word = -1;
      record_kind = KindEmpty;
      return 1'b1;
    end
    if (pending.size() == 0) return 1'b0;
    current = pending.pop_front();
    last_event = current.event_number;
    record_kind = current.kind;
    if (current.kind == KindNoData) begin
      words.push_back({RecNoData, 4'h0, current.event_number[23:0]});
      build_trailer(4'h0);
      last_data_word = 1;
    end else begin
      header = {
        RecData,
        current.meta.raw_suspect,
        current.meta.empty,
        current.meta.unsync,
        1'b0,
        24'(last_event)
      };
      words.push_back(header);
      words.push_back({current.meta.crossing, current.meta.period_low, 17'h0});
      for (int k = 0; k < 24; k++) words.push_back(current.data[32*k+:32]);
      build_trailer(current.flags);
      last_data_word = 25;
      recent_data.push_back(current);
      if (recent_data.size() > DerandEntries + 1) void'(recent_data.pop_front());
    end
    return 1'b1;
  endfunction

  // one transfer on the readout link
  function automatic bit take_word(input logic first, input logic last, input logic [31:0] data);
    bit free;
    string what;
    free = 1'b0;
    if (word_position >= words.size()) begin
      // the previous record is done, its drops are final now
      if (record_kind != KindEmpty && current != null && words.size() != 0) begin
        empties_left = current.drops;
        current = null;
      end
      if (!next_record()) begin
        check(1'b0, $sformatf("unexpected record word %08h", data));
        return 1'b0;
      end
      if (first_record_pending) begin
        first_record_pending = 1'b0;
        first_record_checked++;
        check(words[0][23:0] == first_event_after[23:0], $sformatf(
              "first record after the recovery has event %0d, expected %0d",
              words[0][23:0],
              first_event_after
              ));
      end
    end
    check(first == (word_position == 0), $sformatf(
          "ro_first_o %0b at word %0d of event %0d", first, word_position, last_event));
    check(last == (word_position == words.size() - 1), $sformatf(
          "ro_last_o %0b at word %0d of event %0d", last, word_position, last_event));
    what = $sformatf(
        "word %0d of event %0d kind %0d: got %08h expected %08h",
        word_position,
        last_event,
        record_kind,
        data,
        words[word_position]
    );
    check(data == words[word_position], what);
    if (word_position == last_data_word) free = 1'b1;
    if (word_position == words.size() - 1) records_seen[record_kind]++;
    word_position++;
    return free;
  endfunction

  // an accept in phase 1 of its slot
  function automatic void accept(input int accept_slot);
    Entry entry;
    int count;
    int unsigned event_number;
    event_number = next_event;
    next_event = (next_event + 1) % (1 << EventNumberWidth);
    count = (accept_slot > LbRows) ? LbRows : accept_slot;
    if (used < DerandEntries) begin
      entry = new();
      entry.event_number = event_number;
      entry.accept_slot = accept_slot;
      entry.target_slot = accept_slot - latency;
      entry.drops = 0;
      entry.flags = 4'h0;
      entry.decision_cycle = cycle;
      if (latency > count) begin
        entry.kind = KindNoData;
      end else begin
        entry.kind = KindData;
        entry.data = frames[entry.target_slot];
        entry.meta = metas[entry.target_slot];
        apply_injection(entry);
      end
      pending.push_back(entry);
      youngest = entry;
      used++;
    end else begin
      expect_dropped++;
      if (youngest.drops == DropLimit) begin
        expect_lost++;
        expect_lost_drops++;
        lost_queue++;
      end else begin
        youngest.drops++;
      end
    end
  endfunction

  // first reset cycle of a readout recovery: count what is owed and forget it
  function automatic void start_recovery();
    int unsigned owed;
    int unsigned empties;
    owed = 0;
    empties = 0;
    foreach (pending[i]) begin
      owed += 1 + pending[i].drops;
      empties += pending[i].drops;
    end
    if (word_position < words.size()) begin
      owed++;
      if (record_kind == KindEmpty) empties++;
    end
    owed += empties_left;
    empties += empties_left;
    if (current != null) begin
      owed += current.drops;
      empties += current.drops;
    end
    owed_at_recovery = owed;
    empties_at_recovery = empties;
    recoveries++;
    cut_owed = 1'b0;

    pending.delete();
    youngest = null;
    current = null;
    used = 0;
    empties_left = 0;
    words.delete();
    word_position = 0;
    record_kind = KindEmpty;
  endfunction

  // first cycle after the release
  function automatic void end_recovery();
    lost_queue += owed_at_recovery;
    expect_lost += owed_at_recovery;
    expect_lost_owed += owed_at_recovery;
    empties_lost += empties_at_recovery;
    first_event_after = next_event;
    first_record_pending = 1'b1;
    $display("readout recovery released at cycle %0d: %0d records owed, %0d of them empty", cycle,
             owed_at_recovery, empties_at_recovery);
    owed_at_recovery = 0;
    empties_at_recovery = 0;
  endfunction

  // First reset cycle of a grid recovery. A copy whose last rows were due in this cycle
  // or later is lost, so its entry sends a no-data record, and the buffer owes a cut.
  function automatic void start_grid_recovery();
    foreach (pending[i]) begin
      if (pending[i].kind == KindData && pending[i].decision_cycle + CopyCycles >= cycle) begin
        pending[i].kind = KindNoData;
        cut_entries++;
        cut_owed = 1'b1;
      end
    end
  endfunction

  function automatic void take_cut();
    cuts_seen++;
    check(cut_owed, "cut without a copy lost to the grid recovery");
    cut_owed = 1'b0;
  endfunction

  // expected effect of the deposited flips, per codeword
  function automatic void apply_injection(Entry entry);
    int flips[WordsPerFrame][2];
    int meta_flips;
    bit corrected;
    bit raw_bad;
    bit meta_bad;
    logic [MetaDataWidth-1:0] meta_bits;
    if (!inject_data_bit.exists(entry.accept_slot) && !inject_meta_bit.exists(entry.accept_slot))
      return;
    foreach (flips[q, k]) flips[q][k] = 0;
    corrected = 1'b0;
    raw_bad   = 1'b0;
    meta_bad  = 1'b0;
    if (inject_data_bit.exists(entry.accept_slot)) begin
      foreach (inject_data_bit[entry.accept_slot][i]) begin
        flips[inject_data_quarter[entry.accept_slot][i]][inject_data_bit[entry.accept_slot][i]%2]++;
      end
      for (int q = 0; q < WordsPerFrame; q++) begin
        for (int k = 0; k < 2; k++) begin
          if (flips[q][k] == 1) corrected = 1'b1;
          if (flips[q][k] == 2) begin
            raw_bad = 1'b1;
            foreach (inject_data_bit[entry.accept_slot][i]) begin
              int bit_index;
              bit_index = inject_data_bit[entry.accept_slot][i];
              if (inject_data_quarter[entry.accept_slot][i] == q && bit_index % 2 == k &&
                  bit_index < FeDataWidth) begin
                entry.data[FeDataWidth*q+bit_index] = ~entry.data[FeDataWidth*q+bit_index];
              end
            end
          end
        end
      end
    end
    if (inject_meta_bit.exists(entry.accept_slot)) begin
      meta_flips = inject_meta_bit[entry.accept_slot].size();
      if (meta_flips == 1) corrected = 1'b1;
      if (meta_flips == 2) begin
        meta_bad  = 1'b1;
        meta_bits = entry.meta;
        foreach (inject_meta_bit[entry.accept_slot][i]) begin
          if (inject_meta_bit[entry.accept_slot][i] < MetaDataWidth) begin
            meta_bits[inject_meta_bit[entry.accept_slot][i]] =
                ~meta_bits[inject_meta_bit[entry.accept_slot][i]];
          end
        end
        entry.meta = meta_bits;
      end
    end
    entry.flags = {raw_bad, meta_bad, corrected, 1'b0};
    if (corrected) expect_corrected++;
    if (raw_bad || meta_bad) expect_uncorrectable++;
  endfunction

  // flips into the buffer rows of the target slot
  task automatic deposit(input int accept_slot);
    int row;
    row = (accept_slot - latency) % LbRows;
    if (inject_data_bit.exists(accept_slot)) begin
      foreach (inject_data_bit[accept_slot][i]) begin
        int b;
        b = inject_data_bit[accept_slot][i];
        case (inject_data_quarter[accept_slot][i])
          0: u_lb.u_bank[0].u_ram.mem[row][b] = ~u_lb.u_bank[0].u_ram.mem[row][b];
          1: u_lb.u_bank[1].u_ram.mem[row][b] = ~u_lb.u_bank[1].u_ram.mem[row][b];
          2: u_lb.u_bank[2].u_ram.mem[row][b] = ~u_lb.u_bank[2].u_ram.mem[row][b];
          default: u_lb.u_bank[3].u_ram.mem[row][b] = ~u_lb.u_bank[3].u_ram.mem[row][b];
        endcase
      end
    end
    if (inject_meta_bit.exists(accept_slot)) begin
      foreach (inject_meta_bit[accept_slot][i]) begin
        int b;
        b = inject_meta_bit[accept_slot][i];
        u_lb.u_meta.mem[row][b] = ~u_lb.u_meta.mem[row][b];
      end
    end
  endtask

  // one cycle: drive inputs at the falling edge, then check and update the model
  task automatic step();
    logic valid_now;
    logic first_now;
    logic last_now;
    logic [31:0] data_now;
    logic throttle_now;
    logic held_now;
    bit accept_now;
    int s;
    int p;
    int described;
    bit free;

    @(negedge clk);
    valid_now = ro_valid;
    first_now = ro_first;
    last_now = ro_last;
    data_now = ro_data;
    throttle_now = throttle;
    held_now = held;

    slot = '0;
    cmd = '0;
    lb_wr = '0;
    lb_meta_wr = '0;
    cfg = '0;
    cfg.latency = LatencyWidth'(latency);
    accept_now = 1'b0;
    s = grid_slot();
    p = grid_phase();

    if (grid_on) begin
      described   = (p == 0) ? s - 1 : s;
      slot.locked = grid_cycle >= 1;
      slot.phase  = PhaseWidth'(p);
      if (described >= 0) begin
        slot.index = LbRowAddrWidth'(described % LbRows);
        slot.count = SlotCountWidth'((described > LbRows) ? LbRows : described);
        slot.crossing = CrossingWidth'(described % 4096);
        slot.period = PeriodWidth'(described / 4096);
      end

      // capture side: quarter q of slot s-1 in phase q, metadata of slot s-2 in phase 3
      if (p == 0) begin
        bz_meta_t meta;
        frames[s] = new_frame();
        meta.crossing = CrossingWidth'(s % 4096);
        meta.period_low = PeriodLowWidth'((s / 4096) % 8);
        meta.empty = ($urandom % 8) == 0;
        meta.raw_suspect = ($urandom % 8) == 0;
        meta.unsync = ($urandom % 4) == 0;
        metas[s] = meta;
        if (frames.exists(s - 300)) begin
          frames.delete(s - 300);
          metas.delete(s - 300);
        end
      end
      if (s >= 1) begin
        lb_wr.valid = 1'b1;
        lb_wr.row = LbRowAddrWidth'((s - 1) % LbRows);
        lb_wr.quarter = PhaseWidth'(p);
        lb_wr.data = frames[s-1][FeDataWidth*p+:FeDataWidth];
      end
      if (p == 3 && s >= 2) begin
        lb_meta_wr.valid = 1'b1;
        lb_meta_wr.row   = LbRowAddrWidth'((s - 2) % LbRows);
        lb_meta_wr.meta  = metas[s-2];
      end

      if (p == 0 && (inject_data_bit.exists(s) || inject_meta_bit.exists(s))) deposit(s);

      if (p == 1) begin
        case (accept_mode)
          1: accept_now = ($urandom % 100) < accept_percent;
          2: accept_now = 1'b1;
          3: accept_now = accept_at.exists(s);
          default: accept_now = 1'b0;
        endcase
      end
      cmd.accept = accept_now;
    end

    case (ready_mode)
      0: ro_ready = 1'b0;
      1: ro_ready = 1'b1;
      // the receiver answers a word it saw in the cycle before
      3: ro_ready = valid_waiting;
      default: ro_ready = ($urandom % 100) < ready_percent;
    endcase
    if (in_reset) ro_ready = 1'b0;
    valid_waiting = valid_now && !ro_ready;

    #0.5;
    if (!in_reset) begin
      bit readout_live;
      bit lost_expected;

      seen_dropped += ro_events.dropped_accept;
      seen_lost += ro_events.lost_record;
      seen_corrected += ro_events.buffer_corrected;
      seen_uncorrectable += ro_events.buffer_uncorrectable;
      seen_parity += ro_events.parity_hit;
      seen_mismatch += ro_events.tmr_mismatch || lb_events.tmr_mismatch;
      begin
        bz_events_t other;
        other = lb_events;
        other.tmr_mismatch = 1'b0;
        if (other != '0) seen_lb_events++;
      end
      check(ro_events.accept == 1'b0 && ro_events.suspect_frame == 1'b0,
            "readout drives an event it does not own");

      // readout recovery: the model loses its state in the first reset cycle and hands
      // the records owed to the lost queue in the first cycle after the release
      readout_live = recover_readout_n == 3'b111;
      if (!readout_live && readout_live_before) start_recovery();
      if (readout_live && !readout_live_before) end_recovery();
      readout_live_before = readout_live;

      // throttle and held are the occupancy in this cycle
      check(throttle_now == (used == DerandEntries), $sformatf(
            "throttle_o %0b with %0d entries in use", throttle_now, used));
      if (held_now != (used != 0)) held_errors++;
      check(held_now == (used != 0), $sformatf("held_o %0b with %0d entries in use", held_now, used
            ));
      check(ro_events.dropped_accept == (accept_now && used == DerandEntries),
            "dropped_accept event out of step with the model");

      if (accept_now && readout_live) accept(s);
      if (accept_now && !readout_live) begin
        // the accept takes its number, and its record is owed and lost
        next_event = (next_event + 1) % (1 << EventNumberWidth);
        owed_at_recovery++;
        accepts_in_recovery++;
      end

      // one lost record per cycle while the queue holds any
      lost_expected = lost_queue != 0;
      if (lost_expected) lost_queue--;
      check(ro_events.lost_record == lost_expected, $sformatf(
            "lost_record %0b, expected %0b (queue %0d)",
            ro_events.lost_record,
            lost_expected,
            lost_queue
            ));

      // a cut completes the copy in flight as a no-data record
      if (recover_grid_n != 3'b111 && grid_live_before) start_grid_recovery();
      grid_live_before = recover_grid_n == 3'b111;
      if (rd_rsp.cut) take_cut();

      free = 1'b0;
      if (!readout_live) check(!valid_now, "ro_valid_o during the readout recovery");
      if (valid_now && ro_ready) free = take_word(first_now, last_now, data_now);
      if (free) used--;
    end else begin
      check(!valid_now, "ro_valid_o during reset");
    end

    if (grid_on) grid_cycle++;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  // let every expected record leave, with the link ready
  task automatic drain(input string name);
    int waited;
    bit idle;
    string what;
    accept_mode = 0;
    ready_mode = 1;
    waited = 0;
    while (waited < DrainLimit) begin
      step();
      waited++;
      if (pending.size() == 0 && empties_left == 0 && word_position >= words.size() &&
          (current == null || current.drops == 0) && lost_queue == 0)
        break;
    end
    run(40);
    idle = pending.size() == 0 && empties_left == 0 && word_position >= words.size() &&
        (current == null || current.drops == 0) && lost_queue == 0;
    what = $sformatf("%s: records left unsent (pending %0d, empties %0d)", name, pending.size(),
                     empties_left);
    check(idle, what);
    check(!ro_valid, $sformatf("%s: link still busy after the drain", name));
    check(used == 0, $sformatf("%s: %0d entries still in use", name, used));
    check(seen_dropped == expect_dropped, $sformatf(
          "%s: dropped_accept events %0d, expected %0d", name, seen_dropped, expect_dropped));
    check(seen_lost == expect_lost, $sformatf(
          "%s: lost_record events %0d, expected %0d", name, seen_lost, expect_lost));
    check(seen_corrected == expect_corrected, $sformatf(
          "%s: buffer_corrected events %0d, expected %0d", name, seen_corrected, expect_corrected));
    what = $sformatf(
        "%s: buffer_uncorrectable events %0d, expected %0d",
        name,
        seen_uncorrectable,
        expect_uncorrectable
    );
    check(seen_uncorrectable == expect_uncorrectable, what);
    what = $sformatf(
        "%s: %0d empty records for %0d counted drops, %0d of them lost",
        name,
        records_seen[KindEmpty],
        expect_dropped - expect_lost_drops,
        empties_lost
    );
    check(records_seen[KindEmpty] == expect_dropped - expect_lost_drops - empties_lost, what);
    $display("%s: %0d data, %0d no-data, %0d empty records, %0d drops, %0d lost, cycle %0d", name,
             records_seen[KindData], records_seen[KindNoData], records_seen[KindEmpty],
             expect_dropped, expect_lost, cycle);
  endtask

  // hard reset, then a new lock after a few idle cycles
  task automatic hard_reset(input int hold, input int idle);
    @(negedge clk);
    rst_n = 3'b000;
    in_reset = 1'b1;
    grid_on = 1'b0;
    grid_cycle = 0;
    frames.delete();
    metas.delete();
    pending.delete();
    youngest = null;
    current = null;
    used = 0;
    next_event = 0;
    empties_left = 0;
    words.delete();
    word_position = 0;
    record_kind = KindEmpty;
    lost_queue = 0;
    grid_live_before = 1'b1;
    cut_owed = 1'b0;
    readout_live_before = 1'b1;
    first_record_pending = 1'b0;
    run(hold);
    rst_n = 3'b111;
    run(2);
    in_reset = 1'b0;
    run(idle);
    grid_on = 1'b1;
  endtask

  task automatic check_mismatch_free(input string name);
    check(seen_mismatch == 0, $sformatf("%s: %0d cycles with a tmr mismatch", name, seen_mismatch));
    check(seen_lb_events == 0, $sformatf("%s: buffer drove events other than tmr", name));
  endtask

  function automatic void clear_counts();
    expect_dropped = 0;
    expect_lost = 0;
    expect_corrected = 0;
    expect_uncorrectable = 0;
    seen_dropped = 0;
    seen_lost = 0;
    seen_corrected = 0;
    seen_uncorrectable = 0;
    seen_parity = 0;
    records_seen = '{0, 0, 0};
    expect_lost_drops = 0;
    expect_lost_owed = 0;
    empties_lost = 0;
    recoveries = 0;
    cuts_seen = 0;
    cut_entries = 0;
    first_record_checked = 0;
    accepts_in_recovery = 0;
  endfunction

  // reference crc against the catalogue check value
  task automatic test_crc_reference();
    logic [15:0] crc;
    logic [71:0] text;
    text = "123456789";
    crc  = CrcInit;
    for (int i = 8; i >= 0; i--) crc = crc_bits(crc, {24'h0, text[8*i+:8]}, 8);
    check(crc == 16'h29B1, $sformatf("reference crc-16 check value %04h", crc));
  endtask

  // no-data after reset and the first readable slot at L = 32
  task automatic test_first_slots();
    clear_counts();
    latency = 32;
    hard_reset(5, 3);
    accept_mode = 3;
    accept_at.delete();
    accept_at[0]  = 1;
    accept_at[5]  = 1;
    accept_at[31] = 1;
    accept_at[32] = 1;
    accept_at[33] = 1;
    accept_at[40] = 1;
    run(4 * 45);
    drain("first slots");
    check(records_seen[KindNoData] == 3 && records_seen[KindData] == 3,
          "first slots: L = 32 gives no data before slot 32 and frame 0 at slot 32");
  endtask

  // random accepts against a link with bursts of backpressure
  task automatic test_random(input int slots);
    clear_counts();
    latency = 64;
    accept_mode = 1;
    ready_mode = 2;
    for (int i = 0; i < slots / 25; i++) begin
      accept_percent = (i % 4 == 0) ? 45 : (i % 4 == 1) ? 8 : 15;
      ready_percent  = (i % 3 == 0) ? 10 : (i % 3 == 1) ? 95 : 60;
      run(100);
    end
    drain("random");
    check(records_seen[KindData] > 100 && expect_dropped > 0,
          "random: traffic reached both stored and dropped accepts");
  endtask

  // one accept into an empty derandomizer with the link ready
  task automatic test_single_accept();
    int   start;
    int   accept_slot;
    Entry record;
    clear_counts();
    latency = 64;
    ready_mode = 1;
    accept_mode = 3;
    accept_at.delete();
    accept_slot = grid_slot() + 2;
    accept_at[accept_slot] = 1;
    start = cycle;
    run(8 + 4 * 2);
    while (!(ro_valid && ro_last) && cycle - start < 200) step();
    step();
    drain("single accept");
    check(records_seen[KindData] == 1, "single accept: one data record");
    record = recent_data[recent_data.size()-1];
    for (int i = 0; i < recent_data.size() - 1; i++) begin
      check(recent_data[i].data != record.data,
            "single accept: the entry's previous occupant held other data");
    end
  endtask

  // L = 250 with accepts in consecutive slots, tags must be the frames' own
  task automatic test_long_latency();
    int base;
    clear_counts();
    latency = 250;
    accept_mode = 3;
    accept_at.delete();
    ready_mode = 1;
    base = grid_slot() + 4;
    for (int i = 0; i < DerandEntries; i++) accept_at[base+i] = 1;
    run(4 * 20);
    drain("latency 250");
    check(records_seen[KindData] == DerandEntries && expect_dropped == 0,
          "latency 250: one data record per accept");
  endtask

  // link stalled for 1,100 cycles with an accept in every slot
  task automatic test_stall(input int stall_cycles);
    clear_counts();
    latency = 64;
    accept_mode = 2;
    ready_mode = 0;
    run(stall_cycles);
    ready_mode = 1;
    run(600);
    drain("stall");
    check(expect_dropped >= stall_cycles / 4 - DerandEntries - 1,
          "stall: every accept beyond the eighth was dropped");
  endtask

  // drops beyond the per-entry count are lost
  task automatic test_lost_records();
    clear_counts();
    latency = 64;
    accept_mode = 2;
    ready_mode = 0;
    run(4 * (DropLimit + DerandEntries + 20));
    accept_mode = 0;
    drain("lost records");
    check(expect_lost > 0 && seen_lost == expect_lost, "lost records: lost_record events seen");
  endtask

  // reset in mid-record, then accepts in the first L slots after lock
  task automatic test_reset_traffic();
    clear_counts();
    latency = 64;
    accept_mode = 1;
    accept_percent = 50;
    ready_mode = 2;
    ready_percent = 50;
    run(900);
    while (!(ro_valid && !ro_first && !ro_last)) step();
    latency = 100;
    hard_reset(3, 7);
    clear_counts();
    accept_mode = 3;
    accept_at.delete();
    ready_mode = 1;
    for (int s = 0; s < 110; s += 3) accept_at[s] = 1;
    accept_at[100] = 1;
    run(4 * 112);
    drain("reset in traffic");
    check(records_seen[KindNoData] == 34 && records_seen[KindData] == 4,
          "reset in traffic: no data for the first L slots after lock");
  endtask

  // single and double errors deposited into buffer rows
  task automatic test_secded();
    int base;
    clear_counts();
    latency = 40;
    accept_mode = 3;
    accept_at.delete();
    ready_mode = 1;
    inject_data_quarter.delete();
    inject_data_bit.delete();
    inject_meta_bit.delete();
    base = grid_slot() + 4;

    // single data bit, quarter 2
    inject_data_quarter[base] = '{2};
    inject_data_bit[base] = '{77};
    // double in one codeword, quarter 1
    inject_data_quarter[base+2] = '{1, 1};
    inject_data_bit[base+2] = '{10, 100};
    // adjacent bits fall into two codewords, both corrected
    inject_data_quarter[base+4] = '{3, 3};
    inject_data_bit[base+4] = '{150, 151};
    // single check bit
    inject_data_quarter[base+6] = '{0};
    inject_data_bit[base+6] = '{200};
    // single metadata bit
    inject_meta_bit[base+8] = '{7};
    // double metadata error on the flags, sent as read
    inject_meta_bit[base+10] = '{0, 1};
    // double data error and single metadata error in one record
    inject_data_quarter[base+12] = '{0, 0};
    inject_data_bit[base+12] = '{5, 191};
    inject_meta_bit[base+12] = '{20};

    for (int i = 0; i <= 12; i += 2) accept_at[base+i] = 1;
    run(4 * 20);
    drain("secded");
    check(records_seen[KindData] == 7, "secded: seven data records");
    check(expect_corrected == 5 && expect_uncorrectable == 3,
          "secded: model expects five corrected and three uncorrectable records");
    inject_data_quarter.delete();
    inject_data_bit.delete();
    inject_meta_bit.delete();
  endtask

  // upsets in the derandomizer rows between the copy and the serializer
  task automatic test_derand_upset();
    int   accept_slot;
    int   older;
    int   newer;
    Entry first;
    Entry second;
    clear_counts();
    latency = 40;
    accept_mode = 3;
    accept_at.delete();
    ready_mode = 0;
    accept_slot = grid_slot() + 2;
    accept_at[accept_slot] = 1;
    accept_at[accept_slot+1] = 1;
    run(4 * 4 + 16);
    check(pending.size() == 2, "derandomizer upset: both entries stored and waiting");
    first = pending[0];
    second = pending[1];

    // single flip in quarter 1 of the older entry, double flip in one codeword of the newer
    newer = (int'(u_ro.u_accept_ctrl.queue_q.write_pointer) + DerandEntries - 1) % DerandEntries;
    older = (newer + DerandEntries - 1) % DerandEntries;
    u_ro.u_derand.data_rows[older][1][64] = ~u_ro.u_derand.data_rows[older][1][64];
    u_ro.u_derand.data_rows[newer][2][4] = ~u_ro.u_derand.data_rows[newer][2][4];
    u_ro.u_derand.data_rows[newer][2][6] = ~u_ro.u_derand.data_rows[newer][2][6];
    first.flags = 4'b0010;
    second.flags = 4'b1000;
    second.data[FeDataWidth*2+4] = ~second.data[FeDataWidth*2+4];
    second.data[FeDataWidth*2+6] = ~second.data[FeDataWidth*2+6];
    expect_corrected++;
    expect_uncorrectable++;
    drain("derandomizer upset");
    check(records_seen[KindData] == 2, "derandomizer upset: two data records");
  endtask

  // one upset copy of a row select is voted out in the cycle its row is fetched
  task automatic test_select_upset();
    int accept_slot;
    int waited;
    bit mismatch_seen;
    clear_counts();
    latency = 64;
    ready_mode = 1;
    accept_mode = 3;
    accept_at.delete();
    accept_slot = grid_slot() + 2;
    accept_at[accept_slot] = 1;
    waited = 0;
    while (!(u_ro.u_serializer.serial_q.kind == 2'd1 && u_ro.u_serializer.serial_q.word == 5'd6) &&
           waited < 400) begin
      step();
      waited++;
    end
    check(waited < 400, "select upset: no data record reached word 6");
    u_ro.u_derand.g_slice[3].u_fetch.g_copy[1].value_q =
        u_ro.u_derand.g_slice[3].u_fetch.g_copy[1].value_q ^ 5'b10001;
    #0.1;
    mismatch_seen = ro_events.tmr_mismatch;
    drain("select upset");
    check(records_seen[KindData] == 1 && seen_corrected == 0 && seen_uncorrectable == 0,
          "select upset: one clean data record");
    check(mismatch_seen, "select upset: upset copy not reported");
  endtask

  // an upset in the decoded quarter register while a record is sent
  task automatic test_parity();
    int accept_slot;
    int waited;
    logic [31:0] trailer;
    logic [15:0] crc;
    clear_counts();
    latency = 40;
    accept_mode = 3;
    accept_at.delete();
    accept_slot = grid_slot() + 3;
    accept_at[accept_slot] = 1;
    ready_mode = 1;
    waited = 0;
    while (!(record_kind == KindData && word_position == 2) && waited < 400) begin
      step();
      waited++;
    end

    // hold the first raw word on the link, then flip a bit of lane 5 of quarter 0 (word 7)
    ready_mode = 0;
    step();
    check(ro_valid && u_ro.u_serializer.serial_q.word == 3,
          "parity: link held at the first raw word");
    u_ro.u_serializer.u_quarter.data_q[170] = ~u_ro.u_serializer.u_quarter.data_q[170];
    words[7][10] = ~words[7][10];
    void'(words.pop_back());
    crc = CrcInit;
    for (int i = 0; i < words.size(); i++) crc = crc_bits(crc, words[i], 32);
    trailer = {4'b0001, 12'h000, 16'h0000};
    words.push_back({trailer[31:16], crc_bits(crc, {16'h0000, trailer[31:16]}, 16)});
    run(6);
    check(seen_parity == 6, $sformatf(
          "parity: %0d parity_hit cycles while held, expected 6", seen_parity));
    drain("parity");
  endtask


  // the scope line low for four cycles from the next clock edge
  task automatic readout_recovery();
    int unsigned low;
    readout_hold = 1'b1;
    low = 0;
    repeat (RecoveryCycles) begin
      step();
      if (readout_rst_n == 3'b000) low++;
    end
    readout_hold = 1'b0;
    step();
    check(low == RecoveryCycles && readout_rst_n == 3'b111, $sformatf(
          "readout line low for %0d cycles", low));
  endtask

  // Grid recovery as the timing unit sees it: no slot from the first reset cycle, then a
  // new lock with slot 0 some cycles after the release.
  task automatic grid_recovery(input int idle);
    grid_hold = 1'b1;
    grid_on = 1'b0;
    run(RecoveryCycles);
    grid_hold = 1'b0;
    run(idle);
    grid_cycle = 0;
    grid_on = 1'b1;
  endtask

  // wait for the link to be in the middle of a data record
  task automatic wait_mid_record(input string name);
    int waited;
    waited = 0;
    while (!(ro_valid && !ro_first && !ro_last && record_kind == KindData && word_position > 3 &&
             word_position < 20) && waited < 4000) begin
      step();
      waited++;
    end
    check(waited < 4000, $sformatf("%s: no data record under way", name));
  endtask

  // readout recovery in the middle of a record, with traffic on both sides of it
  task automatic test_recovery_mid_record(input string name, input int receiver);
    int unsigned lost_before;
    clear_counts();
    latency = 64;
    accept_mode = 1;
    accept_percent = 40;
    ready_mode = receiver;
    ready_percent = 60;
    run(800);
    wait_mid_record(name);

    // an accept in every slot, so exactly one acts in the reset cycles
    accept_mode = 2;
    lost_before = seen_lost;
    readout_recovery();
    check(!ro_valid || ro_first, $sformatf("%s: the link restarts with a header", name));
    accept_mode = 1;
    accept_percent = 30;
    run(600);
    drain(name);

    check(recoveries == 1 && expect_lost_owed >= 2 && accepts_in_recovery == 1, $sformatf(
          "%s: %0d records owed, %0d accepts in the reset", name, expect_lost_owed,
          accepts_in_recovery));
    check(seen_lost - lost_before == expect_lost_owed, $sformatf(
          "%s: %0d lost events for %0d records owed",
          name,
          seen_lost - lost_before,
          expect_lost_owed
          ));
    check(first_record_checked == 1, $sformatf("%s: no record after the recovery", name));
  endtask

  // readout recovery with every entry held and drops counted on the youngest
  task automatic test_recovery_full(input int drops);
    int unsigned base_event;
    int unsigned lost_cycles;
    int unsigned first_lost;
    int unsigned last_lost;
    clear_counts();
    latency = 64;
    ready_mode = 0;
    base_event = next_event;
    accept_mode = 3;
    accept_at.delete();
    for (int i = 0; i < DerandEntries + drops; i++) accept_at[grid_slot()+2+i] = 1;
    run(4 * (DerandEntries + drops + 4));
    accept_mode = 0;
    check(used == DerandEntries && youngest != null && youngest.drops == drops, $sformatf(
          "full recovery: %0d entries in use, %0d drops on the youngest",
          used,
          youngest == null ? 0 : youngest.drops
          ));
    check(throttle && held && ro_valid, "full recovery: stalled with every entry held");

    readout_recovery();
    check(expect_lost_owed == DerandEntries + drops, $sformatf(
          "full recovery: %0d records owed, expected %0d", expect_lost_owed, DerandEntries + drops
          ));

    // the lost events follow the release without a gap
    lost_cycles = 0;
    first_lost = 0;
    last_lost = 0;
    for (int i = 0; i < DerandEntries + drops + 20; i++) begin
      step();
      if (ro_events.lost_record) begin
        if (lost_cycles == 0) first_lost = cycle;
        last_lost = cycle;
        lost_cycles++;
      end
    end
    check(lost_cycles == DerandEntries + drops - 1 && last_lost - first_lost == lost_cycles - 1,
          $sformatf(
          "full recovery: %0d lost events after the first, cycles %0d to %0d",
          lost_cycles,
          first_lost,
          last_lost
          ));
    check(!throttle && !held && !ro_valid, "full recovery: idle after the recovery");

    ready_mode = 1;
    accept_mode = 3;
    accept_at.delete();
    accept_at[grid_slot()+2] = 1;
    accept_at[grid_slot()+3] = 1;
    run(4 * 6);
    drain("full recovery");
    check(
        first_record_checked == 1 && first_event_after ==
          (base_event + DerandEntries + drops) % (1 << EventNumberWidth),
        $sformatf(
        "full recovery: first event after the recovery %0d, expected %0d",
        first_event_after,
        base_event + DerandEntries + drops
        ));
    check(seen_lost == DerandEntries + drops, $sformatf("full recovery: %0d lost events", seen_lost
          ));
  endtask

  // a second recovery while the lost queue still drains, and a hard reset after it
  task automatic test_recovery_repeat();
    clear_counts();
    latency = 64;
    ready_mode = 0;
    accept_mode = 2;
    run(4 * (DerandEntries + 200));
    readout_recovery();
    run(60);
    readout_recovery();
    check(lost_queue > 100, $sformatf("repeat: %0d lost records still queued", lost_queue));
    ready_mode = 2;
    ready_percent = 50;
    accept_mode = 1;
    accept_percent = 30;
    run(400);
    drain("repeat");
    check(recoveries == 2 && seen_lost == expect_lost_owed, $sformatf(
          "repeat: %0d lost events for %0d records owed", seen_lost, expect_lost_owed));
  endtask

  // Grid recovery with a copy in flight: the buffer cuts it and the entry sends a no-data
  // record with its own event number, while the records already held leave unchanged.
  task automatic test_grid_cut(input int reset_delay);
    int base;
    int waited;
    clear_counts();
    latency = 40;
    ready_mode = 2;
    ready_percent = 50;
    accept_mode = 3;
    accept_at.delete();
    base = grid_slot() + 3 + latency;
    for (int i = 0; i < 4; i++) accept_at[base+i] = 1;
    waited = 0;
    while (!(grid_slot() == base + 3 && grid_phase() == 2) && waited < 4 * (latency + 10)) begin
      step();
      waited++;
    end
    // the last decision was in the step before, so its copy starts with this edge
    repeat (reset_delay) step();
    accept_at.delete();
    grid_recovery(7);

    // after the relock, a slot below L has no data and slot L reads slot 0
    accept_at[3] = 1;
    accept_at[latency] = 1;
    accept_at[latency+1] = 1;
    run(4 * (latency + 4));
    drain($sformatf("grid cut %0d", reset_delay));
    // a reset in the request cycle also takes the last row of the copy before
    check(cuts_seen == 1 && cut_entries == (reset_delay == 0 ? 2 : 1), $sformatf(
          "grid cut %0d: %0d cuts, %0d entries cut", reset_delay, cuts_seen, cut_entries));
    check(records_seen[KindData] == 6 - cut_entries && records_seen[KindNoData] == 1 + cut_entries,
          $sformatf(
          "grid cut %0d: %0d data and %0d no-data records",
          reset_delay,
          records_seen[KindData],
          records_seen[KindNoData]
          ));
  endtask

  // grid recovery long after the last copy: nothing is cut
  task automatic test_grid_no_cut();
    int base;
    clear_counts();
    latency = 40;
    ready_mode = 0;
    accept_mode = 3;
    accept_at.delete();
    base = grid_slot() + 2;
    accept_at[base] = 1;
    accept_at[base+1] = 1;
    run(4 * 6);
    accept_at.delete();
    grid_recovery(3);
    ready_mode = 1;
    accept_at[1] = 1;
    run(4 * 4);
    drain("grid without cut");
    check(cuts_seen == 0 && records_seen[KindData] == 2 && records_seen[KindNoData] == 1,
          "grid without cut: held records unchanged and no cut");
  endtask

  // A readout recovery at once after a grid recovery that cut a copy: the readout loses
  // its entries, and the buffer sends no cut.
  task automatic test_grid_then_readout();
    int base;
    int waited;
    clear_counts();
    latency = 40;
    ready_mode = 0;
    accept_mode = 3;
    accept_at.delete();
    base = grid_slot() + 3 + latency;
    for (int i = 0; i < 3; i++) accept_at[base+i] = 1;
    waited = 0;
    while (!(grid_slot() == base + 2 && grid_phase() == 2) && waited < 4 * (latency + 10)) begin
      step();
      waited++;
    end
    step();
    accept_at.delete();
    grid_hold = 1'b1;
    grid_on = 1'b0;
    run(RecoveryCycles);
    grid_hold = 1'b0;
    readout_hold = 1'b1;
    run(RecoveryCycles);
    readout_hold = 1'b0;
    run(3);
    grid_cycle = 0;
    grid_on = 1'b1;

    ready_mode = 1;
    accept_at[latency] = 1;
    run(4 * (latency + 4));
    drain("grid then readout");
    check(cuts_seen == 0 && cut_entries == 1 && recoveries == 1 && expect_lost_owed == 3, $sformatf(
          "grid then readout: %0d cuts, %0d records owed", cuts_seen, expect_lost_owed));
    check(records_seen[KindData] == 1 && records_seen[KindNoData] == 0 && first_record_checked == 1,
          "grid then readout: one data record after the relock");
  endtask

  // header bit 25 follows the metadata of each data record
  task automatic test_unsync_bit();
    int unsigned flagged;
    clear_counts();
    latency = 32;
    ready_mode = 1;
    accept_mode = 1;
    accept_percent = 12;
    flagged = 0;
    for (int i = 0; i < 4 * 400; i++) begin
      step();
      if (ro_valid && ro_ready && ro_first && ro_data[31:28] == RecData && ro_data[25]) flagged++;
    end
    drain("unsync bit");
    check(flagged >= 3 && flagged < records_seen[KindData], $sformatf(
          "unsync bit: %0d of %0d data records flagged", flagged, records_seen[KindData]));
  endtask

  initial begin
    cfg = '0;
    slot = '0;
    cmd = '0;
    lb_wr = '0;
    lb_meta_wr = '0;
    ro_ready = 1'b0;
    test_crc_reference();

    test_first_slots();
    check_mismatch_free("first slots");
    test_random(3000);
    test_single_accept();
    test_long_latency();
    test_stall(1100);
    test_secded();
    test_derand_upset();
    test_select_upset();
    test_parity();
    test_reset_traffic();
    test_unsync_bit();
    test_recovery_mid_record("recovery mid-record, ready high", 1);
    test_recovery_mid_record("recovery mid-record, ready after valid", 3);
    test_recovery_mid_record("recovery mid-record, ready random", 2);
    test_recovery_full(300);
    test_recovery_repeat();
    test_grid_no_cut();
    test_grid_cut(1);
    test_grid_cut(3);
    test_grid_cut(0);
    test_grid_then_readout();
    check_mismatch_free("recoveries");
    test_lost_records();
    check_mismatch_free("all");
    check(held_errors == 0, $sformatf(
          "held_o differed from the entries in use in %0d cycles", held_errors));

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks < 10000) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
