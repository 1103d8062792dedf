package bz_pkg;

  // frame geometry
  localparam int unsigned NumChannels = 64;
  localparam int unsigned GridSize = 8;
  localparam int unsigned WordsPerFrame = 4;
  localparam int unsigned LanesPerWord = 16;
  localparam int unsigned SampleWidth = 12;
  localparam int unsigned FeDataWidth = LanesPerWord * SampleWidth;
  localparam int unsigned FrameBits = NumChannels * SampleWidth;
  localparam int unsigned PhaseWidth = 2;

  // numeric formats
  localparam int unsigned PedestalWidth = 12;
  localparam int unsigned GainWidth = 10;
  localparam int unsigned GainShift = 4;
  localparam int unsigned EnergyWidth = 16;
  localparam int unsigned ZsThresholdWidth = 16;
  localparam int unsigned ScaleWidth = 8;
  localparam int unsigned ActWidth = 8;
  localparam int unsigned WeightWidth = 8;
  localparam int unsigned BiasWidth = 16;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned EsumShiftWidth = 4;
  localparam int unsigned EsumRawWidth = 22;
  localparam int unsigned EsumWidth = 10;
  localparam int unsigned NumFilters = 8;
  localparam int unsigned KernelSize = 3;
  localparam int unsigned ConvOutSize = 4;
  localparam int unsigned ConvRowOutputs = ConvOutSize * NumFilters;
  localparam int unsigned ConvAccWidth = 21;
  localparam int unsigned DenseInputs = NumFilters * ConvOutSize * ConvOutSize;
  localparam int unsigned DenseAccWidth = 25;
  localparam int unsigned NumLatents = 16;
  localparam int unsigned LatentWidth = 6;
  localparam int unsigned MeanWidth = 6;
  localparam int unsigned InvVarWidth = 8;
  localparam int unsigned ScoreWidth = 24;
  localparam int unsigned NumThresholds = 2;

  // decoder formats
  localparam int unsigned DecRowOutputs = ConvRowOutputs;
  localparam int unsigned DecHiddenWidth = ActWidth;
  localparam int unsigned DecDenseAccWidth = 18;
  localparam int unsigned DecConvAccWidth = 22;
  localparam int unsigned DecRowsPerStep = KernelSize;
  localparam int unsigned ErrWidth = 22;
  localparam int unsigned RthrWidth = ScoreWidth;

  // layer shape, counts stored as count minus one and the stride as stride minus one
  localparam int unsigned FilterCountWidth = 3;
  localparam int unsigned LatentCountWidth = 4;
  localparam int unsigned FilterUnitLanes = ConvOutSize;
  localparam int unsigned Stride1Filters = 2;
  localparam int unsigned Stride1Columns = GridSize - KernelSize + 1;
  localparam int unsigned Stride1FilterLanes = 2 * Stride1Columns;
  localparam int unsigned Stride1UnitsPerFilter = Stride1FilterLanes / FilterUnitLanes;
  localparam int unsigned Stride1Lanes = Stride1Filters * Stride1FilterLanes;

  // latent width stored as LatentWidth - W, so 0 is the full six bits
  localparam int unsigned LatentBitsWidth = 3;
  localparam int unsigned LatentBitsMin = 2;
  localparam logic [LatentBitsWidth-1:0] LatentBitsMaxCode =
      LatentBitsWidth'(LatentWidth - LatentBitsMin);

  // latent field of the trigger frame on the full and the half link
  localparam int unsigned TrigLatentBits = NumLatents * LatentWidth;
  localparam int unsigned TrigHalfLatentBits = 32;

  typedef struct packed {
    logic link_half;
    logic [LatentBitsWidth-1:0] latent_bits;
    logic [FilterCountWidth-1:0] dec_filters;
    logic [LatentCountWidth-1:0] latents;
    logic conv_stride;
    logic [FilterCountWidth-1:0] conv_filters;
  } bz_shape_t;

  localparam int unsigned ShapeWidth = $bits(bz_shape_t);
  localparam bz_shape_t ShapeReset = '{
      link_half: 1'b0,
      latent_bits: '0,
      dec_filters: '1,
      latents: '1,
      conv_stride: 1'b1,
      conv_filters: '1
  };

  // TRIG_PAYLOAD, what the frame's latent field carries
  // 3 is refused
  localparam int unsigned TrigPayloadWidth = 2;
  typedef enum logic [TrigPayloadWidth-1:0] {
    PayloadLatents = 2'd0,
    PayloadBest = 2'd1,
    PayloadSuper = 2'd2
  } trig_payload_e;

  // trigger frame format, sampled by the framer once per slot
  typedef struct packed {
    logic [TrigPayloadWidth-1:0] payload;
    logic link_half;
    logic [LatentBitsWidth-1:0] latent_bits;
  } bz_trig_format_t;

  localparam bz_trig_format_t TrigFormatReset = '{
      payload: PayloadLatents,
      link_half: 1'b0,
      latent_bits: '0
  };

  // best-choice list: the channels with the highest energy codes, highest first
  localparam int unsigned ChannelWidth = 6;
  localparam int unsigned BestCodeWidth = 10;
  localparam int unsigned BestExpWidth = 4;
  localparam int unsigned BestMantWidth = 6;
  localparam int unsigned BestEntries = 6;
  localparam int unsigned BestEntriesHalf = 2;
  localparam int unsigned BestKeyWidth = BestCodeWidth + ChannelWidth;
  // cycles from a word's codes to the running list that includes it
  localparam int unsigned BestSelectLatency = 3;

  // an entry is 16 zero bits when its code is 0
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [BestCodeWidth-1:0] code;
  } bz_best_entry_t;

  localparam int unsigned BestEntryWidth = $bits(bz_best_entry_t);
  typedef bz_best_entry_t [BestEntries-1:0] bz_best_list_t;

  // 10-bit floating code of a 16-bit energy, truncated: below 64 the energy itself, above
  // it the leading-one position less 5 in bits 9:6 and the six bits below the leading one
  function automatic logic [BestCodeWidth-1:0] best_code(input logic [EnergyWidth-1:0] energy);
    logic [BestCodeWidth-1:0] code;
    code = BestCodeWidth'(energy);
    for (int p = BestMantWidth; p < EnergyWidth; p++) begin
      if (energy[p]) begin
        code = {BestExpWidth'(p - (BestMantWidth - 1)), BestMantWidth'(energy >> (p - BestMantWidth))};
      end
    end
    return code;
  endfunction

  // super cells: cell k = 2a + b covers rows 4a to 4a+3 and columns 4b to 4b+3
  localparam int unsigned SuperCells = 4;
  localparam int unsigned SuperSize = 4;
  localparam int unsigned SuperSumWidth = 20;
  localparam int unsigned SuperPeakWidth = 4;
  localparam int unsigned SuperCodeWidth = 8;
  localparam int unsigned SuperExpWidth = 5;
  localparam int unsigned SuperMantWidth = 3;

  // full-link field of a cell, cell k at bits 24k+23:24k
  typedef struct packed {
    logic [SuperPeakWidth-1:0] peak;
    logic [SuperSumWidth-1:0] sum;
  } bz_super_cell_t;

  localparam int unsigned SuperCellWidth = $bits(bz_super_cell_t);
  typedef bz_super_cell_t [SuperCells-1:0] bz_super_field_t;

  // half-link code of a sum, truncated: below 8 the sum itself, above it the leading-one
  // position less 2 in bits 7:3 and the three bits below the leading one
  function automatic logic [SuperCodeWidth-1:0] super_code(input logic [SuperSumWidth-1:0] sum);
    logic [SuperCodeWidth-1:0] code;
    code = SuperCodeWidth'(sum);
    for (int p = SuperMantWidth; p < SuperSumWidth; p++) begin
      if (sum[p]) begin
        code = {SuperExpWidth'(p - (SuperMantWidth - 1)), SuperMantWidth'(sum >> (p - SuperMantWidth))};
      end
    end
    return code;
  endfunction

  // counts in use, the first count + 1 bits set for a count stored minus one
  function automatic logic [NumLatents-1:0] in_use_mask(input logic [LatentCountWidth-1:0] count);
    return {NumLatents{1'b1}} >> (LatentCountWidth'(NumLatents - 1) - count);
  endfunction

  // stride 1 runs at most two filters, a shape past that is refused
  function automatic logic shape_allowed(input logic conv_stride,
                                         input logic [FilterCountWidth-1:0] conv_filters);
    return conv_stride || 32'(conv_filters) < Stride1Filters;
  endfunction

  // the latents in use must fit the frame's latent field at their width
  function automatic logic format_allowed(input logic [LatentCountWidth-1:0] latents,
                                          input logic [LatentBitsWidth-1:0] latent_bits,
                                          input logic link_half);
    int unsigned field_bits;
    field_bits = link_half ? TrigHalfLatentBits : TrigLatentBits;
    return latent_bits <= LatentBitsMaxCode &&
        (32'(latents) + 1) * (LatentWidth - 32'(latent_bits)) <= field_bits;
  endfunction

  // every field of a SHAPE write legal
  function automatic logic shape_legal(input bz_shape_t shape);
    return shape_allowed(shape.conv_stride, shape.conv_filters) &&
        format_allowed(shape.latents, shape.latent_bits, shape.link_half);
  endfunction

  // filter whose weights and bias a filter unit reads
  function automatic int unsigned unit_filter(input logic conv_stride, input int unsigned unit);
    return conv_stride ? unit : unit / Stride1UnitsPerFilter;
  endfunction

  // convolution output lane of step q in use, conv_stride 1 for stride 2
  function automatic logic conv_lane_used(input logic conv_stride,
                                          input logic [FilterCountWidth-1:0] conv_filters,
                                          input int unsigned step, input int unsigned lane);
    if (conv_stride) begin
      return lane / FilterUnitLanes <= 32'(conv_filters);
    end
    return step != 0 && lane / Stride1FilterLanes <= 32'(conv_filters);
  endfunction

  // how each anomaly bit is formed
  typedef enum logic [1:0] {
    ModeDistance = 2'd0,
    ModeReconstruction = 2'd1,
    ModeEither = 2'd2,
    ModeBoth = 2'd3
  } anomaly_mode_e;

  // fast commands
  localparam int unsigned FcWidth = 8;
  typedef enum logic [3:0] {
    FcIdle = 4'd0,
    FcAccept = 4'd1,
    FcCrossingReset = 4'd2,
    FcPeriodReset = 4'd3,
    FcLinkReset = 4'd4,
    FcCalPulse = 4'd5,
    FcSnapshot = 4'd6
  } fc_code_e;

  // counters and tags
  localparam int unsigned CrossingWidth = 12;
  localparam int unsigned PeriodWidth = 16;
  localparam int unsigned PeriodLowWidth = 3;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned EventNumberWidth = 24;
  localparam int unsigned DropCountWidth = 16;

  // latency buffer and derandomizer
  localparam int unsigned LbRows = 256;
  localparam int unsigned LbRowAddrWidth = 8;
  localparam int unsigned LbHalfDataWidth = FeDataWidth / 2;
  localparam int unsigned LbHalfCodeWidth = 104;
  localparam int unsigned LbRowWidth = 2 * LbHalfCodeWidth;
  localparam int unsigned MetaDataWidth = 18;
  localparam int unsigned MetaCodeWidth = 24;
  localparam int unsigned LatencyWidth = 8;
  localparam int unsigned LatencyMin = 32;
  localparam int unsigned LatencyMax = 250;
  localparam int unsigned DerandEntries = 8;
  localparam int unsigned DerandIndexWidth = 3;
  localparam int unsigned SlotCountWidth = 9;

  // links
  localparam int unsigned TrigWidth = 32;
  localparam int unsigned TrigFrameWidth = 128;
  localparam int unsigned TrigHalfWidth = 16;
  localparam int unsigned TrigHalfFrameWidth = 64;
  localparam int unsigned RoWidth = 32;
  localparam int unsigned RecordWords = 27;
  localparam int unsigned ShortRecordWords = 2;
  localparam int unsigned Crc8Width = 8;
  localparam logic [7:0] Crc8Poly = 8'h07;
  localparam logic [7:0] Crc8Init = 8'h00;
  localparam int unsigned Crc16Width = 16;
  localparam logic [15:0] Crc16Poly = 16'h1021;
  localparam logic [15:0] Crc16Init = 16'hFFFF;

  // trigger frame fields
  localparam logic [1:0] TrigHeaderData = 2'b10;
  localparam logic [1:0] TrigHeaderControl = 2'b01;
  typedef enum logic [1:0] {
    CtrlIdle = 2'd0,
    CtrlAlign = 2'd1,
    CtrlPrbs = 2'd2
  } ctrl_type_e;
  localparam logic [95:0] AlignPayload = {12{8'hBC}};
  localparam logic [6:0] PrbsSeed = 7'h7F;

  // readout record fields
  typedef enum logic [3:0] {
    RecData = 4'hA,
    RecNoData = 4'hC,
    RecEmpty = 4'hE
  } rec_type_e;

  // parameter store
  localparam int unsigned ParamAddrWidth = 12;
  localparam int unsigned ParamDataWidth = 16;
  localparam int unsigned GoldenWords = 2560;
  localparam int unsigned GoldenCodeWidth = 22;
  localparam int unsigned ParamPedestalBase = 0;
  localparam int unsigned ParamGainBase = 64;
  localparam int unsigned ParamZsThresholdBase = 128;
  localparam int unsigned ParamScaleAddr = 192;
  localparam int unsigned ParamConvWeightBase = 193;
  localparam int unsigned ParamConvBiasBase = 265;
  localparam int unsigned ParamDenseWeightBase = 273;
  localparam int unsigned ParamDenseBiasBase = 2321;
  localparam int unsigned ParamMeanBase = 2337;
  localparam int unsigned ParamInvVarBase = 2353;
  localparam int unsigned ParamScoreThrBase = 2369;
  localparam int unsigned ParamWords = 2373;
  localparam int unsigned ScrubRoundCycles = GoldenWords;
  localparam int unsigned ScrubBudget = GoldenWords - ParamWords;
  localparam int unsigned ScrubReserve = 16;

  // Address map of a store as regions: every word from a region's base up to the next
  // region's base, or to the last word, has the region's working width. The map is the
  // one table of word widths, read by the store for its broadcast parity and by every
  // parameter bank for its parity check.
  localparam int unsigned MapWidthBits = 5;
  localparam int unsigned MapRegionsMax = 16;
  localparam int unsigned MapCountWidth = $clog2(MapRegionsMax + 1);

  typedef struct packed {
    logic [ParamAddrWidth-1:0] base;
    logic [MapWidthBits-1:0]   width;
  } map_region_t;

  typedef struct packed {
    logic [ParamAddrWidth:0] words;
    logic [MapCountWidth-1:0] regions;
    map_region_t [MapRegionsMax-1:0] region;
  } param_map_t;

  // working width of a word, zero outside the map
  function automatic int unsigned map_width(input param_map_t map,
                                            input logic [ParamAddrWidth-1:0] addr);
    int unsigned width;
    width = 0;
    for (int r = 0; r < MapRegionsMax; r++) begin
      if (r < 32'(map.regions) && 32'(addr) >= 32'(map.region[r].base)) begin
        width = 32'(map.region[r].width);
      end
    end
    return (32'(addr) < 32'(map.words)) ? width : 0;
  endfunction

  // broadcast parity over the word at its own width and its address
  function automatic logic map_parity(input param_map_t map,
                                      input logic [ParamAddrWidth-1:0] addr,
                                      input logic [ParamDataWidth-1:0] data);
    logic [ParamDataWidth-1:0] mask;
    mask = ParamDataWidth'((32'd1 << map_width(map, addr)) - 32'd1);
    return ^addr ^ ^(data & mask);
  endfunction

  function automatic param_map_t encoder_map();
    param_map_t map;
    map = '0;
    map.words = (ParamAddrWidth + 1)'(ParamWords);
    map.regions = MapCountWidth'(14);
    map.region[0] = '{base: ParamAddrWidth'(ParamPedestalBase), width: MapWidthBits'(PedestalWidth)};
    map.region[1] = '{base: ParamAddrWidth'(ParamGainBase), width: MapWidthBits'(GainWidth)};
    map.region[2] = '{base: ParamAddrWidth'(ParamZsThresholdBase),
                      width: MapWidthBits'(ZsThresholdWidth)};
    map.region[3] = '{base: ParamAddrWidth'(ParamScaleAddr), width: MapWidthBits'(ScaleWidth)};
    map.region[4] = '{base: ParamAddrWidth'(ParamConvWeightBase), width: MapWidthBits'(WeightWidth)};
    map.region[5] = '{base: ParamAddrWidth'(ParamConvBiasBase), width: MapWidthBits'(BiasWidth)};
    map.region[6] = '{base: ParamAddrWidth'(ParamDenseWeightBase), width: MapWidthBits'(WeightWidth)};
    map.region[7] = '{base: ParamAddrWidth'(ParamDenseBiasBase), width: MapWidthBits'(BiasWidth)};
    map.region[8] = '{base: ParamAddrWidth'(ParamMeanBase), width: MapWidthBits'(MeanWidth)};
    map.region[9] = '{base: ParamAddrWidth'(ParamInvVarBase), width: MapWidthBits'(InvVarWidth)};
    // each 24-bit threshold takes a 16-bit and an 8-bit word
    for (int k = 0; k < 2 * NumThresholds; k++) begin
      map.region[10+k] = '{base: ParamAddrWidth'(ParamScoreThrBase + k),
                           width: MapWidthBits'((k % 2 == 0) ? 16 : 8)};
    end
    return map;
  endfunction

  localparam param_map_t EncoderMap = encoder_map();

  // decoder parameters, addressed within the decoder's own store
  localparam int unsigned DecWeightBase = 0;
  localparam int unsigned DecBiasBase = 2048;
  localparam int unsigned DecConvWeightBase = 2176;
  localparam int unsigned DecConvBiasAddr = 2248;
  localparam int unsigned DecRthrBase = 2249;
  localparam int unsigned DecParamWords = 2253;
  localparam int unsigned DecScrubBudget = GoldenWords - DecParamWords;

  function automatic param_map_t decoder_map();
    param_map_t map;
    map = '0;
    map.words = (ParamAddrWidth + 1)'(DecParamWords);
    map.regions = MapCountWidth'(7);
    map.region[0] = '{base: ParamAddrWidth'(DecWeightBase), width: MapWidthBits'(WeightWidth)};
    map.region[1] = '{base: ParamAddrWidth'(DecBiasBase), width: MapWidthBits'(BiasWidth)};
    map.region[2] = '{base: ParamAddrWidth'(DecConvWeightBase), width: MapWidthBits'(WeightWidth)};
    // the transposed-convolution bias and the low word of RTHR[0] are both 16 bits
    map.region[3] = '{base: ParamAddrWidth'(DecConvBiasAddr), width: MapWidthBits'(BiasWidth)};
    map.region[4] = '{base: ParamAddrWidth'(DecRthrBase + 1), width: MapWidthBits'(8)};
    map.region[5] = '{base: ParamAddrWidth'(DecRthrBase + 2), width: MapWidthBits'(16)};
    map.region[6] = '{base: ParamAddrWidth'(DecRthrBase + 3), width: MapWidthBits'(8)};
    return map;
  endfunction

  localparam param_map_t DecoderMap = decoder_map();

  // software parameter space: bit 12 of PARAM_ADDR selects the decoder's store
  localparam int unsigned ParamSpaceWidth = ParamAddrWidth + 1;
  localparam int unsigned ParamStoreBit = ParamAddrWidth;
  localparam int unsigned DecParamSpaceBase = 1 << ParamAddrWidth;

  // lowest set bit of a request vector, zero when none is set, as a tree of 2:1 selects
  // of depth log2(width); narrower vectors are zero-extended and the unused nodes fold away
  localparam int unsigned FirstSetWidth = 128;
  localparam int unsigned FirstSetIndexWidth = 7;

  function automatic logic [FirstSetIndexWidth-1:0] first_set_index(
      input logic [FirstSetWidth-1:0] bits);
    logic [FirstSetWidth-1:0] any;
    logic [FirstSetWidth-1:0][FirstSetIndexWidth-1:0] index;
    any = bits;
    index = '0;
    for (int level = 0; level < FirstSetIndexWidth; level++) begin
      for (int node = 0; node < (FirstSetWidth >> (level + 1)); node++) begin
        index[node] = any[2*node] ? index[2*node]
                                  : index[2*node+1] | FirstSetIndexWidth'(1 << level);
        any[node] = any[2*node] || any[2*node+1];
      end
    end
    return any[0] ? index[0] : '0;
  endfunction

  // secded geometry (extended hamming)
  function automatic int unsigned secded_check_bits(input int unsigned data_width);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_width + r + 1) r++;
    return r + 1;
  endfunction

  // hamming position of data bit index, skipping the powers of two
  function automatic int unsigned secded_position(input int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned position = 3; position < 1024; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (count == index) return position;
        count++;
      end
    end
    return 0;
  endfunction

  // data bits covered by hamming check bit
  function automatic logic [255:0] secded_mask(input int unsigned data_width,
                                               input int unsigned check);
    logic [255:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < data_width; i++) begin
      mask[i] = ((secded_position(i) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  // score histogram: 32 bins and EXCLUDED per bank, each a 24-bit count under SECDED
  localparam int unsigned HistBins = 32;
  localparam int unsigned HistWords = HistBins + 1;
  localparam int unsigned HistExcluded = HistBins;
  localparam int unsigned HistBinWidth = 5;
  localparam int unsigned HistWordWidth = 6;
  localparam int unsigned HistBanks = 2;
  localparam int unsigned HistCountWidth = 24;
  localparam int unsigned HistCodeWidth = HistCountWidth + secded_check_bits(HistCountWidth);
  localparam int unsigned HistSeqWidth = 8;
  localparam int unsigned HistShiftWidth = 5;

  typedef enum logic {
    HistSourceScore = 1'b0,
    HistSourceError = 1'b1
  } hist_source_e;

  // HIST_SETUP, bit 0 the source, bits 5:1 the shift, bit 6 snapshot swaps
  typedef struct packed {
    logic snapshot;
    logic [HistShiftWidth-1:0] shift;
    logic source;
  } bz_hist_setup_t;

  localparam int unsigned HistSetupWidth = $bits(bz_hist_setup_t);
  localparam bz_hist_setup_t HistSetupReset = '{snapshot: 1'b1, shift: '0, source: 1'b0};

  // watchdog: monitors in WATCHDOG bit order, and the recovery scopes
  typedef enum int unsigned {
    MonFrame = 0,
    MonLock = 1,
    MonScrub = 2,
    MonReadout = 3,
    MonI2c = 4
  } monitor_e;
  localparam int unsigned NumMonitors = 5;
  localparam logic [NumMonitors-1:0] WatchdogReset = '1;

  typedef enum int unsigned {
    ScopeGrid = 0,
    ScopeStore = 1,
    ScopeDecStore = 2,
    ScopeReadout = 3,
    ScopeI2c = 4
  } scope_e;
  localparam int unsigned NumScopes = 5;
  localparam int unsigned NumStores = 2;

  localparam int unsigned LockBoundSlots = 64;
  localparam int unsigned ScrubBoundCycles = 2 * GoldenWords;
  localparam int unsigned ReadoutBoundCycles = 1024;
  localparam int unsigned I2cBoundCycles = 1 << 21;
  localparam int unsigned RecoveryCycles = 4;
  localparam int unsigned VerdictDelaySlots = 8;
  // records owed by the readout: eight entries, each with its own record and 65,535 drops
  localparam int unsigned OwedWidth = 20;

  // register map
  localparam int unsigned RegAddrWidth = 8;
  localparam int unsigned RegDataWidth = 8;
  localparam logic [3:0] I2cAddrBase = 4'b1001;
  localparam logic [7:0] IdValue = 8'hB2;
  localparam logic [7:0] VersionValue = 8'h09;
  localparam logic [7:0] RegId = 8'h00;
  localparam logic [7:0] RegVersion = 8'h01;
  localparam logic [7:0] RegCtrl = 8'h02;
  localparam logic [7:0] RegStatus = 8'h03;
  localparam logic [7:0] RegSticky0 = 8'h04;
  localparam logic [7:0] RegSticky1 = 8'h05;
  localparam logic [7:0] RegAnomalyMode = 8'h06;
  localparam logic [7:0] RegSticky2 = 8'h07;
  localparam logic [7:0] RegLatency = 8'h08;
  localparam logic [7:0] RegActShift = 8'h09;
  localparam logic [7:0] RegConvShift = 8'h0A;
  localparam logic [7:0] RegDenseShift = 8'h0B;
  localparam logic [7:0] RegEsumShift = 8'h0C;
  localparam logic [7:0] RegAlignLen = 8'h0D;
  localparam logic [7:0] RegPrbsLen = 8'h0E;
  localparam logic [7:0] RegPeriodLen = 8'h10;
  localparam logic [7:0] RegDecDenseShift = 8'h12;
  localparam logic [7:0] RegDecConvShift = 8'h13;
  localparam logic [7:0] RegParamAddr = 8'h14;
  localparam logic [7:0] RegParamData = 8'h16;
  localparam logic [7:0] RegParamStatus = 8'h18;
  localparam logic [7:0] RegBadAddr = 8'h1A;
  localparam logic [7:0] RegSnapCrossing = 8'h1C;
  localparam logic [7:0] RegSnapPeriod = 8'h1E;
  localparam logic [7:0] RegCounterBase = 8'h20;
  localparam logic [7:0] RegDecBadAddr = 8'h50;
  localparam logic [7:0] RegShape = 8'h52;
  localparam logic [7:0] RegDeadMask = 8'h54;
  localparam logic [7:0] RegDeadMaskLast = RegDeadMask + 8'(GridSize - 1);
  localparam logic [7:0] RegHistCounterBase = 8'h5C;
  localparam logic [7:0] RegHistSetup = 8'h62;
  localparam logic [7:0] RegHistCtrl = 8'h63;
  localparam logic [7:0] RegHistLastSetup = 8'h64;
  localparam logic [7:0] RegSticky3 = 8'h65;
  localparam logic [7:0] RegHistLastCrossing = 8'h66;
  localparam logic [7:0] RegHistLastPeriod = 8'h68;
  localparam logic [7:0] RegWdCounterBase = 8'h6A;
  localparam logic [7:0] RegWatchdog = 8'h6E;
  localparam logic [7:0] RegHistSeq = 8'h6F;
  localparam logic [7:0] RegHistBin = 8'h70;
  localparam logic [7:0] RegHistExcluded = RegHistBin + 8'(4 * HistBins);
  localparam logic [7:0] RegHistLast = RegHistExcluded + 8'd3;
  localparam logic [7:0] RegTrigPayload = 8'hF4;
  localparam int unsigned HistCtrlSwapBit = 0;
  localparam int unsigned HistUncorrectableBit = 31;

  // register reset values
  localparam logic [7:0] LatencyReset = 8'd64;
  localparam logic [4:0] ActShiftReset = 5'd8;
  localparam logic [4:0] ConvShiftReset = 5'd8;
  localparam logic [4:0] DenseShiftReset = 5'd10;
  localparam logic [3:0] EsumShiftReset = 4'd12;
  localparam logic [7:0] AlignLenReset = 8'd4;
  localparam logic [15:0] PrbsLenReset = 16'd16;
  localparam logic [11:0] PeriodLenReset = 12'hFFF;
  localparam logic [4:0] DecDenseShiftReset = 5'd6;
  localparam logic [4:0] DecConvShiftReset = 5'd8;

  // event counters, in register order
  typedef enum int unsigned {
    CntTmrCorrected = 0,
    CntGoldenCorrected = 1,
    CntGoldenUncorrectable = 2,
    CntBufferCorrected = 3,
    CntBufferUncorrectable = 4,
    CntParityHits = 5,
    CntSuspectFrames = 6,
    CntFcCorrected = 7,
    CntFcUncorrectable = 8,
    CntFcUnassigned = 9,
    CntFcReplaced = 10,
    CntFcPrelock = 11,
    CntFramingErrors = 12,
    CntRefusedWrites = 13,
    CntDroppedAccepts = 14,
    CntLostRecords = 15,
    CntLinkResets = 16,
    CntTrainingFrames = 17,
    CntAccepts = 18,
    CntDecGoldenCorrected = 19,
    CntDecGoldenUncorrectable = 20,
    CntDecParityHits = 21,
    CntHistCorrected = 22,
    CntHistUncorrectable = 23,
    CntHistParityHits = 24,
    CntSefiRecoveries = 25,
    CntI2cTimeouts = 26
  } counter_e;
  localparam int unsigned NumCounters = 27;
  // counters 22 to 24 lie at RegHistCounterBase, 25 and 26 at RegWdCounterBase
  localparam int unsigned FirstHistCounter = CntHistCorrected;
  localparam int unsigned FirstWdCounter = CntSefiRecoveries;
  localparam int unsigned CounterWidth = 16;

  // one bit per counted source, ORed across units; latency_refused only sets its flag
  typedef struct packed {
    logic wd_readout;
    logic wd_scrub;
    logic wd_lock;
    logic wd_frame;
    logic i2c_timeout;
    logic sefi_recovery;
    logic hist_parity_hit;
    logic hist_uncorrectable;
    logic hist_corrected;
    logic shape_refused;
    logic dec_parity_hit;
    logic dec_golden_uncorrectable;
    logic dec_golden_corrected;
    logic latency_refused;
    logic accept;
    logic training_frame;
    logic link_reset;
    logic lost_record;
    logic dropped_accept;
    logic refused_write;
    logic framing_error;
    logic fc_prelock;
    logic fc_replaced;
    logic fc_unassigned;
    logic fc_uncorrectable;
    logic fc_corrected;
    logic suspect_frame;
    logic parity_hit;
    logic buffer_uncorrectable;
    logic buffer_corrected;
    logic golden_uncorrectable;
    logic golden_corrected;
    logic tmr_mismatch;
  } bz_events_t;

  // sticky flag bits, STICKY1 in bits 15:8
  typedef enum int unsigned {
    StickyTmr = 0,
    StickyGoldenCorrected = 1,
    StickyGoldenUncorrectable = 2,
    StickyBufferCorrected = 3,
    StickyBufferUncorrectable = 4,
    StickyParity = 5,
    StickySuspect = 6,
    StickyFcCorrected = 7,
    StickyFcError = 8,
    StickyFraming = 9,
    StickyRefused = 10,
    StickyLatencyRefused = 11,
    StickyDrop = 12,
    StickyLost = 13,
    StickyDecGoldenCorrected = 14,
    StickyDecGoldenUncorrectable = 15,
    StickyDecParity = 16,
    StickyShapeRefused = 17,
    StickyHistCorrected = 18,
    StickyHistUncorrectable = 19,
    StickyHistParity = 20,
    StickyWdFrame = 21,
    StickyWdLock = 22,
    StickyWdScrub = 23,
    StickyWdReadout = 24,
    StickyWdI2c = 25
  } sticky_e;
  localparam int unsigned NumSticky = 26;

  // the one configuration struct, driven by the register file
  typedef struct packed {
    logic run;
    logic [LatencyWidth-1:0] latency;
    logic [ShiftWidth-1:0] act_shift;
    logic [ShiftWidth-1:0] conv_shift;
    logic [ShiftWidth-1:0] dense_shift;
    logic [EsumShiftWidth-1:0] esum_shift;
    logic [7:0] align_len;
    logic [15:0] prbs_len;
    logic [CrossingWidth-1:0] period_len;
    logic [NumThresholds-1:0][1:0] anomaly_mode;
    logic [ShiftWidth-1:0] dec_dense_shift;
    logic [ShiftWidth-1:0] dec_conv_shift;
    bz_shape_t shape;
    logic [NumChannels-1:0] dead_mask;
    bz_hist_setup_t hist_setup;
    logic [NumMonitors-1:0] watchdog;
    logic [TrigPayloadWidth-1:0] trig_payload;
  } bz_cfg_t;

  // the decoder runs when any anomaly bit uses the reconstruction error
  function automatic logic decoder_enabled(input bz_cfg_t cfg);
    logic enabled;
    enabled = 1'b0;
    for (int t = 0; t < NumThresholds; t++) begin
      enabled |= anomaly_mode_e'(cfg.anomaly_mode[t]) != ModeDistance;
    end
    return enabled;
  endfunction

  function automatic logic [NumThresholds-1:0] anomaly_bits(
      input logic [NumThresholds-1:0][1:0] mode, input logic [NumThresholds-1:0] distance,
      input logic [NumThresholds-1:0] reconstruction);
    logic [NumThresholds-1:0] bits;
    for (int t = 0; t < NumThresholds; t++) begin
      case (anomaly_mode_e'(mode[t]))
        ModeDistance: bits[t] = distance[t];
        ModeReconstruction: bits[t] = reconstruction[t];
        ModeEither: bits[t] = distance[t] || reconstruction[t];
        default: bits[t] = distance[t] && reconstruction[t];
      endcase
    end
    return bits;
  endfunction

  // slot grid from the timing unit
  typedef struct packed {
    logic locked;
    logic [PhaseWidth-1:0] phase;
    logic [LbRowAddrWidth-1:0] index;
    logic [SlotCountWidth-1:0] count;
    logic [CrossingWidth-1:0] crossing;
    logic [PeriodWidth-1:0] period;
  } bz_slot_t;

  // command actions, pulsed in phase 1 of the slot they act on
  typedef struct packed {
    logic accept;
    logic link_reset;
    logic cal_pulse;
    logic snapshot;
    logic crossing_reset;
    logic period_reset;
  } bz_cmd_t;

  // parameter broadcast write and parity reports
  typedef struct packed {
    logic valid;
    logic [ParamAddrWidth-1:0] addr;
    logic [ParamDataWidth-1:0] data;
    logic parity;
  } bz_param_wr_t;

  typedef struct packed {
    logic valid;
    logic [ParamAddrWidth-1:0] addr;
  } bz_param_hit_t;

  // register bus, one request per cycle, read data in the next cycle
  typedef struct packed {
    logic valid;
    logic write;
    logic [RegAddrWidth-1:0] addr;
    logic [RegDataWidth-1:0] wdata;
  } bz_reg_req_t;

  typedef struct packed {
    logic valid;
    logic [RegDataWidth-1:0] rdata;
  } bz_reg_rsp_t;

  // register file to weight store
  typedef struct packed {
    logic valid;
    logic write;
    logic [ParamAddrWidth-1:0] addr;
    logic [ParamDataWidth-1:0] data;
  } bz_ws_req_t;

  typedef struct packed {
    logic valid;
    logic uncorrectable;
    logic [ParamDataWidth-1:0] data;
  } bz_ws_rsp_t;

  typedef struct packed {
    logic idle;
    logic swept;
    logic bad_valid;
    logic [ParamAddrWidth-1:0] bad_addr;
    logic ready;
    logic round;
  } bz_ws_status_t;

  // capture to latency buffer
  // unsync is the most significant bit, so a word with it clear keeps the old check bits
  typedef struct packed {
    logic unsync;
    logic [CrossingWidth-1:0] crossing;
    logic [PeriodLowWidth-1:0] period_low;
    logic empty;
    logic raw_suspect;
  } bz_meta_t;

  typedef struct packed {
    logic valid;
    logic [LbRowAddrWidth-1:0] row;
    logic [PhaseWidth-1:0] quarter;
    logic [FeDataWidth-1:0] data;
  } bz_lb_wr_t;

  typedef struct packed {
    logic valid;
    logic [LbRowAddrWidth-1:0] row;
    bz_meta_t meta;
  } bz_lb_meta_wr_t;

  // readout to latency buffer
  typedef struct packed {
    logic valid;
    logic [LbRowAddrWidth-1:0] row;
  } bz_lb_rd_req_t;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] quarter;
    logic [LbRowWidth-1:0] data;
    logic meta_valid;
    logic [MetaCodeWidth-1:0] meta;
    logic cut;
  } bz_lb_rd_rsp_t;

  // capture's framing verdict, one cycle per slot after lock
  typedef struct packed {
    logic valid;
    logic present;
  } bz_verdict_t;

  // watchdog to the units: training after a relock, the slot's unsynchronized numbers
  // (valid with slot crossing), TAG_UNSYNC and the restoring stores
  typedef struct packed {
    logic train;
    logic tag_unsync;
    logic unsync;
    logic [NumStores-1:0] restoring;
  } bz_wd_status_t;

  // encoder result to trigger framer; latents holds the best-choice list, entry k at bits
  // 16k+15:16k, or the super-cell field while the encoder's copy of TRIG_PAYLOAD selects it
  typedef struct packed {
    logic valid;
    logic present;
    logic [TagWidth-1:0] tag;
    logic [NumThresholds-1:0] anomaly;
    logic [NumLatents*LatentWidth-1:0] latents;
    logic [EsumWidth-1:0] esum;
    logic suspect;
  } bz_trig_req_t;

  // encoder to decoder: latents in cycle 13, activations of word q in cycle c_q + 5
  typedef struct packed {
    logic valid;
    logic [NumLatents-1:0][LatentWidth-1:0] latents;
  } bz_dec_latents_t;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] quarter;
    logic [LanesPerWord-1:0][ActWidth-1:0] act;
  } bz_dec_act_t;

  // decoder to encoder in cycle 28: err > RTHR[t] and the decoder's suspect verdict, with
  // err itself for the histogram
  typedef struct packed {
    logic valid;
    logic [NumThresholds-1:0] recon;
    logic suspect;
    logic [ErrWidth-1:0] err;
  } bz_dec_rsp_t;

  // encoder to histogram in cycle 18: the slot's distance score
  typedef struct packed {
    logic valid;
    logic [ScoreWidth-1:0] score;
  } bz_hist_score_t;

  // register file to histogram: the swap command, one cycle, and the frozen-bank word that
  // a read addresses
  typedef struct packed {
    logic swap;
    logic [HistWordWidth-1:0] word;
  } bz_hist_req_t;

  // histogram to register file: the addressed word corrected, and the frozen bank's
  // period number and latched values
  typedef struct packed {
    logic uncorrectable;
    logic [HistCountWidth-1:0] count;
    logic [HistSeqWidth-1:0] seq;
    bz_hist_setup_t last_setup;
    logic [CrossingWidth-1:0] last_crossing;
    logic [PeriodWidth-1:0] last_period;
  } bz_hist_rsp_t;

  // Rebuilt rows inside the decoder, named for the testbench. Row i of h' holds output
  // 4f + j at index 4f + j. Step i of the grid holds rows 2i-1, 2i and 2i+1 at index 0, 1
  // and 2, of which row -1 (step 0) and row 2i+1 before step 3 are not complete.
  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] row;
    logic [DecRowOutputs-1:0][DecHiddenWidth-1:0] values;
  } bz_dec_hidden_t;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] step;
    logic [DecRowsPerStep-1:0][GridSize-1:0][ActWidth-1:0] rows;
  } bz_dec_grid_t;

endpackage
