// cover points of the test plan sampled by the bench classes at the ports, named
// <covergroup>.<coverpoint>.<bin> in the coverage data

typedef enum int {
  RegisterId           = 0,
  RegisterVersion      = 1,
  RegisterCtrl         = 2,
  RegisterStatus       = 3,
  RegisterSticky0      = 4,
  RegisterSticky1      = 5,
  RegisterLatency      = 6,
  RegisterActShift     = 7,
  RegisterConvShift    = 8,
  RegisterDenseShift   = 9,
  RegisterEsumShift    = 10,
  RegisterAlignLen     = 11,
  RegisterPrbsLen      = 12,
  RegisterPeriodLen    = 13,
  RegisterParamAddr    = 14,
  RegisterParamData    = 15,
  RegisterParamStatus  = 16,
  RegisterBadAddr      = 17,
  RegisterSnapCrossing = 18,
  RegisterSnapPeriod   = 19,
  RegisterCounter      = 20,
  RegisterUnmapped     = 21,
  RegisterAnomalyMode  = 22,
  RegisterSticky2      = 23,
  RegisterDecDense     = 24,
  RegisterDecConv      = 25,
  RegisterDecBadAddr   = 26,
  RegisterShape        = 27,
  RegisterDeadMask     = 28,
  RegisterHistSetup    = 29,
  RegisterHistCtrl     = 30,
  RegisterHistLastSetup = 31,
  RegisterHistLastCrossing = 32,
  RegisterHistLastPeriod = 33,
  RegisterHistSeq      = 34,
  RegisterHistBin      = 35,
  RegisterHistExcluded = 36,
  RegisterSticky3      = 37,
  RegisterWatchdog     = 38
} register_e;

typedef enum int {
  RefusedLatencyBelow     = 0,
  RefusedLatencyAbove     = 1,
  RefusedLatencyInRun     = 2,
  RefusedSettingInRun     = 3,
  RefusedWideSettingInRun = 4,
  RefusedLoadInRun        = 5,
  RefusedLoadOutOfRange   = 6,
  RefusedDecSettingInRun  = 7,
  RefusedDecLoadInRun     = 8,
  RefusedLoadAboveDecoder = 9,
  RefusedShapeFilters     = 10,
  RefusedShapeInRun       = 11,
  RefusedDeadMaskInRun    = 12,
  RefusedShapeHalfField   = 13,
  RefusedShapeLatentBits5 = 14,
  RefusedShapeLatentBits6 = 15,
  RefusedShapeLatentBits7 = 16,
  RefusedHistSetupInRun   = 17,
  RefusedWatchdogInRun    = 18
} refusal_e;

// how the two scores of a frame came out, with both fields of ANOMALY_MODE in one mode
typedef enum int {
  ScoresNeither      = 0,
  ScoresDistanceOnly = 1,
  ScoresReconOnly    = 2,
  ScoresBoth         = 3
} scores_e;

// verilator lint_off UNUSEDSIGNAL
class bz_cover;
  int unsigned code;
  int unsigned error_bit;
  int unsigned arrival_phase;
  int unsigned bytes_in_slot;
  bit prelock;
  int unsigned latency;
  int unsigned target;
  int unsigned frame_kind;
  bit suspect;
  bit throttle;
  bit energy_saturated;
  bit latent_at_max;
  bit latent_at_min;
  // latent width of a data frame on each link, and the width of a latent found at either
  // end of its range, 0 for none
  int unsigned full_link_width;
  int unsigned half_link_width;
  int unsigned full_link_max;
  int unsigned full_link_min;
  int unsigned half_link_max;
  int unsigned half_link_min;
  int unsigned half_link_kind;
  bit anomaly_0;
  bit anomaly_1;
  int unsigned record_kind;
  bit raw_suspect;
  bit no_frame;
  bit raw_uncorrectable;
  bit meta_uncorrectable;
  bit corrected;
  bit serializer_parity;
  register_e register_name;
  bit read_only;
  int unsigned counter;
  refusal_e refusal;
  bit locked;
  bit run_state;
  bit run_pending;
  bit store_busy;
  bit dec_enabled;
  bit dec_swept;
  int unsigned outcome;
  bit hidden_at_zero;
  bit hidden_at_max;
  bit recon_at_zero;
  bit recon_at_max;
  bit err_at_max;
  int unsigned bit_ns;
  bit other_address;
  bit glitches;
  int skew_ns;
  int unsigned rewrite_phase;
  int unsigned flip_offset;
  // histogram values found equal to the model
  int unsigned hist_word_index;
  int unsigned hist_read_outcome;
  bit hist_saturated;
  int unsigned hist_source_value;
  int unsigned hist_shift;
  int unsigned hist_cause;
  int unsigned hist_update_outcome;
  int unsigned hist_swap_cause;
  // WATCHDOG as read: the enables and the two state bits
  logic [7:0] watchdog_value;

  // last byte of the slot being received, with the code it was sent for
  bit slot_has_byte;
  logic [7:0] slot_byte;
  int slot_byte_phase;
  int slot_bytes;
  bit slot_byte_intended;
  logic [3:0] slot_intended_code;

  // register model of the bench, for the state and parameter address of a write
  bz_reg_model regs;

  covergroup fast_command_code;
    code: coverpoint code {
      bins idle = {FcIdle};
      bins accept = {FcAccept};
      bins crossing_reset = {FcCrossingReset};
      bins period_reset = {FcPeriodReset};
      bins link_reset = {FcLinkReset};
      bins cal_pulse = {FcCalPulse};
      bins snapshot = {FcSnapshot};
      bins unassigned_7 = {7};
      bins unassigned_8 = {8};
      bins unassigned_9 = {9};
      bins unassigned_10 = {10};
      bins unassigned_11 = {11};
      bins unassigned_12 = {12};
      bins unassigned_13 = {13};
      bins unassigned_14 = {14};
      bins unassigned_15 = {15};
    }
    arrival: coverpoint arrival_phase {bins phase[] = {[0 : 3]};}
    bytes: coverpoint bytes_in_slot {
      bins one = {1};
      bins replaced = {[2 : $]};
    }
  endgroup

  covergroup fast_command_corrected;
    position: coverpoint error_bit {bins bit_position[] = {[0 : 7]};}
  endgroup

  covergroup fast_command_double;
    position: coverpoint error_bit {bins bit_position[] = {[0 : 7]};}
  endgroup

  covergroup fast_command_prelock;
    byte_before_lock: coverpoint prelock {bins seen = {1};}
  endgroup

  covergroup crossing_reset;
    arrival: coverpoint arrival_phase {
      bins frame_edge = {0, 3};
      bins mid_frame = {1, 2};
    }
  endgroup

  covergroup period_reset;
    arrival: coverpoint arrival_phase {
      bins frame_edge = {0, 3};
      bins mid_frame = {1, 2};
    }
  endgroup

  covergroup accept;
    latency: coverpoint latency {
      bins shortest = {LatencyMin};
      bins between = {[LatencyMin + 1 : LatencyMax - 1]};
      bins longest = {LatencyMax};
    }
    target: coverpoint target {
      bins stored = {0};
      bins first_slot = {1};
      bins before_lock = {2};
    }
  endgroup

  covergroup trigger_frame;
    kind: coverpoint frame_kind {
      bins data = {0};
      bins idle = {1};
      bins alignment = {2};
      bins prbs = {3};
    }
    suspect: coverpoint suspect {bins set = {1};}
    throttle: coverpoint throttle {bins set = {1};}
    energy_saturated: coverpoint energy_saturated {bins set = {1};}
    latent_at_max: coverpoint latent_at_max {bins set = {1};}
    latent_at_min: coverpoint latent_at_min {bins set = {1};}
    anomaly_0: coverpoint anomaly_0 {bins set = {1};}
    anomaly_1: coverpoint anomaly_1 {bins set = {1};}
    full_link: coverpoint full_link_width {
      bins width_2 = {2};
      bins width_3 = {3};
      bins width_4 = {4};
      bins width_5 = {5};
      bins width_6 = {6};
    }
    half_link: coverpoint half_link_width {
      bins width_2 = {2};
      bins width_3 = {3};
      bins width_4 = {4};
      bins width_5 = {5};
      bins width_6 = {6};
    }
    full_link_latent_max: coverpoint full_link_max {
      bins width_2 = {2};
      bins width_3 = {3};
      bins width_4 = {4};
      bins width_5 = {5};
      bins width_6 = {6};
    }
    full_link_latent_min: coverpoint full_link_min {
      bins width_2 = {2};
      bins width_3 = {3};
      bins width_4 = {4};
      bins width_5 = {5};
      bins width_6 = {6};
    }
    half_link_latent_max: coverpoint half_link_max {
      bins width_2 = {2};
      bins width_3 = {3};
      bins width_4 = {4};
      bins width_5 = {5};
      bins width_6 = {6};
    }
    half_link_latent_min: coverpoint half_link_min {
      bins width_2 = {2};
      bins width_3 = {3};
      bins width_4 = {4};
      bins width_5 = {5};
      bins width_6 = {6};
    }
    half_link_kind: coverpoint half_link_kind {
      bins alignment = {2};
      bins prbs = {3};
    }
  endgroup

  covergroup record;
    kind: coverpoint record_kind {
      bins data = {RecData};
      bins no_data = {RecNoData};
      bins empty = {RecEmpty};
    }
    raw_suspect: coverpoint raw_suspect {bins set = {1};}
    no_frame: coverpoint no_frame {bins set = {1};}
    raw_uncorrectable: coverpoint raw_uncorrectable {bins set = {1};}
    meta_uncorrectable: coverpoint meta_uncorrectable {bins set = {1};}
    corrected: coverpoint corrected {bins set = {1};}
    serializer_parity: coverpoint serializer_parity {bins set = {1};}
  endgroup

  covergroup register_read;
    name: coverpoint register_name {
      bins id = {RegisterId};
      bins version = {RegisterVersion};
      bins ctrl = {RegisterCtrl};
      bins status = {RegisterStatus};
      bins sticky0 = {RegisterSticky0};
      bins sticky1 = {RegisterSticky1};
      bins latency = {RegisterLatency};
      bins act_shift = {RegisterActShift};
      bins conv_shift = {RegisterConvShift};
      bins dense_shift = {RegisterDenseShift};
      bins esum_shift = {RegisterEsumShift};
      bins align_len = {RegisterAlignLen};
      bins prbs_len = {RegisterPrbsLen};
      bins period_len = {RegisterPeriodLen};
      bins param_addr = {RegisterParamAddr};
      bins param_data = {RegisterParamData};
      bins param_status = {RegisterParamStatus};
      bins bad_addr = {RegisterBadAddr};
      bins snap_crossing = {RegisterSnapCrossing};
      bins snap_period = {RegisterSnapPeriod};
      bins unmapped = {RegisterUnmapped};
      bins anomaly_mode = {RegisterAnomalyMode};
      bins sticky2 = {RegisterSticky2};
      bins dec_dense_shift = {RegisterDecDense};
      bins dec_conv_shift = {RegisterDecConv};
      bins dec_bad_addr = {RegisterDecBadAddr};
      bins shape = {RegisterShape};
      bins dead_mask = {RegisterDeadMask};
      bins hist_setup = {RegisterHistSetup};
      bins hist_ctrl = {RegisterHistCtrl};
      bins hist_last_setup = {RegisterHistLastSetup};
      bins hist_last_crossing = {RegisterHistLastCrossing};
      bins hist_last_period = {RegisterHistLastPeriod};
      bins hist_seq = {RegisterHistSeq};
      bins hist_bin = {RegisterHistBin};
      bins hist_excluded = {RegisterHistExcluded};
      bins sticky3 = {RegisterSticky3};
      bins watchdog = {RegisterWatchdog};
    }
  endgroup

  covergroup counter_read;
    index: coverpoint counter {bins counter[] = {[0 : NumCounters - 1]};}
  endgroup

  covergroup register_write;
    name: coverpoint register_name {
      bins ctrl = {RegisterCtrl};
      bins sticky0 = {RegisterSticky0};
      bins sticky1 = {RegisterSticky1};
      bins latency = {RegisterLatency};
      bins act_shift = {RegisterActShift};
      bins conv_shift = {RegisterConvShift};
      bins dense_shift = {RegisterDenseShift};
      bins esum_shift = {RegisterEsumShift};
      bins align_len = {RegisterAlignLen};
      bins prbs_len = {RegisterPrbsLen};
      bins period_len = {RegisterPeriodLen};
      bins param_addr = {RegisterParamAddr};
      bins param_data = {RegisterParamData};
      bins unmapped = {RegisterUnmapped};
      bins anomaly_mode = {RegisterAnomalyMode};
      bins sticky2 = {RegisterSticky2};
      bins dec_dense_shift = {RegisterDecDense};
      bins dec_conv_shift = {RegisterDecConv};
      bins shape = {RegisterShape};
      bins dead_mask = {RegisterDeadMask};
      bins hist_setup = {RegisterHistSetup};
      bins hist_ctrl = {RegisterHistCtrl};
      bins sticky3 = {RegisterSticky3};
      bins watchdog = {RegisterWatchdog};
    }
    read_only: coverpoint read_only {bins ignored = {1};}
  endgroup

  covergroup refused_write;
    reason: coverpoint refusal {
      bins latency_below = {RefusedLatencyBelow};
      bins latency_above = {RefusedLatencyAbove};
      bins latency_in_run = {RefusedLatencyInRun};
      bins setting_in_run = {RefusedSettingInRun};
      bins wide_setting_in_run = {RefusedWideSettingInRun};
      bins load_in_run = {RefusedLoadInRun};
      bins load_out_of_range = {RefusedLoadOutOfRange};
      bins decoder_setting_in_run = {RefusedDecSettingInRun};
      bins decoder_load_in_run = {RefusedDecLoadInRun};
      bins load_above_decoder = {RefusedLoadAboveDecoder};
      bins shape_filters = {RefusedShapeFilters};
      bins shape_in_run = {RefusedShapeInRun};
      bins dead_mask_in_run = {RefusedDeadMaskInRun};
      bins shape_half_field = {RefusedShapeHalfField};
      bins shape_latent_bits_5 = {RefusedShapeLatentBits5};
      bins shape_latent_bits_6 = {RefusedShapeLatentBits6};
      bins shape_latent_bits_7 = {RefusedShapeLatentBits7};
      bins hist_setup_in_run = {RefusedHistSetupInRun};
      bins watchdog_in_run = {RefusedWatchdogInRun};
    }
  endgroup

  covergroup watchdog_read;
    enables: coverpoint watchdog_value[4:0] {
      bins all = {5'h1F};
      bins none = {5'h00};
      bins some = {[5'h01 : 5'h1E]};
    }
    tag_unsync: coverpoint watchdog_value[5] {bins set = {1};}
    restoring: coverpoint watchdog_value[6] {bins set = {1};}
  endgroup

  covergroup status_read;
    locked: coverpoint locked {bins set = {1};}
    run_state: coverpoint run_state {bins set = {1};}
    run_pending: coverpoint run_pending {bins set = {1};}
    store_busy: coverpoint store_busy {bins set = {1};}
    dec_enabled: coverpoint dec_enabled {
      bins clear = {0};
      bins set = {1};
    }
    dec_swept: coverpoint dec_swept {bins set = {1};}
  endgroup

  // anomaly bit t against its distance and reconstruction bits, per mode of its field
  covergroup anomaly_outcome;
    outcome: coverpoint outcome {
      bins distance_neither = {4 * ModeDistance + ScoresNeither};
      bins distance_distance_only = {4 * ModeDistance + ScoresDistanceOnly};
      bins distance_recon_only = {4 * ModeDistance + ScoresReconOnly};
      bins distance_both = {4 * ModeDistance + ScoresBoth};
      bins reconstruction_neither = {4 * ModeReconstruction + ScoresNeither};
      bins reconstruction_distance_only = {4 * ModeReconstruction + ScoresDistanceOnly};
      bins reconstruction_recon_only = {4 * ModeReconstruction + ScoresReconOnly};
      bins reconstruction_both = {4 * ModeReconstruction + ScoresBoth};
      bins either_neither = {4 * ModeEither + ScoresNeither};
      bins either_distance_only = {4 * ModeEither + ScoresDistanceOnly};
      bins either_recon_only = {4 * ModeEither + ScoresReconOnly};
      bins either_both = {4 * ModeEither + ScoresBoth};
      bins both_neither = {4 * ModeBoth + ScoresNeither};
      bins both_distance_only = {4 * ModeBoth + ScoresDistanceOnly};
      bins both_recon_only = {4 * ModeBoth + ScoresReconOnly};
      bins both_both = {4 * ModeBoth + ScoresBoth};
    }
  endgroup

  // rebuilt values of a slot on the clamps, and the largest error
  covergroup decoder_values;
    hidden_at_zero: coverpoint hidden_at_zero {bins set = {1};}
    hidden_at_max: coverpoint hidden_at_max {bins set = {1};}
    recon_at_zero: coverpoint recon_at_zero {bins set = {1};}
    recon_at_max: coverpoint recon_at_max {bins set = {1};}
    err_at_max: coverpoint err_at_max {bins set = {1};}
  endgroup

  covergroup i2c_transfer;
    rate: coverpoint bit_ns {
      bins fast_plus = {[0 : 1499]};
      bins fast = {[1500 : 4999]};
      bins standard = {[5000 : $]};
    }
    other_address: coverpoint other_address {bins ignored = {1};}
    glitches: coverpoint glitches {bins filtered = {1};}
    data_change: coverpoint skew_ns {
      bins before_scl_fall = {[$ : -1]};
      bins zero_hold = {0};
      bins after_scl_fall = {[1 : $]};
    }
  endgroup

  covergroup scrub_broken_word;
    rewrite: coverpoint rewrite_phase {bins phase[] = {[0 : 3]};}
  endgroup

  covergroup scrub_stale_word;
    rewrite: coverpoint rewrite_phase {bins phase[] = {[0 : 3]};}
  endgroup

  covergroup framer_word_flip;
    link_offset: coverpoint flip_offset {bins offset[] = {[0 : 3]};}
  endgroup

  // histogram words read and found equal to the model: each word with a count, the count
  // at saturation, and the SECDED outcome of the read
  covergroup hist_counted;
    word: coverpoint hist_word_index {
      bins bin[] = {[0 : HistBins - 1]};
      bins excluded = {HistExcluded};
    }
    saturated: coverpoint hist_saturated {bins set = {1};}
  endgroup

  covergroup hist_read;
    outcome: coverpoint hist_read_outcome {
      bins clean = {HistUpdateClean};
      bins corrected = {HistUpdateCorrected};
      bins uncorrectable = {HistUpdateUncorrectable};
      bins marked = {HistUpdateMarked};
    }
  endgroup

  // a period whose bank was read back equal to the model: the setting it counted with, why
  // frames went to EXCLUDED and what its updates found
  covergroup hist_setting;
    source: coverpoint hist_source_value {
      bins score = {HistSourceScore};
      bins error = {HistSourceError};
    }
    shift: coverpoint hist_shift {
      bins zero = {0};
      bins middle = {[1 : 22]};
      bins high = {[23 : 31]};
    }
  endgroup

  covergroup hist_exclusion;
    cause: coverpoint hist_cause {
      bins suspect = {HistExcludedSuspect};
      bins decoder_disabled = {HistExcludedDecoderOff};
      bins parity_hit = {HistExcludedParity};
      bins marked_bin = {HistExcludedMarkedBin};
      bins counted_nowhere = {HistCountedNowhere};
    }
  endgroup

  covergroup hist_update;
    outcome: coverpoint hist_update_outcome {
      bins clean = {HistUpdateClean};
      bins corrected = {HistUpdateCorrected};
      bins uncorrectable = {HistUpdateUncorrectable};
      bins marked = {HistUpdateMarked};
    }
  endgroup

  // a swap whose latched values were read back equal to the model, by its causes, and
  // snapshot commands that met HIST_SNAPSHOT clear
  covergroup hist_swap;
    cause: coverpoint hist_swap_cause {
      bins snapshot = {0};
      bins host = {1};
      bins setting = {2};
      bins two_in_one_slot = {3};
      bins snapshot_ignored = {4};
    }
  endgroup

  function new();
    fast_command_code = new();
    fast_command_corrected = new();
    fast_command_double = new();
    fast_command_prelock = new();
    crossing_reset = new();
    period_reset = new();
    accept = new();
    trigger_frame = new();
    record = new();
    register_read = new();
    counter_read = new();
    register_write = new();
    refused_write = new();
    status_read = new();
    watchdog_read = new();
    i2c_transfer = new();
    scrub_broken_word = new();
    scrub_stale_word = new();
    framer_word_flip = new();
    anomaly_outcome = new();
    decoder_values = new();
    hist_counted = new();
    hist_read = new();
    hist_setting = new();
    hist_exclusion = new();
    hist_update = new();
    hist_swap = new();
  endfunction

  // fast commands

  function void fc_prelock();
    prelock = 1'b1;
    fast_command_prelock.sample();
  endfunction

  function void fc_byte(input logic [7:0] word, input int phase, input bit intended_known,
                        input logic [3:0] intended);
    slot_has_byte = 1'b1;
    slot_byte = word;
    slot_byte_phase = phase;
    slot_bytes++;
    slot_byte_intended = intended_known;
    slot_intended_code = intended;
  endfunction

  // the last byte of a slot is the one decoded, errors are taken against the code it was
  // sent for because a double error does not name its bits
  function void fc_slot_end();
    logic [3:0] decoded;
    logic [7:0] errors;
    int status;
    if (!slot_has_byte) return;
    status = fc_decode(slot_byte, decoded);
    errors = slot_byte_intended ? slot_byte ^ fc_encode(slot_intended_code) : 8'h00;
    arrival_phase = slot_byte_phase;
    bytes_in_slot = slot_bytes;
    if (status != 2) begin
      code = decoded;
      fast_command_code.sample();
      if (decoded == FcCrossingReset) crossing_reset.sample();
      if (decoded == FcPeriodReset) period_reset.sample();
    end
    if (status == 1 && $countones(errors) == 1) begin
      for (int i = 0; i < 8; i++) begin
        if (errors[i]) begin
          error_bit = i;
          fast_command_corrected.sample();
        end
      end
    end
    if (status == 2 && $countones(errors) == 2) begin
      for (int i = 0; i < 8; i++) begin
        if (errors[i]) begin
          error_bit = i;
          fast_command_double.sample();
        end
      end
    end
    slot_has_byte = 1'b0;
    slot_bytes = 0;
  endfunction

  function void restart();
    slot_has_byte = 1'b0;
    slot_bytes = 0;
    foreach (hist_swaps_confirmed[i]) hist_swaps_confirmed[i] = 0;
  endfunction

  // accept acting at a slot
  function void accept_acts(input longint slot, input int unsigned accept_latency);
    latency = accept_latency;
    if (longint'(accept_latency) < slot) target = 0;
    else if (longint'(accept_latency) == slot) target = 1;
    else target = 2;
    accept.sample();
  endfunction

  // links

  // A frame in the link width it was received in, a half frame in bits 63:0, with the
  // latent width and count of its slot's format. A width of 0 stands for a slot whose
  // format was open, so its latents are not classified.
  function void trigger(input logic [127:0] frame, input bit half, input int width,
                        input int latents);
    int top;
    bit data;
    logic [5:0] field;
    logic [5:0] largest;
    logic [5:0] smallest;
    top = half ? 63 : 127;
    data = frame[top-:2] == TrigHeaderData;
    frame_kind = data ? 0 : 1 + int'(frame[top-10-:2]);
    suspect = data && frame[9];
    throttle = frame[8];
    energy_saturated = data && frame[19:10] == 10'h3FF;
    anomaly_0 = data && frame[top-11];
    anomaly_1 = data && frame[top-10];

    // latents k < K at the ends of the signed W-bit range
    latent_at_max = 1'b0;
    latent_at_min = 1'b0;
    if (data && width > 0) begin
      largest = 6'((1 << (width - 1)) - 1);
      smallest = 6'(1 << (width - 1));
      for (int k = 0; k < latents && 20 + width * (k + 1) <= top - 11; k++) begin
        field = 6'(frame >> (20 + width * k)) & 6'((1 << width) - 1);
        if (field == largest) latent_at_max = 1'b1;
        if (field == smallest) latent_at_min = 1'b1;
      end
    end

    full_link_width = (data && !half) ? width : 0;
    half_link_width = (data && half) ? width : 0;
    full_link_max = (latent_at_max && !half) ? width : 0;
    full_link_min = (latent_at_min && !half) ? width : 0;
    half_link_max = (latent_at_max && half) ? width : 0;
    half_link_min = (latent_at_min && half) ? width : 0;
    half_link_kind = half ? frame_kind : 0;
    trigger_frame.sample();
  endfunction

  function void readout(input logic [31:0] header, input logic [31:0] trailer);
    record_kind = header[31:28];
    raw_suspect = header[27];
    no_frame = header[26];
    raw_uncorrectable = trailer[31];
    meta_uncorrectable = trailer[30];
    corrected = trailer[29];
    serializer_parity = trailer[28];
    record.sample();
  endfunction

  // registers

  function register_e register_at(input logic [7:0] address);
    if (bz_reg_model::counter_index(address) >= 0) return RegisterCounter;
    if (address >= RegDeadMask && address <= RegDeadMaskLast) return RegisterDeadMask;
    if (address >= RegHistExcluded && address <= RegHistLast) return RegisterHistExcluded;
    if (bz_reg_model::hist_word_address(address)) return RegisterHistBin;
    case (address)
      RegId: return RegisterId;
      RegVersion: return RegisterVersion;
      RegCtrl: return RegisterCtrl;
      RegStatus: return RegisterStatus;
      RegSticky0: return RegisterSticky0;
      RegSticky1: return RegisterSticky1;
      RegLatency: return RegisterLatency;
      RegActShift: return RegisterActShift;
      RegConvShift: return RegisterConvShift;
      RegDenseShift: return RegisterDenseShift;
      RegEsumShift: return RegisterEsumShift;
      RegAlignLen: return RegisterAlignLen;
      RegPrbsLen, RegPrbsLen + 1: return RegisterPrbsLen;
      RegPeriodLen, RegPeriodLen + 1: return RegisterPeriodLen;
      RegParamAddr, RegParamAddr + 1: return RegisterParamAddr;
      RegParamData, RegParamData + 1: return RegisterParamData;
      RegParamStatus: return RegisterParamStatus;
      RegBadAddr, RegBadAddr + 1: return RegisterBadAddr;
      RegSnapCrossing, RegSnapCrossing + 1: return RegisterSnapCrossing;
      RegSnapPeriod, RegSnapPeriod + 1: return RegisterSnapPeriod;
      RegAnomalyMode: return RegisterAnomalyMode;
      RegSticky2: return RegisterSticky2;
      RegDecDenseShift: return RegisterDecDense;
      RegDecConvShift: return RegisterDecConv;
      RegDecBadAddr, RegDecBadAddr + 1: return RegisterDecBadAddr;
      RegShape, RegShape + 1: return RegisterShape;
      RegHistSetup: return RegisterHistSetup;
      RegHistCtrl: return RegisterHistCtrl;
      RegHistLastSetup: return RegisterHistLastSetup;
      RegHistLastCrossing, RegHistLastCrossing + 1: return RegisterHistLastCrossing;
      RegHistLastPeriod, RegHistLastPeriod + 1: return RegisterHistLastPeriod;
      RegHistSeq: return RegisterHistSeq;
      RegSticky3: return RegisterSticky3;
      RegWatchdog: return RegisterWatchdog;
      default: return RegisterUnmapped;
    endcase
  endfunction

  function bit wide_register(input register_e name);
    return name inside {RegisterPrbsLen, RegisterPeriodLen, RegisterParamAddr, RegisterParamData,
                        RegisterBadAddr, RegisterSnapCrossing, RegisterSnapPeriod,
                        RegisterCounter, RegisterDecBadAddr, RegisterShape,
                        RegisterHistLastCrossing, RegisterHistLastPeriod, RegisterHistBin,
                        RegisterHistExcluded};
  endfunction

  // the byte that latches a wide register, its low byte
  function bit low_byte(input register_e name, input logic [7:0] address);
    if (name == RegisterHistBin || name == RegisterHistExcluded) return address[1:0] == 2'd0;
    return !address[0];
  endfunction

  function logic [7:0] next_pointer(input logic [7:0] address);
    if (address == RegParamData + 1) return RegParamData;
    return address + 8'd1;
  endfunction

  function void refused(input refusal_e reason);
    refusal = reason;
    refused_write.sample();
  endfunction

  // Every cause of a SHAPE write refused in the configuration state is sampled, although
  // the block counts the write once. The full link's 96-bit field holds 16 latents of 6
  // bits, so only the half link's field can be exceeded.
  function void shape_refusals(input logic [15:0] value);
    int code;
    int latents;
    code = int'(value[13:11]);
    latents = int'(value[7:4]) + 1;
    if (!shape_allowed(value[3], value[2:0])) refused(RefusedShapeFilters);
    case (code)
      5: refused(RefusedShapeLatentBits5);
      6: refused(RefusedShapeLatentBits6);
      7: refused(RefusedShapeLatentBits7);
      default:
      if (value[14] && latents * (LatentWidth - code) > TrigHalfLatentBits)
        refused(RefusedShapeHalfField);
    endcase
  endfunction

  // an acknowledged write transfer, refusals judged with the state before it
  function void register_write_transfer(input logic [7:0] pointer, input logic [7:0] data[$]);
    logic [7:0] address;
    logic [7:0] low;
    bit run;
    int unsigned param_address;
    address = pointer;
    low = 8'h00;
    run = (regs != null) && regs.cfg.run;
    param_address = (regs != null) ? int'(regs.param_addr) : 0;
    foreach (data[i]) begin
      register_name = register_at(address);
      if (wide_register(register_name) && low_byte(register_name, address)) begin
        low = data[i];
      end else begin
        read_only = register_name inside {RegisterId, RegisterVersion, RegisterStatus,
                                          RegisterParamStatus, RegisterBadAddr,
                                          RegisterSnapCrossing, RegisterSnapPeriod,
                                          RegisterCounter, RegisterDecBadAddr,
                                          RegisterHistLastSetup, RegisterHistLastCrossing,
                                          RegisterHistLastPeriod, RegisterHistSeq,
                                          RegisterHistBin, RegisterHistExcluded};
        register_write.sample();
        case (register_name)
          RegisterLatency: begin
            if (data[i] < LatencyMin) refused(RefusedLatencyBelow);
            else if (data[i] > LatencyMax) refused(RefusedLatencyAbove);
            else if (run) refused(RefusedLatencyInRun);
          end
          RegisterActShift, RegisterConvShift, RegisterDenseShift, RegisterEsumShift,
              RegisterAlignLen:
          if (run) refused(RefusedSettingInRun);
          RegisterPrbsLen, RegisterPeriodLen: if (run) refused(RefusedWideSettingInRun);
          RegisterAnomalyMode, RegisterDecDense, RegisterDecConv:
          if (run) refused(RefusedDecSettingInRun);
          RegisterShape: begin
            if (run) refused(RefusedShapeInRun);
            else shape_refusals({data[i], low});
          end
          RegisterDeadMask: if (run) refused(RefusedDeadMaskInRun);
          RegisterHistSetup: if (run) refused(RefusedHistSetupInRun);
          RegisterWatchdog: if (run) refused(RefusedWatchdogInRun);
          RegisterParamAddr: param_address = int'({data[i][4:0], low});
          RegisterParamData: begin
            if (run && param_address >= DecParamSpaceBase) refused(RefusedDecLoadInRun);
            else if (run) refused(RefusedLoadInRun);
            else if (param_address >= DecParamSpaceBase + DecParamWords)
              refused(RefusedLoadAboveDecoder);
            else if (param_address >= ParamWords && param_address < DecParamSpaceBase)
              refused(RefusedLoadOutOfRange);
            else param_address = (param_address + 1) % (1 << ParamSpaceWidth);
          end
          default: ;
        endcase
      end
      address = next_pointer(address);
    end
  endfunction

  // an acknowledged read transfer, a register counts as read at its low byte
  function void register_read_transfer(input logic [7:0] pointer, input logic [7:0] data[$]);
    logic [7:0] address;
    address = pointer;
    foreach (data[i]) begin
      register_name = register_at(address);
      if (register_name == RegisterCounter) begin
        if (!address[0]) begin
          counter = bz_reg_model::counter_index(address);
          counter_read.sample();
        end
      end else if (!wide_register(register_name) || low_byte(register_name, address)) begin
        register_read.sample();
      end
      if (register_name == RegisterWatchdog) begin
        watchdog_value = data[i];
        watchdog_read.sample();
      end
      if (register_name == RegisterStatus) begin
        locked = data[i][0];
        run_state = data[i][1];
        run_pending = data[i][2];
        store_busy = data[i][5];
        dec_enabled = data[i][6];
        dec_swept = data[i][7];
        status_read.sample();
      end
      address = next_pointer(address);
    end
  endfunction

  function void i2c_bus(input int unsigned bit_time, input int skew, input bit glitching,
                        input bit acknowledged);
    bit_ns = bit_time;
    skew_ns = skew;
    glitches = glitching;
    other_address = !acknowledged;
    i2c_transfer.sample();
  endfunction

  // sweep rewrites of a word at a phase of the slot grid, from the same-cycle test
  function void scrub_rewrite(input bit stale, input int phase);
    rewrite_phase = phase;
    if (stale) scrub_stale_word.sample();
    else scrub_broken_word.sample();
  endfunction

  // anomaly bit of a compared frame with its two scores
  function void anomaly(input logic [1:0] mode, input bit distance, input bit recon);
    outcome = 4 * int'(mode) + 2 * int'(recon) + int'(distance);
    anomaly_outcome.sample();
  endfunction

  // rebuilt values of one slot found equal to the model
  function void decoder_slot(input bit hidden_zero, input bit hidden_max, input bit recon_zero,
                             input bit recon_max, input longint err);
    hidden_at_zero = hidden_zero;
    hidden_at_max = hidden_max;
    recon_at_zero = recon_zero;
    recon_at_max = recon_max;
    err_at_max = err == 64 * 255 * 255;
    decoder_values.sample();
  endfunction

  // flip of a framer frame-word copy, by cycle from the one in which its word is on the link
  function void framer_flip(input int offset);
    flip_offset = offset;
    framer_word_flip.sample();
  endfunction

  // histogram

  function void hist_word(input int word, input logic [31:0] value, input int flips,
                          input bit marked);
    if (marked) hist_read_outcome = HistUpdateMarked;
    else if (flips >= 2) hist_read_outcome = HistUpdateUncorrectable;
    else hist_read_outcome = (flips == 1) ? HistUpdateCorrected : HistUpdateClean;
    hist_read.sample();
    if (value[HistUncorrectableBit] || value[HistCountWidth-1:0] == 0) return;
    hist_word_index = word;
    hist_saturated = value[HistCountWidth-1:0] == HistCountWidth'(HistCountMax);
    hist_counted.sample();
  endfunction

  function void hist_period(input bz_hist_period period);
    bit counted;
    counted = 1'b0;
    for (int w = 0; w < HistBins; w++) counted |= period.counts[w] != 0;
    if (counted) begin
      hist_source_value = period.setting.source;
      hist_shift = period.setting.shift;
      hist_setting.sample();
    end
    foreach (period.exclusions[i]) begin
      if (period.exclusions[i] == 0) continue;
      hist_cause = i;
      hist_exclusion.sample();
    end
    foreach (period.updates[i]) begin
      if (period.updates[i] == 0) continue;
      hist_update_outcome = i;
      hist_update.sample();
    end
  endfunction

  // HIST_SEQ found equal to the model confirms every swap up to the period's, so each
  // kind of swap made since the last such read is sampled
  int hist_swaps_confirmed[HistSwapKinds];

  function void hist_latched(input bz_hist_period period);
    for (int kind = 0; kind < HistSwapKinds; kind++) begin
      if (period.swaps_by_kind[kind] > hist_swaps_confirmed[kind]) begin
        hist_swap_cause = kind;
        hist_swap.sample();
      end
      hist_swaps_confirmed[kind] = period.swaps_by_kind[kind];
    end
    if (period.snapshots_ignored > 0) begin
      hist_swap_cause = 4;
      hist_swap.sample();
    end
  endfunction
endclass
// verilator lint_on UNUSEDSIGNAL
