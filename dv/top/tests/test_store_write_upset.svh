`define SW_WRITE_CTRL dut.u_store.u_write_ctrl
`define SW_WRITE_DATA dut.u_store.u_write_data

localparam int SwPoints = 4;
localparam int SwPointAddress[SwPoints] = '{
    ParamPedestalBase + 37,
    ParamConvWeightBase + 40,
    ParamDenseWeightBase + 1000,
    ParamScoreThrBase + 0
};

// what is flipped in the store's write registers while a write is held there
typedef enum int {
  SwCtrlCopy,
  SwDataBit,
  SwWordParity,
  SwRegisterParity
} sw_fault_e;

localparam int SwFaultKinds = 4;
localparam string SwFaultName[SwFaultKinds] = '{
    "control copy bit", "data bit", "word parity bit", "register parity bit"
};

// bits 13 valid, 12 scrub and 11:0 address of a control copy
localparam int SwCtrlBitOrder[8] = '{13, 4, 12, 11, 0, 7, 13, 2};

int unsigned sw_faults;
int unsigned sw_ctrl_flips;
int unsigned sw_bad_words;
event sw_check_banks;

function automatic logic [15:0] sw_mask(input int address);
  return 16'((32'd1 << map_width(EncoderMap, ParamAddrWidth'(address))) - 32'd1);
endfunction

function automatic bit sw_word_ok(input int address, input logic [15:0] word, input logic parity,
                                  input logic [15:0] expected);
  return (word & sw_mask(address)) === (expected & sw_mask(address)) &&
      parity === map_parity(EncoderMap, ParamAddrWidth'(address), expected);
endfunction

// every word of the banks the upset tests touch, against the model
`define SW_CHECK_BANK(name, bank, base, count) \
  for (genvar i = 0; i < count; i++) begin : name \
    always @(sw_check_banks) begin \
      if (!sw_word_ok(base + i, 16'(bank.g_word[i].word_q), bank.g_word[i].parity_q, \
                      env.params.words[base + i])) begin \
        sw_bad_words++; \
        if (sw_bad_words <= 8) \
          $display("ERROR cycle %0d: working word %0d is %h parity %b, model %h", vif.cycle, \
                   base + i, 16'(bank.g_word[i].word_q), bank.g_word[i].parity_q, \
                   env.params.words[base + i]); \
      end \
    end \
  end

`SW_CHECK_BANK(g_sw_pedestal, `UP_PED_BANK, ParamPedestalBase, 64)
`SW_CHECK_BANK(g_sw_conv, `UP_CONV_BANK(4), ParamConvWeightBase + 4 * KernelSize * KernelSize, 9)
`SW_CHECK_BANK(g_sw_dense, `UP_DENSE_BANK(7), ParamDenseWeightBase + 7 * DenseInputs, 128)
`SW_CHECK_BANK(g_sw_mean, `UP_MEAN_BANK, ParamMeanBase, 16)
`SW_CHECK_BANK(g_sw_thr0_low, `UP_THR_BANK(0, u_low_bank), ParamScoreThrBase, 1)
`SW_CHECK_BANK(g_sw_thr1_high, `UP_THR_BANK(1, u_high_bank), ParamScoreThrBase + 3, 1)

task automatic sw_expect_banks_clean(input string step);
  sw_bad_words = 0;
  ->sw_check_banks;
  #1ps;
  if (sw_bad_words != 0)
    env.error($sformatf("%s: %0d working words differ from the model", step, sw_bad_words));
endtask

task automatic sw_read_word(input int point, output logic [15:0] word, output logic parity);
  case (point)
    0: begin
      word   = 16'(`UP_PED_BANK.g_word[37].word_q);
      parity = `UP_PED_BANK.g_word[37].parity_q;
    end
    1: begin
      word   = 16'(`UP_CONV_BANK(4).g_word[4].word_q);
      parity = `UP_CONV_BANK(4).g_word[4].parity_q;
    end
    2: begin
      word   = 16'(`UP_DENSE_BANK(7).g_word[104].word_q);
      parity = `UP_DENSE_BANK(7).g_word[104].parity_q;
    end
    default: begin
      word   = 16'(`UP_THR_BANK(0, u_low_bank).g_word[0].word_q);
      parity = `UP_THR_BANK(0, u_low_bank).g_word[0].parity_q;
    end
  endcase
endtask

// wait at falling edges for a broadcast write of the address, of the given data if asked
task automatic sw_wait_write(input int address, input logic [15:0] data, input bit match_data,
                             input longint limit, output bit found);
  longint waited;
  found  = 1'b0;
  waited = 0;
  env.wait_cycles(1);
  while (waited < limit) begin
    if (`UP_PARAM_WR.valid === 1'b1 && `UP_PARAM_WR.addr == ParamAddrWidth'(address) &&
        (!match_data || `UP_PARAM_WR.data == data)) begin
      found = 1'b1;
      return;
    end
    env.wait_cycles(1);
    waited++;
  end
endtask

task automatic sw_flip(input sw_fault_e kind, input int bit_index);
  case (kind)
    SwCtrlCopy: begin
      `BZ_FLIP_COPY(`SW_WRITE_CTRL, sw_ctrl_flips % 3, bit_index)
      sw_ctrl_flips++;
    end
    SwDataBit: `SW_WRITE_DATA.data_q[1+bit_index] ^= 1'b1;
    SwWordParity: `SW_WRITE_DATA.data_q[0] ^= 1'b1;
    default: `SW_WRITE_DATA.parity_q[0] ^= 1'b1;
  endcase
endtask

// The write is held in cycle N and lands in the bank at the end of cycle N+1, so the bank
// shows the word as held in cycle N+2. A broken word must be back within one round.
task automatic sw_follow_word(input string name, input int point, input sw_fault_e kind,
                              input int bit_index, input logic [15:0] value,
                              input longint write_cycle, output longint repair_cycle);
  int address;
  logic [15:0] word;
  logic parity;
  logic [15:0] held;
  logic held_parity;
  address = SwPointAddress[point];
  held = value;
  held_parity = map_parity(EncoderMap, ParamAddrWidth'(address), value);
  if (kind == SwDataBit) held[bit_index] = ~held[bit_index];
  if (kind == SwWordParity) held_parity = ~held_parity;

  env.wait_until(write_cycle + 2);
  sw_read_word(point, word, parity);
  if ((word & sw_mask(address)) !== (held & sw_mask(address)) || parity !== held_parity)
    env.error($sformatf(
              "%s: word %0d is %h parity %b two cycles after the write, expected %h parity %b",
              name,
              address,
              word,
              parity,
              held & sw_mask(address),
              held_parity
              ));

  repair_cycle = env.now();
  if (kind == SwDataBit || kind == SwWordParity) begin
    while (env.now() < write_cycle + 2 + ScrubRoundCycles) begin
      sw_read_word(point, word, parity);
      if (sw_word_ok(address, word, parity, value)) break;
      env.wait_cycles(1);
    end
    repair_cycle = env.now();
    sw_read_word(point, word, parity);
    if (!sw_word_ok(address, word, parity, value))
      env.error($sformatf("%s: word %0d not repaired %0d cycles after the write", name, address,
                          repair_cycle - write_cycle));
  end
endtask

// counters and flags after one fault, read once its events have settled
task automatic sw_expect_counts(input string name, input sw_fault_e kind, input bit used,
                                inout int tmr, inout int hits);
  int tmr_now;
  int hits_now;
  logic [7:0] sticky;
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_now);
  up_read16(up_counter_pointer(CntParityHits), hits_now);
  up_read8(RegSticky0, sticky);
  $display("%s: TMR_CORRECTED %0d -> %0d, PARITY_HITS %0d -> %0d", name, tmr, tmr_now, hits,
           hits_now);
  if (tmr_now != tmr + (kind == SwCtrlCopy ? 1 : 0))
    env.error($sformatf("%s: TMR_CORRECTED went from %0d to %0d", name, tmr, tmr_now));
  case (kind)
    SwCtrlCopy: begin
      if (hits_now != hits) env.error($sformatf("%s: PARITY_HITS rose to %0d", name, hits_now));
      if (sticky[StickyTmr] !== 1'b1) env.error($sformatf("%s: TMR flag clear", name));
    end
    SwRegisterParity: begin
      if (hits_now != hits + 1)
        env.error($sformatf("%s: PARITY_HITS went from %0d to %0d", name, hits, hits_now));
    end
    default: begin
      // the register hit, then at least one use of the broken word
      if (hits_now < hits + (used ? 2 : 1))
        env.error($sformatf("%s: PARITY_HITS went from %0d to %0d", name, hits, hits_now));
    end
  endcase
  if (kind != SwCtrlCopy && sticky[StickyParity] !== 1'b1)
    env.error($sformatf("%s: PARITY flag clear, STICKY0 %h", name, sticky));
  if (kind == SwCtrlCopy && sticky[StickyParity] !== 1'b0)
    env.error($sformatf("%s: PARITY flag set, STICKY0 %h", name, sticky));
  if (kind != SwCtrlCopy && sticky[StickyTmr] !== 1'b0)
    env.error($sformatf("%s: TMR flag set, STICKY0 %h", name, sticky));
  up_clear_sticky0(8'h1 << StickyTmr | 8'h1 << StickyParity);
  tmr  = tmr_now;
  hits = hits_now;
endtask

function automatic int sw_bit(input bz_rng rng, input sw_fault_e kind, input int address);
  if (kind == SwCtrlCopy) return SwCtrlBitOrder[sw_faults%8];
  if (kind == SwDataBit) return int'(rng.below(map_width(EncoderMap, ParamAddrWidth'(address))));
  return 0;
endfunction

function automatic string sw_fault_name(input sw_fault_e kind, input int bit_index);
  if (kind == SwCtrlCopy || kind == SwDataBit)
    return $sformatf("%s %0d", SwFaultName[kind], bit_index);
  return SwFaultName[kind];
endfunction

// one fault on the next sweep write of a point, with frames flowing when used is set; a
// broken word may flag frames from the write to its repair, and every other frame is exact
task automatic sw_sweep_fault(input bz_rng rng, input int point, input sw_fault_e kind,
                              input bit used, inout int tmr, inout int hits);
  int address;
  int bit_index;
  bit found;
  longint write_cycle;
  longint repair_cycle;
  int uncertain;
  int loose;
  int flagged_before;
  int wrong_before;
  string name;
  address = SwPointAddress[point];
  bit_index = sw_bit(rng, kind, address);
  name = $sformatf("%s of word %0d", sw_fault_name(kind, bit_index), address);
  flagged_before = int'(up_flagged);
  wrong_before = int'(up_wrong_flagged);

  sw_wait_write(address, '0, 1'b0, 2 * ScrubRoundCycles, found);
  if (!found) begin
    env.error($sformatf("%s: no write of the word seen", name));
    return;
  end
  write_cycle = env.now();

  // suspect is left open while the word is broken, the data too when it is wrong
  uncertain = -1;
  loose = -1;
  if (used && (kind == SwDataBit || kind == SwWordParity)) begin
    env.uncertain_first.push_back(env.relative(write_cycle));
    env.uncertain_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
    uncertain = env.uncertain_last.size() - 1;
  end
  if (used && kind == SwDataBit) begin
    env.loose_first.push_back(env.relative(write_cycle));
    env.loose_last.push_back(64'sh7FFF_FFFF_FFFF_FFFF);
    loose = env.loose_last.size() - 1;
  end
  #1ps;
  sw_flip(kind, bit_index);
  sw_faults++;

  sw_follow_word(name, point, kind, bit_index, env.params.words[address], write_cycle,
                 repair_cycle);
  if (uncertain >= 0) env.uncertain_last[uncertain] = env.relative(repair_cycle);
  if (loose >= 0) env.loose_last[loose] = env.relative(repair_cycle);
  env.wait_until(repair_cycle + 2 * TriggerLatency + 16);
  sw_expect_counts(name, kind, used, tmr, hits);

  if (uncertain >= 0 && int'(up_flagged) == flagged_before)
    env.error($sformatf("%s: no frame flagged while the word was broken", name));
  if (kind == SwWordParity && int'(up_wrong_flagged) != wrong_before)
    env.error($sformatf("%s: a frame differs from the model with the data written right", name));
  $display("%s: written at cycle %0d, good again at %0d, %0d frames flagged", name, write_cycle,
           repair_cycle, int'(up_flagged) - flagged_before);
endtask

// the scrub write of a load is watched while the load transfer is still running
bit sw_load_done;
bit sw_load_found;
longint sw_load_write_cycle;
longint sw_load_repair_cycle;

task automatic sw_load_watch(input string name, input int point, input sw_fault_e kind,
                             input int bit_index, input logic [15:0] value);
  sw_wait_write(SwPointAddress[point], value, 1'b1, 20_000, sw_load_found);
  if (sw_load_found) begin
    sw_load_write_cycle = env.now();
    #1ps;
    sw_flip(kind, bit_index);
    sw_faults++;
    sw_follow_word(name, point, kind, bit_index, value, sw_load_write_cycle,
                   sw_load_repair_cycle);
  end
  sw_load_done = 1'b1;
endtask

// one fault on the priority scrub of a load in the configuration state
task automatic sw_load_fault(input bz_rng rng, input int point, input sw_fault_e kind,
                             inout int tmr, inout int hits);
  int address;
  int bit_index;
  logic [15:0] value;
  logic [15:0] words[$];
  string name;
  address = SwPointAddress[point];
  bit_index = sw_bit(rng, kind, address);
  value = env.params.words[address] ^ 16'h0005;
  name = $sformatf("load of word %0d, %s", address, sw_fault_name(kind, bit_index));

  sw_load_done  = 1'b0;
  sw_load_found = 1'b0;
  fork
    sw_load_watch(name, point, kind, bit_index, value);
  join_none
  words = {value};
  env.param_load(address, words);
  wait (sw_load_done);
  if (!sw_load_found) begin
    env.error($sformatf("%s: no scrub write of the loaded value seen", name));
    return;
  end
  env.wait_until(sw_load_repair_cycle + 2 * TriggerLatency + 16);
  sw_expect_counts(name, kind, 1'b1, tmr, hits);
  $display("%s: written at cycle %0d, good again at %0d", name, sw_load_write_cycle,
           sw_load_repair_cycle);
endtask

task automatic test_store_write_upset();
  bz_rng rng;
  int tmr;
  int hits;
  int loose;
  int uncertain;
  int indices[$];
  rng = new(seed + 1900);
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 100;

  // refresh of the working copy after a hard reset, before lock
  vif.rst_n = 1'b0;
  env.wait_cycles(4);
  deposit_golden();
  env.hard_reset(8);
  tmr  = 0;
  hits = 0;
  for (int kind = 0; kind < SwFaultKinds; kind++)
    sw_sweep_fault(rng, kind, sw_fault_e'(kind), 1'b0, tmr, hits);
  env.wait_cycles(ScrubRoundCycles);
  sw_expect_banks_clean("after the refresh");

  env.write_settings(64);
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  up_start();
  env.wait_cycles(200);

  // sweep writes in the run state, every kind on every point
  for (int point = 0; point < SwPoints; point++) begin
    for (int kind = 0; kind < SwFaultKinds; kind++)
      sw_sweep_fault(rng, point, sw_fault_e'(kind), 1'b1, tmr, hits);
  end
  sw_expect_banks_clean("after the sweep faults");

  // loads in the configuration state, each with its own scrub write upset
  env.leave_run();
  up_open_window(env.now(), 64'sh7FFF_FFFF);
  loose = env.loose_last.size() - 1;
  uncertain = env.uncertain_last.size() - 1;
  for (int kind = 0; kind < SwFaultKinds; kind++)
    sw_load_fault(rng, (kind + 1) % SwPoints, sw_fault_e'(kind), tmr, hits);
  env.enter_run();
  env.loose_last[loose] = env.relative(env.now()) + 64;
  env.uncertain_last[uncertain] = env.relative(env.now()) + 64;
  env.wait_cycles(400);
  sw_expect_banks_clean("after the loads");

  if (sw_ctrl_flips != tmr)
    env.error($sformatf("TMR_CORRECTED is %0d after %0d control copy flips", tmr, sw_ctrl_flips));
  indices = {CntSuspectFrames, CntFramingErrors};
  check_counters_with(indices, CntSuspectFrames,
                      int'(env.suspect_frames_seen) - env.chain.counts[CntSuspectFrames]);
  if (up_frames < 2000)
    env.error($sformatf("only %0d frames checked by the upset checker", up_frames));
  $display("store_write_upset: %0d faults, %0d frames checked, %0d suspect, %0d wrong and suspect",
           sw_faults, up_frames, up_flagged, up_wrong_flagged);
  pass_or_fail(3000, 0);
endtask
