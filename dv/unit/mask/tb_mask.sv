`timescale 1ns / 1ps

module tb_mask;
  import bz_pkg::*;

  localparam int unsigned MaxSlots = 4096;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ActMax = (1 << ActWidth) - 1;
  localparam int unsigned MaxLive = 4;
  localparam int unsigned MaxSum = MaxLive * ActMax;

  typedef logic [LanesPerWord-1:0][ActWidth-1:0] word_t;

  // dut ports
  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  logic [NumChannels-1:0] dead_mask = '0;
  logic [PhaseWidth-1:0] quarter = '0;
  word_t act_in = '0;
  word_t act_out;
  logic [NumChannels-1:0] dead_mask_copy;
  logic hold_error;
  logic out_error;
  logic mismatch;

  always #5 clk = ~clk;

  bz_capture_mask dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .dead_mask_i (dead_mask),
      .quarter_i   (quarter),
      .act_i       (act_in),
      .act_o       (act_out),
      .dead_mask_o (dead_mask_copy),
      .hold_error_o(hold_error),
      .out_error_o (out_error),
      .mismatch_o  (mismatch)
  );

  // slots as sent, one grid and one mask each
  int unsigned grids[MaxSlots][NumChannels];
  logic [NumChannels-1:0] masks[MaxSlots];
  int unsigned slots = 0;
  longint word_count = 0;

  int unsigned errors = 0;
  int unsigned checks = 0;

  // coverage
  bit covered[MaxLive+1][MaxSum+1];
  int unsigned n_unmasked = 0;
  int unsigned n_masked = 0;
  int unsigned n_corner[4];
  int unsigned n_edge[4];
  int unsigned n_row[GridSize];
  int unsigned n_lower_next = 0;
  int unsigned n_upper_previous = 0;
  int unsigned n_tmr_upset = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR word %0d: %s", word_count, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  // rounded mean of the live neighbours by true division
  function automatic int unsigned expected_of(input int unsigned s, input int unsigned c,
                                              input bit count);
    int row;
    int column;
    int sum;
    int live;
    int row_step[4];
    int column_step[4];
    if (!masks[s][c]) return grids[s][c];
    row_step = '{-1, 1, 0, 0};
    column_step = '{0, 0, -1, 1};
    row = c / GridSize;
    column = c % GridSize;
    sum = 0;
    live = 0;
    for (int k = 0; k < 4; k++) begin
      int r;
      int x;
      r = row + row_step[k];
      x = column + column_step[k];
      if (r >= 0 && r < GridSize && x >= 0 && x < GridSize && !masks[s][r*GridSize+x]) begin
        sum += grids[s][r*GridSize+x];
        live++;
        if (count && k == 1 && row % 2 == 1) n_lower_next++;
        if (count && k == 0 && row % 2 == 0 && row > 0) n_upper_previous++;
      end
    end
    if (count) begin
      covered[live][sum] = 1'b1;
      n_row[row]++;
      if (row == 0) n_edge[0]++;
      if (row == GridSize - 1) n_edge[1]++;
      if (column == 0) n_edge[2]++;
      if (column == GridSize - 1) n_edge[3]++;
      if ((row == 0 || row == GridSize - 1) && (column == 0 || column == GridSize - 1)) begin
        n_corner[(row/(GridSize-1))*2+column/(GridSize-1)]++;
      end
    end
    return (live == 0) ? 0 : (2 * sum + live) / (2 * live);
  endfunction

  // one clock: check the word sent two cycles ago, then send the next one
  task automatic step();
    @(posedge clk);
    #1;
    check(!hold_error && !out_error, "parity error without an upset");
    check(!mismatch, "copy mismatch without an upset");
    if (word_count >= 2 && (word_count - 2) / 4 < slots) begin
      int unsigned s;
      int unsigned q;
      s = int'((word_count - 2) / 4);
      q = int'((word_count - 2) % 4);
      for (int j = 0; j < LanesPerWord; j++) begin
        int unsigned c;
        int unsigned expected;
        c = q * LanesPerWord + j;
        expected = expected_of(s, c, 1'b1);
        check(act_out[j] == ActWidth'(expected), $sformatf(
              "slot %0d channel %0d: %0d, expected %0d, masked %0d",
              s,
              c,
              act_out[j],
              expected,
              masks[s][c]
              ));
        if (masks[s][c]) n_masked++;
        else n_unmasked++;
      end
    end

    // the stream never runs dry, so every word sent belongs to a recorded slot
    if (word_count / 4 >= slots) add_random(random_mask($urandom_range(99)));
    begin
      int unsigned s;
      int unsigned q;
      s = int'(word_count / 4);
      q = int'(word_count % 4);
      for (int j = 0; j < LanesPerWord; j++) act_in[j] = ActWidth'(grids[s][q*LanesPerWord+j]);
      quarter   = PhaseWidth'(q);
      dead_mask = masks[s];
    end
    word_count++;
  endtask

  // until every slot queued so far has left
  task automatic drain();
    longint last;
    last = 4 * longint'(slots) + 2;
    while (word_count < last) step();
  endtask

  function automatic void random_grid(input int unsigned s);
    for (int c = 0; c < NumChannels; c++) begin
      case ($urandom_range(
          3
      ))
        0: grids[s][c] = 0;
        1: grids[s][c] = ActMax;
        default: grids[s][c] = $urandom_range(ActMax);
      endcase
    end
  endfunction

  // a slot queued for sending
  function automatic void add_slot(input logic [NumChannels-1:0] mask);
    masks[slots] = mask;
    slots++;
  endfunction

  // Targets whose crosses of neighbours do not overlap, so that each target's sum is set
  // by its own neighbours alone.
  function automatic bit is_target(input int row, input int column);
    return row >= 1 && row < GridSize - 1 && column >= 1 && column < GridSize - 1
        && (row + 2 * column) % 5 == 0;
  endfunction

  // one target per pending sum, n live neighbours holding the sum in random parts
  task automatic add_sums(input int unsigned live, input int unsigned last);
    int unsigned next;
    next = 0;
    while (next <= last) begin
      logic [NumChannels-1:0] mask;
      int unsigned s;
      s = slots;
      random_grid(s);
      mask = '0;
      for (int row = 0; row < GridSize; row++) begin
        for (int column = 0; column < GridSize; column++) begin
          int row_step[4];
          int column_step[4];
          int order[4];
          int unsigned remaining;
          if (!is_target(row, column) || next > last) continue;
          row_step = '{-1, 1, 0, 0};
          column_step = '{0, 0, -1, 1};
          order = '{0, 1, 2, 3};
          order.shuffle();
          mask[row*GridSize+column] = 1'b1;
          remaining = next;
          for (int k = 0; k < 4; k++) begin
            int unsigned other;
            other = (row + row_step[order[k]]) * GridSize + column + column_step[order[k]];
            if (k < int'(live)) begin
              int unsigned low;
              int unsigned high;
              low = (remaining > ActMax * (live - 1 - k)) ? remaining - ActMax * (live - 1 - k) : 0;
              high = (remaining < ActMax) ? remaining : ActMax;
              grids[s][other] = $urandom_range(high, low);
              remaining -= grids[s][other];
            end else begin
              mask[other] = 1'b1;
            end
          end
          next++;
        end
      end
      add_slot(mask);
    end
  endtask

  function automatic void add_random(input logic [NumChannels-1:0] mask);
    random_grid(slots);
    add_slot(mask);
  endfunction

  function automatic logic [NumChannels-1:0] random_mask(input int unsigned percent);
    logic [NumChannels-1:0] mask;
    for (int c = 0; c < NumChannels; c++) mask[c] = $urandom_range(99) < percent;
    return mask;
  endfunction

  initial begin
    int unsigned sent;

    for (int n = 0; n <= MaxLive; n++) for (int s = 0; s <= MaxSum; s++) covered[n][s] = 1'b0;
    for (int k = 0; k < 4; k++) begin
      n_corner[k] = 0;
      n_edge[k]   = 0;
    end
    for (int r = 0; r < GridSize; r++) n_row[r] = 0;

    // every sum for every count of live neighbours
    add_sums(0, 0);
    for (int n = 1; n <= MaxLive; n++) add_sums(n, n * ActMax);

    // each channel alone, corners, edges, whole rows and columns, adjacent pairs
    for (int c = 0; c < NumChannels; c++) add_random(NumChannels'(1) << c);
    add_random(mask_corners());
    add_random({GridSize{8'h81}});
    add_random(64'hFF | (64'hFF << 56));
    for (int r = 0; r < GridSize; r++) add_random(64'hFF << (r * GridSize));
    for (int x = 0; x < GridSize; x++) add_random({GridSize{8'(1 << x)}});
    for (int c = 0; c < NumChannels - GridSize; c++) begin
      add_random((NumChannels'(1) << c) | (NumChannels'(1) << (c + GridSize)));
      if (c % GridSize != GridSize - 1) add_random(NumChannels'(3) << c);
    end
    add_random('0);
    add_random('1);

    // random masks of every density
    for (int i = 0; i < 200; i++) add_random(random_mask(i % 100));
    sent = slots;

    // reset, then every slot back to back, the mask changing with each slot
    repeat (3) @(posedge clk);
    rst_n = '1;
    drain();

    // one copy of each triplicated register, outvoted under traffic
    for (int i = 0; i < 24; i++) begin
      int unsigned first;
      first = slots;
      add_random(random_mask(30));
      add_random(random_mask(30));
      while (word_count / 4 < first + 1) step();
      repeat ($urandom_range(4)) step();
      begin
        int unsigned b;
        int unsigned q;
        b = $urandom_range(NumChannels - 1);
        q = $urandom_range(PhaseWidth - 1);
        case (i % 6)
          0: dut.u_dead_mask.g_copy[0].value_q[b] = !dut.u_dead_mask.g_copy[0].value_q[b];
          1: dut.u_dead_mask.g_copy[1].value_q[b] = !dut.u_dead_mask.g_copy[1].value_q[b];
          2: dut.u_dead_mask.g_copy[2].value_q[b] = !dut.u_dead_mask.g_copy[2].value_q[b];
          3: dut.u_hold_quarter.g_copy[0].value_q[q] = !dut.u_hold_quarter.g_copy[0].value_q[q];
          4: dut.u_hold_quarter.g_copy[1].value_q[q] = !dut.u_hold_quarter.g_copy[1].value_q[q];
          default: begin
            dut.u_hold_quarter.g_copy[2].value_q[q] = !dut.u_hold_quarter.g_copy[2].value_q[q];
          end
        endcase
      end
      #1;
      check(mismatch, "copy mismatch reported");
      n_tmr_upset++;
      drain();
    end

    $display("slots %0d (%0d before the upsets), checks %0d, masked %0d, unmasked %0d", slots,
             sent, checks, n_masked, n_unmasked);
    $display("corners %0d %0d %0d %0d, edges %0d %0d %0d %0d", n_corner[0], n_corner[1],
             n_corner[2], n_corner[3], n_edge[0], n_edge[1], n_edge[2], n_edge[3]);
    $display("lower neighbour in the next word %0d, upper in the previous %0d", n_lower_next,
             n_upper_previous);

    // every sum for every count, and every position class
    for (int n = 0; n <= MaxLive; n++) begin
      int unsigned missing;
      missing = 0;
      for (int s = 0; s <= int'(n * ActMax); s++) if (!covered[n][s]) missing++;
      check(missing == 0, $sformatf("%0d sums with %0d live neighbours never checked", missing, n));
    end
    for (int k = 0; k < 4; k++) begin
      check(n_corner[k] > 0, $sformatf("corner %0d masked", k));
      check(n_edge[k] > 0, $sformatf("edge %0d masked", k));
    end
    for (int r = 0; r < GridSize; r++) check(n_row[r] > 0, $sformatf("row %0d masked", r));
    check(n_lower_next > 0 && n_upper_previous > 0, "neighbours across words");
    check(n_tmr_upset == 24, "copy upsets");

    if (errors > 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

  function automatic logic [NumChannels-1:0] mask_corners();
    logic [NumChannels-1:0] mask;
    mask = '0;
    mask[0] = 1'b1;
    mask[GridSize-1] = 1'b1;
    mask[NumChannels-GridSize] = 1'b1;
    mask[NumChannels-1] = 1'b1;
    return mask;
  endfunction

endmodule
