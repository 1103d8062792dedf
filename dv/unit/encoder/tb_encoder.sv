`timescale 1ns / 1ps

module tb_encoder;
  import bz_pkg::*;

  localparam int unsigned RequestCycle = 30;
  localparam int unsigned VerdictCycle = 2;
  localparam int unsigned MetaCycle = 8;
  localparam int unsigned LatentsCycle = 13;
  localparam int unsigned ScoreCycle = 18;
  localparam int unsigned ActCycle = 5;
  localparam int unsigned DecoderCycles = 15;
  localparam int unsigned ModeSlots = 24;
  localparam int unsigned MaxCycles = 60000;
  localparam int unsigned FrameSlots = 160;

  // a broadcast write reaches its working word through the bank's own copy, one cycle later
  localparam int unsigned ParamWriteDelay = 1;

  typedef int frame_t[NumChannels];

  typedef enum {
    SlotFrame,
    SlotEmpty,
    SlotLateFirst,
    SlotMissingWord,
    SlotExtraFirst
  } slot_kind_e;

  typedef struct {
    int unsigned slot;
    bit present;
    int latents[NumLatents];
    bit [NumThresholds-1:0] anomaly;
    int esum;
    longint score;
    int act[NumChannels];
    int shape;
    int width;
    logic [95:0] best;
    logic [95:0] cells;
    logic [95:0] codes;
    bit cells_tied;
    bit cells_empty;
  } expect_t;

  // what the decoder stand-in answers for a slot
  typedef struct {
    bit [NumThresholds-1:0] recon;
    bit suspect;
    bit missing;
  } answer_t;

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
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // stimulus
  logic fe_valid = 1'b0;
  logic fe_first = 1'b0;
  logic [FeDataWidth-1:0] fe_data = '0;
  bz_slot_t slot = '0;
  bz_cfg_t cfg = '0;
  bz_param_wr_t param_wr = '0;
  bz_wd_status_t wd = '0;

  // dut
  bz_param_hit_t param_hit;
  bz_lb_wr_t lb_wr;
  bz_lb_meta_wr_t lb_meta_wr;
  bz_trig_req_t trig_req;
  bz_verdict_t verdict;
  bz_dec_latents_t dec_latents;
  bz_dec_act_t dec_act;
  bz_dec_rsp_t dec_rsp = '0;
  bz_hist_score_t hist_score;
  bz_events_t events;

  bz_encoder u_encoder (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .fe_valid_i   (fe_valid),
      .fe_first_i   (fe_first),
      .fe_data_i    (fe_data),
      .slot_i       (slot),
      .cfg_i        (cfg),
      .wd_i         (wd),
      .param_wr_i   (param_wr),
      .param_hit_o  (param_hit),
      .lb_wr_o      (lb_wr),
      .lb_meta_wr_o (lb_meta_wr),
      .trig_req_o   (trig_req),
      .verdict_o    (verdict),
      .dec_latents_o(dec_latents),
      .dec_act_o    (dec_act),
      .dec_rsp_i    (dec_rsp),
      .hist_score_o (hist_score),
      .events_o     (events)
  );

  // reference parameters
  int pedestal[NumChannels];
  int gain[NumChannels];
  int zs_threshold[NumChannels];
  int scale;
  int conv_weight[NumFilters][KernelSize][KernelSize];
  int conv_bias[NumFilters];
  int dense_weight[NumLatents][DenseInputs];
  int dense_bias[NumLatents];
  int mean[NumLatents];
  int inv_var[NumLatents];
  longint threshold[NumThresholds];

  // Layer shape of the reference, kept apart from cfg: stride 2 or 1, filters F and
  // latents K in use, latent width W, and the index of the shape in the test's list.
  int shape_stride = 2;
  int shape_filters = NumFilters;
  int shape_latents = NumLatents;
  int shape_width = LatentWidth;
  int shape_index = -1;

  // DEAD_MASK of the reference, set ahead of the cfg change that goes with it
  logic [NumChannels-1:0] model_dead_mask = '0;

  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // 10-bit energy code: below 64 the energy, above it the exponent p - 5 over the six bits
  // under the leading one at p
  function automatic int energy_code(input longint energy);
    int p;
    if (energy < 64) return int'(energy);
    p = 15;
    while (!energy[p]) p--;
    return ((p - 5) << 6) | int'((energy >> (p - 6)) & 63);
  endfunction

  // Best-choice list: the six highest codes, of equal codes the lower channel first. The
  // search takes a channel only over a strictly higher code, and it runs up from channel 0.
  function automatic logic [95:0] best_list(input longint energy[NumChannels]);
    logic [95:0] list;
    bit taken[NumChannels];
    list = '0;
    taken = '{default: 1'b0};
    for (int k = 0; k < 6; k++) begin
      int pick;
      int pick_code;
      pick = -1;
      pick_code = 0;
      for (int c = 0; c < NumChannels; c++) begin
        if (!taken[c] && energy_code(energy[c]) > pick_code) begin
          pick = c;
          pick_code = energy_code(energy[c]);
        end
      end
      if (pick >= 0) begin
        taken[pick] = 1'b1;
        list[16*k+:16] = {6'(pick), 10'(pick_code)};
      end
    end
    return list;
  endfunction

  // 8-bit code of a cell's sum: below 8 the sum, above it the exponent p - 2 over the three
  // bits under the leading one at p
  function automatic int sum_code(input longint sum);
    int p;
    if (sum < 8) return int'(sum);
    p = 19;
    while (!sum[p]) p--;
    return ((p - 2) << 3) | int'((sum >> (p - 3)) & 7);
  endfunction

  // Super cell k = 2a + b covers rows 4a to 4a+3 and columns 4b to 4b+3. The full link takes
  // its sum in bits 24k+19:24k and the position of its first highest energy in the four bits
  // above, the half link the code of the sum in bits 8k+7:8k.
  function automatic logic [95:0] super_field(input longint energy[NumChannels], input bit half);
    logic [95:0] field;
    field = '0;
    for (int k = 0; k < 4; k++) begin
      longint sum;
      longint high;
      int peak;
      sum  = 0;
      high = 0;
      peak = 0;
      for (int position = 0; position < 16; position++) begin
        int c;
        c = (4 * (k / 2) + position / 4) * GridSize + 4 * (k % 2) + position % 4;
        sum += energy[c];
        if (energy[c] > high) begin
          high = energy[c];
          peak = position;
        end
      end
      if (half) field[8*k+:8] = 8'(sum_code(sum));
      else field[24*k+:24] = {4'(peak), 20'(sum)};
    end
    return field;
  endfunction

  // a cell whose highest energy is above 0 and held by more than one channel
  function automatic bit cells_tied(input longint energy[NumChannels]);
    for (int k = 0; k < 4; k++) begin
      longint high;
      int count;
      high  = 0;
      count = 0;
      for (int position = 0; position < 16; position++) begin
        longint e;
        e = energy[(4*(k/2)+position/4)*GridSize+4*(k%2)+position%4];
        if (e > high) begin
          high  = e;
          count = 1;
        end else if (e == high) begin
          count++;
        end
      end
      if (high > 0 && count > 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the whole chain from samples to the request fields
  function automatic expect_t model(input frame_t x);
    expect_t result;
    longint energy;
    longint energy_sum;
    longint live_energy[NumChannels];
    longint own_act[NumChannels];
    longint act[NumChannels];
    longint h[DenseInputs];
    longint score;
    longint latent_limit;

    energy_sum = 0;
    for (int c = 0; c < NumChannels; c++) begin
      longint d;
      d = clamp(x[c] - pedestal[c], 0, 4095);
      energy = clamp((d * gain[c]) >>> GainShift, 0, 65535);
      if (energy < zs_threshold[c]) energy = 0;
      live_energy[c] = model_dead_mask[c] ? 0 : energy;
      energy_sum += live_energy[c];
      own_act[c] = clamp(round_shift(energy * scale, cfg.act_shift), 0, 255);
    end
    result.best = best_list(live_energy);
    result.cells = super_field(live_energy, 1'b0);
    result.codes = super_field(live_energy, 1'b1);
    result.cells_tied = cells_tied(live_energy);
    result.cells_empty = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (result.cells[24*k+:20] == '0) result.cells_empty = 1'b1;
    end

    // a masked channel takes the rounded mean of its live neighbors' own activations
    for (int c = 0; c < NumChannels; c++) begin
      act[c] = own_act[c];
      if (model_dead_mask[c]) begin
        longint sum;
        int live;
        int row;
        int column;
        sum = 0;
        live = 0;
        row = c / GridSize;
        column = c % GridSize;
        if (row > 0 && !model_dead_mask[c-GridSize]) begin
          sum += own_act[c-GridSize];
          live++;
        end
        if (row < GridSize - 1 && !model_dead_mask[c+GridSize]) begin
          sum += own_act[c+GridSize];
          live++;
        end
        if (column > 0 && !model_dead_mask[c-1]) begin
          sum += own_act[c-1];
          live++;
        end
        if (column < GridSize - 1 && !model_dead_mask[c+1]) begin
          sum += own_act[c+1];
          live++;
        end
        act[c] = (live == 0) ? 0 : (2 * sum + live) / (2 * live);
      end
      result.act[c] = int'(act[c]);
    end

    // dense input n = 16g + 4q + p, at stride 1 lane l = 4g + p of step q
    for (int n = 0; n < DenseInputs; n++) begin
      int g;
      int q;
      int p;
      int f;
      int r;
      int c;
      int lane;
      bit carried;
      g = n / 16;
      q = (n / 4) % 4;
      p = n % 4;
      lane = 4 * g + p;
      if (shape_stride == 2) begin
        carried = g < shape_filters;
        f = g;
        r = 2 * q;
        c = 2 * p;
      end else begin
        carried = q != 0 && lane < 24 && lane < 12 * shape_filters;
        f = lane / 12;
        r = 2 * q - 1 + (lane % 12) / 6;
        c = lane % 6 + 1;
      end
      h[n] = 0;
      if (carried) begin
        longint y;
        y = conv_bias[f];
        // window centred on grid row r and column c, zero outside the grid
        for (int u = 0; u < KernelSize; u++) begin
          for (int v = 0; v < KernelSize; v++) begin
            int row;
            int column;
            row = r - 1 + u;
            column = c - 1 + v;
            if (row >= 0 && row < GridSize && column >= 0 && column < GridSize) begin
              y += conv_weight[f][u][v] * act[row*GridSize+column];
            end
          end
        end
        h[n] = clamp(round_shift(clamp(y, 0, y), cfg.conv_shift), 0, 255);
      end
    end

    // signed W-bit range of the latents
    latent_limit = 64'sd1 <<< (shape_width - 1);
    score = 0;
    for (int k = 0; k < NumLatents; k++) begin
      longint z;
      z = dense_bias[k];
      for (int n = 0; n < DenseInputs; n++) z += dense_weight[k][n] * h[n];
      result.latents[k] = 0;
      if (k < shape_latents) begin
        result.latents[k] =
            int'(clamp(round_shift(z, cfg.dense_shift), -latent_limit, latent_limit - 1));
        score += inv_var[k] * (result.latents[k] - mean[k]) * (result.latents[k] - mean[k]);
      end
    end
    result.shape = shape_index;
    result.width = shape_width;
    for (int t = 0; t < NumThresholds; t++) result.anomaly[t] = score > threshold[t];
    result.score = score;
    result.esum = int'(clamp(energy_sum >> cfg.esum_shift, 0, 1023));
    return result;
  endfunction

  // anomaly bit t from the distance bit and the reconstruction bit by the mode table
  function automatic bit [NumThresholds-1:0] mode_bits(input bit [2*NumThresholds-1:0] mode,
                                                       input bit [NumThresholds-1:0] distance,
                                                       input bit [NumThresholds-1:0] recon);
    bit [NumThresholds-1:0] bits;
    for (int t = 0; t < NumThresholds; t++) begin
      case (mode[2*t+:2])
        2'd0: bits[t] = distance[t];
        2'd1: bits[t] = recon[t];
        2'd2: bits[t] = distance[t] | recon[t];
        default: bits[t] = distance[t] & recon[t];
      endcase
    end
    return bits;
  endfunction

  function automatic bit decoder_on(input bit [2*NumThresholds-1:0] mode);
    return mode != '0;
  endfunction

  // parameter load, one word per cycle
  task automatic write_word(input int unsigned addr, input int value, input bit bad = 1'b0);
    @(negedge clk);
    param_wr.valid  = 1'b1;
    param_wr.addr   = ParamAddrWidth'(addr);
    param_wr.data   = ParamDataWidth'(value);
    param_wr.parity = map_parity(EncoderMap, ParamAddrWidth'(addr), ParamDataWidth'(value)) ^ bad;
    @(negedge clk);
    param_wr = '0;
  endtask

  task automatic load_model();
    for (int c = 0; c < NumChannels; c++) begin
      pedestal[c] = $urandom_range(300);
      gain[c] = $urandom_range(200, 400);
      zs_threshold[c] = ($urandom_range(3) == 0) ? $urandom_range(8000) : 0;
      write_word(ParamPedestalBase + c, pedestal[c]);
      write_word(ParamGainBase + c, gain[c]);
      write_word(ParamZsThresholdBase + c, zs_threshold[c]);
    end
    scale = $urandom_range(8, 40);
    write_word(ParamScaleAddr, scale);
    for (int f = 0; f < NumFilters; f++) begin
      for (int u = 0; u < KernelSize; u++) begin
        for (int v = 0; v < KernelSize; v++) begin
          conv_weight[f][u][v] = $urandom_range(80) - 30;
          write_word(ParamConvWeightBase + 9 * f + 3 * u + v, conv_weight[f][u][v]);
        end
      end
      conv_bias[f] = $urandom_range(8000) - 4000;
      write_word(ParamConvBiasBase + f, conv_bias[f]);
    end
    for (int k = 0; k < NumLatents; k++) begin
      for (int n = 0; n < DenseInputs; n++) begin
        dense_weight[k][n] = $urandom_range(255) - 128;
        write_word(ParamDenseWeightBase + k * DenseInputs + n, dense_weight[k][n]);
      end
      dense_bias[k] = $urandom_range(65535) - 32768;
      write_word(ParamDenseBiasBase + k, dense_bias[k]);
      mean[k] = $urandom_range(63) - 32;
      write_word(ParamMeanBase + k, mean[k]);
      inv_var[k] = $urandom_range(255);
      write_word(ParamInvVarBase + k, inv_var[k]);
    end
    threshold[0] = 150000;
    threshold[1] = 400000;
    for (int t = 0; t < NumThresholds; t++) begin
      write_word(ParamScoreThrBase + 2 * t, int'(threshold[t] & 16'hFFFF));
      write_word(ParamScoreThrBase + 2 * t + 1, int'(threshold[t] >> 16));
    end
  endtask

  // slot grid, as the timing unit drives it, with the watchdog's unsynchronized flag of the
  // described slot valid in the same cycles as its crossing number
  int lock_cycle = -1;
  int unsync_from = -1;
  int unsync_to = -1;

  function automatic bit unsync_slot(input int s);
    return s >= unsync_from && s < unsync_to && s % 3 != 1;
  endfunction

  always @(negedge clk) begin
    if (lock_cycle >= 0 && cycle > lock_cycle) begin
      int unsigned described;
      described = (cycle - lock_cycle - 1) / WordsPerFrame;
      slot.locked = 1'b1;
      slot.phase = PhaseWidth'(cycle - lock_cycle);
      slot.index = LbRowAddrWidth'(described);
      slot.count = (described > LbRows) ? SlotCountWidth'(LbRows) : SlotCountWidth'(described);
      slot.crossing = CrossingWidth'(described);
      slot.period = '0;
      wd.tag_unsync = unsync_slot(described);
    end else begin
      slot = '0;
      wd.tag_unsync = cycle[0];
    end
    // The other watchdog fields are not the encoder's and move freely. They are hashed from
    // the cycle, so that the draws of the other stimuli stay as they were.
    wd.train = cycle[1];
    wd.unsync = cycle[2];
    wd.restoring = NumStores'(cycle >> 3);
  end

  // Decoder stand-in. Every latents word is answered 15 cycles later with recon bits and a
  // suspect bit drawn for the slot, or not at all when a missing answer is drawn.
  answer_t answers[int];
  int unsigned response_due[$];
  int response_slot[$];
  int unsigned decoder_suspect_percent = 0;
  int unsigned decoder_missing_percent = 0;
  logic [NumLatents-1:0][LatentWidth-1:0] latents_seen[int];
  int act_seen[int][NumChannels];
  int unsigned act_words_seen[int];

  function automatic int slot_of(input int unsigned at, input int unsigned offset);
    return (int'(at) - lock_cycle - int'(WordsPerFrame) + 1 - int'(offset)) / int'(WordsPerFrame);
  endfunction

  always @(posedge clk) begin
    if (rst_n == 3'b111 && lock_cycle >= 0 && dec_latents.valid) begin
      answer_t answer;
      int slot_number;
      slot_number = slot_of(cycle, LatentsCycle);
      check((int'(cycle) - lock_cycle - 3 - int'(LatentsCycle)) % int'(WordsPerFrame) == 0,
            $sformatf("decoder latents in cycle %0d, off the slot grid", cycle));
      answer.recon = NumThresholds'($urandom);
      answer.suspect = $urandom_range(99) < decoder_suspect_percent;
      answer.missing = $urandom_range(99) < decoder_missing_percent;
      answers[slot_number] = answer;
      latents_seen[slot_number] = dec_latents.latents;
      response_due.push_back(cycle + DecoderCycles);
      response_slot.push_back(slot_number);
    end
    if (rst_n == 3'b111 && lock_cycle >= 0 && dec_act.valid) begin
      int slot_number;
      int q;
      q = int'(dec_act.quarter);
      slot_number = slot_of(cycle, ActCycle - 3 + q);
      check((int'(cycle) - lock_cycle - int'(ActCycle) - q) % int'(WordsPerFrame) == 0,
            $sformatf("decoder activations of quarter %0d in cycle %0d", q, cycle));
      for (int l = 0; l < LanesPerWord; l++) begin
        act_seen[slot_number][LanesPerWord*q+l] = int'(dec_act.act[l]);
      end
      if (act_words_seen.exists(slot_number)) act_words_seen[slot_number]++;
      else act_words_seen[slot_number] = 1;
    end
  end

  always @(negedge clk) begin
    dec_rsp = '0;
    if (response_due.size() > 0 && response_due[0] == cycle) begin
      int slot_number;
      void'(response_due.pop_front());
      slot_number = response_slot.pop_front();
      if (!answers[slot_number].missing) begin
        dec_rsp.valid = 1'b1;
        dec_rsp.recon = answers[slot_number].recon;
        dec_rsp.suspect = answers[slot_number].suspect;
        // err is the histogram's and must not reach the request. It is hashed from the
        // slot rather than drawn, so that the draws of the other stimuli stay as they were.
        dec_rsp.err = ErrWidth'(32'(slot_number) * 32'h9E37_79B1);
      end
    end
  end

  // framing verdict in cycle 2 and metadata in cycle 8 of every slot after lock
  bit present_of[int];
  int unsigned verdicts = 0;
  int unsigned verdicts_empty = 0;
  int unsigned metas = 0;
  int unsigned metas_unsync = 0;

  function automatic bit was_present(input int s);
    return present_of.exists(s) ? present_of[s] : 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n == 3'b111 && lock_cycle >= 0) begin
      int at_verdict;
      int at_meta;
      at_verdict = int'(cycle) - lock_cycle - 3 - int'(VerdictCycle);
      at_meta = int'(cycle) - lock_cycle - 3 - int'(MetaCycle);
      if (at_verdict >= 0 && at_verdict % int'(WordsPerFrame) == 0) begin
        int s;
        s = at_verdict / int'(WordsPerFrame);
        check(verdict.valid && verdict.present == was_present(s), $sformatf(
              "slot %0d verdict %p, present %0b", s, verdict, was_present(s)));
        verdicts++;
        if (!verdict.present) verdicts_empty++;
      end else begin
        check(!verdict.valid, $sformatf("verdict out of turn in cycle %0d", cycle));
      end
      if (at_meta >= 0 && at_meta % int'(WordsPerFrame) == 0) begin
        int s;
        s = at_meta / int'(WordsPerFrame);
        check(lb_meta_wr.valid && lb_meta_wr.row == LbRowAddrWidth'(s) &&
                lb_meta_wr.meta.crossing == CrossingWidth'(s) && lb_meta_wr.meta.period_low == '0 &&
                lb_meta_wr.meta.empty == !was_present(s) &&
                lb_meta_wr.meta.unsync == unsync_slot(s), $sformatf(
              "slot %0d metadata %p, present %0b, unsync %0b", s, lb_meta_wr, was_present(s),
              unsync_slot(s)));
        metas++;
        if (lb_meta_wr.meta.unsync) metas_unsync++;
      end else begin
        check(!lb_meta_wr.valid, $sformatf("metadata out of turn in cycle %0d", cycle));
      end
    end else if (rst_n == 3'b111) begin
      check(!verdict.valid && !lb_meta_wr.valid, "verdict or metadata before lock");
    end
  end

  // scores for the histogram, one in cycle 18 of every slot after lock
  longint hist_scores[int];
  int unsigned hist_scores_compared = 0;
  int unsigned hist_scores_missing = 0;
  int unsigned hist_scores_total = 0;

  always @(posedge clk) begin
    if (rst_n == 3'b111 && hist_score.valid) begin
      int slot_number;
      check(lock_cycle >= 0 && (int'(cycle) - lock_cycle - 3 - int'(ScoreCycle)) %
              int'(WordsPerFrame) == 0, $sformatf("histogram score in cycle %0d, off the slot grid",
                                                  cycle));
      slot_number = slot_of(cycle, ScoreCycle);
      check(slot_number >= 0 && !hist_scores.exists(slot_number), $sformatf(
            "second histogram score for slot %0d", slot_number));
      hist_scores[slot_number] = longint'(hist_score.score);
      hist_scores_total++;
    end
  end

  // expected requests, the cycles with the run flag low, the payload of each cycle with
  // another payload than the latents and the cycles on the half link
  expect_t expected[$];
  int run_low_cycles[$];
  logic [1:0] payload_cycles[int];
  bit half_cycles[int];
  int unsigned super_full = 0;
  int unsigned super_half = 0;
  int unsigned super_masked = 0;
  int unsigned super_tied = 0;
  int unsigned super_empty = 0;
  int unsigned super_esum_checked = 0;
  int super_upset = -1;
  int super_off_upset = -1;
  int best_off_upset = -1;
  int unsigned super_upset_hits = 0;
  int unsigned super_off_upset_hits = 0;
  int unsigned best_off_upset_hits = 0;
  int unsigned best_compared = 0;
  int unsigned best_masked = 0;
  int unsigned best_short = 0;
  int unsigned best_tied = 0;
  int unsigned latents_masked = 0;
  int unsigned requests = 0;
  int unsigned present_checked = 0;
  int unsigned suspect_seen = 0;
  int bad_word_from = -1;
  int bad_word_to = -1;
  int align_upset = -1;
  int best_upset = -1;
  int latents_upset = -1;
  int unsigned best_upset_hits = 0;
  int unsigned latents_upset_hits = 0;
  int esum_upset = -1;
  int pair_upset = -1;
  int anomaly_upset = -1;
  int first_mode_slot = -1;
  int unsigned suspect_before_modes = 0;
  int unsigned decoder_flagged = 0;
  int unsigned decoder_ignored = 0;
  int unsigned recon_decided = 0;
  longint scores_seen[$];
  int unsigned compared_in_modes = 0;
  int unsigned distance_set[NumThresholds] = '{default: 0};
  int unsigned modes_compared[int];
  int unsigned tmr_upsets = 0;
  int unsigned shape_compared[int];
  int unsigned narrow_high = 0;
  int unsigned narrow_low = 0;
  int unsigned hits_before_shapes = 0;
  int unsigned unsync_compared = 0;

  // one slot of input words, with the framing faults the grid must catch
  task automatic send_slot(input slot_kind_e kind, input frame_t x);
    expect_t item;
    int unsigned slot_number;
    item = model(x);
    item.present = (kind == SlotFrame);
    for (int q = 0; q < WordsPerFrame; q++) begin
      @(negedge clk);
      if (lock_cycle < 0) lock_cycle = cycle;
      slot_number = (cycle - lock_cycle) / WordsPerFrame;
      fe_valid = 1'b1;
      fe_first = (q == 0);
      for (int j = 0; j < LanesPerWord; j++) begin
        fe_data[SampleWidth*j+:SampleWidth] = SampleWidth'(x[LanesPerWord*q+j]);
      end
      case (kind)
        SlotEmpty: fe_valid = 1'b0;
        SlotLateFirst: fe_first = (q == 1);
        SlotMissingWord: fe_valid = (q != 2);
        SlotExtraFirst: fe_first = (q == 0 || q == 3);
        default: ;
      endcase
    end
    item.slot = slot_number;
    present_of[slot_number] = item.present;
    expected.push_back(item);
  endtask

  function automatic frame_t random_frame(input int occupancy);
    frame_t x;
    for (int c = 0; c < NumChannels; c++) begin
      x[c] = ($urandom_range(99) < occupancy) ? $urandom_range(4095) : $urandom_range(60);
    end
    return x;
  endfunction

  // frames for the best-choice list: a few channels above 0, or every channel at full scale
  // so that many energies saturate and share one code
  function automatic frame_t sparse_frame(input int channels);
    frame_t x;
    x = '{default: 0};
    for (int i = 0; i < channels; i++) x[$urandom_range(NumChannels - 1)] = $urandom_range(4095);
    return x;
  endfunction

  function automatic frame_t full_frame();
    frame_t x;
    x = '{default: 4095};
    return x;
  endfunction

  function automatic frame_t best_frame(input int s);
    case (s % 4)
      0: return sparse_frame(s % 9);
      1: return full_frame();
      default: return random_frame(50);
    endcase
  endfunction

  // TRIG_PAYLOAD, DEAD_MASK and LINK_HALF as the register file changes them: the run flag
  // low for one cycle, then the new values with the run flag high again, from the next
  // slot's first word
  task automatic set_payload_and_mask(input logic [1:0] payload, input logic [NumChannels-1:0] mask,
                                      input bit half = 1'b0);
    model_dead_mask = mask;
    cfg.run = 1'b0;
    fork
      begin
        @(negedge clk);
        cfg.run = 1'b1;
        cfg.trig_payload = payload;
        cfg.dead_mask = mask;
        cfg.shape.link_half = half;
      end
    join_none
  endtask

  // Request monitor, sampling at the rising edge because the request follows the slot grid
  // inputs. The run flag is logged in the same block ahead of the check, because a low flag
  // in the request cycle itself (cycle 30) must count and a separate block may run later.
  always @(posedge clk) begin
    if (!cfg.run) run_low_cycles.push_back(cycle);
    if (cfg.trig_payload != '0) payload_cycles[cycle] = cfg.trig_payload;
    if (cfg.shape.link_half) half_cycles[cycle] = 1'b1;
    if (trig_req.valid) begin
      requests++;
      if (!hist_scores.exists(slot_of(cycle, RequestCycle))) begin
        hist_scores_missing++;
        check(0, $sformatf("no histogram score for the slot of the request in cycle %0d", cycle));
      end
      if (expected.size() == 0) begin
        check(!trig_req.present, "frame present in a slot after the input stopped");
      end else begin
        expect_t item;
        int unsigned word3;
        bit suspect;
        bit suspect_known;
        bit unsync_only;
        logic [1:0] payload;
        bit half;
        logic [NumLatents*LatentWidth-1:0] latents;
        bit [NumThresholds-1:0] expected_anomaly;
        item  = expected.pop_front();
        // thresholds change only with the run flag low, so a slot that sees the change is suspect
        for (int t = 0; t < NumThresholds; t++) item.anomaly[t] = item.score > threshold[t];
        word3 = lock_cycle + WordsPerFrame * item.slot + WordsPerFrame - 1;
        check(cycle == word3 + RequestCycle, $sformatf(
              "slot %0d request in cycle %0d after word 3, expected %0d",
              item.slot,
              cycle - word3,
              RequestCycle
              ));
        check(trig_req.tag == TagWidth'(item.slot), $sformatf(
              "slot %0d tag %0d", item.slot, trig_req.tag));
        check(trig_req.present == item.present, $sformatf(
              "slot %0d present %0b, expected %0b", item.slot, trig_req.present, item.present));

        // the run flag counts from phase 0 to this cycle, and a bad weight for its use cycles
        suspect = 1'b0;
        foreach (run_low_cycles[i]) begin
          if (run_low_cycles[i] >= word3 - 3 && run_low_cycles[i] <= cycle) suspect = 1'b1;
        end
        suspect_known = 1'b1;

        // an upset in an alignment entry is seen by the next read of that entry
        if (align_upset >= 0 && cycle >= align_upset && cycle <= align_upset + 11) suspect = 1'b1;
        // the lists held by the best-choice unit at an upset are those of the next three takes,
        // and with the latents selected the unit flags nothing
        if (best_upset >= 0 && word3 + 18 >= best_upset && word3 + 18 <= best_upset + 11) begin
          suspect = 1'b1;
        end
        // the super-cell unit holds a field from cycle 7 to its take in cycle 18 in three
        // entries, so an upset of all three flags the slots of the next three takes
        if (super_upset >= 0 && word3 + 18 >= super_upset && word3 + 18 <= super_upset + 11) begin
          suspect = 1'b1;
        end
        if (esum_upset >= 0 && esum_upset > word3 + 6 && esum_upset <= word3 + 13) suspect = 1'b1;
        if (pair_upset >= 0 && cycle == pair_upset + 1) suspect = 1'b1;
        if (anomaly_upset >= 0 && cycle == anomaly_upset) suspect = 1'b1;

        // the decoder's verdict counts only while it is enabled
        if (answers[item.slot].suspect || answers[item.slot].missing) begin
          if (!decoder_on(cfg.anomaly_mode)) begin
            decoder_ignored++;
          end else begin
            if (!suspect) decoder_flagged++;
            suspect = 1'b1;
          end
        end
        if (bad_word_from >= 0) begin
          int first_use;
          int last_use;
          first_use = word3 + 5;
          last_use  = word3 + 8;
          if (last_use > bad_word_from && (bad_word_to < 0 || first_use <= bad_word_to)) begin
            if (first_use > bad_word_from && (bad_word_to < 0 || last_use <= bad_word_to)) begin
              suspect = 1'b1;
            end else begin
              suspect_known = 1'b0;
            end
          end
        end
        // a slot taken with its numbers unsynchronized is suspect and otherwise unchanged
        unsync_only = unsync_slot(item.slot) && suspect_known && !suspect;
        if (unsync_slot(item.slot)) suspect = 1'b1;
        if (suspect_known) begin
          check(trig_req.suspect == suspect, $sformatf(
                "slot %0d suspect %0b, expected %0b", item.slot, trig_req.suspect, suspect));
        end
        if (trig_req.suspect && !unsync_slot(item.slot)) begin
          suspect_seen++;
          if (first_mode_slot < 0 || int'(item.slot) < first_mode_slot) suspect_before_modes++;
        end
        if (unsync_only && item.present) unsync_compared++;

        if (item.present && (!trig_req.suspect || unsync_only)) begin
          present_checked++;
          if (item.shape >= 0) begin
            if (!shape_compared.exists(item.shape)) shape_compared[item.shape] = 0;
            shape_compared[item.shape]++;
          end
          scores_seen.push_back(item.score);

          // The encoder's copy takes TRIG_PAYLOAD in cycle 17 and selects with it in cycle 18,
          // and with the list or the cells selected the latents are checked at the decoder's
          // input. The super-cell unit's copy of LINK_HALF forms the field in cycle 6 with the
          // value of cycle 5.
          payload = payload_cycles.exists(word3 + 17) ? payload_cycles[word3+17] : 2'd0;
          half = half_cycles.exists(word3 + 5);
          if (payload == 2'd2) begin
            check(trig_req.latents == (half ? item.codes : item.cells), $sformatf(
                  "slot %0d super cells %h on the %s link, expected %h", item.slot,
                  trig_req.latents, half ? "half" : "full", half ? item.codes : item.cells));
            if (half) super_half++;
            else super_full++;
            if (cfg.dead_mask != '0) super_masked++;
            if (item.cells_tied) super_tied++;
            if (item.cells_empty) super_empty++;
            // the four sums against the frame's energy sum
            if (!half) begin
              longint total;
              total = 0;
              for (int k = 0; k < 4; k++) total += longint'(trig_req.latents[24*k+:20]);
              check(longint'(trig_req.esum) == clamp(total >> cfg.esum_shift, 0, 1023), $sformatf(
                    "slot %0d super-cell sums %0d against the energy sum %0d", item.slot, total,
                    trig_req.esum));
              super_esum_checked++;
            end
            latents = latents_seen[item.slot];
          end else if (payload == 2'd1) begin
            check(trig_req.latents == item.best, $sformatf(
                  "slot %0d best-choice list %h, expected %h", item.slot, trig_req.latents,
                  item.best));
            best_compared++;
            if (cfg.dead_mask != '0) best_masked++;
            if (item.best[95:80] == '0) best_short++;
            for (int k = 1; k < 6; k++) begin
              if (item.best[16*k+:10] != '0 && item.best[16*k+:10] == item.best[16*(k-1)+:10]) begin
                best_tied++;
                break;
              end
            end
            latents = latents_seen[item.slot];
          end else begin
            check(latents_seen[item.slot] == trig_req.latents, $sformatf(
                  "slot %0d decoder latents differ from the request's", item.slot));
            if (cfg.dead_mask != '0) latents_masked++;
            latents = trig_req.latents;
          end
          for (int k = 0; k < NumLatents; k++) begin
            logic signed [LatentWidth-1:0] latent;
            latent = latents[LatentWidth*k+:LatentWidth];
            if (item.width < LatentWidth && item.latents[k] == (1 << (item.width - 1)) - 1) begin
              narrow_high++;
            end
            if (item.width < LatentWidth && item.latents[k] == -(1 << (item.width - 1))) begin
              narrow_low++;
            end
            check(int'(latent) == item.latents[k], $sformatf(
                  "slot %0d latent %0d is %0d, expected %0d", item.slot, k, latent, item.latents[k]
                  ));
          end
          expected_anomaly = mode_bits(cfg.anomaly_mode, item.anomaly, answers[item.slot].recon);
          if (expected_anomaly != item.anomaly) recon_decided++;
          if (first_mode_slot >= 0 && int'(item.slot) >= first_mode_slot) begin
            compared_in_modes++;
            for (int t = 0; t < NumThresholds; t++) distance_set[t] += item.anomaly[t];
          end
          if (!modes_compared.exists(int'(cfg.anomaly_mode))) begin
            modes_compared[int'(cfg.anomaly_mode)] = 0;
          end
          modes_compared[int'(cfg.anomaly_mode)]++;
          check(trig_req.anomaly == expected_anomaly, $sformatf(
                "slot %0d mode %b anomaly %b, expected %b (distance %b, recon %b)", item.slot,
                cfg.anomaly_mode, trig_req.anomaly, expected_anomaly, item.anomaly,
                answers[item.slot].recon));
          check(act_words_seen[item.slot] == WordsPerFrame, $sformatf(
                "slot %0d has %0d activation words for the decoder", item.slot,
                act_words_seen[item.slot]));
          for (int c = 0; c < NumChannels; c++) begin
            check(act_seen[item.slot][c] == item.act[c], $sformatf(
                  "slot %0d decoder activation %0d is %0d, expected %0d", item.slot, c,
                  act_seen[item.slot][c], item.act[c]));
          end
          check(int'(trig_req.esum) == item.esum, $sformatf(
                "slot %0d esum %0d, expected %0d", item.slot, trig_req.esum, item.esum));
          if (hist_scores.exists(item.slot)) begin
            check(hist_scores[item.slot] == item.score, $sformatf(
                  "slot %0d histogram score %0d, expected %0d", item.slot,
                  hist_scores[item.slot], item.score));
            hist_scores_compared++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (events.parity_hit && best_upset >= 0 && cycle >= best_upset &&
        cycle <= best_upset + 12) begin
      best_upset_hits++;
    end
    if (events.parity_hit && super_upset >= 0 && cycle >= super_upset &&
        cycle <= super_upset + 12) begin
      super_upset_hits++;
    end
    if (events.parity_hit && super_off_upset >= 0 && cycle >= super_off_upset &&
        cycle <= super_off_upset + 12) begin
      super_off_upset_hits++;
    end
    if (events.parity_hit && best_off_upset >= 0 && cycle >= best_off_upset &&
        cycle <= best_off_upset + 12) begin
      best_off_upset_hits++;
    end
    if (events.parity_hit && latents_upset >= 0 && cycle >= latents_upset &&
        cycle <= latents_upset + 16) begin
      latents_upset_hits++;
    end
  end

  // one bit of every hold entry of the best-choice unit
  task automatic upset_best_hold(output int at);
    u_encoder.u_best.g_hold[0].u_hold_reg.data_q[3] ^= 1'b1;
    u_encoder.u_best.g_hold[1].u_hold_reg.data_q[40] ^= 1'b1;
    u_encoder.u_best.g_hold[2].u_hold_reg.data_q[90] ^= 1'b1;
    at = cycle;
  endtask

  // one bit of every hold entry of the super-cell unit
  task automatic upset_super_hold(output int at);
    u_encoder.u_super.g_hold[0].u_hold_reg.data_q[5] ^= 1'b1;
    u_encoder.u_super.g_hold[1].u_hold_reg.data_q[37] ^= 1'b1;
    u_encoder.u_super.g_hold[2].u_hold_reg.data_q[95] ^= 1'b1;
    at = cycle;
  endtask

  int hits_of_bad_word = 0;
  int hits_of_other_words = 0;
  int unsigned bad_word;

  always @(posedge clk) begin
    if (param_hit.valid && lock_cycle >= 0) begin
      if (int'(param_hit.addr) == bad_word) hits_of_bad_word++;
      else hits_of_other_words++;
    end
  end

  // A grid recovery of four cycles in the middle of a slot. Everything in flight is lost, so the
  // bench forgets it, and the slot numbers start again at the next lock.
  int unsigned grid_resets = 0;

  task automatic grid_reset(input frame_t x, input int unsigned cut_word);
    for (int q = 0; q < cut_word; q++) begin
      @(negedge clk);
      fe_valid = 1'b1;
      fe_first = (q == 0);
      for (int j = 0; j < LanesPerWord; j++) begin
        fe_data[SampleWidth*j+:SampleWidth] = SampleWidth'(x[LanesPerWord*q+j]);
      end
    end
    @(negedge clk);
    rst_n = '0;
    lock_cycle = -1;
    expected.delete();
    response_due.delete();
    response_slot.delete();
    answers.delete();
    hist_scores.delete();
    latents_seen.delete();
    act_seen.delete();
    act_words_seen.delete();
    present_of.delete();
    repeat (4) begin
      fe_valid = 1'($urandom);
      fe_first = 1'($urandom);
      fe_data = {FeDataWidth / 32{$urandom}};
      @(negedge clk);
    end
    rst_n = '1;
    fe_valid = 1'b0;
    repeat ($urandom_range(1, 6)) @(negedge clk);
    grid_resets++;
  endtask

  // Present bit of side-band entry e (1 to 8), cleared in the given copies. Entry e holds a slot
  // from its cycle 4e-3 to 4e, and entry 1 takes the bit in cycle 1.
  localparam int unsigned RecordBits = 1 + 1 + TagWidth + 1;
  localparam int unsigned PresentBit = TagWidth + 1;
  int unsigned present_deposits = 0;

  task automatic clear_present(input int s, input int unsigned entry, input int unsigned cycle_in_slot,
                               input bit [2:0] copies);
    int unsigned index;
    index = (entry - 1) * RecordBits + PresentBit;
    while (cycle != lock_cycle + WordsPerFrame * s + 3 + cycle_in_slot) @(negedge clk);
    if (copies[0]) u_encoder.u_records.g_copy[0].value_q[index] = 1'b0;
    if (copies[1]) u_encoder.u_records.g_copy[1].value_q[index] = 1'b0;
    if (copies[2]) u_encoder.u_records.g_copy[2].value_q[index] = 1'b0;
    present_deposits++;
  endtask

  // one copy of one of the encoder's own triplicated registers, a fixed bit per copy
  task automatic upset_copy(input int unsigned target, input int unsigned copy);
    case ({target[2:0], copy[1:0]})
      5'h00: u_encoder.u_esum_pointer.g_copy[0].value_q[0] ^= 1'b1;
      5'h01: u_encoder.u_esum_pointer.g_copy[1].value_q[0] ^= 1'b1;
      5'h02: u_encoder.u_esum_pointer.g_copy[2].value_q[0] ^= 1'b1;
      5'h04: u_encoder.u_align_pointer.g_copy[0].value_q[0] ^= 1'b1;
      5'h05: u_encoder.u_align_pointer.g_copy[1].value_q[1] ^= 1'b1;
      5'h06: u_encoder.u_align_pointer.g_copy[2].value_q[0] ^= 1'b1;
      5'h08: u_encoder.u_run_count.g_copy[0].value_q[0] ^= 1'b1;
      5'h09: u_encoder.u_run_count.g_copy[1].value_q[3] ^= 1'b1;
      5'h0A: u_encoder.u_run_count.g_copy[2].value_q[5] ^= 1'b1;
      5'h0C: u_encoder.u_payload.g_copy[0].value_q[0] ^= 1'b1;
      5'h0D: u_encoder.u_payload.g_copy[1].value_q[0] ^= 1'b1;
      5'h0E: u_encoder.u_payload.g_copy[2].value_q[0] ^= 1'b1;
      5'h10: u_encoder.u_phase.g_copy[0].value_q[0] ^= 1'b1;
      5'h11: u_encoder.u_phase.g_copy[1].value_q[1] ^= 1'b1;
      5'h12: u_encoder.u_phase.g_copy[2].value_q[0] ^= 1'b1;
      5'h14: u_encoder.u_verdict.g_copy[0].value_q[0] ^= 1'b1;
      5'h15: u_encoder.u_verdict.g_copy[1].value_q[1] ^= 1'b1;
      5'h16: u_encoder.u_verdict.g_copy[2].value_q[0] ^= 1'b1;
      default: $fatal(1, "no register %0d copy %0d", target, copy);
    endcase
  endtask

  initial begin
    int unsigned kinds;
    int k;
    int n;

    void'($urandom(32'h0e9c_0de5));
    decoder_suspect_percent = 10;
    decoder_missing_percent = 5;
    cfg = '0;
    cfg.act_shift = 12;
    cfg.conv_shift = 6;
    cfg.dense_shift = 12;
    cfg.esum_shift = 6;
    cfg.period_len = PeriodLenReset;
    cfg.latency = LatencyReset;
    cfg.shape = ShapeReset;

    repeat (4) @(negedge clk);
    rst_n = '1;
    load_model();
    repeat (3) @(negedge clk);
    cfg.run = 1'b1;
    unsync_from = 12;
    unsync_to = 32;
    repeat (2) @(negedge clk);

    // frames back to back, then framing faults mixed in
    for (int s = 0; s < FrameSlots; s++) begin
      slot_kind_e kind;
      kind = SlotFrame;
      if (s >= 40 && $urandom_range(5) == 0) kind = slot_kind_e'($urandom_range(4));
      send_slot(kind, random_frame((s % 2 == 0) ? 20 : 90));
    end

    // single cycles in the configuration state, one in each phase, mark every slot in flight
    fork
      begin
        repeat (37) @(negedge clk);
        for (int pulse = 0; pulse < WordsPerFrame; pulse++) begin
          cfg.run = 1'b0;
          @(negedge clk);
          cfg.run = 1'b1;
          repeat (48) @(negedge clk);
        end
      end
    join_none
    for (int s = 0; s < 60; s++) send_slot(SlotFrame, random_frame(50));

    // a dense weight with bad parity marks the slots that use it and is reported
    k = $urandom_range(NumLatents - 1);
    n = $urandom_range(DenseInputs - 1);
    bad_word = ParamDenseWeightBase + k * DenseInputs + n;
    fork
      begin
        @(negedge clk);
        param_wr.valid  = 1'b1;
        param_wr.addr   = ParamAddrWidth'(bad_word);
        param_wr.data   = ParamDataWidth'(dense_weight[k][n]);
        param_wr.parity = !map_parity(EncoderMap, param_wr.addr, param_wr.data);
        bad_word_from   = cycle + ParamWriteDelay;
        @(negedge clk);
        param_wr = '0;
        repeat (40) @(negedge clk);
        param_wr.valid = 1'b1;
        param_wr.addr = ParamAddrWidth'(bad_word);
        param_wr.data = ParamDataWidth'(dense_weight[k][n]);
        param_wr.parity = map_parity(EncoderMap, param_wr.addr, param_wr.data);
        bad_word_to = cycle + ParamWriteDelay;
        @(negedge clk);
        param_wr = '0;
      end
    join_none
    for (int s = 0; s < 30; s++) send_slot(SlotFrame, random_frame(50));

    // upsets in every entry of the alignment delay and of the energy-sum delay
    fork
      begin
        repeat (21) @(negedge clk);
        for (int i = 0; i < 3; i++) begin
          int unsigned bit_index;
          bit_index = $urandom_range(NumLatents * LatentWidth + NumThresholds + EsumWidth - 1);
          case (i)
            0: u_encoder.g_align[0].u_align_reg.data_q[bit_index] ^= 1'b1;
            1: u_encoder.g_align[1].u_align_reg.data_q[bit_index] ^= 1'b1;
            default: u_encoder.g_align[2].u_align_reg.data_q[bit_index] ^= 1'b1;
          endcase
        end
        align_upset = cycle;
        repeat (40) @(negedge clk);
        for (int i = 0; i < 2; i++) begin
          int unsigned bit_index;
          bit_index = $urandom_range(EsumRawWidth - 1);
          if (i == 0) u_encoder.g_esum[0].u_esum_reg.data_q[bit_index] ^= 1'b1;
          else u_encoder.g_esum[1].u_esum_reg.data_q[bit_index] ^= 1'b1;
        end
        esum_upset = cycle;
        $display("upsets: alignment entries in cycle %0d, energy-sum entries in cycle %0d",
                 align_upset, esum_upset);
      end
    join_none
    for (int s = 0; s < 30; s++) send_slot(SlotFrame, random_frame(50));

    // Every copy of the energy-sum pointer, the alignment pointer, the run count, the payload,
    // the phase and the verdict is upset in turn. The mismatch event must rise at once and fall
    // after the next edge, and the frames must still match the model with no slot suspect.
    fork
      begin
        repeat (5) @(negedge clk);
        for (int target = 0; target < 6; target++) begin
          for (int copy = 0; copy < 3; copy++) begin
            check(!events.tmr_mismatch, "copy mismatch before an upset");
            upset_copy(target, copy);
            #0.5;
            check(events.tmr_mismatch, $sformatf(
                  "no copy mismatch after an upset of register %0d copy %0d", target, copy));
            tmr_upsets++;
            @(posedge clk);
            #0.5;
            check(!events.tmr_mismatch, $sformatf(
                  "register %0d copy %0d not repaired after one edge", target, copy));
            repeat (6) @(negedge clk);
          end
        end
      end
    join_none
    for (int s = 0; s < 16; s++) send_slot(SlotFrame, random_frame(50));

    // anomaly modes, every field value on both bits, each set with the run flag low for a cycle
    first_mode_slot = (cycle - lock_cycle) / WordsPerFrame + 1;
    fork
      begin
        bit [2*NumThresholds-1:0] modes[5];
        modes = '{4'b0100, 4'b1110, 4'b1011, 4'b0001, 4'b0000};
        foreach (modes[i]) begin
          repeat (3) @(negedge clk);
          cfg.run = 1'b0;
          cfg.anomaly_mode = modes[i];
          // thresholds moved into the score range, so that distance bits take both values
          if (i == 0) begin
            scores_seen.sort();
            threshold[0] = scores_seen[scores_seen.size()/2];
            threshold[1] = scores_seen[scores_seen.size()*3/4];
            for (int t = 0; t < NumThresholds; t++) begin
              write_word(ParamScoreThrBase + 2 * t, int'(threshold[t] & 16'hFFFF));
              write_word(ParamScoreThrBase + 2 * t + 1, int'(threshold[t] >> 16));
            end
          end
          @(negedge clk);
          cfg.run = 1'b1;
          repeat (WordsPerFrame * ModeSlots - 4 - ((i == 0) ? 8 : 0)) @(negedge clk);
        end
      end
      begin
        // one upset in each anomaly register, in the cycle that reads it
        repeat (WordsPerFrame * ModeSlots + 50) @(negedge clk);
        while (slot.phase != PhaseWidth'(0)) @(negedge clk);
        u_encoder.u_pair.data_q[0] ^= 1'b1;
        pair_upset = cycle;
        repeat (WordsPerFrame * ModeSlots) @(negedge clk);
        while (slot.phase != PhaseWidth'(1)) @(negedge clk);
        u_encoder.u_anomaly.data_q[1] ^= 1'b1;
        anomaly_upset = cycle;
        $display("upsets: pair register in cycle %0d, anomaly register in cycle %0d", pair_upset,
                 anomaly_upset);
      end
    join_none
    for (int s = 0; s < 5 * ModeSlots + 2; s++) send_slot(SlotFrame, random_frame(50));

    // Layer shapes, each set with the run flag low for one cycle between two slots: four
    // filters at stride 2 and two at stride 1, with 1, 8 and 16 latents, then one filter at
    // stride 1, then latents of 3 and 2 bits. Parity upsets go into words that the shape
    // does not read and into one that it reads.
    begin
      int shapes[10][4] = '{
          '{2, 4, 1, 6},
          '{2, 4, 8, 6},
          '{2, 4, 16, 6},
          '{1, 2, 1, 6},
          '{1, 2, 8, 6},
          '{1, 2, 16, 6},
          '{1, 1, 4, 6},
          '{2, 8, 16, 6},
          '{2, 8, 16, 3},
          '{1, 2, 10, 2}
      };
      int unsigned unread_words[$];
      hits_before_shapes = hits_of_bad_word;
      foreach (shapes[i]) begin
        cfg.run = 1'b0;
        shape_stride = shapes[i][0];
        shape_filters = shapes[i][1];
        shape_latents = shapes[i][2];
        shape_width = shapes[i][3];
        shape_index = i;
        cfg.shape.conv_stride = (shape_stride == 2);
        cfg.shape.conv_filters = FilterCountWidth'(shape_filters - 1);
        cfg.shape.latents = LatentCountWidth'(shape_latents - 1);
        cfg.shape.latent_bits = LatentBitsWidth'(LatentWidth - shape_width);
        cfg.shape.dec_filters = FilterCountWidth'($urandom);
        fork
          begin
            @(negedge clk);
            cfg.run = 1'b1;
          end
        join_none
        if (shape_stride == 1 && shape_latents == 8) begin
          // unread: a weight of step 0, one of lane 25, one of latent 12 and the bias,
          // mean and inverse variance of latent 12
          unread_words = '{
              ParamDenseWeightBase + 3 * DenseInputs + 16 * 1 + 2,
              ParamDenseWeightBase + 2 * DenseInputs + 16 * 6 + 4 * 2 + 1,
              ParamDenseWeightBase + 12 * DenseInputs + 16 * 2 + 4 * 3,
              ParamDenseBiasBase + 12,
              ParamMeanBase + 12,
              ParamInvVarBase + 12
          };
          // read: latent 7, filter 1 at centre (6, 6), lane 23 of step 3
          k = 7;
          n = 16 * 5 + 4 * 3 + 3;
          bad_word = ParamDenseWeightBase + k * DenseInputs + n;
          fork
            begin
              repeat (8) @(negedge clk);
              foreach (unread_words[w]) begin
                param_wr.valid  = 1'b1;
                param_wr.addr   = ParamAddrWidth'(unread_words[w]);
                param_wr.data   = ParamDataWidth'($urandom);
                param_wr.parity = !map_parity(EncoderMap, param_wr.addr, param_wr.data);
                @(negedge clk);
              end
              param_wr.valid  = 1'b1;
              param_wr.addr   = ParamAddrWidth'(bad_word);
              param_wr.data   = ParamDataWidth'(dense_weight[k][n]);
              param_wr.parity = !map_parity(EncoderMap, param_wr.addr, param_wr.data);
              bad_word_from   = cycle + ParamWriteDelay;
              bad_word_to     = -1;
              @(negedge clk);
              param_wr = '0;
              repeat (30) @(negedge clk);
              param_wr.valid = 1'b1;
              param_wr.addr = ParamAddrWidth'(bad_word);
              param_wr.data = ParamDataWidth'(dense_weight[k][n]);
              param_wr.parity = map_parity(EncoderMap, param_wr.addr, param_wr.data);
              bad_word_to = cycle + ParamWriteDelay;
              @(negedge clk);
              param_wr = '0;
            end
          join_none
        end
        // a bad word that the shape reads flags the slots for 30 cycles, so more slots go there
        for (int s = 0; s < ((unread_words.size() > 0) ? 30 : 20); s++) begin
          send_slot(SlotFrame, random_frame(50));
        end
        // the unread words go back to their values while the shape still ignores them
        if (unread_words.size() > 0) begin
          fork
            begin
              foreach (unread_words[w]) begin
                int unsigned word;
                int value;
                word = unread_words[w];
                if (word >= ParamInvVarBase) value = inv_var[word-ParamInvVarBase];
                else if (word >= ParamMeanBase) value = mean[word-ParamMeanBase];
                else if (word >= ParamDenseBiasBase) value = dense_bias[word-ParamDenseBiasBase];
                else begin
                  value = dense_weight[(word-ParamDenseWeightBase)/DenseInputs]
                      [(word-ParamDenseWeightBase)%DenseInputs];
                end
                param_wr.valid  = 1'b1;
                param_wr.addr   = ParamAddrWidth'(word);
                param_wr.data   = ParamDataWidth'(value);
                param_wr.parity = map_parity(EncoderMap, param_wr.addr, param_wr.data);
                @(negedge clk);
              end
              param_wr = '0;
              unread_words.delete();
            end
          join_none
          send_slot(SlotFrame, random_frame(50));
          send_slot(SlotFrame, random_frame(50));
        end
      end
    end

    // Best-choice list, first with every channel live, then with 18 channels masked (corners,
    // edges, channel 27 with its four neighbors masked), then the latents again under the mask
    set_payload_and_mask(2'd1, '0);
    fork
      begin
        repeat (61) @(negedge clk);
        upset_best_hold(best_upset);
      end
    join_none
    for (int s = 0; s < 30; s++) send_slot(SlotFrame, best_frame(s));
    set_payload_and_mask(2'd1, 64'h9104_2088_1D08_428B);
    for (int s = 0; s < 30; s++) send_slot(SlotFrame, best_frame(s));
    set_payload_and_mask(2'd0, 64'h9104_2088_1D08_428B);
    fork
      begin
        repeat (45) @(negedge clk);
        upset_best_hold(latents_upset);
      end
    join_none
    for (int s = 0; s < 20; s++) send_slot(SlotFrame, random_frame(50));

    // Super cells on the full and the half link, then under the mask on both. With the cells
    // selected an upset of the super-cell unit's hold entries flags its slots and counts, one
    // of the best-choice unit's does neither. With the list selected an upset of the
    // super-cell unit's entries does neither.
    set_payload_and_mask(2'd2, '0, 1'b0);
    fork
      begin
        repeat (61) @(negedge clk);
        upset_super_hold(super_upset);
      end
    join_none
    for (int s = 0; s < 24; s++) send_slot(SlotFrame, best_frame(s));
    set_payload_and_mask(2'd2, '0, 1'b1);
    for (int s = 0; s < 24; s++) send_slot(SlotFrame, best_frame(s));
    set_payload_and_mask(2'd2, 64'h9104_2088_1D08_428B, 1'b1);
    fork
      begin
        repeat (45) @(negedge clk);
        upset_best_hold(best_off_upset);
      end
    join_none
    for (int s = 0; s < 20; s++) send_slot(SlotFrame, best_frame(s));
    set_payload_and_mask(2'd2, 64'h9104_2088_1D08_428B, 1'b0);
    for (int s = 0; s < 20; s++) send_slot(SlotFrame, best_frame(s + 1));
    set_payload_and_mask(2'd1, '0, 1'b1);
    fork
      begin
        repeat (53) @(negedge clk);
        upset_super_hold(super_off_upset);
      end
    join_none
    for (int s = 0; s < 16; s++) send_slot(SlotFrame, best_frame(s));
    set_payload_and_mask(2'd0, '0);

    // Grid reset with frames in flight, then frames again from the relock. The working words
    // stay, so the frames match the model. Two copies of a side-band present bit are cleared for
    // two slots, in entry 1 and in entry 5, and one copy for a third slot, which changes nothing.
    grid_reset(random_frame(50), $urandom_range(0, 3));
    fork
      begin
        clear_present(40, 1, 2, 3'b011);
        clear_present(42, 1, 2, 3'b100);
        clear_present(44, 5, 18, 3'b110);
      end
    join_none
    for (int s = 0; s < 50; s++) begin
      send_slot(SlotFrame, random_frame(50));
      if (s == 40 || s == 44) expected[expected.size()-1].present = 1'b0;
    end

    // the input stops, and the slots go on without frames
    for (int s = 0; s < 12; s++) send_slot(SlotEmpty, random_frame(0));
    fe_valid = 1'b0;
    repeat (RequestCycle + 8) @(negedge clk);

    check(expected.size() == 0, $sformatf("%0d slots without a request", expected.size()));
    check(hist_scores_compared == present_checked, $sformatf(
          "%0d histogram scores compared for %0d frames", hist_scores_compared, present_checked));
    check(hist_scores_missing == 0 && hist_scores_total >= requests, $sformatf(
          "%0d histogram scores for %0d requests", hist_scores_total, requests));
    check(present_checked > 150, $sformatf("only %0d frames compared", present_checked));
    check(suspect_before_modes >= 36 && suspect_before_modes < 80, $sformatf(
          "%0d suspect slots before the mode changes", suspect_before_modes));
    check(decoder_flagged >= 10, $sformatf(
          "%0d slots flagged by the decoder alone", decoder_flagged));
    check(decoder_ignored >= 20, $sformatf("%0d decoder verdicts ignored", decoder_ignored));
    check(recon_decided >= 20, $sformatf("%0d frames decided by a recon bit", recon_decided));
    for (int t = 0; t < NumThresholds; t++) begin
      check(distance_set[t] >= 10 && distance_set[t] + 10 <= compared_in_modes, $sformatf(
            "distance bit %0d set in %0d of %0d frames", t, distance_set[t], compared_in_modes));
    end
    check(modes_compared.num() == 5, $sformatf("%0d modes compared", modes_compared.num()));
    foreach (modes_compared[m]) begin
      check(modes_compared[m] >= 8, $sformatf("%0d frames compared in mode %b", modes_compared[m],
                                              m));
    end
    check(pair_upset >= 0 && anomaly_upset >= 0, "anomaly register upsets not made");
    check(hits_of_bad_word >= 8, $sformatf("%0d reports of the bad word", hits_of_bad_word));
    check(hits_of_other_words == 0, $sformatf("%0d reports of good words", hits_of_other_words));
    check(tmr_upsets == 18, $sformatf("%0d copy upsets made", tmr_upsets));
    check(hits_of_bad_word > hits_before_shapes, "no report of the read word at stride 1");
    check(narrow_high >= 20 && narrow_low >= 20, $sformatf(
          "narrow latents at the top %0d, at the bottom %0d", narrow_high, narrow_low));
    check(grid_resets == 1 && present_deposits == 3, "grid reset and deposits not made");
    check(best_upset >= 0 && best_upset_hits > 0 && latents_upset >= 0 && latents_upset_hits == 0,
          $sformatf("best-choice upsets: %0d parity hits with the list, %0d with the latents",
                    best_upset_hits, latents_upset_hits));
    check(super_upset >= 0 && super_upset_hits > 0 && super_off_upset >= 0 &&
            super_off_upset_hits == 0 && best_off_upset >= 0 && best_off_upset_hits == 0,
          $sformatf("super-cell upsets: %0d parity hits with the cells, %0d with the list, %s %0d",
                    super_upset_hits, super_off_upset_hits,
                    "best-choice hits with the cells", best_off_upset_hits));
    check(super_full >= 20 && super_half >= 20 && super_masked >= 10 && super_tied >= 4 &&
            super_empty >= 4 && super_esum_checked == super_full, $sformatf(
          "super cells compared %0d full, %0d half, %0d masked, %0d tied, %0d empty, %s %0d",
          super_full, super_half, super_masked, super_tied, super_empty, "sums checked",
          super_esum_checked));
    check(best_compared >= 40 && best_masked >= 20 && best_short >= 4 && best_tied >= 8 &&
            latents_masked >= 8, $sformatf(
          "best-choice lists compared %0d, %0d masked, %0d short, %0d tied, %s %0d",
          best_compared, best_masked, best_short, best_tied, "latents under the mask",
          latents_masked));
    check(verdicts > 300 && verdicts_empty >= 20, $sformatf(
          "%0d verdicts, %0d of them for slots without a frame", verdicts, verdicts_empty));
    check(metas_unsync >= 20 && unsync_compared >= 20, $sformatf(
          "unsynchronized slots: %0d metadata words, %0d frames compared", metas_unsync,
          unsync_compared));
    check(shape_compared.num() == 10, $sformatf(
          "frames compared in %0d shapes", shape_compared.num()));
    foreach (shape_compared[i]) begin
      check(shape_compared[i] >= 8, $sformatf(
            "%0d frames compared in shape %0d", shape_compared[i], i));
    end
    $display("lock in cycle %0d", lock_cycle);
    $display("verdicts %0d (%0d without a frame), metadata %0d (%0d unsynchronized), %s %0d",
             verdicts, verdicts_empty, metas, metas_unsync, "unsynchronized frames compared",
             unsync_compared);
    $display("narrow latents at the top %0d, at the bottom %0d", narrow_high, narrow_low);
    $display("upsets: best-choice hold entries in cycles %0d and %0d, parity hits %0d and %0d",
             best_upset, latents_upset, best_upset_hits, latents_upset_hits);
    $display("best-choice lists compared %0d (%0d masked, %0d short, %0d tied), %s %0d",
             best_compared, best_masked, best_short, best_tied, "latents under the mask",
             latents_masked);
    $display("upsets: super-cell hold entries in cycles %0d and %0d, parity hits %0d and %0d, %s %0d",
             super_upset, super_off_upset, super_upset_hits, super_off_upset_hits,
             "best-choice entries with the cells", best_off_upset_hits);
    $display("super cells compared %0d full, %0d half (%0d masked, %0d tied, %0d empty)",
             super_full, super_half, super_masked, super_tied, super_empty);
    foreach (shape_compared[i]) $display("shape %0d: %0d frames compared", i, shape_compared[i]);
    $display("requests %0d, frames compared %0d, suspect %0d, checks %0d, errors %0d", requests,
             present_checked, suspect_seen, checks, errors);
    $display("histogram scores %0d, compared with the model %0d", hist_scores_total,
             hist_scores_compared);
    $display("decoder: flagged %0d, ignored %0d, frames decided by a recon bit %0d",
             decoder_flagged, decoder_ignored, recon_decided);
    $display("frames compared in the mode changes %0d, distance bits set in %0d and %0d",
             compared_in_modes, distance_set[0], distance_set[1]);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
