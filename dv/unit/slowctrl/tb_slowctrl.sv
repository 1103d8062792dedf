`timescale 1ns / 1ps

module tb_slowctrl;
  import bz_pkg::*;

  localparam realtime ClkPeriod = 15.625;
  localparam int unsigned WatchdogCycles = 40_000_000;
  localparam logic [2:0] Strap = 3'b101;
  localparam logic [6:0] TargetAddr = {I2cAddrBase, Strap};
  localparam int unsigned ParamLast = ParamWords - 1;
  localparam int unsigned DecBase = 4096;
  localparam int unsigned DecLast = DecBase + DecParamWords - 1;
  // longer than the store's round, so that a pending request can be read during the sweep
  localparam int unsigned SweepCycles = 20000;
  localparam int unsigned CounterMax = (1 << CounterWidth) - 1;
  localparam bz_cfg_t CfgReset = '{
      run: 1'b0,
      latency: 8'd64,
      act_shift: 5'd8,
      conv_shift: 5'd8,
      dense_shift: 5'd10,
      esum_shift: 4'd12,
      align_len: 8'd4,
      prbs_len: 16'd16,
      period_len: 12'hFFF,
      anomaly_mode: '0,
      dec_dense_shift: 5'd6,
      dec_conv_shift: 5'd8,
      shape: 15'h07FF,
      dead_mask: '0,
      hist_setup: 7'h40,
      watchdog: 5'h1F,
      trig_payload: 2'd0
  };
  localparam int unsigned Rates[3] = '{100, 400, 1000};
  localparam logic [6:0] OtherAddrs[5] = '{7'h48, 7'h4C, 7'h4F, 7'h50, 7'h2D};
  localparam int unsigned HistCounters = FirstWdCounter - FirstHistCounter;
  localparam int unsigned WdCounters = NumCounters - FirstWdCounter;

  // clock, reset and watchdog
  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always #(ClkPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no result after %0d cycles", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // i2c bus, with a transport delay on each line into the target
  logic scl_drive = 1'b1;
  logic sda_drive = 1'b1;
  logic scl_glitch = 1'b0;
  logic sda_glitch = 1'b0;
  logic sda_oe;
  logic scl_line;
  logic sda_line;
  logic scl_target = 1'b1;
  logic sda_target = 1'b1;
  realtime scl_delay = 0.0;
  realtime sda_delay = 0.0;

  assign scl_line = scl_drive ^ scl_glitch;
  assign sda_line = (sda_drive && !sda_oe) ^ sda_glitch;

  initial
    forever begin
      @(scl_line);
      fork
        begin
          automatic logic value = scl_line;
          #(scl_delay) scl_target = value;
        end
      join_none
    end

  initial
    forever begin
      @(sda_line);
      fork
        begin
          automatic logic value = sda_line;
          #(sda_delay) sda_target = value;
        end
      join_none
    end

  // units under test
  bz_reg_req_t reg_req;
  bz_reg_rsp_t reg_rsp;
  bz_cfg_t cfg;
  bz_ws_req_t ws_req;
  bz_ws_rsp_t ws_rsp;
  bz_ws_status_t ws_status;
  bz_ws_req_t dec_ws_req;
  bz_ws_rsp_t dec_ws_rsp;
  bz_ws_status_t dec_ws_status;
  logic locked = 1'b0;
  logic throttle = 1'b0;
  logic training = 1'b0;
  logic [CrossingWidth-1:0] snap_crossing = '0;
  logic [PeriodWidth-1:0] snap_period = '0;
  logic [NumCounters-1:0][CounterWidth-1:0] counters;
  logic [NumSticky-1:0] sticky;
  logic [NumSticky-1:0] sticky_clear;
  logic clear_counters;
  bz_hist_req_t hist_req;
  bz_hist_rsp_t hist_rsp;
  bz_events_t i2c_events;
  bz_events_t regfile_events;
  bz_events_t seu_events;
  bz_events_t tb_events = '0;
  bz_events_t events;
  bz_wd_status_t wd_status = '0;
  logic [2:0] i2c_rst_n = '1;

  assign events = i2c_events | regfile_events | seu_events | tb_events;

  // the target also has its own reset, as an I2C recovery drives it
  bz_i2c_target u_i2c (
      .clk_i(clk),
      .rst_ni(rst_n & i2c_rst_n),
      .scl_i(scl_target),
      .sda_i(sda_target),
      .i2c_addr_i(Strap),
      .sda_oe_o(sda_oe),
      .reg_req_o(reg_req),
      .reg_rsp_i(reg_rsp),
      .events_o(i2c_events)
  );

  bz_regfile u_regfile (
      .clk_i(clk),
      .rst_ni(rst_n),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .cfg_o(cfg),
      .ws_req_o(ws_req),
      .ws_rsp_i(ws_rsp),
      .ws_status_i(ws_status),
      .dec_ws_req_o(dec_ws_req),
      .dec_ws_rsp_i(dec_ws_rsp),
      .dec_ws_status_i(dec_ws_status),
      .wd_status_i(wd_status),
      .locked_i(locked),
      .throttle_i(throttle),
      .training_i(training),
      .snap_crossing_i(snap_crossing),
      .snap_period_i(snap_period),
      .counters_i(counters),
      .sticky_i(sticky),
      .clear_counters_o(clear_counters),
      .sticky_clear_o(sticky_clear),
      .hist_req_o(hist_req),
      .hist_rsp_i(hist_rsp),
      .events_o(regfile_events)
  );

  bz_seu_mgr u_seu (
      .clk_i(clk),
      .rst_ni(rst_n),
      .events_i(events),
      .clear_counters_i(clear_counters),
      .sticky_clear_i(sticky_clear),
      .counters_o(counters),
      .sticky_o(sticky),
      .events_o(seu_events)
  );

  // Histogram stand-in. It answers the word named by the bus request in the same cycle, as
  // the frozen bank does.
  logic [HistCountWidth-1:0] hist_count[HistWords];
  bit hist_uncorrectable[HistWords];
  logic [HistSeqWidth-1:0] hist_seq = '0;
  logic [HistSetupWidth-1:0] hist_last_setup = '0;
  logic [CrossingWidth-1:0] hist_last_crossing = '0;
  logic [PeriodWidth-1:0] hist_last_period = '0;

  always_comb begin
    hist_rsp = '0;
    hist_rsp.seq = hist_seq;
    hist_rsp.last_setup = bz_hist_setup_t'(hist_last_setup);
    hist_rsp.last_crossing = hist_last_crossing;
    hist_rsp.last_period = hist_last_period;
    if (int'(hist_req.word) < HistWords) begin
      hist_rsp.count = hist_count[hist_req.word];
      hist_rsp.uncorrectable = hist_uncorrectable[hist_req.word];
    end
  end

  function automatic logic [31:0] hist_word_value(input int unsigned word);
    return {hist_uncorrectable[word], 7'b0, hist_count[word]};
  endfunction

  // Weight store stand-ins. Each answers its readbacks in order after a delay of its own, so
  // that a slow store can answer an old readback after the other store has answered a newer one.
  typedef struct {
    bit decoder;
    int unsigned addr;
    logic [ParamDataWidth-1:0] data;
  } load_t;

  typedef struct {
    longint unsigned due;
    int unsigned addr;
  } readback_t;

  logic [ParamDataWidth-1:0] golden[GoldenWords];
  bit golden_bad[GoldenWords];
  logic [ParamDataWidth-1:0] dec_golden[GoldenWords];
  bit dec_golden_bad[GoldenWords];
  load_t loads_seen[$];
  readback_t readbacks[$];
  readback_t dec_readbacks[$];
  longint unsigned busy_until = 0;
  longint unsigned dec_busy_until = 0;
  longint unsigned last_due = 0;
  longint unsigned dec_last_due = 0;
  int unsigned readback_min = 0;
  int unsigned readback_delay = 58;
  int unsigned dec_readback_min = 0;
  int unsigned dec_readback_delay = 40;
  bit store_hold_busy = 1'b0;
  bit dec_store_hold_busy = 1'b0;
  bit store_bad_valid = 1'b0;
  logic [ParamAddrWidth-1:0] store_bad_addr = '0;
  bit dec_store_bad_valid = 1'b0;
  logic [ParamAddrWidth-1:0] dec_store_bad_addr = '0;
  int unsigned readback_requests = 0;
  int unsigned dec_readback_requests = 0;
  bit dec_swept = 1'b0;
  bit sweep_held = 1'b0;
  longint unsigned dec_enabled_at = 0;
  // each stand-in takes a request only while its ready is set, or on a random half of the
  // cycles with random_ready
  bit store_ready = 1'b1;
  bit dec_store_ready = 1'b1;
  bit random_ready = 1'b0;
  bit ready_coin = 1'b1;
  bit dec_ready_coin = 1'b1;
  int unsigned loads_taken = 0;
  longint unsigned load_copied_at = 0;
  // loads the model has taken and their stores not yet copied, encoder's then decoder's
  bit [1:0] load_on_port = '0;
  bit high_taken_in_run = 1'b0;

  always @(posedge clk) begin
    ready_coin <= !random_ready || ($urandom_range(0, 1) == 1);
    dec_ready_coin <= !random_ready || ($urandom_range(0, 1) == 1);
  end

  always_comb begin
    ws_status = '0;
    ws_status.ready = store_ready && ready_coin;
    ws_status.idle = !store_hold_busy && (cycle >= busy_until);
    ws_status.bad_valid = store_bad_valid;
    ws_status.bad_addr = store_bad_addr;
    dec_ws_status = '0;
    dec_ws_status.ready = dec_store_ready && dec_ready_coin;
    dec_ws_status.idle = !dec_store_hold_busy && (cycle >= dec_busy_until);
    dec_ws_status.swept = dec_swept && !sweep_held;
    dec_ws_status.bad_valid = dec_store_bad_valid;
    dec_ws_status.bad_addr = dec_store_bad_addr;
  end

  // the decoder's store sweeps its words once the decoder is enabled
  always @(posedge clk) begin
    if (cfg.anomaly_mode == '0) begin
      dec_swept <= 1'b0;
      dec_enabled_at <= cycle + 1;
    end else if (cycle >= dec_enabled_at + SweepCycles) begin
      dec_swept <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n[0]) begin
    if (!rst_n[0]) begin
      ws_rsp <= '0;
      readbacks.delete();
    end else begin
      ws_rsp <= '0;
      if (readbacks.size() > 0 && readbacks[0].due <= cycle) begin
        automatic readback_t rb = readbacks.pop_front();
        ws_rsp.valid <= 1'b1;
        ws_rsp.uncorrectable <= golden_bad[rb.addr];
        ws_rsp.data <= golden[rb.addr];
      end
      if (ws_req.valid && ws_status.ready) begin
        check(ws_req.addr <= ParamAddrWidth'(ParamLast), $sformatf(
              "store request for address %0d", ws_req.addr));
        if (ws_req.write) begin
          check(!cfg.run, $sformatf("load of address %0d written in the run state", ws_req.addr));
          golden[ws_req.addr] = ws_req.data;
          golden_bad[ws_req.addr] = 1'b0;
          loads_seen.push_back('{decoder: 1'b0, addr: ws_req.addr, data: ws_req.data});
          loads_taken++;
          load_copied_at = cycle;
          // the status shows the load from the next cycle, as a store's does
          busy_until <= cycle + 20;
        end else begin
          automatic longint unsigned due = cycle + 2 + readback_min +
              $urandom_range(0, readback_delay);
          if (due <= last_due) due = last_due + 1;
          last_due = due;
          readbacks.push_back('{due: due, addr: ws_req.addr});
          readback_requests++;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n[0]) begin
    if (!rst_n[0]) begin
      dec_ws_rsp <= '0;
      dec_readbacks.delete();
    end else begin
      dec_ws_rsp <= '0;
      if (dec_readbacks.size() > 0 && dec_readbacks[0].due <= cycle) begin
        automatic readback_t rb = dec_readbacks.pop_front();
        dec_ws_rsp.valid <= 1'b1;
        dec_ws_rsp.uncorrectable <= dec_golden_bad[rb.addr];
        dec_ws_rsp.data <= dec_golden[rb.addr];
      end
      if (dec_ws_req.valid && dec_ws_status.ready) begin
        check(dec_ws_req.addr < ParamAddrWidth'(DecParamWords), $sformatf(
              "decoder store request for address %0d", dec_ws_req.addr));
        check(!(ws_req.valid && ws_status.ready), "requests taken by both stores in one cycle");
        if (dec_ws_req.write) begin
          check(!cfg.run, $sformatf("load of decoder address %0d written in the run state",
                                    dec_ws_req.addr));
          dec_golden[dec_ws_req.addr] = dec_ws_req.data;
          dec_golden_bad[dec_ws_req.addr] = 1'b0;
          loads_seen.push_back('{decoder: 1'b1, addr: dec_ws_req.addr, data: dec_ws_req.data});
          loads_taken++;
          load_copied_at = cycle;
          dec_busy_until <= cycle + 20;
        end else begin
          automatic longint unsigned due = cycle + 2 + dec_readback_min +
              $urandom_range(0, dec_readback_delay);
          if (due <= dec_last_due) due = dec_last_due + 1;
          dec_last_due = due;
          dec_readbacks.push_back('{due: due, addr: dec_ws_req.addr});
          dec_readback_requests++;
        end
      end
    end
  end

  // reference register model
  typedef struct {
    bit run_request;
    bit run;
    logic [7:0] latency;
    logic [4:0] act_shift;
    logic [4:0] conv_shift;
    logic [4:0] dense_shift;
    logic [3:0] esum_shift;
    logic [7:0] align_len;
    logic [15:0] prbs_len;
    logic [11:0] period_len;
    logic [3:0] anomaly_mode;
    logic [4:0] dec_dense_shift;
    logic [4:0] dec_conv_shift;
    logic [14:0] shape;
    logic [63:0] dead_mask;
    logic [12:0] param_addr;
    logic [15:0] readback;
    bit readback_uncorrectable;
    bit readback_valid;
    logic [7:0] staging;
    logic [23:0] snapshot;
    logic [6:0] hist_setup;
    logic [4:0] watchdog;
    logic [1:0] trig_payload;
    bit ws_waiting;
    bit dec_ws_waiting;
    int unsigned hist_swaps;
    int unsigned counter[NumCounters];
    logic [NumSticky-1:0] sticky;
    logic [7:0] pointer;
  } model_t;

  model_t model;
  logic [ParamDataWidth-1:0] golden_expect[GoldenWords];
  bit golden_bad_expect[GoldenWords];
  logic [ParamDataWidth-1:0] dec_golden_expect[GoldenWords];
  bit dec_golden_bad_expect[GoldenWords];
  load_t loads_expected[$];

  function automatic void model_reset();
    model.run_request = 0;
    model.run = 0;
    model.latency = 64;
    model.act_shift = 8;
    model.conv_shift = 8;
    model.dense_shift = 10;
    model.esum_shift = 12;
    model.align_len = 4;
    model.prbs_len = 16;
    model.period_len = 12'hFFF;
    model.anomaly_mode = 0;
    model.dec_dense_shift = 6;
    model.dec_conv_shift = 8;
    model.shape = 15'h07FF;
    model.dead_mask = '0;
    model.param_addr = 0;
    model.readback = 0;
    model.readback_uncorrectable = 0;
    model.readback_valid = 0;
    model.staging = 0;
    model.snapshot = 0;
    model.hist_setup = 7'h40;
    model.watchdog = 5'h1F;
    model.trig_payload = 0;
    model.ws_waiting = 0;
    model.dec_ws_waiting = 0;
    model.hist_swaps = 0;
    foreach (model.counter[i]) model.counter[i] = 0;
    model.sticky  = '0;
    model.pointer = 0;
  endfunction

  function automatic void model_count(input int unsigned index);
    if (model.counter[index] < CounterMax) model.counter[index]++;
  endfunction

  function automatic void model_refuse(input bit latency, input bit shape = 1'b0);
    model_count(13);
    model.sticky[10] = 1'b1;
    if (latency) model.sticky[11] = 1'b1;
    if (shape) model.sticky[17] = 1'b1;
  endfunction

  // Stride 1 (bit 3 clear) runs one or two convolution filters only, LATENT_BITS (bits
  // 13:11) holds 6 - W for W = 6 to 2, and the latents in use must fit the latent field of
  // the link in bit 14. The most latents per width are those of the specification's table
  // rather than a product of K and W. Bit 15 is ignored.
  function automatic bit model_shape_allowed(input logic [15:0] shape);
    int unsigned width;
    int unsigned latents;
    int unsigned most;
    if (!shape[3] && shape[2:0] > 3'd1) return 0;
    if (shape[13:11] > 3'd4) return 0;
    width = 6 - int'(shape[13:11]);
    latents = int'(shape[7:4]) + 1;
    if (!shape[14]) most = 16;
    else
      case (width)
        6: most = 5;
        5: most = 6;
        4: most = 8;
        3: most = 10;
        default: most = 16;
      endcase
    return latents <= most;
  endfunction

  // encoder words at 0 to 2372, decoder words at 4096 to 6348
  function automatic bit model_encoder_word(input int unsigned addr);
    return addr <= ParamLast;
  endfunction

  function automatic bit model_decoder_word(input int unsigned addr);
    return addr >= DecBase && addr <= DecLast;
  endfunction

  function automatic bit model_decoder_on();
    return model.anomaly_mode != 0;
  endfunction

  // a high byte of PARAM_DATA in this cycle that the model takes as a load
  function automatic bit model_load_taken_now();
    if (!(reg_req.valid && reg_req.write && reg_req.addr == RegParamData + 8'd1) || model.run)
      return 0;
    if (model_encoder_word(model.param_addr)) return !(load_on_port[0] && !ws_status.ready);
    if (model_decoder_word(model.param_addr)) return !(load_on_port[1] && !dec_ws_status.ready);
    return 0;
  endfunction

  // A load waits from the cycle of its high byte. Once its store copies it, the store's own
  // status shows it until it is written.
  function automatic bit model_run_ready();
    return ws_status.idle && dec_ws_status.idle && !model_load_taken_now() &&
        load_on_port == '0 && (!model_decoder_on() || dec_ws_status.swept) &&
        !wd_status.restoring[0] && !(model_decoder_on() && wd_status.restoring[1]);
  endfunction

  // a store that has not taken the previous request gets no readback, and none lands
  function automatic void model_readback();
    if ((model_encoder_word(model.param_addr) && model.ws_waiting) ||
        (model_decoder_word(model.param_addr) && model.dec_ws_waiting)) begin
      model.readback_valid = 1'b0;
      return;
    end
    model.readback = 0;
    model.readback_uncorrectable = 0;
    if (model_encoder_word(model.param_addr)) begin
      model.readback = golden_expect[model.param_addr];
      model.readback_uncorrectable = golden_bad_expect[model.param_addr];
    end else if (model_decoder_word(model.param_addr)) begin
      model.readback = dec_golden_expect[model.param_addr-DecBase];
      model.readback_uncorrectable = dec_golden_bad_expect[model.param_addr-DecBase];
    end
    model.readback_valid = 1'b1;
  endfunction

  function automatic logic [7:0] model_next_pointer(input logic [7:0] pointer);
    return (pointer == 8'h17) ? 8'h16 : pointer + 8'd1;
  endfunction

  // counters 0 to 21 from 0x20, 22 to 24 from 0x5C, 25 and 26 from 0x6A
  function automatic int model_counter_at(input logic [7:0] base);
    if (base >= 8'h20 && base < 8'h20 + 2 * FirstHistCounter) return (base - 8'h20) / 2;
    if (base >= 8'h5C && base < 8'h5C + 2 * HistCounters) return FirstHistCounter + (base - 8'h5C) / 2;
    if (base >= 8'h6A && base < 8'h6A + 2 * WdCounters) return FirstWdCounter + (base - 8'h6A) / 2;
    return -1;
  endfunction

  function automatic logic [15:0] model_wide(input logic [7:0] base);
    if (model_counter_at(base) >= 0) return 16'(model.counter[model_counter_at(base)]);
    case (base)
      8'h0E:   return model.prbs_len;
      8'h10:   return 16'(model.period_len);
      8'h14:   return 16'(model.param_addr);
      8'h16:   return model.readback;
      8'h1A:   return {store_bad_valid, 3'b000, store_bad_addr};
      8'h1C:   return 16'(snap_crossing);
      8'h1E:   return snap_period;
      8'h50:   return dec_store_bad_valid ? 16'h8000 | 16'(DecBase + dec_store_bad_addr) : 16'h0000;
      8'h52:   return 16'(model.shape);
      8'h66:   return 16'(hist_last_crossing);
      8'h68:   return hist_last_period;
      default: return 16'hxxxx;
    endcase
  endfunction

  function automatic bit model_is_wide(input logic [7:0] addr);
    logic [7:0] base = {addr[7:1], 1'b0};
    if (model_counter_at(base) >= 0) return 1;
    return base inside {8'h0E, 8'h10, 8'h14, 8'h16, 8'h1A, 8'h1C, 8'h1E, 8'h50, 8'h52, 8'h66, 8'h68};
  endfunction

  // HIST_BIN0 to HIST_EXCLUDED, four bytes each
  function automatic bit model_is_hist_word(input logic [7:0] addr);
    return addr >= 8'h70 && addr <= 8'hF3;
  endfunction

  function automatic logic [7:0] model_read(input logic [7:0] addr);
    logic [7:0] value = 0;
    if (model_is_hist_word(addr)) begin
      if (addr[1:0] == 2'd0) begin
        logic [31:0] word = hist_word_value((addr - 8'h70) / 4);
        value = word[7:0];
        model.snapshot = word[31:8];
      end else begin
        value = model.snapshot[8*(addr[1:0]-1)+:8];
      end
      return value;
    end
    if (model_is_wide(addr)) begin
      if (addr[0]) begin
        value = model.snapshot[7:0];
      end else begin
        logic [15:0] wide = model_wide(addr);
        value = wide[7:0];
        model.snapshot = {16'h0000, wide[15:8]};
        if (addr == 8'h16) begin
          model.param_addr++;
          model_readback();
        end
      end
      return value;
    end
    case (addr)
      8'h00: value = 8'hB2;
      8'h01: value = 8'h09;
      8'h02: value = {7'b0, model.run_request};
      8'h03:
      value = {
        model_decoder_on() && dec_ws_status.swept,
        model_decoder_on(),
        !(ws_status.idle && dec_ws_status.idle),
        training,
        throttle,
        model.run_request && !model.run,
        model.run,
        locked
      };
      8'h04: value = model.sticky[7:0];
      8'h05: value = model.sticky[15:8];
      8'h06: value = {4'b0, model.anomaly_mode};
      8'h07: value = model.sticky[23:16];
      8'h08: value = model.latency;
      8'h09: value = {3'b0, model.act_shift};
      8'h0A: value = {3'b0, model.conv_shift};
      8'h0B: value = {3'b0, model.dense_shift};
      8'h0C: value = {4'b0, model.esum_shift};
      8'h0D: value = model.align_len;
      8'h12: value = {3'b0, model.dec_dense_shift};
      8'h13: value = {3'b0, model.dec_conv_shift};
      8'h18: value = {6'b0, model.readback_valid, model.readback_uncorrectable};
      8'h54, 8'h55, 8'h56, 8'h57, 8'h58, 8'h59, 8'h5A, 8'h5B:
      value = model.dead_mask[8*(addr-8'h54)+:8];
      8'h62: value = {1'b0, model.hist_setup};
      8'h64: value = {1'b0, hist_last_setup};
      8'h65: value = {6'b0, model.sticky[25:24]};
      8'h6E: value = {1'b0, |wd_status.restoring, wd_status.unsync, model.watchdog};
      8'h6F: value = hist_seq;
      8'hF4: value = {6'b0, model.trig_payload};
      default: value = 0;
    endcase
    return value;
  endfunction

  function automatic void model_write(input logic [7:0] addr, input logic [7:0] data);
    case (addr)
      8'h02: begin
        model.run_request = data[0];
        if (!data[0]) model.run = 0;
        else if (model_run_ready()) model.run = 1;
      end
      8'h04: model.sticky[7:0] &= ~data;
      8'h05: model.sticky[15:8] &= ~data;
      8'h07: model.sticky[23:16] &= ~data;
      8'h65: model.sticky[25:24] &= ~data[1:0];
      8'h08: begin
        if (data < LatencyMin || data > LatencyMax) model_refuse(1);
        else if (model.run) model_refuse(0);
        else model.latency = data;
      end
      8'h06, 8'h09, 8'h0A, 8'h0B, 8'h0C, 8'h0D, 8'h0F, 8'h11, 8'h12, 8'h13: begin
        if (model.run) begin
          model_refuse(0);
        end else begin
          case (addr)
            8'h06:   model.anomaly_mode = data[3:0];
            8'h09:   model.act_shift = data[4:0];
            8'h0A:   model.conv_shift = data[4:0];
            8'h0B:   model.dense_shift = data[4:0];
            8'h0C:   model.esum_shift = data[3:0];
            8'h0D:   model.align_len = data;
            8'h0F:   model.prbs_len = {data, model.staging};
            8'h12:   model.dec_dense_shift = data[4:0];
            8'h13:   model.dec_conv_shift = data[4:0];
            default: model.period_len = {data[3:0], model.staging};
          endcase
        end
      end
      8'h53: begin
        if (model.run) model_refuse(0);
        else if (!model_shape_allowed({data, model.staging})) model_refuse(0, 1);
        else model.shape = {data[6:0], model.staging};
      end
      8'h54, 8'h55, 8'h56, 8'h57, 8'h58, 8'h59, 8'h5A, 8'h5B: begin
        if (model.run) model_refuse(0);
        else model.dead_mask[8*(addr-8'h54)+:8] = data;
      end
      8'h62: begin
        if (model.run) model_refuse(0);
        else model.hist_setup = data[6:0];
      end
      8'h6E: begin
        if (model.run) model_refuse(0);
        else model.watchdog = data[4:0];
      end
      8'hF4: begin
        if (model.run || data[1:0] == 2'd3) model_refuse(0);
        else model.trig_payload = data[1:0];
      end
      8'h63: if (data[0]) model.hist_swaps++;
      8'h0E, 8'h10, 8'h14, 8'h16, 8'h52: model.staging = data;
      8'h15: begin
        model.param_addr = {data[4:0], model.staging};
        model_readback();
      end
      // the state of the cycle that took the byte, as the run state may begin before its end
      8'h17: begin
        if (!high_taken_in_run &&
            ((model_encoder_word(model.param_addr) && model.ws_waiting) ||
             (model_decoder_word(model.param_addr) && model.dec_ws_waiting))) begin
          model_refuse(0);
        end else if (!high_taken_in_run && model_encoder_word(model.param_addr)) begin
          loads_expected.push_back('{decoder: 1'b0, addr: model.param_addr,
                                     data: {data, model.staging}});
          golden_expect[model.param_addr] = {data, model.staging};
          golden_bad_expect[model.param_addr] = 1'b0;
          model.param_addr++;
        end else if (!high_taken_in_run && model_decoder_word(model.param_addr)) begin
          loads_expected.push_back('{decoder: 1'b1, addr: model.param_addr - DecBase,
                                     data: {data, model.staging}});
          dec_golden_expect[model.param_addr-DecBase] = {data, model.staging};
          dec_golden_bad_expect[model.param_addr-DecBase] = 1'b0;
          model.param_addr++;
        end else begin
          model_refuse(0);
        end
      end
      default: ;
    endcase
  endfunction

  // The model follows the run entry cycle by cycle only while entry_followed is set, which a
  // test does between register writes, because the model takes CTRL and ANOMALY_MODE at the
  // end of their I2C byte rather than in the cycle the register file takes them. A load is on
  // its store's port from the edge after its high byte to the first edge with the store ready.
  bit entry_followed = 1'b0;
  bit entry_diverged = 1'b0;
  string entry_case = "";
  longint unsigned high_taken_at = 0;

  always @(posedge clk) begin
    if (rst_n != 3'b111) begin
      load_on_port = '0;
    end else begin
      automatic bit taking = model_load_taken_now();
      automatic bit decoder = model_decoder_word(model.param_addr);
      if (reg_req.valid && reg_req.write && reg_req.addr == RegParamData + 8'd1) begin
        high_taken_at = cycle;
        high_taken_in_run = model.run;
      end
      if (entry_followed) begin
        // one report per case, as the model goes on alone after a divergence
        if (!entry_diverged) begin
          check(cfg.run == model.run, $sformatf(
                "%s: run state %0b, model %0b", entry_case, cfg.run, model.run));
          entry_diverged = cfg.run != model.run;
        end
        if (model.run_request && !model.run && model_run_ready()) model.run = 1'b1;
      end
      if (ws_status.ready) load_on_port[0] = 1'b0;
      if (dec_ws_status.ready) load_on_port[1] = 1'b0;
      if (taking) load_on_port[decoder] = 1'b1;
    end
  end

  // the run state never begins with a load on a store's port or reaching it
  bit run_seen = 1'b0;
  bit load_seen = 1'b0;
  longint unsigned run_entered_at = 0;

  always @(posedge clk) begin
    automatic bit load_now = (ws_req.valid && ws_req.write) ||
        (dec_ws_req.valid && dec_ws_req.write);
    if (rst_n == 3'b111 && cfg.run && !run_seen) begin
      run_entered_at = cycle;
      check(!load_now && !load_seen, $sformatf(
            "run state entered %0s", load_seen ? "with a load on a store's port" :
            "as a load reached a store's port"));
    end
    run_seen  <= rst_n == 3'b111 && cfg.run;
    load_seen <= load_now;
  end

  // events injected by the testbench, mirrored into the model
  function automatic void model_events(input bz_events_t e, input bit count);
    logic [NumCounters-1:0] bits;
    bits = '0;
    bits[0] = e.tmr_mismatch;
    bits[1] = e.golden_corrected;
    bits[2] = e.golden_uncorrectable;
    bits[3] = e.buffer_corrected;
    bits[4] = e.buffer_uncorrectable;
    bits[5] = e.parity_hit;
    bits[6] = e.suspect_frame;
    bits[7] = e.fc_corrected;
    bits[8] = e.fc_uncorrectable;
    bits[9] = e.fc_unassigned;
    bits[10] = e.fc_replaced;
    bits[11] = e.fc_prelock;
    bits[12] = e.framing_error;
    bits[13] = e.refused_write;
    bits[14] = e.dropped_accept;
    bits[15] = e.lost_record;
    bits[16] = e.link_reset;
    bits[17] = e.training_frame;
    bits[18] = e.accept;
    bits[19] = e.dec_golden_corrected;
    bits[20] = e.dec_golden_uncorrectable;
    bits[21] = e.dec_parity_hit;
    bits[22] = e.hist_corrected;
    bits[23] = e.hist_uncorrectable;
    bits[24] = e.hist_parity_hit;
    bits[25] = e.sefi_recovery;
    bits[26] = e.i2c_timeout;
    if (count) for (int i = 0; i < NumCounters; i++) if (bits[i]) model_count(i);
    model.sticky[0] |= e.tmr_mismatch;
    model.sticky[1] |= e.golden_corrected;
    model.sticky[2] |= e.golden_uncorrectable;
    model.sticky[3] |= e.buffer_corrected;
    model.sticky[4] |= e.buffer_uncorrectable;
    model.sticky[5] |= e.parity_hit;
    model.sticky[6] |= e.suspect_frame;
    model.sticky[7] |= e.fc_corrected;
    model.sticky[8] |= e.fc_uncorrectable | e.fc_unassigned | e.fc_replaced | e.fc_prelock;
    model.sticky[9] |= e.framing_error;
    model.sticky[10] |= e.refused_write;
    model.sticky[11] |= e.latency_refused;
    model.sticky[12] |= e.dropped_accept;
    model.sticky[13] |= e.lost_record;
    model.sticky[14] |= e.dec_golden_corrected;
    model.sticky[15] |= e.dec_golden_uncorrectable;
    model.sticky[16] |= e.dec_parity_hit;
    model.sticky[17] |= e.shape_refused;
    model.sticky[18] |= e.hist_corrected;
    model.sticky[19] |= e.hist_uncorrectable;
    model.sticky[20] |= e.hist_parity_hit;
    model.sticky[21] |= e.wd_frame;
    model.sticky[22] |= e.wd_lock;
    model.sticky[23] |= e.wd_scrub;
    model.sticky[24] |= e.wd_readout;
    model.sticky[25] |= e.i2c_timeout;
  endfunction

  task automatic pulse_events(input bz_events_t e, input int unsigned n);
    @(negedge clk);
    tb_events = e;
    repeat (n) @(negedge clk);
    tb_events = '0;
  endtask

  // the model follows the events the units see, and the clear pulse, which must
  // come from a CTRL write with CLEAR set
  logic clear_requested;

  always @(posedge clk) begin
    clear_requested <= reg_req.valid && reg_req.write && reg_req.addr == RegCtrl && reg_req.wdata[1];
    if (rst_n == 3'b111) begin
      if (clear_counters) begin
        check(clear_requested, "counter clear without a CTRL.CLEAR write");
        foreach (model.counter[i]) model.counter[i] = 0;
        model_events(tb_events, 1'b0);
      end else begin
        model_events(tb_events, 1'b1);
      end
    end
  end

  // every swap pulse lasts one cycle and follows a HIST_CTRL write with SWAP set
  logic hist_swap_requested;
  int unsigned hist_swaps_seen = 0;

  always @(posedge clk) begin
    hist_swap_requested <= reg_req.valid && reg_req.write && reg_req.addr == RegHistCtrl &&
        reg_req.wdata[HistCtrlSwapBit];
    if (rst_n == 3'b111) begin
      check(hist_req.swap == hist_swap_requested, $sformatf(
            "histogram swap %0b, a HIST_CTRL write with SWAP %0s", hist_req.swap,
            hist_swap_requested ? "one cycle earlier" : "not seen"));
      if (hist_req.swap) hist_swaps_seen++;
    end
  end

  // i2c controller timing
  realtime t_low;
  realtime t_high;
  realtime t_su_sta;
  realtime t_hd_sta;
  realtime t_su_sto;
  realtime t_buf;
  realtime t_hold;
  bit glitches = 1'b0;
  int unsigned glitch_count = 0;

  task automatic set_rate(input int unsigned khz, input bit tight = 1'b0);
    case (khz)
      100: begin
        t_low = 5000;
        t_high = 5000;
        t_su_sta = 4700;
        t_hd_sta = 4000;
        t_su_sto = 4000;
        t_buf = 4700;
      end
      400: begin
        t_low = 1300;
        t_high = 1200;
        t_su_sta = 600;
        t_hd_sta = 600;
        t_su_sto = 600;
        t_buf = 1300;
      end
      default: begin
        t_low = tight ? 740 : 500;
        t_high = tight ? 260 : 500;
        t_su_sta = 260;
        t_hd_sta = 260;
        t_su_sto = 260;
        t_buf = 500;
      end
    endcase
    t_hold = tight ? t_low - 50 : 0;
  endtask

  task automatic glitch(ref logic line, input realtime width);
    line = 1'b1;
    #(width);
    line = 1'b0;
    glitch_count++;
  endtask

  // Bits start just after SCL falls. A glitch sits in each half of the bit,
  // clear of the data change and of the controller's own sampling instant.
  task automatic i2c_bit(input logic value, output logic sampled);
    realtime width;
    #(t_hold);
    sda_drive = value;
    if (glitches && t_hold == 0) begin
      #(t_low / 2);
      width = realtime'($urandom_range(5, 49));
      glitch(scl_glitch, width);
      #(t_low / 2 - width);
    end else begin
      #(t_low - t_hold);
    end
    scl_drive = 1'b1;
    if (glitches) begin
      #(t_high / 4);
      width = realtime'($urandom_range(5, 49));
      if ($urandom_range(0, 1) == 0) glitch(sda_glitch, width);
      else glitch(scl_glitch, width);
      #(t_high / 4 - width);
    end else begin
      #(t_high / 2);
    end
    sampled = sda_line;
    #(t_high / 2);
    scl_drive = 1'b0;
  endtask

  task automatic i2c_start();
    if (!scl_drive) begin
      #(t_hold);
      sda_drive = 1'b1;
      #(t_low - t_hold);
      scl_drive = 1'b1;
      #(t_su_sta);
    end else begin
      #(t_buf);
    end
    sda_drive = 1'b0;
    #(t_hd_sta);
    scl_drive = 1'b0;
  endtask

  task automatic i2c_stop();
    #(t_hold);
    sda_drive = 1'b0;
    #(t_low - t_hold);
    scl_drive = 1'b1;
    #(t_su_sto);
    sda_drive = 1'b1;
    #(t_buf);
  endtask

  task automatic i2c_write_byte(input logic [7:0] value, output bit ack);
    logic sampled;
    for (int i = 7; i >= 0; i--) i2c_bit(value[i], sampled);
    i2c_bit(1'b1, sampled);
    ack = !sampled;
  endtask

  task automatic i2c_read_byte(output logic [7:0] value, input bit ack);
    logic sampled;
    for (int i = 7; i >= 0; i--) begin
      i2c_bit(1'b1, sampled);
      value[i] = sampled;
    end
    i2c_bit(!ack, sampled);
  endtask

  // register transfers checked against the model
  task automatic reg_write_transfer(input logic [7:0] pointer, input logic [7:0] data[$]);
    bit ack;
    i2c_start();
    i2c_write_byte({TargetAddr, 1'b0}, ack);
    check(ack, "address not acknowledged on write");
    i2c_write_byte(pointer, ack);
    check(ack, "pointer not acknowledged");
    model.pointer = pointer;
    foreach (data[i]) begin
      i2c_write_byte(data[i], ack);
      check(ack, $sformatf("write of 0x%02h not acknowledged", model.pointer));
      model_write(model.pointer, data[i]);
      model.pointer = model_next_pointer(model.pointer);
    end
    i2c_stop();
  endtask

  task automatic read_bytes(input int unsigned count, output logic [7:0] data[$]);
    bit ack;
    logic [7:0] value;
    logic [7:0] expected;
    data = {};
    i2c_start();
    i2c_write_byte({TargetAddr, 1'b1}, ack);
    check(ack, "address not acknowledged on read");
    for (int unsigned i = 0; i < count; i++) begin
      i2c_read_byte(value, i + 1 < count);
      expected = model_read(model.pointer);
      check(value === expected, $sformatf(
            "read 0x%02h gave 0x%02h, expected 0x%02h", model.pointer, value, expected));
      model.pointer = model_next_pointer(model.pointer);
      data.push_back(value);
    end
  endtask

  // pointer write, repeated start, then reads
  task automatic reg_read_transfer(input logic [7:0] pointer, input int unsigned count,
                                   output logic [7:0] data[$]);
    bit ack;
    i2c_start();
    i2c_write_byte({TargetAddr, 1'b0}, ack);
    check(ack, "address not acknowledged on pointer write");
    i2c_write_byte(pointer, ack);
    check(ack, "pointer not acknowledged");
    model.pointer = pointer;
    read_bytes(count, data);
    i2c_stop();
  endtask

  // One process runs every register transfer, so that the transfer code is built once
  // rather than copied into each of the hundreds of calls.
  bit transfer_busy = 1'b0;
  bit transfer_read;
  logic [7:0] transfer_pointer;
  int unsigned transfer_count;
  logic [7:0] transfer_data[$];

  initial
    forever begin
      wait (transfer_busy);
      if (transfer_read) reg_read_transfer(transfer_pointer, transfer_count, transfer_data);
      else reg_write_transfer(transfer_pointer, transfer_data);
      transfer_busy = 1'b0;
    end

  task automatic reg_write(input logic [7:0] pointer, input logic [7:0] data[$]);
    wait (!transfer_busy);
    transfer_read = 1'b0;
    transfer_pointer = pointer;
    transfer_data = data;
    transfer_busy = 1'b1;
    wait (!transfer_busy);
  endtask

  task automatic reg_read_bytes(input logic [7:0] pointer, input int unsigned count,
                                output logic [7:0] data[$]);
    wait (!transfer_busy);
    transfer_read = 1'b1;
    transfer_pointer = pointer;
    transfer_count = count;
    transfer_busy = 1'b1;
    wait (!transfer_busy);
    data = transfer_data;
  endtask

  task automatic reg_read(input logic [7:0] pointer, input int unsigned count);
    logic [7:0] data[$];
    reg_read_bytes(pointer, count, data);
  endtask

  task automatic check_loads();
    check(loads_seen.size() == loads_expected.size(), $sformatf(
          "%0d loads seen, %0d expected", loads_seen.size(), loads_expected.size()));
    while (loads_seen.size() > 0 && loads_expected.size() > 0) begin
      automatic load_t seen = loads_seen.pop_front();
      automatic load_t expected = loads_expected.pop_front();
      check(seen.decoder == expected.decoder && seen.addr == expected.addr &&
              seen.data == expected.data, $sformatf(
            "load %0d:%0d:%04h, expected %0d:%0d:%04h", seen.decoder, seen.addr, seen.data,
            expected.decoder, expected.addr, expected.data));
    end
    loads_seen.delete();
    loads_expected.delete();
  endtask

  task automatic check_all_registers();
    reg_read(8'h00, 22);
    reg_read(8'h18, 8'h54 - 8'h18);
    reg_read(8'h5C, 8'h70 - 8'h5C);
  endtask

  task automatic read_counters();
    reg_read(8'h20, 2 * FirstHistCounter);
    reg_read(8'h5C, 2 * HistCounters);
    reg_read(8'h6A, 2 * WdCounters);
  endtask

  // every writable register with random legal values, then read back
  task automatic write_all_settings();
    logic [7:0] data[$];
    data = {
      8'($urandom_range(LatencyMin, LatencyMax)),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom),
      8'($urandom_range(0, 255)),
      8'($urandom_range(0, 31))
    };
    reg_write(8'h08, data);
    check_all_registers();
  endtask

  // the target's own reset for four cycles, asserted and released on clock edges
  task automatic i2c_recover();
    @(posedge clk);
    i2c_rst_n <= 3'b000;
    wait_cycles(4);
    i2c_rst_n <= 3'b111;
  endtask

  task automatic reset_block(input int unsigned cycles);
    rst_n = '0;
    model_reset();
    loads_seen.delete();
    loads_expected.delete();
    wait_cycles(cycles);
    @(posedge clk);
    #1 rst_n = '1;
  endtask

  // drops the store's busy hold in the cycle that an ANOMALY_MODE write reaches the registers
  bit release_on_mode_write = 1'b0;

  always @(negedge clk) begin
    if (release_on_mode_write && reg_req.valid && reg_req.write && reg_req.addr == RegAnomalyMode)
    begin
      store_hold_busy = 1'b0;
      release_on_mode_write = 1'b0;
    end
  end

  // the condition that a run request waits on last
  typedef enum int {
    WaitEncoderBusy,
    WaitDecoderBusy,
    WaitSweep,
    WaitEncoderRestoring,
    WaitDecoderRestoring
  } entry_wait_e;

  function automatic void set_entry_wait(input entry_wait_e wait_on, input bit value);
    case (wait_on)
      WaitEncoderBusy: store_hold_busy = value;
      WaitDecoderBusy: dec_store_hold_busy = value;
      WaitSweep: sweep_held = value;
      WaitEncoderRestoring: wd_status.restoring[0] = value;
      default: wd_status.restoring[1] = value;
    endcase
  endfunction

  function automatic string entry_wait_name(input entry_wait_e wait_on);
    case (wait_on)
      WaitEncoderBusy: return "encoder's store busy";
      WaitDecoderBusy: return "decoder's store busy";
      WaitSweep: return "DEC_SWEPT clear";
      WaitEncoderRestoring: return "encoder's store restoring";
      default: return "decoder's store restoring";
    endcase
  endfunction

  // A run request waits on one condition while both bytes of a load are written. The
  // condition clears offset cycles from the cycle the register file takes the high byte,
  // with the store's ready low from before that cycle until after a register read when
  // held is set. The cycle before the take is found from the target's next request.
  task automatic run_entry_case(input entry_wait_e wait_on, input bit decoder,
                                input int offset, input bit held);
    longint unsigned cleared_at;
    string load_name;
    if (decoder) load_name = "a decoder load";
    else load_name = "an encoder load";
    if (held) load_name = {load_name, " held on its port"};
    entry_case = $sformatf("%s cleared %0d cycles from the high byte of %s",
                           entry_wait_name(wait_on), offset, load_name);
    @(negedge clk);
    set_entry_wait(wait_on, 1'b1);
    reg_write(8'h02, {8'h01});
    entry_diverged = 1'b0;
    entry_followed = 1'b1;
    @(negedge clk);
    if (held) begin
      if (decoder) dec_store_ready = 1'b0;
      else store_ready = 1'b0;
    end

    fork
      begin
        if (offset < 0) begin
          @(negedge clk iff (u_i2c.state_d.req.valid && u_i2c.state_d.req.write &&
                             u_i2c.state_d.req.addr == RegParamData + 8'd1));
        end else begin
          @(negedge clk iff (reg_req.valid && reg_req.write &&
                             reg_req.addr == RegParamData + 8'd1));
          repeat (offset) @(negedge clk);
        end
        cleared_at = cycle;
        set_entry_wait(wait_on, 1'b0);
      end
      reg_write(8'h16, {8'($urandom), 8'($urandom)});
    join
    check(longint'(cleared_at) - longint'(high_taken_at) == offset, $sformatf(
          "%s: stimulus cleared at %0d, high byte taken at %0d", entry_case, cleared_at,
          high_taken_at));

    // pending with both stores idle, then the store copies the load
    if (held) begin
      check(decoder ? dec_ws_req.valid && dec_ws_req.write : ws_req.valid && ws_req.write,
            $sformatf("%s: stimulus load not held", entry_case));
      reg_read(8'h02, 2);
      @(negedge clk);
      store_ready = 1'b1;
      dec_store_ready = 1'b1;
    end

    reg_read(8'h02, 2);
    check(cfg.run, $sformatf("%s: run state not entered", entry_case));
    if (offset >= 0) begin
      check(run_entered_at > load_copied_at + 1, $sformatf(
            "%s: run state from cycle %0d, load copied at %0d", entry_case, run_entered_at,
            load_copied_at));
    end
    entry_followed = 1'b0;
    reg_write(8'h02, {8'h00});
    check_loads();
  endtask

  // checks beside the transfers
  always @(posedge clk) begin
    if (rst_n != 3'b111 || i2c_rst_n != 3'b111) check(!sda_oe, "target drives sda in reset");
    if (i2c_rst_n != 3'b111 && reg_req.valid) check(0, "register request from a target in reset");
  end

  always @(negedge rst_n[0]) #1 check(!sda_oe, "sda released by reset");

  logic ctrl_run_off;
  always @(posedge clk) begin
    ctrl_run_off <= reg_req.valid && reg_req.write && reg_req.addr == RegCtrl && !reg_req.wdata[0];
    if (rst_n == 3'b111 && ctrl_run_off)
      check(!cfg.run, "RUN=0 did not leave the run state at once");
  end

  // single upsets, one copy at a time, in the middle of a cycle
  localparam int unsigned UpsetSites = 8;
  localparam int unsigned RunBit = $bits(bz_cfg_t) - 1;
  bit upset_armed = 1'b0;
  int unsigned upsets = 0;
  logic unit_mismatch;

  assign unit_mismatch = i2c_events.tmr_mismatch || regfile_events.tmr_mismatch
      || seu_events.tmr_mismatch;

  task automatic upset(input int unsigned site);
    @(negedge clk);
    case (site)
      0: u_regfile.u_cfg.g_copy[1].value_q[RunBit] ^= 1'b1;
      1: u_regfile.u_param.g_copy[2].value_q[20] ^= 1'b1;
      2: u_regfile.u_bus.g_copy[0].value_q[3] ^= 1'b1;
      3: u_i2c.u_state.g_copy[2].value_q[12] ^= 1'b1;
      4: u_i2c.u_state.g_copy[0].value_q[1] ^= 1'b1;
      5: u_i2c.u_scl_filter.u_state.g_copy[1].value_q[0] ^= 1'b1;
      6: u_seu.g_counter[CntParityHits].u_count.g_copy[0].value_q[0] ^= 1'b1;
      default: u_seu.u_sticky.g_copy[2].value_q[StickyLost] ^= 1'b1;
    endcase
    upset_armed = 1'b1;
    upsets++;
  endtask

  always @(posedge clk) begin
    if (rst_n == 3'b111) begin
      if (unit_mismatch != upset_armed) check(0, "tmr mismatch differs from the upsets injected");
      if (upset_armed) begin
        model.sticky[StickyTmr] = 1'b1;
        if (!clear_counters) model_count(CntTmrCorrected);
      end
    end
    upset_armed = 1'b0;
  end

  // a flag whose event is held high must not drop for a single cycle
  bit sticky_held = 1'b0;
  int unsigned sticky_clears_held = 0;

  always @(negedge clk) begin
    if (sticky_held) begin
      if (!sticky[StickyGoldenCorrected]) check(0, "a clear beat a set of the same cycle");
      if (sticky_clear[StickyGoldenCorrected]) sticky_clears_held++;
    end
  end

  // test sequence
  int unsigned seed;
  bit ack;
  logic [7:0] bytes[$];
  int unsigned clear_seen;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < GoldenWords; i++) begin
      golden[i] = 16'($urandom);
      golden_bad[i] = 1'b0;
    end
    golden_bad[100]  = 1'b1;
    golden_bad[2372] = 1'b1;
    for (int i = 0; i < GoldenWords; i++) begin
      dec_golden[i] = 16'($urandom);
      dec_golden_bad[i] = 1'b0;
    end
    dec_golden_bad[7] = 1'b1;
    dec_golden_bad[DecParamWords-1] = 1'b1;
    for (int w = 0; w < HistWords; w++) begin
      hist_count[w] = HistCountWidth'($urandom);
      hist_uncorrectable[w] = 1'b0;
    end
    for (int i = 0; i < GoldenWords; i++) begin
      golden_expect[i] = golden[i];
      golden_bad_expect[i] = golden_bad[i];
      dec_golden_expect[i] = dec_golden[i];
      dec_golden_bad_expect[i] = dec_golden_bad[i];
    end
    model_reset();
    set_rate(1000);
    locked = 1'b1;
    throttle = 1'b0;
    training = 1'b1;
    snap_crossing = 12'hA5C;
    snap_period = 16'hBEEF;
    store_bad_valid = 1'b1;
    store_bad_addr = 12'd100;
    dec_store_bad_valid = 1'b0;
    dec_store_bad_addr = 12'd2047;

    // start in the first cycle after reset
    $display("test: start right after reset");
    wait_cycles(5);
    @(posedge clk);
    #1 rst_n = '1;
    #2 sda_drive = 1'b0;
    #(t_hd_sta) scl_drive = 1'b0;
    i2c_write_byte({TargetAddr, 1'b0}, ack);
    check(ack, "first start after reset not answered");
    i2c_write_byte(8'h0D, ack);
    model.pointer = 8'h0D;
    i2c_write_byte(8'h3C, ack);
    check(ack, "write after first start not acknowledged");
    model_write(8'h0D, 8'h3C);
    i2c_stop();
    check(cfg.align_len == 8'h3C, "ALIGN_LEN not written by the first transfer");

    // reset values
    $display("test: reset values");
    reset_block(4);
    wait_cycles(4);
    set_rate(400);
    reg_read(8'h00, 22);
    reg_read(8'h18, 8'hFF - 8'h18 + 1 + 2);
    reg_read(8'h16, 4);
    check(readback_requests == 2, "PARAM_DATA reads did not start readbacks");
    check(cfg == CfgReset, "cfg_o reset values");
    check(cfg.shape == ShapeReset, "SHAPE reset value");
    check(cfg.hist_setup == 7'h40 && HistSetupReset == 7'h40, "HIST_SETUP reset value");
    check(VersionValue == 8'h09, "VERSION of the register map");
    check(cfg.trig_payload == 2'd0, "TRIG_PAYLOAD reset value");
    check(cfg.watchdog == 5'h1F, "WATCHDOG reset value");

    // every register at every rate
    foreach (Rates[k]) begin
      $display("test: registers at %0d kHz", Rates[k]);
      set_rate(Rates[k]);
      write_all_settings();
      reg_write(8'h00, {8'h11, 8'h22, 8'h00, 8'h33, 8'h00, 8'h00, 8'h44, 8'h55});
      reg_write(8'h18, {8'h01, 8'h02, 8'h03, 8'h04, 8'h05, 8'h06, 8'h07, 8'h08, 8'h09});
      reg_write(8'h46, {8'h01, 8'h02, 8'hFF});
      reg_write(8'h50, {8'h01, 8'h02, 8'h03});
      reg_write(8'h06, {8'($urandom_range(1, 15)), 8'h00});
      check_all_registers();
      check(cfg.anomaly_mode == model.anomaly_mode && cfg.dec_dense_shift == model.dec_dense_shift
              && cfg.dec_conv_shift == model.dec_conv_shift,
            "cfg_o differs from the written decoder settings");
      reg_write(8'h06, {8'h00});
      check(
          cfg.latency == model.latency && cfg.prbs_len == model.prbs_len &&
            cfg.period_len == model.period_len && cfg.align_len == model.align_len &&
            cfg.act_shift == model.act_shift && cfg.esum_shift == model.esum_shift,
          "cfg_o differs from the written settings");
    end
    set_rate(1000, 1'b1);
    $display("test: registers at 1000 kHz, minimum high time and setup");
    write_all_settings();

    // pointer wrap from 0xFF
    set_rate(1000);
    reg_read(8'hFE, 4);

    // refusals
    $display("test: refusals");
    reg_write(8'h08, {8'd31});
    reg_write(8'h08, {8'd251});
    reg_write(8'h08, {8'd32});
    check(cfg.latency == 8'd32, "LATENCY 32 refused");
    reg_write(8'h08, {8'd250});
    check(cfg.latency == 8'd250, "LATENCY 250 refused");
    reg_read(8'h04, 2);
    reg_read(8'h20 + 2 * 13, 2);
    reg_write(8'h02, {8'h01});
    wait_cycles(4);
    check(cfg.run, "run state not entered with the store idle");
    reg_write(8'h08, {8'd100, 8'd1, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6, 8'd7, 8'd8, 8'd9});
    reg_write(8'h08, {8'd31});
    reg_write(8'h06, {8'h05});
    reg_write(8'h12, {8'd3, 8'd4});
    reg_write(8'h14, {8'd10, 8'd0, 8'h34, 8'h12});
    reg_write(8'h14, {8'(DecBase + 10), 8'((DecBase + 10) >> 8), 8'h34, 8'h12});
    check_loads();
    check_all_registers();
    check(model.counter[13] >= 15, "refusals in the run state not all made");
    reg_write(8'h02, {8'h00});
    reg_write(8'h14, {8'(ParamWords), 8'(ParamWords >> 8), 8'h34, 8'h12});
    reg_write(8'h14, {8'hFF, 8'h0F, 8'h34, 8'h12});
    reg_write(8'h14, {8'hFF, 8'h1F, 8'h34, 8'h12, 8'h56, 8'h78});
    reg_write(8'h14, {8'(DecBase - 1), 8'((DecBase - 1) >> 8), 8'h34, 8'h12});
    reg_write(8'h14, {8'(DecLast + 1), 8'((DecLast + 1) >> 8), 8'h34, 8'h12, 8'h56, 8'h78});
    check_loads();
    check_all_registers();

    // the first and last word of each store, with PARAM_ADDR stepping past the last
    $display("test: parameter space edges");
    reg_write(8'h14, {8'(ParamLast), 8'(ParamLast >> 8), 8'hA1, 8'hB2, 8'hC3, 8'hD4});
    reg_write(8'h14, {8'(DecBase), 8'(DecBase >> 8), 8'h01, 8'h02, 8'h03, 8'h04});
    reg_write(8'h14, {8'(DecLast), 8'(DecLast >> 8), 8'h11, 8'h22, 8'h33, 8'h44});
    check_loads();
    check_all_registers();
    reg_write(8'h14, {8'(DecLast - 1), 8'((DecLast - 1) >> 8)});
    reg_read(8'h16, 8);
    reg_write(8'h14, {8'(ParamLast - 1), 8'((ParamLast - 1) >> 8)});
    reg_read(8'h16, 8);
    reg_write(8'h14, {8'(DecBase - 1), 8'((DecBase - 1) >> 8)});
    reg_read(8'h16, 6);
    reg_read(8'h18, 1);
    reg_write(8'h14, {8'hFF, 8'h1F});
    reg_read(8'h16, 4);
    reg_read(8'h14, 2);
    check(model.param_addr == 13'd1, "PARAM_ADDR did not wrap to 0");

    // the bad-address log of the decoder's store
    dec_store_bad_valid = 1'b1;
    reg_read(8'h50, 2);
    dec_store_bad_addr = 12'd0;
    reg_read(8'h50, 2);
    dec_store_bad_addr = 12'(DecParamWords - 1);
    reg_read(8'h4E, 6);

    // SHAPE: legal shapes are taken and read back with bit 15 at 0, a shape the arrays or
    // the trigger frame cannot carry is refused as a whole and counted once, and any write
    // in the run state is refused as a setting
    $display("test: layer shape");
    begin
      logic [15:0] legal[14];
      logic [15:0] written;
      logic [7:0] high_byte;
      int unsigned refused_before;

      // values of the previous register map keep their meaning, bit 15 is ignored
      legal = '{
          16'h07FF,
          16'h0000,
          16'h0001,
          16'h000F,
          16'h02A9,
          16'h05FB,
          16'h0371,
          16'h07F1,
          16'h057B,
          16'h4F1F,
          16'h26FA,
          16'h4431,
          16'h1B5C,
          16'h24A8
      };
      foreach (legal[i]) begin
        written = legal[i];
        written[15] = 1'($urandom);
        check(model_shape_allowed(written), $sformatf("model refuses SHAPE %04h", written));
        refused_before = counters[CntRefusedWrites];
        reg_write(8'h52, {written[7:0], written[15:8]});
        check(cfg.shape == legal[i][14:0], $sformatf("SHAPE %04h not taken, holds %04h", written,
                                                     cfg.shape));
        check(cfg.shape.link_half == legal[i][14] && cfg.shape.latent_bits == legal[i][13:11],
              $sformatf("SHAPE %04h: LINK_HALF %0b, LATENT_BITS %0d", written,
                        cfg.shape.link_half, cfg.shape.latent_bits));
        check(counters[CntRefusedWrites] == refused_before, "legal SHAPE counted as refused");
        reg_read(8'h52, 2);
      end
      reg_write(8'h52, {8'h5A});
      check(cfg.shape == legal[13][14:0], "SHAPE changed by its low byte");
      reg_write(8'h53, {8'h03});
      check(cfg.shape == 15'h035A, "SHAPE not committed with its high byte");
      reg_write(8'h07, {8'h03});
      for (int filters = 3; filters <= 8; filters++) begin
        logic [10:0] value;
        value = {3'($urandom), 4'($urandom), 1'b0, 3'(filters - 1)};
        refused_before = counters[CntRefusedWrites];
        high_byte = {5'b00000, value[10:8]};
        reg_write(8'h52, {value[7:0], high_byte});
        check(cfg.shape == 15'h035A, $sformatf("stride 1 with %0d filters taken", filters));
        check(counters[CntRefusedWrites] == refused_before + 1, $sformatf(
              "stride 1 with %0d filters: REFUSED_WRITES %0d, expected %0d", filters,
              counters[CntRefusedWrites], refused_before + 1));
        check(sticky[StickyRefused] && sticky[StickyShapeRefused], $sformatf(
              "stride 1 with %0d filters: REFUSED %0b, SHAPE_REFUSED %0b", filters,
              sticky[StickyRefused], sticky[StickyShapeRefused]));
        reg_read(8'h04, 4);
        reg_write(8'h07, {8'h02});
        check(!sticky[StickyShapeRefused], "SHAPE_REFUSED not cleared through STICKY2");
        reg_read(8'h52, 2);
      end

      // trigger formats at the edges of each latent field, with one more latent refused
      begin
        typedef struct {
          logic [15:0] value;
          bit taken;
          string name;
        } shape_case_t;
        shape_case_t cases[$];
        cases = '{
            '{16'h60F9, 1'b1, "16 latents of 2 bits, half link"},
            '{16'h4049, 1'b1, "5 latents of 6 bits, half link"},
            '{16'h4059, 1'b0, "6 latents of 6 bits, half link"},
            '{16'h4859, 1'b1, "6 latents of 5 bits, half link"},
            '{16'h4869, 1'b0, "7 latents of 5 bits, half link"},
            '{16'h5079, 1'b1, "8 latents of 4 bits, half link"},
            '{16'h5089, 1'b0, "9 latents of 4 bits, half link"},
            '{16'h5899, 1'b1, "10 latents of 3 bits, half link"},
            '{16'h58A9, 1'b0, "11 latents of 3 bits, half link"},
            '{16'h00F9, 1'b1, "16 latents of 6 bits, full link"},
            '{16'h08F9, 1'b1, "16 latents of 5 bits, full link"},
            '{16'h10F9, 1'b1, "16 latents of 4 bits, full link"},
            '{16'h18F9, 1'b1, "16 latents of 3 bits, full link"},
            '{16'h20F9, 1'b1, "16 latents of 2 bits, full link"},
            '{16'h2809, 1'b0, "LATENT_BITS 5, one latent, full link"},
            '{16'h3009, 1'b0, "LATENT_BITS 6, one latent, full link"},
            '{16'h3809, 1'b0, "LATENT_BITS 7, one latent, full link"},
            '{16'h6809, 1'b0, "LATENT_BITS 5, one latent, half link"},
            '{16'h7009, 1'b0, "LATENT_BITS 6, one latent, half link"},
            '{16'h7809, 1'b0, "LATENT_BITS 7, one latent, half link"},
            '{16'hFC1B, 1'b0, "bits 15:11 all set"},
            '{16'h2F03, 1'b0, "LATENT_BITS 5 and stride 1 with four filters"},
            '{16'h40F7, 1'b0, "16 latents of 6 bits on the half link, stride 1 with 8 filters"},
            '{16'hFFFF, 1'b0, "every bit set"}
        };
        reg_write(8'h05, {8'h04});
        reg_write(8'h07, {8'h02});
        foreach (cases[i]) begin
          logic [14:0] held;
          held = cfg.shape;
          check(model_shape_allowed(cases[i].value) == cases[i].taken,
                $sformatf("model disagrees on %s", cases[i].name));
          refused_before = counters[CntRefusedWrites];
          reg_write(8'h52, {cases[i].value[7:0], cases[i].value[15:8]});
          if (cases[i].taken) begin
            check(cfg.shape == cases[i].value[14:0], $sformatf("%s not taken", cases[i].name));
            check(counters[CntRefusedWrites] == refused_before && !sticky[StickyRefused] &&
                    !sticky[StickyShapeRefused], $sformatf("%s refused", cases[i].name));
          end else begin
            check(cfg.shape == held, $sformatf("%s taken", cases[i].name));
            check(counters[CntRefusedWrites] == refused_before + 1, $sformatf(
                  "%s: REFUSED_WRITES %0d, expected %0d", cases[i].name,
                  counters[CntRefusedWrites], refused_before + 1));
            check(sticky[StickyRefused] && sticky[StickyShapeRefused], $sformatf(
                  "%s: REFUSED %0b, SHAPE_REFUSED %0b", cases[i].name, sticky[StickyRefused],
                  sticky[StickyShapeRefused]));
          end
          reg_read(8'h52, 2);
          reg_read(8'h04, 4);
          reg_write(8'h05, {8'h04});
          reg_write(8'h07, {8'h02});
        end
      end

      // random values against the model, read back every time
      for (int i = 0; i < 200; i++) begin
        logic [14:0] held;
        bit taken;
        written = 16'($urandom);
        held = cfg.shape;
        taken = model_shape_allowed(written);
        refused_before = counters[CntRefusedWrites];
        reg_write(8'h52, {written[7:0], written[15:8]});
        check(cfg.shape == (taken ? written[14:0] : held), $sformatf(
              "SHAPE %04h: holds %04h, taken expected %0b", written, cfg.shape, taken));
        check(counters[CntRefusedWrites] == refused_before + (taken ? 0 : 1), $sformatf(
              "SHAPE %04h: REFUSED_WRITES %0d, expected %0d", written,
              counters[CntRefusedWrites], refused_before + (taken ? 0 : 1)));
        reg_read(8'h52, 2);
      end
      reg_read(8'h04, 4);
      reg_write(8'h05, {8'h04});
      reg_write(8'h07, {8'h02});
      reg_write(8'h52, {8'h5A, 8'h03});
      check(cfg.shape == 15'h035A, "SHAPE not written back to 035A");

      // the run state refuses every SHAPE write and flags REFUSED alone
      reg_write(8'h04, {8'hFF, 8'hFF, 8'h00, 8'h03});
      reg_write(8'h02, {8'h01});
      wait_cycles(4);
      check(cfg.run, "run state not entered for the SHAPE writes");
      refused_before = counters[CntRefusedWrites];
      reg_write(8'h52, {8'hFF, 8'h07});
      reg_write(8'h52, {8'h24, 8'h01});
      reg_write(8'h53, {8'h02});
      reg_write(8'h52, {8'h1B, 8'hFC});
      reg_write(8'h52, {8'hF9, 8'h60});
      check(cfg.shape == 15'h035A, "SHAPE written in the run state");
      check(counters[CntRefusedWrites] == refused_before + 5, $sformatf(
            "SHAPE in the run state: REFUSED_WRITES %0d, expected %0d",
            counters[CntRefusedWrites], refused_before + 5));
      check(sticky[StickyRefused] && !sticky[StickyShapeRefused],
            "SHAPE in the run state: REFUSED alone expected");
      reg_read(8'h04, 4);
      reg_read(8'h50, 4);
      reg_write(8'h02, {8'h00});
      reg_write(8'h52, {8'hFF, 8'h07});
      check(cfg.shape == ShapeReset, "SHAPE not written back to its reset value");
    end

    // DEAD_MASK: each row register is taken in the configuration state and read back, and
    // every write in the run state is refused as a setting
    $display("test: dead-channel mask");
    begin
      logic [63:0] mask;
      logic [7:0] data[$];
      int unsigned refused_before;
      mask = {$urandom, $urandom};
      data = {};
      for (int row = 0; row < 8; row++) data.push_back(mask[8*row+:8]);
      refused_before = counters[CntRefusedWrites];
      reg_write(8'h54, data);
      check(cfg.dead_mask == mask, $sformatf("DEAD_MASK holds %h, expected %h", cfg.dead_mask,
                                             mask));
      check(counters[CntRefusedWrites] == refused_before, "DEAD_MASK write counted as refused");
      reg_read(8'h54, 8);
      reg_write(8'h5B, {8'hA5});
      mask[63:56] = 8'hA5;
      check(cfg.dead_mask == mask, "DEAD_MASK7 alone not taken");

      reg_write(8'h04, {8'hFF, 8'hFF, 8'h00, 8'h03});
      reg_write(8'h02, {8'h01});
      wait_cycles(4);
      check(cfg.run, "run state not entered for the DEAD_MASK writes");
      refused_before = counters[CntRefusedWrites];
      reg_write(8'h56, {8'h00, 8'hFF});
      reg_write(8'h54, {8'h3C});
      check(cfg.dead_mask == mask, "DEAD_MASK written in the run state");
      check(counters[CntRefusedWrites] == refused_before + 3, $sformatf(
            "DEAD_MASK in the run state: REFUSED_WRITES %0d, expected %0d",
            counters[CntRefusedWrites], refused_before + 3));
      check(sticky[StickyRefused] && !sticky[StickyShapeRefused] && !sticky[StickyLatencyRefused],
            "DEAD_MASK in the run state: REFUSED alone expected");
      reg_read(8'h54, 8);
      reg_write(8'h02, {8'h00});
      reg_write(8'h54, {8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00});
      check(cfg.dead_mask == '0, "DEAD_MASK not cleared");
    end

    // Score histogram. HIST_SETUP is a setting, HIST_CTRL a command taken in both states,
    // each bank word is read as four bytes latched by its first, and counters 22 to 24 and
    // flags 18 to 20 have their own addresses.
    $display("test: score histogram");
    begin
      logic [6:0] setups[5];
      logic [7:0] data[$];
      int unsigned refused_before;
      int unsigned swaps_before;
      int unsigned model_swaps_before;
      int unsigned counts_before[HistCounters];

      setups = '{7'h00, 7'h7F, 7'h3F, 7'h41, 7'h2A};
      foreach (setups[i]) begin
        refused_before = counters[CntRefusedWrites];
        reg_write(8'h62, {{1'(i % 2), setups[i]}});
        check(cfg.hist_setup == setups[i], $sformatf(
              "HIST_SETUP holds %02h, expected %02h", cfg.hist_setup, setups[i]));
        check(counters[CntRefusedWrites] == refused_before, "HIST_SETUP write counted as refused");
        reg_read(8'h62, 1);
      end
      reg_write(8'h62, {8'hC0});
      check(cfg.hist_setup == 7'h40, "HIST_SETUP not written back to 40");

      swaps_before = hist_swaps_seen;
      model_swaps_before = model.hist_swaps;
      reg_write(8'h63, {8'h01});
      reg_write(8'h63, {8'hFE});
      reg_write(8'h63, {8'hFF});
      reg_read(8'h62, 2);
      check(hist_swaps_seen == swaps_before + 2, $sformatf(
            "%0d swap pulses in the configuration state, expected 2",
            hist_swaps_seen - swaps_before));
      check(model.hist_swaps - model_swaps_before == 2, "model missed a HIST_CTRL write");

      reg_write(8'h04, {8'hFF, 8'hFF, 8'h00, 8'h1F});
      reg_write(8'h02, {8'h01});
      wait_cycles(4);
      check(cfg.run, "run state not entered for the histogram writes");
      refused_before = counters[CntRefusedWrites];
      reg_write(8'h62, {8'h23});
      check(cfg.hist_setup == 7'h40, "HIST_SETUP written in the run state");
      check(counters[CntRefusedWrites] == refused_before + 1, $sformatf(
            "HIST_SETUP in the run state: REFUSED_WRITES %0d, expected %0d",
            counters[CntRefusedWrites], refused_before + 1));
      check(sticky[StickyRefused] && !sticky[StickyShapeRefused] && !sticky[StickyLatencyRefused],
            "HIST_SETUP in the run state: REFUSED alone expected");
      swaps_before = hist_swaps_seen;
      refused_before = counters[CntRefusedWrites];
      reg_write(8'h63, {8'h01});
      reg_write(8'h63, {8'h01, 8'h5A});
      check(hist_swaps_seen == swaps_before + 2, $sformatf(
            "%0d swap pulses in the run state, expected 2", hist_swaps_seen - swaps_before));
      check(counters[CntRefusedWrites] == refused_before, "HIST_CTRL refused in the run state");
      reg_read(8'h62, 3);
      reg_read(8'h04, 4);
      reg_write(8'h02, {8'h00});

      // HIST_SEQ and the values latched with the frozen bank
      hist_seq = 8'hA7;
      hist_last_setup = 7'h2B;
      hist_last_crossing = 12'hC35;
      hist_last_period = 16'h9E1D;
      reg_read(8'h64, 8'h70 - 8'h64);

      // counts at both ends of the range and marked words, then HIST_SEQ and the whole bank
      // in one read
      for (int w = 0; w < HistWords; w++) begin
        hist_count[w] = HistCountWidth'($urandom);
        hist_uncorrectable[w] = (w % 5 == 3);
      end
      hist_count[0] = '1;
      hist_count[1] = '0;
      hist_count[2] = '1;
      hist_uncorrectable[2] = 1'b1;
      hist_uncorrectable[HistExcluded] = 1'b1;
      reg_read_bytes(8'h6F, 1 + 4 * HistWords, data);
      check(data[0] == hist_seq, "HIST_SEQ ahead of the bank");
      for (int w = 0; w < HistWords; w++) begin
        logic [31:0] word;
        word = {data[4+4*w], data[3+4*w], data[2+4*w], data[1+4*w]};
        check(word == {hist_uncorrectable[w], 7'b0, hist_count[w]}, $sformatf(
              "bank word %0d read as %08h, expected %08h", w, word,
              {hist_uncorrectable[w], 7'b0, hist_count[w]}));
      end

      // the first byte latches the word, so a change after it does not reach bytes 1 to 3
      hist_count[9] = 24'h123456;
      hist_uncorrectable[9] = 1'b1;
      reg_read(8'h70 + 4 * 9, 1);
      hist_count[9] = 24'hABCDEF;
      hist_uncorrectable[9] = 1'b0;
      reg_read_bytes(8'h71 + 4 * 9, 3, data);
      check(data.size() == 3 && data[0] == 8'h34 && data[1] == 8'h12 && data[2] == 8'h80,
            "bytes 1 to 3 of HIST_BIN9 not from the word latched by byte 0");
      reg_read(8'h70 + 4 * 9, 4);
      reg_read(8'hF0, 4 + 12 + 2);
      reg_read(8'h1C, 2);

      // counters 22 to 24 beside the others, and sticky flags 18 to 20 in STICKY2
      reg_write(8'h07, {8'h1F});
      foreach (counts_before[i]) counts_before[i] = counters[FirstHistCounter+i];
      pulse_events('{hist_corrected: 1'b1, default: 1'b0}, 3);
      pulse_events('{hist_uncorrectable: 1'b1, default: 1'b0}, 5);
      pulse_events('{hist_parity_hit: 1'b1, default: 1'b0}, 7);
      check(counters[CntHistCorrected] == counts_before[0] + 3 &&
              counters[CntHistUncorrectable] == counts_before[1] + 5 &&
              counters[CntHistParityHits] == counts_before[2] + 7, $sformatf(
            "histogram counters %0d, %0d and %0d", counters[CntHistCorrected],
            counters[CntHistUncorrectable], counters[CntHistParityHits]));
      reg_read(8'h5C, 2 * HistCounters);
      reg_read(8'h48, 8);
      reg_read(8'h07, 1);
      check(sticky[StickyHistCorrected] && sticky[StickyHistUncorrectable] &&
              sticky[StickyHistParity], "histogram flags not set");
      reg_write(8'h07, {8'h08});
      check(sticky[StickyHistCorrected] && !sticky[StickyHistUncorrectable] &&
              sticky[StickyHistParity], "STICKY2 bit 3 did not clear HIST_UNCORRECTABLE alone");
      reg_read(8'h07, 1);
      reg_write(8'h07, {8'h14});
      check(sticky[20:16] == '0, "histogram flags not cleared through STICKY2");
      reg_read(8'h04, 4);
    end

    // TRIG_PAYLOAD takes 0 to 2 in bits 1:0, ignores bits 7:2 and reads them as 0, and
    // refuses 3 in the configuration state with REFUSED alone
    $display("test: trigger payload");
    begin
      logic [7:0] values[9];
      logic [1:0] held;
      int unsigned refused_before;
      int unsigned refusals;

      values = '{8'h01, 8'h02, 8'hFE, 8'h03, 8'h00, 8'hFF, 8'hFD, 8'h7B, 8'h00};
      held = 2'd0;
      refusals = 0;
      foreach (values[i]) begin
        refused_before = counters[CntRefusedWrites];
        reg_write(8'h04, {8'hFF, 8'hFF, 8'h00, 8'h1F});
        reg_write(8'hF4, {values[i]});
        if (values[i][1:0] == 2'd3) begin
          refusals++;
          check(cfg.trig_payload == held, $sformatf(
                "TRIG_PAYLOAD holds %0d after the refused write of %02h, expected %0d",
                cfg.trig_payload, values[i], held));
          check(counters[CntRefusedWrites] == refused_before + 1, $sformatf(
                "TRIG_PAYLOAD write of %02h: REFUSED_WRITES %0d, expected %0d", values[i],
                counters[CntRefusedWrites], refused_before + 1));
          check(sticky[StickyRefused] && !sticky[StickyShapeRefused] &&
                  !sticky[StickyLatencyRefused], $sformatf(
                "TRIG_PAYLOAD write of %02h: REFUSED alone expected", values[i]));
        end else begin
          held = values[i][1:0];
          check(cfg.trig_payload == held, $sformatf(
                "TRIG_PAYLOAD holds %0d after writing %02h", cfg.trig_payload, values[i]));
          check(counters[CntRefusedWrites] == refused_before, $sformatf(
                "TRIG_PAYLOAD write of %02h counted as refused", values[i]));
          check(!sticky[StickyRefused], $sformatf(
                "TRIG_PAYLOAD write of %02h set REFUSED", values[i]));
        end
        reg_read(8'hF4, 1);
        reg_read(8'h20 + 2 * CntRefusedWrites, 2);
      end
      check(refusals == 3, $sformatf("%0d refused TRIG_PAYLOAD writes made", refusals));
      reg_read(8'hF2, 5);

      // refused in the run state with REFUSED alone, from the super cells and whatever the
      // value, 3 included
      reg_write(8'h04, {8'hFF, 8'hFF, 8'h00, 8'h1F});
      reg_write(8'hF4, {8'h02});
      reg_write(8'h02, {8'h01});
      wait_cycles(4);
      check(cfg.run, "run state not entered for the TRIG_PAYLOAD writes");
      for (int i = 0; i < 5; i++) begin
        refused_before = counters[CntRefusedWrites];
        reg_write(8'hF4, {values[i]});
        check(cfg.trig_payload == 2'd2, $sformatf(
              "TRIG_PAYLOAD write of %02h taken in the run state", values[i]));
        check(counters[CntRefusedWrites] == refused_before + 1, $sformatf(
              "TRIG_PAYLOAD in the run state: REFUSED_WRITES %0d, expected %0d",
              counters[CntRefusedWrites], refused_before + 1));
      end
      check(sticky[StickyRefused] && !sticky[StickyShapeRefused] && !sticky[StickyLatencyRefused],
            "TRIG_PAYLOAD in the run state: REFUSED alone expected");
      reg_read(8'hF4, 1);
      reg_read(8'h20 + 2 * CntRefusedWrites, 2);
      reg_write(8'h02, {8'h00});
      reg_write(8'hF4, {8'h00});
      check(cfg.trig_payload == 2'd0, "TRIG_PAYLOAD not written back to 0");
      reg_read(8'h04, 4);
    end

    // wide registers through the snapshot
    $display("test: snapshot");
    reg_write(8'h02, {8'h02});
    pulse_events('{fc_corrected: 1'b1, default: 1'b0}, 255);
    reg_read(8'h20 + 2 * CntFcCorrected, 1);
    pulse_events('{fc_corrected: 1'b1, default: 1'b0}, 1);
    reg_read(8'h20 + 2 * CntFcCorrected + 1, 1);
    reg_read(8'h20 + 2 * CntFcCorrected, 2);
    reg_read(8'h1C, 1);
    snap_crossing = 12'h3C1;
    reg_read(8'h1D, 1);
    reg_read(8'h1C, 4);
    reg_write(8'h10, {8'h23});
    check(cfg.period_len == model.period_len, "PERIOD_LEN changed by its low byte");
    reg_write(8'h11, {8'h01});
    check(cfg.period_len == 12'h123, "PERIOD_LEN not committed with its high byte");
    reg_write(8'h0E, {8'h34, 8'h12});
    check(cfg.prbs_len == 16'h1234, "PRBS_LEN not written");

    // write one to clear
    $display("test: sticky flags");
    pulse_events(
        '{
            tmr_mismatch: 1'b1,
            golden_corrected: 1'b1,
            golden_uncorrectable: 1'b1,
            buffer_corrected: 1'b1,
            buffer_uncorrectable: 1'b1,
            parity_hit: 1'b1,
            suspect_frame: 1'b1,
            fc_corrected: 1'b1,
            framing_error: 1'b1,
            dropped_accept: 1'b1,
            lost_record: 1'b1,
            default: 1'b0
        },
        1);
    pulse_events('{fc_prelock: 1'b1, default: 1'b0}, 1);
    pulse_events('{latency_refused: 1'b1, refused_write: 1'b1, default: 1'b0}, 1);
    reg_read(8'h04, 2);
    reg_write(8'h04, {8'h55, 8'h05});
    reg_read(8'h04, 2);
    @(negedge clk);
    tb_events = '{golden_corrected: 1'b1, default: 1'b0};
    wait_cycles(2);
    sticky_held = 1'b1;
    reg_write(8'h04, {8'hFF, 8'hFF});
    sticky_held = 1'b0;
    check(sticky_clears_held == 1, "write one to clear not seen while the flag was set");
    @(negedge clk);
    tb_events = '0;
    reg_read(8'h04, 2);
    reg_write(8'h04, {8'h02});
    reg_read(8'h04, 2);
    pulse_events(
        '{
            dec_golden_corrected: 1'b1,
            dec_golden_uncorrectable: 1'b1,
            dec_parity_hit: 1'b1,
            default: 1'b0
        },
        3);
    reg_read(8'h04, 4);
    reg_write(8'h05, {8'h40});
    reg_write(8'h07, {8'h01});
    reg_read(8'h04, 4);
    reg_write(8'h05, {8'hFF, 8'h00, 8'hFF});
    reg_read(8'h04, 4);
    reg_read(8'h20 + 2 * CntDecGoldenCorrected, 6);

    // saturation and clear
    $display("test: counters saturate and clear");
    pulse_events('{default: 1'b1}, CounterMax + 5);
    read_counters();
    reg_write(8'h02, {8'h02});
    read_counters();

    // a held counter below saturation, so a clear that lost to the event would show
    pulse_events('{accept: 1'b1, default: 1'b0}, 10);
    @(negedge clk);
    tb_events  = '{accept: 1'b1, default: 1'b0};
    clear_seen = 0;
    fork
      begin
        do @(posedge clk); while (!clear_counters);
        #1 check(counters[CntAccepts] == 0, "an event beat CTRL.CLEAR");
        clear_seen = 1;
      end
    join_none
    reg_write(8'h02, {8'h02});
    wait_cycles(100);
    @(negedge clk);
    tb_events = '0;
    check(clear_seen == 1, "CTRL.CLEAR pulse not seen");
    read_counters();

    // run request waits for the weight store
    $display("test: run request");
    store_hold_busy = 1'b1;
    reg_write(8'h02, {8'h01});
    wait_cycles(50);
    check(!cfg.run, "run state entered with the store busy");
    reg_read(8'h02, 2);
    store_hold_busy = 1'b0;
    wait_cycles(4);
    model.run = 1;
    check(cfg.run, "run state not entered once the store went idle");
    reg_read(8'h02, 2);
    reg_write(8'h02, {8'h00});
    reg_read(8'h02, 2);
    store_hold_busy = 1'b1;
    reg_write(8'h02, {8'h01});
    reg_write(8'h02, {8'h00});
    store_hold_busy = 1'b0;
    wait_cycles(50);
    check(!cfg.run, "cancelled run request still entered the run state");
    reg_read(8'h02, 2);

    // the decoder's store must be idle too
    dec_store_hold_busy = 1'b1;
    reg_write(8'h02, {8'h01});
    wait_cycles(50);
    check(!cfg.run, "run state entered with the decoder's store busy");
    reg_read(8'h02, 2);
    dec_store_hold_busy = 1'b0;
    wait_cycles(4);
    model.run = 1;
    check(cfg.run, "run state not entered once the decoder's store went idle");
    reg_write(8'h02, {8'h00});

    // with the decoder enabled, the run state waits for its store's sweep
    $display("test: run request waits for the decoder's sweep");
    reg_write(8'h06, {8'h04});
    check(cfg.anomaly_mode == 4'h4, "ANOMALY_MODE not written");
    reg_write(8'h02, {8'h01});
    reg_read(8'h02, 2);
    check(!dec_swept && !cfg.run, "run state entered before the decoder's sweep");
    wait (dec_swept);
    wait_cycles(3);
    model.run = 1;
    check(cfg.run, "run state not entered after the decoder's sweep");
    reg_read(8'h02, 2);
    reg_write(8'h06, {8'h01});
    check(cfg.anomaly_mode == 4'h4, "ANOMALY_MODE changed in the run state");
    reg_write(8'h02, {8'h00});
    reg_write(8'h02, {8'h01});
    check(cfg.run, "run state not entered at once with the sweep done");
    reg_write(8'h02, {8'h00});
    reg_write(8'h06, {8'h00});
    wait_cycles(2);
    reg_read(8'h02, 2);
    reg_write(8'h02, {8'h01});
    check(cfg.run, "run state not entered with the decoder disabled");
    reg_write(8'h02, {8'h00});

    // A run request already waiting on the store when ANOMALY_MODE is written. The store goes
    // idle in the very cycle of the mode write, and the request must still wait for the sweep.
    store_hold_busy = 1'b1;
    reg_write(8'h02, {8'h01});
    release_on_mode_write = 1'b1;
    reg_write(8'h06, {8'h08});
    check(!release_on_mode_write && !store_hold_busy, "store not released on the mode write");
    wait_cycles(20);
    check(!cfg.run, "run state entered with a mode write ahead of the decoder's sweep");
    reg_read(8'h02, 2);
    wait (dec_swept);
    wait_cycles(3);
    model.run = 1;
    check(cfg.run, "waiting run request not taken after the decoder's sweep");
    reg_read(8'h02, 2);
    reg_write(8'h02, {8'h00});
    reg_write(8'h06, {8'h00});

    // parameter streaming in one transfer
    $display("test: parameter loads");
    bytes = {8'd200, 8'd0};
    for (int i = 0; i < 8; i++) bytes.push_back(8'($urandom));
    for (int i = 0; i < 16; i++) bytes.push_back(8'($urandom));
    reg_write(8'h14, bytes);
    check_loads();
    reg_read(8'h14, 2);
    bytes = {8'(2369), 8'(2369 >> 8)};
    for (int i = 0; i < 12; i++) bytes.push_back(8'($urandom));
    reg_write(8'h14, bytes);
    check_loads();
    check_all_registers();

    // readback streaming through the pointer wrap
    $display("test: readback");
    for (int start = 196; start < 2372; start += 1088) begin
      i2c_start();
      i2c_write_byte({TargetAddr, 1'b0}, ack);
      i2c_write_byte(8'h14, ack);
      model.pointer = 8'h14;
      check(ack, "readback pointer not acknowledged");
      i2c_write_byte(8'(start), ack);
      check(ack, "PARAM_ADDR low byte not acknowledged");
      model_write(8'h14, 8'(start));
      model.pointer = 8'h15;
      i2c_write_byte(8'(start >> 8), ack);
      check(ack, "PARAM_ADDR high byte not acknowledged");
      model_write(8'h15, 8'(start >> 8));
      model.pointer = 8'h16;
      read_bytes(24, bytes);
      i2c_stop();
    end
    reg_write(8'h14, {8'd100, 8'd0});
    reg_read(8'h18, 1);
    reg_write(8'h14, {8'(2370), 8'(2370 >> 8)});
    reg_read(8'h16, 10);
    reg_read(8'h18, 1);
    reg_write(8'h14, {8'(DecBase + 2), 8'((DecBase + 2) >> 8)});
    reg_read(8'h16, 12);
    reg_read(8'h18, 1);

    // A slow store answers an older readback after the other store, or a zero, has answered
    // the newest one. The old answer must never land.
    $display("test: readbacks answered out of order");
    for (int k = 0; k < 4; k++) begin
      int unsigned slow_addr;
      int unsigned fast_addr;
      if (k % 2 == 0) begin
        dec_readback_min = 8000;
        slow_addr = DecBase + $urandom_range(0, DecParamWords - 1);
        fast_addr = $urandom_range(0, ParamLast);
      end else begin
        readback_min = 8000;
        slow_addr = $urandom_range(0, ParamLast);
        fast_addr = DecBase + $urandom_range(0, DecParamWords - 1);
      end
      if (k >= 2) fast_addr = DecLast + 1 + $urandom_range(0, 100);
      reg_write(8'h14, {8'(slow_addr), 8'(slow_addr >> 8)});
      readback_min = 0;
      dec_readback_min = 0;
      check(readbacks.size() + dec_readbacks.size() == 1, "slow readback not outstanding");
      reg_write(8'h14, {8'(fast_addr), 8'(fast_addr >> 8)});
      wait_cycles(100);
      check(readbacks.size() + dec_readbacks.size() == 1, "slow readback answered too early");
      reg_read(8'h18, 1);
      wait (readbacks.size() == 0 && dec_readbacks.size() == 0);
      wait_cycles(4);
      reg_read(8'h18, 1);
      reg_read(8'h16, 2);
      reg_read(8'h18, 1);
    end
    readback_delay = 58;
    dec_readback_delay = 40;

    // zero hold time with skew at 1 Mbit/s
    for (int k = 0; k < 3; k++) begin
      scl_delay = (k == 1) ? ClkPeriod : 0.0;
      sda_delay = (k == 2) ? ClkPeriod : 0.0;
      $display("test: zero hold, scl delay %0.3f ns, sda delay %0.3f ns", scl_delay, sda_delay);
      set_rate(1000);
      write_all_settings();
      reg_write(8'h14, {8'd0, 8'd4, 8'h11, 8'h22, 8'h33, 8'h44});
      check_loads();
      reg_write(8'h14, {8'd0, 8'd4});
      reg_read(8'h16, 4);
    end
    scl_delay = 0.0;
    sda_delay = 0.0;

    // glitches under 50 ns
    $display("test: glitches");
    glitches = 1'b1;
    foreach (Rates[k]) begin
      set_rate(Rates[k]);
      write_all_settings();
      reg_write(8'h14, {8'd50, 8'd0, 8'h5A, 8'hA5});
      check_loads();
    end
    glitches = 1'b0;
    check(glitch_count > 1000, "too few glitches injected");

    // upsets during transfers and on a state change
    $display("test: upsets");
    set_rate(1000);
    fork
      // counters move with the upsets, so they are read only afterwards
      begin
        reg_write(8'h08, {8'd200, 8'd1, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6, 8'd7, 8'd8, 8'd9});
        reg_read(8'h08, 14);
        reg_write(8'h14, {8'd60, 8'd0, 8'h0F, 8'hF0, 8'h1E, 8'hE1});
        check_loads();
        reg_write(8'h14, {8'd60, 8'd0});
        reg_read(8'h16, 4);
      end
      begin
        for (int i = 0; i < 200; i++) begin
          wait_cycles($urandom_range(20, 400));
          upset(i % UpsetSites);
        end
      end
    join
    store_hold_busy = 1'b1;
    reg_write(8'h02, {8'h01});
    @(negedge clk);
    store_hold_busy = 1'b0;
    upset(0);
    wait_cycles(4);
    model.run = 1;
    check(cfg.run, "run state lost to an upset on its entry");
    wait_cycles(4);
    upset(0);
    wait_cycles(4);
    check(cfg.run, "run state lost to an upset");
    reg_write(8'h02, {8'h00});
    check_all_registers();
    check(upsets == 202, "upsets not all injected");

    // other addresses
    $display("test: other addresses");
    set_rate(1000);
    foreach (OtherAddrs[k]) begin
      automatic logic [6:0] other = OtherAddrs[k];
      i2c_start();
      i2c_write_byte({other, 1'b0}, ack);
      check(!ack, "other address acknowledged");
      i2c_write_byte(8'h08, ack);
      check(!ack, "pointer to other address acknowledged");
      i2c_write_byte(8'd77, ack);
      i2c_stop();
      i2c_start();
      i2c_write_byte({other, 1'b1}, ack);
      check(!ack, "read of other address acknowledged");
      i2c_stop();
    end
    check_all_registers();

    // reset in mid-transfer
    $display("test: reset in mid-transfer");
    fork
      begin
        i2c_start();
        i2c_write_byte({TargetAddr, 1'b0}, ack);
        i2c_write_byte(8'h08, ack);
        for (int i = 0; i < 6; i++) i2c_write_byte(8'd40 + 8'(i), ack);
        i2c_stop();
      end
      begin
        #(25 * 1000);
        reset_block(3);
      end
    join
    check_all_registers();
    fork
      begin
        i2c_start();
        i2c_write_byte({TargetAddr, 1'b0}, ack);
        i2c_write_byte(8'h00, ack);
        model.pointer = 8'h00;
        i2c_start();
        i2c_write_byte({TargetAddr, 1'b1}, ack);
        for (int i = 0; i < 40; i++) i2c_read_byte(bytes[0], 1'b1);
        i2c_read_byte(bytes[0], 1'b0);
        i2c_stop();
      end
      begin
        #(40 * 1000);
        @(posedge clk iff sda_oe);
        #3;
        reset_block(2);
      end
    join
    check_all_registers();
    write_all_settings();

    // WATCHDOG: a setting in bits 4:0, state in bits 6:5
    $display("test: watchdog register");
    begin
      int unsigned refused_before;
      reg_read(8'h6E, 1);
      refused_before = counters[CntRefusedWrites];
      reg_write(8'h6E, {8'hE0});
      check(cfg.watchdog == 5'h00, "WATCHDOG not cleared by 0xE0");
      reg_read(8'h6E, 1);
      reg_write(8'h6E, {8'h15});
      check(cfg.watchdog == 5'h15, "WATCHDOG not written to 0x15");
      check(counters[CntRefusedWrites] == refused_before, "WATCHDOG write counted as refused");
      for (int i = 0; i < 8; i++) begin
        wd_status.unsync = i[0];
        wd_status.restoring = i[2:1];
        reg_read(8'h6E, 1);
      end
      wd_status = '0;
      reg_write(8'h02, {8'h01});
      wait_cycles(4);
      check(cfg.run, "run state not entered for the WATCHDOG writes");
      reg_write(8'h6E, {8'h0A});
      reg_write(8'h6D, {8'h00, 8'h1F});
      check(cfg.watchdog == 5'h15, "WATCHDOG written in the run state");
      check(counters[CntRefusedWrites] == refused_before + 2, $sformatf(
            "WATCHDOG in the run state: REFUSED_WRITES %0d, expected %0d",
            counters[CntRefusedWrites], refused_before + 2));
      reg_read(8'h04, 2);
      reg_read(8'h6E, 1);
      reg_write(8'h02, {8'h00});
      reg_write(8'h6E, {8'h1F});
      check(cfg.watchdog == WatchdogReset, "WATCHDOG not written back to 0x1F");
    end

    // flags 21 to 25 in STICKY2 and STICKY3, counters 25 and 26 at 0x6A
    $display("test: watchdog flags and counters");
    begin
      int unsigned counts_start[NumCounters];
      reg_write(8'h07, {8'hFF});
      reg_write(8'h65, {8'hFF});
      check(sticky[NumSticky-1:16] == '0, "flags 16 to 25 not cleared");
      foreach (counts_start[i]) counts_start[i] = counters[i];
      pulse_events('{sefi_recovery: 1'b1, default: 1'b0}, 3);
      pulse_events('{i2c_timeout: 1'b1, default: 1'b0}, 2);
      check(counters[CntSefiRecoveries] == counts_start[CntSefiRecoveries] + 3 &&
              counters[CntI2cTimeouts] == counts_start[CntI2cTimeouts] + 2, $sformatf(
            "SEFI_RECOVERIES %0d, I2C_TIMEOUTS %0d", counters[CntSefiRecoveries],
            counters[CntI2cTimeouts]));
      check(sticky[StickyWdI2c] && sticky[NumSticky-2:16] == '0,
            "I2C_TIMEOUTS events set other flags than WD_I2C");
      reg_read(8'h6A, 4);
      reg_read(8'h65, 1);
      reg_read(8'h07, 1);
      pulse_events('{wd_frame: 1'b1, default: 1'b0}, 1);
      pulse_events('{wd_lock: 1'b1, default: 1'b0}, 2);
      pulse_events('{wd_scrub: 1'b1, default: 1'b0}, 1);
      pulse_events('{wd_readout: 1'b1, default: 1'b0}, 1);
      check(sticky[StickyWdFrame] && sticky[StickyWdLock] && sticky[StickyWdScrub] &&
              sticky[StickyWdReadout], "trip flags not set");
      foreach (counts_start[i]) begin
        if (i != CntSefiRecoveries && i != CntI2cTimeouts)
          check(counters[i] == counts_start[i], $sformatf("counter %0d moved with a trip flag", i));
      end
      reg_read(8'h04, 4);
      reg_read(8'h64, 2);
      reg_write(8'h07, {8'h20});
      check(!sticky[StickyWdFrame] && sticky[StickyWdLock], "STICKY2 bit 5 did not clear WD_FRAME alone");
      reg_write(8'h65, {8'h01});
      check(!sticky[StickyWdReadout] && sticky[StickyWdI2c], "STICKY3 bit 0 did not clear WD_READOUT alone");
      reg_read(8'h07, 1);
      reg_read(8'h65, 1);
      reg_write(8'h65, {8'hFE});
      check(!sticky[StickyWdI2c], "STICKY3 bit 1 did not clear WD_I2C");
      reg_write(8'h07, {8'hC0});
      check(sticky[NumSticky-1:16] == '0, "watchdog flags not all cleared");
      reg_read(8'h04, 4);
      reg_read(8'h64, 2);
      reg_write(8'h02, {8'h02});
      check(counters[CntSefiRecoveries] == 0 && counters[CntI2cTimeouts] == 0,
            "counters 25 and 26 not cleared by CTRL.CLEAR");
      read_counters();
    end

    // the run state waits while an enabled store is restoring, and is kept once entered
    $display("test: run request waits for restoring stores");
    wd_status.restoring = 2'b01;
    reg_write(8'h02, {8'h01});
    wait_cycles(50);
    check(!cfg.run, "run state entered with the encoder's store restoring");
    reg_read(8'h02, 2);
    reg_read(8'h6E, 1);
    wd_status.restoring = 2'b00;
    wait_cycles(4);
    model.run = 1;
    check(cfg.run, "run state not entered once the store was restored");
    reg_read(8'h02, 2);
    reg_write(8'h02, {8'h00});
    wd_status.restoring = 2'b10;
    reg_write(8'h02, {8'h01});
    wait_cycles(4);
    check(cfg.run, "a disabled decoder's store held the run state back");
    reg_write(8'h02, {8'h00});
    reg_write(8'h06, {8'h04});
    wait (dec_swept);
    reg_write(8'h02, {8'h01});
    wait_cycles(50);
    check(!cfg.run, "run state entered with the enabled decoder's store restoring");
    reg_read(8'h02, 2);
    wd_status.restoring = 2'b00;
    wait_cycles(4);
    model.run = 1;
    check(cfg.run, "run state not entered once the decoder's store was restored");
    wd_status.restoring = 2'b11;
    wait_cycles(20);
    check(cfg.run, "a store recovery left the run state");
    reg_read(8'h02, 2);
    wd_status.restoring = 2'b00;
    reg_write(8'h02, {8'h00});

    // A run request waiting on its last condition while a load is written. The run state
    // must not begin while the load is on its way to a store, and begins once the store has
    // copied and written it. A load whose high byte comes after the entry is refused.
    $display("test: run entry around a load");
    set_rate(1000);
    reg_write(8'h06, {8'h04});
    wait (dec_swept);
    for (int decoder_on = 1; decoder_on >= 0; decoder_on--) begin
      if (!decoder_on) reg_write(8'h06, {8'h00});
      for (int decoder = 0; decoder < 2; decoder++) begin
        int unsigned base;
        base = decoder ? DecBase : 2317;
        reg_write(8'h14, {8'(base), 8'(base >> 8)});
        for (int i = 0; i < 5; i++) begin
          entry_wait_e wait_on;
          wait_on = entry_wait_e'(i);
          if ((wait_on inside {WaitSweep, WaitDecoderRestoring}) != decoder_on) continue;
          for (int offset = -1; offset <= 1; offset++) begin
            run_entry_case(wait_on, decoder, offset, 1'b0);
          end
          run_entry_case(wait_on, decoder, 2, 1'b1);
        end
        reg_read(8'h14, 2);
      end
    end
    reg_read(8'h04, 2);
    reg_read(8'h20 + 2 * 13, 2);

    // A store that does not take a request: the request stays on its port, a further load
    // is refused and a readback is not made, and the store then takes it once.
    $display("test: requests held until the store takes them");
    for (int decoder = 0; decoder < 2; decoder++) begin
      int unsigned base;
      int unsigned held_cycles;
      int unsigned taken_before;
      bz_ws_req_t first;
      bit changed;
      base = decoder ? DecBase + 300 : 300;
      reg_write(8'h14, {8'(base), 8'(base >> 8)});
      reg_read(8'h18, 1);
      if (decoder) begin
        dec_store_ready = 1'b0;
      end else begin
        store_ready = 1'b0;
      end
      taken_before = loads_taken;
      reg_write(8'h16, {8'hA5, 8'h5A});
      first = decoder ? dec_ws_req : ws_req;
      check(first.valid && first.write && first.data == 16'h5AA5, "load not on its port");
      if (decoder) model.dec_ws_waiting = 1'b1;
      else model.ws_waiting = 1'b1;
      reg_write(8'h16, {8'h11, 8'h22});
      reg_read(8'h14, 4);
      reg_read(8'h18, 1);
      check(loads_taken == taken_before, "load taken while the store was not ready");
      held_cycles = 0;
      changed = 1'b0;
      repeat (200) begin
        @(negedge clk);
        if ((decoder ? dec_ws_req : ws_req) != first) changed = 1'b1;
        held_cycles++;
      end
      check(!changed, "held request changed before its store took it");
      if (decoder) begin
        dec_store_ready = 1'b1;
        model.dec_ws_waiting = 1'b0;
      end else begin
        store_ready = 1'b1;
        model.ws_waiting = 1'b0;
      end
      wait_cycles(3);
      @(negedge clk);
      check(!ws_req.valid && !dec_ws_req.valid, "request still on its port after the take");
      check(loads_taken == taken_before + 1, $sformatf("%0d loads taken for one held",
                                                       loads_taken - taken_before));
      check_loads();
      reg_read(8'h14, 4);
      reg_read(8'h18, 1);
      reg_read(8'h04, 2);
    end

    // stores that take requests on random cycles lose and repeat nothing
    $display("test: loads and readbacks with stores taking on random cycles");
    random_ready = 1'b1;
    for (int decoder = 0; decoder < 2; decoder++) begin
      int unsigned base;
      base = decoder ? DecBase + 1000 : 1000;
      bytes = {8'(base), 8'(base >> 8)};
      for (int i = 0; i < 24; i++) bytes.push_back(8'($urandom));
      reg_write(8'h14, bytes);
      check_loads();
      reg_write(8'h14, {8'(base), 8'(base >> 8)});
      reg_read(8'h16, 24);
      reg_read(8'h18, 1);
    end
    random_ready = 1'b0;

    // A readback whose answer a store recovery loses: PARAM_STATUS bit 1 stays clear until
    // the next readback completes, and later readbacks and loads are not held up.
    $display("test: a readback lost to a store recovery");
    for (int decoder = 0; decoder < 2; decoder++) begin
      int unsigned lost_addr;
      int unsigned next_addr;
      logic [15:0] readback_before;
      bit uncorrectable_before;
      lost_addr = decoder ? DecBase + 40 : 40;
      next_addr = decoder ? DecBase + 41 : 41;
      readback_before = model.readback;
      uncorrectable_before = model.readback_uncorrectable;
      if (decoder) dec_readback_min = 20000;
      else readback_min = 20000;
      reg_write(8'h14, {8'(lost_addr), 8'(lost_addr >> 8)});
      readback_min = 0;
      dec_readback_min = 0;
      check(readbacks.size() + dec_readbacks.size() == 1, "stimulus: readback not in flight");
      readbacks.delete();
      dec_readbacks.delete();
      last_due = cycle;
      dec_last_due = cycle;
      wd_status.restoring = decoder ? 2'b10 : 2'b01;
      wait_cycles(8);
      wd_status.restoring = 2'b00;
      model.readback = readback_before;
      model.readback_uncorrectable = uncorrectable_before;
      model.readback_valid = 1'b0;
      reg_read(8'h18, 1);
      reg_read(8'h16, 2);
      reg_write(8'h14, {8'(next_addr), 8'(next_addr >> 8), 8'h3C, 8'hC3});
      check_loads();
      reg_read(8'h18, 1);
      reg_read(8'h14, 6);
    end

    // a recovery while the store still owes an answer keeps the count, so the answer lands
    for (int decoder = 0; decoder < 2; decoder++) begin
      int unsigned addr;
      addr = decoder ? DecBase + 50 : 50;
      if (decoder) begin
        dec_readback_min = 3000;
        dec_store_hold_busy = 1'b1;
      end else begin
        readback_min = 3000;
        store_hold_busy = 1'b1;
      end
      reg_write(8'h14, {8'(addr), 8'(addr >> 8)});
      readback_min = 0;
      dec_readback_min = 0;
      check(readbacks.size() + dec_readbacks.size() == 1, "stimulus: readback not in flight");
      wd_status.restoring = decoder ? 2'b10 : 2'b01;
      wait_cycles(8);
      wd_status.restoring = 2'b00;
      wait (readbacks.size() == 0 && dec_readbacks.size() == 0);
      wait_cycles(4);
      store_hold_busy = 1'b0;
      dec_store_hold_busy = 1'b0;
      reg_read(8'h18, 1);
      reg_read(8'h16, 2);
    end

    // The target's own reset in the address byte, a written byte, a read byte with SDA
    // low and an acknowledge: SDA is released, no request is made during the reset, bytes
    // already written stay written, the staged byte stays staged and the next START is
    // answered.
    $display("test: I2C target reset in mid-transfer");
    set_rate(1000);
    reg_write(8'h08, {8'h40});
    reg_write(8'h0E, {8'hC3});
    begin
      bit acks[5];
      logic [7:0] first_byte;
      logic [7:0] second_byte;
      logic [7:0] latency_before;

      latency_before = cfg.latency;
      fork
        begin
          i2c_start();
          i2c_write_byte({TargetAddr, 1'b0}, acks[0]);
          i2c_write_byte(8'h08, acks[1]);
          i2c_write_byte(8'd77, acks[2]);
          i2c_stop();
        end
        begin
          @(posedge clk iff (u_i2c.state_q.mode == 3'd1 && u_i2c.state_q.bit_count == 4'd4));
          i2c_recover();
        end
      join
      check(!acks[0] && !acks[1] && !acks[2], "transfer acknowledged after a reset in its address");
      check(cfg.latency == latency_before, "write made after a reset in the address byte");
      reg_read(8'h08, 1);

      fork
        begin
          i2c_start();
          i2c_write_byte({TargetAddr, 1'b0}, acks[0]);
          i2c_write_byte(8'h09, acks[1]);
          i2c_write_byte(8'h11, acks[2]);
          i2c_write_byte(8'h12, acks[3]);
          i2c_write_byte(8'h13, acks[4]);
          i2c_stop();
        end
        begin
          @(posedge clk iff (u_i2c.state_q.mode == 3'd3 && u_i2c.state_q.pointer == 8'h0A &&
                             u_i2c.state_q.bit_count == 4'd3));
          i2c_recover();
        end
      join
      model_write(8'h09, 8'h11);
      check(acks[0] && acks[1] && acks[2] && !acks[3] && !acks[4], $sformatf(
            "acknowledges %0b%0b%0b%0b%0b around a reset in a written byte", acks[0], acks[1],
            acks[2], acks[3], acks[4]));
      check(cfg.act_shift == 5'h11 && cfg.conv_shift == model.conv_shift,
            "bytes around a reset in a written byte");
      reg_read(8'h08, 4);

      fork
        begin
          i2c_start();
          i2c_write_byte({TargetAddr, 1'b0}, acks[0]);
          i2c_write_byte(8'h08, acks[1]);
          i2c_start();
          i2c_write_byte({TargetAddr, 1'b1}, acks[2]);
          i2c_read_byte(first_byte, 1'b1);
          i2c_read_byte(second_byte, 1'b0);
          i2c_stop();
        end
        begin
          @(posedge clk iff (sda_oe && u_i2c.state_q.mode == 3'd4 && u_i2c.state_q.ack == 2'd0));
          wait_cycles(3);
          check(sda_oe, "stimulus: target no longer driving SDA low");
          i2c_recover();
        end
      join
      check(acks[0] && acks[1] && acks[2], "read transfer not acknowledged before the reset");
      check(first_byte == 8'hFF && second_byte == 8'hFF, $sformatf(
            "bytes %02h %02h read from a target reset while driving SDA low", first_byte,
            second_byte));
      reg_read(8'h08, 2);

      fork
        begin
          i2c_start();
          i2c_write_byte({TargetAddr, 1'b0}, acks[0]);
          i2c_write_byte(8'h0D, acks[1]);
          i2c_write_byte(8'h66, acks[2]);
          i2c_stop();
        end
        begin
          @(posedge clk iff (sda_oe && u_i2c.state_q.ack == 2'd1 && u_i2c.state_q.mode == 3'd2));
          i2c_recover();
        end
      join
      check(!acks[0], "address acknowledged by a target reset in its acknowledge");
      check(cfg.align_len == model.align_len, "write made after a reset in the address acknowledge");

      fork
        begin
          i2c_start();
          i2c_write_byte({TargetAddr, 1'b0}, acks[0]);
          i2c_write_byte(8'h0D, acks[1]);
          i2c_write_byte(8'h5A, acks[2]);
          i2c_write_byte(8'h77, acks[3]);
          i2c_stop();
        end
        begin
          @(posedge clk iff (sda_oe && u_i2c.state_q.ack == 2'd1 && u_i2c.state_q.pointer == 8'h0E));
          i2c_recover();
        end
      join
      model_write(8'h0D, 8'h5A);
      check(acks[0] && acks[1] && !acks[2] && !acks[3], $sformatf(
            "acknowledges %0b%0b%0b%0b around a reset in a data acknowledge", acks[0], acks[1],
            acks[2], acks[3]));
      check(cfg.align_len == 8'h5A && cfg.prbs_len == model.prbs_len,
            "byte acknowledged by a reset target not written once");
      reg_write(8'h0F, {8'h5A});
      check(cfg.prbs_len == 16'h5AC3, "staged low byte lost to a reset of the target");
      check_all_registers();
    end

    // a reset in the high byte of a wide write leaves the register alone and the low byte staged
    $display("test: I2C target reset in the high byte of a wide write");
    for (int param = 0; param < 2; param++) begin
      bit acks[4];
      logic [7:0] low_addr;
      low_addr = param ? 8'h16 : 8'h0E;
      if (param) reg_write(8'h14, {8'hC8, 8'h00});
      fork
        begin
          i2c_start();
          i2c_write_byte({TargetAddr, 1'b0}, acks[0]);
          i2c_write_byte(low_addr, acks[1]);
          i2c_write_byte(8'h77, acks[2]);
          i2c_write_byte(8'h99, acks[3]);
          i2c_stop();
        end
        begin
          @(posedge clk iff (u_i2c.state_q.mode == 3'd3 && u_i2c.state_q.ack == 2'd0 &&
                             u_i2c.state_q.pointer == low_addr + 8'd1 &&
                             u_i2c.state_q.bit_count == 4'd5));
          i2c_recover();
        end
      join
      model_write(low_addr, 8'h77);
      check(acks[0] && acks[1] && acks[2] && !acks[3], $sformatf(
            "acknowledges %0b%0b%0b%0b around a reset in a high byte", acks[0], acks[1], acks[2],
            acks[3]));
      check(cfg.prbs_len == model.prbs_len, "PRBS_LEN written by half a wide write");
      check_loads();
      check_all_registers();
      reg_write(low_addr + 8'd1, {8'h3E});
      check_loads();
      if (!param) check(cfg.prbs_len == 16'h3E77, "low byte staged before a reset of the target lost");
      check_all_registers();
    end

    // A controller that stops in a read while the target drives a 0 leaves SDA low with SCL
    // high. No START or STOP can form, so only the target's reset frees the bus.
    $display("test: I2C target holding SDA for a stopped controller");
    begin
      bit acks[3];
      int unsigned held;
      i2c_start();
      i2c_write_byte({TargetAddr, 1'b0}, acks[0]);
      i2c_write_byte(8'h01, acks[1]);
      i2c_start();
      i2c_write_byte({TargetAddr, 1'b1}, acks[2]);
      check(acks[0] && acks[1] && acks[2], "read of VERSION not acknowledged");
      #(t_low);
      check(sda_oe && !sda_line, "stimulus: target not driving bit 7 of VERSION");
      scl_drive = 1'b1;
      held = 0;
      repeat (5000) begin
        @(negedge clk);
        if (sda_oe && !sda_line) held++;
      end
      check(held == 5000, $sformatf("SDA held low in %0d of 5000 cycles", held));
      i2c_recover();
      @(negedge clk);
      check(!sda_oe && sda_line, "SDA not released by the target's reset");
      check_all_registers();
    end

    // Two copies of the SDA drive upset at an idle bus. The target's own falling SDA forms a
    // START, which releases the line, and the rising SDA then forms a STOP. Its checks of
    // normal operation are off meanwhile.
    $display("test: I2C target SDA drive upset at an idle bus");
    begin
      int unsigned held;
      $assertoff(0, u_i2c);
      @(negedge clk);
      u_i2c.u_state.g_copy[0].value_q[$bits(bz_reg_req_t)] = 1'b1;
      u_i2c.u_state.g_copy[2].value_q[$bits(bz_reg_req_t)] = 1'b1;
      upset_armed = 1'b1;
      upsets++;
      held = 0;
      repeat (200) begin
        @(negedge clk);
        if (sda_oe) held++;
      end
      check(held > 0 && held <= 32 && !sda_oe && sda_line, $sformatf(
            "upset SDA drive held for %0d cycles", held));
      check(u_i2c.state_q.mode == 3'd0, "target not idle after its own START and STOP");
      $display("upset SDA drive released after %0d cycles", held);
      $asserton(0, u_i2c);
      check_all_registers();
    end

    wait_cycles(10);
    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

endmodule
