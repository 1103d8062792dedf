package bz_tb_pkg;

  import bz_pkg::*;
  import bz_model_pkg::*;

  localparam int unsigned TriggerLatency = 32;
  localparam int unsigned SlotCycles = 4;
  localparam int unsigned DataRecordWords = 27;

  // STATUS bits
  localparam int unsigned StatusLocked = 0;
  localparam int unsigned StatusRun = 1;
  localparam int unsigned StatusPending = 2;
  localparam int unsigned StatusStoreBusy = 5;
  localparam int unsigned StatusDecEnabled = 6;
  localparam int unsigned StatusDecSwept = 7;

  // largest reconstruction error, every channel 255 away from its rebuilt value
  localparam longint ErrMax = 64 * 255 * 255;

  typedef enum int {
    StateConfig  = 0,
    StateRun     = 1,
    StateUnknown = 2
  } block_state_e;

  typedef enum int {
    FaultNone           = 0,
    FaultMissingWord    = 1,
    FaultFirstMisplaced = 2,
    FaultNoFrame        = 3
  } frame_fault_e;

  // link helpers

  function automatic logic [7:0] fc_encode(input logic [3:0] code);
    logic [7:0] word;
    word[1] = code[0] ^ code[1] ^ code[3];
    word[2] = code[0] ^ code[2] ^ code[3];
    word[3] = code[0];
    word[4] = code[1] ^ code[2] ^ code[3];
    word[5] = code[1];
    word[6] = code[2];
    word[7] = code[3];
    word[0] = ^word[7:1];
    return word;
  endfunction

  // 0 good, 1 corrected, 2 uncorrectable
  function automatic int fc_decode(input logic [7:0] word, output logic [3:0] code);
    int syndrome;
    logic parity;
    logic [7:0] fixed;
    syndrome = 4 * (word[4] ^ word[5] ^ word[6] ^ word[7]) + 2 * (word[2] ^ word[3] ^ word[6] ^ word[7])
        + (word[1] ^ word[3] ^ word[5] ^ word[7]);
    parity = ^word;
    fixed = word;
    code = {word[7], word[6], word[5], word[3]};
    if (!parity && syndrome == 0) return 0;
    if (parity) begin
      fixed[syndrome] = ~fixed[syndrome];
      code = {fixed[7], fixed[6], fixed[5], fixed[3]};
      return 1;
    end
    return 2;
  endfunction

  function automatic logic [7:0] crc8_step(input logic [7:0] crc, input logic bit_in);
    logic feedback;
    feedback = crc[7] ^ bit_in;
    crc = {crc[6:0], 1'b0};
    if (feedback) crc = crc ^ Crc8Poly;
    return crc;
  endfunction

  function automatic logic [7:0] crc8_frame(input logic [127:0] frame);
    logic [7:0] crc;
    crc = Crc8Init;
    for (int i = 127; i >= 8; i--) crc = crc8_step(crc, frame[i]);
    return crc;
  endfunction

  function automatic logic [15:0] crc16_word(input logic [15:0] crc, input logic [31:0] word,
                                             input int bits);
    logic feedback;
    for (int i = 31; i > 31 - bits; i--) begin
      feedback = crc[15] ^ word[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ Crc16Poly;
    end
    return crc;
  endfunction

  // SHAPE register value, stride 1 or 2 and the other fields as counts
  function automatic logic [15:0] shape_value(int stride, int filters, int latents,
                                              int dec_filters);
    return 16'(make_shape(stride, filters, latents, dec_filters));
  endfunction

  `include "bz_tb_cover.svh"

  // small deterministic generator, independent of thread order
  class bz_rng;
    logic [63:0] state;

    function new(input longint unsigned seed);
      state = 64'(seed) ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[47:16];
    endfunction

    function int unsigned below(input int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int range(input int low, input int high);
      return low + int'(below(32'(high - low + 1)));
    endfunction

    function bit chance(input int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // one slot as the digitizer drives it
  // verilator lint_off UNUSEDSIGNAL
  // class members read through handles are reported unused by lint-only
  class bz_slot;
    bit                   frame;
    frame_fault_e         fault;
    int                   fault_word;
    logic         [767:0] samples;
  endclass

  // verilator lint_on UNUSEDSIGNAL

  // digitizer

  class bz_digitizer;
    bz_rng       rng;
    int unsigned normal_percent     = 70;
    int unsigned full_scale_percent = 5;
    int unsigned saturated_percent  = 2;
    int unsigned dead_percent       = 2;
    int unsigned pileup_percent     = 10;
    int unsigned fault_percent      = 0;

    function new(input longint unsigned seed);
      rng = new(seed);
    endfunction

    function logic [767:0] shower(input bit full_scale);
      logic [767:0] vector;
      real row_center;
      real column_center;
      real amplitude;
      real width;
      real distance;
      int value;
      row_center = real'(rng.below(8000)) / 1000.0;
      column_center = real'(rng.below(8000)) / 1000.0;
      width = 0.5 + real'(rng.below(1200)) / 1000.0;
      amplitude = full_scale ? 6000.0 + real'(rng.below(20000)) :
          $pow(10.0, 1.0 + real'(rng.below(2600)) / 1000.0);
      for (int channel = 0; channel < 64; channel++) begin
        distance = ($pow(real'(channel / 8) + 0.5 - row_center, 2) +
                    $pow(real'(channel % 8) + 0.5 - column_center, 2));
        value = 80 + rng.range(-12, 12) + int'(amplitude * $exp(-distance / (2.0 * width * width)));
        if (rng.chance(pileup_percent)) value += rng.range(0, 300);
        if (rng.chance(saturated_percent)) value = 4095;
        if (rng.chance(dead_percent)) value = 0;
        if (value < 0) value = 0;
        if (value > 4095) value = 4095;
        vector[12*channel+:12] = 12'(value);
      end
      return vector;
    endfunction

    function logic [767:0] noise_only();
      logic [767:0] vector;
      int value;
      for (int channel = 0; channel < 64; channel++) begin
        value = 80 + rng.range(-20, 20);
        if (rng.chance(pileup_percent)) value += rng.range(0, 300);
        vector[12*channel+:12] = 12'(value);
      end
      return vector;
    endfunction

    function logic [767:0] make_samples();
      int unsigned pick;
      pick = rng.below(100);
      if (pick < full_scale_percent) return shower(1);
      if (pick < full_scale_percent + normal_percent) return shower(0);
      if (pick < full_scale_percent + normal_percent + 2) return {768{1'b1}};
      if (pick < full_scale_percent + normal_percent + 4) return '0;
      return noise_only();
    endfunction

    // fill a new slot with a frame or a random framing fault
    function void plan(bz_slot slot);
      slot.samples = make_samples();
      slot.fault = FaultNone;
      slot.fault_word = 0;
      if (fault_percent != 0 && rng.chance(fault_percent)) begin
        slot.fault = frame_fault_e'(1 + rng.below(3));
        slot.fault_word = int'(rng.below(4));
      end
      slot.frame = (slot.fault == FaultNone);
    endfunction

    function void drive(virtual bz_tb_if vif, bz_slot slot, int phase);
      vif.fe_valid = 1'b1;
      vif.fe_first = (phase == 0);
      vif.fe_data  = slot.samples[192*phase+:192];
      case (slot.fault)
        FaultMissingWord: if (phase == slot.fault_word) vif.fe_valid = 1'b0;
        FaultFirstMisplaced: begin
          if (slot.fault_word == 0) begin
            if (phase == 0) vif.fe_first = 1'b0;
          end else if (phase == slot.fault_word) begin
            vif.fe_first = 1'b1;
          end
        end
        FaultNoFrame: vif.fe_valid = 1'b0;
        default: ;
      endcase
      if (!vif.fe_valid) vif.fe_data = {6{rng.next()}};
    endfunction
  endclass

  // timing source, fast-command bytes scheduled by cycle

  class bz_timing_source;
    bz_rng       rng;
    logic  [7:0] schedule[longint];
    logic  [3:0] intended[longint];

    function new(input longint unsigned seed);
      rng = new(seed);
    endfunction

    function void send_byte(input longint cycle, input logic [7:0] word);
      schedule[cycle] = word;
      intended.delete(cycle);
    endfunction

    // byte for a command acting at slot, sent in slot - 1 at the given phase
    function void command(input longint lock_cycle, input int slot, input logic [3:0] code,
                          input int phase, input int flip_a = -1, input int flip_b = -1);
      logic [7:0] word;
      word = fc_encode(code);
      if (flip_a >= 0) word[flip_a] = ~word[flip_a];
      if (flip_b >= 0) word[flip_b] = ~word[flip_b];
      send_byte(lock_cycle + longint'(SlotCycles) * longint'(slot - 1) + longint'(phase), word);
      intended[lock_cycle+longint'(SlotCycles)*longint'(slot-1)+longint'(phase)] = code;
    endfunction

    function bit has_byte(input longint cycle);
      return schedule.exists(cycle);
    endfunction

    function void drive(virtual bz_tb_if vif, input longint cycle);
      if (schedule.exists(cycle)) begin
        vif.fc_valid = 1'b1;
        vif.fc_data  = schedule[cycle];
      end else begin
        vif.fc_valid = 1'b0;
        vif.fc_data  = 8'(rng.next());
      end
    endfunction
  endclass

  // i2c master on an open-drain bus

  class bz_i2c_master;
    virtual bz_tb_if       vif;
    bz_rng                 rng;
    int                    bit_ns         = 1000;
    int                    skew_ns        = 100;
    int unsigned           glitch_percent = 0;
    int                    glitch_ns      = 25;
    logic            [6:0] target;
    int unsigned           nacks;
    int unsigned           transfers;
    bz_cover               coverage;
    // cycles of the last transfer: the start of every byte, the start of the last bit of
    // every byte sent, and the end of the stop
    longint                byte_cycles[$];
    longint                last_bit_cycles[$];
    longint                end_cycle;

    function new(virtual bz_tb_if bus, input longint unsigned seed);
      vif = bus;
      rng = new(seed);
      target = {I2cAddrBase, 3'b000};
    endfunction

    function void set_rate(input int kbits);
      bit_ns = 1000000 / kbits;
    endfunction

    function int low_ns();
      return bit_ns / 2;
    endfunction

    function int high_ns();
      return bit_ns - bit_ns / 2;
    endfunction

    function int setup_ns();
      return (bit_ns >= 2500) ? 4700 : (bit_ns >= 1000 ? 300 : 300);
    endfunction

    task automatic wait_ns(input int delay);
      if (delay > 0) #(delay * 1ns);
    endtask

    task automatic pulse_glitch_scl_low();
      if (glitch_percent != 0 && rng.chance(glitch_percent)) begin
        vif.scl = 1'b1;
        wait_ns(glitch_ns);
        vif.scl = 1'b0;
      end
    endtask

    // one bit with data valid around the high phase, scl low on entry and exit
    task automatic clock_bit(input bit value, input bit next_value, input bit has_next,
                             output bit sampled);
      int delay;
      int early;
      early = (skew_ns < 0) ? -skew_ns : 0;
      delay = (skew_ns > 0) ? skew_ns : 0;
      if (early == 0) begin
        wait_ns(delay);
        vif.sda_master = value;
        wait_ns(low_ns() / 2 - delay);
        pulse_glitch_scl_low();
        wait_ns(low_ns() - low_ns() / 2);
      end else begin
        vif.sda_master = value;
        wait_ns(low_ns() / 2);
        pulse_glitch_scl_low();
        wait_ns(low_ns() - low_ns() / 2);
      end
      vif.scl = 1'b1;
      wait_ns(high_ns() / 2);
      sampled = vif.sda_line;
      if (glitch_percent != 0 && rng.chance(glitch_percent) && vif.sda_master) begin
        vif.sda_master = 1'b0;
        wait_ns(glitch_ns);
        vif.sda_master = 1'b1;
        wait_ns(high_ns() / 2 - glitch_ns - early);
      end else begin
        wait_ns(high_ns() / 2 - early);
      end
      if (early != 0 && has_next) vif.sda_master = next_value;
      wait_ns(early);
      vif.scl = 1'b0;
    endtask

    task automatic start();
      if (vif.scl == 1'b1) begin
        byte_cycles.delete();
        last_bit_cycles.delete();
      end
      if (vif.scl == 1'b0) begin
        wait_ns((skew_ns > 0) ? skew_ns : 0);
        vif.sda_master = 1'b1;
        wait_ns(low_ns());
        vif.scl = 1'b1;
        wait_ns(high_ns());
      end
      vif.sda_master = 1'b0;
      wait_ns(high_ns());
      vif.scl = 1'b0;
      transfers++;
    endtask

    task automatic stop();
      wait_ns((skew_ns > 0) ? skew_ns : 0);
      vif.sda_master = 1'b0;
      wait_ns(low_ns());
      vif.scl = 1'b1;
      wait_ns(high_ns());
      vif.sda_master = 1'b1;
      wait_ns(bit_ns);
      end_cycle = longint'(vif.cycle);
    endtask

    // cycles of one bit, rounded up
    function int bit_cycles();
      return (bit_ns * 64 + 999) / 1000 + 1;
    endfunction

    task automatic send_byte(input logic [7:0] value, output bit ack);
      bit sampled;
      byte_cycles.push_back(longint'(vif.cycle));
      for (int i = 7; i >= 0; i--) begin
        if (i == 0) last_bit_cycles.push_back(longint'(vif.cycle));
        clock_bit(value[i], (i == 0) ? 1'b1 : value[i-1], 1'b1, sampled);
      end
      clock_bit(1'b1, 1'b1, 1'b0, sampled);
      ack = !sampled;
      if (!ack) nacks++;
    endtask

    task automatic receive_byte(input bit last, output logic [7:0] value);
      bit sampled;
      byte_cycles.push_back(longint'(vif.cycle));
      last_bit_cycles.push_back(-1);
      for (int i = 7; i >= 0; i--) begin
        clock_bit(1'b1, (i == 0) ? last : 1'b1, 1'b1, sampled);
        value[i] = sampled;
      end
      clock_bit(last, 1'b1, 1'b0, sampled);
    endtask

    task automatic write_bytes(input logic [7:0] pointer, input logic [7:0] data[$], output bit ok);
      bit ack;
      ok = 1'b1;
      start();
      send_byte({target, 1'b0}, ack);
      ok &= ack;
      send_byte(pointer, ack);
      ok &= ack;
      foreach (data[i]) begin
        send_byte(data[i], ack);
        ok &= ack;
      end
      stop();
      if (coverage != null) begin
        coverage.i2c_bus(bit_ns, skew_ns, glitch_percent != 0, ok);
        if (ok) coverage.register_write_transfer(pointer, data);
      end
    endtask

    task automatic read_bytes(input logic [7:0] pointer, input int count,
                              output logic [7:0] data[$], output bit ok);
      bit ack;
      logic [7:0] value;
      ok   = 1'b1;
      data = {};
      start();
      send_byte({target, 1'b0}, ack);
      ok &= ack;
      send_byte(pointer, ack);
      ok &= ack;
      start();
      send_byte({target, 1'b1}, ack);
      ok &= ack;
      for (int i = 0; i < count; i++) begin
        receive_byte(i == count - 1, value);
        data.push_back(value);
      end
      stop();
      if (coverage != null) begin
        coverage.i2c_bus(bit_ns, skew_ns, glitch_percent != 0, ok);
        if (ok) coverage.register_read_transfer(pointer, data);
      end
    endtask

    task automatic write_reg8(input logic [7:0] address, input logic [7:0] value, output bit ok);
      logic [7:0] data[$];
      data = {value};
      write_bytes(address, data, ok);
    endtask

    task automatic write_reg16(input logic [7:0] address, input logic [15:0] value, output bit ok);
      logic [7:0] data[$];
      data = {value[7:0], value[15:8]};
      write_bytes(address, data, ok);
    endtask

    task automatic read_reg8(input logic [7:0] address, output logic [7:0] value, output bit ok);
      logic [7:0] data[$];
      read_bytes(address, 1, data, ok);
      value = data[0];
    endtask

    task automatic read_reg16(input logic [7:0] address, output logic [15:0] value, output bit ok);
      logic [7:0] data[$];
      read_bytes(address, 2, data, ok);
      value = {data[1], data[0]};
    endtask

    // PARAM_ADDR then a stream of PARAM_DATA low and high bytes
    task automatic load_words(input int first, input logic [15:0] words[$], output bit ok);
      logic [7:0] data[$];
      data = {8'(first), 8'(first >> 8)};
      foreach (words[i]) begin
        data.push_back(words[i][7:0]);
        data.push_back(words[i][15:8]);
      end
      write_bytes(RegParamAddr, data, ok);
    endtask

    task automatic read_words(input int first, input int count, output logic [15:0] words[$],
                              output bit ok);
      bit ack;
      logic [7:0] low;
      logic [7:0] high;
      ok = 1'b1;
      words = {};
      start();
      send_byte({target, 1'b0}, ack);
      ok &= ack;
      send_byte(RegParamAddr, ack);
      ok &= ack;
      send_byte(8'(first), ack);
      ok &= ack;
      send_byte(8'(first >> 8), ack);
      ok &= ack;
      start();
      send_byte({target, 1'b1}, ack);
      ok &= ack;
      for (int i = 0; i < count; i++) begin
        receive_byte(1'b0, low);
        receive_byte(i == count - 1, high);
        words.push_back({high, low});
      end
      stop();
      if (coverage != null && ok) begin
        logic [7:0] address_bytes[$];
        logic [7:0] data_bytes[$];
        address_bytes = {8'(first), 8'(first >> 8)};
        coverage.register_write_transfer(RegParamAddr, address_bytes);
        foreach (words[i]) begin
          data_bytes = {words[i][7:0], words[i][15:8]};
          coverage.register_read_transfer(RegParamData, data_bytes);
        end
      end
    endtask
  endclass

  // trigger link receiver

  // verilator lint_off UNUSEDSIGNAL
  // class members read through handles are reported unused by lint-only
  class bz_trig_frame;
    int           slot;
    // a half-link frame in bits 63:0 with bits 127:64 at 0
    logic [127:0] bits;
    logic [ 31:0] words   [4];
    bit           half;
    bit           data;
    bit           suspect;
    bit           crc_ok;
    // best-choice list of a data frame sent while TRIG_PAYLOAD selects it, entries after
    // the last non-zero code at 0
    bit           best;
    int           entries;
    bit   [  5:0] channel [BestEntries];
    bit   [  9:0] code    [BestEntries];
    // super cells of a data frame sent while TRIG_PAYLOAD selects them: sum and peak of each
    // cell on the full link, the code of each sum on the half link
    bit           super_cells;
    bit   [ 19:0] cell_sum [SuperCells];
    bit   [  3:0] cell_peak[SuperCells];
    bit   [  7:0] cell_code[SuperCells];
  endclass
  // verilator lint_on UNUSEDSIGNAL

  class bz_trig_rx;
    longint               lock_cycle       = -1;
    bit                   started;
    int                   words;
    int                   next_slot;
    logic         [ 31:0] link_words[4];
    longint               word0_cycle;
    int unsigned          errors;
    int unsigned          frames;
    int unsigned          crc_failures;
    // frames by width, training frames by width, and frames of no single width
    int unsigned          full_frames;
    int unsigned          half_frames;
    int unsigned          align_frames_full;
    int unsigned          align_frames_half;
    int unsigned          prbs_frames_full;
    int unsigned          prbs_frames_half;
    int unsigned          mixed_frames;
    int unsigned          upper_nonzero_frames;
    int unsigned          undecodable_frames;
    int unsigned          payload_errors;
    // TRIG_PAYLOAD as last written, best-choice frames decoded and lists out of rule
    bit                   best;
    int unsigned          best_frames;
    int unsigned          list_errors;
    // the same for the super cells, with ESUM_SHIFT as last written
    bit [TrigPayloadWidth-1:0] payload;
    bit [EsumShiftWidth-1:0] esum_shift = EsumShiftReset;
    int unsigned          super_frames;
    int unsigned          cell_errors;
    // own PRBS-7 sequence, checked frame by frame
    bz_prbs7              prbs;
    bit                   prbs_running;
    bz_trig_frame         ready_frames[$];
    // upset campaigns judge crc failures in the environment
    bit                   crc_judged;

    function new();
      prbs = new();
    endfunction

    function void error(input string text, input longint cycle);
      errors++;
      if (errors <= 20) $display("ERROR trig rx cycle %0d: %s", cycle, text);
    endfunction

    function void restart();
      lock_cycle = -1;
      started = 0;
      words = 0;
      next_slot = 0;
      prbs_running = 0;
    endfunction

    // what the latent field of a data frame carries, and the shift of its energy field
    function void set_payload(input bit [TrigPayloadWidth-1:0] value,
                              input bit [EsumShiftWidth-1:0] shift);
      payload = value;
      best = (value == PayloadBest);
      esum_shift = shift;
    endfunction

    function int unsigned training_frames(input bit half);
      return half ? align_frames_half + prbs_frames_half : align_frames_full + prbs_frames_full;
    endfunction

    // A good frame of the given width: a known header and its crc-8.
    function bit frame_good(input logic [127:0] frame, input bit half);
      logic [1:0] header;
      header = half ? frame[63:62] : frame[127:126];
      if (header != TrigHeaderData && header != TrigHeaderControl) return 0;
      return bz_model_crc::crc8_in(frame, half) == frame[7:0];
    endfunction

    // Training payloads against the receiver's own expectation. A PRBS payload continues
    // the running sequence or starts it again from the seed, which a new training does.
    function void check_payload(bz_trig_frame decoded, input longint cycle);
      bz_trig_format_t format;
      logic [95:0] payload;
      logic [95:0] expected;
      bz_prbs7 fresh;
      int width;
      format = TrigFormatReset;
      format.link_half = decoded.half;
      width = format_field_bits(format);
      payload = decoded.half ? 96'(decoded.bits[51:20]) : decoded.bits[115:20];
      case (decoded.half ? decoded.bits[53:52] : decoded.bits[117:116])
        CtrlAlign: begin
          if (decoded.half) align_frames_half++;
          else align_frames_full++;
          prbs_running = 0;
          if (payload != bz_trig_builder::align_payload(format)) begin
            payload_errors++;
            error($sformatf("slot %0d alignment payload %h", decoded.slot, payload), cycle);
          end
        end
        CtrlPrbs: begin
          if (decoded.half) prbs_frames_half++;
          else prbs_frames_full++;
          fresh = new();
          expected = fresh.next_bits(width);
          if (prbs_running && payload == prbs.next_bits(width)) return;
          if (payload == expected) begin
            prbs.state = fresh.state;
            prbs_running = 1;
            return;
          end
          payload_errors++;
          error($sformatf("slot %0d PRBS payload %h continues no PRBS-7 sequence", decoded.slot,
                          payload), cycle);
        end
        CtrlIdle: begin
          prbs_running = 0;
          if (payload != 0) begin
            payload_errors++;
            error($sformatf("slot %0d idle payload %h", decoded.slot, payload), cycle);
          end
        end
        default: begin
          payload_errors++;
          error($sformatf("slot %0d control frame of type 3", decoded.slot), cycle);
        end
      endcase
    endfunction

    // Best-choice list of a data frame. Entries must follow the key (higher code, then lower
    // channel) strictly, and an entry of code 0 must be 16 zero bits. A suspect frame may
    // have been selected or packed under the other payload, so only its entries are kept.
    function void decode_list(bz_trig_frame decoded, input longint cycle);
      logic [95:0] field;
      int count;
      bit [15:0] entry;
      bit [15:0] previous;
      field = decoded.half ? 96'(decoded.bits[51:20]) : decoded.bits[115:20];
      count = decoded.half ? BestEntriesHalf : BestEntries;
      decoded.best = 1;
      decoded.entries = 0;
      best_frames++;
      previous = '0;
      for (int k = 0; k < BestEntries; k++) begin
        entry = (k < count) ? field[16*k+:16] : 16'd0;
        decoded.channel[k] = entry[15:10];
        decoded.code[k] = entry[9:0];
        if (entry[9:0] != 0) decoded.entries = k + 1;
        if (decoded.suspect) continue;
        if (entry[9:0] == 0 && entry != 0) begin
          list_errors++;
          error($sformatf("slot %0d list entry %0d of code 0 is %h", decoded.slot, k, entry),
                cycle);
        end
        if (k > 0 && entry != 0 && (previous[9:0] < entry[9:0] || (previous[9:0] == entry[9:0]
            && previous[15:10] >= entry[15:10]))) begin
          list_errors++;
          error($sformatf("slot %0d list entry %0d %h after %h breaks the key order",
                          decoded.slot, k, entry, previous), cycle);
        end
        previous = entry;
      end
    endfunction

    // Super cells of a data frame. On the full link a cell without energy must have peak 0,
    // and the four sums shifted by ESUM_SHIFT and limited to 1,023 must give the energy
    // field. On the half link no code may exceed that of 16 x 65,535, and the energy field
    // must lie within the bounds that the codes set. A suspect frame may have been selected
    // or packed under another payload, so only its cells are kept.
    function void decode_super(bz_trig_frame decoded, input longint cycle);
      logic [95:0] field;
      longint total;
      longint low;
      longint high;
      longint energy;
      field = decoded.half ? 96'(decoded.bits[51:20]) : decoded.bits[115:20];
      energy = longint'(decoded.bits[19:10]);
      decoded.super_cells = 1;
      super_frames++;
      total = 0;
      low = 0;
      high = 0;
      for (int k = 0; k < SuperCells; k++) begin
        decoded.cell_sum[k] = decoded.half ? '0 : field[SuperCellWidth*k+:SuperSumWidth];
        decoded.cell_peak[k] = decoded.half ? '0 :
            field[SuperCellWidth*k+SuperSumWidth+:SuperPeakWidth];
        decoded.cell_code[k] = decoded.half ? field[SuperCodeWidth*k+:SuperCodeWidth] : '0;
        total += longint'(decoded.cell_sum[k]);
        low += super_code_sum(int'(decoded.cell_code[k]));
        high += super_code_top(int'(decoded.cell_code[k]));
        if (decoded.suspect) continue;
        if (!decoded.half && decoded.cell_sum[k] == 0 && decoded.cell_peak[k] != 0) begin
          cell_errors++;
          error($sformatf("slot %0d cell %0d without energy has peak %0d", decoded.slot, k,
                          decoded.cell_peak[k]), cycle);
        end
        if (decoded.half && decoded.cell_code[k] > super_code_of(SuperCellFull)) begin
          cell_errors++;
          error($sformatf("slot %0d cell %0d code %h above that of 16 x 65,535", decoded.slot, k,
                          decoded.cell_code[k]), cycle);
        end
      end
      if (decoded.suspect) return;
      if (!decoded.half && energy != clamp(total >>> esum_shift, 0, 1023)) begin
        cell_errors++;
        error($sformatf("slot %0d energy field %0d, cells add up to %0d at ESUM_SHIFT %0d",
                        decoded.slot, energy, total, esum_shift), cycle);
      end
      if (decoded.half && (energy < clamp(low >>> esum_shift, 0, 1023) ||
                           energy > clamp(high >>> esum_shift, 0, 1023))) begin
        cell_errors++;
        error($sformatf("slot %0d energy field %0d outside %0d to %0d that the codes %h give at ESUM_SHIFT %0d",
                        decoded.slot, energy, low, high, field[31:0], esum_shift), cycle);
      end
    endfunction

    // the four words of a slot, decoded on the full or the half link
    function bz_trig_frame decode(input longint cycle);
      bz_trig_frame decoded;
      logic [127:0] full;
      logic [127:0] half;
      bit upper;
      decoded = new();
      decoded.slot = int'((word0_cycle - lock_cycle - 3 - longint'(TriggerLatency)) / 4);
      full = {link_words[0], link_words[1], link_words[2], link_words[3]};
      half = {64'd0, link_words[0][15:0], link_words[1][15:0], link_words[2][15:0],
              link_words[3][15:0]};
      foreach (link_words[q]) decoded.words[q] = link_words[q];
      upper = 0;
      for (int q = 1; q < 4; q++) if (link_words[q][31:16] != 0) upper = 1;

      // a full frame carries its header in bits 31:30 of word 0, a half frame 0 there
      decoded.half = (link_words[0][31:16] == 0);
      decoded.bits = decoded.half ? half : full;
      decoded.crc_ok = frame_good(decoded.bits, decoded.half);
      if (decoded.half && upper) begin
        upper_nonzero_frames++;
        mixed_frames++;
        decoded.crc_ok = 0;
        crc_failures++;
        undecodable_frames++;
        if (!crc_judged)
          error($sformatf("slot %0d half-link word with bits 31:16 set, words %h %h %h %h",
                          decoded.slot, link_words[0], link_words[1], link_words[2],
                          link_words[3]), cycle);
      end else if (!decoded.crc_ok) begin
        if (!decoded.half && frame_good(half, 1)) mixed_frames++;
        crc_failures++;
        undecodable_frames++;
        if (!crc_judged)
          error($sformatf("slot %0d decodes in neither format (crc-8 or header), words %h %h %h %h",
                          decoded.slot, link_words[0], link_words[1], link_words[2],
                          link_words[3]), cycle);
      end
      decoded.data = (bz_trig_builder::header_in(decoded.bits, decoded.half) == TrigHeaderData);
      decoded.suspect = decoded.bits[9];
      if (decoded.half) half_frames++;
      else full_frames++;
      if (decoded.crc_ok && !decoded.data) check_payload(decoded, cycle);
      if (decoded.crc_ok && decoded.data) prbs_running = 0;
      if (decoded.crc_ok && decoded.data && payload == PayloadBest) decode_list(decoded, cycle);
      if (decoded.crc_ok && decoded.data && payload == PayloadSuper) decode_super(decoded, cycle);
      return decoded;
    endfunction

    function void sample (virtual bz_tb_if vif, input longint cycle);
      bz_trig_frame decoded;
      longint first_cycle;
      if (lock_cycle < 0) begin
        if (vif.trig_valid !== 1'b0) error("trig_valid_o high before any slot", cycle);
        return;
      end
      first_cycle = lock_cycle + 3 + longint'(TriggerLatency);
      if (!started) begin
        if (cycle < first_cycle) begin
          if (vif.trig_valid !== 1'b0) error("trig_valid_o high before slot 0 is due", cycle);
          return;
        end
        if (vif.trig_valid !== 1'b1) begin
          error("slot 0 frame not on time", cycle);
          started = 1;
          return;
        end
        started = 1;
      end
      if (vif.trig_valid !== 1'b1) begin
        error("trig_valid_o dropped after lock", cycle);
        words = 0;
        return;
      end
      if ((cycle - first_cycle) % 4 == 0) begin
        if (vif.trig_first !== 1'b1) error("trig_first_o missing on word 0", cycle);
        words = 0;
        word0_cycle = cycle;
      end else if (vif.trig_first !== 1'b0) begin
        error("trig_first_o high off word 0", cycle);
      end
      if (words < 4) link_words[words] = vif.trig_data;
      words++;
      if (words == 4) begin
        decoded = decode(cycle);
        if (decoded.slot != next_slot) error("trigger slot out of order", cycle);
        next_slot = decoded.slot + 1;
        frames++;
        ready_frames.push_back(decoded);
        words = 0;
      end
    endfunction
  endclass

  // readout link receiver

  class bz_ro_rx;
    bz_rng              rng;
    int unsigned        ready_percent     = 100;
    longint             stall_from        = -1;
    longint             stall_until       = -1;
    bit                 ready_now;
    bit                 held;
    logic        [33:0] held_word;
    logic        [31:0] words        [$];
    int unsigned        errors;
    int unsigned        records;
    // upset campaigns accept a crc failure in a record with a trailer flag
    bit                 crc_judged;
    int unsigned        flagged_crc_failures;
    bz_cover            coverage;
    // ready only in a cycle after one with ro_valid_o high, as a receiver that waits for
    // valid drives it
    bit                 follow_valid;
    bit                 valid_before;
    // records cut off by a readout recovery, dropped when the next header arrives, and a
    // fault deposited by a test that may drop ro_valid_o before the recovery
    int unsigned        cut_records;
    bit                 fault_open;
    // records by kind, and data records flagged as of a slot with unsynchronized numbers
    int unsigned        no_data_records;
    int unsigned        empty_records;
    int unsigned        unsync_records;
    logic        [23:0] last_event;
    bit                 show_records;

    function new(input longint unsigned seed);
      rng = new(seed);
    endfunction

    function void error(input string text, input longint cycle);
      errors++;
      if (errors <= 20) $display("ERROR ro rx cycle %0d: %s", cycle, text);
    endfunction

    function void restart();
      words = {};
      held  = 0;
    endfunction

    // A readout recovery cuts the record on the link; a word held without its transfer may
    // drop, and the receiver waits for the next header.
    function void cut();
      if (words.size() != 0 || held) cut_records++;
      fault_open = 0;
      restart();
    endfunction

    // structure and crc-16 of one record, independent of the model
    function void parse(input longint cycle);
      logic [15:0] crc;
      logic [ 3:0] kind;
      int          expected_length;
      kind = words[0][31:28];
      crc  = Crc16Init;
      for (int i = 0; i < words.size() - 1; i++) crc = crc16_word(crc, words[i], 32);
      crc = crc16_word(crc, words[words.size()-1], 16);
      if (crc != words[words.size()-1][15:0]) begin
        if (crc_judged && words[words.size()-1][31:28] != 0) flagged_crc_failures++;
        else error("crc-16 mismatch", cycle);
      end
      if (words[words.size()-1][27:16] != 0) error("trailer bits 27:16 not zero", cycle);
      if (kind != RecData && kind != RecNoData && kind != RecEmpty)
        error($sformatf("unknown record type %h", kind), cycle);
      expected_length = (kind == RecData) ? DataRecordWords : ShortRecordWords;
      if (words.size() != expected_length)
        error($sformatf("record of type %h has %0d words", kind, words.size()), cycle);
      if (kind == RecData) begin
        if (words[0][24] != 0) error("header bit 24 not zero", cycle);
        if (words.size() > 1 && words[1][16:0] != 0) error("tag bits 16:0 not zero", cycle);
      end else begin
        if (words[0][27:24] != 0) error("short record header bits 27:24 not zero", cycle);
        if (words[words.size()-1][31:16] != 0) error("short record trailer flags set", cycle);
      end
      if (coverage != null) coverage.readout(words[0], words[words.size()-1]);
      if (show_records) $display("record at cycle %0d: header %h, %0d words", cycle, words[0], words.size());
      if (kind == RecNoData) no_data_records++;
      if (kind == RecEmpty) empty_records++;
      if (kind == RecData && words[0][25]) unsync_records++;
      last_event = words[0][23:0];
      records++;
    endfunction

    // outputs of this cycle, with ro_ready_i as driven for it
    function void sample (virtual bz_tb_if vif, input longint cycle);
      logic [33:0] word;
      word = {vif.ro_first, vif.ro_last, vif.ro_data};
      valid_before = (vif.ro_valid === 1'b1);
      if (held && !fault_open) begin
        if (vif.ro_valid !== 1'b1) error("ro_valid_o dropped before transfer", cycle);
        else if (word !== held_word) error("readout word changed before transfer", cycle);
      end
      held = 0;
      if (vif.ro_valid !== 1'b1) return;
      if (!ready_now) begin
        held = 1;
        held_word = word;
        return;
      end
      if (vif.ro_first === 1'b1) begin
        if (words.size() != 0) error("ro_first_o inside a record", cycle);
        words = {};
      end else if (words.size() == 0) begin
        error("record without ro_first_o", cycle);
        return;
      end
      words.push_back(vif.ro_data);
      if (vif.ro_last === 1'b1) begin
        parse(cycle);
        words = {};
      end else if (words.size() > DataRecordWords) begin
        error("record longer than 27 words", cycle);
        words = {};
      end
    endfunction

    // ro_ready_i for this cycle, driven before the outputs are sampled
    function void drive(virtual bz_tb_if vif, input longint cycle);
      if (cycle >= stall_from && cycle < stall_until) ready_now = 0;
      else if (follow_valid) ready_now = valid_before && rng.chance(ready_percent);
      else ready_now = rng.chance(ready_percent);
      vif.ro_ready = ready_now;
    endfunction
  endclass

  // testbench environment, stepped once per cycle at the falling clock edge

  class bz_env;
    virtual bz_tb_if        vif;
    bz_digitizer            digitizer;
    bz_timing_source        timing;
    bz_i2c_master           i2c;
    bz_trig_rx              trig_rx;
    bz_ro_rx                ro_rx;
    bz_model_params         params;
    bz_chain_model          chain;
    bz_reg_model            regs;
    bz_cover                coverage;

    longint                 lock_cycle                       = -1;
    longint                 inputs_from                      = 0;
    longint                 reset_until                      = 0;
    longint                 frames_from                      = -1;
    longint                 junk_until                       = -1;
    bz_slot                 forced[int];
    bz_slot                 current;
    bz_slot_in              slot_in;
    int                     slot_number;

    longint                 uncertain_first             [$];
    longint                 uncertain_last              [$];
    longint                 loose_first                 [$];
    longint                 loose_last                  [$];
    longint                 cal_seen                    [$];
    bit              [ 3:0] trailer_flags[int unsigned];
    int unsigned            trailer_flags_checked;
    longint                 pending_cycle               [$];
    logic            [33:0] pending_word                [$];

    int unsigned            errors;
    int unsigned            frames_checked;
    int unsigned            data_frames_checked;
    int unsigned            full_frames_checked;
    int unsigned            half_frames_checked;
    // frames of slots whose format was open between two widths or latent widths
    int unsigned            format_open_frames;
    int unsigned            suspect_frames_seen;
    int unsigned            transfers;
    int unsigned            records_checked;
    int unsigned            readout_errors_seen;
    bit                     quiet;

    // histogram values read and compared with the model, reads kept and discarded
    int unsigned            hist_values_compared;
    int unsigned            hist_values_wrong;
    int unsigned            hist_reads_kept;
    int unsigned            hist_reads_discarded;

    // The front end's own grid: the cycle of its phase 0, the frames it has started since
    // and a cycle at which it starts a new frame whatever its phase.
    longint                 fe_origin                        = -1;
    longint                 fe_slot;
    longint                 fe_move_cycle                    = -1;

    // The block's grid. lock_cycle keeps the last lock through a grid recovery, so that
    // lock-relative cycles stay defined until the relock moves them.
    bit                     locked;
    longint                 relock_from                      = -1;
    longint                 relocks;
    longint                 relock_fe_slot;

    // recoveries seen on the scope reset lines, with the first reset cycle of each
    int unsigned            recoveries                  [NumScopes];
    longint                 recovery_starts             [NumScopes][$];
    bit                     recovery_seen               [NumScopes];
    // monitor whose flag the next grid recovery sets
    monitor_e               grid_monitor                     = MonFrame;
    // Rounds each store owes before it stops restoring, from the recoveries and the round
    // pulses, with the pulses of the last two cycles waiting: a pulse after the trip, two
    // cycles before the first reset cycle, up to the last reset cycle pays nothing.
    int                     rounds_owed                 [NumStores];
    bit                     round_delay                 [NumStores][$];
    longint                 restoring_changed                = -1;

    // The watchdog's conditions as the ports show them, each with the cycle at which it
    // should trip: FRAME at the first misplaced word 0 or data frame sent idle after the
    // last lock, LOCK at the verdict of the 64th framing error in a row with front-end
    // words, READOUT when an entry is in use and ro_valid_o has been low 1,024 cycles.
    longint                 frame_trip                       = -1;
    int                     lock_run;
    longint                 lock_trip                        = -1;
    longint                 readout_run;
    longint                 readout_trip                     = -1;
    longint                 readout_held_until               = -1;
    bit                     valid_seen                  [$];
    // A fault deposited from this cycle on leaves the trigger link open until the grid
    // recovery it causes: frames not yet complete are not compared.
    longint                 fault_first                      = -1;

    // upset campaign: a frame or record that differs from the model must be flagged
    bit                     upset_mode;
    string                  recent_upsets               [$];
    int unsigned            flagged_frames;
    int unsigned            flagged_records;
    int unsigned            escapes;
    int unsigned            record_failures;
    logic            [31:0] record_header;
    string                  record_errors               [$];

    function new(virtual bz_tb_if bus, input longint unsigned seed);
      vif = bus;
      digitizer = new(seed * 7 + 1);
      timing = new(seed * 7 + 2);
      i2c = new(vif, seed * 7 + 3);
      trig_rx = new();
      ro_rx = new(seed * 7 + 4);
      params = new();
      params.draw(seed * 7 + 5);
      chain = new(params);
      regs  = new(params);
      regs.hist = chain.hist;
      coverage = new();
      coverage.regs = regs;
      ro_rx.coverage = coverage;
      i2c.coverage = coverage;
    endfunction

    function void error(input string text);
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d: %s", vif.cycle, text);
    endfunction

    function longint now();
      return longint'(vif.cycle);
    endfunction

    // lock-relative cycle
    function longint relative(input longint cycle);
      return cycle - lock_cycle;
    endfunction

    function int unsigned total_errors();
      return errors + trig_rx.errors + ro_rx.errors + chain.readout.errors + chain.hist.errors;
    endfunction

    // slots whose flight overlaps a window take either suspect value
    function bit in_window(input longint first[$], input longint last[$], input longint slot,
                           input int span);
      foreach (first[i]) begin
        if (first[i] <= slot_cycle(slot, 3) + longint'(span) && last[i] >= slot_cycle(slot, 0))
          return 1;
      end
      return 0;
    endfunction

    // a wrong output without its flag, with the upsets that preceded it
    function void escape(input string text);
      escapes++;
      error({"ESCAPE ", text});
      if (escapes <= 30) begin
        foreach (recent_upsets[i]) $display("  after upset %s", recent_upsets[i]);
      end
    endfunction

    function void note_upset(input string text);
      recent_upsets.push_back(text);
      if (recent_upsets.size() > 3) void'(recent_upsets.pop_front());
    endfunction

    // one campaign transfer: failures of a record count only when it carries no flag
    function void judge_transfer(input logic [33:0] word, input bit ok);
      if (word[33]) begin
        record_header = word[31:0];
        record_failures = 0;
        record_errors.delete();
      end
      if (!ok) begin
        record_failures++;
        record_errors.push_back(chain.readout.last_error);
      end
      if (word[32] && record_failures > 0) begin
        if (record_header[27] || word[31:28] != 0) begin
          flagged_records++;
          chain.readout.errors -= record_failures;
        end else begin
          escape($sformatf("record with header %h and trailer %h differs without a flag",
                           record_header, word[31:0]));
          foreach (record_errors[i]) if (i < 4) $display("  %s", record_errors[i]);
        end
        record_failures = 0;
      end
    endfunction

    function int unsigned current_event();
      return 32'(chain.readout.stream[chain.readout.stream_record].event_number);
    endfunction

    // the readout model expects clean trailers, so a record with an injected buffer error
    // has its flags checked here and goes on to the model with them cleared
    function void check_trailer(ref logic [33:0] word);
      logic [15:0] crc;
      if (word[31:28] !== trailer_flags[current_event()])
        error($sformatf(
              "event %0d trailer flags %b expected %b",
              current_event(),
              word[31:28],
              trailer_flags[current_event()]
              ));
      crc = Crc16Init;
      foreach (chain.readout.observed[i]) crc = crc16_word(crc, chain.readout.observed[i], 32);
      crc = crc16_word(crc, 32'd0, 16);
      word[31:0] = {16'd0, crc};
      trailer_flags_checked++;
    endfunction

    // transfers go to the readout model once it expects a record; a no-data record can
    // start before the model steps the slot whose accept made it
    function void feed_readout(input bit after_step);
      logic [33:0] word;
      while (pending_cycle.size() > 0 &&
             chain.readout.stream_record < chain.readout.stream.size()) begin
        word = pending_word.pop_front();
        if (word[32] && trailer_flags.exists(current_event())) check_trailer(word);
        if (upset_mode) begin
          judge_transfer(word, chain.readout.transfer(
                         pending_cycle.pop_front(), word[31:0], word[33], word[32]));
        end else if (!chain.readout.transfer(
                pending_cycle.pop_front(), word[31:0], word[33], word[32]
            )) begin
          if (readout_errors_seen < 20) $display("ERROR readout: %s", chain.readout.last_error);
          readout_errors_seen++;
        end
      end
      if (after_step && pending_cycle.size() > 0 && relative(now()) - pending_cycle[0] > 8) begin
        error($sformatf(
              "readout word %h at cycle %0d matches no accept", pending_word[0], pending_cycle[0]));
        void'(pending_cycle.pop_front());
        void'(pending_word.pop_front());
      end
    endfunction

    // the next front-end frame, forced ones by their number since the front end started
    function void plan_slot();
      current = new();
      if (forced.exists(int'(fe_slot))) begin
        current = forced[int'(fe_slot)];
      end else begin
        digitizer.plan(current);
      end
    endfunction

    // front-end frame number of a block slot, while the front end keeps the block's phase
    function int fe_slot_of(input int slot);
      return int'(relock_fe_slot) + slot;
    endfunction

    // a fault that leaves the trigger path open from this cycle until its grid recovery
    function void open_fault();
      fault_first = now();
      if (lock_cycle >= 0) chain.fault_from = relative(now());
    endfunction

    // the front end starts a new frame in the given cycle, whatever its phase
    function void move_front_end(input longint cycle);
      fe_move_cycle = cycle;
    endfunction

    function void drive_front_end(input longint cycle);
      if (fe_origin < 0 && frames_from >= 0 && cycle >= frames_from && cycle >= inputs_from) begin
        fe_origin = cycle;
        fe_slot = -1;
      end
      if (fe_origin >= 0 && cycle == fe_move_cycle) fe_origin = cycle;
      if (fe_origin < 0) begin
        vif.fe_valid = (cycle < junk_until);
        vif.fe_first = (cycle < junk_until);
        vif.fe_data  = {6{digitizer.rng.next()}};
        return;
      end
      if ((cycle - fe_origin) % 4 == 0) begin
        fe_slot++;
        plan_slot();
      end
      digitizer.drive(vif, current, int'((cycle - fe_origin) % 4));
    endfunction

    // recoveries

    // Scope reset lines seen low for the first time in this cycle. A grid recovery ends the
    // slots, and the block locks again at the first word 0 after the reset.
    function void observe_recoveries(input longint cycle);
      for (int scope = 0; scope < NumScopes; scope++) begin
        bit active;
        active = (vif.recovery[scope] === 1'b1);
        if (active && !recovery_seen[scope]) begin
          recoveries[scope]++;
          recovery_starts[scope].push_back(cycle);
          owe_rounds(scope_e'(scope), cycle);
          if (!quiet)
            $display("recovery of scope %0d in cycle %0d (lock-relative %0d)", scope, cycle,
                     relative(cycle));
          case (scope)
            ScopeGrid: grid_recovery(cycle);
            ScopeReadout: readout_recovery(cycle);
            ScopeStore, ScopeDecStore: regs.recovery(scope_e'(scope), MonScrub);
            default: regs.recovery(ScopeI2c, MonI2c);
          endcase
        end
        recovery_seen[scope] = active;
      end
    endfunction

    // whether a round pulse of a store in a cycle falls between the trip and the last reset
    // cycle of a recovery of the store or of the grid
    function bit round_exempt(input int store, input longint cycle);
      scope_e scope;
      scope = (store == 0) ? ScopeStore : ScopeDecStore;
      foreach (recovery_starts[ScopeGrid][i])
        if (cycle > recovery_starts[ScopeGrid][i] - 2 &&
            cycle < recovery_starts[ScopeGrid][i] + RecoveryCycles)
          return 1'b1;
      foreach (recovery_starts[scope][i])
        if (cycle > recovery_starts[scope][i] - 2 && cycle < recovery_starts[scope][i] + RecoveryCycles)
          return 1'b1;
      return 1'b0;
    endfunction

    // the round pulse of two cycles ago, before this cycle's recoveries are seen
    function void observe_rounds(input longint cycle);
      bit was_restoring;
      was_restoring = |regs.restoring;
      for (int store = 0; store < NumStores; store++) begin
        round_delay[store].push_back(vif.round[store] === 1'b1);
        if (round_delay[store].size() > 3) begin
          bit pulse;
          pulse = round_delay[store].pop_front();
          if (pulse && rounds_owed[store] > 0 && !round_exempt(store, cycle - 2))
            rounds_owed[store]--;
        end
      end
      owed_to_regs(cycle, was_restoring);
    endfunction

    // a recovery seen in its first reset cycle owes rounds: two of every enabled store for
    // the grid, at least one of its own store
    function void owe_rounds(input scope_e scope, input longint cycle);
      bit was_restoring;
      was_restoring = |regs.restoring;
      if (scope == ScopeGrid) begin
        rounds_owed[0] = 2;
        if (decoder_enabled(regs.cfg)) rounds_owed[1] = 2;
      end else if (scope == ScopeStore || scope == ScopeDecStore) begin
        int store;
        store = (scope == ScopeStore) ? 0 : 1;
        if (rounds_owed[store] < 1) rounds_owed[store] = 1;
      end
      owed_to_regs(cycle, was_restoring);
    endfunction

    function void owed_to_regs(input longint cycle, input bit was_restoring);
      for (int store = 0; store < NumStores; store++) regs.restoring[store] = rounds_owed[store] != 0;
      if ((|regs.restoring) != was_restoring) restoring_changed = cycle;
    endfunction

    function void grid_recovery(input longint cycle);
      regs.recovery(ScopeGrid, grid_monitor);
      compare_frames();
      if (trig_rx.ready_frames.size() > 0)
        error($sformatf("%0d trigger frames left uncompared at a grid recovery",
                        trig_rx.ready_frames.size()));
      if (locked) chain.grid_cut(slot_in, relative(cycle));
      chain.tag_unsync = 1'b1;
      chain.crossing_synced = 1'b0;
      chain.period_synced = 1'b0;
      locked = 1'b0;
      relock_from = cycle + RecoveryCycles;
      fault_first = -1;
      trig_rx.restart();
      trig_rx.ready_frames.delete();
      lock_run = 0;
    endfunction

    function void readout_recovery(input longint cycle);
      regs.recovery(ScopeReadout, MonReadout);
      feed_readout(0);
      if (lock_cycle >= 0) chain.readout.recover(relative(cycle));
      pending_cycle.delete();
      pending_word.delete();
      ro_rx.cut();
      readout_held_until = cycle + RecoveryCycles - 1;
    endfunction

    // the first lock of a hard reset, or the relock after a grid recovery; lock-relative
    // cycles kept so far move to the new lock
    function void lock_at(input longint cycle);
      if (lock_cycle >= 0) begin
        longint shift;
        shift = cycle - lock_cycle;
        foreach (uncertain_first[i]) uncertain_first[i] -= shift;
        foreach (uncertain_last[i]) if (uncertain_last[i] != 64'sh7FFF_FFFF_FFFF_FFFF) uncertain_last[i] -= shift;
        foreach (loose_first[i]) loose_first[i] -= shift;
        foreach (loose_last[i]) if (loose_last[i] != 64'sh7FFF_FFFF_FFFF_FFFF) loose_last[i] -= shift;
        foreach (cal_seen[i]) cal_seen[i] -= shift;
        foreach (pending_cycle[i]) pending_cycle[i] -= shift;
        chain.relock(shift);
        relocks++;
        if (!quiet)
          $display("relock in cycle %0d, %0d cycles after the last lock", cycle, shift);
      end
      lock_cycle = cycle;
      trig_rx.lock_cycle = cycle;
      slot_number = 0;
      locked = 1'b1;
      relock_from = -1;
      relock_fe_slot = fe_slot;
      frame_trip = -1;
      lock_run = 0;
    endfunction

    // FRAME, LOCK and READOUT as the ports show them, see frame_trip
    function void watch_ports(input longint cycle);
      longint first_word;
      if (locked && frame_trip < 0) begin
        first_word = lock_cycle + 3 + longint'(TriggerLatency);
        if (cycle >= first_word && vif.trig_first !== ((cycle - first_word) % 4 == 0))
          frame_trip = cycle;
        if (cycle >= first_word && (cycle - first_word) % 4 == 0 && vif.trig_first === 1'b1) begin
          longint slot;
          slot = (cycle - first_word) / 4;
          if (chain.history.exists(slot) && chain.history[slot].present &&
              !chain.history[slot].in_training &&
              (chain.history[slot].format.link_half ? vif.trig_data[15:14] :
                                                      vif.trig_data[31:30]) != TrigHeaderData)
            frame_trip = cycle + 2;
        end
      end
      // the model learns of an accept two cycles after its decision, so READOUT's condition
      // is judged two cycles late
      valid_seen.push_back(vif.ro_valid === 1'b1);
      if (valid_seen.size() > 3) void'(valid_seen.pop_front());
      if (lock_cycle >= 0 && valid_seen.size() == 3 && !valid_seen[0] &&
          chain.readout.in_use(relative(cycle - 2)) > 0)
        readout_run++;
      else
        readout_run = 0;
      if (readout_run == ReadoutBoundCycles && readout_trip < 0) readout_trip = cycle - 2;
      // the count is cleared from the trip until the recovery has ended, and the recovery
      // shows itself in the cycle in which its trip is judged here
      if (readout_run >= ReadoutBoundCycles || cycle - 2 <= readout_held_until) readout_run = 0;
    endfunction

    // a slot with a framing error and front-end words counts towards LOCK, any other clears
    function void watch_lock(input bz_slot_out out, input bz_slot_in in);
      bit words;
      words = 1'b0;
      foreach (in.valid[q]) words |= in.valid[q];
      if (!out.present && words) lock_run++;
      else lock_run = 0;
      if (lock_run == LockBoundSlots && lock_trip < 0) lock_trip = cycle_of(int'(out.slot), 3) + 2;
    endfunction

    // a received frame in the format the model gave its slot
    function void cover_frame(bz_trig_frame frame);
      bz_slot_out out;
      out = chain.history[frame.slot];
      coverage.trigger(frame.bits, frame.half, out.format_open ? 0 : format_width(out.format),
                       out.latent_count);
    endfunction

    function void compare_frames();
      bz_trig_frame frame;
      trig_frame_t  expected;
      trig_frame_t  mask;
      while (trig_rx.ready_frames.size() > 0) begin
        frame = trig_rx.ready_frames[0];
        if (!chain.throttle_known(longint'(frame.slot))) break;
        void'(trig_rx.ready_frames.pop_front());
        if (!chain.width_allowed(longint'(frame.slot), frame.half))
          error($sformatf("slot %0d trigger frame sent on the %s link, SHAPE selects the %s link",
                          frame.slot, frame.half ? "half" : "full",
                          frame.half ? "full" : "half"));
        if (chain.slot_format_open(longint'(frame.slot))) format_open_frames++;
        expected = chain.frame_in(longint'(frame.slot), frame.half);
        if (frame.crc_ok) cover_frame(frame);
        mask = '1;
        mask[7:0] = '0;
        if (in_window(uncertain_first, uncertain_last, longint'(frame.slot), TriggerLatency - 1))
          mask[9] = 1'b0;
        if (bz_trig_builder::header_in(expected, frame.half) == TrigHeaderData && in_window(
                loose_first, loose_last, frame.slot, TriggerLatency - 1
            ))
          mask &= ~bz_trig_builder::data_mask(frame.half);
        if (upset_mode && !frame.crc_ok) begin
          escape($sformatf("slot %0d trigger frame %h fails crc-8", frame.slot, frame.bits));
        end else if (((frame.bits ^ expected) & mask) != 0) begin
          if (!upset_mode)
            error($sformatf("slot %0d trigger frame %h expected %h", frame.slot, frame.bits,
                            expected));
          else if (frame.data && frame.suspect) flagged_frames++;
          else
            escape($sformatf("slot %0d trigger frame %h expected %h without suspect", frame.slot,
                             frame.bits, expected));
        end
        chain.hist_frame(longint'(frame.slot), frame.crc_ok && frame.data, frame.suspect);
        frames_checked++;
        if (frame.half) half_frames_checked++;
        else full_frames_checked++;
        if (frame.data) begin
          data_frames_checked++;
          if (frame.suspect) suspect_frames_seen++;
        end
      end
    endfunction

    // one cycle: drive inputs, sample outputs, step the model at phase 3
    function void tick();
      longint cycle;
      int phase;
      cycle = now();
      phase = 0;

      if (cycle > reset_until) begin
        observe_rounds(cycle);
        observe_recoveries(cycle);
      end

      if (cycle <= reset_until) begin
        if (vif.trig_valid !== 1'b0 || vif.ro_valid !== 1'b0 || vif.cal_pulse !== 1'b0 ||
            vif.sda_oe !== 1'b0)
          error("output not low during reset");
      end else begin
        if ($isunknown(vif.sda_oe)) error("sda_oe_o unknown");
        if ($isunknown(vif.cal_pulse)) error("cal_pulse_o unknown");
        if (vif.cal_pulse === 1'b1) begin
          if (!locked) error("cal_pulse_o while no slot exists");
          else cal_seen.push_back(relative(cycle));
        end
        if (vif.recovery[ScopeReadout] === 1'b1 && vif.ro_valid !== 1'b0)
          error("ro_valid_o high during a readout recovery");
      end

      // receivers
      ro_rx.drive(vif, cycle);
      if (cycle > reset_until) begin
        if (!(locked && fault_first >= 0 && cycle >= fault_first)) trig_rx.sample(vif, cycle);
        watch_ports(cycle);
        ro_rx.sample(vif, cycle);
        if (vif.ro_valid === 1'b1 && ro_rx.ready_now) begin
          transfers++;
          pending_cycle.push_back(relative(cycle));
          pending_word.push_back({vif.ro_first, vif.ro_last, vif.ro_data});
          if (vif.ro_last === 1'b1) records_checked++;
        end
        feed_readout(0);
      end

      // front end, then the block's lock: on the first frame after reset, or on the first
      // word 0 once a grid recovery has ended
      drive_front_end(cycle);
      if (!locked && lock_cycle < 0 && fe_origin >= 0) lock_at(cycle);
      else if (!locked && relock_from >= 0 && cycle >= relock_from && vif.fe_valid === 1'b1 &&
               vif.fe_first === 1'b1)
        lock_at(cycle);

      // inputs of the block's slot
      if (locked) begin
        phase = int'((cycle - lock_cycle) % 4);
        if (phase == 0) slot_in = new();
        slot_in.valid[phase] = vif.fe_valid;
        slot_in.first[phase] = vif.fe_first;
        slot_in.data[phase]  = vif.fe_data;
      end

      // timing source
      timing.drive(vif, cycle);
      if (vif.fc_valid) begin
        if (locked) begin
          slot_in.fc_bytes.push_back(vif.fc_data);
          slot_in.fc_phases.push_back(phase);
          coverage.fc_byte(vif.fc_data, phase, timing.intended.exists(cycle),
                        timing.intended.exists(cycle) ? timing.intended[cycle] : 4'd0);
        end else if (cycle >= inputs_from) begin
          chain.prelock_byte();
          coverage.fc_prelock();
        end
      end

      // model step after the slot's last cycle
      if (locked && phase == 3) begin
        bz_slot_out out;
        out = chain.step(slot_in);
        watch_lock(out, slot_in);
        if (out.command_valid && out.command == FcAccept)
          coverage.accept_acts(out.slot, chain.cfg.latency);
        coverage.fc_slot_end();
        slot_number++;
        feed_readout(1);
      end
      compare_frames();
      regs.tag_unsync = chain.tag_unsync;
    endfunction

    task automatic run();
      forever begin
        @(negedge vif.clk);
        tick();
      end
    endtask

    task automatic wait_cycles(input longint count);
      repeat (count) @(negedge vif.clk);
    endtask

    task automatic wait_until(input longint cycle);
      while (now() < cycle) @(negedge vif.clk);
    endtask

    // absolute cycle of a slot's phase
    function longint cycle_of(input int slot, input int phase);
      return lock_cycle + slot_cycle(longint'(slot), phase);
    endfunction

    // hard reset of the block and of every model, golden words kept
    // reset edges come just after a falling edge, so that every tick sees a settled state
    task automatic hard_reset(input int cycles);
      @(negedge vif.clk);
      #1ps;
      vif.rst_n   = 1'b0;
      reset_until = 64'sh7FFF_FFFF_FFFF_FFFF;
      lock_cycle  = -1;
      frames_from = -1;
      fe_origin   = -1;
      fe_move_cycle = -1;
      locked      = 1'b0;
      relock_from = -1;
      frame_trip  = -1;
      lock_trip   = -1;
      readout_trip = -1;
      readout_held_until = -1;
      fault_first = -1;
      lock_run    = 0;
      readout_run = 0;
      rounds_owed = '{default: 0};
      foreach (round_delay[store]) round_delay[store].delete();
      restoring_changed = -1;
      trig_rx.restart();
      ro_rx.restart();
      chain.reset();
      regs.reset();
      trig_rx.set_payload(PayloadLatents, EsumShiftReset);
      coverage.restart();
      cal_seen.delete();
      pending_cycle.delete();
      pending_word.delete();
      uncertain_first.delete();
      uncertain_last.delete();
      loose_first.delete();
      loose_last.delete();
      trig_rx.ready_frames.delete();
      timing.schedule.delete();
      repeat (cycles) @(negedge vif.clk);
      #1ps;
      vif.rst_n   = 1'b1;
      reset_until = now() + 1;
      inputs_from = now() + 2;
    endtask

    // frames from the given cycle on, which becomes the lock cycle
    function void start_frames(input longint cycle);
      frames_from = cycle;
    endfunction

    // register access through i2c, mirrored in the register model

    function void sync_cfg();
      bit run_state;
      run_state = chain.cfg.run;
      chain.cfg = regs.cfg;
      chain.cfg.run = run_state;
      trig_rx.set_payload(regs.cfg.trig_payload, regs.cfg.esum_shift);
    endfunction

    // A transfer that reaches SHAPE's high byte or TRIG_PAYLOAD may change the trigger
    // format in any cycle of the transfer. The chain model takes the format the write is
    // predicted to give as open from the start of the transfer, so frames are compared
    // while it runs, and the window is closed with the format written when the transfer
    // ends.
    task automatic reg_write(input logic [7:0] pointer, input logic [7:0] data[$]);
      bit ok;
      bit [7:0] model_data[$];
      bit shape_write;
      bit opened;
      int hist_index;
      hist_host_e hist_kind;
      bz_hist_setup_t hist_value;
      bz_trig_format_t predicted;
      bz_trig_format_t previous;
      longint first;
      first = (lock_cycle >= 0) ? relative(now()) - 2 : -1;
      previous = cfg_format(regs.cfg);
      shape_write = reaches_shape(pointer, data, predicted);
      opened = shape_write && first >= 0 && predicted != previous;
      if (opened) chain.note_format(first, chain.FormatOpen, predicted);
      hist_index = hist_command_byte(pointer, data, hist_kind, hist_value);
      if (hist_index >= 0) chain.hist.hold((lock_cycle >= 0) ? relative(now()) - 2 : 0);
      i2c.write_bytes(pointer, data, ok);
      if (hist_index >= 0) note_hist_command(hist_index, hist_kind, hist_value);
      if (!ok) error($sformatf("i2c write at %h not acknowledged", pointer));
      foreach (data[i]) model_data.push_back(data[i]);
      regs.i2c_write(pointer, model_data);
      sync_cfg();
      if (shape_write && predicted != cfg_format(regs.cfg))
        error($sformatf("SHAPE or TRIG_PAYLOAD write predicted format %h, register model has %h",
                        predicted, cfg_format(regs.cfg)));
      if (opened) chain.close_format(relative(now()) + 2, cfg_format(regs.cfg));
      else if (shape_write && first >= 0 && cfg_format(regs.cfg) != previous)
        chain.note_format(first, relative(now()) + 2, cfg_format(regs.cfg));
      else if (shape_write && first < 0) chain.note_format(-1, -1, cfg_format(regs.cfg));
    endtask

    // A write from pointer covers SHAPE's high byte or TRIG_PAYLOAD; predicted is the
    // format they will then give, by the model's own refusal rule.
    function bit reaches_shape(input logic [7:0] pointer, input logic [7:0] data[$],
                               output bz_trig_format_t predicted);
      bz_trig_format_t written;
      logic [7:0] address;
      logic [7:0] low;
      logic [15:0] value;
      bit found;
      address = pointer;
      low = regs.staged_low.exists(RegShape) ? regs.staged_low[RegShape] : 8'h00;
      predicted = cfg_format(regs.cfg);
      found = 0;
      foreach (data[i]) begin
        if (address == RegShape) low = data[i];
        if (address == RegShape + 1) begin
          found = 1;
          value = {data[i], low};
          if (!regs.cfg.run && model_shape_accepted(value)) begin
            written = shape_format(bz_shape_t'(value[ShapeWidth-1:0]));
            predicted.link_half = written.link_half;
            predicted.latent_bits = written.latent_bits;
          end
        end
        if (address == RegTrigPayload) begin
          found = 1;
          if (!regs.cfg.run && data[i][TrigPayloadWidth-1:0] != 2'd3)
            predicted.payload = data[i][TrigPayloadWidth-1:0];
        end
        address = regs.next_pointer(address);
      end
      return found;
    endfunction

    // The data byte of a write that gives the histogram a command, -1 for none: a HIST_SETUP
    // byte taken in the configuration state or a HIST_CTRL byte with SWAP set. A transfer
    // may carry one of them only.
    function int hist_command_byte(input logic [7:0] pointer, input logic [7:0] data[$],
                                   output hist_host_e kind, output bz_hist_setup_t value);
      logic [7:0] address;
      int index;
      address = pointer;
      index = -1;
      kind = HistHostSwap;
      value = '0;
      foreach (data[i]) begin
        if ((address == RegHistSetup && !regs.cfg.run) ||
            (address == RegHistCtrl && data[i][HistCtrlSwapBit])) begin
          if (index >= 0) error("HIST_SETUP and HIST_CTRL written in one transfer");
          index = i;
          kind = (address == RegHistSetup) ? HistHostSetup : HistHostSwap;
          value = data[i][HistSetupWidth-1:0];
        end
        address = regs.next_pointer(address);
      end
      return index;
    endfunction

    // The command was taken somewhere between the last bit of its byte and the end of the
    // transfer, with a margin for the synchronizers and the register file; before lock it
    // waits for slot 0.
    function void note_hist_command(input int index, input hist_host_e kind,
                                    input bz_hist_setup_t value);
      longint first;
      longint last;
      first = i2c.last_bit_cycles[2+index] - 2;
      last = i2c.end_cycle + 32;
      if (lock_cycle < 0) begin
        if (frames_from >= 0 && last >= frames_from)
          error("histogram command written across the lock cycle");
        chain.hist.host_command(kind, value, -1, -1);
      end else begin
        chain.hist.host_command(kind, value, relative(first), relative(last));
      end
    endfunction

    task automatic reg_read(input logic [7:0] pointer, input int count, output logic [7:0] data[$]);
      bit ok;
      i2c.read_bytes(pointer, count, data, ok);
      if (!ok) error($sformatf("i2c read at %h not acknowledged", pointer));
    endtask

    // read and compare with the register model, bits in mask only
    task automatic reg_check(input logic [7:0] pointer, input int count,
                             input logic [7:0] mask = 8'hFF);
      logic [7:0] data[$];
      bit [7:0] expected[$];
      bit [7:0] none[$];
      longint started;
      started = now();
      reg_read(pointer, count, data);
      regs.tag_unsync = chain.tag_unsync;
      regs.i2c_write(pointer, none);
      regs.i2c_read(count, expected);
      foreach (data[i]) begin
        bit [7:0] byte_mask;
        byte_mask = mask;
        // RESTORING changed while the byte was on the bus, so either value was read
        if (8'(pointer + i) == RegWatchdog && restoring_changed >= started - 2) byte_mask[6] = 1'b0;
        if (((data[i] ^ expected[i]) & byte_mask) != 0)
          error($sformatf("register %h byte %0d is %h expected %h", pointer, i, data[i], expected[i]
                ));
      end
    endtask

    task automatic read_status(output logic [7:0] status);
      logic [7:0] data[$];
      reg_read(RegStatus, 1, data);
      status = data[0];
    endtask

    // one or two bytes from a register, low byte first
    task automatic read_register(input logic [7:0] pointer, input int count, output int value);
      logic [7:0] data[$];
      reg_read(pointer, count, data);
      value = (count > 1) ? int'({data[1], data[0]}) : int'(data[0]);
    endtask

    // the sticky flags from STICKY0 to STICKY2 in one transfer and STICKY3 in another
    task automatic read_sticky(output logic [NumSticky-1:0] flags);
      logic [7:0] data[$];
      logic [7:0] high[$];
      reg_read(RegSticky0, 4, data);
      reg_read(RegSticky3, 1, high);
      flags = {high[0][NumSticky-25:0], data[3], data[1], data[0]};
    endtask

    // every sticky flag against the models, with flags of events the models do not see
    task automatic check_sticky(input logic [NumSticky-1:0] added = '0,
                                input logic [NumSticky-1:0] ignore = '0);
      logic [NumSticky-1:0] flags;
      logic [NumSticky-1:0] expected;
      read_sticky(flags);
      expected = regs.flag_value() | added;
      if (((flags ^ expected) & ~ignore) != 0)
        error($sformatf("sticky flags %b expected %b (ignored %b)", flags, expected, ignore));
      else if (!quiet) $display("sticky flags %b as expected", flags);
    endtask

    // A setting written under traffic takes effect in the block at its byte but in the
    // model at the end of the transfer, so the frames in flight meanwhile are left open.
    // The same holds for a load, whose word reaches the working copy after the transfer.
    function int open_loose();
      if (lock_cycle < 0) return -1;
      loose_first.push_back(relative(now()));
      loose_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
      return loose_last.size() - 1;
    endfunction

    function void close_loose(input int window);
      if (window >= 0) loose_last[window] = relative(now());
    endfunction

    task automatic write_setting(input logic [7:0] pointer, input logic [7:0] data[$]);
      int window;
      window = open_loose();
      reg_write(pointer, data);
      close_loose(window);
    endtask

    task automatic load_setting_words(input int first, input logic [15:0] words[$]);
      int window;
      window = open_loose();
      param_load(first, words);
      close_loose(window);
    endtask

    // ANOMALY_MODE, bits 1:0 for anomaly bit 0 and bits 3:2 for anomaly bit 1
    task automatic write_anomaly_mode(input logic [3:0] mode);
      logic [7:0] data[$];
      data = {8'(mode)};
      write_setting(RegAnomalyMode, data);
    endtask

    // SHAPE in one transfer, low byte first
    task automatic write_shape(input logic [15:0] shape);
      write_setting(RegShape, bz_model_params::shape_bytes(bz_shape_t'(shape[ShapeWidth-1:0])));
    endtask

    task automatic write_dec_shifts(input logic [4:0] dense_shift, input logic [4:0] conv_shift);
      logic [7:0] data[$];
      data = {8'(dense_shift), 8'(conv_shift)};
      write_setting(RegDecDenseShift, data);
    endtask

    // decoder words by their index in the decoder's store
    task automatic dec_param_load(input int first, input logic [15:0] words[$]);
      load_setting_words(DecParamSpaceBase + first, words);
    endtask

    task automatic dec_param_check(input int first, input int count);
      param_check(DecParamSpaceBase + first, count);
    endtask

    // settings that suit the drawn parameters; +SHAPE=<hex> also writes SHAPE, so that a
    // test can be run in another trigger format
    task automatic write_settings(input int latency);
      bz_cfg_t cfg;
      logic [7:0] data[$];
      logic [15:0] shape;
      cfg = bz_model_params::draw_cfg();
      data = {
        8'(latency), 8'(cfg.act_shift), 8'(cfg.conv_shift), 8'(cfg.dense_shift), 8'(cfg.esum_shift)
      };
      reg_write(RegLatency, data);
      if ($value$plusargs("SHAPE=%h", shape)) begin
        if (!model_shape_accepted(shape)) $fatal(1, "+SHAPE=%h is refused", shape);
        write_shape(shape);
      end
    endtask

    // run request; slots in flight between the request and the status showing run take
    // either suspect value, and their records either raw-suspect value, because the entry
    // cycle depends on i2c timing
    task automatic enter_run();
      longint requested;
      logic [7:0] status;
      logic [7:0] data[$];
      int polls;
      requested = now();
      if (lock_cycle >= 0) begin
        uncertain_first.push_back(relative(requested));
        uncertain_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
        chain.note_open(relative(requested), 64'sh7FFF_FFFF_FFFF_FFFF);
      end
      data = {8'h01};
      reg_write(RegCtrl, data);
      polls = 0;
      do begin
        read_status(status);
        polls++;
      end while (status[1] !== 1'b1 && polls < 20);
      if (status[1] !== 1'b1) error("run state not entered");
      regs.enter_run();
      if (lock_cycle >= 0) begin
        chain.note_run(relative(now()), 1'b1);
        uncertain_last[$] = relative(now());
        chain.open_last[$] = relative(now());
      end else begin
        chain.note_run(-1, 1'b1);
      end
    endtask

    task automatic leave_run();
      longint requested;
      logic [7:0] data[$];
      requested = now();
      if (lock_cycle >= 0) begin
        chain.note_run(relative(requested), 1'b0);
        uncertain_first.push_back(relative(requested));
        uncertain_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
        chain.note_open(relative(requested), 64'sh7FFF_FFFF_FFFF_FFFF);
      end
      data = {8'h00};
      reg_write(RegCtrl, data);
      if (lock_cycle >= 0) begin
        uncertain_last[$] = relative(now());
        chain.open_last[$] = relative(now());
      end else begin
        chain.note_run(-1, 1'b0);
      end
    endtask

    // parameter load mirrored in the register model
    task automatic param_load(input int first, input logic [15:0] words[$]);
      logic [7:0] data[$];
      data = {8'(first), 8'(first >> 8)};
      foreach (words[i]) begin
        data.push_back(words[i][7:0]);
        data.push_back(words[i][15:8]);
      end
      reg_write(RegParamAddr, data);
    endtask

    // parameter readback compared with the register model
    task automatic param_check(input int first, input int count);
      logic [15:0] words[$];
      bit [7:0] address_bytes[$];
      bit [7:0] expected[$];
      bit ok;
      i2c.read_words(first, count, words, ok);
      if (!ok) error($sformatf("parameter readback at %0d not acknowledged", first));
      address_bytes = {8'(first), 8'(first >> 8)};
      regs.i2c_write(RegParamAddr, address_bytes);
      regs.i2c_read(2 * count, expected);
      foreach (words[i]) begin
        if (words[i] !== {expected[2*i+1], expected[2*i]})
          error($sformatf(
                "parameter %0d reads %h expected %h",
                first + i,
                words[i],
                {
                  expected[2*i+1], expected[2*i]
                }
                ));
      end
    endtask

    // Counters 0 to 21 in one transfer and, when asked, the histogram's and the watchdog's
    // in one more each. The later transfers are left out otherwise, so that tests with a
    // tight cycle budget keep it, and those values then read -1.
    task automatic read_counters(output int values[NumCounters], input bit hist = 1'b0,
                                 input bit watchdog = 1'b0);
      logic [7:0] data[$];
      reg_read(RegCounterBase, 2 * FirstHistCounter, data);
      for (int i = 0; i < FirstHistCounter; i++) values[i] = {data[2*i+1], data[2*i]};
      for (int i = FirstHistCounter; i < NumCounters; i++) values[i] = -1;
      if (hist) begin
        reg_read(RegHistCounterBase, 2 * (FirstWdCounter - FirstHistCounter), data);
        for (int i = FirstHistCounter; i < FirstWdCounter; i++)
          values[i] = {data[2*(i-FirstHistCounter)+1], data[2*(i-FirstHistCounter)]};
      end
      if (watchdog) begin
        reg_read(RegWdCounterBase, 2 * (NumCounters - FirstWdCounter), data);
        for (int i = FirstWdCounter; i < NumCounters; i++)
          values[i] = {data[2*(i-FirstWdCounter)+1], data[2*(i-FirstWdCounter)]};
      end
    endtask

    // compare the counters named in the list with the models
    task automatic check_counters(input int indices[$],
                                  input int extra[NumCounters] = '{default: 0});
      int values[NumCounters];
      int expected;
      bit hist;
      bit watchdog;
      hist = 1'b0;
      watchdog = 1'b0;
      foreach (indices[i]) begin
        hist |= indices[i] >= FirstHistCounter && indices[i] < FirstWdCounter;
        watchdog |= indices[i] >= FirstWdCounter;
      end
      read_counters(values, hist, watchdog);
      foreach (indices[i]) begin
        expected = chain.counter(indices[i]) + regs.counts[indices[i]] + extra[indices[i]];
        if (expected > 65535) expected = 65535;
        if (values[indices[i]] != expected)
          error($sformatf(
                "counter %0d is %0d expected %0d", indices[i], values[indices[i]], expected));
        else if (!quiet) $display("counter %0d = %0d as expected", indices[i], expected);
      end
    endtask

    // histogram through i2c, compared with the histogram model

    // HIST_SETUP in the configuration state, and the host's swap command
    task automatic hist_write_setup(input logic [7:0] value);
      logic [7:0] data[$];
      data = {value};
      reg_write(RegHistSetup, data);
    endtask

    task automatic hist_swap();
      logic [7:0] data[$];
      data = {8'h01};
      reg_write(RegHistCtrl, data);
    endtask

    // Lock-relative cycles in which the target may have taken data byte index of the last
    // read: from the start of the byte before it to the end of the byte's first bit.
    function void read_window(input int index, output longint first, output longint last);
      if (lock_cycle < 0) begin
        first = -(longint'(1) << 40);
        last  = first;
        return;
      end
      first = relative(i2c.byte_cycles[2+index]) - 4;
      last  = relative(i2c.byte_cycles[3+index]) + longint'(i2c.bit_cycles()) + 4;
    endfunction

    function void hist_compare(input string name, input longint seen, input longint expected);
      hist_values_compared++;
      if (seen != expected) begin
        hist_values_wrong++;
        error($sformatf("histogram %s reads %0h, the model holds %0h", name, seen, expected));
      end
    endfunction

    // HIST_SEQ of a kept read against the swaps the model made while it was latched
    function void hist_check_seq(input logic [7:0] seq, input longint first, input longint last);
      hist_values_compared++;
      if (!chain.hist.seq_possible(seq, first, last)) begin
        hist_values_wrong++;
        error($sformatf("HIST_SEQ reads %0d, the model made %0d swaps before cycle %0d and %0d before %0d",
                        seq, chain.hist.state.swaps_before(first), first,
                        chain.hist.state.swaps_before(last + 1), last + 1));
      end
    endfunction

    // Latched values and the other bytes read from HIST_LAST_SETUP up to HIST_SEQ: STICKY3,
    // the watchdog's counters, WATCHDOG and unmapped bytes. WATCHDOG bit 6 is left out when
    // RESTORING changed while the byte was read.
    function bit hist_check_latched(input logic [7:0] tail[$], input bz_hist_period period);
      int wrong;
      wrong = hist_values_wrong;
      hist_compare("HIST_LAST_SETUP", tail[0], 8'(period.last_setup));
      hist_compare("HIST_LAST_CROSSING", {tail[3], tail[2]}, 16'(period.last_crossing));
      hist_compare("HIST_LAST_PERIOD", {tail[5], tail[4]}, 16'(period.last_period));
      hist_compare("STICKY3", tail[1], 8'(regs.register_value(RegSticky3)));
      for (int i = 6; i < tail.size() - 1; i++) begin
        bit [7:0] address;
        bit [7:0] expected;
        bit [7:0] seen;
        address = RegHistLastSetup + 8'(i);
        expected = 0;
        seen = tail[i];
        if (address >= RegWdCounterBase && address < RegWatchdog) begin
          expected = 8'(regs.register_value(address & 8'hFE) >> (8 * address[0]));
        end else if (address == RegWatchdog) begin
          expected = 8'(regs.register_value(address));
          if (i2c.byte_cycles.size() <= 2 + i || restoring_changed >= i2c.byte_cycles[2+i] - 4) begin
            expected[6] = 1'b0;
            seen[6] = 1'b0;
          end
        end
        hist_compare($sformatf("address %h", address), seen, expected);
      end
      return hist_values_wrong == wrong;
    endfunction

    // The latched values and HIST_SEQ from 0x64 up to HIST_SEQ, which the histogram read
    // ends with. Resolves a pending command and returns the frozen period, null when the
    // two HIST_SEQ differ.
    task automatic hist_read_tail(input logic [7:0] seq, input longint seq_first,
                                  input longint seq_last, output bz_hist_period period);
      logic [7:0] tail[$];
      longint first;
      longint last;
      period = null;
      reg_read(RegHistLastSetup, int'(RegHistSeq - RegHistLastSetup) + 1, tail);
      read_window(tail.size() - 1, first, last);
      if (tail[$] != seq) begin
        hist_reads_discarded++;
        if (!quiet) $display("histogram read discarded: HIST_SEQ %0d then %0d", seq, tail[$]);
        return;
      end
      hist_reads_kept++;
      if (!chain.hist.resolve(seq, tail[0][HistSetupWidth-1:0], 12'({tail[3], tail[2]}),
                              {tail[5], tail[4]})) begin
        hist_values_wrong++;
        return;
      end
      hist_check_seq(seq, seq_first, seq_last);
      hist_check_seq(seq, first, last);
      period = chain.hist.frozen_for(seq);
      if (period == null) begin
        error($sformatf("HIST_SEQ %0d names no period the model keeps", seq));
        return;
      end
      if (hist_check_latched(tail, period)) coverage.hist_latched(period);
    endtask

    // HIST_SEQ, the latched values and HIST_SEQ again: the check after a swap
    task automatic hist_read_latched(output bit kept);
      logic [7:0] data[$];
      longint first;
      longint last;
      bz_hist_period period;
      reg_read(RegHistSeq, 1, data);
      read_window(0, first, last);
      hist_read_tail(data[0], first, last, period);
      kept = period != null;
    endtask

    // The whole frozen bank as a host reads it: HIST_SEQ and the 33 words in one transfer,
    // then the latched values and HIST_SEQ again. Values are compared only when both
    // HIST_SEQ agree.
    task automatic hist_read(output bit kept);
      logic [7:0] data[$];
      longint first;
      longint last;
      bz_hist_period period;
      int wrong;
      reg_read(RegHistSeq, 1 + 4 * HistWords, data);
      read_window(0, first, last);
      hist_read_tail(data[0], first, last, period);
      kept = period != null;
      if (!kept) return;
      wrong = hist_values_wrong;
      for (int w = 0; w < HistWords; w++) begin
        logic [31:0] value;
        value = {data[4*w+4], data[4*w+3], data[4*w+2], data[4*w+1]};
        hist_check_word(period, w, value);
      end
      if (hist_values_wrong == wrong) coverage.hist_period(period);
    endtask

    function void hist_check_word(input bz_hist_period period, input int word,
                                  input logic [31:0] value);
      string name;
      name = (word == HistExcluded) ? "HIST_EXCLUDED" : $sformatf("HIST_BIN%0d", word);
      if (!period.word_known(word)) begin
        hist_values_compared++;
        hist_values_wrong++;
        error($sformatf("%s of period %0d is not exact in the model", name, period.number));
        return;
      end
      hist_compare(name, value, period.word_value(word));
      if (value == period.word_value(word))
        coverage.hist_word(word, value, $countones(period.flips[word]), period.marks[word]);
    endfunction

    task automatic hist_read_kept(input int tries);
      bit kept;
      for (int i = 0; i < tries; i++) begin
        hist_read(kept);
        if (kept) return;
      end
      error($sformatf("no histogram read kept in %0d tries", tries));
    endtask

    // one word, latched on its first byte, against the period frozen then
    task automatic hist_read_word(input int word, output logic [31:0] value);
      logic [7:0] data[$];
      longint first;
      longint last;
      int low;
      int high;
      reg_read(RegHistBin + 8'(4 * word), 4, data);
      value = {data[3], data[2], data[1], data[0]};
      read_window(0, first, last);
      chain.hist.settle();
      if (chain.hist.pending) begin
        error("histogram word read while a command is unresolved");
        return;
      end
      low  = chain.hist.state.swaps_before(first);
      high = chain.hist.state.swaps_before(last + 1);
      if (low != high || !chain.hist.state.periods.exists(low - 1)) begin
        error($sformatf("histogram word %0d read while swap %0d may have taken place", word, high));
        return;
      end
      hist_check_word(chain.hist.state.periods[low-1], word, value);
    endtask

    // WATCHDOG bits 4:0, a setting taken in the configuration state only
    task automatic write_watchdog(input logic [NumMonitors-1:0] enables);
      logic [7:0] data[$];
      data = {8'(enables)};
      reg_write(RegWatchdog, data);
    endtask

    // a test that has seen the store stop restoring, checked against the rounds owed
    function void note_restored(input int store);
      if (rounds_owed[store] != 0)
        error($sformatf("store %0d stops restoring while it owes %0d rounds", store,
                        rounds_owed[store]));
    endfunction

    // wait until the scope has seen the given number of recoveries, at most limit cycles
    task automatic wait_recoveries(input scope_e scope, input int unsigned count,
                                   input longint limit);
      longint deadline;
      deadline = now() + limit;
      while (recoveries[scope] < count && now() < deadline) @(negedge vif.clk);
      if (recoveries[scope] < count)
        error($sformatf("scope %0d: %0d recoveries after %0d cycles, %0d awaited", scope,
                        recoveries[scope], limit, count));
    endtask

    // link reset acting two slots after the current one
    task automatic link_reset(output int slot);
      slot = slot_number + 2;
      command(slot, FcLinkReset);
    endtask

    // A format change as a host makes it: the configuration state, SHAPE, then a link reset,
    // from whose first training frame on the new format holds. The run state is left to the
    // caller.
    task automatic change_format(input logic [15:0] shape, output int reset_slot);
      if (chain.cfg.run) leave_run();
      write_shape(shape);
      reset_slot = -1;
      if (lock_cycle >= 0) link_reset(reset_slot);
    endtask

    // command acting at a slot
    function void command(input int slot, input logic [3:0] code, input int phase = 0,
                          input int flip_a = -1, input int flip_b = -1);
      timing.command(lock_cycle, slot, code, phase, flip_a, flip_b);
    endfunction

    // cal pulses seen against the model
    function void check_cal_pulses();
      if (cal_seen.size() != chain.cal_pulse_cycles.size()) begin
        error($sformatf(
              "%0d calibration pulses seen, %0d expected",
              cal_seen.size(),
              chain.cal_pulse_cycles.size()
              ));
        return;
      end
      foreach (cal_seen[i]) begin
        if (cal_seen[i] != chain.cal_pulse_cycles[i])
          error($sformatf(
                "calibration pulse at %0d expected at %0d", cal_seen[i], chain.cal_pulse_cycles[i]
                ));
      end
    endfunction

    // wait until every expected record has left, with a bound
    task automatic drain(input int limit);
      int waited;
      waited = 0;
      while (chain.readout.pending_records() > 0 && waited < limit) begin
        @(negedge vif.clk);
        waited++;
      end
      if (chain.readout.pending_records() > 0)
        error($sformatf("%0d records still expected", chain.readout.pending_records()));
    endtask

    function bit finish(input string name, input int min_frames, input int min_records);
      if (frames_checked < min_frames)
        error($sformatf("only %0d trigger frames compared, %0d needed", frames_checked, min_frames
              ));
      if (records_checked < min_records)
        error($sformatf("only %0d records compared, %0d needed", records_checked, min_records));
      $display("%s: %0d trigger frames (%0d data) and %0d records compared, %0d errors", name,
               frames_checked, data_frames_checked, records_checked, total_errors());
      $display(
          "%s: trigger link %0d full and %0d half frames, training %0d full and %0d half, %0d of open format, %0d mixed, %0d undecodable",
          name, trig_rx.full_frames, trig_rx.half_frames, trig_rx.training_frames(0),
          trig_rx.training_frames(1), format_open_frames, trig_rx.mixed_frames,
          trig_rx.undecodable_frames);
      return total_errors() == 0;
    endfunction
  endclass

endpackage
