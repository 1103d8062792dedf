`timescale 1ns / 1ps

module tb_decoder;
  import bz_pkg::*;

  localparam int unsigned MaxCycles = 400000;

  // cycles of a slot, counted from the cycle of its word 3
  localparam int unsigned ActCycle = 2;
  localparam int unsigned LatentsCycle = 13;
  localparam int unsigned HiddenCycle = 18;
  localparam int unsigned GridCycle = 21;
  localparam int unsigned CompareCycle = 27;
  localparam int unsigned ResponseCycle = 28;
  localparam int unsigned ThresholdWriteCycle = 22;
  localparam int unsigned SlotCycles = 4;

  // a broadcast write reaches the bank word two cycles later
  localparam int unsigned WriteVisible = 2;

  // entries of the activation delay, and the cycles from a word's write to the reads of
  // both rows and of the odd row alone into the output registers
  localparam int unsigned ActEntries = 20;
  localparam int unsigned ActWordRead = 18;
  localparam int unsigned ActOldRowRead = 19;

  localparam longint ErrMax = 64 * 255 * 255;
  localparam int unsigned RthrMask = (1 << RthrWidth) - 1;

  typedef enum {
    UpsetNone,
    UpsetActWord,
    UpsetActOldRow,
    UpsetActOut,
    UpsetSquare,
    UpsetStepSum,
    UpsetAcc,
    UpsetResult
  } upset_e;

  typedef struct {
    upset_e kind;
    int stage;
  } upset_t;

  typedef enum {
    ActRandom,
    ActZero,
    ActFull,
    ActNear
  } act_fill_e;

  typedef enum {
    LatentRandom,
    LatentHigh,
    LatentLow
  } latent_fill_e;

  typedef enum {
    ThresholdFixed,
    ThresholdTracked
  } threshold_e;

  typedef struct {
    int unsigned id;
    int unsigned base;
    int z[NumLatents];
    int a[NumChannels];
    int hidden[DenseInputs];
    int grid[NumChannels];
    longint err;
    bit upset;
    bit [NumThresholds-1:0] recon;
  } slot_t;

  typedef struct {
    int unsigned due;
    int unsigned addr;
    logic [ParamDataWidth-1:0] data;
    bit bad;
  } pending_t;

  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #1 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 50) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // dut
  bz_cfg_t cfg = '0;
  bz_dec_latents_t latents = '0;
  bz_dec_act_t act = '0;
  bz_param_wr_t param_wr = '0;
  bz_param_hit_t param_hit;
  bz_dec_rsp_t rsp;
  bz_events_t events;

  bz_decoder u_decoder (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .latents_i  (latents),
      .act_i      (act),
      .param_wr_i (param_wr),
      .param_hit_o(param_hit),
      .rsp_o      (rsp),
      .events_o   (events)
  );

  // decoder words as the banks hold them, and whether each fails parity
  logic [ParamDataWidth-1:0] words[DecParamWords];
  bit bad[DecParamWords];
  int unsigned bad_words = 0;
  pending_t pending[$];
  bz_param_wr_t write_queue[$];

  // schedules by cycle
  slot_t slots[int unsigned];
  int unsigned hidden_due[int unsigned];
  int unsigned grid_due[int unsigned];
  int unsigned compare_due[int unsigned];
  int unsigned response_due[int unsigned];
  bz_dec_act_t act_plan[int unsigned];
  bz_dec_latents_t latents_plan[int unsigned];
  bz_param_wr_t write_plan[int unsigned];
  upset_t upset_plan[int unsigned];
  int unsigned next_base = 0;
  int unsigned slots_sent = 0;
  int unsigned last_due = 0;

  // one copy of a triplicated register upset, outvoted and repaired at the next edge
  int unsigned tmr_due[int unsigned];
  int unsigned tmr_planned = 0;
  int unsigned tmr_seen = 0;

  // results seen
  int unsigned hits_seen[$];
  int unsigned parity_events = 0;
  int unsigned responses = 0;
  int unsigned suspect_responses = 0;
  int unsigned hidden_zero = 0;
  int unsigned hidden_full = 0;
  int unsigned hidden_inside = 0;
  int unsigned grid_zero = 0;
  int unsigned grid_full = 0;
  int unsigned grid_inside = 0;
  int unsigned err_max_seen = 0;
  int unsigned err_small = 0;
  int unsigned err_wide = 0;
  int unsigned recon_seen[NumThresholds][2] = '{default: 0};
  int unsigned threshold_at_err = 0;
  int unsigned threshold_below_err = 0;
  int unsigned err_compared[2] = '{default: 0};

  // reference arithmetic, from the formulas of the specification
  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int clamp_act(input longint value);
    if (value < 0) return 0;
    if (value > 255) return 255;
    return int'(value);
  endfunction

  function automatic int signed_word(input int unsigned addr, input int unsigned width);
    int value;
    value = int'(words[addr]) & ((1 << width) - 1);
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  function automatic int ew(input int n, input int k);
    return signed_word(DecWeightBase + 16 * n + k, WeightWidth);
  endfunction

  function automatic int eb(input int n);
    return signed_word(DecBiasBase + n, BiasWidth);
  endfunction

  function automatic int tw(input int f, input int u, input int v);
    return signed_word(DecConvWeightBase + 9 * f + 3 * u + v, WeightWidth);
  endfunction

  function automatic int tb();
    return signed_word(DecConvBiasAddr, BiasWidth);
  endfunction

  function automatic longint rthr(input int t);
    return longint'({words[DecRthrBase+2*t+1][7:0], words[DecRthrBase+2*t]});
  endfunction

  // decoder filters D and latents K of the shape
  function automatic int filters_in_use();
    return int'(cfg.shape.dec_filters) + 1;
  endfunction

  function automatic int latents_in_use();
    return int'(cfg.shape.latents) + 1;
  endfunction

  // whether the shape reads a decoder word
  function automatic bit shape_reads(input int unsigned addr);
    if (addr < DecBiasBase) begin
      return (addr - DecWeightBase) / 256 < filters_in_use() &&
          (addr - DecWeightBase) % NumLatents < latents_in_use();
    end
    if (addr < DecConvWeightBase) return (addr - DecBiasBase) / 16 < filters_in_use();
    if (addr < DecConvBiasAddr) return (addr - DecConvWeightBase) / 9 < filters_in_use();
    return 1'b1;
  endfunction

  function automatic int unsigned bad_read_words();
    int unsigned count;
    count = 0;
    if (bad_words == 0) return 0;
    foreach (bad[a]) if (bad[a] && shape_reads(a)) count++;
    return count;
  endfunction

  // h'[n] is 0 for n div 16 >= D, the latents from K on are 0 and the transposed
  // convolution sums over filters f < D
  function automatic void decode(ref slot_t s);
    longint sum;
    longint grid_sum[NumChannels];
    for (int n = 0; n < DenseInputs; n++) begin
      if (n / 16 >= filters_in_use()) begin
        s.hidden[n] = 0;
        continue;
      end
      sum = eb(n);
      for (int k = 0; k < latents_in_use(); k++) sum += longint'(ew(n, k)) * longint'(s.z[k]);
      if (sum >= (64'sd1 <<< (DecDenseAccWidth - 1)) ||
          sum < -(64'sd1 <<< (DecDenseAccWidth - 1))) begin
        $fatal(1, "model: dense sum %0d does not fit", sum);
      end
      s.hidden[n] = clamp_act(round_shift((sum < 0) ? 0 : sum, cfg.dec_dense_shift));
    end
    for (int p = 0; p < NumChannels; p++) grid_sum[p] = tb();
    for (int f = 0; f < filters_in_use(); f++) begin
      for (int i = 0; i < ConvOutSize; i++) begin
        for (int j = 0; j < ConvOutSize; j++) begin
          for (int u = 0; u < KernelSize; u++) begin
            for (int v = 0; v < KernelSize; v++) begin
              int r;
              int c;
              r = 2 * i - 1 + u;
              c = 2 * j - 1 + v;
              if (r >= 0 && c >= 0 && r < GridSize && c < GridSize) begin
                grid_sum[8*r+c] += longint'(tw(f, u, v)) * longint'(s.hidden[16*f+4*i+j]);
              end
            end
          end
        end
      end
    end
    for (int p = 0; p < NumChannels; p++) begin
      if (grid_sum[p] >= (64'sd1 <<< (DecConvAccWidth - 1)) ||
          grid_sum[p] < -(64'sd1 <<< (DecConvAccWidth - 1))) begin
        $fatal(1, "model: transposed convolution sum %0d does not fit", grid_sum[p]);
      end
      s.grid[p] = clamp_act(round_shift((grid_sum[p] < 0) ? 0 : grid_sum[p], cfg.dec_conv_shift));
    end
  endfunction

  function automatic longint error_of(input slot_t s);
    longint err;
    err = 0;
    for (int c = 0; c < NumChannels; c++)
    err += longint'((s.a[c] - s.grid[c]) * (s.a[c] - s.grid[c]));
    return err;
  endfunction

  // stimulus drivers, one write per cycle, planned writes first
  always @(negedge clk) begin
    if (act_plan.exists(cycle)) begin
      act = act_plan[cycle];
      act_plan.delete(cycle);
    end else begin
      act.valid = 1'b0;
      act.quarter = PhaseWidth'($urandom);
      act.act = {$urandom, $urandom, $urandom, $urandom};
    end

    if (latents_plan.exists(cycle)) begin
      latents = latents_plan[cycle];
      latents_plan.delete(cycle);
    end else begin
      latents.valid   = 1'b0;
      latents.latents = {$urandom, $urandom, $urandom};
    end

    if (write_plan.exists(cycle)) begin
      param_wr = write_plan[cycle];
      write_plan.delete(cycle);
    end else if (write_queue.size() > 0) begin
      param_wr = write_queue.pop_front();
    end else begin
      param_wr = '{
          valid: 1'b0,
          addr: ParamAddrWidth'($urandom),
          data: ParamDataWidth'($urandom),
          parity: 1'($urandom)
      };
    end
    if (param_wr.valid) begin
      pending.push_back(
          '{due: cycle + WriteVisible, addr: int'(param_wr.addr), data: param_wr.data,
          bad: param_wr.parity != map_parity(DecoderMap, param_wr.addr, param_wr.data)});
    end

    if (upset_plan.exists(cycle)) begin
      upset(upset_plan[cycle]);
      upset_plan.delete(cycle);
    end
  end

  // register upsets
  `define FLIP(path) begin \
    int unsigned bit_index; \
    bit_index = $urandom_range($bits(path) - 1); \
    path[bit_index] = ~path[bit_index]; \
  end

  `define FLIP_COPY(register, copy) begin \
    case (copy) \
      0: `FLIP(register.g_copy[0].value_q) \
      1: `FLIP(register.g_copy[1].value_q) \
      default: `FLIP(register.g_copy[2].value_q) \
    endcase \
  end

  `define FLIP_ACT(entry) entry: begin \
    if (row == 0) `FLIP(u_decoder.u_act_delay.g_entry[entry].g_row[0].u_row.data_q) \
    else `FLIP(u_decoder.u_act_delay.g_entry[entry].g_row[1].u_row.data_q) \
  end

  task automatic flip_act(input int unsigned entry, input int unsigned row);
    case (entry)
      `FLIP_ACT(0)
      `FLIP_ACT(1)
      `FLIP_ACT(2)
      `FLIP_ACT(3)
      `FLIP_ACT(4)
      `FLIP_ACT(5)
      `FLIP_ACT(6)
      `FLIP_ACT(7)
      `FLIP_ACT(8)
      `FLIP_ACT(9)
      `FLIP_ACT(10)
      `FLIP_ACT(11)
      `FLIP_ACT(12)
      `FLIP_ACT(13)
      `FLIP_ACT(14)
      `FLIP_ACT(15)
      `FLIP_ACT(16)
      `FLIP_ACT(17)
      `FLIP_ACT(18)
      `FLIP_ACT(19)
      default: $fatal(1, "no activation entry %0d", entry);
    endcase
  endtask

  // The activation delay writes entry e in the cycle its pointer reads e, and the pointer
  // steps by one in every cycle, so the word written `stage` cycles ago is found by
  // counting back from the pointer. Either row of a word is still to be read up to stage
  // 18, and only the odd row at stage 19. The output register of the even row is used in
  // every step.
  task automatic upset(input upset_t target);
    int unsigned written;
    written = (int'(u_decoder.u_act_delay.write_entry) + ActEntries - target.stage) % ActEntries;
    case (target.kind)
      UpsetActWord: flip_act(written, $urandom_range(1));
      UpsetActOldRow: flip_act(written, 1);
      UpsetActOut: `FLIP(u_decoder.u_act_delay.g_out[1].u_out_reg.data_q)
      UpsetSquare: `FLIP(u_decoder.u_error.u_square_reg.data_q)
      UpsetStepSum: `FLIP(u_decoder.u_error.u_step_sum_reg.data_q)
      UpsetAcc: `FLIP(u_decoder.u_error.u_acc_reg.data_q)
      UpsetResult: `FLIP(u_decoder.u_error.u_result_reg.data_q)
      default: ;
    endcase
  endtask

  task automatic tmr_upsets(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned copy;
      repeat ($urandom_range(3, 20)) @(negedge clk);
      copy = $urandom_range(2);
      // the registers in turn, so that a call of five or more upsets each of them
      case (n % 5)
        0: `FLIP_COPY(u_decoder.u_hit, copy)
        1: `FLIP_COPY(u_decoder.u_error.u_acc_ctl, copy)
        2: `FLIP_COPY(u_decoder.u_error.u_result_ctl, copy)
        3: `FLIP_COPY(u_decoder.u_act_delay.u_write_entry, copy)
        default: `FLIP_COPY(u_decoder.u_error.g_threshold[1].u_high_bank.u_select, copy)
      endcase
      tmr_due[cycle] = 1;
      tmr_planned++;
    end
  endtask

  // the cycle in which an upset of each kind hits slot data of step or word `stage`
  function automatic int unsigned upset_cycle(input int unsigned base, input upset_t target,
                                              input int word);
    case (target.kind)
      UpsetActWord: return base + ActCycle + word + target.stage;
      UpsetActOldRow: return base + ActCycle + word + target.stage;
      UpsetActOut: return base + GridCycle + word;
      UpsetSquare: return base + GridCycle + 1 + word;
      UpsetStepSum: return base + GridCycle + 2 + word;
      UpsetAcc: return base + GridCycle + 3 + word;
      default: return base + ResponseCycle;
    endcase
  endfunction

  // one slot at cycle 0 = base
  task automatic plan_slot(input int unsigned base, input latent_fill_e latent_fill,
                           input act_fill_e act_fill, input threshold_e threshold,
                           input upset_t target);
    slot_t s;
    bz_dec_latents_t latents_word;
    s.id   = slots_sent++;
    s.base = base;
    for (int k = 0; k < NumLatents; k++) begin
      case (latent_fill)
        LatentHigh: s.z[k] = 31;
        LatentLow: s.z[k] = -32;
        default: s.z[k] = int'($urandom_range(63)) - 32;
      endcase
      // the encoder sends 0 for the latents past the shape
      if (k >= latents_in_use()) s.z[k] = 0;
    end
    decode(s);
    for (int c = 0; c < NumChannels; c++) begin
      case (act_fill)
        ActZero: s.a[c] = 0;
        ActFull: s.a[c] = 255;
        ActNear: s.a[c] = clamp_act(s.grid[c] + int'($urandom_range(6)) - 3);
        default: s.a[c] = $urandom_range(255);
      endcase
    end
    s.err = error_of(s);
    s.upset = target.kind != UpsetNone;
    s.recon = '0;
    slots[s.id] = s;

    for (int q = 0; q < WordsPerFrame; q++) begin
      bz_dec_act_t word;
      word.valid   = 1'b1;
      word.quarter = PhaseWidth'(q);
      for (int l = 0; l < LanesPerWord; l++) word.act[l] = ActWidth'(s.a[16*q+l]);
      act_plan[base+ActCycle+q] = word;
    end
    latents_word.valid = 1'b1;
    for (int k = 0; k < NumLatents; k++) latents_word.latents[k] = LatentWidth'(s.z[k]);
    latents_plan[base+LatentsCycle] = latents_word;

    for (int i = 0; i < ConvOutSize; i++) begin
      hidden_due[base+HiddenCycle+i] = s.id;
      grid_due[base+GridCycle+i] = s.id;
    end
    compare_due[base+CompareCycle]   = s.id;
    response_due[base+ResponseCycle] = s.id;
    if (base + ResponseCycle > last_due) last_due = base + ResponseCycle;

    // each threshold just below or at the error, or anywhere
    if (threshold == ThresholdTracked) begin
      for (int t = 0; t < NumThresholds; t++) begin
        longint value;
        int unsigned choice;
        choice = $urandom_range(4);
        if (choice < 2 && s.err > 0) begin
          value = s.err - 1;
          threshold_below_err++;
        end else if (choice < 4) begin
          value = s.err;
          threshold_at_err++;
        end else begin
          value = longint'($urandom_range(RthrMask));
        end
        plan_write(base + ThresholdWriteCycle + 2 * t, DecRthrBase + 2 * t, ParamDataWidth'(value));
        plan_write(base + ThresholdWriteCycle + 2 * t + 1, DecRthrBase + 2 * t + 1, pad(
                   int'(value >> 16), 8));
      end
    end

    if (target.kind != UpsetNone) begin
      int word;
      case (target.kind)
        UpsetActWord: word = $urandom_range(WordsPerFrame - 1);
        UpsetActOldRow: word = $urandom_range(WordsPerFrame - 2);
        UpsetResult: word = 0;
        default: word = $urandom_range(ConvOutSize - 1);
      endcase
      upset_plan[upset_cycle(base, target, word)] = target;
    end
  endtask

  task automatic plan_write(input int unsigned at, input int unsigned addr,
                            input logic [ParamDataWidth-1:0] data);
    write_plan[at] = '{
        valid: 1'b1,
        addr: ParamAddrWidth'(addr),
        data: data,
        parity: map_parity(DecoderMap, ParamAddrWidth'(addr), data)
    };
  endtask

  // upper bits beyond a word's width are stored but never used, so fill them randomly
  function automatic logic [ParamDataWidth-1:0] pad(input int value, input int unsigned width);
    logic [ParamDataWidth-1:0] data;
    data = ParamDataWidth'($urandom);
    for (int b = 0; b < width; b++) data[b] = value[b];
    return data;
  endfunction

  task automatic wait_writes();
    while (write_queue.size() > 0 || pending.size() > 0 || write_plan.size() > 0) begin
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
  endtask

  task automatic write_word(input int unsigned addr, input int value, input int unsigned width,
                            input bit corrupt = 1'b0);
    bz_param_wr_t word;
    word.valid  = 1'b1;
    word.addr   = ParamAddrWidth'(addr);
    word.data   = pad(value, width);
    word.parity = map_parity(DecoderMap, word.addr, word.data) ^ corrupt;
    write_queue.push_back(word);
  endtask

  // word fills
  typedef enum {
    FillTypical,
    FillWide,
    FillSmall,
    FillMax,
    FillMin,
    FillSplit
  } fill_e;

  function automatic int draw(input fill_e fill, input int unsigned width, input int n,
                              input int typical);
    int high;
    high = (1 << (width - 1)) - 1;
    case (fill)
      FillWide:  return int'($urandom_range(2 * high + 1)) - high - 1;
      FillSmall: return int'($urandom_range(16)) - 8;
      FillMax:   return high;
      FillMin:   return -high - 1;
      FillSplit: return (n % 2 == 0) ? high : -high - 1;
      default:   return int'($urandom_range(2 * typical)) - typical;
    endcase
  endfunction

  task automatic load_words(input fill_e fill);
    for (int n = 0; n < DenseInputs; n++) begin
      for (int k = 0; k < NumLatents; k++) begin
        write_word(DecWeightBase + 16 * n + k, draw(fill, WeightWidth, n, 128), WeightWidth);
      end
    end
    for (int n = 0; n < DenseInputs; n++) begin
      write_word(DecBiasBase + n, draw(fill, BiasWidth, n, 4096), BiasWidth);
    end
    for (int w = 0; w < NumFilters * KernelSize * KernelSize; w++) begin
      write_word(DecConvWeightBase + w, draw(fill, WeightWidth, w / 9, 128), WeightWidth);
    end
    write_word(DecConvBiasAddr, draw(fill, BiasWidth, 0, 4096), BiasWidth);
    for (int t = 0; t < NumThresholds; t++) set_threshold(t, $urandom_range(ErrMax));
    wait_writes();
  endtask

  task automatic set_threshold(input int t, input longint value);
    write_word(DecRthrBase + 2 * t, int'(value & 16'hFFFF), 16);
    write_word(DecRthrBase + 2 * t + 1, int'(value >> 16), 8);
  endtask

  // settings change only between slots, as they do outside the run state
  task automatic set_shifts(input int dense_shift, input int conv_shift);
    drain();
    @(negedge clk);
    cfg.dec_dense_shift = ShiftWidth'(dense_shift);
    cfg.dec_conv_shift  = ShiftWidth'(conv_shift);
    repeat (4) @(negedge clk);
  endtask

  task automatic set_enabled(input bit enabled);
    @(negedge clk);
    if (enabled) begin
      do cfg.anomaly_mode = 4'($urandom); while (cfg.anomaly_mode == '0);
    end else begin
      cfg.anomaly_mode = '0;
    end
  endtask

  task automatic run_slots(input int unsigned count, input int unsigned gap_max,
                           input latent_fill_e latent_fill, input act_fill_e act_fill,
                           input threshold_e threshold, input upset_e upset_kind = UpsetNone,
                           input int upset_stage = 0);
    int unsigned base;
    base = next_base;
    if (base < cycle + SlotCycles) base = cycle + SlotCycles;
    for (int unsigned s = 0; s < count; s++) begin
      upset_t target;
      target.kind  = (upset_kind != UpsetNone && s % 3 == 1) ? upset_kind : UpsetNone;
      target.stage = upset_stage;
      plan_slot(base, latent_fill, act_fill, threshold, target);
      base += SlotCycles * (1 + $urandom_range(gap_max));
    end
    next_base = base;
    drain();
  endtask

  task automatic drain();
    while (cycle <= last_due + 2) @(negedge clk);
    check(act_plan.size() == 0 && latents_plan.size() == 0 && response_due.size() == 0,
          "slots left over after drain");
  endtask

  // visible words, then the checks of the cycle
  always @(posedge clk) begin
    while (pending.size() > 0 && pending[0].due <= cycle) begin
      pending_t item;
      item = pending.pop_front();
      words[item.addr] = item.data;
      if (bad[item.addr] != item.bad) bad_words = item.bad ? bad_words + 1 : bad_words - 1;
      bad[item.addr] = item.bad;
    end

    if (compare_due.exists(cycle)) begin
      int unsigned id;
      id = compare_due[cycle];
      compare_due.delete(cycle);
      for (int t = 0; t < NumThresholds; t++) slots[id].recon[t] = slots[id].err > rthr(t);
    end

    if (rst_n == 3'b111) begin
      check_hidden();
      check_grid();
      check_response();
      check_quiet();
    end
  end

  task automatic check_hidden();
    bz_dec_hidden_t hidden;
    hidden = u_decoder.hidden;
    if (hidden_due.exists(cycle)) begin
      slot_t s;
      int row;
      s = slots[hidden_due[cycle]];
      hidden_due.delete(cycle);
      row = int'(cycle - s.base - HiddenCycle);
      check(
          hidden.valid && int'(hidden.row) == row, $sformatf(
          "slot %0d hidden row %0d missing (valid %0b row %0d)", s.id, row, hidden.valid, hidden.row
          ));
      for (int f = 0; f < NumFilters; f++) begin
        for (int j = 0; j < ConvOutSize; j++) begin
          int expected;
          expected = s.hidden[16*f+4*row+j];
          if (expected == 0) hidden_zero++;
          else if (expected == 255) hidden_full++;
          else hidden_inside++;
          check(int'(hidden.values[4*f+j]) == expected, $sformatf(
                "slot %0d h'[%0d] is %0d, expected %0d",
                s.id,
                16 * f + 4 * row + j,
                hidden.values[4*f+j],
                expected
                ));
        end
      end
    end else begin
      check(!hidden.valid, "hidden row without a slot");
    end
  endtask

  task automatic check_grid();
    bz_dec_grid_t grid;
    grid = u_decoder.grid;
    if (grid_due.exists(cycle)) begin
      slot_t s;
      int step;
      s = slots[grid_due[cycle]];
      grid_due.delete(cycle);
      step = int'(cycle - s.base - GridCycle);
      check(grid.valid && int'(grid.step) == step, $sformatf(
            "slot %0d grid step %0d missing (valid %0b step %0d)", s.id, step, grid.valid, grid.step
            ));
      for (int index = 0; index < DecRowsPerStep; index++) begin
        int r;
        bit complete;
        r = 2 * step - 1 + index;
        complete = (index == 1) || (index == 0 && step > 0) || (index == 2 && step == 3);
        for (int c = 0; c < GridSize; c++) begin
          int expected;
          expected = complete ? s.grid[8*r+c] : 0;
          if (complete) begin
            if (expected == 0) grid_zero++;
            else if (expected == 255) grid_full++;
            else grid_inside++;
          end
          check(int'(grid.rows[index][c]) == expected, $sformatf(
                "slot %0d step %0d row %0d column %0d is %0d, expected %0d",
                s.id,
                step,
                r,
                c,
                grid.rows[index][c],
                expected
                ));
        end
      end
    end else begin
      check(!grid.valid, "grid step without a slot");
    end
  endtask

  task automatic check_response();
    if (response_due.exists(cycle)) begin
      slot_t s;
      bit suspect;
      s = slots[response_due[cycle]];
      response_due.delete(cycle);
      responses++;
      suspect = decoder_enabled(cfg) && (s.upset || bad_read_words() > 0);
      check(rsp.valid, $sformatf("slot %0d response missing", s.id));
      check(rsp.suspect == suspect, $sformatf(
            "slot %0d suspect %0b, expected %0b", s.id, rsp.suspect, suspect));
      if (rsp.suspect) suspect_responses++;
      check(rsp.err == u_decoder.err_q, $sformatf(
            "slot %0d response err %0d, err_q %0d", s.id, rsp.err, u_decoder.err_q));
      if (!s.upset) begin
        check(longint'(u_decoder.err_q) == s.err, $sformatf(
              "slot %0d err %0d, expected %0d", s.id, u_decoder.err_q, s.err));
        // err goes out for the histogram whether the decoder is enabled or not
        check(longint'(rsp.err) == s.err, $sformatf(
              "slot %0d response err %0d, expected %0d", s.id, rsp.err, s.err));
        err_compared[decoder_enabled(cfg)]++;
        check(rsp.recon == s.recon, $sformatf(
              "slot %0d recon %b, expected %b (err %0d)", s.id, rsp.recon, s.recon, s.err));
        if (s.err == ErrMax) err_max_seen++;
        if (s.err < 65536) err_small++;
        else err_wide++;
        for (int t = 0; t < NumThresholds; t++) recon_seen[t][s.recon[t]]++;
      end
      slots.delete(s.id);
    end else begin
      check(!rsp.valid, "response without a slot");
    end
  endtask

  // reports and events of every cycle
  task automatic check_quiet();
    bz_events_t others;
    others = events;
    others.dec_parity_hit = 1'b0;
    others.tmr_mismatch = 1'b0;
    check(others == '0, $sformatf("event fields other than the decoder's: %h", others));
    check(events.tmr_mismatch == tmr_due.exists(cycle), $sformatf(
          "tmr mismatch %0b, expected %0b", events.tmr_mismatch, tmr_due.exists(cycle)));
    if (tmr_due.exists(cycle)) begin
      tmr_due.delete(cycle);
      tmr_seen++;
    end
    if (!decoder_enabled(cfg)) begin
      check(!param_hit.valid, "parity report while disabled");
      check(!rsp.suspect, "suspect while disabled");
      check(!events.dec_parity_hit, "parity event while disabled");
    end
    if (events.dec_parity_hit) parity_events++;
    if (param_hit.valid) hits_seen.push_back(int'(param_hit.addr));
  endtask

  task automatic expect_hits(input int unsigned addr, input string what);
    bit found;
    bit other;
    found = 1'b0;
    other = 1'b0;
    foreach (hits_seen[i]) begin
      if (hits_seen[i] == addr) found = 1'b1;
      else other = 1'b1;
    end
    check(found, $sformatf("%s: no parity report of word %0d", what, addr));
    check(!other, $sformatf("%s: parity report of another word", what));
    check(parity_events > 0, $sformatf("%s: no parity event", what));
    hits_seen.delete();
    parity_events = 0;
  endtask

  task automatic expect_no_hits(input string what);
    check(hits_seen.size() == 0, $sformatf(
          "%s: %0d unexpected parity reports", what, hits_seen.size()));
    check(parity_events == 0, $sformatf("%s: %0d unexpected parity events", what, parity_events));
    hits_seen.delete();
    parity_events = 0;
  endtask

  // shape changes only between slots, as settings do
  task automatic set_shape(input int filters, input int latents_count);
    drain();
    @(negedge clk);
    cfg.shape.dec_filters = FilterCountWidth'(filters - 1);
    cfg.shape.latents = LatentCountWidth'(latents_count - 1);
    cfg.shape.conv_stride = 1'($urandom);
    cfg.shape.conv_filters = FilterCountWidth'($urandom);
    repeat (4) @(negedge clk);
  endtask

  // words read by the shape with good parity, the rest random with random parity
  task automatic load_shape_words();
    for (int unsigned a = 0; a < DecParamWords; a++) begin
      int unsigned width;
      width = map_width(DecoderMap, ParamAddrWidth'(a));
      if (a >= DecRthrBase) continue;
      if (shape_reads(a)) begin
        write_word(a, draw(FillTypical, width, 0, (width == BiasWidth) ? 4096 : 128), width);
      end else begin
        write_word(a, $urandom, width, 1'($urandom));
      end
    end
    for (int t = 0; t < NumThresholds; t++) set_threshold(t, $urandom_range(ErrMax));
    wait_writes();
    hits_seen.delete();
    parity_events = 0;
  endtask

  // datapath registers of dense group 7 and filter 7, out of use below eight filters
  int unsigned unused_upsets_done = 0;

  task automatic unused_upsets(input int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      repeat ($urandom_range(4, 12)) @(negedge clk);
      case (n % 6)
        0: `FLIP(u_decoder.u_dense.g_group[7].u_group.u_latent_reg.data_q)
        1: `FLIP(u_decoder.u_dense.g_group[7].u_group.u_product_reg.data_q)
        2: `FLIP(u_decoder.u_dense.g_group[7].u_group.u_sum_reg.data_q)
        3: `FLIP(u_decoder.u_dense.g_group[7].u_group.u_hidden_reg.data_q)
        4: `FLIP(u_decoder.u_tconv.g_filter[7].u_filter.g_products[1].u_products_reg.data_q)
        default: `FLIP(u_decoder.u_tconv.g_filter[7].u_filter.g_products[3].u_products_reg.data_q)
      endcase
      unused_upsets_done++;
    end
  endtask

  // one copy of a local shape copy, outvoted like any triplicated register
  localparam int unsigned ShapeTmrUpsets = 9;
  int unsigned shape_tmr_seen = 0;

  task automatic shape_tmr_upset();
    int unsigned copy;
    int unsigned seen_before;
    copy = $urandom_range(2);
    seen_before = tmr_seen;
    @(negedge clk);
    if ($urandom_range(1) == 0) `FLIP_COPY(u_decoder.u_dense.g_group[3].u_group.u_shape, copy)
    else `FLIP_COPY(u_decoder.u_tconv.g_filter[5].u_filter.u_shape, copy)
    tmr_due[cycle] = 1;
    tmr_planned++;
    repeat (2) @(negedge clk);
    if (tmr_seen == seen_before + 1) shape_tmr_seen++;
  endtask

  int unsigned suspect_before;
  int unsigned flagged_before;

  initial begin
    int unsigned corrupt_addr[6];
    string corrupt_name[6];

    cfg.dec_dense_shift = ShiftWidth'(6);
    cfg.dec_conv_shift  = ShiftWidth'(8);
    cfg.shape = ShapeReset;
    foreach (bad[a]) bad[a] = 1'b0;
    foreach (words[a]) words[a] = '0;
    repeat (4) @(negedge clk);
    rst_n = '1;
    repeat (4) @(negedge clk);

    // every word loaded with good parity, then slots with thresholds at their errors
    set_enabled(1'b1);
    load_words(FillTypical);
    expect_no_hits("loading");
    run_slots(200, 0, LatentRandom, ActRandom, ThresholdTracked);
    run_slots(100, 0, LatentRandom, ActNear, ThresholdTracked);
    fork
      run_slots(60, 2, LatentRandom, ActRandom, ThresholdTracked);
      tmr_upsets(10);
    join
    check(suspect_responses == 0, "suspect with clean words");
    expect_no_hits("clean slots");

    // other fills and shifts, slots with gaps
    for (int trial = 0; trial < 12; trial++) begin
      fill_e fill;
      int dense_shift;
      int conv_shift;
      fill = fill_e'(trial % 3);
      case (trial % 4)
        0: begin
          dense_shift = 0;
          conv_shift  = $urandom_range(12);
        end
        1: begin
          dense_shift = $urandom_range(4, 9);
          conv_shift  = 0;
        end
        2: begin
          dense_shift = 31;
          conv_shift  = 31;
        end
        default: begin
          dense_shift = $urandom_range(31);
          conv_shift  = $urandom_range(31);
        end
      endcase
      if (fill == FillSmall) dense_shift = dense_shift % 4;
      set_shifts(dense_shift, conv_shift);
      load_words(fill);
      run_slots(30, 3, LatentRandom, ActRandom, (trial % 2) ? ThresholdTracked : ThresholdFixed);
      run_slots(10, 0, LatentRandom, ActNear, ThresholdTracked);
    end
    expect_no_hits("fills and shifts");

    // both clamps and the largest error
    set_shifts(0, 0);
    load_words(FillMax);
    run_slots(6, 0, LatentHigh, ActZero, ThresholdTracked);
    load_words(FillMin);
    run_slots(6, 0, LatentHigh, ActFull, ThresholdTracked);
    run_slots(6, 1, LatentLow, ActRandom, ThresholdTracked);
    load_words(FillSplit);
    run_slots(6, 0, LatentHigh, ActRandom, ThresholdTracked);
    run_slots(6, 0, LatentLow, ActRandom, ThresholdTracked);
    check(suspect_responses == 0, "suspect with clean words");
    expect_no_hits("full scale");

    // disabled, words of every kind with bad parity and upsets report nothing
    set_shifts(6, 8);
    load_words(FillTypical);
    set_enabled(1'b0);
    corrupt_addr = '{
        DecWeightBase + $urandom_range(2047),
        DecBiasBase + $urandom_range(127),
        DecConvWeightBase + $urandom_range(71),
        DecConvBiasAddr,
        DecRthrBase + 2 * $urandom_range(1),
        DecRthrBase + 2 * $urandom_range(1) + 1
    };
    corrupt_name = '{"EW", "EB", "TW", "TB", "RTHR low", "RTHR high"};
    for (int w = 0; w < 6; w++) begin
      write_word(corrupt_addr[w], int'(words[corrupt_addr[w]]), map_width(
                 DecoderMap, ParamAddrWidth'(corrupt_addr[w])), 1'b1);
    end
    wait_writes();
    check(bad_words == 6, $sformatf("%0d words bad, expected 6", bad_words));
    fork
      run_slots(30, 0, LatentRandom, ActRandom, ThresholdFixed);
      tmr_upsets(6);
    join
    run_slots(12, 0, LatentRandom, ActRandom, ThresholdFixed, UpsetActWord, 9);
    run_slots(12, 0, LatentRandom, ActRandom, ThresholdFixed, UpsetAcc);
    check(suspect_responses == 0, "suspect while disabled");
    expect_no_hits("disabled with bad words");

    // enabled, the same words flag every slot
    set_enabled(1'b1);
    flagged_before = suspect_responses;
    suspect_before = responses;
    run_slots(30, 0, LatentRandom, ActRandom, ThresholdFixed);
    check(suspect_responses - flagged_before == responses - suspect_before,
          "a slot not flagged with bad words");
    check(parity_events > 0, "no parity events with bad words");
    foreach (hits_seen[i]) begin
      check(bad[hits_seen[i]], $sformatf("report of good word %0d", hits_seen[i]));
    end
    hits_seen.delete();
    parity_events = 0;

    // disabled again in mid-traffic: silent from the first disabled cycle
    fork
      run_slots(20, 0, LatentRandom, ActRandom, ThresholdFixed);
      begin
        repeat (37) @(negedge clk);
        cfg.anomaly_mode = '0;
      end
    join
    hits_seen.delete();
    parity_events = 0;

    // one bad word at a time, reported with its own address
    set_enabled(1'b1);
    for (int w = 0; w < 6; w++) begin
      write_word(corrupt_addr[w], int'(words[corrupt_addr[w]]), map_width(
                 DecoderMap, ParamAddrWidth'(corrupt_addr[w])));
    end
    wait_writes();
    hits_seen.delete();
    parity_events = 0;
    check(bad_words == 0, "words left bad");
    for (int w = 0; w < 6; w++) begin
      write_word(corrupt_addr[w], int'(words[corrupt_addr[w]]), map_width(
                 DecoderMap, ParamAddrWidth'(corrupt_addr[w])), 1'b1);
      wait_writes();
      flagged_before = suspect_responses;
      suspect_before = responses;
      run_slots(6, 1, LatentRandom, ActRandom, ThresholdFixed);
      check(suspect_responses - flagged_before == responses - suspect_before, $sformatf(
            "bad %s word: a slot not flagged", corrupt_name[w]));
      expect_hits(corrupt_addr[w], corrupt_name[w]);
      write_word(corrupt_addr[w], int'(words[corrupt_addr[w]]), map_width(
                 DecoderMap, ParamAddrWidth'(corrupt_addr[w])));
      wait_writes();
      hits_seen.delete();
      parity_events = 0;
    end

    // upsets in the activation delay and the error stage flag their own slot only
    for (int trial = 0; trial < 3; trial++) begin
      int stages[5] = '{1, 2, 9, ActWordRead - 1, ActWordRead};
      foreach (stages[k]) begin
        suspect_before = suspect_responses;
        run_slots(9, 0, LatentRandom, ActRandom, ThresholdFixed, UpsetActWord, stages[k]);
        check(suspect_responses - suspect_before == 3, $sformatf(
              "activation word %0d cycles after its write: %0d slots flagged, expected 3",
              stages[k],
              suspect_responses - suspect_before
              ));
      end
      for (upset_e kind = UpsetActOldRow; kind <= UpsetResult; kind = upset_e'(int'(kind) + 1)) begin
        suspect_before = suspect_responses;
        run_slots(9, 0, LatentRandom, ActRandom, ThresholdFixed, kind,
                  kind == UpsetActOldRow ? ActOldRowRead : 0);
        check(suspect_responses - suspect_before == 3, $sformatf(
              "%s: %0d slots flagged, expected 3", kind.name(), suspect_responses - suspect_before
              ));
      end
      check(parity_events > 0, "no parity events for upsets");
      check(hits_seen.size() == 0, "parity report for a register upset");
      hits_seen.delete();
      parity_events = 0;
    end

    // Shapes: words that the shape does not read hold random values, half of them with bad
    // parity, and the registers of dense group 7 and filter 7 are upset while they are out of
    // use. Neither changes a result or raises a flag. A bad word that the shape reads flags
    // every slot and is reported at its own address.
    set_shifts(6, 8);
    set_enabled(1'b1);
    begin
      int shape_filters[3] = '{1, 4, 8};
      int shape_latents[3] = '{1, 8, 16};
      int unsigned shape_responses = 0;
      foreach (shape_filters[a]) begin
        foreach (shape_latents[b]) begin
          int unsigned read_addr[3];
          string read_name[3];
          set_shape(shape_filters[a], shape_latents[b]);
          shape_tmr_upset();
          load_shape_words();
          check(bad_read_words() == 0, "bad word read by the shape after the load");
          suspect_before = suspect_responses;
          flagged_before = responses;
          if (shape_filters[a] < NumFilters) begin
            fork
              run_slots(16, 1, LatentRandom, ActRandom, ThresholdTracked);
              unused_upsets(12);
            join
          end else begin
            run_slots(16, 1, LatentRandom, ActRandom, ThresholdTracked);
          end
          run_slots(4, 0, LatentRandom, ActNear, ThresholdTracked);
          shape_responses += responses - flagged_before;
          check(suspect_responses == suspect_before, $sformatf(
                "D %0d K %0d: %0d slots flagged by unread words or unused registers",
                shape_filters[a], shape_latents[b], suspect_responses - suspect_before));
          expect_no_hits($sformatf("D %0d K %0d", shape_filters[a], shape_latents[b]));

          read_addr = '{
              DecWeightBase + 256 * $urandom_range(shape_filters[a] - 1) +
                  16 * $urandom_range(15) + $urandom_range(shape_latents[b] - 1),
              DecBiasBase + 16 * $urandom_range(shape_filters[a] - 1) + $urandom_range(15),
              DecConvWeightBase + 9 * $urandom_range(shape_filters[a] - 1) + $urandom_range(8)
          };
          read_name = '{"EW", "EB", "TW"};
          for (int w = 0; w < 3; w++) begin
            write_word(read_addr[w], int'(words[read_addr[w]]), map_width(
                       DecoderMap, ParamAddrWidth'(read_addr[w])), 1'b1);
            wait_writes();
            flagged_before = suspect_responses;
            suspect_before = responses;
            run_slots(4, 1, LatentRandom, ActRandom, ThresholdFixed);
            check(suspect_responses - flagged_before == responses - suspect_before, $sformatf(
                  "D %0d K %0d, bad read %s word: a slot not flagged", shape_filters[a],
                  shape_latents[b], read_name[w]));
            expect_hits(read_addr[w], $sformatf("D %0d K %0d, %s", shape_filters[a],
                                                shape_latents[b], read_name[w]));
            write_word(read_addr[w], int'(words[read_addr[w]]), map_width(
                       DecoderMap, ParamAddrWidth'(read_addr[w])));
            wait_writes();
            hits_seen.delete();
            parity_events = 0;
          end
        end
      end
      $display("shapes: %0d responses, %0d upsets of unused registers, %0d shape copy upsets",
               shape_responses, unused_upsets_done, shape_tmr_seen);
      check(shape_responses == 9 * 20, $sformatf("%0d responses in the shapes", shape_responses));
      check(unused_upsets_done == 6 * 12, $sformatf(
            "%0d upsets of unused registers", unused_upsets_done));
      check(shape_tmr_seen == ShapeTmrUpsets, $sformatf(
            "%0d mismatches of the shape copies seen", shape_tmr_seen));
      set_shape(NumFilters, NumLatents);
      load_words(FillTypical);
    end

    // the cases the sections above aim at did occur
    check(responses == slots_sent, $sformatf("%0d responses for %0d slots", responses, slots_sent));
    check(tmr_planned == 16 + ShapeTmrUpsets && tmr_seen == tmr_planned, $sformatf(
          "%0d tmr mismatches seen for %0d upsets", tmr_seen, tmr_planned));
    check(hidden_zero > 1000 && hidden_full > 1000 && hidden_inside > 5000, $sformatf(
          "h' at 0, at 255 and inside: %0d, %0d, %0d", hidden_zero, hidden_full, hidden_inside));
    check(grid_zero > 1000 && grid_full > 1000 && grid_inside > 5000, $sformatf(
          "x' at 0, at 255 and inside: %0d, %0d, %0d", grid_zero, grid_full, grid_inside));
    check(err_max_seen >= 6, $sformatf("largest error seen %0d times", err_max_seen));
    check(err_small > 50 && err_wide > 200, $sformatf(
          "errors below and above 16 bits: %0d, %0d", err_small, err_wide));
    for (int t = 0; t < NumThresholds; t++) begin
      check(recon_seen[t][0] > 100 && recon_seen[t][1] > 100, $sformatf(
            "recon bit %0d clear and set: %0d, %0d", t, recon_seen[t][0], recon_seen[t][1]));
    end
    check(threshold_at_err > 100 && threshold_below_err > 100, $sformatf(
          "thresholds at and just below the error: %0d, %0d", threshold_at_err, threshold_below_err
          ));
    check(err_compared[0] > 50 && err_compared[1] > 50, $sformatf(
          "response err compared %0d times disabled, %0d enabled", err_compared[0],
          err_compared[1]));

    $display("h' at 0, at 255 and inside: %0d, %0d, %0d", hidden_zero, hidden_full, hidden_inside);
    $display("x' at 0, at 255 and inside: %0d, %0d, %0d", grid_zero, grid_full, grid_inside);
    $display("errors: largest %0d, below 16 bits %0d, above %0d", err_max_seen, err_small,
             err_wide);
    $display("thresholds at the error %0d, just below %0d", threshold_at_err, threshold_below_err);
    $display("response err compared disabled %0d, enabled %0d", err_compared[0], err_compared[1]);
    $display("slots %0d, checks %0d, errors %0d", slots_sent, checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
