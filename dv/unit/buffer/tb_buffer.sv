`timescale 1ns / 1ps

module tb_buffer;
  import bz_pkg::*;

  localparam int unsigned MaxCycles = 100000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ReadCycles = WordsPerFrame;
  localparam int unsigned RecoveryCycles = 4;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned ReadPhase = 2;

  logic clk = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: test hung at cycle %0d, copy open %0b from cycle %0d", cycle, open,
             request_cycle);
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  function automatic bit majority(input logic [2:0] lines);
    return (lines[0] & lines[1]) | (lines[0] & lines[2]) | (lines[1] & lines[2]);
  endfunction

  // Hard reset and the grid and readout recovery lines, each changed on a clock edge from the
  // value planned for the next cycle, and combined as in the top level.
  logic [2:0] hard_n = '0;
  logic [2:0] grid_n = '1;
  logic [2:0] readout_n = '1;
  logic [2:0] hard_next = '0;
  logic [2:0] grid_next = '1;
  logic [2:0] readout_next = '1;
  logic [2:0] rst_n;
  logic [2:0] grid_rst_n;
  logic [2:0] read_rst_n;

  always @(posedge clk) begin
    hard_n <= hard_next;
    grid_n <= grid_next;
    readout_n <= readout_next;
  end

  assign rst_n = hard_n;
  assign grid_rst_n = hard_n & grid_n;
  assign read_rst_n = hard_n & grid_n & readout_n;

  // slot grid and capture writes, both in the grid scope
  logic locked;
  logic [PhaseWidth-1:0] phase;
  logic [LbRowAddrWidth-1:0] row;
  logic lock_request = 1'b0;
  logic grid_up;

  assign grid_up = majority(grid_rst_n);

  always_ff @(posedge clk or negedge grid_up) begin
    if (!grid_up) begin
      locked <= 1'b0;
      phase  <= '0;
      row    <= '0;
    end else if (locked) begin
      phase <= phase + 1'b1;
      if (phase == PhaseWidth'(WordsPerFrame - 1)) row <= row + 1'b1;
    end else if (lock_request) begin
      locked <= 1'b1;
      phase  <= PhaseWidth'(1);
    end
  end

  bz_slot_t slot;
  bz_lb_wr_t lb_wr;
  bz_lb_meta_wr_t lb_meta_wr;
  bz_lb_rd_req_t rd_req = '0;
  bz_lb_rd_rsp_t rd_rsp;
  bz_events_t events;

  always_comb begin
    slot = '0;
    slot.locked = locked;
    slot.phase = phase;
    slot.index = row;
  end

  bz_latency_buffer dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .grid_rst_ni (grid_rst_n),
      .read_rst_ni (read_rst_n),
      .slot_i      (slot),
      .lb_wr_i     (lb_wr),
      .lb_meta_wr_i(lb_meta_wr),
      .rd_req_i    (rd_req),
      .rd_rsp_o    (rd_rsp),
      .events_o    (events)
  );

  // rows as written, a quarter per cycle and the metadata once per slot in phase 2
  logic [WordsPerFrame-1:0][FeDataWidth-1:0] rows[LbRows];
  logic [MetaDataWidth-1:0] metas[LbRows];
  bit row_full[LbRows];
  logic [WordsPerFrame-1:0] row_quarters[LbRows];
  bit row_meta[LbRows];

  always @(negedge clk) begin
    lb_wr = '0;
    lb_meta_wr = '0;
    if (locked) begin
      lb_wr.valid = 1'b1;
      lb_wr.row = row;
      lb_wr.quarter = phase;
      lb_wr.data = {FeDataWidth / 32{$urandom}};
      if (phase == PhaseWidth'(ReadPhase)) begin
        lb_meta_wr.valid = 1'b1;
        lb_meta_wr.row   = row;
        lb_meta_wr.meta  = bz_meta_t'($urandom);
      end
    end
  end

  always @(posedge clk) begin
    if (lb_wr.valid) begin
      if (lb_wr.quarter == '0) begin
        row_quarters[lb_wr.row] = '0;
        row_meta[lb_wr.row] = 1'b0;
        row_full[lb_wr.row] = 1'b0;
      end
      rows[lb_wr.row][lb_wr.quarter] = lb_wr.data;
      row_quarters[lb_wr.row][lb_wr.quarter] = 1'b1;
    end
    if (lb_meta_wr.valid) begin
      metas[lb_meta_wr.row] = lb_meta_wr.meta;
      row_meta[lb_meta_wr.row] = 1'b1;
    end
    if (lb_wr.valid && lb_wr.quarter == PhaseWidth'(WordsPerFrame - 1)) begin
      row_full[lb_wr.row] = row_meta[lb_wr.row] && row_quarters[lb_wr.row] == '1;
    end
  end

  // Plans by cycle: lines low, readout lines low, one copy of a line low, forced requests
  bit plan_grid_low[int];
  bit plan_readout_low[int];
  int plan_grid_copy[int];
  int plan_readout_copy[int];
  bit plan_request[int];
  bit random_requests = 1'b0;
  int unsigned lock_delay = 0;

  // the copy in flight as the model sees it
  bit open = 1'b0;
  bit responding = 1'b0;
  int request_cycle = 0;
  logic [LbRowAddrWidth-1:0] request_row;
  logic [WordsPerFrame-1:0] got_quarters;
  bit got_meta;
  bit owed = 1'b0;
  bit grid_was_low = 1'b1;

  int unsigned copies = 0;
  int unsigned copies_complete = 0;
  int unsigned cuts = 0;
  int unsigned readout_drops = 0;
  int unsigned cut_offsets[int];
  int unsigned readout_offsets[int];
  int unsigned grid_recoveries = 0;
  int unsigned readout_recoveries = 0;
  int unsigned line_upsets = 0;

  function automatic int pick_row();
    int candidates[$];
    for (int k = 2; k < 200; k++) begin
      if (row_full[8'(row-k)]) candidates.push_back(k);
    end
    if (candidates.size() == 0) return -1;
    return int'(8'(row - candidates[$urandom_range(0, candidates.size()-1)]));
  endfunction

  // each cycle, at the falling edge: check the cycle's outputs, then drive the next inputs
  always @(negedge clk) begin
    int c;
    bit hard_low;
    bit grid_low;
    bit read_low;
    bit expect_cut;
    bit expect_valid;
    bit draw;
    c = int'(cycle);
    hard_low = !majority(rst_n);
    grid_low = !majority(grid_rst_n);
    read_low = !majority(read_rst_n);

    if (hard_low) begin
      open = 1'b0;
      owed = 1'b0;
      responding = 1'b0;
    end

    // a copy cut by a grid recovery is reported in the first cycle after it
    expect_cut = !hard_low && grid_was_low && !grid_low && !read_low && owed;
    check(rd_rsp.cut == expect_cut, $sformatf("cut %0b, expected %0b", rd_rsp.cut, expect_cut));
    if (expect_cut) begin
      cuts++;
      if (!cut_offsets.exists(c - request_cycle)) cut_offsets[c-request_cycle] = 0;
      cut_offsets[c-request_cycle]++;
      open = 1'b0;
      owed = 1'b0;
    end
    if (!grid_low) owed = 1'b0;

    // responses of the copy in flight, one quarter per cycle in the four cycles after it
    if (read_low) responding = 1'b0;
    expect_valid = open && responding && c > request_cycle && c <= request_cycle + ReadCycles;
    check(rd_rsp.valid == expect_valid, $sformatf(
          "response valid %0b, expected %0b", rd_rsp.valid, expect_valid));
    if (rd_rsp.valid && expect_valid) begin
      check(!got_quarters[rd_rsp.quarter], $sformatf("quarter %0d twice", rd_rsp.quarter));
      got_quarters[rd_rsp.quarter] = 1'b1;
      check(rd_rsp.data[FeDataWidth-1:0] == rows[request_row][rd_rsp.quarter], $sformatf(
            "row %0d quarter %0d data", request_row, rd_rsp.quarter));
    end
    if (rd_rsp.meta_valid) begin
      check(expect_valid && !got_meta, "metadata out of turn");
      got_meta = 1'b1;
      check(rd_rsp.meta[MetaDataWidth-1:0] == metas[request_row], $sformatf(
            "row %0d metadata", request_row));
    end
    if (open && responding && c == request_cycle + ReadCycles) begin
      check(got_quarters == '1 && got_meta, "copy incomplete");
      open = 1'b0;
      copies_complete++;
    end

    // a grid reset owes a cut for the copy it stops, a readout reset drops it
    if (grid_low && !hard_low && open) owed = 1'b1;
    if (read_low && !grid_low && open) begin
      open = 1'b0;
      readout_drops++;
      if (!readout_offsets.exists(c - request_cycle)) readout_offsets[c-request_cycle] = 0;
      readout_offsets[c-request_cycle]++;
    end
    grid_was_low = grid_low;

    // lines of the next cycle
    grid_next = '1;
    readout_next = '1;
    if (plan_grid_low.exists(c + 1)) grid_next = '0;
    if (plan_readout_low.exists(c + 1)) readout_next = '0;
    if (plan_grid_copy.exists(c + 1)) grid_next[plan_grid_copy[c+1]] = 1'b0;
    if (plan_readout_copy.exists(c + 1)) readout_next[plan_readout_copy[c+1]] = 1'b0;

    // lock some cycles after the grid comes up
    lock_request = 1'b0;
    if (!grid_low && !locked) begin
      if (lock_delay == 0) lock_request = 1'b1;
      else lock_delay--;
    end

    // the request of this cycle: planned, or drawn in phase 2 of a locked slot
    rd_req = '0;
    draw   = random_requests && locked && phase == PhaseWidth'(ReadPhase) && !open;
    if (draw) draw = $urandom_range(0, 2) == 0;
    if (plan_request.exists(c) || draw) begin
      int picked;
      picked = pick_row();
      if (picked >= 0 && !open) begin
        rd_req.valid = 1'b1;
        rd_req.row = LbRowAddrWidth'(picked);
        open = 1'b1;
        responding = !read_low;
        request_cycle = c;
        request_row = rd_req.row;
        got_quarters = '0;
        got_meta = 1'b0;
        copies++;
        if (grid_low) owed = 1'b1;
        if (read_low && !grid_low) begin
          open = 1'b0;
          readout_drops++;
          if (!readout_offsets.exists(0)) readout_offsets[0] = 0;
          readout_offsets[0]++;
        end
      end
    end
  end

  // A grid or readout recovery whose first reset cycle is offset cycles after a request in
  // phase 2 of a slot two slots ahead. With a negative offset the request comes in the reset.
  task automatic recovery_at(input bit grid, input int offset);
    int request_at;
    while (!(locked && phase == PhaseWidth'(ReadPhase - 1) && !open)) @(negedge clk);
    request_at = int'(cycle) + 1 + 2 * WordsPerFrame;
    plan_request[request_at] = 1'b1;
    for (int i = 0; i < RecoveryCycles; i++) begin
      if (grid) plan_grid_low[request_at+offset+i] = 1'b1;
      else plan_readout_low[request_at+offset+i] = 1'b1;
    end
    if (grid) grid_recoveries++;
    else readout_recoveries++;
    lock_delay = $urandom_range(0, 5);
    repeat (2 * WordsPerFrame + offset + RecoveryCycles + 60) @(negedge clk);
  endtask

  // one copy of one line low for one cycle, in the middle of a copy
  task automatic line_upset(input bit grid, input int copy, input int offset);
    int request_at;
    while (!(locked && phase == PhaseWidth'(ReadPhase - 1) && !open)) @(negedge clk);
    request_at = int'(cycle) + 1;
    plan_request[request_at] = 1'b1;
    if (grid) plan_grid_copy[request_at+offset] = copy;
    else plan_readout_copy[request_at+offset] = copy;
    line_upsets++;
    repeat (20) @(negedge clk);
  endtask

  initial begin
    int unsigned complete_before;
    repeat (4) @(negedge clk);
    hard_next = '1;
    repeat ((LbRows + 4) * WordsPerFrame) @(negedge clk);

    // a grid recovery starting from four cycles before the request to five cycles after it:
    // the copy is cut unless its last response, four cycles after the request, came first
    for (int offset = -3; offset <= 5; offset++) recovery_at(1'b1, offset);
    check(cuts == 8, $sformatf("%0d cuts for offsets -3 to 4", cuts));
    check(cut_offsets.num() == 8, $sformatf("cuts at %0d distinct cycles", cut_offsets.num()));
    foreach (cut_offsets[o]) begin
      check(o >= 1 && o <= 8, $sformatf("cut %0d cycles after the request", o));
    end

    // a readout recovery at the same offsets never gives a cut
    for (int offset = -3; offset <= 5; offset++) recovery_at(1'b0, offset);
    check(cuts == 8, "cut after a readout recovery");

    // one copy of a grid or readout line low for a cycle changes nothing
    complete_before = copies_complete;
    for (int copy = 0; copy < 3; copy++) begin
      for (int offset = 0; offset <= 4; offset++) begin
        line_upset(1'b1, copy, offset);
        line_upset(1'b0, copy, offset);
      end
    end
    check(copies_complete == complete_before + 30, $sformatf(
          "%0d of 30 copies complete under single line upsets", copies_complete - complete_before));

    // random requests and recoveries, back to back at times
    random_requests = 1'b1;
    for (int step = 0; step < RandomCycles / 16; step++) begin
      int kind;
      kind = $urandom_range(0, 19);
      if (kind == 0 || kind == 1) begin
        int first;
        first = int'(cycle) + 2;
        for (int i = 0; i < RecoveryCycles; i++) begin
          if (kind == 0) plan_grid_low[first+i] = 1'b1;
          else plan_readout_low[first+i] = 1'b1;
        end
        if (kind == 0) grid_recoveries++;
        else readout_recoveries++;
        // a recovery of the other kind right after it, as the watchdog may queue them
        if ($urandom_range(0, 3) == 0) begin
          for (int i = 0; i < RecoveryCycles; i++) begin
            if (kind == 0) plan_readout_low[first+RecoveryCycles+i] = 1'b1;
            else plan_grid_low[first+RecoveryCycles+i] = 1'b1;
          end
          if (kind == 0) readout_recoveries++;
          else grid_recoveries++;
        end
        lock_delay = $urandom_range(0, 7);
      end else if (kind == 2) begin
        plan_grid_copy[int'(cycle)+2] = $urandom_range(0, 2);
        line_upsets++;
      end
      repeat (16) @(negedge clk);
    end
    random_requests = 1'b0;
    repeat (20) @(negedge clk);

    // a hard reset in the middle of a copy clears everything
    while (!(locked && phase == PhaseWidth'(ReadPhase - 1) && !open)) @(negedge clk);
    plan_request[int'(cycle)+1] = 1'b1;
    repeat (2) @(negedge clk);
    hard_next = '0;
    repeat (3) @(negedge clk);
    hard_next = '1;
    repeat (30 * WordsPerFrame) @(negedge clk);
    recovery_at(1'b1, 1);

    foreach (cut_offsets[o]) $display("cuts %0d cycles after the request: %0d", o, cut_offsets[o]);
    foreach (readout_offsets[o]) begin
      $display("readout drops %0d cycles after the request: %0d", o, readout_offsets[o]);
    end
    $display("copies %0d, complete %0d, cut %0d, dropped by the readout %0d", copies,
             copies_complete, cuts, readout_drops);
    $display("grid recoveries %0d, readout recoveries %0d, single line upsets %0d",
             grid_recoveries, readout_recoveries, line_upsets);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0 && copies_complete > 400 && cuts > 20 && readout_drops > 20 &&
        grid_recoveries > 50 && readout_recoveries > 50 &&
        line_upsets > 50) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
