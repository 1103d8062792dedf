`timescale 1ns / 1ps

module tb_hist;
  import bz_pkg::*;

  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned MinChecks = 200000;
  localparam int unsigned CountLimit = (1 << HistCountWidth) - 1;
  localparam int unsigned SeqModulo = 1 << HistSeqWidth;
  localparam int unsigned NumRegisters = 9;
  localparam int unsigned NumBinRegisters = 4;
  localparam int unsigned EpochStride = 1000000;
  localparam int unsigned CmdBits = $bits(bz_cmd_t);
  localparam int unsigned DecRspBits = $bits(bz_dec_rsp_t);
  localparam int unsigned TrigReqBits = $bits(bz_trig_req_t);

  // slots from a frame's own slot to its score, err and request
  localparam int ScoreSlots = 5;
  localparam int ErrSlots = 7;
  localparam int RequestSlots = 8;

  typedef struct {
    bit valid;
    bit present;
    bit suspect;
    logic [ScoreWidth-1:0] score;
    logic [ErrWidth-1:0] err;
  } frame_t;

  // a counter word in the model, with the count last written, the bits flipped since then
  // and the mark
  typedef struct {
    int unsigned count;
    logic [HistCodeWidth-1:0] flips;
    bit mark;
  } word_t;

  // an update in flight, written at the end of cycle commit
  typedef struct {
    int bank;
    int word;
    int commit;
    logic [HistCodeWidth-1:0] extra;
  } pending_t;

  // what the unit takes at the end of a cycle
  typedef struct {
    bit reset_ok;
    bz_slot_t slot;
    bz_cmd_t cmd;
    bz_cfg_t cfg;
    bz_hist_score_t score;
    bz_dec_rsp_t dec;
    bz_trig_req_t req;
    bz_hist_req_t hist_req;
    int score_frame;
    int err_frame;
  } inputs_t;

  typedef enum int {
    ActSnapshot,
    ActHostSwap,
    ActSetup,
    ActMode,
    ActFlip,
    ActWrite
  } action_e;

  typedef struct {
    action_e kind;
    bz_hist_setup_t setup;
    logic [NumThresholds-1:0][1:0] mode;
    bit frozen;
    int word;
    int bits;
    int unsigned count;
  } action_t;

  typedef enum int {
    CauseSuspect,
    CauseSource,
    CauseParity,
    CauseMark
  } cause_e;

  logic clk = 1'b0;
  logic raw_rst_n = 1'b1;
  logic [2:0] rst_n;
  bz_slot_t slot = '0;
  bz_cmd_t cmd = '0;
  bz_cfg_t cfg = '0;
  bz_hist_score_t score = '0;
  bz_dec_rsp_t dec_rsp = '0;
  bz_trig_req_t trig_req = '0;
  bz_hist_req_t hist_req = '0;
  bz_hist_rsp_t hist_rsp;
  bz_events_t events;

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

  bz_score_hist dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .slot_i    (slot),
      .cmd_i     (cmd),
      .cfg_i     (cfg),
      .score_i   (score),
      .dec_rsp_i (dec_rsp),
      .trig_req_i(trig_req),
      .hist_req_i(hist_req),
      .hist_rsp_o(hist_rsp),
      .events_o  (events)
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

  function automatic logic [255:0] random_bits();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // codeword as bz_secded_enc forms it, data low with the hamming checks and the overall
  // parity above
  function automatic logic [HistCodeWidth-1:0] encode(input int unsigned count);
    logic [HistCountWidth-1:0] data;
    logic [HistCodeWidth-HistCountWidth-2:0] hamming;
    data = HistCountWidth'(count);
    for (int j = 0; j < HistCodeWidth - HistCountWidth - 1; j++) begin
      hamming[j] = ^(data & HistCountWidth'(secded_mask(HistCountWidth, j)));
    end
    return {^{hamming, data}, hamming, data};
  endfunction

  function automatic int bin_of(input longint unsigned value, input int shift);
    value = value >> shift;
    return (value > 31) ? 31 : int'(value);
  endfunction

  // values spread over the bins of a shift, with some drawn over the whole width
  function automatic longint unsigned draw_value(input int shift, input int width);
    longint unsigned value;
    longint unsigned mask;
    mask = (longint'(1) << width) - 1;
    if (chance(150)) begin
      value = {$urandom, $urandom};
    end else begin
      value = (longint'($urandom_range(0, 40)) << shift) +
          (longint'($urandom) & ((longint'(1) << shift) - 1));
    end
    return value & mask;
  endfunction

  // stimulus settings, rates per mille
  int present_rate = 900;
  int suspect_rate = 100;
  int valid_rate = 980;
  int err_drop_rate = 0;
  int snapshot_rate = 0;
  int stray_snapshot_rate = 0;
  int host_swap_rate = 0;
  int setup_change_rate = 0;
  int mode_change_rate = 0;
  int tmr_upset_rate = 0;
  int bin_upset_rate = 0;
  int word_flip_rate = 0;
  int code_flip_rate = 0;
  int write_rate = 0;
  bit sweep_reads = 1'b1;
  int sweep_word = 0;

  // grid
  bit locked = 1'b0;
  int phase = 0;
  int slot_number = -1;
  int lock_wait = 4;
  int reset_cycles = 0;
  int epoch_base = 0;
  logic [CrossingWidth-1:0] crossing = '0;
  logic [PeriodWidth-1:0] period = '0;

  frame_t frames[int];
  action_t actions[$];
  inputs_t current;
  bit tmr_upset_now = 1'b0;
  int last_tmr_upset = -10;

  // model
  word_t model_bank[HistBanks][HistWords];
  bit model_active;
  int unsigned model_seq;
  bz_hist_setup_t model_setup;
  bit model_request;
  bit request_by_host;
  bit request_by_setting;
  bz_hist_setup_t model_last_setup;
  logic [CrossingWidth-1:0] model_last_crossing;
  logic [PeriodWidth-1:0] model_last_period;
  int stage_frame[3];
  int stage_bin[3];
  int err_frame;
  int err_bin;
  bit bin_flipped[NumBinRegisters];
  bit score_taint[int];
  bit err_taint[int];
  pending_t pending[$];
  bit expect_parity[int];
  bit expect_corrected[int];
  bit expect_uncorrectable[int];

  // coverage
  int unsigned bin_counted[2][HistBins];
  int unsigned excluded_by[cause_e];
  int unsigned frames_counted = 0;
  int unsigned dropped_at_marked_excluded = 0;
  int unsigned parity_events = 0;
  int unsigned corrected_events = 0;
  int unsigned uncorrectable_events = 0;
  int unsigned swaps = 0;
  int unsigned swaps_by_snapshot = 0;
  int unsigned swaps_by_host = 0;
  int unsigned swaps_by_setting = 0;
  int unsigned swaps_by_several = 0;
  int unsigned swaps_in_next_slot = 0;
  int unsigned swaps_with_update = 0;
  int unsigned snapshots_ignored = 0;
  int unsigned seq_wraps = 0;
  int last_swap_slot = -10;
  int unsigned saturated_reads[2];
  int unsigned single_reads = 0;
  int unsigned double_reads = 0;
  int unsigned marked_reads = 0;
  int unsigned range_reads = 0;
  int unsigned resets = 0;
  int unsigned tmr_upsets[NumRegisters];
  int unsigned bin_upsets[NumBinRegisters];
  int unsigned word_flips[2][2];
  int unsigned code_flips[2];
  int unsigned near_limit_writes = 0;

  function automatic void model_reset();
    foreach (model_bank[b, w]) model_bank[b][w] = '{count: 0, flips: '0, mark: 1'b0};
    model_active = 1'b0;
    model_seq = 0;
    model_setup = HistSetupReset;
    model_request = 1'b0;
    request_by_host = 1'b0;
    request_by_setting = 1'b0;
    model_last_setup = '0;
    model_last_crossing = '0;
    model_last_period = '0;
    stage_frame = '{-1, -1, -1};
    bin_flipped = '{default: 1'b0};
    err_frame = -1;
    pending.delete();
    expect_parity.delete();
    expect_corrected.delete();
    expect_uncorrectable.delete();
  endfunction

  // frame counted at the end of cycle ended, its request cycle 30
  function automatic void model_request_frame(input inputs_t in, input int ended);
    bit from_err;
    bit failed;
    bit missing;
    bit marked;
    int bin;
    int word;
    from_err = model_setup.source == HistSourceError;
    bin = from_err ? err_bin : stage_bin[2];
    failed = from_err ? err_taint.exists(err_frame) : score_taint.exists(stage_frame[2]);
    missing = from_err && !decoder_enabled(in.cfg);
    marked = model_bank[model_active][bin].mark;
    word = (in.req.suspect || missing || failed || marked) ? HistExcluded : bin;
    if (failed) expect_parity[ended+2] = 1'b1;
    if (in.req.suspect) excluded_by[CauseSuspect]++;
    else if (missing) excluded_by[CauseSource]++;
    else if (failed) excluded_by[CauseParity]++;
    else if (marked) excluded_by[CauseMark]++;
    else bin_counted[from_err][bin]++;
    frames_counted++;
    if (model_bank[model_active][word].mark) begin
      dropped_at_marked_excluded++;
      return;
    end
    pending.push_back('{bank: model_active, word: word, commit: ended + 2, extra: '0});
  endfunction

  function automatic void model_commit(input int ended);
    pending_t update;
    logic [HistCodeWidth-1:0] seen;
    while (pending.size() > 0 && pending[0].commit <= ended) begin
      update = pending.pop_front();
      seen   = model_bank[update.bank][update.word].flips ^ update.extra;
      if ($countones(seen) >= 2) begin
        model_bank[update.bank][update.word].mark = 1'b1;
        expect_uncorrectable[ended+1] = 1'b1;
      end else begin
        if ($countones(seen) == 1) expect_corrected[ended+1] = 1'b1;
        if (model_bank[update.bank][update.word].count < CountLimit) begin
          model_bank[update.bank][update.word].count++;
        end
        model_bank[update.bank][update.word].flips = '0;
      end
    end
  endfunction

  // the edge at the end of cycle ended
  function automatic void model_edge(input inputs_t in, input int ended);
    bit boundary;
    bit by_snapshot;
    bit swap;
    bz_hist_setup_t setup_before;
    if (!in.reset_ok) begin
      model_reset();
      return;
    end
    boundary = in.slot.locked && in.slot.phase == 2'd1;
    by_snapshot = in.cmd.snapshot && model_setup.snapshot;
    swap = boundary && (by_snapshot || model_request);
    if (boundary && in.cmd.snapshot && !model_setup.snapshot && !model_request) snapshots_ignored++;

    if (in.req.valid && in.req.present) model_request_frame(in, ended);
    model_commit(ended);

    if (boundary) begin
      for (int i = 2; i > 0; i--) begin
        stage_frame[i] = stage_frame[i-1];
        stage_bin[i]   = stage_bin[i-1];
      end
      stage_frame[0] = in.score_frame;
      for (int i = 0; i < 3; i++) bin_flipped[i] = 1'b0;
      stage_bin[0] = bin_of(in.score.score, model_setup.shift);
    end
    if (in.dec.valid) begin
      err_frame = in.err_frame;
      bin_flipped[3] = 1'b0;
      err_bin = bin_of(in.dec.err, model_setup.shift);
    end

    setup_before = model_setup;
    if (swap) begin
      swaps++;
      if (by_snapshot) swaps_by_snapshot++;
      if (model_request && request_by_host) swaps_by_host++;
      if (model_request && request_by_setting) swaps_by_setting++;
      if (int'(by_snapshot) + int'(model_request && request_by_host) +
          int'(model_request && request_by_setting) > 1) begin
        swaps_by_several++;
      end
      if (slot_number == last_swap_slot + 1) swaps_in_next_slot++;
      last_swap_slot = slot_number;
      if (pending.size() > 0) swaps_with_update++;
      model_active = !model_active;
      for (int w = 0; w < HistWords; w++) model_bank[model_active][w] = '{0, '0, 1'b0};
      if (model_seq == SeqModulo - 1) seq_wraps++;
      model_seq = (model_seq + 1) % SeqModulo;
      model_last_setup = model_setup;
      model_last_crossing = in.slot.crossing;
      model_last_period = in.slot.period;
      model_setup = in.cfg.hist_setup;
      request_by_host = 1'b0;
      request_by_setting = 1'b0;
    end
    if (!swap && in.cfg.hist_setup != setup_before) request_by_setting = 1'b1;
    if (in.hist_req.swap) request_by_host = 1'b1;
    model_request = in.hist_req.swap || (!swap && (model_request || in.cfg.hist_setup != setup_before));
  endfunction

  // upsets and deposits
  `define FLIP_TMR(register) \
  bit_index = $urandom_range(0, $bits(dut.register.g_copy[0].value_q) - 1); \
  case (copy) \
    0: dut.register.g_copy[0].value_q[bit_index] = !dut.register.g_copy[0].value_q[bit_index]; \
    1: dut.register.g_copy[1].value_q[bit_index] = !dut.register.g_copy[1].value_q[bit_index]; \
    default: \
      dut.register.g_copy[2].value_q[bit_index] = !dut.register.g_copy[2].value_q[bit_index]; \
  endcase

  task automatic upset_tmr(input int register);
    int copy;
    int bit_index;
    copy = $urandom_range(0, 2);
    case (register)
      0: begin
        `FLIP_TMR(u_setup)
      end
      1: begin
        `FLIP_TMR(u_active)
      end
      2: begin
        `FLIP_TMR(u_seq)
      end
      3: begin
        `FLIP_TMR(u_swap_request)
      end
      4: begin
        `FLIP_TMR(u_last)
      end
      5: begin
        `FLIP_TMR(u_marks)
      end
      6: begin
        `FLIP_TMR(u_request)
      end
      7: begin
        `FLIP_TMR(u_update)
      end
      default: begin
        `FLIP_TMR(u_events)
      end
    endcase
    tmr_upsets[register]++;
    tmr_upset_now = 1'b1;
  endtask

  // one bit of a bin register, register 3 the err bin, bit 6 the parity bit
  task automatic upset_bin(input int register, input int bit_index);
    int held;
    // a second flip before the register is loaded again would restore its parity
    if (bin_flipped[register]) return;
    bin_flipped[register] = 1'b1;
    case (register)
      0: begin
        if (bit_index < 6) dut.g_score_bin[0].u_bin_reg.data_q[bit_index] ^= 1'b1;
        else dut.g_score_bin[0].u_bin_reg.parity_q[0] ^= 1'b1;
      end
      1: begin
        if (bit_index < 6) dut.g_score_bin[1].u_bin_reg.data_q[bit_index] ^= 1'b1;
        else dut.g_score_bin[1].u_bin_reg.parity_q[0] ^= 1'b1;
      end
      2: begin
        if (bit_index < 6) dut.g_score_bin[2].u_bin_reg.data_q[bit_index] ^= 1'b1;
        else dut.g_score_bin[2].u_bin_reg.parity_q[0] ^= 1'b1;
      end
      default: begin
        if (bit_index < 6) dut.u_err_bin_reg.data_q[bit_index] ^= 1'b1;
        else dut.u_err_bin_reg.parity_q[0] ^= 1'b1;
      end
    endcase
    held = (register == 3) ? err_frame : stage_frame[register];
    if (held >= 0) begin
      if (register == 3) err_taint[held] = 1'b1;
      else score_taint[held] = 1'b1;
    end
    bin_upsets[register]++;
  endtask

  function automatic bit word_in_flight(input int bank, input int word);
    foreach (pending[i]) begin
      if (pending[i].bank == bank && pending[i].word == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  // flip bits of a stored word, keeping it at most two bits from a codeword
  task automatic flip_word(input int bank, input int word, input int bits);
    logic [HistCodeWidth-1:0] mask;
    if (word_in_flight(bank, word)) return;
    mask = '0;
    while ($countones(mask) < bits) mask[$urandom_range(0, HistCodeWidth-1)] = 1'b1;
    if ($countones(model_bank[bank][word].flips ^ mask) > 2) return;
    dut.bank_q[bank][word] = dut.bank_q[bank][word] ^ mask;
    model_bank[bank][word].flips ^= mask;
    word_flips[bank==int'(model_active)][bits-1]++;
  endtask

  task automatic write_word(input int bank, input int word, input int unsigned count);
    if (word_in_flight(bank, word)) return;
    dut.bank_q[bank][word] = encode(count);
    model_bank[bank][word].count = count;
    model_bank[bank][word].flips = '0;
    if (count > CountLimit - 8) near_limit_writes++;
  endtask

  // bits of the codeword between the read and the write of an update
  task automatic flip_code(input int bits);
    logic [HistCodeWidth-1:0] mask;
    mask = '0;
    while ($countones(mask) < bits) mask[$urandom_range(0, HistCodeWidth-1)] = 1'b1;
    if ($countones(
            model_bank[pending[0].bank][pending[0].word].flips ^ pending[0].extra ^ mask
        ) > 2) begin
      return;
    end
    dut.update_code_q = dut.update_code_q ^ mask;
    pending[0].extra ^= mask;
    code_flips[bits-1]++;
  endtask

  function automatic bz_hist_setup_t random_setup();
    bz_hist_setup_t setup;
    setup.source = 1'($urandom);
    setup.shift = chance(300) ? 5'($urandom) : 5'($urandom_range(0, 6) + (setup.source ? 12 : 14));
    setup.snapshot = chance(700);
    return setup;
  endfunction

  function automatic frame_t new_frame();
    frame_t frame;
    frame.valid = chance(valid_rate);
    frame.present = chance(present_rate);
    frame.suspect = chance(suspect_rate);
    frame.score = ScoreWidth'(draw_value(model_setup.shift, ScoreWidth));
    frame.err = ErrWidth'(draw_value(model_setup.shift, ErrWidth));
    return frame;
  endfunction

  task automatic do_action(input action_t action);
    int bank;
    bank = action.frozen ? int'(!model_active) : int'(model_active);
    case (action.kind)
      ActSnapshot: cmd.snapshot = 1'b1;
      ActHostSwap: hist_req.swap = 1'b1;
      ActSetup: cfg.hist_setup = action.setup;
      ActMode: cfg.anomaly_mode = action.mode;
      ActFlip: flip_word(bank, action.word, action.bits);
      default: write_word(bank, action.word, action.count);
    endcase
  endtask

  // inputs of one cycle
  task automatic drive();
    bit boundary;
    bit out_of_reset;
    int id;
    current = '{default: '0};
    current.score_frame = -1;
    current.err_frame = -1;
    tmr_upset_now = 1'b0;

    if (reset_cycles > 0) begin
      raw_rst_n = 1'b0;
      reset_cycles--;
      locked = 1'b0;
      slot_number = -1;
      lock_wait = $urandom_range(2, 12);
      cfg.hist_setup = HistSetupReset;
      model_reset();
    end else begin
      raw_rst_n = 1'b1;
    end

    if (locked) begin
      phase = (phase + 1) % 4;
      if (phase == 1) begin
        slot_number++;
        crossing = CrossingWidth'($urandom);
        period   = PeriodWidth'($urandom);
      end
    end else if (raw_rst_n && rst_n == 3'b111 && lock_wait == 0) begin
      locked = 1'b1;
      phase = 1;
      slot_number = 0;
    end else begin
      if (raw_rst_n && rst_n == 3'b111) lock_wait--;
      phase = $urandom_range(0, 3);
      crossing = CrossingWidth'($urandom);
      period = PeriodWidth'($urandom);
    end
    boundary = locked && phase == 1;

    slot = '{default: '0};
    slot.locked = locked;
    slot.phase = PhaseWidth'(phase);
    slot.index = LbRowAddrWidth'($urandom);
    slot.count = SlotCountWidth'($urandom);
    slot.crossing = crossing;
    slot.period = period;

    cmd = bz_cmd_t'(CmdBits'(random_bits()));
    cmd.snapshot = boundary ? chance(snapshot_rate) : chance(stray_snapshot_rate);

    score = '{valid: 1'b0, score: ScoreWidth'($urandom)};
    if (boundary && slot_number >= ScoreSlots) begin
      id = epoch_base + slot_number - ScoreSlots;
      frames[id] = new_frame();
      score = '{valid: 1'b1, score: frames[id].score};
      current.score_frame = id;
    end

    dec_rsp = bz_dec_rsp_t'(DecRspBits'(random_bits()));
    dec_rsp.valid = 1'b0;
    if (locked && phase == 3 && slot_number >= ErrSlots) begin
      id = epoch_base + slot_number - ErrSlots;
      if (slot_number == ErrSlots || !chance(err_drop_rate)) begin
        dec_rsp.valid = 1'b1;
        dec_rsp.err = frames[id].err;
        current.err_frame = id;
      end
    end

    trig_req = bz_trig_req_t'(TrigReqBits'(random_bits()));
    trig_req.valid = 1'b0;
    if (boundary && slot_number >= RequestSlots) begin
      id = epoch_base + slot_number - RequestSlots;
      trig_req.valid = frames[id].valid;
      trig_req.present = frames[id].present;
      trig_req.suspect = frames[id].suspect;
      frames.delete(id);
      score_taint.delete(id - 4);
      err_taint.delete(id - 4);
    end

    hist_req.swap = chance(host_swap_rate);
    if (sweep_reads) begin
      hist_req.word = HistWordWidth'(sweep_word);
      sweep_word = (sweep_word + 1) % 36;
    end else begin
      hist_req.word = chance(800) ? HistWordWidth'($urandom_range(0, HistWords - 1)) :
          HistWordWidth'($urandom);
    end

    if (chance(setup_change_rate)) cfg.hist_setup = random_setup();
    if (chance(mode_change_rate)) begin
      for (int t = 0; t < NumThresholds; t++)
      cfg.anomaly_mode[t] = chance(500) ? 2'($urandom) : 2'd0;
    end

    while (actions.size() > 0) do_action(actions.pop_front());

    // upsets, none while the reset holds the registers
    out_of_reset = raw_rst_n && rst_n == 3'b111;
    // a copy is repaired at the next edge, and the voters check that before the next upset
    if (out_of_reset && cycle > last_tmr_upset + 1 && chance(tmr_upset_rate)) begin
      upset_tmr($urandom_range(0, NumRegisters - 1));
      last_tmr_upset = cycle;
    end
    if (out_of_reset && chance(bin_upset_rate))
      upset_bin($urandom_range(0, 3), $urandom_range(0, 6));
    if (out_of_reset && (!locked || phase == 0) && chance(word_flip_rate)) begin
      flip_word($urandom_range(0, 1), $urandom_range(0, HistWords - 1), $urandom_range(1, 2));
    end
    if (out_of_reset && (!locked || phase == 0) && chance(write_rate)) begin
      write_word($urandom_range(0, 1), $urandom_range(0, HistWords - 1), chance(500
                 ) ? CountLimit - $urandom_range(0, 6) : $urandom_range(0, 1000));
    end
    if (pending.size() > 0 && pending[0].commit == cycle && chance(code_flip_rate)) begin
      flip_code($urandom_range(1, 2));
    end

    current.slot = slot;
    current.cmd = cmd;
    current.cfg = cfg;
    current.score = score;
    current.dec = dec_rsp;
    current.req = trig_req;
    current.hist_req = hist_req;
  endtask

  // outputs of one cycle against the model
  task automatic check_outputs();
    bz_events_t expected;
    word_t frozen;
    int word;
    int unsigned count;
    bit uncorrectable;
    int flips;

    word = int'(hist_req.word);
    count = 0;
    uncorrectable = 1'b0;
    if (word < HistWords) begin
      frozen = model_bank[!model_active][word];
      flips = $countones(frozen.flips);
      uncorrectable = frozen.mark || flips >= 2;
      count = (flips >= 2) ? (frozen.count ^ int'(frozen.flips[HistCountWidth-1:0])) : frozen.count;
      if (flips == 1) single_reads++;
      if (flips >= 2) double_reads++;
      if (frozen.mark) marked_reads++;
      if (!uncorrectable && count == CountLimit) saturated_reads[word==HistExcluded]++;
    end else begin
      range_reads++;
    end
    check(hist_rsp.count == HistCountWidth'(count) && hist_rsp.uncorrectable == uncorrectable,
          $sformatf(
          "read of word %0d: %0d%s, expected %0d%s",
          word,
          hist_rsp.count,
          hist_rsp.uncorrectable ? " uncorrectable" : "",
          count,
          uncorrectable ? " uncorrectable" : ""
          ));
    check(hist_rsp.seq == HistSeqWidth'(model_seq), $sformatf(
          "HIST_SEQ %0d, expected %0d", hist_rsp.seq, model_seq));
    check(
        hist_rsp.last_setup == model_last_setup && hist_rsp.last_crossing == model_last_crossing
          && hist_rsp.last_period == model_last_period,
        $sformatf(
        "latched values %h %0d %0d, expected %h %0d %0d",
        hist_rsp.last_setup,
        hist_rsp.last_crossing,
        hist_rsp.last_period,
        model_last_setup,
        model_last_crossing,
        model_last_period
        ));

    expected = '0;
    expected.hist_parity_hit = expect_parity.exists(cycle);
    expected.hist_corrected = expect_corrected.exists(cycle);
    expected.hist_uncorrectable = expect_uncorrectable.exists(cycle);
    expected.tmr_mismatch = tmr_upset_now;
    check(events == expected, $sformatf("events %h, expected %h", events, expected));
    if (events.hist_parity_hit && expected.hist_parity_hit) parity_events++;
    if (events.hist_corrected && expected.hist_corrected) corrected_events++;
    if (events.hist_uncorrectable && expected.hist_uncorrectable) uncorrectable_events++;
    expect_parity.delete(cycle);
    expect_corrected.delete(cycle);
    expect_uncorrectable.delete(cycle);
  endtask

  task automatic step();
    @(posedge clk);
    model_edge(current, cycle);
    cycle++;
    #1;
    drive();
    #1;
    current.reset_ok = rst_n == 3'b111;
    check_outputs();
  endtask

  task automatic run_slots(input int count);
    repeat (4 * count) step();
  endtask

  // the phase that the next cycle will have, the grid being locked
  task automatic to_phase(input int target);
    while (!locked || (phase + 1) % 4 != target) step();
  endtask

  task automatic hard_reset();
    reset_cycles = $urandom_range(1, 4);
    epoch_base += EpochStride;
    resets++;
    step();
    while (!locked) step();
  endtask

  function automatic action_t blank_action(input action_e kind);
    action_t action;
    action.kind   = kind;
    action.setup  = '0;
    action.mode   = '0;
    action.frozen = 1'b0;
    action.word   = 0;
    action.bits   = 0;
    action.count  = 0;
    return action;
  endfunction

  task automatic act(input action_e kind);
    action_t action;
    action = blank_action(kind);
    actions.push_back(action);
  endtask

  task automatic set_setup(input bit source, input int shift, input bit snapshot);
    action_t action;
    action = blank_action(ActSetup);
    action.setup = '{snapshot: snapshot, shift: HistShiftWidth'(shift), source: source};
    actions.push_back(action);
  endtask

  task automatic set_mode(input logic [NumThresholds-1:0][1:0] mode);
    action_t action;
    action = blank_action(ActMode);
    action.mode = mode;
    actions.push_back(action);
  endtask

  task automatic flip_at(input bit frozen, input int word, input int bits);
    action_t action;
    action = blank_action(ActFlip);
    action.frozen = frozen;
    action.word = word;
    action.bits = bits;
    actions.push_back(action);
  endtask

  task automatic write_at(input bit frozen, input int word, input int unsigned count);
    action_t action;
    action = blank_action(ActWrite);
    action.frozen = frozen;
    action.word = word;
    action.count = count;
    actions.push_back(action);
  endtask

  // a host swap in phase 2, then all words of the newly frozen bank read once
  task automatic swap_and_sweep();
    to_phase(2);
    act(ActHostSwap);
    step();
    to_phase(2);
    sweep_word = 0;
    run_slots(10);
  endtask

  bit covered;
  int unsigned seed;
  int unsigned seq_before;
  int score_shifts[] = '{0, 2, 9, 14, 17, 19, 23, 24, 31};
  int err_shifts[] = '{0, 5, 12, 16, 21, 22, 30};

  initial begin
    // the synchronizers are reset before the first edge, so no assertion sees the power-up state
    #1 raw_rst_n = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    cfg.anomaly_mode = {2'd1, 2'd0};
    cfg.hist_setup = HistSetupReset;
    current = '{default: '0};

    // reset, reads before lock and a host swap that waits for slot 0
    reset_cycles = 3;
    repeat (6) step();
    act(ActHostSwap);
    step();
    while (!locked) step();
    check(hist_rsp.seq == 8'd0, "swap before slot 0");
    step();
    check(hist_rsp.seq == 8'd1, "host swap before lock not taken at slot 0");
    run_slots(40);

    // snapshots with the reset setting, then without snapshot swaps
    snapshot_rate = 100;
    run_slots(200);
    set_setup(1'b0, 0, 1'b0);
    run_slots(100);
    check(snapshots_ignored > 0, "no snapshot ignored");

    // each source over its range of shifts, with the decoder on and off
    snapshot_rate = 60;
    foreach (score_shifts[i]) begin
      set_setup(1'b0, score_shifts[i], 1'b1);
      run_slots(80);
    end
    foreach (err_shifts[i]) begin
      set_setup(1'b1, err_shifts[i], 1'b1);
      run_slots(80);
    end
    set_mode('0);
    set_setup(1'b1, 14, 1'b1);
    bin_upset_rate = 100;
    run_slots(80);
    set_setup(1'b0, 14, 1'b1);
    run_slots(40);
    bin_upset_rate = 0;
    set_mode({2'd2, 2'd3});
    set_setup(1'b1, 15, 1'b1);
    run_slots(40);

    // snapshot, host swap and setting change before one boundary, and at the boundary
    snapshot_rate = 0;
    run_slots(4);
    for (int trial = 0; trial < 8; trial++) begin
      to_phase(2);
      act(ActHostSwap);
      step();
      to_phase(3);
      set_setup(1'(trial % 2), 14 + trial, 1'b1);
      step();
      to_phase(1);
      act(ActSnapshot);
      seq_before = model_seq;
      step();
      run_slots(2);
      check(model_seq == (seq_before + 1) % SeqModulo, "several causes gave more than one swap");
      to_phase(1);
      act(ActHostSwap);
      step();
      run_slots(3);
    end

    // a host swap in the cycle of a snapshot swap swaps again at the next boundary
    for (int trial = 0; trial < 4; trial++) begin
      to_phase(1);
      act(ActSnapshot);
      act(ActHostSwap);
      seq_before = model_seq;
      step();
      run_slots(3);
      check(model_seq == (seq_before + 2) % SeqModulo, "host swap at a snapshot swap lost");
    end

    // swaps in consecutive slots, past the wrap of HIST_SEQ
    host_swap_rate = 0;
    for (int s = 0; s < SeqModulo + 20; s++) begin
      to_phase((s % 3 + 2) % 4);
      act(ActHostSwap);
      step();
      if (s % 5 == 0) begin
        to_phase(1);
        act(ActSnapshot);
        step();
      end
    end
    run_slots(10);

    // saturation of a bin and of EXCLUDED
    set_setup(1'b0, 24, 1'b1);
    run_slots(12);
    to_phase(0);
    write_at(1'b0, 0, CountLimit - 3);
    step();
    run_slots(10);
    suspect_rate = 1000;
    to_phase(0);
    write_at(1'b0, HistExcluded, CountLimit - 2);
    step();
    run_slots(10);
    swap_and_sweep();

    // an uncorrectable EXCLUDED drops the frames sent to it
    to_phase(0);
    flip_at(1'b0, HistExcluded, 2);
    step();
    run_slots(10);
    swap_and_sweep();
    suspect_rate = 100;

    // an uncorrectable bin sends its later frames to EXCLUDED
    to_phase(0);
    flip_at(1'b0, 0, 2);
    step();
    run_slots(10);
    swap_and_sweep();

    // single and double errors in active and frozen words
    set_setup(1'b0, 17, 1'b1);
    run_slots(12);
    for (int trial = 0; trial < 40; trial++) begin
      to_phase(0);
      flip_at(1'(trial % 2), $urandom_range(0, HistWords - 1), 1 + (trial / 2) % 2);
      step();
      run_slots(3);
    end
    swap_and_sweep();

    // the codeword between the read and the write
    code_flip_rate = 300;
    run_slots(200);
    code_flip_rate = 0;

    // parity upsets in every bin register, with each source
    bin_upset_rate = 60;
    run_slots(150);
    set_setup(1'b1, 14, 1'b1);
    run_slots(150);
    bin_upset_rate = 0;

    // upsets of every triplicated register
    tmr_upset_rate = 150;
    snapshot_rate  = 60;
    run_slots(400);
    tmr_upset_rate = 0;

    // resets in mid-traffic
    for (int trial = 0; trial < 4; trial++) begin
      run_slots($urandom_range(10, 30));
      repeat ($urandom_range(0, 3)) step();
      hard_reset();
      run_slots(20);
    end

    // everything at once
    sweep_reads = 1'b0;
    snapshot_rate = 40;
    stray_snapshot_rate = 20;
    host_swap_rate = 3;
    setup_change_rate = 2;
    mode_change_rate = 2;
    err_drop_rate = 20;
    valid_rate = 950;
    present_rate = 850;
    tmr_upset_rate = 30;
    bin_upset_rate = 20;
    word_flip_rate = 20;
    code_flip_rate = 50;
    write_rate = 10;
    for (int part = 0; part < 8; part++) begin
      run_slots(1500);
      sweep_reads = !sweep_reads;
      hard_reset();
    end
    tmr_upset_rate = 0;
    run_slots(20);

    $display("frames %0d, excluded: suspect %0d, source %0d, parity %0d, mark %0d, dropped %0d",
             frames_counted, excluded_by[CauseSuspect], excluded_by[CauseSource],
             excluded_by[CauseParity], excluded_by[CauseMark], dropped_at_marked_excluded);
    $display("swaps %0d: snapshot %0d, host %0d, setting %0d, several %0d, next slot %0d, %0d",
             swaps, swaps_by_snapshot, swaps_by_host, swaps_by_setting, swaps_by_several,
             swaps_in_next_slot, swaps_with_update);
    $display("snapshots ignored %0d, sequence wraps %0d, resets %0d", snapshots_ignored, seq_wraps,
             resets);
    $display("events: parity %0d, corrected %0d, uncorrectable %0d", parity_events,
             corrected_events, uncorrectable_events);
    $display("reads: single %0d, double %0d, marked %0d, saturated %0d/%0d, out of range %0d",
             single_reads, double_reads, marked_reads, saturated_reads[0], saturated_reads[1],
             range_reads);
    $display("upsets: tmr %p, bin %p, words %p, codes %p, near-limit writes %0d", tmr_upsets,
             bin_upsets, word_flips, code_flips, near_limit_writes);

    covered = 1'b1;
    for (int source = 0; source < 2; source++) begin
      for (int bin = 0; bin < HistBins; bin++) begin
        if (bin_counted[source][bin] == 0) begin
          $display("bin %0d of source %0d never counted", bin, source);
          covered = 1'b0;
        end
      end
    end
    foreach (excluded_by[cause]) covered &= excluded_by[cause] > 0;
    covered &= excluded_by.size() == 4;
    foreach (tmr_upsets[r]) covered &= tmr_upsets[r] > 0;
    foreach (bin_upsets[r]) covered &= bin_upsets[r] > 0;
    foreach (word_flips[a, b]) covered &= word_flips[a][b] > 0;
    covered &= code_flips[0] > 0 && code_flips[1] > 0;
    covered &= dropped_at_marked_excluded > 0 && swaps_by_snapshot > 0 && swaps_by_host > 0 &&
        swaps_by_setting > 0 && swaps_by_several > 0 && swaps_in_next_slot > 0 &&
        swaps_with_update > 0 && snapshots_ignored > 0 && seq_wraps > 0 && resets > 4;
    covered &= parity_events > 0 && corrected_events > 0 && uncorrectable_events > 0;
    covered &= single_reads > 0 && double_reads > 0 && marked_reads > 0 &&
        saturated_reads[0] > 0 && saturated_reads[1] > 0 && range_reads > 0;
    $display("checks %0d, errors %0d, coverage %s", checks, errors, covered ? "met" : "missed");
    if (errors == 0 && checks >= MinChecks && covered) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
