`timescale 1ns / 1ps

module tb_framer;
  import bz_pkg::*;

  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned RandomSlots = 2500;
  localparam int unsigned LinkFrameBits = TrigFrameWidth;
  localparam int unsigned BodyBits = TrigFrameWidth - Crc8Width;
  localparam logic [95:0] AlignBits = 96'hBCBC_BCBC_BCBC_BCBC_BCBC_BCBC;
  localparam logic [31:0] HalfAlignBits = 32'hBCBC_BCBC;
  localparam int unsigned FormatSlots = 40;
  localparam int unsigned MixedSlots = 2500;
  localparam int unsigned FormatBits = $bits(bz_trig_format_t);

  typedef enum int {
    KindData,
    KindIdle,
    KindAlign,
    KindPrbs
  } kind_e;

  typedef enum int {
    LatentsRange,
    LatentsSaturated,
    LatentsMixed
  } latent_mode_e;

  typedef struct {
    bz_trig_req_t req;
    bit throttle;
    kind_e kind;
    int prbs_index;
    int prbs_offset;
    bit half;
    logic [1:0] payload;
    bit best;
    int width;
    int count;
    logic [LinkFrameBits-1:0] frame;
  } frame_info_t;

  logic clk = 1'b0;
  logic raw_rst_n = 1'b1;
  logic [2:0] rst_n;
  bz_cmd_t cmd = '0;
  logic train = 1'b0;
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
  int unsigned half_count[kind_e];
  int unsigned format_frames[2][5];
  int unsigned limit_frames[2][5];
  int unsigned saturated_max[2][5];
  int unsigned saturated_min[2][5];
  int unsigned format_changes = 0;
  int unsigned format_upsets = 0;
  bit format_copy_hit[3][FormatBits];
  int unsigned best_frames[2];
  int unsigned super_frames[2];
  int unsigned payload_changes = 0;
  int unsigned boundary_cases = 0;
  int unsigned prbs_link_changes = 0;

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
      .train_i     (train),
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

  // count prbs-7 bits from bit offset of the sequence, first bit in bit count - 1
  function automatic logic [95:0] prbs_payload(input int offset, input int count);
    logic [6:0] g;
    logic [95:0] payload;
    bit b;
    g = 7'h7F;
    payload = '0;
    for (int i = 0; i < offset; i++) begin
      b = g[6] ^ g[5];
      g = {g[5:0], b};
    end
    for (int i = 0; i < count; i++) begin
      b = g[6] ^ g[5];
      payload[count-1-i] = b;
      g = {g[5:0], b};
    end
    return payload;
  endfunction

  // latent k < count in its low width bits from bit width * k, 0 above
  function automatic logic [95:0] latent_field(input logic [95:0] latents, input int width,
                                               input int count);
    logic [95:0] field;
    field = '0;
    for (int k = 0; k < count; k++) begin
      for (int b = 0; b < width; b++) field[width*k+b] = latents[6*k+b];
    end
    return field;
  endfunction

  // most latents of a width on a link
  function automatic int most_latents(input bit half, input int width);
    int count;
    count = (half ? 32 : 96) / width;
    return (count > 16) ? 16 : count;
  endfunction

  // SHAPE at its reset value with a frame format and latent count
  function automatic bz_shape_t format_shape(input bit half, input int width, input int count);
    bz_shape_t shape;
    shape = ShapeReset;
    shape.link_half = half;
    shape.latent_bits = 3'(6 - width);
    shape.latents = 4'(count - 1);
    return shape;
  endfunction

  function automatic bz_shape_t random_shape();
    bit half;
    int width;
    half  = 1'($urandom);
    width = $urandom_range(2, 6);
    return format_shape(half, width, $urandom_range(1, most_latents(half, width)));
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
  bz_shape_t shape_previous = ShapeReset;
  bz_shape_t shape_changes[int];
  bz_shape_t expected_shape[int];
  logic [1:0] payload_previous = 2'd0;
  logic [1:0] payload_set[int];
  logic [1:0] expected_payload[int];
  int format_change_rate = 0;
  int prbs_offset_next = 0;
  bit prbs_last_half = 1'b0;
  int format_upset_plan[$];
  latent_mode_e latent_mode = LatentsRange;
  // the watchdog's training pulse after a relock, in phase 1 of slot 0
  bit train_at_start = 1'b0;
  int unsigned trains = 0;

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
    logic [1:0] header;
    logic [1:0] kind_code;
    logic [95:0] field;
    logic [10:0] low;
    logic [55:0] half_body;
    logic [BodyBits-1:0] body;
    header = 2'b01;
    kind_code = 2'd0;
    field = '0;
    low = '0;
    case (info.kind)
      KindData: begin
        header = 2'b10;
        kind_code = info.req.anomaly;
        field = info.best ? info.req.latents :
            latent_field(info.req.latents, info.width, info.count);
        low = {info.req.esum, info.req.suspect};
      end
      KindAlign: begin
        kind_code = 2'd1;
        field = info.half ? 96'(HalfAlignBits) : AlignBits;
      end
      KindPrbs: begin
        kind_code = 2'd2;
        field = prbs_payload(info.prbs_offset, info.half ? 32 : 96);
      end
      default: ;
    endcase
    if (info.half) begin
      half_body = {header, info.req.tag, kind_code, field[31:0], low, info.throttle};
      return LinkFrameBits'({half_body, crc8_serial(LinkFrameBits'(half_body), 56)});
    end
    body = {header, info.req.tag, kind_code, field, low, info.throttle};
    return {body, crc8_serial(LinkFrameBits'(body), BodyBits)};
  endfunction

  // latents k < count in the signed range of the width, sign-extended to six bits
  function automatic logic [95:0] draw_latents(input int width, input int count,
                                               input latent_mode_e mode);
    logic [95:0] latents;
    int top;
    int value;
    int choice;
    latents = '0;
    top = 1 << (width - 1);
    for (int k = 0; k < count; k++) begin
      choice = (mode == LatentsSaturated) ?
          $urandom_range(0, 1) : (mode == LatentsMixed) ? $urandom_range(0, 3) : 3;
      case (choice)
        0: value = top - 1;
        1: value = -top;
        default: value = $urandom_range(0, 2 * top - 1) - top;
      endcase
      latents[6*k+:6] = 6'(value);
    end
    return latents;
  endfunction

  // six entries of random channels and codes, some of them empty
  function automatic logic [95:0] draw_list();
    logic [95:0] list;
    for (int k = 0; k < 6; k++) begin
      list[16*k+:16] = ($urandom_range(0, 3) == 0) ? 16'h0000 : 16'($urandom);
    end
    return list;
  endfunction

  // Four super cells of random peaks and sums, or four codes with 0 above them as the
  // encoder forms them for the half link. The framer passes both as they come, so a field
  // of either kind on either link must reach the frame unchanged.
  function automatic logic [95:0] draw_cells();
    logic [95:0] cells;
    if ($urandom_range(0, 1) == 0) begin
      cells = {$urandom, $urandom, $urandom};
    end else begin
      cells = '0;
      for (int k = 0; k < 4; k++) cells[8*k+:8] = 8'($urandom_range(0, 8'h8F));
    end
    return cells;
  endfunction

  task automatic issue_request(input int slot);
    frame_info_t info;
    int t;
    req.valid = 1'b1;
    req.present = $urandom_range(0, 4) != 0;
    req.tag = TagWidth'(slot);
    req.anomaly = NumThresholds'($urandom);
    // the format that SHAPE held in the cycle before the request
    info.half = shape_previous.link_half;
    info.width = 6 - int'(shape_previous.latent_bits);
    info.count = int'(shape_previous.latents) + 1;
    info.payload = payload_previous;
    info.best = payload_previous != 2'd0;
    t = cycle;
    if (expected_shape.exists(t)) begin
      check(shape_previous == expected_shape[t], $sformatf("directed format of slot %0d", slot));
      expected_shape.delete(t);
      boundary_cases++;
    end
    if (expected_payload.exists(t)) begin
      check(payload_previous == expected_payload[t], $sformatf(
            "directed payload of slot %0d", slot));
      expected_payload.delete(t);
      boundary_cases++;
    end
    case (info.payload)
      2'd0: req.latents = draw_latents(info.width, info.count, latent_mode);
      2'd1: req.latents = draw_list();
      default: req.latents = draw_cells();
    endcase
    req.esum = EsumWidth'($urandom);
    req.suspect = $urandom_range(0, 3) == 0;
    throttle = 1'($urandom);
    info.req = req;
    info.throttle = throttle;
    info.kind = training_kind(slot, info.prbs_index);
    if (info.kind == KindData && !req.present) info.kind = KindIdle;
    info.prbs_offset = 0;
    if (info.kind == KindPrbs) begin
      if (info.prbs_index == 0) prbs_offset_next = 0;
      else if (info.half != prbs_last_half) prbs_link_changes++;
      info.prbs_offset = prbs_offset_next;
      prbs_offset_next += info.half ? 32 : 96;
      prbs_last_half = info.half;
    end
    info.frame   = expected_frame(info);
    frames[slot] = info;
    for (int k = 0; k < 4; k++) begin
      exp_word[t+2+k] = info.half ? {16'h0000, info.frame[63-16*k-:16]} :
          info.frame[LinkFrameBits-1-32*k-:32];
      exp_index[t+2+k] = k;
      exp_slot[t+2+k] = slot;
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
    train = 1'b0;
    req = '0;
    req.latents = {$urandom, $urandom, $urandom};
    req.present = 1'($urandom);
    throttle = 1'($urandom);
    if (running && int'(cycle) >= lock_cycle) begin
      relative = int'(cycle) - lock_cycle;
      slot = relative / 4;
      phase = relative % 4;
      if (phase == 1 && slot == 0 && train_at_start) begin
        train = 1'b1;
        link_resets.push_back(0);
        trains++;
      end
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
    if (shape_changes.exists(int'(cycle))) begin
      cfg.shape = shape_changes[int'(cycle)];
      shape_changes.delete(int'(cycle));
      format_changes++;
    end else if (running && format_change_rate > 0 && $urandom_range(
            1, format_change_rate
        ) == 1) begin
      cfg.shape = random_shape();
      format_changes++;
      if ($urandom_range(0, 1) == 0) begin
        cfg.trig_payload = 2'((cfg.trig_payload + $urandom_range(1, 2)) % 3);
        payload_changes++;
      end
    end
    if (payload_set.exists(int'(cycle))) begin
      cfg.trig_payload = payload_set[int'(cycle)];
      payload_set.delete(int'(cycle));
      payload_changes++;
    end
    shape_previous = cfg.shape;
    payload_previous = cfg.trig_payload;
    @(negedge clk);
    if (running && format_upset_plan.size() > 0 && request_cycle(int'(cycle))) begin
      #1;
      upset_format(format_upset_plan[0] / FormatBits, format_upset_plan[0] % FormatBits);
      void'(format_upset_plan.pop_front());
    end
    if (running && directed_upsets.size() > 0 && next_word_index() == directed_upsets[0] / 3) begin
      #1;
      upset_word(directed_upsets[0] / 3, directed_upsets[0] % 3);
      void'(directed_upsets.pop_front());
    end else if (running && last_load_cycle >= 0 && upset_rate > 0 && $urandom_range(
            1, upset_rate
        ) == 1 && cycle > last_upset_cycle + 2)
      upset_one();
  endtask

  // a request is driven in this cycle
  function automatic bit request_cycle(input int c);
    return running && c >= lock_cycle + 32 && (c - lock_cycle) % 4 == 1;
  endfunction

  // word that u_out takes at the coming edge, -1 if none
  function automatic int next_word_index();
    return exp_index.exists(int'(cycle) + 1) ? exp_index[int'(cycle)+1] : -1;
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
    check(events.tmr_mismatch, $sformatf(
          "tmr_mismatch after an upset of word %0d copy %0d", word, copy));
    word_copy_hit[word][copy] = 1'b1;
    word_upsets++;
    last_upset_cycle = cycle;
  endtask

  // One copy of the format copy is flipped in a request cycle. The vote must keep the
  // frame in its format and the mismatch must be flagged.
  task automatic upset_format(input int copy, input int bit_index);
    case (copy)
      0: dut.u_format.g_copy[0].value_q[bit_index] = !dut.u_format.g_copy[0].value_q[bit_index];
      1: dut.u_format.g_copy[1].value_q[bit_index] = !dut.u_format.g_copy[1].value_q[bit_index];
      default:
      dut.u_format.g_copy[2].value_q[bit_index] = !dut.u_format.g_copy[2].value_q[bit_index];
    endcase
    #1;
    check(events.tmr_mismatch, $sformatf(
          "tmr_mismatch after an upset of format copy %0d bit %0d", copy, bit_index));
    format_copy_hit[copy][bit_index] = 1'b1;
    format_upsets++;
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
      register = $urandom_range(0, 5);
      case (register)
        0: begin
          `FLIP_COPY(u_pending, copy)
        end
        5: begin
          `FLIP_COPY(u_format, copy)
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
    logic [95:0] field;
    int code;
    info = frames[slot];
    f = received[slot];
    code = 6 - info.width;
    if (info.half) begin
      check(f[127:64] == '0, $sformatf("slot %0d: half frame beyond 64 bits", slot));
      check(f[7:0] == crc8_serial(LinkFrameBits'(f[63:8]), 56), $sformatf("slot %0d: crc", slot));
      check(f[61:54] == info.req.tag && f[8] == info.throttle, $sformatf("slot %0d: tag", slot));
      if (info.kind == KindData) begin
        field = info.best ? info.req.latents :
            latent_field(info.req.latents, info.width, info.count);
        check(f[63:62] == 2'b10, "half data header");
        check(f[53:52] == info.req.anomaly, "half anomaly bits");
        check(f[51:20] == field[31:0], $sformatf(
              "slot %0d: latent field %h, expected %h", slot, f[51:20], field[31:0]));
        check(f[19:10] == info.req.esum, "half energy sum");
        check(f[9] == info.req.suspect, "half suspect");
      end else begin
        check(f[63:62] == 2'b01, "half control header");
        check(f[19:9] == '0, "half control frame zero field");
        case (info.kind)
          KindIdle: check(f[53:52] == 2'd0 && f[51:20] == '0, "half idle frame");
          KindAlign: check(f[53:52] == 2'd1 && f[51:20] == HalfAlignBits, "half alignment frame");
          default:
          check(f[53:52] == 2'd2 && f[51:20] == 32'(prbs_payload(info.prbs_offset, 32)), $sformatf(
                "half prbs frame %0d", info.prbs_index));
        endcase
      end
      half_count[info.kind]++;
    end else begin
      check(f[7:0] == crc8_serial(LinkFrameBits'(f[LinkFrameBits-1:8]), BodyBits), $sformatf(
            "slot %0d: crc", slot));
      check(f[125:118] == info.req.tag && f[8] == info.throttle, $sformatf("slot %0d: tag", slot));
      if (info.kind == KindData) begin
        field = info.best ? info.req.latents :
            latent_field(info.req.latents, info.width, info.count);
        check(f[127:126] == 2'b10, "data header");
        check(f[117:116] == info.req.anomaly, "anomaly bits");
        check(f[115:20] == field, $sformatf(
              "slot %0d: latent field %h, expected %h", slot, f[115:20], field));
        // the first release's layout at six bits, and the list passed unchanged
        if (info.width == 6 || info.best) begin
          check(f[115:20] == info.req.latents, "latent field not the request's 96 bits");
        end
        check(f[19:10] == info.req.esum, "energy sum");
        check(f[9] == info.req.suspect, "suspect");
      end else begin
        check(f[127:126] == 2'b01, "control header");
        check(f[19:9] == '0, "control frame zero field");
        case (info.kind)
          KindIdle: check(f[117:116] == 2'd0 && f[115:20] == '0, "idle frame");
          KindAlign: check(f[117:116] == 2'd1 && f[115:20] == AlignBits, "alignment frame");
          default:
          check(f[117:116] == 2'd2 && f[115:20] == prbs_payload(info.prbs_offset, 96), $sformatf(
                "prbs frame %0d", info.prbs_index));
        endcase
      end
    end
    if (info.kind == KindData && info.payload == 2'd1) begin
      best_frames[info.half]++;
    end else if (info.kind == KindData && info.payload == 2'd2) begin
      super_frames[info.half]++;
    end else if (info.kind == KindData) begin
      format_frames[info.half][code]++;
      if (info.count == most_latents(info.half, info.width)) limit_frames[info.half][code]++;
      for (int k = 0; k < info.count; k++) begin
        if ($signed(info.req.latents[6*k+:6]) == (1 << (info.width - 1)) - 1) begin
          saturated_max[info.half][code]++;
        end
        if ($signed(info.req.latents[6*k+:6]) == -(1 << (info.width - 1))) begin
          saturated_min[info.half][code]++;
        end
      end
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
      if (k == 0) received[slot] = '0;
      if (frames[slot].half) begin
        check(trig_data[31:16] == '0, $sformatf("slot %0d word %0d: upper half not 0", slot, k));
        received[slot][63-16*k-:16] = trig_data[15:0];
      end else begin
        received[slot][LinkFrameBits-1-32*k-:32] = trig_data;
      end
      if (k == 3) check_fields(slot);
    end else begin
      check(trig_valid == (first_word_cycle >= 0 && c >= first_word_cycle) && !trig_first,
            "valid and first between frames");
    end
    e.training_frame = exp_training_frame.exists(c) && exp_training_frame[c];
    e.suspect_frame  = exp_suspect_frame.exists(c) && exp_suspect_frame[c];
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
    shape_changes.delete();
    expected_shape.delete();
    payload_set.delete();
    expected_payload.delete();
    prbs_offset_next = 0;
    training_level   = 1'b0;
    first_word_cycle = -1;
    last_load_cycle  = -1;
    repeat (3) tick();
  endtask

  task automatic run_slots(input int slots);
    repeat (4 * slots) tick();
  endtask

  // slot of the coming tick
  function automatic int current_slot();
    return (int'(cycle) - lock_cycle) / 4;
  endfunction

  // A SHAPE change next to a request cycle c: in c itself, in c - 1, for c - 1 only and for
  // c - 2 only. The frame of c must take the value held in c - 1.
  task automatic format_boundary(input int kind, input bz_shape_t old_shape,
                                 input bz_shape_t new_shape);
    int c;
    cfg.shape = old_shape;
    c = int'(cycle) + 12;
    while (!request_cycle(c)) c++;
    case (kind)
      0: begin
        shape_changes[c]  = new_shape;
        expected_shape[c] = old_shape;
      end
      1: begin
        shape_changes[c-1] = new_shape;
        expected_shape[c]  = new_shape;
      end
      2: begin
        shape_changes[c-1] = new_shape;
        shape_changes[c]   = old_shape;
        expected_shape[c]  = new_shape;
      end
      default: begin
        shape_changes[c-2] = new_shape;
        shape_changes[c-1] = old_shape;
        expected_shape[c]  = old_shape;
      end
    endcase
    run_slots(6);
  endtask

  // A TRIG_PAYLOAD change next to a request cycle c, in the same four ways as a SHAPE change
  task automatic payload_boundary(input int kind, input logic [1:0] old_payload,
                                  input logic [1:0] new_payload);
    int c;
    cfg.trig_payload = old_payload;
    c = int'(cycle) + 12;
    while (!request_cycle(c)) c++;
    case (kind)
      0: begin
        payload_set[c] = new_payload;
        expected_payload[c] = old_payload;
      end
      1: begin
        payload_set[c-1] = new_payload;
        expected_payload[c] = new_payload;
      end
      2: begin
        payload_set[c-1] = new_payload;
        payload_set[c] = old_payload;
        expected_payload[c] = new_payload;
      end
      default: begin
        payload_set[c-2] = new_payload;
        payload_set[c-1] = old_payload;
        expected_payload[c] = old_payload;
      end
    endcase
    run_slots(6);
  endtask

  initial begin
    int align_before;
    int prbs_before;
    int align_count;
    int prbs_count;
    bit covered;
    cfg = '0;
    cfg.shape = ShapeReset;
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

    // every width on both links, at the most latents and below, in range and saturated,
    // with a training in each format
    hard_reset();
    cfg.align_len = 8'd2;
    cfg.prbs_len = 16'd3;
    reset_rate = 0;
    start_after_reset(0);
    run_slots(10);
    for (int half = 0; half < 2; half++) begin
      for (int width = 6; width >= 2; width--) begin
        cfg.shape = format_shape(1'(half), width, most_latents(1'(half), width));
        planned_resets[current_slot()+1] = 1'b1;
        latent_mode = LatentsRange;
        run_slots(FormatSlots / 2);
        latent_mode = LatentsSaturated;
        run_slots(FormatSlots / 4);
        cfg.shape = format_shape(1'(half), width, $urandom_range(1, most_latents(1'(half), width)));
        latent_mode = LatentsMixed;
        run_slots(FormatSlots / 4);
      end
    end

    // the best-choice list and the super cells on both links, whatever the latent width and
    // count, with a training in each
    for (int payload = 1; payload <= 2; payload++) begin
      cfg.trig_payload = 2'(payload);
      for (int half = 0; half < 2; half++) begin
        automatic int width = $urandom_range(2, 6);
        cfg.shape = format_shape(1'(half), width, $urandom_range(1, most_latents(1'(half), width)));
        planned_resets[current_slot()+1] = 1'b1;
        run_slots(FormatSlots);
      end
    end
    cfg.trig_payload = 2'd0;

    // half-link training, restarted in alignment and in prbs
    hard_reset();
    cfg.shape = format_shape(1'b1, 4, 8);
    cfg.align_len = 8'd4;
    cfg.prbs_len = 16'd20;
    latent_mode = LatentsMixed;
    align_before = half_count[KindAlign];
    prbs_before = half_count[KindPrbs];
    planned_resets[1] = 1'b1;
    planned_resets[40] = 1'b1;
    planned_resets[70] = 1'b1;
    planned_resets[72] = 1'b1;
    planned_resets[100] = 1'b1;
    planned_resets[110] = 1'b1;
    start_after_reset(1);
    run_slots(150);
    align_count = half_count[KindAlign] - align_before;
    prbs_count  = half_count[KindPrbs] - prbs_before;
    check(align_count == 4 + 4 + 6 + 8 && prbs_count == 20 + 20 + 20 + 26, $sformatf(
          "half-link training frames %0d align %0d prbs", align_count, prbs_count));

    // format changes next to the request, both ways
    hard_reset();
    cfg.shape = ShapeReset;
    cfg.align_len = 8'd3;
    cfg.prbs_len = 16'd6;
    start_after_reset(0);
    run_slots(12);
    for (int kind = 0; kind < 4; kind++) begin
      format_boundary(kind, ShapeReset, format_shape(1'b1, 3, 10));
      format_boundary(kind, format_shape(1'b1, 5, 6), format_shape(1'b0, 2, 16));
    end
    for (int kind = 0; kind < 4; kind++) begin
      cfg.shape = format_shape(1'b0, 4, 16);
      payload_boundary(kind, 2'd0, 2'd1);
      payload_boundary(kind, 2'd1, 2'd0);
      payload_boundary(kind, 2'd0, 2'd2);
      payload_boundary(kind, 2'd2, 2'd1);
      cfg.shape = format_shape(1'b1, 2, 16);
      payload_boundary(kind, 2'd0, 2'd1);
      payload_boundary(kind, 2'd1, 2'd0);
      payload_boundary(kind, 2'd2, 2'd0);
      payload_boundary(kind, 2'd1, 2'd2);
    end
    cfg.trig_payload = 2'd0;
    check(boundary_cases == 40, $sformatf("%0d format boundaries seen", boundary_cases));

    // every bit of every copy of the format copy, flipped in a request cycle
    cfg.shape = format_shape(1'b1, 3, 10);
    run_slots(4);
    for (int copy = 0; copy < 3; copy++) begin
      for (int b = 0; b < FormatBits; b++) format_upset_plan.push_back(FormatBits * copy + b);
    end
    run_slots(20);
    check(format_upset_plan.size() == 0, "format upsets left over");
    foreach (format_copy_hit[k, b]) begin
      check(format_copy_hit[k][b], $sformatf("format copy %0d bit %0d never upset", k, b));
    end

    // Training after a grid recovery: the framer is reset in mid-traffic and the pulse in
    // phase 1 of slot 0 trains like a link reset acting at slot 0, alone and then restarted
    // by a link reset at slot 2. The frames count as training frames, and the link comes back
    // in cycle 32 of slot 0.
    begin
      int align_start;
      int prbs_start;
      int training_events;
      align_start = kind_count[KindAlign];
      prbs_start  = kind_count[KindPrbs];
      for (int restart = 0; restart < 2; restart++) begin
        hard_reset();
        cfg.shape = ShapeReset;
        cfg.align_len = 8'd3;
        cfg.prbs_len = 16'd5;
        reset_rate = 0;
        train_at_start = 1'b1;
        if (restart == 1) planned_resets[2] = 1'b1;
        start_after_reset(restart);
        run_slots(2);
        train_at_start = 1'b0;
        check(!trig_valid, "link down until cycle 32 of slot 0");
        run_slots(30);
        check(trig_valid, "link up again after the recovery");
      end
      check(trains == 2, $sformatf("%0d training pulses", trains));
      align_count = kind_count[KindAlign] - align_start;
      prbs_count  = kind_count[KindPrbs] - prbs_start;
      check(align_count == 3 + 2 + 3 && prbs_count == 5 + 5, $sformatf(
            "training after a relock: %0d align, %0d prbs", align_count, prbs_count));
    end

    // random formats, link resets and upsets
    reset_rate = 10;
    upset_rate = 40;
    format_change_rate = 30;
    run_slots(MixedSlots);
    upset_rate = 0;
    format_change_rate = 0;
    run_slots(4);

    foreach (kind_count[kind]) $display("frames %s: %0d", kind.name(), kind_count[kind]);
    foreach (half_count[kind]) $display("half-link frames %s: %0d", kind.name(), half_count[kind]);
    for (int half = 0; half < 2; half++) begin
      for (int code = 0; code < 5; code++) begin
        $display("link %s width %0d: %0d data frames, %0d at most latents, saturated %0d/%0d",
                 half ? "half" : "full", 6 - code, format_frames[half][code],
                 limit_frames[half][code], saturated_max[half][code], saturated_min[half][code]);
        covered = format_frames[half][code] > 20 && limit_frames[half][code] > 0 &&
            saturated_max[half][code] > 0 && saturated_min[half][code] > 0;
        check(covered, $sformatf("link %0d width %0d not covered", half, 6 - code));
      end
    end
    $display("format changes %0d, link changes within prbs %0d, format upsets %0d", format_changes,
             prbs_link_changes, format_upsets);
    $display("best-choice data frames %0d full, %0d half, payload changes %0d", best_frames[0],
             best_frames[1], payload_changes);
    $display("super-cell data frames %0d full, %0d half", super_frames[0], super_frames[1]);
    $display("checks %0d, word upsets %0d, output upsets %0d, tmr upsets %0d, errors %0d", checks,
             word_upsets, out_upsets, tmr_upsets, errors);
    if (errors == 0 && kind_count[KindData] > 500 && kind_count[KindIdle] > 100 &&
        kind_count[KindPrbs] > 100 && word_upsets > 0 && out_upsets > 0 && tmr_upsets > 0 &&
        half_count[KindData] > 500 && half_count[KindIdle] > 100 && half_count[KindAlign] > 50 &&
        half_count[KindPrbs] > 100 && format_changes > 100 && prbs_link_changes > 0 &&
        format_upsets >= 3 * FormatBits && best_frames[0] > 100 && best_frames[1] > 100 &&
        super_frames[0] > 100 && super_frames[1] > 100 && payload_changes > 50) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
