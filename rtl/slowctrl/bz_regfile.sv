module bz_regfile
  import bz_pkg::*;
#(
    parameter type reg_req_t = bz_reg_req_t,
    parameter type reg_rsp_t = bz_reg_rsp_t,
    parameter type ws_req_t = bz_ws_req_t,
    parameter type ws_rsp_t = bz_ws_rsp_t,
    parameter type ws_status_t = bz_ws_status_t
) (
    input  logic                                                clk_i,
    input  logic          [              2:0]                   rst_ni,
    input  reg_req_t                                            reg_req_i,
    output reg_rsp_t                                            reg_rsp_o,
    output bz_cfg_t                                             cfg_o,
    output ws_req_t                                             ws_req_o,
    input  ws_rsp_t                                             ws_rsp_i,
    input  ws_status_t                                          ws_status_i,
    output ws_req_t                                             dec_ws_req_o,
    input  ws_rsp_t                                             dec_ws_rsp_i,
    input  ws_status_t                                          dec_ws_status_i,
    input  bz_wd_status_t                                       wd_status_i,
    input  logic                                                locked_i,
    input  logic                                                throttle_i,
    input  logic                                                training_i,
    input  logic          [CrossingWidth-1:0]                   snap_crossing_i,
    input  logic          [  PeriodWidth-1:0]                   snap_period_i,
    input  logic          [  NumCounters-1:0][CounterWidth-1:0] counters_i,
    input  logic          [    NumSticky-1:0]                   sticky_i,
    output logic                                                clear_counters_o,
    output logic          [    NumSticky-1:0]                   sticky_clear_o,
    output bz_hist_req_t                                        hist_req_o,
    input  bz_hist_rsp_t                                        hist_rsp_i,
    output bz_events_t                                          events_o
);

  localparam int unsigned WideWidth = 2 * RegDataWidth;
  localparam int unsigned HistRegBytes = 4;
  localparam int unsigned HistRegWidth = HistRegBytes * RegDataWidth;
  localparam int unsigned SnapshotBytes = HistRegBytes - 1;
  localparam logic [ParamAddrWidth-1:0] ParamLastAddr = ParamAddrWidth'(ParamWords - 1);
  localparam logic [ParamAddrWidth-1:0] DecParamLastAddr = ParamAddrWidth'(DecParamWords - 1);
  localparam logic [RegAddrWidth-1:0] RegCounterLast =
      RegCounterBase + RegAddrWidth'(2 * FirstHistCounter - 1);
  localparam logic [RegAddrWidth-1:0] RegHistCounterLast =
      RegHistCounterBase + RegAddrWidth'(2 * (FirstWdCounter - FirstHistCounter) - 1);
  localparam logic [RegAddrWidth-1:0] RegWdCounterLast =
      RegWdCounterBase + RegAddrWidth'(2 * (NumCounters - FirstWdCounter) - 1);
  localparam int unsigned CtrlRunBit = 0;
  localparam int unsigned CtrlClearBit = 1;
  localparam int unsigned BadAddrValidBit = 15;
  localparam int unsigned AnomalyModeWidth = 2 * NumThresholds;
  localparam int unsigned OutstandingWidth = 2;
  localparam int unsigned CounterIndexWidth = $clog2(NumCounters);

  typedef logic [RegDataWidth-1:0] reg_byte_t;
  typedef logic [WideWidth-1:0] reg_wide_t;
  typedef logic [SnapshotBytes-1:0][RegDataWidth-1:0] snapshot_t;
  typedef logic [ParamSpaceWidth-1:0] space_addr_t;
  typedef logic [ParamAddrWidth-1:0] store_addr_t;

  typedef enum logic {
    StoreEncoder = 1'b0,
    StoreDecoder = 1'b1
  } store_e;

  // the parameter space holds each store's words from the start of its half
  function automatic logic in_space(input space_addr_t space_addr);
    store_addr_t local_addr;
    local_addr = space_addr[ParamAddrWidth-1:0];
    return space_addr[ParamStoreBit] ? local_addr <= DecParamLastAddr : local_addr <= ParamLastAddr;
  endfunction

  // settings and state
  localparam bz_cfg_t CfgReset = '{
      run: 1'b0,
      latency: LatencyReset,
      act_shift: ActShiftReset,
      conv_shift: ConvShiftReset,
      dense_shift: DenseShiftReset,
      esum_shift: EsumShiftReset,
      align_len: AlignLenReset,
      prbs_len: PrbsLenReset,
      period_len: PeriodLenReset,
      anomaly_mode: '0,
      dec_dense_shift: DecDenseShiftReset,
      dec_conv_shift: DecConvShiftReset,
      shape: ShapeReset,
      dead_mask: '0,
      hist_setup: HistSetupReset,
      watchdog: WatchdogReset,
      trig_payload: PayloadLatents
  };

  // Parameter address and readback register. Each store answers its own readbacks in
  // order, so a response lands only when it is the last one outstanding from the store that
  // the newest readback went to.
  typedef struct packed {
    space_addr_t addr;
    logic [ParamDataWidth-1:0] readback;
    logic readback_uncorrectable;
    logic readback_valid;
    logic readback_expected;
    store_e readback_store;
    logic [OutstandingWidth-1:0] outstanding;
    logic [OutstandingWidth-1:0] dec_outstanding;
  } param_state_t;

  // bus side: staging, snapshot and output pulses
  typedef struct packed {
    logic run_request;
    reg_byte_t staging;
    snapshot_t snapshot;
    reg_rsp_t rsp;
    ws_req_t ws_req;
    ws_req_t dec_ws_req;
    logic clear_counters;
    logic [NumSticky-1:0] sticky_clear;
    logic refused;
    logic latency_refused;
    logic shape_refused;
    logic hist_swap;
  } bus_state_t;

  logic rst_n;
  bz_cfg_t cfg_q;
  bz_cfg_t cfg_d;
  param_state_t param_q;
  param_state_t param_d;
  bus_state_t bus_q;
  bus_state_t bus_d;
  logic cfg_mismatch;
  logic param_mismatch;
  logic bus_mismatch;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // request decode
  logic write_valid;
  logic read_valid;
  logic [RegAddrWidth-1:0] addr;
  reg_byte_t wdata;
  logic is_counter;
  logic is_hist_counter;
  logic is_wd_counter;
  logic [CounterIndexWidth-1:0] counter_index;
  logic [RegAddrWidth-1:0] wide_base;
  logic is_dead_mask;
  logic [$clog2(GridSize)-1:0] mask_row;
  logic is_hist_word;
  logic [$clog2(HistRegBytes)-1:0] hist_byte;

  assign write_valid = reg_req_i.valid && reg_req_i.write;
  assign read_valid = reg_req_i.valid && !reg_req_i.write;
  assign addr = reg_req_i.addr;
  assign wdata = reg_req_i.wdata;
  assign is_hist_counter = (addr >= RegHistCounterBase) && (addr <= RegHistCounterLast);
  assign is_wd_counter = (addr >= RegWdCounterBase) && (addr <= RegWdCounterLast);
  assign is_counter = ((addr >= RegCounterBase) && (addr <= RegCounterLast)) || is_hist_counter ||
      is_wd_counter;

  always_comb begin
    if (is_wd_counter) begin
      counter_index = CounterIndexWidth'(FirstWdCounter) +
          CounterIndexWidth'((addr - RegWdCounterBase) >> 1);
    end else if (is_hist_counter) begin
      counter_index = CounterIndexWidth'(FirstHistCounter) +
          CounterIndexWidth'((addr - RegHistCounterBase) >> 1);
    end else begin
      counter_index = CounterIndexWidth'((addr - RegCounterBase) >> 1);
    end
  end
  assign wide_base = {addr[RegAddrWidth-1:1], 1'b0};
  assign is_dead_mask = (addr >= RegDeadMask) && (addr <= RegDeadMaskLast);
  assign mask_row = addr[$clog2(GridSize)-1:0] - RegDeadMask[$clog2(GridSize)-1:0];
  assign is_hist_word = (addr >= RegHistBin) && (addr <= RegHistLast);
  assign hist_byte = addr[$clog2(HistRegBytes)-1:0];

  // The histogram answers the word of this cycle's address combinationally, so a read of
  // its first byte is registered like any other read.
  always_comb begin
    hist_req_o = '0;
    hist_req_o.swap = bus_q.hist_swap;
    if (is_hist_word) hist_req_o.word = HistWordWidth'((addr - RegHistBin) >> 2);
  end

  // wide register values, read through the snapshot
  logic wide_read;
  reg_wide_t wide_value;

  always_comb begin
    wide_read  = 1'b1;
    wide_value = '0;
    if (is_counter) begin
      wide_value = counters_i[counter_index];
    end else begin
      case (wide_base)
        RegPrbsLen: wide_value = cfg_q.prbs_len;
        RegPeriodLen: wide_value = WideWidth'(cfg_q.period_len);
        RegParamAddr: wide_value = WideWidth'(param_q.addr);
        RegParamData: wide_value = param_q.readback;
        RegBadAddr: begin
          wide_value = WideWidth'(ws_status_i.bad_addr);
          wide_value[BadAddrValidBit] = ws_status_i.bad_valid;
        end
        RegDecBadAddr: begin
          if (dec_ws_status_i.bad_valid) begin
            wide_value = WideWidth'({1'b1, dec_ws_status_i.bad_addr});
            wide_value[BadAddrValidBit] = 1'b1;
          end
        end
        RegSnapCrossing: wide_value = WideWidth'(snap_crossing_i);
        RegSnapPeriod: wide_value = snap_period_i;
        RegShape: wide_value = WideWidth'(cfg_q.shape);
        RegHistLastCrossing: wide_value = WideWidth'(hist_rsp_i.last_crossing);
        RegHistLastPeriod: wide_value = hist_rsp_i.last_period;
        default: wide_read = 1'b0;
      endcase
    end
  end

  // histogram word, read through the three-byte snapshot
  logic [HistRegWidth-1:0] hist_value;

  always_comb begin
    hist_value = '0;
    hist_value[HistCountWidth-1:0] = hist_rsp_i.count;
    hist_value[HistUncorrectableBit] = hist_rsp_i.uncorrectable;
  end

  // byte read mux
  reg_byte_t read_data;
  logic decoder_on;
  logic stores_idle;

  assign decoder_on  = decoder_enabled(cfg_q);
  assign stores_idle = ws_status_i.idle && dec_ws_status_i.idle;

  always_comb begin
    read_data = '0;
    if (is_hist_word) begin
      read_data = (hist_byte == '0) ? hist_value[RegDataWidth-1:0] : bus_q.snapshot[hist_byte-1];
    end else if (wide_read) begin
      read_data = addr[0] ? bus_q.snapshot[0] : wide_value[RegDataWidth-1:0];
    end else begin
      case (addr)
        RegId: read_data = IdValue;
        RegVersion: read_data = VersionValue;
        RegCtrl: read_data[CtrlRunBit] = bus_q.run_request;
        RegStatus:
        read_data = {
          decoder_on && dec_ws_status_i.swept,
          decoder_on,
          !stores_idle,
          training_i,
          throttle_i,
          bus_q.run_request && !cfg_q.run,
          cfg_q.run,
          locked_i
        };
        RegSticky0: read_data = sticky_i[RegDataWidth-1:0];
        RegSticky1: read_data = sticky_i[2*RegDataWidth-1:RegDataWidth];
        RegSticky2: read_data = sticky_i[3*RegDataWidth-1:2*RegDataWidth];
        RegSticky3: read_data = RegDataWidth'(sticky_i[NumSticky-1:3*RegDataWidth]);
        RegAnomalyMode: read_data = RegDataWidth'(cfg_q.anomaly_mode);
        RegLatency: read_data = cfg_q.latency;
        RegActShift: read_data = RegDataWidth'(cfg_q.act_shift);
        RegConvShift: read_data = RegDataWidth'(cfg_q.conv_shift);
        RegDenseShift: read_data = RegDataWidth'(cfg_q.dense_shift);
        RegEsumShift: read_data = RegDataWidth'(cfg_q.esum_shift);
        RegAlignLen: read_data = cfg_q.align_len;
        RegDecDenseShift: read_data = RegDataWidth'(cfg_q.dec_dense_shift);
        RegDecConvShift: read_data = RegDataWidth'(cfg_q.dec_conv_shift);
        RegParamStatus:
        read_data = RegDataWidth'({param_q.readback_valid, param_q.readback_uncorrectable});
        RegHistSetup: read_data = RegDataWidth'(cfg_q.hist_setup);
        RegHistLastSetup: read_data = RegDataWidth'(hist_rsp_i.last_setup);
        RegHistSeq: read_data = hist_rsp_i.seq;
        RegTrigPayload: read_data = RegDataWidth'(cfg_q.trig_payload);
        RegWatchdog:
        read_data = RegDataWidth'({|wd_status_i.restoring, wd_status_i.unsync, cfg_q.watchdog});
        default: if (is_dead_mask) read_data = cfg_q.dead_mask[mask_row*GridSize+:GridSize];
      endcase
    end
  end

  // next state
  logic setting_write;
  logic latency_in_range;
  bz_shape_t shape_written;
  logic [TrigPayloadWidth-1:0] payload_written;
  logic readback_start;
  space_addr_t readback_addr;
  logic load_start;
  logic response_taken;
  logic dec_response_taken;
  logic ws_held;
  logic dec_ws_held;
  logic load_waits;
  logic store_restoring;
  logic load_on_port;
  logic run_ready;

  assign latency_in_range = (wdata >= RegDataWidth'(LatencyMin))
      && (wdata <= RegDataWidth'(LatencyMax));
  assign shape_written = bz_shape_t'(ShapeWidth'({wdata, bus_q.staging}));
  assign payload_written = wdata[TrigPayloadWidth-1:0];
  assign response_taken = ws_rsp_i.valid && (param_q.outstanding != '0);
  assign dec_response_taken = dec_ws_rsp_i.valid && (param_q.dec_outstanding != '0);

  // a request stays on its port until the store takes it
  assign ws_held = bus_q.ws_req.valid && !ws_status_i.ready;
  assign dec_ws_held = bus_q.dec_ws_req.valid && !dec_ws_status_i.ready;
  assign load_waits = param_q.addr[ParamStoreBit] ? dec_ws_held : ws_held;

  always_comb begin
    cfg_d = cfg_q;
    param_d = param_q;
    bus_d = bus_q;
    bus_d.rsp = '0;
    bus_d.ws_req = ws_held ? bus_q.ws_req : '0;
    bus_d.dec_ws_req = dec_ws_held ? bus_q.dec_ws_req : '0;
    bus_d.clear_counters = 1'b0;
    bus_d.sticky_clear = '0;
    bus_d.refused = 1'b0;
    bus_d.latency_refused = 1'b0;
    bus_d.shape_refused = 1'b0;
    bus_d.hist_swap = 1'b0;
    setting_write = 1'b0;
    readback_start = 1'b0;
    readback_addr = param_q.addr;
    load_start = 1'b0;

    // register reads
    if (read_valid) begin
      bus_d.rsp.valid = 1'b1;
      bus_d.rsp.rdata = read_data;
      if (is_hist_word && hist_byte == '0) begin
        bus_d.snapshot = hist_value[HistRegWidth-1:RegDataWidth];
      end else if (wide_read && !addr[0]) begin
        bus_d.snapshot = snapshot_t'(wide_value[WideWidth-1:RegDataWidth]);
      end
      if (addr == RegParamData) begin
        param_d.addr   = param_q.addr + ParamSpaceWidth'(1);
        readback_start = 1'b1;
        readback_addr  = param_d.addr;
      end
    end

    // register writes
    if (write_valid) begin
      case (addr)
        RegCtrl: begin
          bus_d.run_request = wdata[CtrlRunBit];
          bus_d.clear_counters = wdata[CtrlClearBit];
          if (!wdata[CtrlRunBit]) begin
            cfg_d.run = 1'b0;
          end
        end

        RegSticky0: bus_d.sticky_clear[RegDataWidth-1:0] = wdata;
        RegSticky1: bus_d.sticky_clear[2*RegDataWidth-1:RegDataWidth] = wdata;
        RegSticky2: bus_d.sticky_clear[3*RegDataWidth-1:2*RegDataWidth] = wdata;
        RegSticky3:
        bus_d.sticky_clear[NumSticky-1:3*RegDataWidth] = wdata[NumSticky-3*RegDataWidth-1:0];

        RegAnomalyMode: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.anomaly_mode = wdata[AnomalyModeWidth-1:0];
        end

        RegLatency: begin
          setting_write = 1'b1;
          if (!latency_in_range) begin
            bus_d.latency_refused = 1'b1;
          end else if (!cfg_q.run) begin
            cfg_d.latency = wdata;
          end
        end

        RegActShift: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.act_shift = wdata[ShiftWidth-1:0];
        end

        RegConvShift: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.conv_shift = wdata[ShiftWidth-1:0];
        end

        RegDenseShift: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.dense_shift = wdata[ShiftWidth-1:0];
        end

        RegEsumShift: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.esum_shift = wdata[EsumShiftWidth-1:0];
        end

        RegAlignLen: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.align_len = wdata;
        end

        RegDecDenseShift: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.dec_dense_shift = wdata[ShiftWidth-1:0];
        end

        RegDecConvShift: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.dec_conv_shift = wdata[ShiftWidth-1:0];
        end

        RegHistSetup: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.hist_setup = bz_hist_setup_t'(wdata[HistSetupWidth-1:0]);
        end

        // the unused code 3 is refused for its value, and the payload in use stays
        RegTrigPayload: begin
          setting_write = 1'b1;
          if (!cfg_q.run) begin
            if (payload_written inside {PayloadLatents, PayloadBest, PayloadSuper}) begin
              cfg_d.trig_payload = payload_written;
            end else begin
              bus_d.refused = 1'b1;
            end
          end
        end

        // bits 6:5 show state and ignore writes
        RegWatchdog: begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.watchdog = wdata[NumMonitors-1:0];
        end

        // a command in both states, never refused
        RegHistCtrl: bus_d.hist_swap = wdata[HistCtrlSwapBit];

        RegPrbsLen, RegPeriodLen, RegParamAddr, RegParamData, RegShape: bus_d.staging = wdata;

        RegPrbsLen + RegAddrWidth'(1): begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.prbs_len = {wdata, bus_q.staging};
        end

        RegPeriodLen + RegAddrWidth'(1): begin
          setting_write = 1'b1;
          if (!cfg_q.run) cfg_d.period_len = CrossingWidth'({wdata, bus_q.staging});
        end

        // A shape the arrays or the trigger frame cannot carry is refused as a whole, and
        // counted once whatever the number of causes. In the run state every SHAPE write is
        // refused as a setting, and the shape refusal is not flagged.
        RegShape + RegAddrWidth'(1): begin
          setting_write = 1'b1;
          if (!cfg_q.run) begin
            if (shape_legal(shape_written)) begin
              cfg_d.shape = shape_written;
            end else begin
              bus_d.shape_refused = 1'b1;
            end
          end
        end

        RegParamAddr + RegAddrWidth'(1): begin
          param_d.addr   = ParamSpaceWidth'({wdata, bus_q.staging});
          readback_start = 1'b1;
          readback_addr  = param_d.addr;
        end

        // A refused load leaves PARAM_ADDR where it was. A load is also refused while its
        // store has not taken the previous request, which needs a store held off for longer
        // than an I2C byte and so happens only in a fault.
        RegParamData + RegAddrWidth'(1): begin
          if (!cfg_q.run && in_space(param_q.addr)) begin
            if (load_waits) begin
              bus_d.refused = 1'b1;
            end else begin
              load_start   = 1'b1;
              param_d.addr = param_q.addr + ParamSpaceWidth'(1);
            end
          end else begin
            bus_d.refused = 1'b1;
          end
        end

        default: begin
          if (is_dead_mask) begin
            setting_write = 1'b1;
            if (!cfg_q.run) cfg_d.dead_mask[mask_row*GridSize+:GridSize] = wdata;
          end
        end
      endcase

      if (setting_write && cfg_q.run) begin
        bus_d.refused = 1'b1;
      end
      if (bus_d.latency_refused || bus_d.shape_refused) begin
        bus_d.refused = 1'b1;
      end
    end

    // weight store requests
    if (load_start) begin
      if (param_q.addr[ParamStoreBit]) begin
        bus_d.dec_ws_req.valid = 1'b1;
        bus_d.dec_ws_req.write = 1'b1;
        bus_d.dec_ws_req.addr  = param_q.addr[ParamAddrWidth-1:0];
        bus_d.dec_ws_req.data  = {wdata, bus_q.staging};
      end else begin
        bus_d.ws_req.valid = 1'b1;
        bus_d.ws_req.write = 1'b1;
        bus_d.ws_req.addr  = param_q.addr[ParamAddrWidth-1:0];
        bus_d.ws_req.data  = {wdata, bus_q.staging};
      end
    end

    // Addresses outside both stores read back as zero without a request. The outstanding
    // counts let the answers to superseded readbacks drain unseen.
    if (response_taken) begin
      param_d.outstanding = param_q.outstanding - OutstandingWidth'(1);
      if (param_q.outstanding == OutstandingWidth'(1) && param_q.readback_expected &&
          param_q.readback_store == StoreEncoder) begin
        param_d.readback = ws_rsp_i.data;
        param_d.readback_uncorrectable = ws_rsp_i.uncorrectable;
        param_d.readback_valid = 1'b1;
      end
    end

    if (dec_response_taken) begin
      param_d.dec_outstanding = param_q.dec_outstanding - OutstandingWidth'(1);
      if (param_q.dec_outstanding == OutstandingWidth'(1) && param_q.readback_expected &&
          param_q.readback_store == StoreDecoder) begin
        param_d.readback = dec_ws_rsp_i.data;
        param_d.readback_uncorrectable = dec_ws_rsp_i.uncorrectable;
        param_d.readback_valid = 1'b1;
      end
    end

    // A store recovery loses the answers in flight. A restoring store, after its own or a grid
    // recovery, owes none once idle, so its count is cleared but for a readback still held.
    if (wd_status_i.restoring[StoreEncoder] && ws_status_i.idle && !ws_rsp_i.valid) begin
      param_d.outstanding = OutstandingWidth'(ws_held && !bus_q.ws_req.write);
    end

    if (wd_status_i.restoring[StoreDecoder] && dec_ws_status_i.idle && !dec_ws_rsp_i.valid) begin
      param_d.dec_outstanding = OutstandingWidth'(dec_ws_held && !bus_q.dec_ws_req.write);
    end

    // a readback that finds its store's port still held is not made, and nothing lands
    if (readback_start && in_space(readback_addr) &&
        (readback_addr[ParamStoreBit] ? dec_ws_held : ws_held)) begin
      param_d.readback_expected = 1'b0;
      param_d.readback_valid = 1'b0;
    end else if (readback_start) begin
      if (in_space(readback_addr) && readback_addr[ParamStoreBit]) begin
        bus_d.dec_ws_req.valid = 1'b1;
        bus_d.dec_ws_req.addr = readback_addr[ParamAddrWidth-1:0];
        param_d.readback_expected = 1'b1;
        param_d.readback_store = StoreDecoder;
        param_d.readback_valid = 1'b0;
        if (param_d.dec_outstanding != '1) begin
          param_d.dec_outstanding = param_d.dec_outstanding + OutstandingWidth'(1);
        end
      end else if (in_space(readback_addr)) begin
        bus_d.ws_req.valid = 1'b1;
        bus_d.ws_req.addr = readback_addr[ParamAddrWidth-1:0];
        param_d.readback_expected = 1'b1;
        param_d.readback_store = StoreEncoder;
        param_d.readback_valid = 1'b0;
        if (param_d.outstanding != '1) begin
          param_d.outstanding = param_d.outstanding + OutstandingWidth'(1);
        end
      end else begin
        param_d.readback_expected = 1'b0;
        param_d.readback = '0;
        param_d.readback_uncorrectable = 1'b0;
        param_d.readback_valid = 1'b1;
      end
    end

    // Run state entry once neither store has anything queued, no enabled store is restoring
    // and the decoder's working copy is complete. The mode after this cycle's write is used,
    // so an ANOMALY_MODE write never slips into the run state ahead of the decoder's sweep.
    // A load shows in a store's status only from the edge after the store copies it, so a
    // load taken in this cycle or still on a store's port holds the entry back too.
    store_restoring = wd_status_i.restoring[StoreEncoder] ||
        (decoder_enabled(cfg_d) && wd_status_i.restoring[StoreDecoder]);
    load_on_port = load_start || (bus_q.ws_req.valid && bus_q.ws_req.write) ||
        (bus_q.dec_ws_req.valid && bus_q.dec_ws_req.write);
    run_ready = stores_idle && !load_on_port &&
        (!decoder_enabled(cfg_d) || dec_ws_status_i.swept) && !store_restoring;
    if (bus_q.run_request && !cfg_q.run && run_ready) begin
      cfg_d.run = 1'b1;
    end
  end

  bz_tmr_reg #(
      .T(bz_cfg_t),
      .ResetValue(CfgReset)
  ) u_cfg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(cfg_d),
      .q_o(cfg_q),
      .mismatch_o(cfg_mismatch)
  );

  bz_tmr_reg #(
      .T(param_state_t),
      .ResetValue(param_state_t'('0))
  ) u_param (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(param_d),
      .q_o(param_q),
      .mismatch_o(param_mismatch)
  );

  bz_tmr_reg #(
      .T(bus_state_t),
      .ResetValue(bus_state_t'('0))
  ) u_bus (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(bus_d),
      .q_o(bus_q),
      .mismatch_o(bus_mismatch)
  );

  // outputs
  assign cfg_o = cfg_q;
  assign reg_rsp_o = bus_q.rsp;
  assign ws_req_o = bus_q.ws_req;
  assign dec_ws_req_o = bus_q.dec_ws_req;
  assign clear_counters_o = bus_q.clear_counters;
  assign sticky_clear_o = bus_q.sticky_clear;

  // the encoder's store sweeps in every state, and the rounds and the slot's state are the
  // watchdog's
  logic unused_status;
  assign unused_status = ws_status_i.swept ^ ws_status_i.round ^ dec_ws_status_i.round ^
      wd_status_i.train ^ wd_status_i.tag_unsync;

  always_comb begin
    events_o = '0;
    events_o.tmr_mismatch = cfg_mismatch || param_mismatch || bus_mismatch;
    events_o.refused_write = bus_q.refused;
    events_o.latency_refused = bus_q.latency_refused;
    events_o.shape_refused = bus_q.shape_refused;
  end

  // assertions
`ifndef SYNTHESIS
  response_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_n) reg_rsp_o.valid == $past(
      reg_req_i.valid && !reg_req_i.write
  ));

  latency_legal :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      cfg_o.latency >= LatencyWidth'(LatencyMin) && cfg_o.latency <= LatencyWidth'(LatencyMax));

  settings_frozen_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_n) cfg_o.run && $past(
      cfg_o.run
  ) |-> $stable(
      {
        cfg_o.latency,
        cfg_o.act_shift,
        cfg_o.conv_shift,
        cfg_o.dense_shift,
        cfg_o.esum_shift,
        cfg_o.align_len,
        cfg_o.prbs_len,
        cfg_o.period_len,
        cfg_o.anomaly_mode,
        cfg_o.dec_dense_shift,
        cfg_o.dec_conv_shift,
        cfg_o.shape,
        cfg_o.dead_mask,
        cfg_o.hist_setup,
        cfg_o.watchdog,
        cfg_o.trig_payload
      }
  ));

  run_entered_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n) $rose(
      cfg_o.run
  ) |-> $past(
      ws_status_i.idle && dec_ws_status_i.idle && bus_q.run_request
  ));

  logic load_out;
  assign load_out = (ws_req_o.valid && ws_req_o.write) ||
      (dec_ws_req_o.valid && dec_ws_req_o.write);

  run_entered_without_load :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      $rose(cfg_o.run) |-> !load_out && $past(!load_out));

  run_entered_when_swept :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      $rose(cfg_o.run) && decoder_enabled(cfg_o) |-> $past(dec_ws_status_i.swept));

  // a recovery of the decoder's store clears its swept flag until the first round after it
  decoder_swept_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      cfg_o.run && decoder_enabled(cfg_o) |->
      dec_ws_status_i.swept || wd_status_i.restoring[StoreDecoder]);

  run_entered_when_restored :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      $rose(cfg_o.run) |-> !$past(wd_status_i.restoring[StoreEncoder]) &&
      !(decoder_enabled(cfg_o) && $past(wd_status_i.restoring[StoreDecoder])));

  // a request is held unchanged until its store takes it
  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ws_req_o.valid && !ws_status_i.ready |=> ws_req_o == $past(ws_req_o));

  decoder_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      dec_ws_req_o.valid && !dec_ws_status_i.ready |=> dec_ws_req_o == $past(dec_ws_req_o));

  loads_only_in_configuration :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ws_req_o.valid && ws_req_o.write && !$past(ws_held) |-> !$past(
      cfg_o.run
  ) && ws_req_o.addr <= ParamLastAddr);

  decoder_loads_only_in_configuration :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      dec_ws_req_o.valid && dec_ws_req_o.write && !$past(dec_ws_held) |-> !$past(
      cfg_o.run
  ) && dec_ws_req_o.addr <= DecParamLastAddr);

  load_refused_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegParamData + RegAddrWidth'(1) && load_waits |=>
      events_o.refused_write && $stable(param_q.addr));

  readbacks_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ws_req_o.valid && !ws_req_o.write |-> ws_req_o.addr <= ParamLastAddr);

  decoder_readbacks_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      dec_ws_req_o.valid && !dec_ws_req_o.write |-> dec_ws_req_o.addr <= DecParamLastAddr);

  // one new request per cycle, though a held one may meet a new one for the other store
  one_store_per_request :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(ws_req_o.valid && dec_ws_req_o.valid && !$past(ws_held) && !$past(dec_ws_held)));

  refused_load_keeps_address :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegParamData + RegAddrWidth'(1) && !load_start |=> $stable(
      param_q.addr
  ));

  outstanding_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      param_q.outstanding != '1 && param_q.dec_outstanding != '1);

  readback_lands_from_its_store :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      $rose(param_q.readback_valid) && param_q.readback_expected |-> $past(
      param_q.readback_store == StoreDecoder ? dec_ws_rsp_i.valid : ws_rsp_i.valid
  ));

  latency_refusal_counted :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      events_o.latency_refused |-> events_o.refused_write);

  shape_held_legal :
  assert property (@(posedge clk_i) disable iff (!rst_n) shape_legal(cfg_o.shape));

  shape_refusal_counted :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      events_o.shape_refused |-> events_o.refused_write && !$past(cfg_o.run));

  refused_shape_kept :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      bus_d.shape_refused |=> $stable(cfg_o.shape));

  shape_refused_for_value :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegShape + RegAddrWidth'(1) && !cfg_q.run |=>
      events_o.shape_refused == !$past(shape_legal(shape_written)));

  run_shape_write_refused_alone :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegShape + RegAddrWidth'(1) && cfg_q.run |=>
      events_o.refused_write && !events_o.shape_refused && $stable(cfg_o.shape));

  // one refused_write pulse per write, so a write with several causes counts once
  refusal_counted_once :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      events_o.refused_write |-> $past(write_valid));

  dead_mask_write_counted :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && is_dead_mask && cfg_q.run |=> events_o.refused_write && $stable(cfg_o.dead_mask));

  hist_setup_taken_in_configuration :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegHistSetup && !cfg_q.run |=>
      cfg_o.hist_setup == $past(wdata[HistSetupWidth-1:0]) && !events_o.refused_write);

  hist_setup_refused_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegHistSetup && cfg_q.run |=>
      events_o.refused_write && $stable(cfg_o.hist_setup));

  // one swap pulse for each HIST_CTRL write with SWAP set, in either state
  hist_swap_from_write :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      hist_req_o.swap == $past(write_valid && addr == RegHistCtrl && wdata[HistCtrlSwapBit]));

  hist_ctrl_never_refused :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegHistCtrl |=> !events_o.refused_write);

  hist_word_in_bank :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      hist_req_o.word < HistWordWidth'(HistWords));

  hist_first_byte_latches_word :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      read_valid && is_hist_word && hist_byte == '0 |=>
      reg_rsp_o.rdata == $past(hist_value[RegDataWidth-1:0]) &&
      bus_q.snapshot == $past(hist_value[HistRegWidth-1:RegDataWidth]));

  hist_counters_beside_the_others :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      is_counter |-> (counter_index >= CounterIndexWidth'(FirstHistCounter) &&
                      counter_index < CounterIndexWidth'(FirstWdCounter)) == is_hist_counter &&
      (counter_index >= CounterIndexWidth'(FirstWdCounter)) == is_wd_counter &&
      counter_index < CounterIndexWidth'(NumCounters));

  watchdog_taken_in_configuration :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegWatchdog && !cfg_q.run |=>
      cfg_o.watchdog == $past(wdata[NumMonitors-1:0]) && !events_o.refused_write);

  trig_payload_taken_in_configuration :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegTrigPayload && !cfg_q.run && payload_written != '1 |=>
      cfg_o.trig_payload == $past(payload_written) && !events_o.refused_write);

  trig_payload_unused_refused :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegTrigPayload && !cfg_q.run && payload_written == '1 |=>
      events_o.refused_write && !events_o.shape_refused && !events_o.latency_refused &&
      $stable(cfg_o.trig_payload));

  trig_payload_legal :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      cfg_o.trig_payload inside {PayloadLatents, PayloadBest, PayloadSuper});

  trig_payload_refused_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegTrigPayload && cfg_q.run |=>
      events_o.refused_write && $stable(cfg_o.trig_payload));

  watchdog_refused_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      write_valid && addr == RegWatchdog && cfg_q.run |=>
      events_o.refused_write && $stable(cfg_o.watchdog));
`endif

endmodule
