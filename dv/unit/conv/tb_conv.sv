`timescale 1ns / 1ps

module tb_conv;
  import bz_pkg::*;

  localparam int unsigned History = 64;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned Taps = KernelSize * KernelSize;
  localparam int unsigned NumWeights = NumFilters * Taps;
  localparam int unsigned ConvWords = NumWeights + NumFilters;
  localparam int unsigned ActMax = (1 << ActWidth) - 1;

  typedef logic [LanesPerWord-1:0][ActWidth-1:0] word_t;

  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  word_t act;
  logic [PhaseWidth-1:0] act_quarter;
  logic act_valid;
  logic act_suspect;
  bz_cfg_t cfg;
  bz_param_wr_t param_wr;
  bz_param_hit_t param_hit;
  logic [ConvRowOutputs-1:0][ActWidth-1:0] out;
  logic [PhaseWidth-1:0] out_row;
  logic out_valid;
  logic out_suspect;
  bz_events_t events;

  always #5 clk = ~clk;

  bz_conv dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .act_i        (act),
      .act_quarter_i(act_quarter),
      .act_valid_i  (act_valid),
      .act_suspect_i(act_suspect),
      .cfg_i        (cfg),
      .param_wr_i   (param_wr),
      .param_hit_o  (param_hit),
      .out_o        (out),
      .out_row_o    (out_row),
      .out_valid_o  (out_valid),
      .out_suspect_o(out_suspect),
      .events_o     (events)
  );

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint start_cycle = -1;

  // model of the working copy, weight f*9 + 3u + v then the biases
  int weight[NumWeights];
  int bias[NumFilters];
  bit bad[ConvWords];
  longint last_bad[ConvWords];
  int unsigned reported[ConvWords];
  int unsigned param_gen = 0;
  int unsigned cfg_gen = 0;
  bz_param_wr_t write_queue[$];
  bz_param_wr_t write_taking;

  // history per cycle
  word_t h_act[History];
  bit h_suspect[History];
  int unsigned h_param_gen[History];
  int unsigned h_cfg_gen[History];
  bit h_any_bad[History];
  bit h_upset[History];
  bit h_mismatch[History];
  bit h_row_upset[History];

  logic [ShiftWidth-1:0] drive_shift = ConvShiftReset;
  bz_shape_t drive_shape = ShapeReset;

  int unsigned n_value = 0;
  int unsigned n_negative = 0;
  int unsigned n_saturated = 0;
  int unsigned n_rounded = 0;
  int unsigned n_shift[32];
  int unsigned n_suspect_input = 0;
  int unsigned n_suspect_line = 0;
  int unsigned n_suspect_parity = 0;
  int unsigned n_clean = 0;
  int unsigned n_upset = 0;
  int unsigned n_tmr_upset = 0;
  int unsigned n_shape_values[2][NumFilters];
  int unsigned n_shape_live[2][NumFilters];
  int unsigned n_forced = 0;
  int unsigned n_step0 = 0;
  int unsigned n_unread_quiet = 0;
  int unsigned n_stride1_parity = 0;
  int unsigned n_shared_error[NumFilters];

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  // failing words of another unit's filter seen by each unit
  logic [NumFilters-1:0] shared_error_seen;
  for (genvar u = 0; u < NumFilters; u++) begin : g_seen
    assign shared_error_seen[u] = |dut.g_filter[u].u_filter.shared_weight_error_o
        || dut.g_filter[u].u_filter.shared_bias_error_o;
  end

  always @(negedge clk) begin
    for (int u = 0; u < NumFilters; u++) if (shared_error_seen[u]) n_shared_error[u]++;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  function automatic int own_width(input int unsigned addr);
    return (addr < ParamConvBiasBase) ? 8 : 16;
  endfunction

  function automatic logic good_parity(input int unsigned addr, input int unsigned data);
    int unsigned mask;
    mask = (1 << own_width(addr)) - 1;
    return ^(addr[ParamAddrWidth-1:0]) ^ ^(data & mask);
  endfunction

  function automatic int signed_of(input int unsigned value, input int unsigned width);
    return (value >= (1 << (width - 1))) ? int'(value) - (1 << width) : int'(value);
  endfunction

  // grid value at row r, column c of the slot whose word 0 was driven in cycle first
  function automatic int pixel(input longint first, input int r, input int c);
    word_t data;
    if (r < 0 || c < 0 || r >= GridSize || c >= GridSize) return 0;
    data = h_act[int'((first+r/2)%History)];
    return int'(data[(r%2)*GridSize+c]);
  endfunction

  // filter f over the 3x3 window with top left corner at row top, column left
  function automatic int unsigned conv_at(input longint first, input int f, input int top,
                                          input int left, input int unsigned k);
    longint y;
    y = bias[f];
    for (int u = 0; u < KernelSize; u++) begin
      for (int v = 0; v < KernelSize; v++) begin
        y += longint'(weight[f*Taps+u*KernelSize+v]) * pixel(first, top + u, left + v);
      end
    end
    if (y < 0) begin
      n_negative++;
      return 0;
    end
    if (k > 0 && ((y >>> (k - 1)) & 1) == 1 && (y >>> k) < ActMax) n_rounded++;
    if (k > 0) y = (y + (longint'(1) <<< (k - 1))) >>> k;
    if (y > ActMax) n_saturated++;
    return (y > ActMax) ? ActMax : int'(y);
  endfunction

  // Output lane l of step q. At stride 2 lane 4f + j is filter f at row q and column j
  // with zero padding. At stride 1 lane l < 12F is filter l div 12 at centre row
  // 2q - 1 + (l mod 12) div 6 and centre column (l mod 6) + 1, every other lane and all
  // of step 0 are 0.
  function automatic int unsigned reference_out(input longint first, input int q, input int l,
                                                input int unsigned k, input bz_shape_t shape);
    int filters;
    int f;
    int r;
    int c;
    filters = int'(shape.conv_filters) + 1;
    if (shape.conv_stride) begin
      f = l / 4;
      if (f >= filters) return 0;
      return conv_at(first, f, 2 * q - 1, 2 * (l % 4) - 1, k);
    end
    if (q == 0 || l >= 24 || l >= 12 * filters) return 0;
    f = l / 12;
    r = 2 * q - 1 + (l % 12) / 6;
    c = (l % 6) + 1;
    return conv_at(first, f, r - 1, c - 1, k);
  endfunction

  // word a (weights, then biases) read by the shape, and read in step q
  function automatic bit word_in_use(input int unsigned a, input bz_shape_t shape);
    int f;
    f = (a < NumWeights) ? int'(a) / Taps : int'(a) - NumWeights;
    return f <= int'(shape.conv_filters);
  endfunction

  function automatic bit word_read(input int unsigned a, input int q, input bz_shape_t shape);
    return word_in_use(a, shape) && (shape.conv_stride || q != 0);
  endfunction

  function automatic bit any_bad_since(input longint first);
    for (longint t = first; t <= cycle; t++) if (h_any_bad[int'(t%History)]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_upset_since(input longint first);
    for (longint t = first; t <= cycle; t++) if (h_upset[int'(t%History)]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_outputs();
    longint k;
    longint first;
    int i;
    bit started;

    started = start_cycle >= 0;
    check(out_valid == (started && cycle >= start_cycle + 3), "out valid timing");
    if (started && cycle >= start_cycle + 3 && out_valid) begin
      k = cycle - start_cycle - 3;
      i = int'(k % 4);
      first = start_cycle + k - i;
      check(out_row == PhaseWidth'(i), $sformatf("out row %0d, expected %0d", out_row, i));

      // suspect, from the input rows used, the words and upsets of this row
      if (h_row_upset[int'((cycle-3)%History)]) begin
        check(out_suspect, "suspect after an upset");
        n_upset++;
      end else if (!any_bad_since(first - 1) && !any_upset_since(cycle - 4)) begin
        bit expected;
        expected = h_suspect[int'((cycle - 3) % History)]
            || (i > 0 && h_suspect[int'((cycle - 4) % History)]);
        check(out_suspect == expected, $sformatf(
              "out suspect %0d, expected %0d", out_suspect, expected));
        if (expected && !h_suspect[int'((cycle-3)%History)]) n_suspect_line++;
        else if (expected) n_suspect_input++;
        else n_clean++;
        if (!expected) begin
          bit unread;
          unread = 1'b0;
          for (int a = 0; a < ConvWords; a++) unread |= bad[a];
          if (unread) n_unread_quiet++;
        end
      end else if (h_param_gen[int'((first-1)%History)] == param_gen
          && h_cfg_gen[int'((first-1)%History)] == cfg_gen && !any_upset_since(
              cycle - 4
          )) begin
        bit expected;
        bit parity;
        parity = 1'b0;
        for (int a = 0; a < ConvWords; a++) parity |= bad[a] && word_read(a, i, cfg.shape);
        expected = parity || h_suspect[int'((cycle - 3) % History)]
            || (i > 0 && h_suspect[int'((cycle - 4) % History)]);
        check(out_suspect == expected, $sformatf(
              "out suspect %0d with a bad word, expected %0d, step %0d", out_suspect, expected, i));
        if (parity) n_suspect_parity++;
        if (parity && !cfg.shape.conv_stride) n_stride1_parity++;
      end

      // values, with every word and the shift stable over the slot
      if (h_param_gen[int'((first - 1) % History)] == param_gen
          && h_cfg_gen[int'((first - 1) % History)] == cfg_gen && !any_upset_since(
              first
          )) begin
        for (int l = 0; l < ConvRowOutputs; l++) begin
          int unsigned expected;
          expected = reference_out(first, i, l, cfg.conv_shift, cfg.shape);
          check(out[l] == ActWidth'(expected), $sformatf(
                "step %0d lane %0d: %0d, expected %0d, shift %0d, shape %03h",
                i,
                l,
                out[l],
                expected,
                cfg.conv_shift,
                cfg.shape
                ));
          n_value++;
          n_shift[cfg.conv_shift]++;
          n_shape_values[cfg.shape.conv_stride][cfg.shape.conv_filters]++;
          if (expected != 0 && expected != ActMax) begin
            n_shape_live[cfg.shape.conv_stride][cfg.shape.conv_filters]++;
          end
          if (!cfg.shape.conv_stride && i == 0) n_step0++;
          else if (!(cfg.shape.conv_stride ? l / 4 <= int'(cfg.shape.conv_filters)
                                           : l < 12 * (int'(cfg.shape.conv_filters) + 1))) begin
            n_forced++;
          end
        end
      end
    end

    if (param_hit.valid) begin
      int unsigned a;
      a = int'(param_hit.addr) - ParamConvWeightBase;
      check(a < ConvWords && last_bad[a] + 8 >= cycle, $sformatf(
            "parity report for good word %0d", param_hit.addr));
      if (a < ConvWords && h_cfg_gen[int'((cycle-3)%History)] == cfg_gen) begin
        check(word_in_use(a, cfg.shape), $sformatf(
              "parity report for word %0d that the shape does not read", param_hit.addr));
      end
      if (a < ConvWords) reported[a]++;
    end
    if (!any_bad_since(cycle - 8) && !h_upset[cycle%History]) begin
      check(!events.parity_hit, "parity event without a cause");
    end
    if (h_upset[cycle%History]) check(events.parity_hit, "parity event for an upset");
    check(events.tmr_mismatch == h_mismatch[cycle%History], "tmr mismatch event");
  endtask

  task automatic step(input bit valid, input bit suspect);
    int unsigned i;
    @(posedge clk);
    cycle++;
    if (write_taking.valid) begin
      int unsigned a;
      int unsigned value;
      a = int'(write_taking.addr) - ParamConvWeightBase;
      value = int'(write_taking.data) & ((1 << own_width(write_taking.addr)) - 1);
      if (a < NumWeights) weight[a] = signed_of(value, WeightWidth);
      else bias[a-NumWeights] = signed_of(value, BiasWidth);
      bad[a] = write_taking.parity != good_parity(write_taking.addr, int'(write_taking.data));
      param_gen++;
    end
    for (int a = 0; a < ConvWords; a++) if (bad[a]) last_bad[a] = cycle;

    #1;
    write_taking = '0;
    if (write_queue.size() > 0) write_taking = write_queue.pop_front();
    param_wr = write_taking;
    if (cfg.conv_shift != drive_shift || cfg.shape != drive_shape) cfg_gen++;
    cfg.conv_shift = drive_shift;
    cfg.shape = drive_shape;

    if (valid && start_cycle < 0) start_cycle = cycle;
    act_valid   = valid;
    act_quarter = valid ? PhaseWidth'(cycle - start_cycle) : PhaseWidth'($urandom);
    act_suspect = suspect;
    for (int j = 0; j < LanesPerWord; j++) begin
      case ($urandom_range(
          4
      ))
        0: act[j] = '0;
        1: act[j] = '1;
        default: act[j] = ActWidth'($urandom);
      endcase
    end

    i = cycle % History;
    h_act[i] = act;
    h_suspect[i] = valid && suspect;
    h_param_gen[i] = param_gen;
    h_cfg_gen[i] = cfg_gen;
    h_any_bad[i] = 1'b0;
    for (int a = 0; a < ConvWords; a++) h_any_bad[i] |= bad[a] && word_in_use(a, cfg.shape);
    h_upset[i] = 1'b0;
    h_mismatch[i] = 1'b0;
    h_row_upset[i] = 1'b0;

    @(negedge clk);
    if (rst_n == '1) check_outputs();
  endtask

  task automatic run(input int unsigned cycles, input int unsigned suspect_rate = 0);
    repeat (cycles) step(1'b1, suspect_rate > 0 && $urandom_range(suspect_rate - 1) == 0);
  endtask

  task automatic queue_write(input int unsigned addr, input int value, input bit good = 1);
    bz_param_wr_t write;
    int unsigned  data;
    data = (int'(value) & ((1 << own_width(addr)) - 1)) | ($urandom << own_width(addr));
    write.valid = 1'b1;
    write.addr = ParamAddrWidth'(addr);
    write.data = ParamDataWidth'(data);
    write.parity = good_parity(addr, data & 16'hFFFF) ^ !good;
    write_queue.push_back(write);
  endtask

  task automatic settle();
    while (write_queue.size() > 0 || write_taking.valid) run(1);
    run(8);
  endtask

  task automatic load_random(input int unsigned weight_range, input int bias_low,
                             input int bias_high);
    for (int w = 0; w < NumWeights; w++) begin
      queue_write(ParamConvWeightBase + w, $urandom_range(2 * weight_range) - int'(weight_range));
    end
    for (int f = 0; f < NumFilters; f++) begin
      queue_write(ParamConvBiasBase + f, bias_low + int'($urandom_range(bias_high - bias_low)));
    end
  endtask

  // register upsets, flipped after an edge; the row they hit is recorded
  task automatic upset(input int unsigned which);
    int unsigned delay;
    @(posedge clk);
    #2;
    case (which)
      0: begin
        dut.g_filter[3].u_filter.g_products[1].u_products_reg.data_q[40] =
            !dut.g_filter[3].u_filter.g_products[1].u_products_reg.data_q[40];
        delay = 1;
      end
      1: begin
        dut.g_filter[7].u_filter.g_sums[2].u_sums_reg.data_q[3] =
            !dut.g_filter[7].u_filter.g_sums[2].u_sums_reg.data_q[3];
        delay = 2;
      end
      2: begin
        dut.g_filter[3].u_filter.u_out_reg.data_q[4] = !dut.g_filter[3].u_filter.u_out_reg.data_q[4];
        delay = 3;
      end
      default: begin
        // the line buffer only counts for rows 1 to 3
        while (act_quarter == '0) begin
          @(posedge clk);
          #2;
        end
        dut.u_line_reg.data_q[17] = !dut.u_line_reg.data_q[17];
        delay = 0;
      end
    endcase
    h_upset[cycle%History] = 1'b1;
    h_row_upset[int'((cycle-delay)%History)] = 1'b1;
  endtask

  task automatic upset_tmr(input int unsigned which);
    @(posedge clk);
    #2;
    case (which)
      0: dut.u_line_suspect.g_copy[0].value_q[0] = !dut.u_line_suspect.g_copy[0].value_q[0];
      1: dut.u_side_products.g_copy[1].value_q[3] = !dut.u_side_products.g_copy[1].value_q[3];
      2: dut.u_side_sums.g_copy[2].value_q[1] = !dut.u_side_sums.g_copy[2].value_q[1];
      3: dut.u_side_out.g_copy[0].value_q[0] = !dut.u_side_out.g_copy[0].value_q[0];
      4: dut.u_param_hit.g_copy[1].value_q[3] = !dut.u_param_hit.g_copy[1].value_q[3];
      5: begin
        dut.g_filter[0].u_filter.u_shift.g_copy[0].value_q[0] =
            !dut.g_filter[0].u_filter.u_shift.g_copy[0].value_q[0];
      end
      6: begin
        dut.g_filter[5].u_filter.u_shift.g_copy[1].value_q[2] =
            !dut.g_filter[5].u_filter.u_shift.g_copy[1].value_q[2];
      end
      7: begin
        dut.g_filter[7].u_filter.u_shift.g_copy[2].value_q[4] =
            !dut.g_filter[7].u_filter.u_shift.g_copy[2].value_q[4];
      end
      // stride and filter count copies
      8: begin
        dut.g_filter[1].u_filter.u_shape.g_copy[0].value_q[3] =
            !dut.g_filter[1].u_filter.u_shape.g_copy[0].value_q[3];
      end
      9: begin
        dut.g_filter[4].u_filter.u_shape.g_copy[2].value_q[1] =
            !dut.g_filter[4].u_filter.u_shape.g_copy[2].value_q[1];
      end
      default: begin
        dut.g_filter[6].u_filter.u_shape.g_copy[1].value_q[0] =
            !dut.g_filter[6].u_filter.u_shape.g_copy[1].value_q[0];
      end
    endcase
    h_mismatch[cycle%History] = 1'b1;
    n_tmr_upset++;
  endtask

  initial begin
    for (int a = 0; a < ConvWords; a++) begin
      bad[a] = 1'b0;
      last_bad[a] = -100;
      reported[a] = 0;
    end
    for (int k = 0; k < 32; k++) n_shift[k] = 0;
    foreach (n_shared_error[u]) n_shared_error[u] = 0;
    foreach (n_shape_values[s, f]) begin
      n_shape_values[s][f] = 0;
      n_shape_live[s][f]   = 0;
    end
    cfg = '0;
    cfg.conv_shift = ConvShiftReset;
    cfg.shape = ShapeReset;
    param_wr = '0;
    write_taking = '0;
    act = '0;
    act_valid = 1'b0;
    act_quarter = '0;
    act_suspect = 1'b0;

    repeat (4) step(1'b0, 1'b0);
    rst_n = '1;
    load_random(127, -32768, 32767);
    while (write_queue.size() > 0) step(1'b0, 1'b0);
    repeat (3) step(1'b0, 1'b1);

    // random rows, some of them suspect
    run(200, 5);

    // every shift, with small and large weights and biases
    for (int k = 0; k <= 24; k++) begin
      drive_shift = ShiftWidth'(k);
      if (k % 6 == 0) begin
        load_random((k % 12 == 0) ? 127 : 20, (k % 12 == 0) ? -32768 : -200, 32767);
        settle();
      end
      run(12, 4);
    end
    drive_shift = ConvShiftReset;

    // all-positive and all-negative filters
    for (int w = 0; w < NumWeights; w++) queue_write(ParamConvWeightBase + w, 127);
    for (int f = 0; f < NumFilters; f++) queue_write(ParamConvBiasBase + f, 32767);
    settle();
    run(40);
    for (int w = 0; w < NumWeights; w++) queue_write(ParamConvWeightBase + w, -128);
    for (int f = 0; f < NumFilters; f++) queue_write(ParamConvBiasBase + f, -32768);
    settle();
    run(40);
    load_random(127, -32768, 32767);
    settle();

    // weight changes under traffic
    for (int i = 0; i < 30; i++) begin
      queue_write(ParamConvWeightBase + $urandom_range(ConvWords - 1), $urandom_range(255) - 128);
      run(3, 3);
    end
    settle();

    // a bad parity bit in a weight and a bias
    begin
      int unsigned targets[3];
      targets = '{ParamConvWeightBase + 40, ParamConvWeightBase + 71, ParamConvBiasBase + 6};
      foreach (targets[i]) begin
        reported[targets[i]-ParamConvWeightBase] = 0;
        queue_write(targets[i], 33, 1'b0);
        run(20);
        check(reported[targets[i]-ParamConvWeightBase] > 0, $sformatf(
              "bad word %0d never reported", targets[i]));
        queue_write(targets[i], 33, 1'b1);
        settle();
      end
    end

    // layer shapes, random words in every filter including those not in use
    begin
      bz_shape_t shapes[5];
      shapes = '{
          '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b0, conv_filters: 3'd0},
          '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b0, conv_filters: 3'd1},
          '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b1, conv_filters: 3'd0},
          '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b1, conv_filters: 3'd3},
          '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b1, conv_filters: 3'd7}
      };
      foreach (shapes[n]) begin
        drive_shape = shapes[n];
        for (int pass = 0; pass < 3; pass++) begin
          drive_shift = ShiftWidth'(6 + 3 * pass);
          load_random((pass == 0) ? 127 : 40, -4000, 4000);
          settle();
          run(48, 4);
        end
      end
    end
    drive_shift = ConvShiftReset;

    // Parity at stride 1. Words of filters 0 and 1 read by other units are reported at
    // their own address, words of filters not in use are neither reported nor flagged.
    begin
      typedef struct {
        bz_shape_t shape;
        int unsigned addr;
        bit read;
      } parity_case_t;
      parity_case_t cases[8];
      bz_shape_t one;
      bz_shape_t two;
      bz_shape_t four;
      one = '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b0, conv_filters: 3'd0};
      two = '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b0, conv_filters: 3'd1};
      four = '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b1, conv_filters: 3'd3};
      cases = '{
          '{one, ParamConvWeightBase + 5, 1'b1},
          '{one, ParamConvBiasBase + 0, 1'b1},
          '{one, ParamConvWeightBase + Taps + 4, 1'b0},
          '{one, ParamConvBiasBase + 1, 1'b0},
          '{one, ParamConvWeightBase + 7 * Taps + 8, 1'b0},
          '{two, ParamConvWeightBase + Taps, 1'b1},
          '{two, ParamConvBiasBase + 1, 1'b1},
          '{four, ParamConvWeightBase + 6 * Taps + 2, 1'b0}
      };
      drive_shape = one;
      load_random(60, -2000, 2000);
      settle();
      foreach (cases[n]) begin
        int unsigned a;
        int unsigned flagged;
        int unsigned seen[NumFilters];
        a = cases[n].addr - ParamConvWeightBase;
        drive_shape = cases[n].shape;
        settle();
        reported[a] = 0;
        flagged = n_suspect_parity;
        seen = n_shared_error;
        queue_write(cases[n].addr, 33, 1'b0);
        run(24);
        if (cases[n].read) begin
          int f;
          f = (a < NumWeights) ? int'(a) / Taps : int'(a) - NumWeights;
          check(reported[a] > 0, $sformatf("read word %0d never reported", cases[n].addr));
          check(n_suspect_parity > flagged, $sformatf("read word %0d flagged no step", cases[n].addr
                ));
          // the units that read the word through their select saw it fail
          for (int u = 1; u < 6; u++) begin
            if (u / 3 == f && u != f) begin
              check(n_shared_error[u] > seen[u], $sformatf(
                    "word %0d not checked in unit %0d", cases[n].addr, u));
            end
          end
        end else begin
          check(reported[a] == 0, $sformatf("unread word %0d reported", cases[n].addr));
          for (int u = 0; u < NumFilters; u++) begin
            check(n_shared_error[u] == seen[u], $sformatf(
                  "unread word %0d checked in unit %0d", cases[n].addr, u));
          end
        end
        queue_write(cases[n].addr, 33, 1'b1);
        settle();
      end
    end
    drive_shape = ShapeReset;
    load_random(127, -32768, 32767);
    settle();

    // register upsets at the reset shape and at stride 1
    for (int i = 0; i < 24; i++) begin
      if (i == 16) begin
        drive_shape = '{link_half: 1'b0, latent_bits: '0, dec_filters: '1, latents: '1, conv_stride: 1'b0, conv_filters: 3'd1};
        settle();
      end
      fork
        run(10);
        begin
          repeat ($urandom_range(3)) @(posedge clk);
          upset(i % 4);
        end
      join
    end

    // one copy of each triplicated register, the setting copies with values checked
    for (int i = 0; i < 44; i++) begin
      if (i == 22) begin
        drive_shape = ShapeReset;
        settle();
      end
      fork
        run(6, 3);
        begin
          repeat ($urandom_range(3)) @(posedge clk);
          upset_tmr(i % 11);
        end
      join
    end
    run(8);

    $display("checks %0d, values %0d, negative %0d, saturated %0d, rounded up %0d", checks,
             n_value, n_negative, n_saturated, n_rounded);
    $display("suspect input %0d, line %0d, parity %0d (stride 1 %0d), clean %0d, upset %0d",
             n_suspect_input, n_suspect_line, n_suspect_parity, n_stride1_parity, n_clean, n_upset);
    $display("forced lanes %0d, stride 1 step 0 lanes %0d, unread bad word and clean %0d",
             n_forced, n_step0, n_unread_quiet);
    foreach (n_shape_values[s, f]) begin
      if (n_shape_values[s][f] > 0) begin
        $display("stride %0d filters %0d: %0d values, %0d neither 0 nor 255", s + 1, f + 1,
                 n_shape_values[s][f], n_shape_live[s][f]);
      end
    end
    check(n_value > 0 && n_negative > 0 && n_saturated > 0 && n_rounded > 0,
          "value corners checked");
    for (int k = 0; k <= 24; k++) check(n_shift[k] > 0, $sformatf("shift %0d checked", k));
    check(n_suspect_input > 0 && n_suspect_line > 0 && n_suspect_parity > 0 && n_clean > 0,
          "suspect cases checked");
    check(n_stride1_parity > 0 && n_unread_quiet > 0, "shape parity cases checked");
    check(n_upset >= 24 && n_tmr_upset >= 44, "upsets checked");
    check(n_forced > 0 && n_step0 > 0, "forced outputs checked");
    check(
        n_shape_live[0][0] > 0 && n_shape_live[0][1] > 0 && n_shape_live[1][0] > 0
          && n_shape_live[1][3] > 0 && n_shape_live[1][7] > 0,
        "every shape checked with values");

    if (errors > 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
