localparam string SpuUnit = "u_encoder.u_super.";

// Parity-checked registers of the unit, by name below u_super, with the cycles of a slot
// (cycle 0 that of its word 3, as in best_parity_upset) in which the design's cycle table
// has each hold that slot's data up to the cycle that reads it: word q in u_energy_reg in
// cycle q and in u_half_reg in cycle q + 1, words 0 and 2 in u_held_reg in cycles 2 and 4
// as the odd words add them in, cells 0 and 1 in g_cells[0] from cycle 3 and cells 2 and 3
// in g_cells[1] from cycle 5, both read in cycle 6, and the field in the three hold
// entries from cycle 7 to its take in cycle 18.
string spu_name[$];
int spu_data[$];
int spu_parity[$];
int spu_cycles[$][$];
int spu_flips;
bit spu_owner[longint];
string spu_owner_register[longint];

function automatic bit spu_held(input string name, output int cycles[$]);
  int first;
  int last;
  cycles = {};
  case (name)
    "u_energy_reg": {first, last} = {32'd0, 32'd3};
    "u_half_reg": {first, last} = {32'd1, 32'd4};
    "g_cells[0].u_cells_reg": {first, last} = {32'd3, 32'd6};
    "g_cells[1].u_cells_reg": {first, last} = {32'd5, 32'd6};
    "g_hold[0].u_hold_reg": {first, last} = {32'd7, 32'd10};
    "g_hold[1].u_hold_reg": {first, last} = {32'd11, 32'd14};
    "g_hold[2].u_hold_reg": {first, last} = {32'd15, 32'd18};
    "u_held_reg": begin
      cycles = {2, 4};
      return 1'b1;
    end
    default: return 1'b0;
  endcase
  for (int cycle = first; cycle <= last; cycle++) cycles.push_back(cycle);
  return 1'b1;
endfunction

function automatic bit spu_find_registers();
  bit found;
  found = 1'b1;
  for (int i = 0; i < UpsetFlops; i++) begin
    string name;
    string base;
    int parity;
    int cycles[$];
    name = upset_flop_name[i];
    if (name.len() <= SpuUnit.len() || name.substr(0, SpuUnit.len() - 1) != SpuUnit ||
        !bpu_ends_with(name, ".data_q"))
      continue;
    base = name.substr(SpuUnit.len(), name.len() - 8);
    parity = du_flop({SpuUnit, base, ".parity_q"});
    if (parity < 0) continue;
    if (!spu_held(base, cycles)) begin
      env.error($sformatf("%s%s is not in the cycle table", SpuUnit, base));
      found = 1'b0;
      continue;
    end
    spu_name.push_back(base);
    spu_cycles.push_back(cycles);
    spu_data.push_back(i);
    spu_parity.push_back(parity);
  end
  if (spu_name.size() == 0) begin
    env.error($sformatf("no parity-checked register below %s in the design", SpuUnit));
    found = 1'b0;
  end
  return found;
endfunction

// Every register once on a data bit and once on a parity bit, in random order, the same
// flips in every payload.
function automatic void spu_plan(bz_rng rng, output bpu_flip_t plan[$]);
  plan = {};
  foreach (spu_name[r]) begin
    for (int parity = 0; parity < 2; parity++) begin
      bpu_flip_t flip;
      flip.target = r;
      flip.parity = parity[0];
      flip.bit_index = int'(rng.below(32'(upset_flop_width[parity ? spu_parity[r] : spu_data[r]])));
      flip.cycle = spu_cycles[r][rng.below(32'(spu_cycles[r].size()))];
      flip.gap = 8 + int'(rng.below(8));
      plan.push_back(flip);
    end
  end
  for (int i = plan.size() - 1; i > 0; i--) begin
    bpu_flip_t held;
    int j;
    j = int'(rng.below(32'(i + 1)));
    held = plan[i];
    plan[i] = plan[j];
    plan[j] = held;
  end
endfunction

// the flip in its cycle of a slot a few slots ahead, which then owns it
task automatic spu_upset(input bpu_flip_t flip, input bit owned);
  longint slot;
  longint cycle;
  int index;
  slot = env.relative(env.now()) / 4 + 4;
  cycle = env.cycle_of(int'(slot), 3) + flip.cycle;
  index = flip.parity ? spu_parity[flip.target] : spu_data[flip.target];
  env.wait_until(cycle);
  #1ps;
  du_flip(index, flip.bit_index);
  if (env.now() != cycle) env.error($sformatf("flip in cycle %0d, %0d wanted", env.now(), cycle));
  if (owned) begin
    spu_owner[slot] = 1'b1;
    spu_owner_register[slot] = spu_name[flip.target];
  end
  spu_flips++;
endtask

// the plan in one payload after a hard reset, then a snapshot of the histogram whose bank
// holds every frame of the pass
task automatic spu_pass(input bpu_flip_t plan[$], input logic [15:0] shape, input int payload);
  int counts[NumCounters];
  int hits_before;
  int flips_before;
  int flagged_before;
  longint enc_hits_before;
  longint last_slot;
  int owners;
  int judged;
  bit owned;
  bit half;
  logic [31:0] excluded;
  logic [NumSticky-1:0] added;
  int indices[$];

  owned = payload == PayloadSuper;
  half = shape[14];
  lk_watch = 1'b0;
  if (env.lock_cycle >= 0) env.hard_reset(8);
  sp_bring_up(shape, payload, {2'(ModeEither), 2'(ModeDistance)});
  lk_restart();
  lk_watch = 1'b1;
  spu_owner.delete();
  spu_owner_register.delete();
  env.upset_mode = 1'b1;
  env.wait_cycles(200);
  up_read16(up_counter_pointer(CntParityHits), hits_before);
  flips_before = spu_flips;
  flagged_before = int'(env.flagged_frames);
  enc_hits_before = du_enc_hits;
  foreach (plan[i]) begin
    spu_upset(plan[i], owned);
    env.wait_cycles(plan[i].gap);
  end
  last_slot = env.relative(env.now()) / 4 + 4;
  env.wait_until(env.cycle_of(int'(last_slot) + 16, 0));

  // the snapshot freezes a bank that holds every frame since the lock
  hist_snapshot(0);
  env.hist_read_word(HistExcluded, excluded);
  env.drain(5_000);

  // exactly the owners suspect, and every frame a data frame of the link
  judged = 0;
  owners = 0;
  for (longint slot = 0; slot <= last_slot + 8; slot++) begin
    logic [127:0] frame;
    if (!lk_words.exists(slot) || lk_decode(lk_words[slot]) != (half ? LinkHalf : LinkFull)) begin
      env.error($sformatf("slot %0d: no good %s-link frame at the port", slot,
                          half ? "half" : "full"));
      continue;
    end
    frame = lk_frame(lk_words[slot], half);
    judged++;
    if ((half ? frame[63:62] : frame[127:126]) != TrigHeaderData) begin
      env.error($sformatf("slot %0d: frame %h is no data frame", slot, frame));
    end else if (spu_owner.exists(slot)) begin
      owners++;
      if (frame[9] !== 1'b1)
        env.error($sformatf("slot %0d owns an upset of %s and is not suspect", slot,
                            spu_owner_register[slot]));
    end else if (frame[9] !== 1'b0) begin
      env.error($sformatf("slot %0d is suspect without owning an upset with TRIG_PAYLOAD %0d",
                          slot, payload));
    end
  end
  if (owners != spu_owner.num())
    env.error($sformatf("frames of %0d of %0d owning slots seen", owners, spu_owner.num()));

  // PARITY_HITS once per flip with the super cells and never with another payload, and
  // EXCLUDED holding exactly the owners
  env.read_counters(counts);
  if (du_enc_hits - enc_hits_before != (owned ? longint'(spu_flips - flips_before) : 0))
    env.error($sformatf("%0d parity-hit cycles for %0d flips with TRIG_PAYLOAD %0d",
                        du_enc_hits - enc_hits_before, spu_flips - flips_before, payload));
  if (counts[CntParityHits] - hits_before != (owned ? spu_flips - flips_before : 0))
    env.error($sformatf("PARITY_HITS went from %0d to %0d for %0d flips with TRIG_PAYLOAD %0d",
                        hits_before, counts[CntParityHits], spu_flips - flips_before, payload));
  if (counts[CntSuspectFrames] != spu_owner.num())
    env.error($sformatf("SUSPECT_FRAMES %0d for %0d owners", counts[CntSuspectFrames],
                        spu_owner.num()));
  if (int'(excluded) != spu_owner.num())
    env.error($sformatf("EXCLUDED is %0d for %0d suspect frames", excluded, spu_owner.num()));
  added = env.chain.flags();
  added[StickyParity] = owned;
  added[StickySuspect] = owned;
  env.check_sticky(added);
  if (env.escapes != 0) env.error($sformatf("%0d outputs differ without a flag", env.escapes));
  if (int'(env.flagged_frames) - flagged_before > spu_owner.num())
    env.error($sformatf("%0d frames apart from the model for %0d owners",
                        int'(env.flagged_frames) - flagged_before, spu_owner.num()));

  // the counters that no flip touches, from the same read
  indices = {CntTmrCorrected, CntGoldenCorrected, CntGoldenUncorrectable, CntBufferCorrected,
             CntBufferUncorrectable, CntFramingErrors, CntDecParityHits, CntAccepts};
  foreach (indices[i]) begin
    int expected;
    expected = env.chain.counter(indices[i]) + env.regs.counts[indices[i]];
    if (counts[indices[i]] != expected)
      env.error($sformatf("counter %0d is %0d expected %0d", indices[i], counts[indices[i]],
                          expected));
  end
  $display("super_parity_upset: TRIG_PAYLOAD %0d on the %s link, %0d flips on %0d registers, %0d slots judged, %0d owners suspect, %0d frames apart from the model, PARITY_HITS %0d -> %0d, EXCLUDED %0d",
           payload, half ? "half" : "full", spu_flips - flips_before, spu_name.size(), judged,
           owners, int'(env.flagged_frames) - flagged_before, hits_before, counts[CntParityHits],
           excluded);
  lk_watch = 1'b0;
endtask

// The super cells on the full link, then the same flips with the list and with the latents
// on the half link, where the unit forms codes that no frame carries.
task automatic test_super_parity_upset();
  bz_rng rng;
  bpu_flip_t plan[$];
  rng = new(seed + 8400);
  planned_cycles = 190_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  if (!spu_find_registers()) pass_or_fail(0, 0);
  spu_flips = 0;
  spu_plan(rng, plan);
  spu_pass(plan, BestFullShape, PayloadSuper);
  spu_pass(plan, BestHalfShape, PayloadBest);
  spu_pass(plan, BestFullShape, PayloadLatents);
  $display("super_parity_upset: %0d flips on %s%p", spu_flips, SpuUnit, spu_name);
  pass_or_fail(500, 0);
endtask
