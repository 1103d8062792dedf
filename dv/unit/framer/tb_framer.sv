`timescale 1ns / 1ps

module tb_framer;
  import bz_pkg::*;

  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned RandomSlots = 2500;
  localparam int unsigned LinkFrameBits = TrigFrameWidth;
  localparam int unsigned BodyBits = TrigFrameWidth - Crc8Width;
  localparam logic [95:0] AlignBits = 96'hBCBC_BCBC_BCBC_BCBC_BCBC_BCBC;

  typedef enum int {
    KindData,
    KindIdle,
    KindAlign,
    KindPrbs
  } kind_e;

  typedef struct {
    bz_trig_req_t req;
    bit throttle;
    kind_e kind;
    int prbs_index;
    logic [LinkFrameBits-1:0] frame;
  } frame_info_t;

  logic clk = 1'b0;
  logic raw_rst_n = 1'b1;
  logic [2:0] rst_n;
  bz_cmd_t cmd = '0;
  bz_cfg_t cfg;
  bz_trig_req_t req = '0;
  logic throttle = 1'b0;
  logic trig_valid;
  logic trig_first;
  logic [TrigWidth-1:0] trig_data;
  logic training;
  bz_events_t events;

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;
  int unsigned kind_count[kind_e];
  int unsigned word_upsets = 0;
  bit word_copy_hit[4][3];
  int unsigned tmr_upsets = 0;
  int unsigned out_upsets = 0;
  int unsigned last_upset_cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test hung after %0d cycles", WatchdogCycles);
  end

  bz_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .rst_no(rst_n)
  );

  bz_trig_framer dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cmd_i       (cmd),
      .cfg_i       (cfg),
      .trig_req_i  (req),
      .throttle_i  (throttle),
      .trig_valid_o(trig_valid),
      .trig_first_o(trig_first),
      .trig_data_o (trig_data),
      .training_o  (training),
      .events_o    (events)
  );

  // crc check value of the library step
  logic [Crc8Width-1:0] check_crc;

  bz_crc #(
      .CrcWidth (Crc8Width),
      .Poly     (Crc8Poly),
      .DataWidth(72)
  ) u_check_crc (
      .crc_i (Crc8Init),
      .data_i("123456789"),
      .crc_o (check_crc)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors >= MaxErrors) $fatal(1, "too many errors");
    end
  endtask

  // bit-serial crc-8/smbus over the low count bits of data, most significant first
  function automatic logic [7:0] crc8_serial(input logic [LinkFrameBits-1:0] data, input int count);
    logic [7:0] crc;
    bit feedback;
    crc = 8'h00;
    for (int i = count - 1; i >= 0; i--) begin
      feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  // prbs-7 bits of frame index from the seed, first bit in the top position
  function automatic logic [95:0] prbs_payload(input int index);
    logic [6:0] g;
    logic [95:0] payload;
    bit b;
    g = 7'h7F;
    for (int i = 0; i < 96 * index; i++) begin
      b = g[6] ^ g[5];
      g = {g[5:0], b};
    end
    for (int i = 0; i < 96; i++) begin
      b = g[6] ^ g[5];
      payload[95-i] = b;
      g = {g[5:0], b};
    end
    return payload;
  endfunction

  // stimulus and expectations
  bit running = 1'b0;
  int lock_cycle = 0;
  int link_resets[$];
  bit planned_resets[int];
  int reset_rate = 0;
  int upset_rate = 0;
  int directed_upsets[$];
  logic [TrigWidth-1:0] exp_word[int];
  int exp_index[int];
  int exp_slot[int];
  bit exp_training_frame[int];
  bit exp_suspect_frame[int];
  bit exp_training_level[int];
  bit training_level = 1'b0;
  int first_word_cycle = -1;
  int last_load_cycle = -1;
  frame_info_t frames[int];
  logic [LinkFrameBits-1:0] received[int];

  function automatic kind_e training_kind(input int slot, output int prbs_index);
    int start;
    int offset;
    start = -1;
    prbs_index = 0;
    foreach (link_resets[i])
    if (link_resets[i] <= slot && link_resets[i] > start) start = link_resets[i];
    if (start < 0) return KindData;
    offset = slot - start;
    if (offset < int'(cfg.align_len)) return KindAlign;
    if (offset < int'(cfg.align_len) + int'(cfg.prbs_len)) begin
      prbs_index = offset - int'(cfg.align_len);
      return KindPrbs;
    end
    return KindData;
  endfunction

  function automatic logic [LinkFrameBits-1:0] expected_frame(input frame_info_t info);
    logic [BodyBits-1:0] body;
    logic [95:0] payload;
    logic [1:0] kind_code;
    if (info.kind == KindData) begin
      body = {
        2'b10,
        info.req.tag,
        info.req.anomaly,
        info.req.latents,
        info.req.esum,
        info.req.suspect,
        info.throttle
      };
    end else begin
      payload   = '0;
      kind_code = 2'd0;
      if (info.kind == KindAlign) begin
        payload   = AlignBits;
        kind_code = 2'd1;
      end
      if (info.kind == KindPrbs) begin
        payload   = prbs_payload(info.prbs_index);
        kind_code = 2'd2;
      end
      body = {2'b01, info.req.tag, kind_code, payload, 11'd0, info.throttle};
    end
    return {body, crc8_serial(LinkFrameBits'(body), BodyBits)};
  endfunction

  task automatic issue_request(input int slot);
    frame_info_t info;
    int t;
    req.valid = 1'b1;
    req.present = $urandom_range(0, 4) != 0;
    req.tag = TagWidth'(slot);
    req.anomaly = NumThresholds'($urandom);
    req.latents = {$urandom, $urandom, $urandom};
    req.esum = EsumWidth'($urandom);
    req.suspect = $urandom_range(0, 3) == 0;
    throttle = 1'($urandom);
    info.req = req;
    info.throttle = throttle;
    info.kind = training_kind(slot, info.prbs_index);
    if (info.kind == KindData && !req.present) info.kind = KindIdle;
    info.frame = expected_frame(info);
    frames[slot] = info;
    t = cycle;
    for (int k = 0; k < 4; k++) begin
      exp_word[t+2+k]  = info.frame[LinkFrameBits-1-32*k-:32];
      exp_index[t+2+k] = k;
      exp_slot[t+2+k]  = slot;
    end
    if (first_word_cycle < 0) first_word_cycle = t + 2;
    exp_training_frame[t+1] = info.kind inside {KindAlign, KindPrbs};
    exp_suspect_frame[t+1] = info.kind == KindData && req.suspect;
    exp_training_level[t+1] = info.kind inside {KindAlign, KindPrbs};
    last_load_cycle = t;
  endtask

  // one cycle of stimulus, driven after the negedge
  task automatic tick();
    int relative;
    int slot;
    int phase;
    cmd = '0;
    req = '0;
    req.latents = {$urandom, $urandom, $urandom};
    req.present = 1'($urandom);
    throttle = 1'($urandom);
    if (running && int'(cycle) >= lock_cycle) begin
      relative = int'(cycle) - lock_cycle;
      slot = relative / 4;
      phase = relative % 4;
      if (phase == 1) begin
        if (slot >= 1 && (planned_resets.exists(
                slot
            ) || (reset_rate > 0 && $urandom_range(
                1, reset_rate
            ) == 1))) begin
          cmd.link_reset = 1'b1;
          link_resets.push_back(slot);
        end
        if (slot >= 8) issue_request(slot - 8);
      end
    end
    @(negedge clk);
    if (running && directed_upsets.size() > 0 && next_word_index() == directed_upsets[0] / 3)
    begin
      #1;
      upset_word(directed_upsets[0] / 3, directed_upsets[0] % 3);
      void'(directed_upsets.pop_front());
    end else if (running && last_load_cycle >= 0 && upset_rate > 0 && $urandom_range(
            1, upset_rate
        ) == 1 && cycle > last_upset_cycle + 2)
      upset_one();
  endtask

  // word that u_out takes at the coming edge, -1 if none
  function automatic int next_word_index();
    return exp_index.exists(int'(cycle) + 1) ? exp_index[int'(cycle) + 1] : -1;
  endfunction

  // flip one bit of one copy of a triplicated register
  `define FLIP_COPY(register, copy) \
  bit_index = $urandom_range(0, $bits(dut.register.g_copy[0].value_q) - 1); \
  case (copy) \
    0: dut.register.g_copy[0].value_q[bit_index] = !dut.register.g_copy[0].value_q[bit_index]; \
    1: dut.register.g_copy[1].value_q[bit_index] = !dut.register.g_copy[1].value_q[bit_index]; \
    default: \
      dut.register.g_copy[2].value_q[bit_index] = !dut.register.g_copy[2].value_q[bit_index]; \
  endcase

  // One copy of a frame word is flipped. The vote must keep the word on the link, which
  // the frame checks see, and the mismatch must be flagged until the copy is refreshed.
  task automatic upset_word(input int word, input int copy);
    int bit_index;
    case (word)
      0: begin
        `FLIP_COPY(g_frame[0].u_word, copy)
      end
      1: begin
        `FLIP_COPY(g_frame[1].u_word, copy)
      end
      2: begin
        `FLIP_COPY(g_frame[2].u_word, copy)
      end
      default: begin
        `FLIP_COPY(g_frame[3].u_word, copy)
      end
    endcase
    #1;
    check(events.tmr_mismatch, $sformatf("tmr_mismatch after an upset of word %0d copy %0d", word,
                                         copy));
    word_copy_hit[word][copy] = 1'b1;
    word_upsets++;
    last_upset_cycle = cycle;
  endtask

  task automatic upset_one();
    int choice;
    int word;
    int bit_index;
    int copy;
    int register;
    #1;
    last_upset_cycle = cycle;
    choice = $urandom_range(0, 3);
    // mostly the word that the output register takes at the coming edge
    if (choice == 0 && int'(cycle) > last_load_cycle) begin
      word = next_word_index();
      if (word < 0 || $urandom_range(0, 3) == 0) word = $urandom_range(0, 3);
      upset_word(word, $urandom_range(0, 2));
    end else if (choice == 1 && int'(cycle) >= first_word_cycle && first_word_cycle >= 0) begin
      copy = $urandom_range(0, 2);
      `FLIP_COPY(u_out, copy)
      #1;
      check(events.tmr_mismatch, "tmr_mismatch after an output register upset");
      out_upsets++;
    end else begin
      copy = $urandom_range(0, 2);
      register = $urandom_range(0, 4);
      case (register)
        0: begin
          `FLIP_COPY(u_pending, copy)
        end
        4: begin
          `FLIP_COPY(u_upcoming, copy)
        end
        1: begin
          `FLIP_COPY(u_train, copy)
        end
        2: begin
          `FLIP_COPY(u_link, copy)
        end
        default: begin
          `FLIP_COPY(u_events, copy)
        end
      endcase
      #1;
      check(events.tmr_mismatch, "tmr_mismatch after an upset");
      tmr_upsets++;
    end
  endtask

  task automatic check_fields(input int slot);
    frame_info_t info;
    logic [LinkFrameBits-1:0] f;
    info = frames[slot];
    f = received[slot];
    check(f[7:0] == crc8_serial(LinkFrameBits'(f[LinkFrameBits-1:8]), BodyBits), $sformatf(
          "slot %0d: crc", slot));
    check(f[125:118] == info.req.tag && f[8] == info.throttle, $sformatf("slot %0d: tag", slot));
    if (info.kind == KindData) begin
      check(f[127:126] == 2'b10, "data header");
      check(f[117:116] == info.req.anomaly, "anomaly bits");
      check(f[115:20] == info.req.latents, "latents");
      check(f[19:10] == info.req.esum, "energy sum");
      check(f[9] == info.req.suspect, "suspect");
    end else begin
      check(f[127:126] == 2'b01, "control header");
      check(f[19:9] == '0, "control frame zero field");
      case (info.kind)
        KindIdle: check(f[117:116] == 2'd0 && f[115:20] == '0, "idle frame");
        KindAlign: check(f[117:116] == 2'd1 && f[115:20] == AlignBits, "alignment frame");
        default:
        check(f[117:116] == 2'd2 && f[115:20] == prbs_payload(info.prbs_index), $sformatf(
              "prbs frame %0d", info.prbs_index));
      endcase
    end
    kind_count[info.kind]++;
  endtask

  // link words, events and training flag against the expectations, once a cycle
  always @(negedge clk) begin
    int c;
    int slot;
    int k;
    bz_events_t e;
    c = int'(cycle);
    e = '0;
    if (exp_training_level.exists(c)) training_level = exp_training_level[c];
    if (exp_word.exists(c)) begin
      slot = exp_slot[c];
      k = exp_index[c];
      check(trig_valid && trig_first == (k == 0), $sformatf("valid and first with word %0d", k));
      check(trig_data == exp_word[c], $sformatf(
            "slot %0d word %0d: %h, expected %h", slot, k, trig_data, exp_word[c]));
      received[slot][LinkFrameBits-1-32*k-:32] = trig_data;
      if (k == 3) check_fields(slot);
    end else begin
      check(trig_valid == (first_word_cycle >= 0 && c >= first_word_cycle) && !trig_first,
            "valid and first between frames");
    end
    e.training_frame = exp_training_frame.exists(c) && exp_training_frame[c];
    e.suspect_frame = exp_suspect_frame.exists(c) && exp_suspect_frame[c];
    check(events == e, $sformatf("events %b, expected %b", events, e));
    check(training == training_level, "training_o");
  end

  task automatic start_after_reset(input int extra);
    raw_rst_n = 1'b1;
    // edge E ends this cycle, the first input is taken in the cycle ending at E+2
    lock_cycle = int'(cycle) + 2 + extra;
    running = 1'b1;
  endtask

  task automatic hard_reset();
    #1;
    raw_rst_n = 1'b0;
    running   = 1'b0;
    link_resets.delete();
    planned_resets.delete();
    exp_word.delete();
    exp_index.delete();
    exp_slot.delete();
    exp_training_frame.delete();
    exp_suspect_frame.delete();
    exp_training_level.delete();
    frames.delete();
    received.delete();
    training_level   = 1'b0;
    first_word_cycle = -1;
    last_load_cycle  = -1;
    repeat (3) tick();
  endtask

  task automatic run_slots(input int slots);
    repeat (4 * slots) tick();
  endtask

  initial begin
    cfg = '0;
    cfg.align_len = AlignLenReset;
    cfg.prbs_len = PrbsLenReset;
    // a falling edge, so the reset reaches flops that start from a random state
    #1;
    raw_rst_n = 1'b0;
    repeat (3) @(negedge clk);

    // check values of the reference and of the library step
    check(crc8_serial(LinkFrameBits'("123456789"), 72) == 8'hF4, "reference crc check value");
    check(check_crc == 8'hF4, "bz_crc check value");

    // default lengths, a link reset before the first frame, restarts in align and in prbs
    planned_resets[1]  = 1'b1;
    planned_resets[30] = 1'b1;
    planned_resets[32] = 1'b1;
    planned_resets[60] = 1'b1;
    planned_resets[66] = 1'b1;
    start_after_reset(0);
    run_slots(100);
    check(kind_count[KindAlign] == 4 + 6 + 4 + 4 && kind_count[KindPrbs] == 16 + 16 + 2 + 16,
          $sformatf(
          "training frames %0d align %0d prbs", kind_count[KindAlign], kind_count[KindPrbs]));

    // prbs only, then align only, then neither, each after a hard reset in mid-traffic
    hard_reset();
    cfg.align_len = 8'd0;
    cfg.prbs_len = 16'd3;
    planned_resets[5] = 1'b1;
    start_after_reset(1);
    run_slots(30);
    hard_reset();
    cfg.align_len = 8'd2;
    cfg.prbs_len = 16'd0;
    planned_resets[3] = 1'b1;
    planned_resets[4] = 1'b1;
    start_after_reset(2);
    run_slots(30);
    hard_reset();
    cfg.align_len = 8'd0;
    cfg.prbs_len = 16'd0;
    planned_resets[2] = 1'b1;
    start_after_reset(3);
    run_slots(30);

    // random link resets, throttle and upsets
    hard_reset();
    cfg.align_len = 8'd3;
    cfg.prbs_len = 16'd5;
    reset_rate = 12;
    upset_rate = 40;
    start_after_reset(0);
    run_slots(RandomSlots);
    upset_rate = 0;
    run_slots(4);

    // every copy of every frame word, flipped just before u_out takes that word
    for (int k = 0; k < 3; k++) begin
      for (int w = 0; w < 4; w++) directed_upsets.push_back(3 * w + k);
    end
    run_slots(20);
    check(directed_upsets.size() == 0, "directed word upsets left over");
    foreach (word_copy_hit[w, k]) begin
      check(word_copy_hit[w][k], $sformatf("word %0d copy %0d never upset", w, k));
    end

    foreach (kind_count[kind]) $display("frames %s: %0d", kind.name(), kind_count[kind]);
    $display("checks %0d, word upsets %0d, output upsets %0d, tmr upsets %0d, errors %0d", checks,
             word_upsets, out_upsets, tmr_upsets, errors);
    if (errors == 0 && kind_count[KindData] > 500 && kind_count[KindIdle] > 100 &&
        kind_count[KindPrbs] > 100 && word_upsets > 0 && out_upsets > 0 && tmr_upsets > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
