// parameter word of either store by its software address, decoder words from 4,096
function automatic logic [ParamDataWidth-1:0] campaign_word(input int address);
  if (address >= DecParamSpaceBase) return env.params.dec_words[address-DecParamSpaceBase];
  return env.params.words[address];
endfunction

function automatic bit campaign_is_word(input int address);
  return (address >= 0 && address < ParamWords) || (address >= DecParamSpaceBase &&
                                                    address < DecParamSpaceBase + DecParamWords);
endfunction

// decoder words into the decoder's golden sram between two clock edges
task automatic campaign_deposit_decoder(input int first = 0, input int count = DecParamWords);
  for (int address = first; address < first + count; address++) begin
    golden_data = env.params.dec_words[address];
    #1ps;
    `BZ_DEC_GOLDEN_MEM[address] = golden_code;
  end
endtask

// both golden copies deposited during reset, the decoder enabled before the run request,
// so that the run state waits for the decoder's first round; a shape other than the reset
// one has 0 in the words it does not read, and a dead-channel mask is written with the shape
task automatic campaign_bring_up_decoder(input int latency, input logic [3:0] mode,
                                         input bit draw = 1'b1,
                                         input logic [15:0] shape = 16'(ShapeReset),
                                         input logic [NumChannels-1:0] mask = '0,
                                         input logic [7:0] hist_setup = 8'(HistSetupReset),
                                         input int payload = PayloadLatents);
  bit shaped;
  shaped = shape[ShapeWidth-1:0] != ShapeReset;
  if (draw) env.params.draw_decoder(seed * 7 + 6);
  if (shaped) env.params.zero_unread(bz_shape_t'(shape[ShapeWidth-1:0]));
  vif.rst_n = 1'b0;
  env.wait_cycles(4);
  deposit_golden();
  campaign_deposit_decoder();
  env.hard_reset(8);
  env.wait_cycles(ScrubRoundCycles + 100);
  env.write_settings(latency);
  if (shaped) env.write_shape(shape);
  if (mask != '0) begin
    logic [7:0] data[$];
    for (int row = 0; row < GridSize; row++) data.push_back(mask[GridSize*row+:GridSize]);
    env.write_setting(RegDeadMask, data);
  end
  env.write_anomaly_mode(mode);
  if (hist_setup != 8'(HistSetupReset)) env.hist_write_setup(hist_setup);
  if (payload != PayloadLatents) begin
    logic [7:0] data[$];
    data = {8'(payload)};
    env.write_setting(RegTrigPayload, data);
  end
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
endtask

// first parameter address of a working bank, -1 for a bank the address map does not name;
// decoder banks are given in the software space, 4,096 above their address in their store
function automatic int campaign_bank_base(input string bank);
  for (int f = 0; f < NumFilters; f++) begin
    if (bank == $sformatf("u_decoder.u_dense.g_group[%0d].u_group.u_weight_bank", f))
      return DecParamSpaceBase + DecWeightBase + ConvOutSize * ConvOutSize * NumLatents * f;
    if (bank == $sformatf("u_decoder.u_dense.g_group[%0d].u_group.u_bias_bank", f))
      return DecParamSpaceBase + DecBiasBase + ConvOutSize * ConvOutSize * f;
    if (bank == $sformatf("u_decoder.u_tconv.g_filter[%0d].u_filter.u_weight_bank", f))
      return DecParamSpaceBase + DecConvWeightBase + KernelSize * KernelSize * f;
  end
  for (int t = 0; t < NumThresholds; t++) begin
    if (bank == $sformatf("u_decoder.u_error.g_threshold[%0d].u_low_bank", t))
      return DecParamSpaceBase + DecRthrBase + 2 * t;
    if (bank == $sformatf("u_decoder.u_error.g_threshold[%0d].u_high_bank", t))
      return DecParamSpaceBase + DecRthrBase + 2 * t + 1;
  end
  if (bank == "u_decoder.u_tconv.u_bias_bank") return DecParamSpaceBase + DecConvBiasAddr;
  for (int f = 0; f < NumFilters; f++) begin
    if (bank == $sformatf("u_encoder.u_conv.g_filter[%0d].u_filter.u_weight_bank", f))
      return ParamConvWeightBase + KernelSize * KernelSize * f;
    if (bank == $sformatf("u_encoder.u_conv.g_filter[%0d].u_filter.u_bias_bank", f))
      return ParamConvBiasBase + f;
  end
  for (int k = 0; k < NumLatents; k++) begin
    if (bank == $sformatf("u_encoder.u_dense.g_latent[%0d].u_latent.u_weight_bank", k))
      return ParamDenseWeightBase + DenseInputs * k;
    if (bank == $sformatf("u_encoder.u_dense.g_latent[%0d].u_latent.u_bias_bank", k))
      return ParamDenseBiasBase + k;
  end
  case (bank)
    "u_encoder.u_capture.u_pedestal_bank": return ParamPedestalBase;
    "u_encoder.u_capture.u_gain_bank": return ParamGainBase;
    "u_encoder.u_capture.u_threshold_bank": return ParamZsThresholdBase;
    "u_encoder.u_capture.u_scale_bank": return ParamScaleAddr;
    "u_encoder.u_scorer.u_mean_bank": return ParamMeanBase;
    "u_encoder.u_scorer.u_inv_var_bank": return ParamInvVarBase;
    "u_encoder.u_scorer.g_threshold[0].u_low_bank": return ParamScoreThrBase;
    "u_encoder.u_scorer.g_threshold[0].u_high_bank": return ParamScoreThrBase + 1;
    "u_encoder.u_scorer.g_threshold[1].u_low_bank": return ParamScoreThrBase + 2;
    "u_encoder.u_scorer.g_threshold[1].u_high_bank": return ParamScoreThrBase + 3;
    default: return -1;
  endcase
endfunction

typedef enum int {
  WatchArming,
  WatchArmed,
  WatchFlipped
} watch_state_e;

task automatic campaign_peek(input bit working, input int index, input int address,
                             output logic [63:0] value);
  int memory_address;
  memory_address = (address >= DecParamSpaceBase) ? address - DecParamSpaceBase : address;
  if (working) upset_peek_flop(index, value);
  else upset_peek_memory(index, memory_address, value);
endtask

function automatic bit campaign_in_decoder(input string name);
  return name.substr(0, 9) == "u_decoder.";
endfunction

function automatic bit campaign_in_decoder_store(input string name);
  return name.substr(0, 11) == "u_dec_store.";
endfunction

function automatic string upset_flop_word_field(input int index);
  string name;
  name = upset_flop_name[index];
  return name.substr(name.len() - 6, name.len() - 1);
endfunction

// the flip runs in a process of its own, beside the processes that serve the generated
// routines
bit flip_request;
bit flip_in_flop;
int flip_index;
int flip_address;
int flip_bit;
logic [63:0] flip_window[2];

initial begin
  flip_request = 1'b0;
  forever begin
    wait (flip_request);
    for (int pass = 0; pass < 2; pass++) begin
      if (flip_in_flop) upset_window_flop(flip_index, flip_bit, flip_window[pass]);
      else upset_window_memory(flip_index, flip_address, flip_bit, flip_window[pass]);
      if (pass == 0) begin
        if (flip_in_flop) upset_flip_flop(flip_index, flip_bit);
        else upset_flip_memory(flip_index, flip_address, flip_bit);
      end
    end
    flip_request = 1'b0;
  end
end

// state shared by the campaign's processes, kept out of the task because the simulator
// cannot write task variables that a forked process also uses
bz_rng campaign_rng;
bz_rng campaign_control_rng;
int watch_index[int];
bit watch_working[int];
logic [63:0] watch_value[int];
logic [63:0] watch_parity[int];
longint watch_start[int];
watch_state_e watch_state[int];
bit address_busy[int];
bit watch_unread[int];
int repaired;
longint largest_repair;
int unread_repaired;
longint largest_unread_repair;
bit traffic_done;
bit control_done;
int campaign_accepts;
int control_accesses;
int decoder_readbacks;

// The histogram after the upsets: a snapshot swap freezes the bank that counted the whole
// campaign, which is read without the model's exact compare, because upsets the model does
// not know may move frames. Every frame of the period must be counted once, less one per
// word an update found uncorrectable, and a frame may leave its bin for EXCLUDED only with a
// counted parity hit or a mark. A word read with bit 31 holds its data bits as stored, so
// its count is known only to lie between 0 and the model's, and the sum is then bounded.
localparam int CampaignHistShift = 14;

task automatic campaign_hist_check();
  logic [7:0] data[$];
  logic [7:0] tail[$];
  logic [7:0] counters[$];
  bz_hist_period period;
  int slot;
  int frames;
  int uncorrectable;
  int parity_hits;
  int corrected;
  longint known;
  longint unknown_bound;
  longint left_bins;
  longint left;
  longint expected;
  int uncertain[$];
  bit marked_excluded;
  string marked;
  // the last slow-control access must have ended, the bus is shared
  wait (control_done);
  slot = env.slot_number + 2;
  env.command(slot, FcSnapshot, 0);
  env.wait_until(env.cycle_of(slot + 12, 3));
  env.reg_read(RegHistSeq, 1 + 4 * HistWords, data);
  env.reg_read(RegHistLastSetup, int'(RegHistSeq - RegHistLastSetup) + 1, tail);
  env.reg_read(RegHistCounterBase, 2 * (NumCounters - FirstHistCounter), counters);
  corrected = int'({counters[1], counters[0]});
  uncorrectable = int'({counters[3], counters[2]});
  parity_hits = int'({counters[5], counters[4]});

  period = env.chain.hist.frozen();
  if (tail[$] != data[0] || data[0] != env.chain.hist.seq() || period.closed_slot != slot) begin
    env.error($sformatf("campaign histogram: HIST_SEQ %0d then %0d, the model made %0d swaps, the last at slot %0d, the snapshot was at %0d",
                        data[0], tail[$], env.chain.hist.seq(), period.closed_slot, slot));
    return;
  end
  void'(env.hist_check_latched(tail, period));
  frames = period.frames;

  // words of unknown count, then the frames each known bin lost
  known = 0;
  unknown_bound = 0;
  left_bins = 0;
  marked = "";
  marked_excluded = 1'b0;
  for (int w = 0; w < HistWords; w++) begin
    logic [31:0] value;
    value = {data[4*w+4], data[4*w+3], data[4*w+2], data[4*w+1]};
    if (period.unknown[w]) uncertain.push_back(w);
    if (value[30:HistCountWidth] != 0)
      env.error($sformatf("campaign histogram: word %0d reads %h", w, value));
    if (value[HistUncorrectableBit]) begin
      marked = {marked, $sformatf(" %0d", w)};
      if (w == HistExcluded) marked_excluded = 1'b1;
      else unknown_bound += period.counts[w];
      continue;
    end
    known += value[HistCountWidth-1:0];
    if (w == HistExcluded) continue;
    left = period.counts[w] - longint'(value[HistCountWidth-1:0]);
    if (left < 0)
      env.error($sformatf("campaign histogram: bin %0d counts %0d, %0d more than the model's frames",
                          w, value[HistCountWidth-1:0], -left));
    else left_bins += left;
  end
  if (uncertain.size() > 0)
    env.error($sformatf("campaign histogram: %0d words of the model are not exact", uncertain.size()));
  if (left_bins > parity_hits)
    env.error($sformatf("campaign histogram: %0d frames left unmarked bins for EXCLUDED with %0d parity hits counted",
                        left_bins, parity_hits));

  // every frame counted once, less one per uncorrectable word
  expected = longint'(frames) - longint'(uncorrectable);
  if (marked == "" && known != expected)
    env.error($sformatf("campaign histogram: bins and EXCLUDED hold %0d frames, %0d expected (%0d frames, %0d uncorrectable)",
                        known, expected, frames, uncorrectable));
  if (marked != "" && (known > expected ||
                       (!marked_excluded && known + unknown_bound < expected)))
    env.error($sformatf("campaign histogram: %0d frames in words read clean, %0d expected less up to %0d in words%s read with bit 31",
                        known, expected, unknown_bound, marked));
  if (marked != "") $display("campaign: histogram words read with bit 31:%s", marked);
  $display("campaign: histogram of %0d frames, %0d in words read clean, %0d left bins, HIST_CORRECTED %0d, HIST_UNCORRECTABLE %0d, HIST_PARITY_HITS %0d",
           frames, known, left_bins, corrected, uncorrectable, parity_hits);
endtask

// random single upsets over every flop and memory bit of the elaborated design
task automatic test_campaign();
  int upsets;
  int gap_min;
  int gap_max;
  longint flop_prefix[UpsetFlops + 1];
  longint memory_prefix[UpsetMemories + 1];
  int flop_address[UpsetFlops];
  int golden_memory;
  longint busy_until[string];
  bit flops_hit[int];
  bit flop_bits_hit[longint];
  bit memory_bits_hit[longint];
  int flop_upsets;
  int memory_upsets;
  int watched;
  int dec_golden_memory;
  longint decoder_flop_bits;
  longint decoder_store_flop_bits;
  int decoder_upsets;
  int decoder_store_flop_upsets;
  int decoder_golden_upsets;
  int decoder_words_watched;
  int unread_watched;
  logic [3:0] mode;
  logic [15:0] shape;
  logic [NumChannels-1:0] mask;
  int payload;
  campaign_rng = new(seed + 2600);
  campaign_control_rng = new(seed + 2700);
  upsets = 120;
  gap_min = 60;
  gap_max = 400;
  void'($value$plusargs("UPSETS=%d", upsets));
  void'($value$plusargs("UPSET_GAP_MIN=%d", gap_min));
  void'($value$plusargs("UPSET_GAP_MAX=%d", gap_max));
  shape = 16'(ShapeReset);
  void'($value$plusargs("CAMPAIGN_SHAPE=%h", shape));
  mask = '0;
  void'($value$plusargs("CAMPAIGN_MASK=%h", mask));
  payload = PayloadLatents;
  if ($test$plusargs("CAMPAIGN_BEST")) payload = PayloadBest;
  if ($test$plusargs("CAMPAIGN_SUPER")) payload = PayloadSuper;

  // half link at the widest latents that the shape's latents fit into 32 bits
  if ($test$plusargs("CAMPAIGN_HALF")) begin
    int width;
    width = LatentWidth;
    while ((int'(shape[7:4]) + 1) * width > int'(TrigHalfLatentBits)) width--;
    shape[14] = 1'b1;
    shape[13:11] = 3'(LatentWidth - width);
  end

  // target list from the build
  if (UpsetFlops == 0 || UpsetFlopBits == 0 || UpsetMemories == 0 || UpsetMemoryBits == 0)
    $fatal(1, "campaign: empty target list");
  flop_prefix[0] = 0;
  for (int i = 0; i < UpsetFlops; i++) begin
    if (upset_flop_width[i] <= 0) $fatal(1, "campaign: flop %s has no bits", upset_flop_name[i]);
    flop_prefix[i+1] = flop_prefix[i] + longint'(upset_flop_width[i]);
    flop_address[i] = -1;
    if (upset_flop_word[i] >= 0) begin
      if (campaign_bank_base(upset_flop_bank[i]) < 0)
        $fatal(1, "campaign: working bank %s is not in the address map", upset_flop_bank[i]);
      flop_address[i] = campaign_bank_base(upset_flop_bank[i]) + upset_flop_word[i];
      if (!campaign_is_word(flop_address[i]) ||
          (flop_address[i] >= DecParamSpaceBase) != campaign_in_decoder(upset_flop_name[i]))
        $fatal(1, "campaign: %s lies beyond the parameter words", upset_flop_name[i]);
    end
  end
  decoder_flop_bits = 0;
  decoder_store_flop_bits = 0;
  for (int i = 0; i < UpsetFlops; i++) begin
    if (campaign_in_decoder(upset_flop_name[i]))
      decoder_flop_bits += longint'(upset_flop_width[i]);
    if (campaign_in_decoder_store(upset_flop_name[i]))
      decoder_store_flop_bits += longint'(upset_flop_width[i]);
  end
  if (flop_prefix[UpsetFlops] != UpsetFlopBits) $fatal(1, "campaign: flop widths do not add up");
  memory_prefix[0] = 0;
  golden_memory = -1;
  dec_golden_memory = -1;
  for (int i = 0; i < UpsetMemories; i++) begin
    memory_prefix[i+1] = memory_prefix[i] +
        longint'(upset_memory_words[i]) * longint'(upset_memory_width[i]);
    if (upset_memory_name[i] == "u_store.u_golden.mem") golden_memory = i;
    if (upset_memory_name[i] == "u_dec_store.u_golden.mem") dec_golden_memory = i;
  end
  if (golden_memory < 0) $fatal(1, "campaign: golden memory not found");
  if (dec_golden_memory < 0) $fatal(1, "campaign: golden memory of the decoder not found");
  if (decoder_flop_bits == 0 || decoder_store_flop_bits == 0)
    $fatal(1, "campaign: no flops of the decoder or of its store in the target list");
  $display("campaign: %0d flop registers of %0d bits, %0d memories of %0d bits", UpsetFlops,
           UpsetFlopBits, UpsetMemories, UpsetMemoryBits);
  $display("campaign: %0d flop bits in the decoder, %0d in its store, %0d golden bits of the decoder",
           decoder_flop_bits, decoder_store_flop_bits,
           longint'(upset_memory_words[dec_golden_memory]) *
           longint'(upset_memory_width[dec_golden_memory]));

  // the decoder takes part in every anomaly bit of some seeds and in one of others
  mode[1:0] = 2'(1 + campaign_rng.below(3));
  mode[3:2] = 2'(campaign_rng.below(4));
  $display("campaign: ANOMALY_MODE %h, SHAPE %h, DEAD_MASK %h, TRIG_PAYLOAD %0d", mode, shape, mask,
           payload);

  planned_cycles = 200_000 + longint'(upsets) * longint'(gap_max + 20);
  env.ro_rx.ready_percent = 70;
  campaign_bring_up_decoder(64, mode, 1'b1, shape, mask,
                            hist_setup_byte(HistSourceScore, CampaignHistShift, 1'b1), payload);
  if (env.chain.cfg.shape != bz_shape_t'(shape[ShapeWidth-1:0]))
    $fatal(1, "campaign: SHAPE %h did not reach the model", shape);
  if (env.chain.cfg.dead_mask != mask)
    $fatal(1, "campaign: DEAD_MASK %h did not reach the model", mask);
  if (int'(env.chain.cfg.trig_payload) != payload)
    $fatal(1, "campaign: TRIG_PAYLOAD %0d did not reach the model", payload);
  env.upset_mode = 1'b1;
  env.trig_rx.crc_judged = 1'b1;
  env.ro_rx.crc_judged = 1'b1;
  traffic_done = 1'b0;
  control_done = 1'b0;
  campaign_accepts = 0;
  control_accesses = 0;
  decoder_readbacks = 0;

  fork
    // fast commands, a few slots ahead of the grid
    begin
      int slot;
      slot = env.slot_number + 4;
      while (!traffic_done) begin
        int pick;
        pick = int'(campaign_rng.below(100));
        if (pick < 20) begin
          env.command(slot, FcAccept, int'(campaign_rng.below(4)));
          campaign_accepts++;
        end else if (pick < 23) begin
          env.command(slot, FcCalPulse, int'(campaign_rng.below(4)));
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 3, 0));
      end
    end

    // slow control that leaves the configuration as it is
    begin
      logic [7:0] data[$];
      int unsigned pick;
      while (!traffic_done) begin
        pick = campaign_control_rng.below(6);
        if (pick == 0) begin
          env.reg_check(RegLatency, 5);
        end else if (pick == 1) begin
          env.param_check(int'(campaign_control_rng.below(ParamWords - 3)),
                          1 + int'(campaign_control_rng.below(3)));
        end else if (pick == 5) begin
          env.param_check(DecParamSpaceBase + int'(campaign_control_rng.below(DecParamWords - 3)),
                          1 + int'(campaign_control_rng.below(3)));
          decoder_readbacks++;
        end else if (pick == 2) begin
          data = {8'h00, 8'h00};
          env.reg_write(RegSticky0, data);
        end else if (pick == 3) begin
          env.reg_check(RegId, 2);
        end else begin
          env.reg_check(RegPeriodLen, 2);
        end
        control_accesses++;
      end
      control_done = 1'b1;
    end
  join_none

  flop_upsets = 0;
  memory_upsets = 0;
  watched = 0;
  decoder_upsets = 0;
  decoder_store_flop_upsets = 0;
  decoder_golden_upsets = 0;
  decoder_words_watched = 0;
  unread_watched = 0;
  repaired = 0;
  largest_repair = 0;
  unread_repaired = 0;
  largest_unread_repair = 0;

  // repair watch of upset parameter words
  fork
    forever begin
      int addresses[$];
      logic [63:0] now_value[2];
      @(negedge clk);
      addresses = {};
      foreach (watch_state[address]) addresses.push_back(address);
      foreach (addresses[i]) begin
        int address;
        longint waited;
        address = addresses[i];
        for (int field = 0; field < 2; field++) begin
          int target;
          target = (field == 0) ? watch_index[address] : upset_flop_partner[watch_index[address]];
          now_value[field] = '0;
          if (field == 0 || watch_working[address])
            campaign_peek(watch_working[address], target, address, now_value[field]);
        end
        case (watch_state[address])
          WatchArming: begin
            if (now_value[0] !== watch_value[address])
              env.error($sformatf("%s word %0d holds %h before the upset, expected %h",
                                  watch_working[address] ? "working" : "golden", address,
                                  now_value[0], watch_value[address]));
            watch_parity[address] = now_value[1];
            watch_state[address] = WatchArmed;
          end
          // A word flipped in this cycle is left for the next. The flip comes after this
          // falling edge, but the main loop can mark the word flipped while the peeks above
          // wait for their answers.
          WatchFlipped: begin
            waited = env.now() - watch_start[address];
            if (waited > 0 && now_value[0] === watch_value[address] &&
                now_value[1] === watch_parity[address]) begin
              repaired++;
              if (waited > largest_repair) largest_repair = waited;
              if (watch_unread[address]) begin
                unread_repaired++;
                if (waited > largest_unread_repair) largest_unread_repair = waited;
              end
              if (waited > ScrubRoundCycles)
                env.error($sformatf("%s word %0d repaired after %0d cycles",
                                    watch_working[address] ? "working" : "golden", address,
                                    waited));
              watch_state.delete(address);
              address_busy.delete(address);
            end else if (waited > 3 * ScrubRoundCycles) begin
              env.error($sformatf("%s word %0d not repaired after %0d cycles",
                                  watch_working[address] ? "working" : "golden", address, waited));
              if (waited > largest_repair) largest_repair = waited;
              watch_state.delete(address);
              address_busy.delete(address);
            end
          end
          default: ;
        endcase
      end
    end
  join_none
  for (int upset = 0; upset < upsets; upset++) begin
    int index;
    int address;
    int bit_index;
    bit in_flop;
    string key;
    string text;
    longint draw;
    int tries;
    int memory_address;
    int low;
    int high;
    int middle;
    bit busy;

    // target not yet repaired from an earlier upset is drawn again
    tries = 0;
    do begin
      in_flop = campaign_rng.chance(50);
      if (in_flop) begin
        draw = longint'(campaign_rng.next()) * 65536 + longint'(campaign_rng.below(65536));
        draw = draw % longint'(UpsetFlopBits);
        index = 0;
        low = 0;
        high = UpsetFlops - 1;
        while (low <= high) begin
          middle = (low + high) / 2;
          if (flop_prefix[middle] <= draw) begin
            index = middle;
            low = middle + 1;
          end else begin
            high = middle - 1;
          end
        end
        bit_index = int'(draw - flop_prefix[index]);
        address = flop_address[index];
        key = upset_flop_name[index];
      end else begin
        draw = longint'(campaign_rng.next()) * 65536 + longint'(campaign_rng.below(65536));
        draw = draw % UpsetMemoryBits;
        index = 0;
        while (memory_prefix[index+1] <= draw) index++;
        memory_address = int'((draw - memory_prefix[index]) / upset_memory_width[index]);
        bit_index = int'((draw - memory_prefix[index]) % upset_memory_width[index]);
        key = $sformatf("%s[%0d]", upset_memory_name[index], memory_address);
        address = -1;
        if (index == golden_memory && memory_address < ParamWords) address = memory_address;
        if (index == dec_golden_memory && memory_address < DecParamWords)
          address = DecParamSpaceBase + memory_address;
      end
      tries++;
      busy = (busy_until.exists(key) && busy_until[key] > env.now()) ||
          (address >= 0 && address_busy.exists(address));
    end while (tries < 50 && busy);
    if (busy) $fatal(1, "campaign: no free target after 50 draws");

    env.wait_cycles(campaign_rng.range(gap_min, gap_max));

    // parameter words are checked against the model by the watch before the flip
    if (address >= 0) begin
      if (in_flop) begin
        watch_index[address] = (upset_flop_word_field(index) == "word_q") ? index :
            upset_flop_partner[index];
        watch_value[address] = 64'(campaign_word(address)) &
            ((64'd1 << upset_flop_width[watch_index[address]]) - 1);
      end else begin
        watch_index[address] = index;
        golden_data = campaign_word(address);
        #1ps;
        watch_value[address] = 64'(golden_code);
      end
      watch_working[address] = in_flop;
      // a word the shape does not read is never checked at use, so only the sweep repairs it
      watch_unread[address] = !env.chain.word_read(address >= DecParamSpaceBase, address);
      if (watch_unread[address]) unread_watched++;
      watch_state[address] = WatchArming;
      address_busy[address] = 1'b1;
      watched++;
      if (address >= DecParamSpaceBase) decoder_words_watched++;
      while (watch_state[address] == WatchArming) @(negedge clk);
      watch_start[address] = env.now();
      watch_state[address] = WatchFlipped;
    end

    // flip just after a falling edge
    #1ps;
    flip_in_flop = in_flop;
    flip_index = index;
    flip_address = memory_address;
    flip_bit = bit_index;
    flip_request = 1'b1;
    wait (!flip_request);
    if ((flip_window[0] ^ flip_window[1]) !== 64'd1 << (bit_index % 64))
      $fatal(1, "campaign: flip of %s bit %0d changed %h to %h", key, bit_index, flip_window[0],
             flip_window[1]);
    if (in_flop) begin
      text = $sformatf("%s bit %0d", upset_flop_name[index], bit_index);
      flop_upsets++;
      if (campaign_in_decoder(upset_flop_name[index])) decoder_upsets++;
      if (campaign_in_decoder_store(upset_flop_name[index])) decoder_store_flop_upsets++;
      flops_hit[index] = 1'b1;
      flop_bits_hit[flop_prefix[index] + longint'(bit_index)] = 1'b1;
    end else begin
      text = $sformatf("%s bit %0d", key, bit_index);
      memory_upsets++;
      if (index == dec_golden_memory) decoder_golden_upsets++;
      memory_bits_hit[draw] = 1'b1;
    end
    busy_until[key] = env.now() + ScrubRoundCycles;
    text = $sformatf("%0d at cycle %0d (slot %0d): %s", upset, env.now(), env.slot_number, text);
    env.note_upset(text);
    $display("UPSET %s", text);
  end

  // repairs still watched, then the last records
  while (watch_state.num() > 0) env.wait_cycles(1);
  env.wait_cycles(500);
  traffic_done = 1'b1;
  env.wait_cycles(200);
  env.drain(20_000);
  campaign_hist_check();

  $display("campaign: %0d upsets, %0d in flops (%0d of %0d registers, %0d distinct bits),",
           flop_upsets + memory_upsets, flop_upsets, flops_hit.num(), UpsetFlops,
           flop_bits_hit.num());
  $display("campaign: %0d in memories (%0d distinct bits of %0d)", memory_upsets,
           memory_bits_hit.num(), UpsetMemoryBits);
  $display("campaign: %0d parameter words upset, %0d repaired, largest repair %0d cycles, target %0d",
           watched, repaired, largest_repair, ScrubRoundCycles);
  $display("campaign: %0d of %0d trigger frames failing crc-8, %0d frames flagged suspect",
           env.trig_rx.crc_failures, env.trig_rx.frames, env.flagged_frames);
  $display("campaign: %0d records flagged, %0d with a crc-16 failure and a flag",
           env.flagged_records, env.ro_rx.flagged_crc_failures);
  $display("campaign: %0d upsets in the decoder, %0d in the decoder's store (%0d in flops, %0d in golden bits)",
           decoder_upsets, decoder_store_flop_upsets + decoder_golden_upsets,
           decoder_store_flop_upsets, decoder_golden_upsets);
  $display("campaign: %0d decoder words upset and watched for repair", decoder_words_watched);
  $display("campaign: %0d upset words not read by the shape, %0d repaired, largest repair %0d cycles",
           unread_watched, unread_repaired, largest_unread_repair);
  $display("campaign: %0d accepts, %0d slow-control accesses (%0d decoder readbacks), %0d escapes",
           campaign_accepts, control_accesses, decoder_readbacks, env.escapes);
  if (flop_upsets + memory_upsets != upsets) env.error("not every upset was applied");
  if (upsets >= 200 && (decoder_upsets == 0 || decoder_golden_upsets == 0))
    env.error("no upset landed in the decoder or in the decoder's golden copy");
  if (upsets >= 200 && shape[10:0] != ShapeReset[10:0] && unread_watched == 0)
    env.error("no upset landed in a word that the shape does not read");
  if (env.trig_rx.crc_failures != 0)
    env.error($sformatf("%0d trigger frames fail crc-8", env.trig_rx.crc_failures));
  pass_or_fail(upsets * gap_min / 4, campaign_accepts / 2);
endtask
