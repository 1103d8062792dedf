localparam string BpuUnit = "u_encoder.u_best.";

// Parity-checked registers of the unit, by name below u_best, with the cycles of a slot
// (cycle 0 that of its word 3) in which each holds that slot's data: word q of the slot is
// in u_code_reg in cycle q, in u_quad_reg in q + 1, in u_word_reg in q + 2 and merged
// into u_list_reg in q + 3, and the final list moves through the hold entries from cycle 7.
string bpu_name[$];
int bpu_data[$];
int bpu_parity[$];
int bpu_first[$];
int bpu_last[$];
int bpu_flips;
bit bpu_owner[longint];
string bpu_owner_register[longint];

function automatic bit bpu_held(input string name, output int first, output int last);
  first = -1;
  last = -1;
  case (name)
    "u_code_reg": first = 0;
    "u_select.u_quad_reg": first = 1;
    "u_select.u_word_reg": first = 2;
    "u_select.u_list_reg": first = 3;
    "g_hold[0].u_hold_reg": first = 7;
    "g_hold[1].u_hold_reg": first = 11;
    "g_hold[2].u_hold_reg": first = 15;
    default: return 1'b0;
  endcase
  last = first + 3;
  return 1'b1;
endfunction

function automatic bit bpu_ends_with(input string text, input string tail);
  if (text.len() < tail.len()) return 1'b0;
  return text.substr(text.len() - tail.len(), text.len() - 1) == tail;
endfunction

function automatic bit bpu_find_registers();
  bit found;
  found = 1'b1;
  for (int i = 0; i < UpsetFlops; i++) begin
    string name;
    string base;
    int parity;
    int first;
    int last;
    name = upset_flop_name[i];
    if (name.len() <= BpuUnit.len() || name.substr(0, BpuUnit.len() - 1) != BpuUnit ||
        !bpu_ends_with(name, ".data_q"))
      continue;
    base = name.substr(BpuUnit.len(), name.len() - 8);
    parity = du_flop({BpuUnit, base, ".parity_q"});
    if (parity < 0) continue;
    if (!bpu_held(base, first, last)) begin
      env.error($sformatf("%s%s is not in the cycle table", BpuUnit, base));
      found = 1'b0;
      continue;
    end
    bpu_name.push_back(base);
    bpu_first.push_back(first);
    bpu_last.push_back(last);
    bpu_data.push_back(i);
    bpu_parity.push_back(parity);
  end
  if (bpu_name.size() == 0) begin
    env.error($sformatf("no parity-checked register below %s in the design", BpuUnit));
    found = 1'b0;
  end
  return found;
endfunction

// one flip: a data or parity bit of a register, its cycle within the register's window
// and the cycles waited after it
typedef struct {
  int target;
  bit parity;
  int bit_index;
  int cycle;
  int gap;
} bpu_flip_t;

// Every register once on a data bit and once on a parity bit, in random order, the same
// flips for both payloads.
function automatic void bpu_plan(bz_rng rng, output bpu_flip_t plan[$]);
  plan = {};
  foreach (bpu_name[r]) begin
    for (int parity = 0; parity < 2; parity++) begin
      bpu_flip_t flip;
      flip.target = r;
      flip.parity = parity[0];
      flip.bit_index = int'(rng.below(32'(upset_flop_width[parity ? bpu_parity[r] : bpu_data[r]])));
      flip.cycle = bpu_first[r] + int'(rng.below(32'(bpu_last[r] - bpu_first[r] + 1)));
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
task automatic bpu_upset(input bpu_flip_t flip, input bit best);
  longint slot;
  longint cycle;
  int index;
  slot = env.relative(env.now()) / 4 + 4;
  cycle = env.cycle_of(int'(slot), 3) + flip.cycle;
  index = flip.parity ? bpu_parity[flip.target] : bpu_data[flip.target];
  env.wait_until(cycle);
  #1ps;
  du_flip(index, flip.bit_index);
  if (env.now() != cycle) env.error($sformatf("flip in cycle %0d, %0d wanted", env.now(), cycle));
  if (best) begin
    bpu_owner[slot] = 1'b1;
    bpu_owner_register[slot] = bpu_name[flip.target];
  end
  bpu_flips++;
endtask

// the plan in one payload after a hard reset, then a snapshot of the histogram whose bank
// holds every frame of the pass
task automatic bpu_pass(input bpu_flip_t plan[$], input bit best);
  int counts[NumCounters];
  int hits_before;
  int flips_before;
  int flagged_before;
  longint enc_hits_before;
  longint last_slot;
  int owners;
  int judged;
  logic [31:0] excluded;
  logic [NumSticky-1:0] added;
  int indices[$];

  lk_watch = 1'b0;
  if (env.lock_cycle >= 0) env.hard_reset(8);
  bc_bring_up(BestFullShape, best, {2'(ModeEither), 2'(ModeDistance)});
  lk_restart();
  lk_watch = 1'b1;
  bpu_owner.delete();
  bpu_owner_register.delete();
  env.upset_mode = 1'b1;
  env.wait_cycles(200);
  up_read16(up_counter_pointer(CntParityHits), hits_before);
  flips_before = bpu_flips;
  flagged_before = int'(env.flagged_frames);
  enc_hits_before = du_enc_hits;
  foreach (plan[i]) begin
    bpu_upset(plan[i], best);
    env.wait_cycles(plan[i].gap);
  end
  last_slot = env.relative(env.now()) / 4 + 4;
  env.wait_until(env.cycle_of(int'(last_slot) + 16, 0));

  // the snapshot freezes a bank that holds every frame since the lock
  hist_snapshot(0);
  env.hist_read_word(HistExcluded, excluded);
  env.drain(5_000);

  // exactly the owners suspect, and every frame a data frame
  judged = 0;
  owners = 0;
  for (longint slot = 0; slot <= last_slot + 8; slot++) begin
    logic [127:0] frame;
    if (!lk_words.exists(slot) || lk_decode(lk_words[slot]) != LinkFull) begin
      env.error($sformatf("slot %0d: no good full-link frame at the port", slot));
      continue;
    end
    frame = lk_words[slot];
    judged++;
    if (frame[127:126] != TrigHeaderData) begin
      env.error($sformatf("slot %0d: frame %h is no data frame", slot, frame));
    end else if (bpu_owner.exists(slot)) begin
      owners++;
      if (frame[9] !== 1'b1)
        env.error($sformatf("slot %0d owns an upset of %s and is not suspect", slot,
                            bpu_owner_register[slot]));
    end else if (frame[9] !== 1'b0) begin
      env.error($sformatf("slot %0d is suspect without owning an upset with the %s", slot,
                          best ? "list" : "latents"));
    end
  end
  if (owners != bpu_owner.num())
    env.error($sformatf("frames of %0d of %0d owning slots seen", owners, bpu_owner.num()));

  // PARITY_HITS once per flip with the list and never with the latents, and EXCLUDED
  // holding exactly the owners
  env.read_counters(counts);
  if (du_enc_hits - enc_hits_before != (best ? longint'(bpu_flips - flips_before) : 0))
    env.error($sformatf("%0d parity-hit cycles for %0d flips with the %s",
                        du_enc_hits - enc_hits_before, bpu_flips - flips_before,
                        best ? "list" : "latents"));
  if (counts[CntParityHits] - hits_before != (best ? bpu_flips - flips_before : 0))
    env.error($sformatf("PARITY_HITS went from %0d to %0d for %0d flips with the %s", hits_before,
                        counts[CntParityHits], bpu_flips - flips_before,
                        best ? "list" : "latents"));
  if (counts[CntSuspectFrames] != bpu_owner.num())
    env.error($sformatf("SUSPECT_FRAMES %0d for %0d owners", counts[CntSuspectFrames],
                        bpu_owner.num()));
  if (int'(excluded) != bpu_owner.num())
    env.error($sformatf("EXCLUDED is %0d for %0d suspect frames", excluded, bpu_owner.num()));
  added = env.chain.flags();
  added[StickyParity] = best;
  added[StickySuspect] = best;
  env.check_sticky(added);
  if (env.escapes != 0) env.error($sformatf("%0d outputs differ without a flag", env.escapes));
  if (int'(env.flagged_frames) - flagged_before > bpu_owner.num())
    env.error($sformatf("%0d frames apart from the model for %0d owners",
                        int'(env.flagged_frames) - flagged_before, bpu_owner.num()));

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
  $display("best_parity_upset: TRIG_PAYLOAD %0d, %0d flips on %0d registers, %0d slots judged, %0d owners suspect, %0d frames apart from the model, PARITY_HITS %0d -> %0d, EXCLUDED %0d",
           best, bpu_flips - flips_before, bpu_name.size(), judged, owners,
           int'(env.flagged_frames) - flagged_before,
           hits_before, counts[CntParityHits], excluded);
  lk_watch = 1'b0;
endtask

task automatic test_best_parity_upset();
  bz_rng rng;
  bpu_flip_t plan[$];
  rng = new(seed + 6400);
  planned_cycles = 150_000;
  env.ro_rx.ready_percent = 100;
  env.quiet = 1'b1;
  if (!bpu_find_registers()) pass_or_fail(0, 0);
  bpu_flips = 0;
  bpu_plan(rng, plan);
  bpu_pass(plan, 1'b1);
  bpu_pass(plan, 1'b0);
  $display("best_parity_upset: %0d flips on %s%p", bpu_flips, BpuUnit, bpu_name);
  pass_or_fail(500, 0);
endtask
