// kinds of rewritten decoder words, by the decoder stage that reads them
localparam int DsKinds = 3;
localparam int DsDense = 0;
localparam int DsTconv = 1;
localparam int DsCompare = 2;

function automatic int ds_kind(input int address);
  if (address < DecBiasBase) return DsDense;
  if (address >= DecConvWeightBase && address < DecConvBiasAddr) return DsTconv;
  return DsCompare;
endfunction

// cycles of the slot with cycle 0 at cycle0 in which the decoder reads a word: dense row i
// in cycle 14+i, the transposed convolution's products of row i in cycle 18+i, the compare
// with RTHR in cycle 27
function automatic void ds_reads(input int address, input longint cycle0, ref longint reads[$]);
  int n;
  reads = {};
  case (ds_kind(address))
    DsDense: begin
      n = (address - DecWeightBase) / NumLatents;
      reads.push_back(cycle0 + 14 + longint'((n % 16) / 4));
    end
    DsTconv: for (int step = 0; step < ConvOutSize; step++) reads.push_back(cycle0 + 18 + step);
    default: reads.push_back(cycle0 + 27);
  endcase
endfunction

function automatic string ds_word_name(input int address);
  int f;
  case (ds_kind(address))
    DsDense: begin
      f = (address - DecWeightBase) / (ConvOutSize * ConvOutSize * NumLatents);
      return $sformatf("u_decoder.u_dense.g_group[%0d].u_group.u_weight_bank.g_word[%0d].word_q", f,
                       address - DecWeightBase - ConvOutSize * ConvOutSize * NumLatents * f);
    end
    DsTconv: begin
      f = (address - DecConvWeightBase) / (KernelSize * KernelSize);
      return $sformatf("u_decoder.u_tconv.g_filter[%0d].u_filter.u_weight_bank.g_word[%0d].word_q", f,
                       address - DecConvWeightBase - KernelSize * KernelSize * f);
    end
    default:
    return $sformatf("u_decoder.u_error.g_threshold[%0d].%s.g_word[0].word_q",
                     (address - DecRthrBase) / 2,
                     ((address - DecRthrBase) % 2 == 0) ? "u_low_bank" : "u_high_bank");
  endcase
endfunction

// word value a read in the given cycle takes: the deposits of an address are kept in order,
// and each of them is in use from the first cycle its new value is seen at the access point;
// a forced deposit is taken as written
function automatic logic [ParamDataWidth-1:0] ds_value(input int address, input longint cycle,
                                                       input int forced);
  bit found;
  logic [ParamDataWidth-1:0] value;
  found = 1'b0;
  value = env.params.dec_words[address];
  foreach (du_entry_address[e]) begin
    if (du_entry_address[e] != address) continue;
    if (!found) value = du_entry_old[e];
    found = 1'b1;
    if (e == forced || (du_entry_write[e] >= 0 && cycle >= du_entry_write[e]))
      value = du_entry_new[e];
    else break;
  end
  return value;
endfunction

// expected results of a slot with the word values its reads took
longint ds_hidden[DenseInputs];
longint ds_grid[NumChannels];
longint ds_err;
logic [117:10] ds_bits;
int ds_model_disagreements;

function automatic void ds_expect(input longint slot, input int forced);
  bz_model_params params;
  bz_model_frame frame;
  bz_enc_result result;
  longint cycle0;
  longint reads[$];
  longint weights[ConvOutSize][NumFilters*KernelSize*KernelSize];
  longint sums[NumChannels];
  logic [NumThresholds-1:0] recon;
  bit mixed;
  bit deposited[int];
  cycle0 = env.cycle_of(int'(slot), 3);
  params = env.params.copy();
  foreach (du_entry_address[e]) begin
    if (deposited.exists(du_entry_address[e])) continue;
    deposited[du_entry_address[e]] = 1'b1;
    ds_reads(du_entry_address[e], cycle0, reads);
    params.dec_words[du_entry_address[e]] = ds_value(du_entry_address[e], reads[0], forced);
  end
  frame = new();
  for (int c = 0; c < NumChannels; c++) frame.x[c] = du_samples[slot][12*c+:12];
  result = bz_encoder_model::encode(params, env.chain.cfg, frame);
  foreach (ds_hidden[n]) ds_hidden[n] = result.hidden[n];

  // transposed convolution with the weights of each step
  mixed = 1'b0;
  for (int step = 0; step < ConvOutSize; step++) begin
    for (int w = 0; w < NumFilters * KernelSize * KernelSize; w++) begin
      weights[step][w] = params.tw(w / (KernelSize * KernelSize), (w / KernelSize) % KernelSize,
                                   w % KernelSize);
      if (deposited.exists(DecConvWeightBase + w))
        weights[step][w] = sign_extend(
            ds_value(DecConvWeightBase + w, cycle0 + 18 + longint'(step), forced), WeightWidth);
      if (weights[step][w] != weights[0][w]) mixed = 1'b1;
    end
  end
  foreach (sums[c]) sums[c] = params.tb();
  for (int f = 0; f < NumFilters; f++) begin
    for (int i = 0; i < ConvOutSize; i++) begin
      for (int j = 0; j < ConvOutSize; j++) begin
        for (int u = 0; u < KernelSize; u++) begin
          for (int v = 0; v < KernelSize; v++) begin
            int row;
            int column;
            row = 2 * i - 1 + u;
            column = 2 * j - 1 + v;
            if (row >= 0 && row < GridSize && column >= 0 && column < GridSize)
              sums[GridSize*row+column] += weights[i][KernelSize*KernelSize*f+KernelSize*u+v] *
                  ds_hidden[16*f+4*i+j];
          end
        end
      end
    end
  end
  ds_err = 0;
  foreach (ds_grid[c]) begin
    ds_grid[c] = clamp(round_shift((sums[c] > 0) ? sums[c] : 0, int'(env.chain.cfg.dec_conv_shift)),
                       0, 255);
    ds_err += (result.a[c] - ds_grid[c]) * (result.a[c] - ds_grid[c]);
  end
  for (int t = 0; t < NumThresholds; t++) recon[t] = ds_err > params.rthr(t);
  ds_bits = {anomaly_bits(env.chain.cfg.anomaly_mode, result.distance, recon),
             result.latent_bits(), 10'(result.esum)};

  // outside the rewrites the bench's arithmetic must agree with the model's
  if (!mixed) begin
    bit same;
    same = (ds_err == result.err);
    foreach (ds_grid[c]) if (ds_grid[c] != result.recon_grid[c]) same = 1'b0;
    if (!same) begin
      ds_model_disagreements++;
      env.error($sformatf("slot %0d: the bench's transposed convolution gives err %0d, the model %0d",
                          slot, ds_err, result.err));
    end
  end
endfunction

// rebuilt rows, grid steps and err at the decoder's access points, by cycle
bz_dec_hidden_t ds_hidden_at[longint];
bz_dec_grid_t ds_grid_at[longint];
logic [ErrWidth-1:0] ds_err_at[longint];
int ds_point_errors;

task automatic ds_point_monitor();
  forever begin
    @(negedge clk);
    if (`BZ_DECODER.hidden.valid === 1'b1) ds_hidden_at[env.now()] = `BZ_DECODER.hidden;
    if (`BZ_DECODER.grid.valid === 1'b1) ds_grid_at[env.now()] = `BZ_DECODER.grid;
    if (`BZ_DECODER.rsp_o.valid === 1'b1) ds_err_at[env.now()] = `BZ_DECODER.err_q;
    if (ds_hidden_at.exists(env.now() - 400)) ds_hidden_at.delete(env.now() - 400);
    if (ds_grid_at.exists(env.now() - 400)) ds_grid_at.delete(env.now() - 400);
    if (ds_err_at.exists(env.now() - 400)) ds_err_at.delete(env.now() - 400);
  end
endtask

function automatic void ds_point_error(input string text);
  ds_point_errors++;
  env.error(text);
endfunction

// same-cycle meetings of a rewrite and a read, and those where the new value would have
// given another result
int ds_meetings[DsKinds];
int ds_decisive[DsKinds];
int ds_slots_checked;

function automatic bit ds_differs(input longint hidden[DenseInputs],
                                  input longint grid[NumChannels], input longint err,
                                  input logic [117:10] bits);
  if (err != ds_err || bits != ds_bits) return 1'b1;
  foreach (grid[c]) if (grid[c] != ds_grid[c]) return 1'b1;
  foreach (hidden[n]) if (hidden[n] != ds_hidden[n]) return 1'b1;
  return 1'b0;
endfunction

function automatic void ds_check_slot(input longint slot, input logic [127:0] frame);
  longint cycle0;
  longint reads[$];
  longint hidden[DenseInputs];
  longint grid[NumChannels];
  longint err;
  logic [117:10] bits;
  cycle0 = env.cycle_of(int'(slot), 3);
  ds_expect(slot, -1);
  ds_slots_checked++;
  if (frame[117:10] !== ds_bits)
    env.error($sformatf("slot %0d frame %h, expected bits 117:10 %h", slot, frame, ds_bits));
  if (frame[9] !== 1'b0) env.error($sformatf("slot %0d suspect without a fault", slot));

  // rows of h', completed rows of the grid and err where the access points hold them
  for (int i = 0; i < ConvOutSize; i++) begin
    longint at;
    at = cycle0 + 18 + longint'(i);
    if (!ds_hidden_at.exists(at) || ds_hidden_at[at].row != 2'(i)) begin
      ds_point_error($sformatf("slot %0d: no row %0d of h' at u_decoder.hidden in cycle %0d", slot,
                               i, at));
    end else begin
      for (int f = 0; f < NumFilters; f++) begin
        for (int j = 0; j < ConvOutSize; j++) begin
          if (longint'(ds_hidden_at[at].values[4*f+j]) != ds_hidden[16*f+4*i+j])
            ds_point_error($sformatf("slot %0d: h'[%0d] is %0d, expected %0d", slot, 16 * f + 4 * i + j,
                                     ds_hidden_at[at].values[4*f+j], ds_hidden[16*f+4*i+j]));
        end
      end
    end
    at = cycle0 + 21 + longint'(i);
    if (!ds_grid_at.exists(at) || ds_grid_at[at].step != 2'(i)) begin
      ds_point_error($sformatf("slot %0d: no step %0d at u_decoder.grid in cycle %0d", slot, i, at));
    end else begin
      for (int index = 0; index < DecRowsPerStep; index++) begin
        int row;
        row = 2 * i - 1 + index;
        if (row < 0 || (index == 2 && i != ConvOutSize - 1)) continue;
        for (int c = 0; c < GridSize; c++) begin
          if (longint'(ds_grid_at[at].rows[index][c]) != ds_grid[GridSize*row+c])
            ds_point_error($sformatf("slot %0d: x'[%0d][%0d] is %0d, expected %0d", slot, row, c,
                                     ds_grid_at[at].rows[index][c], ds_grid[GridSize*row+c]));
        end
      end
    end
  end
  if (!ds_err_at.exists(cycle0 + 28)) begin
    ds_point_error($sformatf("slot %0d: no err at u_decoder.err_q in cycle %0d", slot, cycle0 + 28));
  end else if (longint'(ds_err_at[cycle0+28]) != ds_err) begin
    ds_point_error($sformatf("slot %0d: err is %0d, expected %0d", slot, ds_err_at[cycle0+28],
                             ds_err));
  end

  // a rewrite in the cycle of a read: the read takes the old value
  hidden = ds_hidden;
  grid = ds_grid;
  err = ds_err;
  bits = ds_bits;
  foreach (du_entry_address[e]) begin
    if (du_entry_write[e] < 0) continue;
    ds_reads(du_entry_address[e], cycle0, reads);
    foreach (reads[r]) begin
      if (reads[r] != du_entry_write[e] - 1) continue;
      ds_meetings[ds_kind(du_entry_address[e])]++;
      ds_expect(slot, e);
      if (ds_differs(hidden, grid, err, bits)) ds_decisive[ds_kind(du_entry_address[e])]++;
    end
  end
endfunction

task automatic ds_trigger_monitor();
  longint relative;
  longint slot;
  int word;
  logic [127:0] frame;
  forever begin
    @(negedge clk);
    if (env.lock_cycle < 0 || env.now() <= env.reset_until) continue;
    relative = env.relative(env.now()) - longint'(TriggerLatency) - 3;
    if (relative < 0 || vif.trig_valid !== 1'b1) continue;
    word = int'(relative % 4);
    frame[127-32*word-:32] = vif.trig_data;
    if (word != 3) continue;
    slot = relative / 4;
    if (frame[127:126] == TrigHeaderData && du_samples.exists(slot) && du_present[slot])
      ds_check_slot(slot, frame);
    du_samples.delete(slot);
    du_present.delete(slot);
    du_last_slot = slot;
  end
endtask

// deposits long in use are dropped, so that the lookups stay short; a word's later
// deposits and the model's words carry its value on
task automatic ds_prune(input longint limit);
  int e;
  wait (!du_peeking);
  e = 0;
  while (e < du_entry_address.size()) begin
    if (du_entry_write[e] >= 0 && du_entry_write[e] < limit) begin
      du_entry_address.delete(e);
      du_entry_flop.delete(e);
      du_entry_old.delete(e);
      du_entry_new.delete(e);
      du_entry_write.delete(e);
      du_entry_other.delete(e);
    end else begin
      e++;
    end
  end
endtask

// a new golden value, whose rewrite of the working word the peek process times
task automatic ds_deposit(input int address, input logic [ParamDataWidth-1:0] value);
  int index;
  index = du_flop(ds_word_name(address));
  if (index < 0) begin
    env.error($sformatf("%s is not in the target list", ds_word_name(address)));
    return;
  end
  golden_data = value;
  #1ps;
  du_entry_address.push_back(address);
  du_entry_flop.push_back(index);
  du_entry_old.push_back(env.params.dec_words[address]);
  du_entry_new.push_back(value);
  du_entry_write.push_back(-1);
  du_entry_other.push_back(0);
  `BZ_DEC_GOLDEN_MEM[address] = golden_code;
  env.params.dec_words[address] = value;
endtask

task automatic ds_wait_broadcast(input int address, output bit seen);
  int waited;
  waited = 0;
  while (!(dut.dec_param_wr.valid === 1'b1 && dut.dec_param_wr.addr == ParamAddrWidth'(address)) &&
         waited < 2 * ScrubRoundCycles) begin
    env.wait_cycles(1);
    waited++;
  end
  seen = (waited < 2 * ScrubRoundCycles);
  if (!seen)
    env.error($sformatf("no broadcast write of decoder word %0d within two rounds", address));
endtask

function automatic logic [ParamDataWidth-1:0] ds_moved_weight(input logic [ParamDataWidth-1:0] word,
                                                               input int step);
  longint value;
  value = sign_extend(word, WeightWidth);
  return ParamDataWidth'((value >= 0) ? value - step : value + step);
endfunction

task automatic test_dec_scrub_same_cycle();
  bz_rng rng;
  bit seen;
  int rounds;
  int first_entry;
  int counts_before[NumCounters];
  int counts_after[NumCounters];
  int expected[NumCounters];
  int indices[$];
  longint hits_before;
  longint last_write;
  longint deposit_cycle;
  logic [NumSticky-1:0] sticky;
  rng = new(seed + 3200);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;

  // both reconstruction thresholds at zero, so that a high word of 0xFF turns the bit off
  env.params.draw_decoder(seed * 7 + 6);
  for (int word = 0; word < 2 * NumThresholds; word++) env.params.dec_words[DecRthrBase+word] = '0;
  campaign_bring_up_decoder(64, {ModeReconstruction, ModeReconstruction}, 1'b0);
  fork
    du_input_monitor();
    ds_trigger_monitor();
    ds_point_monitor();
  join_none
  env.wait_cycles(400);
  du_clear_sticky();
  env.read_counters(counts_before);
  hits_before = du_dec_hits;

  // Each round rewrites eight consecutive dense weights of one row, which meet the row's
  // read in every phase, one weight of every transposed-convolution filter, which is read
  // in every cycle, and the high words of both RTHR, which meet the compare only when the
  // sweep falls on its phase; rounds go on until the compare has been met.
  rounds = 0;
  while (rounds < 4 || (ds_decisive[DsCompare] == 0 && rounds < 12)) begin
    int row;
    int n;
    int base;
    row = rounds % 4;
    n = 16 * (2 * row + 1) + 4 * row + (rounds / 4) % 4;
    base = DecWeightBase + NumLatents * n;
    ds_prune(env.now() - 1000);
    first_entry = du_entry_address.size();
    ds_wait_broadcast(base - 100, seen);
    if (!seen) break;
    deposit_cycle = env.now();
    env.loose_first.push_back(env.relative(env.now()));
    env.loose_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
    for (int k = 0; k < 8; k++) ds_deposit(base + k, ds_moved_weight(env.params.dec_words[base+k], 120));
    ds_wait_broadcast(DecConvWeightBase - 96, seen);
    if (!seen) break;
    for (int f = 0; f < NumFilters; f++) begin
      int address;
      address = DecConvWeightBase + KernelSize * KernelSize * f + KernelSize + 1;
      ds_deposit(address, ds_moved_weight(env.params.dec_words[address], 100));
    end
    for (int t = 0; t < NumThresholds; t++) begin
      ds_deposit(DecRthrBase + 2 * t + 1, env.params.dec_words[DecRthrBase+2*t+1] ^ 16'h00FF);
    end

    // every rewrite seen, then the frames of the round judged before the window closes
    while (1) begin
      bit pending;
      pending = 1'b0;
      for (int e = first_entry; e < du_entry_address.size(); e++) pending |= du_entry_write[e] < 0;
      if (!pending || env.now() > deposit_cycle + 2 * ScrubRoundCycles) break;
      env.wait_cycles(1);
    end
    last_write = 0;
    for (int e = first_entry; e < du_entry_address.size(); e++) begin
      if (du_entry_write[e] < 0)
        env.error($sformatf("decoder word %0d not rewritten after its deposit",
                            DecParamSpaceBase + du_entry_address[e]));
      if (du_entry_other[e] != 0)
        env.error($sformatf("decoder word %0d held a value other than the old and the new one",
                            DecParamSpaceBase + du_entry_address[e]));
      if (du_entry_write[e] > last_write) last_write = du_entry_write[e];
    end
    env.loose_last[$] = env.relative(last_write) + 64;
    du_wait_frames(du_slot_at(last_write) + 3);
    $display("dec_scrub_same_cycle: round %0d, dense row %0d, meetings %0d/%0d/%0d, decisive %0d/%0d/%0d",
             rounds, row, ds_meetings[DsDense], ds_meetings[DsTconv], ds_meetings[DsCompare],
             ds_decisive[DsDense], ds_decisive[DsTconv], ds_decisive[DsCompare]);
    rounds++;

    // readbacks of the decoder's store take port cycles and move the sweep against the grid
    if (rng.chance(50)) env.dec_param_check(int'(rng.below(DecParamWords - 2)), 1 + int'(rng.below(2)));
  end

  env.wait_cycles(400);
  env.read_counters(counts_after);
  foreach (expected[i]) expected[i] = 0;
  indices = {CntParityHits, CntDecParityHits, CntSuspectFrames, CntDecGoldenCorrected,
             CntDecGoldenUncorrectable};
  du_check_deltas("same-cycle rewrites", counts_before, counts_after, expected, indices);
  if (du_dec_hits != hits_before)
    env.error($sformatf("%0d decoder parity-hit cycles during the rewrites", du_dec_hits - hits_before));
  env.read_sticky(sticky);
  if (sticky[StickyDecParity] !== 1'b0 || sticky[StickySuspect] !== 1'b0)
    env.error($sformatf("sticky flags %b after the rewrites", sticky));
  $display("dec_scrub_same_cycle: %0d rounds, %0d slots checked, %0d access-point mismatches",
           rounds, ds_slots_checked, ds_point_errors);
  $display("dec_scrub_same_cycle: dense %0d meetings (%0d decisive), tconv %0d (%0d), compare %0d (%0d)",
           ds_meetings[DsDense], ds_decisive[DsDense], ds_meetings[DsTconv], ds_decisive[DsTconv],
           ds_meetings[DsCompare], ds_decisive[DsCompare]);
  for (int kind = 0; kind < DsKinds; kind++) begin
    if (ds_decisive[kind] == 0)
      env.error($sformatf("no decisive same-cycle rewrite of kind %0d (dense, tconv, compare)",
                          kind));
  end
  indices = {CntFramingErrors};
  env.check_counters(indices);
  pass_or_fail(3000, 0);
endtask
