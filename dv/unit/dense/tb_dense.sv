`timescale 1ns / 1ps

module tb_dense;
  import bz_pkg::*;

  localparam int unsigned DenseLatency = 5;
  localparam int unsigned ScorerLatency = 5;
  localparam int unsigned MaxCycles = 300000;
  localparam int unsigned DrainCycles = DenseLatency + ScorerLatency + 4;

  typedef logic [ActWidth-1:0] frame_t[DenseInputs];

  typedef struct {
    int unsigned id;
    int unsigned due;
    bit check_values;
    bit suspect;
    bit scorer_upset;
    int width;
    int latents[NumLatents];
    longint esum_raw;
    int esum_shift;
  } dense_expect_t;

  typedef struct {
    int unsigned id;
    int unsigned due;
    bit check_values;
    bit suspect;
    int latents[NumLatents];
    longint score;
    bit [NumThresholds-1:0] anomaly;
    int esum;
  } score_expect_t;

  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned slots_sent = 0;
  int unsigned dense_results = 0;
  int unsigned score_results = 0;
  int unsigned latents_high = 0;
  int unsigned latents_low = 0;
  int unsigned latents_inside = 0;
  int unsigned anomaly_seen[4] = '{default: 0};
  int unsigned wide_scores = 0;
  int unsigned width_slots[LatentWidth+1] = '{default: 0};
  int unsigned width_high[LatentWidth+1] = '{default: 0};
  int unsigned width_low[LatentWidth+1] = '{default: 0};
  int unsigned width_over_high[LatentWidth+1] = '{default: 0};
  int unsigned width_over_low[LatentWidth+1] = '{default: 0};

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
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // stimulus
  logic [ConvRowOutputs-1:0][ActWidth-1:0] row_data = '0;
  logic [$clog2(ConvOutSize)-1:0] row_index = '0;
  logic row_valid = 1'b0;
  logic row_suspect = 1'b0;
  bz_cfg_t cfg = '0;
  bz_param_wr_t param_wr = '0;
  logic [EsumRawWidth-1:0] esum_raw = '0;

  // dut
  bz_param_hit_t dense_hit;
  bz_param_hit_t scorer_hit;
  logic [NumLatents-1:0][LatentWidth-1:0] latents;
  logic latents_valid;
  logic latents_suspect;
  bz_events_t dense_events;
  logic [NumLatents-1:0][LatentWidth-1:0] score_latents;
  logic [NumThresholds-1:0] anomaly;
  logic [EsumWidth-1:0] esum;
  logic score_valid;
  logic score_suspect;
  bz_events_t scorer_events;

  bz_dense u_dense (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_i             (row_data),
      .in_row_i         (row_index),
      .in_valid_i       (row_valid),
      .in_suspect_i     (row_suspect),
      .cfg_i            (cfg),
      .param_wr_i       (param_wr),
      .param_hit_o      (dense_hit),
      .latents_o        (latents),
      .latents_valid_o  (latents_valid),
      .latents_suspect_o(latents_suspect),
      .events_o         (dense_events)
  );

  bz_scorer u_scorer (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .latents_i        (latents),
      .latents_valid_i  (latents_valid),
      .latents_suspect_i(latents_suspect),
      .esum_i           (esum_raw),
      .cfg_i            (cfg),
      .param_wr_i       (param_wr),
      .param_hit_o      (scorer_hit),
      .latents_o        (score_latents),
      .anomaly_o        (anomaly),
      .esum_o           (esum),
      .valid_o          (score_valid),
      .suspect_o        (score_suspect),
      .events_o         (scorer_events)
  );

  // reference parameters
  int dense_weight[NumLatents][DenseInputs];
  int dense_bias[NumLatents];
  int mean[NumLatents];
  int inv_var[NumLatents];
  longint threshold[NumThresholds];
  bit bad_parity[ParamWords];

  dense_expect_t dense_queue[$];
  score_expect_t score_queue[$];
  int unsigned hits_seen[$];

  // Layer shape of the reference, kept apart from cfg: stride 2 or 1, filters F and
  // latents K in use.
  int shape_stride = 2;
  int shape_filters = NumFilters;
  int shape_latents = NumLatents;
  int shape_width = LatentWidth;

  // dense input n = 16g + 4q + p carries a convolution output in use
  function automatic bit input_carried(input int n);
    int g;
    int q;
    int p;
    int lane;
    g = n / 16;
    q = (n / 4) % 4;
    p = n % 4;
    lane = 4 * g + p;
    if (shape_stride == 2) return g < shape_filters;
    return q != 0 && lane < 24 && lane < 12 * shape_filters;
  endfunction

  // words that the shape reads, from the table of the specification
  function automatic bit word_read(input int unsigned addr);
    if (addr >= ParamDenseWeightBase && addr < ParamDenseBiasBase) begin
      return (addr - ParamDenseWeightBase) / DenseInputs < shape_latents &&
          input_carried((addr - ParamDenseWeightBase) % DenseInputs);
    end
    if (addr >= ParamDenseBiasBase && addr < ParamDenseBiasBase + NumLatents) begin
      return addr - ParamDenseBiasBase < shape_latents;
    end
    if (addr >= ParamMeanBase && addr < ParamMeanBase + NumLatents) begin
      return addr - ParamMeanBase < shape_latents;
    end
    if (addr >= ParamInvVarBase && addr < ParamInvVarBase + NumLatents) begin
      return addr - ParamInvVarBase < shape_latents;
    end
    return 1'b1;
  endfunction

  task automatic set_shape(input int stride, input int filters, input int latents);
    shape_stride  = stride;
    shape_filters = filters;
    shape_latents = latents;
    @(negedge clk);
    cfg.shape.conv_stride = (stride == 2);
    cfg.shape.conv_filters = FilterCountWidth'(filters - 1);
    cfg.shape.latents = LatentCountWidth'(latents - 1);
    cfg.shape.dec_filters = FilterCountWidth'($urandom);
    idle(2);
  endtask

  // latent width W, stored in LATENT_BITS as 6 - W
  task automatic set_width(input int width);
    shape_width = width;
    @(negedge clk);
    cfg.shape.latent_bits = LatentBitsWidth'(LatentWidth - width);
    idle(2);
  endtask

  // reference arithmetic
  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int saturate(input longint value, input longint low, input longint high);
    if (value < low) return int'(low);
    if (value > high) return int'(high);
    return int'(value);
  endfunction

  // signed range of a W-bit latent
  function automatic int latent_high(input int width);
    return (1 << (width - 1)) - 1;
  endfunction

  function automatic int latent_low(input int width);
    return -(1 << (width - 1));
  endfunction

  // latent before its saturation
  function automatic longint latent_rounded(input int k, input frame_t h, input int shift);
    longint sum;
    sum = dense_bias[k];
    for (int n = 0; n < DenseInputs; n++) sum += longint'(dense_weight[k][n]) * longint'(h[n]);
    if (sum >= (64'sd1 <<< (DenseAccWidth - 1)) || sum < -(64'sd1 <<< (DenseAccWidth - 1))) begin
      $fatal(1, "model: dense sum %0d does not fit the accumulator", sum);
    end
    return round_shift(sum, shift);
  endfunction

  function automatic int latent_model(input int k, input frame_t h, input int shift);
    if (k >= shape_latents) return 0;
    return saturate(latent_rounded(k, h, shift), latent_low(shape_width), latent_high(shape_width));
  endfunction

  function automatic bit any_bad(input int unsigned base, input int unsigned count);
    for (int unsigned a = base; a < base + count; a++) begin
      if (bad_parity[a] && word_read(a)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit dense_words_bad();
    return any_bad(ParamDenseWeightBase, NumLatents * DenseInputs) ||
        any_bad(ParamDenseBiasBase, NumLatents);
  endfunction

  function automatic bit scorer_words_bad();
    return any_bad(ParamMeanBase, NumLatents) || any_bad(ParamInvVarBase, NumLatents) ||
        any_bad(ParamScoreThrBase, 2 * NumThresholds);
  endfunction

  function automatic longint score_model(input int values[NumLatents]);
    longint score;
    score = 0;
    for (int k = 0; k < shape_latents; k++) begin
      score += longint'(inv_var[k]) * longint'((values[k] - mean[k]) * (values[k] - mean[k]));
    end
    return score;
  endfunction

  // parameter writes, one word per cycle
  task automatic write_word(input int unsigned addr, input logic [ParamDataWidth-1:0] data,
                            input bit bad = 1'b0);
    @(negedge clk);
    param_wr.valid = 1'b1;
    param_wr.addr = ParamAddrWidth'(addr);
    param_wr.data = data;
    param_wr.parity = map_parity(EncoderMap, ParamAddrWidth'(addr), data) ^ bad;
    bad_parity[addr] = bad;
    @(negedge clk);
    param_wr = '0;
  endtask

  // upper bits beyond a word's width are stored but never used, so fill them randomly
  function automatic logic [ParamDataWidth-1:0] pad(input int value, input int unsigned width);
    logic [ParamDataWidth-1:0] data;
    data = ParamDataWidth'($urandom);
    for (int b = 0; b < width; b++) data[b] = value[b];
    return data;
  endfunction

  task automatic set_dense_weight(input int k, input int n, input int value, input bit bad = 0);
    dense_weight[k][n] = value;
    write_word(ParamDenseWeightBase + k * DenseInputs + n, pad(value, WeightWidth), bad);
  endtask

  task automatic set_dense_bias(input int k, input int value, input bit bad = 0);
    dense_bias[k] = value;
    write_word(ParamDenseBiasBase + k, pad(value, BiasWidth), bad);
  endtask

  task automatic set_mean(input int k, input int value, input bit bad = 0);
    mean[k] = value;
    write_word(ParamMeanBase + k, pad(value, MeanWidth), bad);
  endtask

  task automatic set_inv_var(input int k, input int value, input bit bad = 0);
    inv_var[k] = value;
    write_word(ParamInvVarBase + k, pad(value, InvVarWidth), bad);
  endtask

  task automatic set_threshold(input int t, input longint value, input bit bad_low = 0,
                               input bit bad_high = 0);
    threshold[t] = value;
    write_word(ParamScoreThrBase + 2 * t, ParamDataWidth'(value), bad_low);
    write_word(ParamScoreThrBase + 2 * t + 1, pad(int'(value >> 16), 8), bad_high);
  endtask

  // weight fill patterns
  typedef enum {
    FillRandom,
    FillMax,
    FillMin,
    FillSplit
  } fill_e;

  task automatic load_dense(input fill_e fill);
    for (int k = 0; k < NumLatents; k++) begin
      for (int n = 0; n < DenseInputs; n++) begin
        case (fill)
          FillMax:   set_dense_weight(k, n, 127);
          FillMin:   set_dense_weight(k, n, -128);
          FillSplit: set_dense_weight(k, n, (k % 2 == 0) ? 127 : -128);
          default:   set_dense_weight(k, n, $urandom_range(255) - 128);
        endcase
      end
      case (fill)
        FillMax:   set_dense_bias(k, 32767);
        FillMin:   set_dense_bias(k, -32768);
        FillSplit: set_dense_bias(k, (k % 2 == 0) ? 32767 : -32768);
        default:   set_dense_bias(k, $urandom_range(65535) - 32768);
      endcase
    end
  endtask

  task automatic load_scorer();
    for (int k = 0; k < NumLatents; k++) begin
      set_mean(k, $urandom_range(63) - 32);
      set_inv_var(k, $urandom_range(255));
    end
    set_threshold(0, $urandom_range(200000));
    set_threshold(1, $urandom_range(2000000));
  endtask

  // one slot, four rows on consecutive cycles
  typedef enum {
    UpsetNone,
    UpsetDense,
    UpsetScorer
  } upset_e;

  task automatic send_slot(input frame_t h, input int suspect_row = -1, input int gap = 0,
                           input upset_e upset = UpsetNone);
    dense_expect_t item;
    item.id = slots_sent++;
    item.check_values = (upset == UpsetNone);
    item.suspect = dense_words_bad() || (suspect_row >= 0) || (upset == UpsetDense);
    item.scorer_upset = (upset == UpsetScorer);
    item.width = shape_width;
    for (int k = 0; k < NumLatents; k++) item.latents[k] = latent_model(k, h, cfg.dense_shift);
    width_slots[shape_width]++;
    for (int k = 0; k < shape_latents; k++) begin
      longint rounded;
      rounded = latent_rounded(k, h, cfg.dense_shift);
      if (rounded > latent_high(shape_width)) width_over_high[shape_width]++;
      if (rounded < latent_low(shape_width)) width_over_low[shape_width]++;
    end
    item.esum_raw = longint'($urandom_range(32'h3FFFFF));
    if ($urandom_range(3) == 0) item.esum_raw = 64'h3FFFFF;
    item.esum_shift = cfg.esum_shift;

    for (int r = 0; r < ConvOutSize; r++) begin
      @(negedge clk);
      row_valid   = 1'b1;
      row_index   = r[1:0];
      row_suspect = (r == suspect_row);
      for (int f = 0; f < NumFilters; f++) begin
        for (int j = 0; j < ConvOutSize; j++) begin
          row_data[f*ConvOutSize+j] = h[16*f+4*r+j];
        end
      end
    end
    item.due = cycle + DenseLatency;
    dense_queue.push_back(item);

    for (int g = 0; g < gap; g++) begin
      @(negedge clk);
      row_valid = 1'b0;
      row_suspect = 1'b0;
      row_data = {ConvRowOutputs{8'($urandom)}};
      row_index = 2'($urandom);
    end
  endtask

  task automatic idle(input int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      row_valid   = 1'b0;
      row_suspect = 1'b0;
    end
  endtask

  task automatic drain();
    idle(DrainCycles);
    check(dense_queue.size() == 0 && score_queue.size() == 0, "results missing after drain");
    dense_queue.delete();
    score_queue.delete();
  endtask

  function automatic frame_t random_frame();
    frame_t h;
    for (int n = 0; n < DenseInputs; n++) h[n] = ActWidth'($urandom);
    return h;
  endfunction

  // a frame as the convolution gives it in the shape, 0 where no output is carried
  function automatic frame_t shape_frame();
    frame_t h;
    for (int n = 0; n < DenseInputs; n++) h[n] = input_carried(n) ? ActWidth'($urandom) : '0;
    return h;
  endfunction

  function automatic frame_t constant_frame(input int value);
    frame_t h;
    for (int n = 0; n < DenseInputs; n++) h[n] = ActWidth'(value);
    return h;
  endfunction

  // dense monitor, also feeds the energy sum of the slot to the scorer
  always @(negedge clk) begin
    if (latents_valid) begin
      dense_results++;
      if (dense_queue.size() == 0) begin
        check(1'b0, "unexpected latents");
      end else begin
        dense_expect_t item;
        score_expect_t next;
        item = dense_queue.pop_front();
        check(cycle == item.due, $sformatf(
              "slot %0d latents at cycle %0d, expected %0d", item.id, cycle, item.due));
        check(latents_suspect == item.suspect, $sformatf(
              "slot %0d dense suspect %0b, expected %0b", item.id, latents_suspect, item.suspect));
        if (item.check_values) begin
          for (int k = 0; k < NumLatents; k++) begin
            if (item.width == LatentWidth && item.latents[k] == 31) latents_high++;
            else if (item.width == LatentWidth && item.latents[k] == -32) latents_low++;
            else if (item.width == LatentWidth) latents_inside++;
            if (item.latents[k] == latent_high(item.width)) width_high[item.width]++;
            if (item.latents[k] == latent_low(item.width)) width_low[item.width]++;
            check(int'($signed(latents[k])) == item.latents[k], $sformatf(
                  "slot %0d latent %0d is %0d, expected %0d",
                  item.id,
                  k,
                  int'($signed(
                      latents[k]
                  )),
                  item.latents[k]
                  ));
          end
        end
        esum_raw = EsumRawWidth'(item.esum_raw);
        next.id = item.id;
        next.due = cycle + ScorerLatency;
        next.check_values = item.check_values;
        next.suspect = item.suspect || scorer_words_bad() || item.scorer_upset;
        next.latents = item.latents;
        next.score = score_model(item.latents);
        for (int t = 0; t < NumThresholds; t++) next.anomaly[t] = next.score > threshold[t];
        next.esum = saturate(item.esum_raw >> item.esum_shift, 0, 1023);
        score_queue.push_back(next);
      end
    end else begin
      esum_raw = EsumRawWidth'({$urandom, $urandom});
    end
  end

  // scorer monitor
  always @(negedge clk) begin
    if (score_valid) begin
      score_results++;
      if (score_queue.size() == 0) begin
        check(1'b0, "unexpected score");
      end else begin
        score_expect_t item;
        item = score_queue.pop_front();
        check(cycle == item.due, $sformatf(
              "slot %0d score at cycle %0d, expected %0d", item.id, cycle, item.due));
        check(score_suspect == item.suspect, $sformatf(
              "slot %0d scorer suspect %0b, expected %0b", item.id, score_suspect, item.suspect));
        if (item.check_values) begin
          for (int k = 0; k < NumLatents; k++) begin
            check(int'($signed(score_latents[k])) == item.latents[k], $sformatf(
                  "slot %0d scorer latent %0d wrong", item.id, k));
          end
          anomaly_seen[item.anomaly]++;
          if (item.score > 65535 && item.anomaly == 2'b01) wide_scores++;
          check(anomaly == item.anomaly, $sformatf(
                "slot %0d anomaly %b, expected %b (score %0d)",
                item.id,
                anomaly,
                item.anomaly,
                item.score
                ));
          check(int'(esum) == item.esum, $sformatf(
                "slot %0d esum %0d, expected %0d", item.id, esum, item.esum));
        end
      end
    end
  end

  // parity reports and their events
  always @(negedge clk) begin
    if (dense_hit.valid) hits_seen.push_back(int'(dense_hit.addr));
    if (scorer_hit.valid) hits_seen.push_back(int'(scorer_hit.addr));
  end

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
    hits_seen.delete();
  endtask

  task automatic expect_no_hits(input string what);
    check(hits_seen.size() == 0, $sformatf(
          "%s: %0d unexpected parity reports", what, hits_seen.size()));
    hits_seen.delete();
  endtask

  // parity events, counted while a word is known bad
  int unsigned parity_events = 0;
  int unsigned tmr_events = 0;
  bit copy_upset = 1'b0;
  always @(negedge clk) begin
    if (dense_events.parity_hit || scorer_events.parity_hit) parity_events++;
    if (dense_events.tmr_mismatch || scorer_events.tmr_mismatch) tmr_events++;
    if (!copy_upset) begin
      check(!dense_events.tmr_mismatch && !scorer_events.tmr_mismatch,
            "tmr mismatch without upset");
    end
  end

  // upsets in datapath registers, in one of four latent slices
  `define DENSE_SLICE(k) u_dense.g_latent[k].u_latent
  `define DENSE_FLIP(k, register) begin \
    bit_index = $urandom_range($bits(`DENSE_SLICE(k).register.data_q) - 1); \
    `DENSE_SLICE(k).register.data_q[bit_index] = ~`DENSE_SLICE(k).register.data_q[bit_index]; \
  end

  task automatic flip_product_bit(input int unsigned delay);
    fork
      begin
        int unsigned bit_index;
        int unsigned slice;
        repeat (delay) @(negedge clk);
        slice = $urandom_range(3);
        case (slice)
          0: `DENSE_FLIP(0, u_product_reg)
          1: `DENSE_FLIP(6, u_product_reg)
          2: `DENSE_FLIP(11, u_product_reg)
          default: `DENSE_FLIP(15, u_product_reg)
        endcase
      end
    join_none
  endtask

  task automatic flip_acc_bit(input int unsigned delay);
    fork
      begin
        int unsigned bit_index;
        int unsigned slice;
        repeat (delay) @(negedge clk);
        slice = $urandom_range(3);
        case (slice)
          0: `DENSE_FLIP(0, u_acc_reg)
          1: `DENSE_FLIP(6, u_acc_reg)
          2: `DENSE_FLIP(11, u_acc_reg)
          default: `DENSE_FLIP(15, u_acc_reg)
        endcase
      end
    join_none
  endtask

  // one bit of one row select copy of latent 9, while row delay - 1 is on the inputs
  `define SELECT_FLIP(f) `DENSE_SLICE(9).g_filter[f].select_q[bit_index] ^= 1'b1;

  task automatic flip_select_bit(input int unsigned delay);
    fork
      begin
        int unsigned bit_index;
        int unsigned filter;
        repeat (delay) @(negedge clk);
        bit_index = $urandom_range(ConvOutSize - 1);
        filter = $urandom_range(NumFilters - 1);
        case (filter)
          0: `SELECT_FLIP(0)
          1: `SELECT_FLIP(1)
          2: `SELECT_FLIP(2)
          3: `SELECT_FLIP(3)
          4: `SELECT_FLIP(4)
          5: `SELECT_FLIP(5)
          6: `SELECT_FLIP(6)
          default: `SELECT_FLIP(7)
        endcase
      end
    join_none
  endtask

  task automatic flip_distance_bit(input int unsigned delay);
    fork
      begin
        int unsigned bit_index;
        repeat (delay) @(negedge clk);
        bit_index = $urandom_range($bits(u_scorer.u_distance_reg.data_q) - 1);
        u_scorer.u_distance_reg.data_q[bit_index] = ~u_scorer.u_distance_reg.data_q[bit_index];
      end
    join_none
  endtask

  // words drawn for the shape tests
  function automatic int unsigned read_weight();
    int k;
    int n;
    do begin
      k = $urandom_range(shape_latents - 1);
      n = $urandom_range(DenseInputs - 1);
    end while (!input_carried(
        n
    ));
    return ParamDenseWeightBase + k * DenseInputs + n;
  endfunction

  // none when every weight is read
  function automatic int unread_weight();
    int k;
    int n;
    bit some_input_unused;
    some_input_unused = 1'b0;
    for (int i = 0; i < DenseInputs; i++) if (!input_carried(i)) some_input_unused = 1'b1;
    if (shape_latents == NumLatents && !some_input_unused) return -1;
    if (shape_latents < NumLatents && (!some_input_unused || $urandom_range(1) == 0)) begin
      k = $urandom_range(NumLatents - 1, shape_latents);
      n = $urandom_range(DenseInputs - 1);
    end else begin
      k = $urandom_range(shape_latents - 1);
      do n = $urandom_range(DenseInputs - 1); while (input_carried(n));
    end
    return ParamDenseWeightBase + k * DenseInputs + n;
  endfunction

  int unsigned shape_slots = 0;
  int unsigned exact_scores = 0;
  int unsigned read_upsets = 0;
  int unsigned unread_upsets = 0;
  int unsigned select_flags = 0;
  int unsigned select_silent = 0;

  task automatic bad_weight(input int unsigned addr, input bit bad);
    set_dense_weight((addr - ParamDenseWeightBase) / DenseInputs,
                     (addr - ParamDenseWeightBase) % DenseInputs, $urandom_range(255) - 128, bad);
  endtask

  // a word with bad parity is reported and flags the slot if the shape reads it, and is
  // silent otherwise
  task automatic upset_word(input int unsigned addr, input string what);
    int unsigned events_before;
    bit read;
    read = word_read(addr);
    events_before = parity_events;
    send_slot(shape_frame());
    send_slot(shape_frame(), -1, 1);
    drain();
    if (read) begin
      read_upsets++;
      expect_hits(addr, $sformatf("%s %0d read", what, addr));
      check(parity_events >= events_before + 2, $sformatf(
            "%s %0d read: %0d parity events", what, addr, parity_events - events_before));
    end else begin
      unread_upsets++;
      expect_no_hits($sformatf("%s %0d not read", what, addr));
      check(parity_events == events_before, $sformatf(
            "%s %0d not read: %0d parity events", what, addr, parity_events - events_before));
    end
  endtask

  task automatic run_shape(input int stride, input int filters, input int latents);
    frame_t h;
    int unsigned addr;
    int unread;
    int k;
    $display("shape: stride %0d, %0d filters, %0d latents", stride, filters, latents);
    set_shape(stride, filters, latents);

    // every word random, read or not
    load_dense(FillRandom);
    load_scorer();
    cfg.dense_shift = 12;
    for (int s = 0; s < 16; s++) begin
      send_slot(shape_frame(), -1, (s % 4 == 3) ? 2 : 0);
      shape_slots++;
    end
    drain();
    expect_no_hits("shape slots");

    // thresholds one below and at the score, so the anomaly bits give the score exactly
    for (int s = 0; s < 3; s++) begin
      int values[NumLatents];
      longint score;
      h = shape_frame();
      for (int i = 0; i < NumLatents; i++) values[i] = latent_model(i, h, cfg.dense_shift);
      score = score_model(values);
      set_threshold(0, (score > 0) ? score - 1 : 0);
      set_threshold(1, score);
      send_slot(h);
      drain();
      if (score > 0) exact_scores++;
    end

    // unread words rewritten at random between two runs of one frame
    h = shape_frame();
    send_slot(h);
    drain();
    for (int i = 0; i < 24; i++) begin
      unread = unread_weight();
      if (unread >= 0) bad_weight(unread, 1'b0);
    end
    for (int i = latents; i < NumLatents; i++) begin
      set_dense_bias(i, $urandom_range(65535) - 32768);
      set_mean(i, $urandom_range(63) - 32);
      set_inv_var(i, $urandom_range(255));
    end
    send_slot(h);
    drain();
    expect_no_hits("unread words rewritten");

    // parity upsets in read and unread weights
    for (int trial = 0; trial < 3; trial++) begin
      addr = read_weight();
      bad_weight(addr, 1'b1);
      upset_word(addr, "dense weight");
      bad_weight(addr, 1'b0);
      unread = unread_weight();
      if (unread >= 0) begin
        bad_weight(unread, 1'b1);
        upset_word(unread, "dense weight");
        bad_weight(unread, 1'b0);
      end
    end

    // bias, mean and inverse variance of a latent in use and of one not in use
    for (int used = 0; used < 2; used++) begin
      if (used == 1) k = $urandom_range(latents - 1);
      else if (latents < NumLatents) k = $urandom_range(NumLatents - 1, latents);
      else continue;
      set_dense_bias(k, $urandom_range(65535) - 32768, 1'b1);
      upset_word(ParamDenseBiasBase + k, "dense bias");
      set_dense_bias(k, $urandom_range(65535) - 32768);
      set_mean(k, $urandom_range(63) - 32, 1'b1);
      upset_word(ParamMeanBase + k, "mean");
      set_mean(k, $urandom_range(63) - 32);
      set_inv_var(k, $urandom_range(255), 1'b1);
      upset_word(ParamInvVarBase + k, "inverse variance");
      set_inv_var(k, $urandom_range(255));
    end

    // the thresholds are read in every shape
    set_threshold(1, threshold[1], 1'b0, 1'b1);
    upset_word(ParamScoreThrBase + 3, "threshold high word");
    set_threshold(1, threshold[1]);
    send_slot(shape_frame());
    drain();
    expect_no_hits("shape words repaired");
  endtask

  // One copy of a shape copy is upset while slots pass. The vote keeps the shape, and the
  // mismatch event lasts one cycle.
  task automatic upset_shape_copy(input int unsigned target);
    int unsigned events_before;
    events_before = tmr_events;
    copy_upset = 1'b1;
    fork
      begin
        repeat (3) @(posedge clk);
        #0.2;
        case (target)
          0: u_dense.g_latent[0].u_latent.u_shape.g_copy[1].value_q[7] ^= 1'b1;
          1: u_dense.g_latent[5].u_latent.u_shape.g_copy[0].value_q[1] ^= 1'b1;
          2: u_dense.g_latent[15].u_latent.u_shape.g_copy[2].value_q[4] ^= 1'b1;
          default: u_scorer.u_shape.g_copy[1].value_q[2] ^= 1'b1;
        endcase
      end
    join_none
    send_slot(shape_frame());
    send_slot(shape_frame());
    drain();
    copy_upset = 1'b0;
    check(tmr_events == events_before + 1, $sformatf(
          "shape copy %0d upset: %0d mismatch events", target, tmr_events - events_before));
    expect_no_hits("shape copy upset");
  endtask

  // One bit of a row select copy, flipped while row `row` is on the inputs: latent 3 group 7
  // (lanes 28 to 31), latent 3 group 1, latent 3 group 2 and latent 12 group 0.
  task automatic flip_shape_select(input int unsigned target, input int unsigned row,
                                   input bit flagged);
    int unsigned events_before;
    events_before = parity_events;
    fork
      begin
        int unsigned bit_index;
        repeat (row + 1) @(negedge clk);
        bit_index = $urandom_range(ConvOutSize - 1);
        case (target)
          0: `DENSE_SLICE(3).g_filter[7].select_q[bit_index] ^= 1'b1;
          1: `DENSE_SLICE(3).g_filter[1].select_q[bit_index] ^= 1'b1;
          2: `DENSE_SLICE(3).g_filter[2].select_q[bit_index] ^= 1'b1;
          default: `DENSE_SLICE(12).g_filter[0].select_q[bit_index] ^= 1'b1;
        endcase
      end
    join_none
    send_slot(shape_frame(), -1, 2, flagged ? UpsetDense : UpsetNone);
    drain();
    expect_no_hits("select copy");
    if (flagged) begin
      select_flags++;
      check(parity_events > events_before, $sformatf("select %0d row %0d: no event", target, row));
    end else begin
      select_silent++;
      check(parity_events == events_before, $sformatf(
            "select %0d row %0d: %0d events", target, row, parity_events - events_before));
    end
  endtask

  initial begin
    frame_t h;
    int unsigned word;
    int k;
    int n;
    int unsigned events_before;

    void'($urandom(32'h5eed_d5e0));
    cfg = '0;
    cfg.shape = ShapeReset;
    cfg.dense_shift = DenseShiftReset;
    cfg.esum_shift = EsumShiftReset;
    cfg.run = 1'b1;

    // reset with random parameter flops and no rows
    repeat (4) @(negedge clk);
    rst_n = '1;
    idle(4);
    check(!latents_valid && !score_valid, "output valid out of reset");

    // full load
    load_dense(FillRandom);
    load_scorer();
    expect_no_hits("idle after load");

    // random slots back to back and with gaps
    cfg.dense_shift = 13;
    cfg.esum_shift  = 8;
    for (int s = 0; s < 60; s++) begin
      send_slot(random_frame(), -1, (s % 3 == 0) ? $urandom_range(3) : 0);
    end
    drain();
    expect_no_hits("random slots");

    // every dense and energy-sum shift with random data
    for (int shift = 0; shift < 32; shift++) begin
      cfg.dense_shift = ShiftWidth'(shift);
      cfg.esum_shift  = EsumShiftWidth'(shift % 16);
      for (int s = 0; s < 4; s++) send_slot(random_frame());
      drain();
    end

    // thresholds around the score of a planned slot
    cfg.dense_shift = 13;
    for (int s = 0; s < 8; s++) begin
      int values[NumLatents];
      longint score;
      h = random_frame();
      for (int i = 0; i < NumLatents; i++) values[i] = latent_model(i, h, cfg.dense_shift);
      score = score_model(values);
      set_threshold(0, (score > 0) ? score - 1 : 0);
      set_threshold(1, score);
      send_slot(h);
      drain();
    end

    // bias only, for rounding of exact halves in both signs
    for (int i = 0; i < NumLatents; i++) set_dense_bias(i, i - 8);
    for (int shift = 0; shift < 6; shift++) begin
      cfg.dense_shift = ShiftWidth'(shift);
      send_slot(constant_frame(0));
      drain();
    end
    for (int i = 0; i < NumLatents; i++) set_dense_bias(i, (i % 2 == 0) ? 32767 : -32768);
    for (int shift = 0; shift < 20; shift++) begin
      cfg.dense_shift = ShiftWidth'(shift);
      send_slot(constant_frame(0));
      drain();
    end

    // accumulator extremes, largest score above 16 bits
    for (int i = 0; i < NumLatents; i++) begin
      set_mean(i, -32);
      set_inv_var(i, 255);
    end
    set_threshold(0, 64'd16193519);
    set_threshold(1, 64'd16193520);
    begin
      fill_e fills[3] = '{FillMax, FillMin, FillSplit};
      foreach (fills[f]) begin
        load_dense(fills[f]);
        for (int shift = 0; shift < 32; shift++) begin
          cfg.dense_shift = ShiftWidth'(shift);
          send_slot(constant_frame(255));
          send_slot(random_frame());
          drain();
        end
      end
    end
    load_dense(FillRandom);
    load_scorer();

    // a suspect row from the convolution marks the slot
    cfg.dense_shift = 12;
    for (int r = 0; r < ConvOutSize; r++) send_slot(random_frame(), r);
    send_slot(random_frame());
    drain();
    expect_no_hits("suspect rows");

    // a dense weight with bad parity is reported and flags every slot until rewritten
    for (int trial = 0; trial < 6; trial++) begin
      k = $urandom_range(NumLatents - 1);
      n = $urandom_range(DenseInputs - 1);
      word = ParamDenseWeightBase + k * DenseInputs + n;
      events_before = parity_events;
      set_dense_weight(k, n, $urandom_range(255) - 128, 1'b1);
      send_slot(random_frame());
      send_slot(random_frame(), -1, 2);
      drain();
      expect_hits(word, "dense weight");
      check(parity_events >= events_before + 2, "parity events for a bad dense weight");
      set_dense_weight(k, n, $urandom_range(255) - 128);
      send_slot(random_frame());
      drain();
      expect_no_hits("dense weight repaired");
    end

    // bad dense bias, mean, inverse variance and threshold words
    k = $urandom_range(NumLatents - 1);
    events_before = parity_events;
    set_dense_bias(k, 100, 1'b1);
    send_slot(random_frame());
    drain();
    expect_hits(ParamDenseBiasBase + k, "dense bias");
    check(parity_events > events_before, "parity event for a bad dense bias");
    set_dense_bias(k, 100);

    // each bad word alone must raise the parity event
    k = $urandom_range(NumLatents - 1);
    events_before = parity_events;
    set_mean(k, 3, 1'b1);
    send_slot(random_frame());
    drain();
    expect_hits(ParamMeanBase + k, "mean");
    check(parity_events > events_before, "parity event for a bad mean");
    set_mean(k, 3);

    k = $urandom_range(NumLatents - 1);
    events_before = parity_events;
    set_inv_var(k, 77, 1'b1);
    send_slot(random_frame());
    drain();
    expect_hits(ParamInvVarBase + k, "inverse variance");
    check(parity_events > events_before, "parity event for a bad inverse variance");
    set_inv_var(k, 77);

    for (int t = 0; t < NumThresholds; t++) begin
      set_threshold(t, 64'd70000, 1'b1, 1'b0);
      send_slot(random_frame());
      drain();
      expect_hits(ParamScoreThrBase + 2 * t, "threshold low word");
      set_threshold(t, 64'd70000, 1'b0, 1'b1);
      send_slot(random_frame());
      drain();
      expect_hits(ParamScoreThrBase + 2 * t + 1, "threshold high word");
      set_threshold(t, 64'd70000);
    end
    send_slot(random_frame());
    drain();
    expect_no_hits("all words repaired");

    // a weight rewritten in the cycle its row uses it gives the old value to that slot
    for (int r = 0; r < ConvOutSize; r++) begin
      h = random_frame();
      fork
        begin
          repeat (r + 1) @(negedge clk);
          param_wr.valid = 1'b1;
          param_wr.addr = ParamAddrWidth'(ParamDenseWeightBase + 5 * DenseInputs + 16 * 3 + 4 * r + 2);
          param_wr.data = 16'h0055;
          param_wr.parity = map_parity(EncoderMap, param_wr.addr, param_wr.data);
          @(negedge clk);
          param_wr = '0;
        end
      join_none
      send_slot(h, -1, 1);
      dense_weight[5][16*3+4*r+2] = 8'sh55;
      send_slot(h);
      drain();
    end
    expect_no_hits("rewrite in use");

    // upsets in datapath registers flag their slot
    for (int trial = 0; trial < 4; trial++) begin
      flip_product_bit(4);
      send_slot(random_frame(), -1, 2, UpsetDense);
      drain();
      // row 1 reads the accumulator that row 0 wrote
      flip_acc_bit(5);
      send_slot(random_frame(), -1, 2, UpsetDense);
      drain();
      flip_distance_bit(10);
      send_slot(random_frame(), -1, 2, UpsetScorer);
      drain();
      flip_select_bit(trial + 1);
      send_slot(random_frame(), -1, 2, UpsetDense);
      drain();
    end
    expect_no_hits("datapath upsets");

    // latent widths from 6 down to 2 bits, saturated at both signs by the accumulator's
    // extremes
    load_dense(FillSplit);
    for (int width = LatentWidth; width >= LatentBitsMin; width--) begin
      set_width(width);
      for (int shift = 0; shift < 32; shift++) begin
        cfg.dense_shift = ShiftWidth'(shift);
        send_slot(constant_frame(255));
        send_slot(random_frame());
        drain();
      end
    end

    // Bias alone at each width: the bounds, one past them, halves that round onto a bound
    // or past it, and the carry of a round-up from the maximum. Every latent takes each
    // case in turn.
    load_dense(FillRandom);
    for (int width = LatentWidth; width >= LatentBitsMin; width--) begin
      int high;
      int low;
      int shifts[5] = '{0, 1, 2, 4, 9};
      set_width(width);
      high = latent_high(width);
      low  = latent_low(width);
      foreach (shifts[i]) begin
        int unit;
        int half;
        int values[NumLatents];
        unit = 1 << shifts[i];
        half = unit / 2;
        values = '{
            high * unit,
            (high + 1) * unit,
            low * unit,
            (low - 1) * unit,
            high * unit + half,
            high * unit + half - 1,
            (high - 1) * unit + half,
            low * unit - half,
            low * unit - half - 1,
            (low + 1) * unit - half,
            -half,
            -half - 1,
            (high + 2) * unit,
            (low - 2) * unit,
            32767,
            -32768
        };
        for (int k = 0; k < NumLatents; k++) set_dense_bias(k, values[(k+3*i)%NumLatents]);
        cfg.dense_shift = ShiftWidth'(shifts[i]);
        send_slot(constant_frame(0));
        drain();
      end

      // random slots around the range
      for (int k = 0; k < NumLatents; k++) set_dense_bias(k, $urandom_range(65535) - 32768);
      for (int shift = 8; shift <= 16; shift++) begin
        cfg.dense_shift = ShiftWidth'(shift);
        send_slot(random_frame());
        send_slot(random_frame(), -1, 1);
        drain();
      end
    end

    // LATENT_BITS and LATENTS written j cycles after a slot's last row. Both reach the
    // latents through the slices' shape copies, so both take effect up to j = 3.
    for (int i = 0; i < NumLatents; i++) set_inv_var(i, 0);
    for (int i = 0; i < NumLatents; i++) set_dense_bias(i, (i % 2 == 0) ? 20 * 16 : -20 * 16);
    cfg.dense_shift = 4;
    for (int field = 0; field < 2; field++) begin
      for (int j = 1; j <= 6; j++) begin
        set_width(LatentWidth);
        set_shape(2, NumFilters, NumLatents);
        send_slot(constant_frame(0));
        if (j <= 3) begin
          if (field == 0) shape_width = LatentBitsMin;
          else shape_latents = 1;
          for (int k = 0; k < NumLatents; k++) begin
            dense_queue[dense_queue.size()-1].latents[k] = latent_model(k, constant_frame(0), 4);
          end
        end
        for (int c = 1; c <= j; c++) begin
          @(negedge clk);
          row_valid   = 1'b0;
          row_suspect = 1'b0;
          if (c == j && field == 0) cfg.shape.latent_bits = LatentBitsMaxCode;
          if (c == j && field == 1) cfg.shape.latents = '0;
        end
        shape_width   = (field == 0) ? LatentBitsMin : LatentWidth;
        shape_latents = (field == 1) ? 1 : NumLatents;
        drain();
      end
    end
    set_width(LatentWidth);
    set_shape(2, NumFilters, NumLatents);
    load_dense(FillRandom);
    load_scorer();

    // layer shapes: four filters at stride 2 and two at stride 1, with 1, 8 and 16 latents,
    // then a few more
    begin
      int shapes[10][3] = '{
          '{2, 4, 1},
          '{2, 4, 8},
          '{2, 4, 16},
          '{1, 2, 1},
          '{1, 2, 8},
          '{1, 2, 16},
          '{1, 1, 5},
          '{2, 1, 3},
          '{2, 7, 12},
          '{2, 8, 16}
      };
      foreach (shapes[i]) run_shape(shapes[i][0], shapes[i][1], shapes[i][2]);
    end
    set_shape(1, 2, 8);
    for (int target = 0; target < 4; target++) upset_shape_copy(target);

    // at stride 1 with two filters, a wrong select copy counts only in a group and step that
    // the shape reads, and only for a latent in use
    for (int trial = 0; trial < 3; trial++) begin
      flip_shape_select(0, $urandom_range(1, 3), 1'b0);
      flip_shape_select(1, 0, 1'b0);
      flip_shape_select(1, $urandom_range(1, 3), 1'b1);
      flip_shape_select(2, $urandom_range(1, 3), 1'b1);
      flip_shape_select(3, $urandom_range(3), 1'b0);
    end
    set_shape(2, NumFilters, NumLatents);
    load_dense(FillRandom);
    load_scorer();

    // reset in mid-traffic drops the slots in flight
    send_slot(random_frame());
    send_slot(random_frame());
    rst_n = '0;
    dense_queue.delete();
    score_queue.delete();
    idle(3);
    rst_n = '1;
    idle(DrainCycles);
    check(dense_queue.size() == 0 && score_queue.size() == 0, "queues after reset");
    for (int s = 0; s < 8; s++) send_slot(random_frame());
    drain();

    // the cases the sections above aim at did occur
    check(slots_sent > 300, "too few slots sent");
    check(
        latents_high > 500 && latents_low > 500 && latents_inside > 2000, $sformatf(
        "latents at 31, at -32 and inside: %0d, %0d, %0d", latents_high, latents_low, latents_inside
        ));
    check(anomaly_seen[0] > 10 && anomaly_seen[1] > 10 && anomaly_seen[3] > 10, $sformatf(
          "anomaly patterns 00, 01, 11: %0d, %0d, %0d",
          anomaly_seen[0],
          anomaly_seen[1],
          anomaly_seen[3]
          ));
    check(shape_slots == 160 && exact_scores >= 20, $sformatf(
          "%0d shape slots, %0d exact scores", shape_slots, exact_scores));
    check(read_upsets >= 60 && unread_upsets >= 40, $sformatf(
          "upsets in read words %0d, in unread words %0d", read_upsets, unread_upsets));
    check(select_flags == 6 && select_silent == 9, $sformatf(
          "select copies flagged %0d, silent %0d", select_flags, select_silent));
    for (int width = LatentBitsMin; width <= LatentWidth; width++) begin
      check(
          width_over_high[width] >= 20 && width_over_low[width] >= 20 &&
              width_high[width] >= 40 && width_low[width] >= 40,
          $sformatf(
          "width %0d: %0d above and %0d below the range, %0d at the top, %0d at the bottom",
          width,
          width_over_high[width],
          width_over_low[width],
          width_high[width],
          width_low[width]
          ));
      $display("width %0d: slots %0d, above %0d, below %0d, at the top %0d, at the bottom %0d",
               width, width_slots[width], width_over_high[width], width_over_low[width],
               width_high[width], width_low[width]);
    end
    $display("shapes: slots %0d, exact scores %0d, upsets in read words %0d, in unread words %0d",
             shape_slots, exact_scores, read_upsets, unread_upsets);
    check(wide_scores >= 8, $sformatf("%0d scores above 16 bits between the thresholds", wide_scores
          ));
    $display("latents at 31, at -32 and inside: %0d, %0d, %0d", latents_high, latents_low,
             latents_inside);
    $display("anomaly patterns 00, 01, 10, 11: %0d, %0d, %0d, %0d", anomaly_seen[0],
             anomaly_seen[1], anomaly_seen[2], anomaly_seen[3]);
    check(dense_results == slots_sent - 2 && score_results == slots_sent - 2, $sformatf(
          "results %0d and %0d for %0d slots", dense_results, score_results, slots_sent));
    $display("slots %0d, checks %0d, errors %0d", slots_sent, checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
