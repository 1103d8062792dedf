// working parameter banks and reset synchronizers
`define UP_PED_BANK dut.u_encoder.u_capture.u_pedestal_bank
`define UP_CONV_BANK(filter) dut.u_encoder.u_conv.g_filter[filter].u_filter.u_weight_bank
`define UP_DENSE_BANK(k) dut.u_encoder.u_dense.g_latent[k].u_latent.u_weight_bank
`define UP_MEAN_BANK dut.u_encoder.u_scorer.u_mean_bank
`define UP_THR_BANK(t, half) dut.u_encoder.u_scorer.g_threshold[t].half
`define UP_PARAM_WR dut.param_wr
`define UP_RST_SYNC dut.u_rst_sync
`define UP_RST_SYNC_STORE dut.u_rst_sync_store

`define UP_FLIP_WORD(bank, index, bit_index) \
  bank.g_word[index].word_q[(bit_index) % $bits(bank.g_word[index].word_q)] ^= 1'b1;

// frame checker shared with the upset tests included after this file: a data frame that
// differs from the model must carry suspect, and inside a stale window it must match either
// the old or the new parameters
localparam int UpsetPoints = 6;
localparam int UpsetPointAddress[UpsetPoints] = '{
    ParamPedestalBase + 37,
    ParamConvWeightBase + 40,
    ParamDenseWeightBase + 1000,
    ParamMeanBase + 5,
    ParamScoreThrBase + 0,
    ParamScoreThrBase + 3
};

bz_model_params up_stale_old;
longint up_stale_first = -1;
longint up_stale_last = -1;
bit up_stale_switched;
logic [767:0] up_samples[longint];
bit up_present[longint];
bit up_running;
int unsigned up_frames;
int unsigned up_flagged;
int unsigned up_wrong;
int unsigned up_wrong_flagged;
int unsigned up_stale_old_frames;
int unsigned up_stale_new_frames;
int unsigned up_alt_differs;
longint up_last_wrong_slot = -1;
longint up_last_flagged_slot = -1;

function automatic logic [117:10] up_expected(bz_model_params params, longint slot);
  bz_model_frame frame;
  bz_enc_result  result;
  frame = new();
  for (int c = 0; c < NumChannels; c++) frame.x[c] = up_samples[slot][12*c+:12];
  result = bz_encoder_model::encode(params, env.chain.cfg, frame);
  return {result.anomaly, result.latent_bits(), 10'(result.esum)};
endfunction

function automatic void up_check(longint slot, logic [127:0] frame);
  logic [117:10] expected;
  logic [117:10] old_expected;
  bit matches_new;
  bit matches_old;
  if (frame[127:126] != TrigHeaderData || !up_samples.exists(slot)) return;
  if (!up_present[slot]) return;
  expected = up_expected(env.params, slot);
  up_frames++;
  if (frame[9]) begin
    up_flagged++;
    up_last_flagged_slot = slot;
  end

  if (slot >= up_stale_first && slot <= up_stale_last) begin
    old_expected = up_expected(up_stale_old, slot);
    matches_new  = (frame[117:10] == expected);
    matches_old  = (frame[117:10] == old_expected);
    if (matches_old && !matches_new) begin
      up_stale_old_frames++;
      if (up_stale_switched)
        env.error($sformatf(
                  "slot %0d uses the old parameter after a slot that used the new one", slot));
    end
    if (matches_new && !matches_old) begin
      up_stale_new_frames++;
      up_stale_switched = 1'b1;
    end
    if (!matches_new && !matches_old)
      env.error($sformatf("slot %0d matches neither the old nor the new parameters", slot));
    if (frame[9]) env.error($sformatf("slot %0d suspect without a parity fault", slot));
  end else if (frame[117:10] == expected) begin
    if (up_stale_old != null && up_expected(up_stale_old, slot) != expected) up_alt_differs++;
  end else begin
    up_wrong++;
    up_last_wrong_slot = slot;
    if (frame[9]) up_wrong_flagged++;
    else
      env.error($sformatf(
                "slot %0d frame %h differs from the model in bits 117:10 (%h) without suspect",
                slot,
                frame,
                expected
                ));
  end
  up_samples.delete(slot);
  up_present.delete(slot);
endfunction

// inputs as the block takes them at the rising edge
task automatic up_input_monitor();
  longint relative;
  int phase;
  forever begin
    @(posedge clk);
    if (env.lock_cycle < 0 || env.now() < env.inputs_from) continue;
    relative = env.relative(env.now());
    if (relative < 0) continue;
    phase = int'(relative % 4);
    if (phase == 0) begin
      up_samples[relative/4] = '0;
      up_present[relative/4] = 1'b1;
    end
    if (!up_samples.exists(relative / 4)) continue;
    up_samples[relative/4][192*phase+:192] = vif.fe_data;
    if (vif.fe_valid !== 1'b1 || vif.fe_first !== (phase == 0)) up_present[relative/4] = 1'b0;
  end
endtask

task automatic up_trigger_monitor();
  longint relative;
  int word;
  logic [127:0] frame;
  forever begin
    @(negedge clk);
    if (env.lock_cycle < 0 || env.now() <= env.reset_until) continue;
    relative = env.relative(env.now()) - longint'(TriggerLatency) - 3;
    if (relative < 0 || vif.trig_valid !== 1'b1) continue;
    word = int'(relative % 4);
    frame[127-32*word-:32] = vif.trig_data;
    if (word == 3) up_check(relative / 4, frame);
  end
endtask

task automatic up_start();
  if (up_running) return;
  up_running = 1'b1;
  fork
    up_input_monitor();
    up_trigger_monitor();
  join_none
endtask

// slots in flight from the given cycle for the given span leave data and suspect to the
// upset checker
function automatic void up_open_window(input longint cycle, input longint span);
  env.loose_first.push_back(env.relative(cycle));
  env.loose_last.push_back(env.relative(cycle) + span);
  env.uncertain_first.push_back(env.relative(cycle));
  env.uncertain_last.push_back(env.relative(cycle) + span);
endfunction

task automatic up_flip_point(input int point, input int bit_index);
  case (point)
    0: `UP_FLIP_WORD(`UP_PED_BANK, 37, bit_index)
    1: `UP_FLIP_WORD(`UP_CONV_BANK(4), 4, bit_index)
    2: `UP_FLIP_WORD(`UP_DENSE_BANK(7), 104, bit_index)
    3: `UP_FLIP_WORD(`UP_MEAN_BANK, 5, bit_index)
    4: `UP_FLIP_WORD(`UP_THR_BANK(0, u_low_bank), 0, bit_index)
    default: `UP_FLIP_WORD(`UP_THR_BANK(1, u_high_bank), 0, bit_index)
  endcase
endtask

task automatic up_read16(input logic [7:0] pointer, output int value);
  logic [7:0] data[$];
  env.reg_read(pointer, 2, data);
  value = {data[1], data[0]};
endtask

task automatic up_read8(input logic [7:0] pointer, output logic [7:0] value);
  logic [7:0] data[$];
  env.reg_read(pointer, 1, data);
  value = data[0];
endtask

task automatic up_clear_sticky0(input logic [7:0] mask);
  logic [7:0] data[$];
  data = {mask};
  env.reg_write(RegSticky0, data);
endtask

function automatic logic [7:0] up_counter_pointer(input int index);
  return RegCounterBase + 8'(2 * index);
endfunction

// a parity fault must flag a frame, count, set PARITY and be gone within one round
task automatic up_expect_parity_fault(input string name, input longint fault_cycle,
                                      input int hits_before, input int flagged_before);
  int hits_after;
  int hits_later;
  logic [7:0] sticky;
  env.wait_until(fault_cycle + 200);
  up_read16(up_counter_pointer(CntParityHits), hits_after);
  up_read8(RegSticky0, sticky);
  if (hits_after <= hits_before)
    env.error($sformatf("%s: PARITY_HITS %0d did not rise from %0d", name, hits_after, hits_before
              ));
  if (sticky[StickyParity] !== 1'b1)
    env.error($sformatf("%s: PARITY flag clear, STICKY0 %h", name, sticky));
  if (up_flagged <= flagged_before) env.error($sformatf("%s: no frame flagged", name));
  env.wait_until(fault_cycle + ScrubRoundCycles + 2 * TriggerLatency);
  up_read16(up_counter_pointer(CntParityHits), hits_later);
  if (hits_later != hits_after)
    env.error($sformatf(
              "%s: PARITY_HITS still rising (%0d then %0d), word not repaired",
              name,
              hits_after,
              hits_later
              ));
  $display(
      "%s: PARITY_HITS %0d -> %0d, last flagged slot %0d, last wrong slot %0d (fault at slot %0d)",
      name, hits_before, hits_after, up_last_flagged_slot, up_last_wrong_slot, env.relative(
      fault_cycle) / 4);
  up_clear_sticky0(8'h1 << StickyParity);
endtask

task automatic test_param_upset();
  bz_rng rng;
  int hits;
  int flagged;
  longint fault_cycle;
  int target;
  int wrong_address;
  int waited;
  int faults;
  bz_param_wr_t write;
  int indices[$];
  rng = new(seed + 1100);
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  up_start();
  env.wait_cycles(200);
  faults = 0;

  // one bit of one working word per round
  for (int point = 0; point < UpsetPoints; point++) begin
    up_read16(up_counter_pointer(CntParityHits), hits);
    flagged = int'(up_flagged);
    env.wait_cycles(int'(rng.below(4)));
    fault_cycle = env.now();
    up_open_window(fault_cycle, ScrubRoundCycles);
    #1ps;
    up_flip_point(point, int'(rng.below(16)));
    faults++;
    up_expect_parity_fault($sformatf("word %0d", UpsetPointAddress[point]), fault_cycle, hits,
                           flagged);
  end

  // one address bit of the broadcast write flipped for one cycle, so that a dense weight
  // lands on its neighbour at the wrong address
  target = ParamDenseWeightBase + 700;
  wrong_address = target ^ (1 << 4);
  up_read16(up_counter_pointer(CntParityHits), hits);
  flagged = int'(up_flagged);
  waited  = 0;
  while (!(`UP_PARAM_WR.valid === 1'b1 && `UP_PARAM_WR.addr == ParamAddrWidth'(target)) &&
         waited < 2 * ScrubRoundCycles) begin
    env.wait_cycles(1);
    waited++;
  end
  if (waited >= 2 * ScrubRoundCycles)
    env.error($sformatf("no broadcast write of %0d seen", target));
  fault_cycle = env.now();
  up_open_window(fault_cycle, ScrubRoundCycles);
  write = `UP_PARAM_WR;
  write.addr = ParamAddrWidth'(wrong_address);
  force `UP_PARAM_WR = write;
  env.wait_cycles(1);
  release `UP_PARAM_WR;
  faults++;
  up_expect_parity_fault($sformatf("broadcast to %0d instead of %0d", wrong_address, target),
                         fault_cycle, hits, flagged);

  // clean frames after the last round
  env.wait_cycles(400);
  indices = {CntSuspectFrames, CntFramingErrors};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  if (up_frames < 1500)
    env.error($sformatf("only %0d frames checked by the upset checker", up_frames));
  $display("param_upset: %0d faults, %0d frames checked, %0d suspect, %0d wrong and suspect",
           faults, up_frames, up_flagged, up_wrong_flagged);
  pass_or_fail(2000, 0);
endtask
