localparam int PcuPasses = 3;
localparam int PcuCopies = 3;
localparam int PcuRounds = 2;
localparam int PcuKinds = 4;
localparam int PcuRegister = 0;
localparam int PcuEncoder = 1;
localparam int PcuFramer = 2;
localparam int PcuLinkHalf = 3;
localparam int PcuFormatPayload = 4;
localparam string PcuUnit = "u_encoder.u_super.";
localparam string PcuKindName[PcuKinds] = '{"u_regfile.u_cfg", "u_encoder.u_payload",
                                            "u_framer.u_format", "LINK_HALF of u_encoder.u_super"};

typedef struct {
  int kind;
  int copy;
  int bit_index;
  int phase;
} pcu_flip_t;

int pcu_encoder[PcuCopies];
int pcu_framer[PcuCopies];
int pcu_link_half[PcuCopies];
string pcu_link_half_name;
int pcu_by_phase[PcuKinds][4];
bz_rng pcu_accept_rng;
bit pcu_traffic;
bit pcu_traffic_running;
int pcu_accepts;

// lowest bit of TRIG_PAYLOAD in the register file's settings copies
function automatic int pcu_cfg_offset();
  bz_cfg_t probe;
  probe = '0;
  probe.trig_payload = 2'd1;
  for (int i = 0; i < $bits(bz_cfg_t); i++) begin
    if (probe[i]) return i;
  end
  return 0;
endfunction

// The copies by name in the upset target list. The super-cell unit's copy of LINK_HALF is
// the one-bit triplicated register of the unit whose name holds "link".
function automatic bit pcu_find_copies();
  bit found;
  string stem;
  int named;
  found = 1'b1;
  for (int copy = 0; copy < PcuCopies; copy++) begin
    string name;
    name = $sformatf("u_encoder.u_payload.g_copy[%0d].value_q", copy);
    pcu_encoder[copy] = du_flop(name);
    if (pcu_encoder[copy] < 0 || upset_flop_width[pcu_encoder[copy]] != TrigPayloadWidth) begin
      env.error($sformatf("%s is not in the design as a %0d-bit register", name,
                          TrigPayloadWidth));
      found = 1'b0;
    end
    name = $sformatf("u_framer.u_format.g_copy[%0d].value_q", copy);
    pcu_framer[copy] = du_flop(name);
    if (pcu_framer[copy] < 0 || upset_flop_width[pcu_framer[copy]] != $bits(bz_trig_format_t)) begin
      env.error($sformatf("%s is not in the design as a %0d-bit register", name,
                          $bits(bz_trig_format_t)));
      found = 1'b0;
    end
  end

  named = 0;
  stem = "";
  for (int i = 0; i < UpsetFlops; i++) begin
    string name;
    name = upset_flop_name[i];
    if (name.len() <= PcuUnit.len() || name.substr(0, PcuUnit.len() - 1) != PcuUnit ||
        !bpu_ends_with(name, ".g_copy[0].value_q") || upset_flop_width[i] != 1)
      continue;
    if (!du_contains(name.substr(PcuUnit.len(), name.len() - 1), "link")) continue;
    stem = name.substr(0, name.len() - 19);
    named++;
  end
  if (named != 1) begin
    env.error($sformatf("%0d one-bit triplicated registers below %s name the link, one expected",
                        named, PcuUnit));
    return 1'b0;
  end
  pcu_link_half_name = stem;
  for (int copy = 0; copy < PcuCopies; copy++) begin
    pcu_link_half[copy] = du_flop($sformatf("%s.g_copy[%0d].value_q", stem, copy));
    if (pcu_link_half[copy] < 0 || upset_flop_width[pcu_link_half[copy]] != 1) begin
      env.error($sformatf("copy %0d of %s is not in the design as a one-bit register", copy, stem));
      found = 1'b0;
    end
  end
  return found;
endfunction

// every copy of TRIG_PAYLOAD and of the unit's LINK_HALF against the values written
task automatic pcu_expect_copies(input int payload, input bit half, input string when);
  for (int copy = 0; copy < PcuCopies; copy++) begin
    logic [63:0] held;
    bz_cfg_t cfg;
    upset_peek_flop(pcu_encoder[copy], held);
    if (held[TrigPayloadWidth-1:0] !== TrigPayloadWidth'(payload))
      env.error($sformatf("%s: u_encoder.u_payload copy %0d holds %0d, TRIG_PAYLOAD is %0d", when,
                          copy, held[TrigPayloadWidth-1:0], payload));
    upset_peek_flop(pcu_framer[copy], held);
    if (held[PcuFormatPayload+:TrigPayloadWidth] !== TrigPayloadWidth'(payload))
      env.error($sformatf("%s: bits 5:4 of u_framer.u_format copy %0d are %0d, TRIG_PAYLOAD is %0d",
                          when, copy, held[PcuFormatPayload+:TrigPayloadWidth], payload));
    cfg = fcu_cfg_copy(copy);
    if (cfg.trig_payload !== TrigPayloadWidth'(payload))
      env.error($sformatf("%s: trig_payload of u_regfile.u_cfg copy %0d is %0d, TRIG_PAYLOAD is %0d",
                          when, copy, cfg.trig_payload, payload));
    upset_peek_flop(pcu_link_half[copy], held);
    if (held[0] !== half)
      env.error($sformatf("%s: %s copy %0d holds %b, LINK_HALF is %b", when, pcu_link_half_name,
                          copy, held[0], half));
  end
endtask

task automatic pcu_apply(input pcu_flip_t flip);
  case (flip.kind)
    PcuEncoder: du_flip(pcu_encoder[flip.copy], flip.bit_index);
    PcuFramer: du_flip(pcu_framer[flip.copy], PcuFormatPayload + flip.bit_index);
    PcuLinkHalf: du_flip(pcu_link_half[flip.copy], 0);
    default: begin
      bz_cfg_t old_value;
      bz_cfg_t new_value;
      old_value = fcu_cfg_copy(flip.copy);
      `BZ_FLIP_COPY(`BZ_TMR_CFG, flip.copy, pcu_cfg_offset() + flip.bit_index)
      new_value = fcu_cfg_copy(flip.copy);
      if (new_value.trig_payload === old_value.trig_payload ||
          $countones(old_value ^ new_value) != 1)
        env.error($sformatf("flip of trig_payload in u_regfile.u_cfg copy %0d changed %h to %h",
                            flip.copy, old_value, new_value));
    end
  endcase
endtask

task automatic pcu_start_traffic();
  pcu_traffic = 1'b1;
  pcu_traffic_running = 1'b1;
  fork
    begin
      int slot;
      slot = env.slot_number + 4;
      while (pcu_traffic) begin
        if (pcu_accept_rng.chance(20)) begin
          env.command(slot, FcAccept, int'(pcu_accept_rng.below(4)));
          pcu_accepts++;
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 3, 0));
      end
      pcu_traffic_running = 1'b0;
    end
  join_none
endtask

task automatic pcu_stop_traffic();
  pcu_traffic = 1'b0;
  wait (!pcu_traffic_running);
  env.wait_cycles(200);
  env.drain(5_000);
endtask

// Every copy flipped in every phase of the slot, bit 0 of TRIG_PAYLOAD in the first round
// and bit 1 in the second, in random order under traffic. Nothing is left open, so every
// frame and record must equal the model, none may be suspect, and TMR_CORRECTED rises by
// one for each flip.
task automatic pcu_pass(bz_rng rng, input int pass, input logic [15:0] shape, input int payload,
                        inout int flips_total);
  pcu_flip_t plan[$];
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

  for (int round = 0; round < PcuRounds; round++) begin
    for (int kind = 0; kind < PcuKinds; kind++) begin
      for (int copy = 0; copy < PcuCopies; copy++) begin
        for (int phase = 0; phase < 4; phase++)
          plan.push_back(pcu_flip_t'{kind, copy, (kind == PcuLinkHalf) ? 0 : round, phase});
      end
    end
  end
  for (int i = plan.size() - 1; i > 0; i--) begin
    pcu_flip_t held;
    int j;
    j = int'(rng.below(32'(i + 1)));
    held = plan[i];
    plan[i] = plan[j];
    plan[j] = held;
  end

  // bring-up in the payload, traffic, and the copies checked before any flip
  if (env.lock_cycle >= 0) env.hard_reset(8);
  sp_bring_up(shape, payload, {2'(ModeBoth), 2'(ModeEither)});
  frames_before = int'(shape[14] ? env.half_frames_checked : env.full_frames_checked);
  suspect_before = int'(env.suspect_frames_seen);
  accepts_before = pcu_accepts;
  lists_before = int'(env.trig_rx.best_frames);
  pcu_start_traffic();
  env.wait_cycles(200);
  pcu_expect_copies(payload, shape[14], $sformatf("pass %0d before the flips", pass));
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // flips at least 20 cycles apart, each its own mismatch cycle
  flips = 0;
  foreach (plan[i]) begin
    env.wait_cycles(20 + int'(rng.below(40)));
    while (env.relative(env.now()) % 4 != plan[i].phase) env.wait_cycles(1);
    #1ps;
    pcu_apply(plan[i]);
    flips++;
    pcu_by_phase[plan[i].kind][plan[i].phase]++;
  end
  env.wait_cycles(400);
  pcu_expect_copies(payload, shape[14], $sformatf("pass %0d after the flips", pass));

  // TRIG_PAYLOAD unchanged, one TMR_CORRECTED per flip
  env.read_register(RegTrigPayload, 1, payload_read);
  if (payload_read != payload)
    env.error($sformatf("pass %0d: TRIG_PAYLOAD reads %0d after the flips, %0d written", pass,
                        payload_read, payload));
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("pass %0d: TMR_CORRECTED went from %0d to %0d for %0d flips", pass,
                        tmr_before, tmr_after, flips));
  pcu_stop_traffic();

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
  if (payload == PayloadBest &&
      (int'(env.trig_rx.best_frames) - lists_before < 500 || env.trig_rx.list_errors != 0))
    env.error($sformatf("pass %0d: %0d lists decoded, %0d out of rule", pass,
                        int'(env.trig_rx.best_frames) - lists_before, env.trig_rx.list_errors));
  if (pcu_accepts - accepts_before < 50)
    env.error($sformatf("pass %0d: only %0d accepts", pass, pcu_accepts - accepts_before));
  $display("payload_copy_upset: pass %0d, TRIG_PAYLOAD %0d on the %s link, %0d flips, TMR_CORRECTED %0d -> %0d, %0d suspect, %0d accepts",
           pass, payload, shape[14] ? "half" : "full", flips, tmr_before, tmr_after,
           int'(env.suspect_frames_seen) - suspect_before, pcu_accepts - accepts_before);
  flips_total += flips;
endtask

task automatic test_payload_copy_upset();
  bz_rng rng;
  int flips;
  logic [15:0] shapes[PcuPasses];
  int payloads[PcuPasses];
  rng = new(seed + 6300);
  pcu_accept_rng = new(seed + 6310);
  planned_cycles = 235_000;
  env.ro_rx.ready_percent = 100;
  if (!pcu_find_copies()) pass_or_fail(0, 0);

  // the super cells on both links, where LINK_HALF of the unit matters, and the list
  shapes = '{BestFullShape, BestHalfShape, BestHalfShape};
  payloads = '{PayloadSuper, PayloadSuper, PayloadBest};
  flips = 0;
  foreach (pcu_by_phase[kind, phase]) pcu_by_phase[kind][phase] = 0;
  for (int pass = 0; pass < PcuPasses; pass++) pcu_pass(rng, pass, shapes[pass], payloads[pass], flips);

  foreach (pcu_by_phase[kind, phase]) begin
    if (pcu_by_phase[kind][phase] != PcuPasses * PcuRounds * PcuCopies)
      env.error($sformatf("%s flipped %0d times in phase %0d", PcuKindName[kind],
                          pcu_by_phase[kind][phase], phase));
  end
  $display("payload_copy_upset: %0d flips in %0d passes, %0d frames (%0d half) and %0d records compared, %0d suspect, %0d accepts",
           flips, PcuPasses, env.frames_checked, env.half_frames_checked, env.records_checked,
           env.suspect_frames_seen, pcu_accepts);
  pass_or_fail(1000, pcu_accepts / 2);
endtask
