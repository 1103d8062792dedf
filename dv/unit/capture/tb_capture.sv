`timescale 1ns / 1ps

module tb_capture;
  import bz_pkg::*;

  localparam int unsigned History = 64;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned CaptureWords = ParamScaleAddr + 1;
  localparam int unsigned FullScale = (1 << SampleWidth) - 1;
  localparam int unsigned EnergyMax = (1 << EnergyWidth) - 1;
  localparam int unsigned ActMax = (1 << ActWidth) - 1;

  typedef enum int unsigned {
    SlotFrame,
    SlotIdle,
    SlotMissingWord,
    SlotFirstLate,
    SlotFirstMissing,
    SlotFirstExtra
  } slot_kind_e;

  typedef logic [LanesPerWord-1:0][SampleWidth-1:0] word_t;

  // dut ports
  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  logic fe_valid;
  logic fe_first;
  logic [FeDataWidth-1:0] fe_data;
  bz_slot_t slot;
  logic tag_unsync;
  bz_cfg_t cfg;
  bz_param_wr_t param_wr;
  bz_param_hit_t param_hit;
  logic [LanesPerWord-1:0][ActWidth-1:0] act;
  logic [PhaseWidth-1:0] act_quarter;
  logic act_valid;
  logic act_suspect;
  logic [EsumRawWidth-1:0] esum;
  logic esum_valid;
  logic framing_valid;
  logic framing_ok;
  bz_lb_wr_t lb_wr;
  bz_lb_meta_wr_t lb_meta_wr;
  bz_events_t events;

  always #5 clk = ~clk;

  bz_capture dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fe_valid_i     (fe_valid),
      .fe_first_i     (fe_first),
      .fe_data_i      (fe_data),
      .slot_i         (slot),
      .tag_unsync_i   (tag_unsync),
      .cfg_i          (cfg),
      .param_wr_i     (param_wr),
      .param_hit_o    (param_hit),
      .act_o          (act),
      .act_quarter_o  (act_quarter),
      .act_valid_o    (act_valid),
      .act_suspect_o  (act_suspect),
      .esum_o         (esum),
      .esum_valid_o   (esum_valid),
      .framing_valid_o(framing_valid),
      .framing_ok_o   (framing_ok),
      .lb_wr_o        (lb_wr),
      .lb_meta_wr_o   (lb_meta_wr),
      .events_o       (events)
  );

  // checking state
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint lock_cycle = -1;

  // model of the working copy
  int unsigned pedestal[NumChannels];
  int unsigned gain[NumChannels];
  int unsigned threshold[NumChannels];
  int unsigned scale;
  bit bad[CaptureWords];
  int unsigned param_gen = 0;
  int unsigned cfg_gen = 0;
  bz_param_wr_t write_queue[$];
  bz_param_wr_t write_taking;
  int unsigned reported[CaptureWords];
  longint last_bad[CaptureWords];

  // per-cycle history
  bit h_valid[History];
  bit h_first[History];
  word_t h_data[History];
  bit h_run[History];
  int unsigned h_param_gen[History];
  int unsigned h_cfg_gen[History];
  bit h_any_bad[History];
  bit h_raw_bad[History];
  bit h_mismatch[History];
  bit h_upset[History];

  // per-slot record
  bit s_frame[History];
  int s_injected_quarter[History];
  bit s_injected_raw[History];
  bit s_esum_injected[History];
  bit neighbor_slot[longint];

  // drive values for the next cycle
  logic drive_valid = 1'b0;
  logic drive_first = 1'b0;
  word_t drive_data = '0;
  logic drive_run = 1'b0;
  logic [ShiftWidth-1:0] drive_act_shift = ActShiftReset;
  logic [NumChannels-1:0] drive_dead_mask = '0;

  // coverage of the directed cases
  int unsigned n_value = 0;
  int unsigned n_saturated = 0;
  int unsigned n_pedestal_above = 0;
  int unsigned n_gain_zero = 0;
  int unsigned n_threshold_equal = 0;
  int unsigned n_suppressed = 0;
  int unsigned n_shift[32];
  int unsigned n_scale_zero = 0;
  int unsigned n_scale_full = 0;
  int unsigned n_act_saturated = 0;
  int unsigned n_rounded = 0;
  int unsigned n_esum = 0;
  int unsigned n_esum_full = 0;
  int unsigned n_framing_error = 0;
  int unsigned n_meta = 0;
  int unsigned n_meta_unsync = 0;
  int unsigned n_raw_suspect_config = 0;
  int unsigned n_raw_suspect_parity = 0;
  int unsigned n_act_suspect_parity = 0;
  int unsigned n_clean_suspect = 0;
  int unsigned n_buffer = 0;
  int unsigned n_upset = 0;
  int unsigned n_tmr_upset = 0;
  int unsigned n_masked = 0;
  int unsigned n_live[5];
  int unsigned n_masked_row[GridSize];
  int unsigned n_masked_edge[4];
  int unsigned n_lower_next = 0;
  int unsigned n_upper_previous = 0;
  int unsigned n_esum_masked = 0;
  int unsigned n_owner_upset = 0;
  int unsigned n_neighbor_act = 0;
  int unsigned n_neighbor_raw = 0;

  // watchdog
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

  // reference formulas
  function automatic int unsigned own_width(input int unsigned addr);
    if (addr < ParamGainBase) return 12;
    if (addr < ParamZsThresholdBase) return 10;
    if (addr < ParamScaleAddr) return 16;
    return 8;
  endfunction

  function automatic logic good_parity(input int unsigned addr, input int unsigned data);
    int unsigned mask;
    mask = (1 << own_width(addr)) - 1;
    return ^(addr[ParamAddrWidth-1:0]) ^ ^(data & mask);
  endfunction

  function automatic int unsigned diff_of(input int unsigned x, input int unsigned c);
    return (x > pedestal[c]) ? x - pedestal[c] : 0;
  endfunction

  function automatic int unsigned energy_unsuppressed(input int unsigned x, input int unsigned c);
    longint product;
    product = longint'(diff_of(x, c)) * longint'(gain[c]);
    product = product >>> 4;
    return (product > EnergyMax) ? EnergyMax : int'(product);
  endfunction

  function automatic int unsigned energy_of(input int unsigned x, input int unsigned c);
    int unsigned e;
    e = energy_unsuppressed(x, c);
    return (e < threshold[c]) ? 0 : e;
  endfunction

  function automatic int unsigned raw_of(input int unsigned x, input int unsigned c);
    return (energy_unsuppressed(x, c) < threshold[c]) ? 0 : diff_of(x, c);
  endfunction

  function automatic int unsigned act_of(input int unsigned e, input int unsigned k);
    longint value;
    value = longint'(e) * longint'(scale);
    if (k > 0) value = (value + (longint'(1) <<< (k - 1))) >>> k;
    return (value > ActMax) ? ActMax : int'(value);
  endfunction

  // activations of every channel of slot s, before masking
  function automatic void slot_acts(input longint s, output int unsigned acts[NumChannels]);
    for (int w = 0; w < WordsPerFrame; w++) begin
      word_t data;
      data = h_data[int'((lock_cycle+4*s+w)%History)];
      for (int j = 0; j < LanesPerWord; j++) begin
        acts[w*LanesPerWord+j] = act_of(energy_of(data[j], w * LanesPerWord + j), cfg.act_shift);
      end
    end
  endfunction

  // rounded mean of the live neighbours by true division, with coverage
  function automatic int unsigned replaced_of(input int unsigned acts[NumChannels],
                                              input int unsigned c, input bit count);
    int row;
    int column;
    int sum;
    int live;
    int row_step[4];
    int column_step[4];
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
      if (r >= 0 && r < GridSize && x >= 0 && x < GridSize && !cfg.dead_mask[r*GridSize+x]) begin
        sum += acts[r*GridSize+x];
        live++;
        if (count && k == 1 && row % 2 == 1) n_lower_next++;
        if (count && k == 0 && row % 2 == 0) n_upper_previous++;
      end
    end
    if (count) begin
      n_masked++;
      n_live[live]++;
      n_masked_row[row]++;
      if (row == 0) n_masked_edge[0]++;
      if (row == GridSize - 1) n_masked_edge[1]++;
      if (column == 0) n_masked_edge[2]++;
      if (column == GridSize - 1) n_masked_edge[3]++;
    end
    return (live == 0) ? 0 : (2 * sum + live) / (2 * live);
  endfunction

  function automatic int unsigned crossing_of(input longint s);
    return int'((s * 37 + 5) % (1 << CrossingWidth));
  endfunction

  // the watchdog's flag of slot s, valid with its crossing number
  function automatic bit unsync_of(input longint s);
    return (s * 13 + 7) % 5 < 2;
  endfunction

  function automatic int unsigned period_of(input longint s);
    return int'((s * 11 + 3) % (1 << PeriodWidth));
  endfunction

  function automatic bit capture_bad(input bit raw_only);
    for (int a = 0; a < ParamScaleAddr; a++) if (bad[a]) return 1'b1;
    return raw_only ? 1'b0 : bad[ParamScaleAddr];
  endfunction

  // bad words used by word q of a slot
  function automatic bit word_bad(input int unsigned q, input bit raw_only);
    for (int j = 0; j < LanesPerWord; j++) begin
      int unsigned c;
      c = q * LanesPerWord + j;
      if (bad[ParamPedestalBase+c] || bad[ParamGainBase+c] || bad[ParamZsThresholdBase+c])
        return 1'b1;
    end
    return raw_only ? 1'b0 : bad[ParamScaleAddr];
  endfunction

  // windows over the history, from cycle first to the current one
  function automatic bit stable_since(input longint first);
    int unsigned slot_index;
    slot_index = int'(first % History);
    return h_param_gen[slot_index] == param_gen && h_cfg_gen[slot_index] == cfg_gen;
  endfunction

  function automatic bit any_in(input longint first, input int unsigned kind);
    for (longint t = first; t <= cycle; t++) begin
      int unsigned i;
      i = int'(t % History);
      case (kind)
        0: if (!h_run[i]) return 1'b1;
        1: if (h_any_bad[i]) return 1'b1;
        default: if (h_raw_bad[i]) return 1'b1;
      endcase
    end
    return 1'b0;
  endfunction

  // output checks for the current cycle
  task automatic check_outputs();
    longint base;
    longint k;
    longint s;
    int unsigned q;
    int unsigned si;
    bit locked;

    locked = lock_cycle >= 0;
    base   = lock_cycle;

    // activations, c_q + 5
    check(act_valid == (locked && cycle >= base + 5), "act_valid timing");
    if (act_valid && locked && cycle >= base + 5) begin
      k  = cycle - base - 5;
      s  = k / 4;
      q  = int'(k % 4);
      si = int'(s % History);
      check(act_quarter == PhaseWidth'(q), $sformatf("act quarter %0d, expected %0d", act_quarter, q
            ));
      if (s_injected_quarter[si] >= 0 && int'(q) >= s_injected_quarter[si]) begin
        check(act_suspect, $sformatf("act suspect after an upset, slot %0d word %0d", s, q));
        n_upset++;
      end else if (s_injected_quarter[si] < 0 && !any_in(base + 4 * s - 1, 1)) begin
        check(!act_suspect, $sformatf("act suspect on a clean slot %0d", s));
        n_clean_suspect++;
        if (neighbor_slot.exists(s) && q == 3) n_neighbor_act++;
      end else if (s_injected_quarter[si] < 0 && stable_since(base + 4 * s - 1)) begin
        bit expected;
        expected = 1'b0;
        for (int w = 0; w <= int'(q); w++) expected |= word_bad(w, 1'b0);
        check(act_suspect == expected, $sformatf(
              "act suspect %0d, expected %0d, slot %0d word %0d", act_suspect, expected, s, q));
        if (expected) n_act_suspect_parity++;
      end
      if (s_frame[si] && s_injected_quarter[si] < 0 && stable_since(base + 4 * s - 1)) begin
        word_t data;
        int unsigned acts[NumChannels];
        data = h_data[int'((base+4*s+q)%History)];
        slot_acts(s, acts);
        for (int j = 0; j < LanesPerWord; j++) begin
          int unsigned c;
          int unsigned e;
          int unsigned expected;
          c = q * LanesPerWord + j;
          e = energy_of(data[j], c);
          n_value++;
          if (cfg.dead_mask[c]) begin
            expected = replaced_of(acts, c, 1'b1);
            check(act[j] == ActWidth'(expected), $sformatf(
                  "masked channel %0d: %0d, expected %0d", c, act[j], expected));
            continue;
          end
          expected = act_of(e, cfg.act_shift);
          check(act[j] == ActWidth'(expected), $sformatf(
                "act channel %0d: %0d, expected %0d (x %0d ped %0d gain %0d zs %0d scale %0d shift %0d)",
                c,
                act[j],
                expected,
                data[j],
                pedestal[c],
                gain[c],
                threshold[c],
                scale,
                cfg.act_shift
                ));
          if (energy_unsuppressed(data[j], c) == EnergyMax) n_saturated++;
          if (data[j] < pedestal[c]) n_pedestal_above++;
          if (gain[c] == 0 && data[j] > pedestal[c]) n_gain_zero++;
          if (threshold[c] > 0 && energy_unsuppressed(data[j], c) == threshold[c])
            n_threshold_equal++;
          if (energy_unsuppressed(data[j], c) < threshold[c]) n_suppressed++;
          if (e > 0) n_shift[cfg.act_shift]++;
          if (e > 0 && scale == 0) n_scale_zero++;
          if (e > 0 && scale == ActMax) n_scale_full++;
          if (expected == ActMax) n_act_saturated++;
          if (expected < ActMax && ((longint'(e) * scale) >>> cfg.act_shift) != expected)
            n_rounded++;
        end
      end
    end

    // raw values to the buffer, c_q + 4
    check(lb_wr.valid == (locked && cycle >= base + 4), "buffer write timing");
    if (lb_wr.valid && locked && cycle >= base + 4) begin
      k  = cycle - base - 4;
      s  = k / 4;
      q  = int'(k % 4);
      si = int'(s % History);
      check(lb_wr.row == LbRowAddrWidth'(s) && lb_wr.quarter == PhaseWidth'(q), $sformatf(
            "buffer row %0d quarter %0d, expected %0d %0d", lb_wr.row, lb_wr.quarter, s % 256, q));
      if (s_frame[si] && s_injected_quarter[si] < 0 && stable_since(base + 4 * s - 1)) begin
        word_t data;
        data = h_data[int'((base+4*s+q)%History)];
        for (int j = 0; j < LanesPerWord; j++) begin
          int unsigned c;
          c = q * LanesPerWord + j;
          check(lb_wr.data[j*SampleWidth+:SampleWidth] == SampleWidth'(raw_of(data[j], c)),
                $sformatf(
                "raw channel %0d: %0d, expected %0d",
                c,
                lb_wr.data[j*SampleWidth+:SampleWidth],
                raw_of(
                    data[j], c
                )
                ));
        end
        n_buffer++;
      end
    end

    // framing, cycle 1
    if (locked && cycle >= base + 4 && (cycle - base - 4) % 4 == 0) begin
      s  = (cycle - base - 4) / 4;
      si = int'(s % History);
      check(framing_valid, "framing valid missing");
      check(framing_ok == s_frame[si], $sformatf("framing ok %0d for slot %0d", framing_ok, s));
      check(events.framing_error == !s_frame[si], "framing error event");
      if (!s_frame[si]) n_framing_error++;
    end else begin
      check(!framing_valid && !framing_ok && !events.framing_error, "framing valid out of turn");
    end

    // energy sum, cycle 6
    if (locked && cycle >= base + 9 && (cycle - base - 9) % 4 == 0) begin
      s  = (cycle - base - 9) / 4;
      si = int'(s % History);
      check(esum_valid, "esum valid missing");
      if (s_frame[si] && s_injected_quarter[si] < 0 && !s_esum_injected[si] && stable_since(
              base + 4 * s - 1
          )) begin
        longint expected;
        expected = 0;
        for (int w = 0; w < WordsPerFrame; w++) begin
          word_t data;
          data = h_data[int'((base+4*s+w)%History)];
          for (int j = 0; j < LanesPerWord; j++) begin
            if (!cfg.dead_mask[w*LanesPerWord+j])
              expected += energy_of(data[j], w * LanesPerWord + j);
            else if (energy_of(data[j], w * LanesPerWord + j) > 0) n_esum_masked++;
          end
        end
        check(esum == EsumRawWidth'(expected), $sformatf("esum %0d, expected %0d", esum, expected));
        n_esum++;
        if (expected == NumChannels * EnergyMax) n_esum_full++;
      end
    end else begin
      check(!esum_valid, "esum valid out of turn");
    end

    // metadata, cycle 8
    if (locked && cycle >= base + 11 && (cycle - base - 11) % 4 == 0) begin
      s  = (cycle - base - 11) / 4;
      si = int'(s % History);
      check(lb_meta_wr.valid, "metadata valid missing");
      check(lb_meta_wr.row == LbRowAddrWidth'(s), "metadata row");
      check(lb_meta_wr.meta.crossing == CrossingWidth'(crossing_of(s)), "metadata crossing");
      check(lb_meta_wr.meta.period_low == PeriodLowWidth'(period_of(s)), "metadata period");
      check(lb_meta_wr.meta.empty == !s_frame[si], "metadata empty flag");
      check(lb_meta_wr.meta.unsync == unsync_of(s), "metadata unsynchronized flag");
      if (lb_meta_wr.meta.unsync) n_meta_unsync++;
      if (any_in(base + 4 * s, 0)) begin
        check(lb_meta_wr.meta.raw_suspect, $sformatf("raw suspect in configuration, slot %0d", s));
        n_raw_suspect_config++;
      end else if (s_injected_raw[si]) begin
        check(lb_meta_wr.meta.raw_suspect, $sformatf("raw suspect after an upset, slot %0d", s));
      end else if (!any_in(base + 4 * s - 1, 2)) begin
        check(!lb_meta_wr.meta.raw_suspect, $sformatf("raw suspect on a clean slot %0d", s));
        if (neighbor_slot.exists(s)) n_neighbor_raw++;
      end else if (stable_since(base + 4 * s - 1)) begin
        bit expected;
        expected = 1'b0;
        for (int w = 0; w < WordsPerFrame; w++) expected |= word_bad(w, 1'b1);
        check(lb_meta_wr.meta.raw_suspect == expected, $sformatf(
              "raw suspect %0d, expected %0d, slot %0d", lb_meta_wr.meta.raw_suspect, expected, s));
        if (expected) n_raw_suspect_parity++;
      end
      n_meta++;
    end else begin
      check(!lb_meta_wr.valid, "metadata valid out of turn");
    end

    // parity reports name a word that was bad within the last slots
    if (param_hit.valid) begin
      check(param_hit.addr < CaptureWords && last_bad[param_hit.addr] + 8 >= cycle, $sformatf(
            "parity report for good word %0d", param_hit.addr));
      if (param_hit.addr < CaptureWords) reported[param_hit.addr]++;
    end
    if (!any_in(cycle - 8, 1) && !h_mismatch[cycle%History]) begin
      check(!events.parity_hit || h_upset[cycle%History], "parity event without a cause");
    end
    if (h_upset[cycle%History]) check(events.parity_hit, "parity event for an upset");
    check(events.tmr_mismatch == h_mismatch[cycle%History], "tmr mismatch event");
  endtask

  // one clock cycle: drive, record, check
  task automatic step();
    int unsigned i;
    @(posedge clk);
    cycle++;

    // the write driven last cycle is now in the working copy
    if (write_taking.valid) begin
      int unsigned a;
      int unsigned value;
      a = int'(write_taking.addr);
      value = int'(write_taking.data) & ((1 << own_width(a)) - 1);
      if (a < ParamGainBase) pedestal[a] = value;
      else if (a < ParamZsThresholdBase) gain[a-ParamGainBase] = value;
      else if (a < ParamScaleAddr) threshold[a-ParamZsThresholdBase] = value;
      else scale = value;
      bad[a] = write_taking.parity != good_parity(a, int'(write_taking.data));
      param_gen++;
    end
    for (int a = 0; a < CaptureWords; a++) if (bad[a]) last_bad[a] = cycle;

    #1;
    write_taking = '0;
    if (write_queue.size() > 0) write_taking = write_queue.pop_front();
    param_wr = write_taking;

    if (cfg.act_shift != drive_act_shift || cfg.dead_mask != drive_dead_mask) cfg_gen++;
    cfg.act_shift = drive_act_shift;
    cfg.dead_mask = drive_dead_mask;
    cfg.run = drive_run;
    fe_valid = drive_valid;
    fe_first = drive_first;
    fe_data = drive_data;

    if (lock_cycle < 0 && rst_n == '1 && drive_valid && drive_first) lock_cycle = cycle;

    // slot fields as the timing unit registers them
    if (lock_cycle >= 0 && cycle > lock_cycle) begin
      longint described;
      described = (cycle - lock_cycle - 1) / 4;
      slot.locked = 1'b1;
      slot.phase = PhaseWidth'(cycle - lock_cycle);
      slot.index = LbRowAddrWidth'(described);
      slot.count = (described > 256) ? SlotCountWidth'(256) : SlotCountWidth'(described);
      slot.crossing = CrossingWidth'(crossing_of(described));
      slot.period = PeriodWidth'(period_of(described));
      tag_unsync = unsync_of(described);
    end else begin
      slot = bz_slot_t'({$urandom, $urandom});
      slot.locked = 1'b0;
      tag_unsync = 1'($urandom);
    end

    i = cycle % History;
    h_valid[i] = drive_valid;
    h_first[i] = drive_first;
    h_data[i] = drive_data;
    h_run[i] = drive_run;
    h_param_gen[i] = param_gen;
    h_cfg_gen[i] = cfg_gen;
    h_any_bad[i] = capture_bad(1'b0);
    h_raw_bad[i] = capture_bad(1'b1);
    h_mismatch[i] = 1'b0;
    h_upset[i] = 1'b0;

    // slot record, closed with word 3
    if (lock_cycle >= 0 && (cycle - lock_cycle) % 4 == 3) begin
      longint s;
      bit ok;
      s  = (cycle - lock_cycle) / 4;
      ok = 1'b1;
      for (int w = 0; w < WordsPerFrame; w++) begin
        int unsigned hi;
        hi = int'((lock_cycle + 4 * s + w) % History);
        ok &= h_valid[hi] && (h_first[hi] == (w == 0));
      end
      s_frame[int'(s%History)] = ok;
    end
    if (lock_cycle >= 0 && (cycle - lock_cycle) % 4 == 0) begin
      longint s;
      s = (cycle - lock_cycle) / 4;
      s_injected_quarter[int'(s%History)] = -1;
      s_injected_raw[int'(s%History)] = 1'b0;
      s_esum_injected[int'(s%History)] = 1'b0;
    end

    @(negedge clk);
    if (rst_n == '1) check_outputs();
  endtask

  // stimulus helpers
  function automatic word_t random_word(input int unsigned q);
    word_t data;
    for (int j = 0; j < LanesPerWord; j++) begin
      int unsigned c;
      c = q * LanesPerWord + j;
      case ($urandom_range(
          5
      ))
        0: data[j] = SampleWidth'(FullScale);
        1: data[j] = SampleWidth'(pedestal[c] + $urandom_range(3) - 1);
        2: data[j] = SampleWidth'($urandom_range(64));
        default: data[j] = SampleWidth'($urandom);
      endcase
    end
    return data;
  endfunction

  function automatic logic [NumChannels-1:0] random_mask(input int unsigned count);
    logic [NumChannels-1:0] mask;
    mask = '0;
    while ($countones(mask) < count) mask[$urandom_range(NumChannels-1)] = 1'b1;
    return mask;
  endfunction

  function automatic logic [NumChannels-1:0] mask_of(input int channels[$]);
    logic [NumChannels-1:0] mask;
    mask = '0;
    foreach (channels[i]) mask[channels[i]] = 1'b1;
    return mask;
  endfunction

  task automatic send_slot(input slot_kind_e kind, input word_t words[WordsPerFrame]);
    int unsigned missing;
    missing = $urandom_range(3);
    for (int q = 0; q < WordsPerFrame; q++) begin
      drive_valid = 1'b1;
      drive_first = (q == 0);
      drive_data  = words[q];
      case (kind)
        SlotIdle: begin
          drive_valid = 1'b0;
          drive_first = $urandom_range(1);
          drive_data  = word_t'({6{$urandom}});
        end
        SlotMissingWord: if (q == int'(missing)) drive_valid = 1'b0;
        SlotFirstLate: drive_first = (q == 2);
        SlotFirstMissing: drive_first = 1'b0;
        SlotFirstExtra: drive_first = (q == 0) || (q == int'(missing) && q != 0) || q == 3;
        default: ;
      endcase
      step();
    end
    drive_valid = 1'b0;
    drive_first = 1'b0;
  endtask

  task automatic send_random(input slot_kind_e kind);
    word_t words[WordsPerFrame];
    for (int q = 0; q < WordsPerFrame; q++) words[q] = random_word(q);
    send_slot(kind, words);
  endtask

  task automatic queue_write(input int unsigned addr, input int unsigned value, input bit good = 1);
    bz_param_wr_t write;
    int unsigned  data;
    data = value | ($urandom << own_width(addr));
    write.valid = 1'b1;
    write.addr = ParamAddrWidth'(addr);
    write.data = ParamDataWidth'(data);
    write.parity = good_parity(addr, data & 16'hFFFF) ^ !good;
    write_queue.push_back(write);
  endtask

  // load queued words while slots keep running, then let the windows clear
  task automatic settle();
    while (write_queue.size() > 0 || write_taking.valid) send_random(SlotFrame);
    repeat (3) send_random(SlotFrame);
  endtask

  task automatic load_random_params();
    for (int c = 0; c < NumChannels; c++) begin
      queue_write(ParamPedestalBase + c, $urandom_range(400));
      queue_write(ParamGainBase + c, $urandom_range(1023));
      queue_write(ParamZsThresholdBase + c, ($urandom_range(3) == 0) ? 0 : $urandom_range(4000));
    end
    queue_write(ParamScaleAddr, $urandom_range(255));
  endtask

  // datapath registers, each with the stage of the word that it holds
  function automatic int unsigned stage_of(input int unsigned which);
    case (which)
      0: return 1;
      1: return 2;
      2, 3, 7: return 3;
      4, 5, 8: return 4;
      default: return 5;
    endcase
  endfunction

  task automatic flip_datapath(input int unsigned which);
    case (which)
      0: dut.g_lane[5].u_lane.u_input_reg.data_q[3] = !dut.g_lane[5].u_lane.u_input_reg.data_q[3];
      1: dut.g_lane[9].u_lane.u_energy_reg.data_q[5] = !dut.g_lane[9].u_lane.u_energy_reg.data_q[5];
      2: dut.g_lane[0].u_lane.u_act_reg.data_q[5] = !dut.g_lane[0].u_lane.u_act_reg.data_q[5];
      3: begin
        dut.g_lane[15].u_lane.u_raw_delay_reg.data_q[10] =
            !dut.g_lane[15].u_lane.u_raw_delay_reg.data_q[10];
      end
      4: dut.g_lane[2].u_lane.u_raw_reg.data_q[1] = !dut.g_lane[2].u_lane.u_raw_reg.data_q[1];
      5: dut.u_mask.g_lane[11].u_hold_reg.data_q[6] = !dut.u_mask.g_lane[11].u_hold_reg.data_q[6];
      6: dut.u_mask.g_lane[4].u_out_reg.data_q[0] = !dut.u_mask.g_lane[4].u_out_reg.data_q[0];
      7: dut.u_word_sum_reg.data_q[2] = !dut.u_word_sum_reg.data_q[2];
      8: dut.u_word_sum_delay_reg.parity_q[0] = !dut.u_word_sum_delay_reg.parity_q[0];
      default: dut.u_esum_acc_reg.data_q[4] = !dut.u_esum_acc_reg.data_q[4];
    endcase
  endtask

  // the slot whose word the register holds is suspect from that word on
  task automatic record_upset(input int unsigned stage);
    longint word_cycle;
    longint s;
    h_upset[cycle%History] = 1'b1;
    word_cycle = cycle - stage;
    s = (word_cycle - lock_cycle) / 4;
    if (s_injected_quarter[int'(s%History)] < 0) begin
      s_injected_quarter[int'(s%History)] = int'((word_cycle - lock_cycle) % 4);
    end
    s_injected_raw[int'(s%History)] = 1'b1;
  endtask

  // upsets, flipped just after an edge so the register holds them for one cycle
  task automatic upset_datapath(input int unsigned which);
    @(posedge clk);
    #2;
    flip_datapath(which);
    record_upset(stage_of(which));
  endtask

  // an upset while the register holds word q of slot s, whose neighbours must stay clean
  task automatic upset_word(input int unsigned which, input longint s, input int unsigned q);
    longint t;
    neighbor_slot[s-1] = 1'b1;
    neighbor_slot[s+1] = 1'b1;
    t = lock_cycle + 4 * s + q + stage_of(which);
    do begin
      @(posedge clk);
      #2;
    end while (cycle < t);
    check(cycle == t, $sformatf("upset of register %0d missed cycle %0d", which, t));
    flip_datapath(which);
    record_upset(stage_of(which));
    n_owner_upset++;
  endtask

  // the energy-sum output register, flipped while it is read
  task automatic upset_esum();
    longint s;
    do begin
      @(posedge clk);
      #2;
    end while (!esum_valid);
    dut.u_esum_reg.data_q[9] = !dut.u_esum_reg.data_q[9];
    h_upset[cycle%History] = 1'b1;
    s = (cycle - lock_cycle - 9) / 4;
    s_esum_injected[int'(s%History)] = 1'b1;
    s_injected_raw[int'(s%History)] = 1'b1;
  endtask

  // one copy of a triplicated register, repaired by the vote at the next edge
  task automatic upset_tmr(input int unsigned which);
    @(posedge clk);
    #2;
    case (which)
      0:  dut.u_input_ctrl.g_copy[0].value_q[0] = !dut.u_input_ctrl.g_copy[0].value_q[0];
      1:  dut.u_framing.g_copy[1].value_q[0] = !dut.u_framing.g_copy[1].value_q[0];
      2:  dut.u_side2.g_copy[2].value_q[1] = !dut.u_side2.g_copy[2].value_q[1];
      3:  dut.u_side3.g_copy[0].value_q[12] = !dut.u_side3.g_copy[0].value_q[12];
      4:  dut.u_side4.g_copy[1].value_q[0] = !dut.u_side4.g_copy[1].value_q[0];
      5:  dut.u_side5.g_copy[2].value_q[2] = !dut.u_side5.g_copy[2].value_q[2];
      6:  dut.u_slot_flags.g_copy[0].value_q[1] = !dut.u_slot_flags.g_copy[0].value_q[1];
      7:  dut.u_meta_first.g_copy[1].value_q[5] = !dut.u_meta_first.g_copy[1].value_q[5];
      8:  dut.u_meta_last.g_copy[2].value_q[0] = !dut.u_meta_last.g_copy[2].value_q[0];
      9:  dut.u_meta_pending.g_copy[0].value_q[1] = !dut.u_meta_pending.g_copy[0].value_q[1];
      10: dut.u_param_hit.g_copy[1].value_q[12] = !dut.u_param_hit.g_copy[1].value_q[12];
      11: begin
        dut.g_lane[3].u_lane.u_input_quarter.g_copy[0].value_q[1] =
            !dut.g_lane[3].u_lane.u_input_quarter.g_copy[0].value_q[1];
      end
      12, 13, 14: begin
        int unsigned b;
        b = $urandom_range(NumChannels - 1);
        case (which)
          12: begin
            dut.u_mask.u_dead_mask.g_copy[0].value_q[b] =
                !dut.u_mask.u_dead_mask.g_copy[0].value_q[b];
          end
          13: begin
            dut.u_mask.u_dead_mask.g_copy[1].value_q[b] =
                !dut.u_mask.u_dead_mask.g_copy[1].value_q[b];
          end
          default: begin
            dut.u_mask.u_dead_mask.g_copy[2].value_q[b] =
                !dut.u_mask.u_dead_mask.g_copy[2].value_q[b];
          end
        endcase
      end
      15: begin
        dut.u_mask.u_hold_quarter.g_copy[1].value_q[0] =
            !dut.u_mask.u_hold_quarter.g_copy[1].value_q[0];
      end
      default: begin
        dut.g_lane[7].u_lane.u_act_shift.g_copy[1].value_q[3] =
            !dut.g_lane[7].u_lane.u_act_shift.g_copy[1].value_q[3];
      end
    endcase
    h_mismatch[cycle%History] = 1'b1;
    n_tmr_upset++;
  endtask

  // the loop body of the main sequence, one slot with an upset in one of its cycles
  task automatic send_with_upset(input int unsigned which);
    word_t words[WordsPerFrame];
    for (int q = 0; q < WordsPerFrame; q++) words[q] = random_word(q);
    fork
      send_slot(SlotFrame, words);
      begin
        repeat ($urandom_range(3)) @(posedge clk);
        upset_datapath(which);
      end
    join
  endtask

  initial begin
    word_t words[WordsPerFrame];

    for (int i = 0; i < History; i++) begin
      s_injected_quarter[i] = -1;
      s_injected_raw[i] = 1'b0;
      s_esum_injected[i] = 1'b0;
      s_frame[i] = 1'b0;
    end
    for (int a = 0; a < CaptureWords; a++) begin
      reported[a] = 0;
      last_bad[a] = -100;
      bad[a] = 1'b0;
    end
    for (int k = 0; k < 32; k++) n_shift[k] = 0;
    cfg = '0;
    cfg.act_shift = ActShiftReset;
    param_wr = '0;
    write_taking = '0;
    fe_valid = 1'b0;
    fe_first = 1'b0;
    fe_data = '0;
    slot = '0;

    // reset, then load every capture word before lock
    repeat (4) step();
    rst_n = '1;
    repeat (3) step();
    load_random_params();
    while (write_queue.size() > 0) step();
    step();

    // words without a first flag do not lock the grid
    drive_valid = 1'b1;
    drive_first = 1'b0;
    repeat (5) step();
    check(lock_cycle < 0 && !act_valid && !lb_wr.valid, "no lock without a first word");
    drive_valid = 1'b0;
    repeat (2) step();

    // random traffic in the configuration state, then in the run state
    repeat (6) send_random(SlotFrame);
    drive_run = 1'b1;
    repeat (40) send_random(SlotFrame);

    // pedestal above every sample, and zero gain
    for (int c = 0; c < NumChannels; c++) begin
      queue_write(ParamPedestalBase + c, (c < 32) ? 4095 : 100);
      queue_write(ParamGainBase + c, (c < 32) ? 700 : 0);
    end
    settle();
    repeat (6) send_random(SlotFrame);

    // maximum gain with full-scale samples, and the full-scale energy sum
    for (int c = 0; c < NumChannels; c++) begin
      queue_write(ParamPedestalBase + c, 0);
      queue_write(ParamGainBase + c, 1023);
      queue_write(ParamZsThresholdBase + c, 0);
    end
    queue_write(ParamScaleAddr, 255);
    settle();
    for (int q = 0; q < WordsPerFrame; q++) words[q] = {LanesPerWord{SampleWidth'(FullScale)}};
    repeat (4) send_slot(SlotFrame, words);

    // threshold equal to the energy, and one above it
    for (int c = 0; c < NumChannels; c++) begin
      queue_write(ParamPedestalBase + c, 50);
      queue_write(ParamGainBase + c, 256 + c);
    end
    settle();
    for (int q = 0; q < WordsPerFrame; q++) begin
      for (int j = 0; j < LanesPerWord; j++) words[q][j] = SampleWidth'(200 + 17 * j + q);
    end
    for (int c = 0; c < NumChannels; c++) begin
      int unsigned e;
      e = energy_unsuppressed(200 + 17 * (c % LanesPerWord) + c / LanesPerWord, c);
      queue_write(ParamZsThresholdBase + c, (c % 2 == 0) ? e : e + 1);
    end
    settle();
    repeat (4) send_slot(SlotFrame, words);

    // every activation shift, with scale 255, 0 and random
    load_random_params();
    settle();
    for (int k = 0; k <= 24; k++) begin
      drive_act_shift = ShiftWidth'(k);
      queue_write(ParamScaleAddr, (k % 3 == 0) ? 0 : ((k % 3 == 1) ? 255 : $urandom_range(255)));
      repeat (5) send_random(SlotFrame);
    end
    drive_act_shift = ActShiftReset;
    queue_write(ParamScaleAddr, 200);
    settle();

    // Dead-channel masks: corners, edges, rows 1, 3 and 5 (lower neighbour in the next
    // word), rows 2, 4 and 6 (upper neighbour in the previous word), adjacent channels,
    // no live neighbour, whole rows, then random masks. The shift keeps activations
    // mostly below saturation.
    load_random_params();
    drive_act_shift = 16;
    settle();
    begin
      logic [NumChannels-1:0] masks[$];
      masks.push_back(mask_of('{0, 7, 56, 63}));
      masks.push_back(mask_of('{3, 60, 32, 31}));
      masks.push_back(mask_of('{10, 29, 46}));
      masks.push_back(mask_of('{17, 36, 51}));
      masks.push_back(mask_of('{27, 28, 13, 21, 40, 48}));
      masks.push_back(mask_of('{35, 27, 43, 34, 36}));
      masks.push_back(64'hFF << 24);
      masks.push_back(64'hFF | (64'hFF << 56));
      masks.push_back({8{8'h01}});
      masks.push_back({8{8'h80}});
      masks.push_back('1);
      for (int i = 0; i < 4; i++) masks.push_back(random_mask(8));
      for (int i = 0; i < 6; i++) masks.push_back({$urandom, $urandom});
      foreach (masks[i]) begin
        drive_dead_mask = masks[i];
        repeat (6) send_random(SlotFrame);
      end
    end
    drive_act_shift = ActShiftReset;
    settle();

    // framing faults
    for (int i = 0; i < 12; i++) begin
      send_random(slot_kind_e'(1 + (i % 5)));
      send_random(SlotFrame);
    end

    // parameter changes under traffic
    for (int i = 0; i < 20; i++) begin
      int unsigned a;
      a = $urandom_range(CaptureWords - 1);
      queue_write(a, (a < ParamGainBase) ? $urandom_range(300) : $urandom_range(2000));
      send_random(SlotFrame);
    end
    settle();

    // a bad parity bit in one word of each kind, reported and repaired
    begin
      int unsigned targets[4];
      targets = '{
          ParamPedestalBase + 5,
          ParamGainBase + 37,
          ParamZsThresholdBase + 63,
          ParamScaleAddr
      };
      foreach (targets[i]) begin
        int unsigned value;
        value = (targets[i] == ParamScaleAddr) ? 100 : 20 + i;
        reported[targets[i]] = 0;
        queue_write(targets[i], value, 1'b0);
        repeat (6) send_random(SlotFrame);
        check(reported[targets[i]] > 0, $sformatf("bad word %0d never reported", targets[i]));
        queue_write(targets[i], value, 1'b1);
        settle();
      end
    end

    // configuration state for one cycle at a time
    for (int i = 0; i < 8; i++) begin
      fork
        send_random(SlotFrame);
        begin
          repeat (i % 4) @(posedge clk);
          #3 drive_run = 1'b0;
          @(posedge clk);
          #3 drive_run = 1'b1;
        end
      join
      repeat (4) send_random(SlotFrame);
    end

    // upsets in datapath registers
    drive_dead_mask = random_mask(16);
    for (int i = 0; i < 20; i++) begin
      send_with_upset(i % 10);
      repeat (3) send_random(SlotFrame);
    end

    // Every register at words 0, 1 and 3 of a slot, with a masked channel in every row.
    // The activation register holds word 0 in the cycle after the previous slot's word 3.
    drive_dead_mask = '0;
    for (int r = 0; r < GridSize; r++) drive_dead_mask[r*GridSize+(r*3+1)%GridSize] = 1'b1;
    repeat (2) send_random(SlotFrame);
    for (int which = 0; which < 10; which++) begin
      for (int k = 0; k < 3; k++) begin
        longint s;
        check((cycle + 1 - lock_cycle) % 4 == 0, "targeted upset starts at a slot boundary");
        s = (cycle + 1 - lock_cycle) / 4 + 1;
        fork
          repeat (4) send_random(SlotFrame);
          upset_word(which, s, (k == 2) ? 3 : k);
        join
        send_random(SlotFrame);
      end
    end

    // the energy-sum register, read without an activation behind it
    for (int i = 0; i < 3; i++) begin
      fork
        repeat (3) send_random(SlotFrame);
        upset_esum();
      join
    end

    // one copy of each triplicated register, with a mask in use
    drive_dead_mask = random_mask(12);
    repeat (2) send_random(SlotFrame);
    for (int i = 0; i < 34; i++) begin
      fork
        repeat (2) send_random(SlotFrame);
        begin
          repeat ($urandom_range(5)) @(posedge clk);
          upset_tmr(i % 17);
        end
      join
    end

    // drain with idle slots
    repeat (4) send_random(SlotIdle);

    $display("checks %0d, activation values %0d, buffer words %0d, energy sums %0d, metadata %0d",
             checks, n_value, n_buffer, n_esum, n_meta);
    $display(
        "saturated %0d, pedestal above %0d, gain zero %0d, threshold equal %0d, suppressed %0d",
        n_saturated, n_pedestal_above, n_gain_zero, n_threshold_equal, n_suppressed);
    $display("scale 0 %0d, scale 255 %0d, activation saturated %0d, rounded up %0d", n_scale_zero,
             n_scale_full, n_act_saturated, n_rounded);
    $display("full-scale sums %0d", n_esum_full);
    $display("framing errors %0d, raw suspect config %0d parity %0d, act suspect parity %0d",
             n_framing_error, n_raw_suspect_config, n_raw_suspect_parity, n_act_suspect_parity);
    $display("clean suspect checks %0d, upset checks %0d", n_clean_suspect, n_upset);
    $display("targeted upsets %0d, clean neighbours act %0d raw %0d", n_owner_upset,
             n_neighbor_act, n_neighbor_raw);
    $display("masked values %0d, live neighbours 0-4: %0d %0d %0d %0d %0d", n_masked, n_live[0],
             n_live[1], n_live[2], n_live[3], n_live[4]);
    $display("lower neighbour in the next word %0d, upper in the previous %0d, masked energies %0d",
             n_lower_next, n_upper_previous, n_esum_masked);

    // every directed case must have been checked
    check(n_value > 0 && n_buffer > 0 && n_esum > 0 && n_meta > 0, "value checks ran");
    check(n_meta_unsync > 0 && n_meta_unsync < n_meta, $sformatf(
          "%0d of %0d metadata words unsynchronized", n_meta_unsync, n_meta));
    check(n_saturated > 0 && n_pedestal_above > 0 && n_gain_zero > 0, "calibration corners");
    check(n_threshold_equal > 0 && n_suppressed > 0, "threshold corners");
    check(n_scale_zero > 0 && n_scale_full > 0 && n_act_saturated > 0, "scale corners");
    check(n_rounded > 0, "rounding up checked");
    for (int k = 0; k <= 24; k++) check(n_shift[k] > 0, $sformatf("shift %0d checked", k));
    check(n_esum_full > 0, "full-scale energy sum checked");
    check(n_framing_error >= 12, "framing faults checked");
    check(n_raw_suspect_config > 0 && n_raw_suspect_parity > 0, "raw suspect checked");
    check(n_act_suspect_parity > 0 && n_clean_suspect > 0, "act suspect checked");
    check(n_upset > 0 && n_tmr_upset >= 34, "upsets checked");
    check(n_owner_upset == 30, "every targeted upset landed");
    check(n_neighbor_act == 2 * n_owner_upset && n_neighbor_raw == 2 * n_owner_upset,
          "both neighbours of every targeted upset checked clean");
    for (int n = 0; n <= 4; n++)
    check(n_live[n] > 0, $sformatf("masked with %0d live neighbours", n));
    for (int r = 0; r < GridSize; r++)
    check(n_masked_row[r] > 0, $sformatf("masked in row %0d", r));
    for (int e = 0; e < 4; e++) check(n_masked_edge[e] > 0, $sformatf("masked at edge %0d", e));
    check(n_lower_next > 0 && n_upper_previous > 0, "neighbours across words");
    check(n_esum_masked > 0, "masked energy left out of the sum");

    if (errors > 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED (%0d checks)", checks);
    $finish;
  end

endmodule
