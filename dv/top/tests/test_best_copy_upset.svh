localparam int BcuPasses = 2;
localparam int BcuCopies = 3;
localparam int BcuRounds = 2;
localparam int BcuKinds = 3;
localparam int BcuRegister = 0;
localparam int BcuEncoder = 1;
localparam int BcuFramer = 2;
localparam int BcuFormatPayload = 4;
localparam string BcuKindName[BcuKinds] = '{"u_regfile.u_cfg", "u_encoder.u_payload",
                                            "u_framer.u_format"};

typedef struct {
  int kind;
  int copy;
  int bit_index;
  int phase;
} bcu_flip_t;

int bcu_encoder[BcuCopies];
int bcu_framer[BcuCopies];
int bcu_by_phase[BcuKinds][4];
bz_rng bcu_accept_rng;
bit bcu_traffic;
bit bcu_traffic_running;
int bcu_accepts;

// bit of TRIG_PAYLOAD in the register file's settings copies
function automatic int bcu_cfg_offset();
  bz_cfg_t probe;
  probe = '0;
  probe.trig_payload = 1'b1;
  for (int i = 0; i < $bits(bz_cfg_t); i++) begin
    if (probe[i]) return i;
  end
  return 0;
endfunction

function automatic bit bcu_find_copies();
  bit found;
  found = 1'b1;
  for (int copy = 0; copy < BcuCopies; copy++) begin
    string name;
    name = $sformatf("u_encoder.u_payload.g_copy[%0d].value_q", copy);
    bcu_encoder[copy] = du_flop(name);
    if (bcu_encoder[copy] < 0 || upset_flop_width[bcu_encoder[copy]] != 1) begin
      env.error($sformatf("%s is not in the design as a one-bit register", name));
      found = 1'b0;
    end
    name = $sformatf("u_framer.u_format.g_copy[%0d].value_q", copy);
    bcu_framer[copy] = du_flop(name);
    if (bcu_framer[copy] < 0 || upset_flop_width[bcu_framer[copy]] != $bits(bz_trig_format_t)) begin
      env.error($sformatf("%s is not in the design as a %0d-bit register", name,
                          $bits(bz_trig_format_t)));
      found = 1'b0;
    end
  end
  return found;
endfunction

// every copy of TRIG_PAYLOAD against the value written
task automatic bcu_expect_copies(input bit payload, input string when);
  for (int copy = 0; copy < BcuCopies; copy++) begin
    logic [63:0] held;
    bz_cfg_t cfg;
    upset_peek_flop(bcu_encoder[copy], held);
    if (held[0] !== payload)
      env.error($sformatf("%s: u_encoder.u_payload copy %0d holds %b, TRIG_PAYLOAD is %b", when,
                          copy, held[0], payload));
    upset_peek_flop(bcu_framer[copy], held);
    if (held[BcuFormatPayload] !== payload)
      env.error($sformatf("%s: bit 4 of u_framer.u_format copy %0d is %b, TRIG_PAYLOAD is %b",
                          when, copy, held[BcuFormatPayload], payload));
    cfg = fcu_cfg_copy(copy);
    if (cfg.trig_payload !== payload)
      env.error($sformatf("%s: trig_payload of u_regfile.u_cfg copy %0d is %b, TRIG_PAYLOAD is %b",
                          when, copy, cfg.trig_payload, payload));
  end
endtask

task automatic bcu_apply(input bcu_flip_t flip);
  case (flip.kind)
    BcuEncoder: du_flip(bcu_encoder[flip.copy], 0);
    BcuFramer: du_flip(bcu_framer[flip.copy], BcuFormatPayload);
    default: begin
      bz_cfg_t old_value;
      bz_cfg_t new_value;
      old_value = fcu_cfg_copy(flip.copy);
      `BZ_FLIP_COPY(`BZ_TMR_CFG, flip.copy, bcu_cfg_offset())
      new_value = fcu_cfg_copy(flip.copy);
      if (new_value.trig_payload === old_value.trig_payload ||
          $countones(old_value ^ new_value) != 1)
        env.error($sformatf("flip of trig_payload in u_regfile.u_cfg copy %0d changed %h to %h",
                            flip.copy, old_value, new_value));
    end
  endcase
endtask

task automatic bcu_start_traffic();
  bcu_traffic = 1'b1;
  bcu_traffic_running = 1'b1;
  fork
    begin
      int slot;
      slot = env.slot_number + 4;
      while (bcu_traffic) begin
        if (bcu_accept_rng.chance(20)) begin
          env.command(slot, FcAccept, int'(bcu_accept_rng.below(4)));
          bcu_accepts++;
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 3, 0));
      end
      bcu_traffic_running = 1'b0;
    end
  join_none
endtask

task automatic bcu_stop_traffic();
  bcu_traffic = 1'b0;
  wait (!bcu_traffic_running);
  env.wait_cycles(200);
  env.drain(5_000);
endtask

// Every copy of TRIG_PAYLOAD flipped in every phase of the slot, twice, in random order
// under traffic in the list. Nothing is left open, so every frame and record must equal
// the model, none may be suspect, and TMR_CORRECTED rises by one for each flip.
task automatic bcu_pass(bz_rng rng, input int pass, inout int flips_total);
  logic [15:0] shape;
  bcu_flip_t plan[$];
  int flips;
  int tmr_before;
  int tmr_after;
  int payload_read;
  int frames_before;
  int suspect_before;
  int accepts_before;
  int lists_before;
  int indices[$];
  logic [NumSticky-1:0] added;
  shape = (pass == 0) ? BestFullShape : BestHalfShape;

  for (int round = 0; round < BcuRounds; round++) begin
    for (int kind = 0; kind < BcuKinds; kind++) begin
      for (int copy = 0; copy < BcuCopies; copy++) begin
        for (int phase = 0; phase < 4; phase++) plan.push_back(bcu_flip_t'{kind, copy, 0, phase});
      end
    end
  end
  for (int i = plan.size() - 1; i > 0; i--) begin
    bcu_flip_t held;
    int j;
    j = int'(rng.below(32'(i + 1)));
    held = plan[i];
    plan[i] = plan[j];
    plan[j] = held;
  end

  // bring-up in the list, traffic, and the copies checked before any flip
  if (env.lock_cycle >= 0) env.hard_reset(8);
  bc_bring_up(shape, 1'b1, {2'(ModeBoth), 2'(ModeEither)});
  frames_before = int'(shape[14] ? env.half_frames_checked : env.full_frames_checked);
  suspect_before = int'(env.suspect_frames_seen);
  accepts_before = bcu_accepts;
  lists_before = int'(env.trig_rx.best_frames);
  bcu_start_traffic();
  env.wait_cycles(200);
  bcu_expect_copies(1'b1, $sformatf("pass %0d before the flips", pass));
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // flips at least 20 cycles apart, each its own mismatch cycle
  flips = 0;
  foreach (plan[i]) begin
    env.wait_cycles(20 + int'(rng.below(40)));
    while (env.relative(env.now()) % 4 != plan[i].phase) env.wait_cycles(1);
    #1ps;
    bcu_apply(plan[i]);
    flips++;
    bcu_by_phase[plan[i].kind][plan[i].phase]++;
  end
  env.wait_cycles(400);
  bcu_expect_copies(1'b1, $sformatf("pass %0d after the flips", pass));

  // TRIG_PAYLOAD unchanged, one TMR_CORRECTED per flip
  env.read_register(RegTrigPayload, 1, payload_read);
  if (payload_read != 1)
    env.error($sformatf("pass %0d: TRIG_PAYLOAD reads %0d after the flips, 1 written", pass,
                        payload_read));
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("pass %0d: TMR_CORRECTED went from %0d to %0d for %0d flips", pass,
                        tmr_before, tmr_after, flips));
  bcu_stop_traffic();

  // every other counter and flag as the models have them
  indices = {};
  for (int i = 0; i < NumCounters; i++) if (i != CntTmrCorrected) indices.push_back(i);
  env.check_counters(indices);
  added = env.chain.flags();
  added[StickyTmr] = 1'b1;
  env.check_sticky(added);

  if (int'(env.suspect_frames_seen) != suspect_before)
    env.error($sformatf("pass %0d: %0d suspect frames", pass,
                        int'(env.suspect_frames_seen) - suspect_before));
  if (int'(shape[14] ? env.half_frames_checked : env.full_frames_checked) - frames_before < 500)
    env.error($sformatf("pass %0d: only %0d frames compared on the %s link", pass,
                        int'(shape[14] ? env.half_frames_checked : env.full_frames_checked) -
                        frames_before, shape[14] ? "half" : "full"));
  if (int'(env.trig_rx.best_frames) - lists_before < 500 || env.trig_rx.list_errors != 0)
    env.error($sformatf("pass %0d: %0d lists decoded, %0d out of rule", pass,
                        int'(env.trig_rx.best_frames) - lists_before, env.trig_rx.list_errors));
  if (bcu_accepts - accepts_before < 50)
    env.error($sformatf("pass %0d: only %0d accepts", pass, bcu_accepts - accepts_before));
  $display("best_copy_upset: pass %0d, %s link, %0d flips, TMR_CORRECTED %0d -> %0d, %0d lists decoded, %0d suspect, %0d accepts",
           pass, shape[14] ? "half" : "full", flips, tmr_before, tmr_after,
           int'(env.trig_rx.best_frames) - lists_before,
           int'(env.suspect_frames_seen) - suspect_before, bcu_accepts - accepts_before);
  flips_total += flips;
endtask

task automatic test_best_copy_upset();
  bz_rng rng;
  int flips;
  rng = new(seed + 6300);
  bcu_accept_rng = new(seed + 6310);
  planned_cycles = 180_000;
  env.ro_rx.ready_percent = 100;
  if (!bcu_find_copies()) pass_or_fail(0, 0);

  flips = 0;
  foreach (bcu_by_phase[kind, phase]) bcu_by_phase[kind][phase] = 0;
  for (int pass = 0; pass < BcuPasses; pass++) bcu_pass(rng, pass, flips);

  foreach (bcu_by_phase[kind, phase]) begin
    if (bcu_by_phase[kind][phase] != BcuPasses * BcuRounds * BcuCopies)
      env.error($sformatf("%s flipped %0d times in phase %0d", BcuKindName[kind],
                          bcu_by_phase[kind][phase], phase));
  end
  $display("best_copy_upset: %0d flips in %0d passes, %0d frames (%0d half) and %0d records compared, %0d suspect, %0d accepts",
           flips, BcuPasses, env.frames_checked, env.half_frames_checked, env.records_checked,
           env.suspect_frames_seen, bcu_accepts);
  pass_or_fail(1000, bcu_accepts / 2);
endtask
