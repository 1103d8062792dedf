`timescale 1ns / 1ps

module tb_dec_tconv;
  import bz_pkg::*;

  localparam int unsigned History = 64;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned NumWeights = NumFilters * Taps;
  localparam int unsigned NumWords = NumWeights + 1;
  localparam int unsigned BiasIndex = NumWeights;
  localparam int unsigned Steps = 4;
  localparam int unsigned NumShifts = 1 << ShiftWidth;
  localparam longint ActMax = (1 << ActWidth) - 1;
  localparam longint FullScale = 1000000;

  typedef logic [DecRowOutputs-1:0][DecHiddenWidth-1:0] row_t;
  typedef bit [NumWords-1:0] word_set_t;

  typedef enum int unsigned {
    ValuesMixed,
    ValuesFull,
    ValuesZero
  } values_e;

  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  bz_dec_hidden_t hidden;
  logic hidden_suspect;
  logic [ShiftWidth-1:0] shift;
  logic [FilterCountWidth-1:0] dec_filters;
  bz_param_wr_t param_wr;
  bz_param_hit_t param_hit;
  bz_dec_grid_t grid;
  logic grid_suspect;
  bz_events_t events;

  always #5 clk = ~clk;

  bz_dec_tconv dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .hidden_i        (hidden),
      .hidden_suspect_i(hidden_suspect),
      .shift_i         (shift),
      .dec_filters_i   (dec_filters),
      .param_wr_i      (param_wr),
      .param_hit_o     (param_hit),
      .grid_o          (grid),
      .grid_suspect_o  (grid_suspect),
      .events_o        (events)
  );

  longint cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  // working copy model, weight 9f + 3u + v, then the bias
  int weight[NumWeights];
  int bias = 0;
  word_set_t bad = '0;
  int unsigned reported[NumWords];
  longint last_param_change = -100;
  longint last_shift_change = -100;
  int unsigned drive_filters = NumFilters;
  bz_param_wr_t write_queue[$];
  bz_param_wr_t write_taking;

  // stream of h' rows
  int slot_row = -1;
  longint slot_first = -100;
  values_e values_mode = ValuesMixed;
  logic [ShiftWidth-1:0] drive_shift = DecConvShiftReset;
  int unsigned start_percent = 0;
  int unsigned suspect_rate = 0;

  // full-scale shifts: none, at the clamp, just below it, and past the sum
  int unsigned full_scale_shifts[5] = '{0, 12, 13, 20, 21};
  int unsigned shape_filters[3] = '{1, 4, 8};

  // history per cycle
  row_t h_values[History];
  bit h_valid[History];
  int h_row[History];
  longint h_first[History];
  bit h_suspect[History];
  word_set_t h_bad[History];

  // effects of register upsets, by cycle
  bit must_flag[longint];
  bit may_flag[longint];
  bit value_skip[longint];
  bit event_due[longint];
  bit mismatch_due[longint];
  bit carry_origin[longint];

  int unsigned n_value = 0;
  int unsigned n_empty = 0;
  int unsigned n_negative = 0;
  int unsigned n_saturated = 0;
  int unsigned n_rounded = 0;
  int unsigned n_full_positive = 0;
  int unsigned n_full_negative = 0;
  int unsigned n_grid_row[GridSize];
  int unsigned n_shift[NumShifts];
  int unsigned n_suspect_own = 0;
  int unsigned n_suspect_next = 0;
  int unsigned n_suspect_parity = 0;
  int unsigned n_clean = 0;
  int unsigned n_upset_flag = 0;
  int unsigned n_upset_kind[4];
  int unsigned n_carry_origin_clean = 0;
  int unsigned n_tmr_upset = 0;
  int unsigned n_gap = 0;
  int unsigned n_back_to_back = 0;
  int unsigned n_shape_pixels = 0;
  int unsigned n_unused_upsets = 0;
  int unsigned n_shape_reports = 0;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  function automatic int hi(input longint t);
    return int'(t % History);
  endfunction

  function automatic int own_width(input int unsigned addr);
    return int'(map_width(DecoderMap, ParamAddrWidth'(addr)));
  endfunction

  function automatic int signed_of(input int unsigned value, input int unsigned width);
    return (value >= (1 << (width - 1))) ? int'(value) - (1 << width) : int'(value);
  endfunction

  function automatic bit any_weight(input word_set_t words);
    return |words[NumWeights-1:0];
  endfunction

  // words that the shape reads: TW of filters f < D and TB
  function automatic word_set_t read_words();
    word_set_t words;
    words = '0;
    for (int w = 0; w < NumWeights; w++) words[w] = w / Taps < drive_filters;
    words[BiasIndex] = 1'b1;
    return words;
  endfunction

  function automatic word_set_t bad_read();
    return bad & read_words();
  endfunction

  // the spec's sum for grid row r and column c of the slot whose row 0 came in cycle first
  function automatic longint tconv_sum(input longint first, input int r, input int c);
    longint y;
    row_t   values;
    y = bias;
    for (int i = 0; i < Steps; i++) begin
      values = h_values[hi(first+i)];
      for (int u = 0; u < KernelSize; u++) begin
        if (2 * i - 1 + u != r) continue;
        for (int j = 0; j < ConvOutSize; j++) begin
          for (int v = 0; v < KernelSize; v++) begin
            if (2 * j - 1 + v != c) continue;
            for (int f = 0; f < drive_filters; f++) begin
              y += longint'(weight[f*Taps+u*KernelSize+v]) * longint'(values[f*ConvOutSize+j]);
            end
          end
        end
      end
    end
    return y;
  endfunction

  function automatic longint requantize(input longint sum, input int unsigned k);
    longint y;
    y = sum;
    if (y >= FullScale) n_full_positive++;
    if (y <= -FullScale) n_full_negative++;
    if (y < 0) begin
      n_negative++;
      return 0;
    end
    if (k > 0 && ((y >>> (k - 1)) & 1) == 1 && (y >>> k) < ActMax) n_rounded++;
    if (k > 0) y = (y + (longint'(1) <<< (k - 1))) >>> k;
    if (y > ActMax) begin
      n_saturated++;
      return ActMax;
    end
    return y;
  endfunction

  // whether a bad word was in the working copy at any time from cycle first to now
  function automatic bit bad_since(input longint first);
    for (longint t = first; t <= cycle; t++) if (h_bad[hi(t)] != '0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit bad_stable_since(input longint first);
    for (longint t = first; t <= cycle; t++) if (h_bad[hi(t)] != bad_read()) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_values(input longint first, input int i);
    for (int k = 0; k < DecRowsPerStep; k++) begin
      int r;
      bit complete;
      r = 2 * i - 1 + k;
      complete = (k == 1) || (k == 0 && i > 0) || (k == 2 && i == Steps - 1);
      for (int c = 0; c < GridSize; c++) begin
        longint expected;
        expected = complete ? requantize(tconv_sum(first, r, c), shift) : 0;
        check(grid.rows[k][c] == ActWidth'(expected), $sformatf(
              "step %0d grid row %0d column %0d: %0d, expected %0d, shift %0d",
              i,
              r,
              c,
              grid.rows[k][c],
              expected,
              shift
              ));
        if (complete) begin
          n_value++;
          if (drive_filters < NumFilters) n_shape_pixels++;
          n_grid_row[r]++;
          n_shift[shift]++;
        end else begin
          n_empty++;
        end
      end
    end
  endtask

  task automatic check_suspect(input longint first, input int i);
    longint t;
    longint p;
    bit own;
    bit previous;
    t = cycle;
    p = first + i;
    own = h_suspect[hi(p)];
    previous = i > 0 && h_suspect[hi(p-1)];

    if (must_flag.exists(t)) begin
      check(grid_suspect, "step not flagged after a register upset");
      n_upset_flag++;
    end else if (may_flag.exists(t)) begin
      // a register that failed parity but fed no completed row, either verdict is allowed
    end else if (!bad_since(first - 3)) begin
      check(grid_suspect == (own || previous), $sformatf(
            "step %0d suspect %0d, expected %0d", i, grid_suspect, own || previous));
      if (own) n_suspect_own++;
      else if (previous) n_suspect_next++;
      else n_clean++;
      if (carry_origin.exists(t)) n_carry_origin_clean++;
    end else if (bad_stable_since(first - 3)) begin
      bit required;
      bit middle_weight;
      middle_weight = 1'b0;
      for (int f = 0; f < NumFilters; f++) begin
        for (int v = 0; v < KernelSize; v++) middle_weight |= bad_read() [f*Taps+KernelSize+v];
      end
      // a bad weight of tap row 0 or 2 feeds no completed row of step 0
      required = own || previous || bad[BiasIndex] || middle_weight ||
          (i > 0 && any_weight(bad_read()));
      if (required) begin
        check(grid_suspect, $sformatf("step %0d not flagged with a bad word", i));
        n_suspect_parity++;
      end
    end
  endtask

  task automatic check_outputs();
    longint t;
    longint p;
    bit expected_valid;
    bit expected_parity;
    t = cycle;
    p = t - 3;
    expected_valid = p > 0 && h_valid[hi(p)];
    check(grid.valid == expected_valid, $sformatf(
          "grid valid %0d, expected %0d", grid.valid, expected_valid));

    if (expected_valid && grid.valid) begin
      int i;
      longint first;
      i = h_row[hi(p)];
      first = h_first[hi(p)];
      check(grid.step == PhaseWidth'(i), $sformatf("grid step %0d, expected %0d", grid.step, i));
      if (!value_skip.exists(
              t
          ) && last_param_change < first - 2 && last_shift_change < first - 2) begin
        check_values(first, i);
      end
      check_suspect(first, i);
    end

    // parity events: weights in the products cycle, the bias in the sums cycle
    expected_parity = event_due.exists(t) || (h_valid[hi(t)] && any_weight(h_bad[hi(t-1)])) ||
        (h_valid[hi(t-1)] && h_bad[hi(t-1)][BiasIndex]);
    check(events.parity_hit == expected_parity, $sformatf(
          "parity event %0d, expected %0d", events.parity_hit, expected_parity));
    check(events.tmr_mismatch == mismatch_due.exists(t), "tmr mismatch event");
    begin
      bz_events_t others;
      others = events;
      others.parity_hit = 1'b0;
      others.tmr_mismatch = 1'b0;
      check(others == '0, "only parity and tmr events");
    end

    // parity report of the cycle before
    if (h_valid[hi(t-1)] && any_weight(h_bad[hi(t-2)])) begin
      int unsigned a;
      a = int'(param_hit.addr) - DecConvWeightBase;
      check(param_hit.valid && a < NumWeights && h_bad[hi(t-2)][a], $sformatf(
            "weight report %0d/%0d", param_hit.valid, param_hit.addr));
      if (a < NumWeights) reported[a]++;
    end else if (h_valid[hi(t-2)] && h_bad[hi(t-2)][BiasIndex]) begin
      check(param_hit.valid && param_hit.addr == ParamAddrWidth'(DecConvBiasAddr), $sformatf(
            "bias report %0d/%0d", param_hit.valid, param_hit.addr));
      reported[BiasIndex]++;
    end else begin
      check(!param_hit.valid, $sformatf("parity report %0d without a bad word", param_hit.addr));
    end
  endtask

  function automatic logic [DecHiddenWidth-1:0] draw_value();
    case (values_mode)
      ValuesFull: return '1;
      ValuesZero: return '0;
      default: begin
        case ($urandom_range(
            4
        ))
          0: return '0;
          1: return '1;
          default: return DecHiddenWidth'($urandom);
        endcase
      end
    endcase
  endfunction

  task automatic apply_write(input bz_param_wr_t write);
    int unsigned addr;
    int unsigned value;
    addr = int'(write.addr);
    if (addr < DecConvWeightBase || addr > DecConvBiasAddr) return;
    value = int'(write.data) & ((1 << own_width(addr)) - 1);
    if (addr == DecConvBiasAddr) bias = signed_of(value, BiasWidth);
    else weight[addr-DecConvWeightBase] = signed_of(value, WeightWidth);
    bad[addr-DecConvWeightBase] = write.parity != map_parity(DecoderMap, write.addr, write.data);
    last_param_change = cycle;
  endtask

  // a new row of h' when a slot runs or starts, just after the rising edge
  task automatic drive_cycle();
    int k;
    write_taking = '0;
    if (write_queue.size() > 0) write_taking = write_queue.pop_front();
    param_wr = write_taking;
    if (shift != drive_shift) last_shift_change = cycle;
    shift = drive_shift;
    if (dec_filters != FilterCountWidth'(drive_filters - 1)) last_shift_change = cycle;
    dec_filters = FilterCountWidth'(drive_filters - 1);

    if (slot_row >= 0 && slot_row < Steps - 1) begin
      slot_row++;
    end else if ($urandom_range(99) < start_percent) begin
      if (slot_row == Steps - 1) n_back_to_back++;
      else if (slot_first > 0) n_gap++;
      slot_row   = 0;
      slot_first = cycle;
    end else begin
      slot_row = -1;
    end
    hidden.valid = slot_row >= 0;
    hidden.row   = (slot_row >= 0) ? PhaseWidth'(slot_row) : PhaseWidth'($urandom);
    // the dense layer gives 0 for the filters past the shape
    for (int n = 0; n < DecRowOutputs; n++) begin
      hidden.values[n] = (n / ConvOutSize < drive_filters) ? draw_value() : '0;
    end
    if (slot_row >= 0) begin
      hidden_suspect = suspect_rate > 0 && $urandom_range(suspect_rate - 1) == 0;
    end else begin
      hidden_suspect = 1'($urandom);
    end

    k = hi(cycle);
    h_values[k] = hidden.values;
    h_valid[k] = hidden.valid;
    h_row[k] = slot_row;
    h_first[k] = slot_first;
    h_suspect[k] = hidden.valid && hidden_suspect;
    h_bad[k] = bad_read();
  endtask

  always @(posedge clk) begin
    cycle++;
    if (write_taking.valid) apply_write(write_taking);
    #1;
    drive_cycle();
  end

  always @(negedge clk) begin
    if (rst_n == '1) check_outputs();
  end

  task automatic run(input int unsigned cycles, input int unsigned start = 100,
                     input int unsigned suspect = 0);
    start_percent = start;
    suspect_rate  = suspect;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic queue_write(input int unsigned addr, input int value, input bit good = 1);
    bz_param_wr_t write;
    int unsigned  width;
    int unsigned  data;
    width = own_width(addr);
    data = (width > 0) ? (int'(value) & ((1 << width) - 1)) | ($urandom << width) : $urandom;
    write.valid = 1'b1;
    write.addr = ParamAddrWidth'(addr);
    write.data = ParamDataWidth'(data);
    write.parity = map_parity(DecoderMap, write.addr, write.data) ^ !good;
    write_queue.push_back(write);
  endtask

  // finish the slot in flight and wait for the writes
  task automatic settle();
    while (write_queue.size() > 0 || write_taking.valid || slot_row >= 0) run(1, 0);
    run(6, 0);
  endtask

  task automatic set_shift(input int unsigned k);
    while (slot_row >= 0) run(1, 0);
    drive_shift = ShiftWidth'(k);
    run(3, 0);
  endtask

  task automatic set_filters(input int unsigned count);
    while (slot_row >= 0) run(1, 0);
    run(4, 0);
    drive_filters = count;
    run(3, 0);
  endtask

  // words of the other decoder banks, which must leave these alone
  task automatic queue_foreign(input int unsigned count);
    repeat (count) begin
      int unsigned addr;
      case ($urandom_range(
          2
      ))
        0: addr = $urandom_range(DecConvWeightBase - 1);
        1: addr = $urandom_range(DecParamWords - 1, DecRthrBase);
        default: addr = $urandom_range((1 << ParamAddrWidth) - 1, DecParamWords);
      endcase
      queue_write(addr, $urandom, 1'($urandom));
    end
  endtask

  task automatic load_random(input int unsigned weight_range, input int bias_low,
                             input int bias_high);
    for (int w = 0; w < NumWeights; w++) begin
      queue_write(DecConvWeightBase + w, int'($urandom_range(2 * weight_range
                  )) - int'(weight_range));
      if (w % 24 == 0) queue_foreign(1);
    end
    queue_write(DecConvBiasAddr, bias_low + int'($urandom_range(bias_high - bias_low)));
    queue_foreign(3);
  endtask

  task automatic load_constant(input int value, input int bias_value);
    for (int w = 0; w < NumWeights; w++) queue_write(DecConvWeightBase + w, value);
    queue_write(DecConvBiasAddr, bias_value);
  endtask

  // one parity-protected register of the datapath flipped after an edge, with the steps
  // it must flag, the steps it may flag and the parity event it raises
  task automatic upset_register(input int unsigned kind, input bit high_bit = 1'b0);
    longint now;
    longint p;
    int unsigned b;
    int i;
    int unsigned upset_filter;
    int unsigned upset_choice;
    upset_choice = $urandom_range(3);
    @(posedge clk);
    #2;
    now = cycle;
    case (kind)
      0: begin
        // products of step p, one tap of a kept column
        int unsigned tap;
        int unsigned u;
        tap = $urandom_range(Taps - 1);
        b   = tap * (ActWidth + WeightWidth) + $urandom_range(ActWidth + WeightWidth - 1);
        if (high_bit) b = tap * (ActWidth + WeightWidth) + $urandom_range(8, 14);
        u = tap / KernelSize;
        upset_filter = 7;
        case (upset_choice)
          0: upset_filter = 0;
          1: upset_filter = 3;
          2: upset_filter = 5;
          default: ;
        endcase
        case (upset_choice)
          0:
          dut.g_filter[0].u_filter.g_products[1].u_products_reg.data_q[b] =
              !dut.g_filter[0].u_filter.g_products[1].u_products_reg.data_q[b];
          1:
          dut.g_filter[3].u_filter.g_products[2].u_products_reg.data_q[b] =
              !dut.g_filter[3].u_filter.g_products[2].u_products_reg.data_q[b];
          2:
          dut.g_filter[5].u_filter.g_products[3].u_products_reg.data_q[b] =
              !dut.g_filter[5].u_filter.g_products[3].u_products_reg.data_q[b];
          default:
          dut.g_filter[7].u_filter.g_products[1].u_products_reg.data_q[b] =
              !dut.g_filter[7].u_filter.g_products[1].u_products_reg.data_q[b];
        endcase
        p = now - 1;
        if (upset_filter >= drive_filters) n_unused_upsets++;
        if (h_valid[hi(p)] && upset_filter < drive_filters) begin
          i = h_row[hi(p)];
          event_due[now] = 1'b1;
          value_skip[p+3] = 1'b1;
          value_skip[p+4] = 1'b1;
          if (u == 1 || (u == 0 && i > 0) || (u == 2 && i == Steps - 1)) must_flag[p+3] = 1'b1;
          else may_flag[p+3] = 1'b1;
          if (i < Steps - 1) begin
            if (u == 2) must_flag[p+4] = 1'b1;
            else may_flag[p+4] = 1'b1;
          end
        end
      end
      1: begin
        // sums of step p, rows 2i-1 and 2i
        b = $urandom_range(2 * DecConvAccWidth - 1);
        case ($urandom_range(
            2
        ))
          0: dut.g_column[0].u_sums_reg.data_q[b] = !dut.g_column[0].u_sums_reg.data_q[b];
          1: dut.g_column[4].u_sums_reg.data_q[b] = !dut.g_column[4].u_sums_reg.data_q[b];
          default: dut.g_column[7].u_sums_reg.data_q[b] = !dut.g_column[7].u_sums_reg.data_q[b];
        endcase
        p = now - 2;
        if (h_valid[hi(p)]) begin
          i = h_row[hi(p)];
          event_due[now] = 1'b1;
          value_skip[p+3] = 1'b1;
          if (b >= DecConvAccWidth || i > 0) must_flag[p+3] = 1'b1;
          else may_flag[p+3] = 1'b1;
        end
      end
      2: begin
        // carried partial sum of row 2i+1, completed by the next step or at step 3
        b = $urandom_range(DecConvAccWidth - 1);
        case ($urandom_range(
            2
        ))
          0: dut.g_column[1].u_carry_reg.data_q[b] = !dut.g_column[1].u_carry_reg.data_q[b];
          1: dut.g_column[5].u_carry_reg.data_q[b] = !dut.g_column[5].u_carry_reg.data_q[b];
          default: dut.g_column[7].u_carry_reg.data_q[b] = !dut.g_column[7].u_carry_reg.data_q[b];
        endcase
        p = now - 2;
        if (h_valid[hi(p)] && h_row[hi(p)] == Steps - 1) begin
          event_due[now]  = 1'b1;
          value_skip[p+3] = 1'b1;
          must_flag[p+3]  = 1'b1;
        end
        if (h_valid[hi(p+1)] && h_row[hi(p+1)] != 0) begin
          event_due[now] = 1'b1;
          value_skip[p+4] = 1'b1;
          must_flag[p+4] = 1'b1;
          carry_origin[p+3] = 1'b1;
        end
      end
      default: begin
        // output register of step p, checked in this cycle
        b = $urandom_range(DecRowsPerStep * ActWidth - 1);
        case ($urandom_range(
            2
        ))
          0: dut.g_column[2].u_out_reg.data_q[b] = !dut.g_column[2].u_out_reg.data_q[b];
          1: dut.g_column[3].u_out_reg.data_q[b] = !dut.g_column[3].u_out_reg.data_q[b];
          default: dut.g_column[6].u_out_reg.data_q[b] = !dut.g_column[6].u_out_reg.data_q[b];
        endcase
        p = now - 3;
        if (h_valid[hi(p)]) begin
          int k;
          i = h_row[hi(p)];
          k = b / ActWidth;
          event_due[now] = 1'b1;
          value_skip[now] = 1'b1;
          if (k == 1 || (k == 0 && i > 0) || (k == 2 && i == Steps - 1)) must_flag[now] = 1'b1;
          else may_flag[now] = 1'b1;
        end
      end
    endcase
    n_upset_kind[kind]++;
  endtask

  // one copy of a triplicated register
  task automatic upset_tmr(input int unsigned which);
    int unsigned b;
    @(posedge clk);
    #2;
    b = $urandom_range(3);
    case (which)
      0: dut.u_side_products.g_copy[0].value_q[b] = !dut.u_side_products.g_copy[0].value_q[b];
      1: dut.u_side_sums.g_copy[1].value_q[3] = !dut.u_side_sums.g_copy[1].value_q[3];
      2: dut.u_side_out.g_copy[2].value_q[0] = !dut.u_side_out.g_copy[2].value_q[0];
      3: dut.u_carry_suspect.g_copy[1].value_q[0] = !dut.u_carry_suspect.g_copy[1].value_q[0];
      4: dut.u_param_hit.g_copy[0].value_q[12] = !dut.u_param_hit.g_copy[0].value_q[12];
      5:
      dut.g_column[0].u_shift.g_copy[2].value_q[1] = !dut.g_column[0].u_shift.g_copy[2].value_q[1];
      6:
      dut.g_column[6].u_shift.g_copy[0].value_q[4] = !dut.g_column[6].u_shift.g_copy[0].value_q[4];
      7: begin
        dut.g_filter[2].u_filter.u_weight_bank.u_select.g_copy[1].value_q[0] =
            !dut.g_filter[2].u_filter.u_weight_bank.u_select.g_copy[1].value_q[0];
      end
      8: begin
        dut.g_filter[0].u_filter.u_shape.g_copy[2].value_q[b%FilterCountWidth] =
            !dut.g_filter[0].u_filter.u_shape.g_copy[2].value_q[b%FilterCountWidth];
      end
      9: begin
        dut.g_filter[6].u_filter.u_shape.g_copy[0].value_q[b%FilterCountWidth] =
            !dut.g_filter[6].u_filter.u_shape.g_copy[0].value_q[b%FilterCountWidth];
      end
      default: begin
        dut.u_bias_bank.u_select.g_copy[2].value_q[1] =
            !dut.u_bias_bank.u_select.g_copy[2].value_q[1];
      end
    endcase
    mismatch_due[cycle] = 1'b1;
    n_tmr_upset++;
  endtask

  initial begin
    for (int a = 0; a < NumWords; a++) reported[a] = 0;
    for (int w = 0; w < NumWeights; w++) weight[w] = 0;
    for (int r = 0; r < GridSize; r++) n_grid_row[r] = 0;
    for (int k = 0; k < NumShifts; k++) n_shift[k] = 0;
    for (int k = 0; k < 4; k++) n_upset_kind[k] = 0;
    for (int t = 0; t < History; t++) begin
      h_valid[t] = 1'b0;
      h_row[t] = 0;
      h_first[t] = -100;
      h_suspect[t] = 1'b0;
      h_bad[t] = '0;
    end
    hidden = '0;
    hidden_suspect = 1'b0;
    shift = DecConvShiftReset;
    dec_filters = FilterCountWidth'(NumFilters - 1);
    param_wr = '0;
    write_taking = '0;

    run(4, 0);
    rst_n = '1;
    load_random(127, -32768, 32767);
    settle();

    // slots back to back and with gaps, some rows suspect
    run(160, 100, 5);
    run(160, 40, 5);
    settle();

    // every shift, with wide and narrow words
    for (int k = 0; k < NumShifts; k++) begin
      if (k % 8 == 0) begin
        if (k % 16 == 0) load_random(127, -32768, 32767);
        else load_random(12, -300, 300);
        settle();
      end
      set_shift(k);
      run(16, 70, 6);
    end

    // full-scale sums of both signs, over the clamp and below zero
    values_mode = ValuesFull;
    load_constant(127, 32767);
    settle();
    foreach (full_scale_shifts[k]) begin
      set_shift(full_scale_shifts[k]);
      run(12, 100);
    end
    load_constant(-128, -32768);
    settle();
    set_shift(0);
    run(12, 100);
    set_shift(21);
    run(12, 100);
    values_mode = ValuesMixed;
    load_random(127, -32768, 32767);
    settle();
    set_shift(9);
    values_mode = ValuesZero;
    run(12, 100);
    values_mode = ValuesMixed;

    // good words rewritten under traffic, which must flag nothing
    for (int n = 0; n < 40; n++) begin
      queue_write(DecConvWeightBase + $urandom_range(NumWords - 1), int'($urandom_range(255
                  )) - 128);
      if (n % 8 == 0) queue_foreign(2);
      run(3, 80, 4);
    end
    settle();

    // one bad word at a time, then a weight and the bias together
    begin
      int unsigned targets[6];
      targets = '{4, 29, 53, 69, 0, BiasIndex};
      foreach (targets[n]) begin
        int unsigned a;
        a = targets[n];
        reported[a] = 0;
        queue_write(DecConvWeightBase + a, $urandom_range(255), 1'b0);
        run(30, 60, 6);
        check(reported[a] > 0, $sformatf("bad word %0d never reported", DecConvWeightBase + a));
        queue_write(DecConvWeightBase + a, $urandom_range(255), 1'b1);
        settle();
      end
      reported[17] = 0;
      reported[BiasIndex] = 0;
      queue_write(DecConvWeightBase + 17, 5, 1'b0);
      queue_write(DecConvBiasAddr, 5, 1'b0);
      run(40, 50, 6);
      check(reported[17] > 0 && reported[BiasIndex] > 0, "weight and bias both reported");
      queue_write(DecConvWeightBase + 17, 5, 1'b1);
      queue_write(DecConvBiasAddr, 5, 1'b1);
      settle();
    end

    // datapath register upsets, back to back and with gaps
    for (int n = 0; n < 96; n++) begin
      fork
        run(9, (n % 2 == 0) ? 100 : 60);
        begin
          repeat ($urandom_range(5)) @(posedge clk);
          upset_register(n % 4);
        end
      join
    end
    settle();

    // one copy of each triplicated register, values and suspect checked throughout
    for (int n = 0; n < 44; n++) begin
      fork
        run(6, 80, 4);
        begin
          repeat ($urandom_range(4)) @(posedge clk);
          upset_tmr(n % 11);
        end
      join
    end
    settle();

    // Shapes: the weights of filters past the shape hold random values, half of them with
    // bad parity, and their product registers are upset. Neither changes a pixel or raises a
    // flag or report. A bad weight that the shape reads is reported.
    foreach (shape_filters[m]) begin
      int unsigned count;
      count = shape_filters[m];
      set_filters(count);
      // small words keep most pixels inside the range, where an upset would show
      for (int w = 0; w < NumWeights; w++) begin
        if (w / Taps < count) queue_write(DecConvWeightBase + w, int'($urandom_range(24)) - 12);
        else queue_write(DecConvWeightBase + w, $urandom, 1'($urandom));
      end
      queue_write(DecConvBiasAddr, int'($urandom_range(600)) - 300);
      settle();
      set_shift(6 + m);
      run(120, 100, 5);
      run(120, 40, 5);
      settle();
      for (int n = 0; n < 48; n++) begin
        fork
          run(9, (n % 2 == 0) ? 100 : 60);
          begin
            repeat ($urandom_range(5)) @(posedge clk);
            if (n % 3 == 2) upset_register(1 + $urandom_range(2));
            else upset_register(0, 1'b1);
          end
        join
      end
      settle();
      begin
        int unsigned a;
        a = Taps * $urandom_range(count - 1) + $urandom_range(Taps - 1);
        reported[a] = 0;
        queue_write(DecConvWeightBase + a, $urandom_range(255), 1'b0);
        run(30, 60, 6);
        check(reported[a] > 0, $sformatf(
              "D %0d: read weight %0d never reported", count, DecConvWeightBase + a));
        if (reported[a] > 0) n_shape_reports++;
        queue_write(DecConvWeightBase + a, $urandom_range(255), 1'b1);
        settle();
      end
    end
    set_filters(NumFilters);
    load_random(127, -32768, 32767);
    settle();
    run(40, 80, 4);
    settle();

    $display("checks %0d, pixels %0d, empty %0d, negative %0d, saturated %0d, rounded up %0d",
             checks, n_value, n_empty, n_negative, n_saturated, n_rounded);
    $display("full scale %0d and %0d, slots back to back %0d, after a gap %0d", n_full_positive,
             n_full_negative, n_back_to_back, n_gap);
    $display("suspect own row %0d, row before %0d, parity %0d, clean %0d, upset %0d",
             n_suspect_own, n_suspect_next, n_suspect_parity, n_clean, n_upset_flag);
    $display("upsets products %0d, sums %0d, carry %0d, output %0d, tmr %0d", n_upset_kind[0],
             n_upset_kind[1], n_upset_kind[2], n_upset_kind[3], n_tmr_upset);
    $display("shapes: pixels %0d, upsets of unused filters %0d, reports of read weights %0d",
             n_shape_pixels, n_unused_upsets, n_shape_reports);
    check(n_value > 0 && n_empty > 0 && n_negative > 0 && n_saturated > 0 && n_rounded > 0,
          "value corners checked");
    check(n_full_positive > 0 && n_full_negative > 0, "full-scale sums checked");
    for (int r = 0; r < GridSize; r++)
    check(n_grid_row[r] > 0, $sformatf("grid row %0d checked", r));
    for (int k = 0; k < NumShifts; k++) check(n_shift[k] > 0, $sformatf("shift %0d checked", k));
    check(n_back_to_back > 0 && n_gap > 0, "slot spacing covered");
    check(n_suspect_own > 0 && n_suspect_next > 0 && n_suspect_parity > 0 && n_clean > 0,
          "suspect cases checked");
    check(n_upset_flag > 40 && n_carry_origin_clean > 0, "register upsets flagged");
    check(n_tmr_upset >= 44, "tmr upsets checked");
    check(n_shape_pixels > 1000 && n_unused_upsets > 20 && n_shape_reports == 3,
          "shape cases checked");

    if (errors > 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
