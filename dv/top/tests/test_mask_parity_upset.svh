// Capture registers upset by mask_parity_upset, each a bz_par_reg of lane j that holds word
// q of a slot in cycle c_q + offset, c_q being the cycle in which word q is on fe_data_i.
localparam int MpRegisters = 7;
localparam int MpWords[3] = '{0, 1, 3};
localparam int MpSlotGap = 12;

function automatic string mp_register(input int index, input int lane);
  case (index)
    0: return $sformatf("u_encoder.u_capture.g_lane[%0d].u_lane.u_input_reg", lane);
    1: return $sformatf("u_encoder.u_capture.g_lane[%0d].u_lane.u_energy_reg", lane);
    2: return $sformatf("u_encoder.u_capture.g_lane[%0d].u_lane.u_act_reg", lane);
    3: return $sformatf("u_encoder.u_capture.g_lane[%0d].u_lane.u_raw_delay_reg", lane);
    4: return $sformatf("u_encoder.u_capture.g_lane[%0d].u_lane.u_raw_reg", lane);
    5: return $sformatf("u_encoder.u_capture.u_mask.g_lane[%0d].u_hold_reg", lane);
    default: return $sformatf("u_encoder.u_capture.u_mask.g_lane[%0d].u_out_reg", lane);
  endcase
endfunction

function automatic int mp_offset(input int index);
  case (index)
    0: return 1;
    1: return 2;
    2, 3: return 3;
    4, 5: return 4;
    default: return 5;
  endcase
endfunction

// A lane of word q whose channel is masked (kind 0), live beside a masked neighbor (kind 1)
// or live among live neighbors (kind 2), -1 when the word has none of that kind.
function automatic int mp_lane(bz_rng rng, input logic [NumChannels-1:0] mask, input int word,
                               input int kind);
  int lanes[$];
  for (int lane = 0; lane < LanesPerWord; lane++) begin
    int channel;
    int masked_neighbors;
    channel = LanesPerWord * word + lane;
    masked_neighbors = 0;
    if (channel / GridSize > 0) masked_neighbors += int'(mask[channel-GridSize]);
    if (channel / GridSize < GridSize - 1) masked_neighbors += int'(mask[channel+GridSize]);
    if (channel % GridSize > 0) masked_neighbors += int'(mask[channel-1]);
    if (channel % GridSize < GridSize - 1) masked_neighbors += int'(mask[channel+1]);
    if ((kind == 0 && mask[channel]) || (kind == 1 && !mask[channel] && masked_neighbors > 0) ||
        (kind == 2 && !mask[channel] && masked_neighbors == 0))
      lanes.push_back(lane);
  end
  if (lanes.size() == 0) return -1;
  return lanes[rng.below(lanes.size())];
endfunction

// slots that own an upset value, and the slots read by the accepts in event order
bit mp_owner[longint];
longint mp_accepted[$];
int mp_flips;
int mp_missing;
int mp_kinds[3];

// One bit of one register in the cycle in which it holds the given word of the slot; with
// next set, the activation register in the cycle after word 3, when it holds the next
// slot's word 0. With accept set, the owner and both its neighbors are read out.
task automatic mp_upset(bz_rng rng, input logic [NumChannels-1:0] mask, input int target,
                        input int word, input bit next, input bit parity, input bit accept,
                        input int kind);
  longint slot;
  longint owner;
  longint cycle;
  int held;
  int lane;
  int index;
  int bit_index;
  string name;
  slot = env.relative(env.now()) / 4 + MpSlotGap;
  if (next) begin
    owner = slot + 1;
    held = 0;
    cycle = env.cycle_of(int'(slot), 3) + 4;
  end else begin
    owner = slot;
    held = word;
    cycle = env.cycle_of(int'(slot), word) + longint'(mp_offset(target));
  end
  lane = mp_lane(rng, mask, held, kind);
  if (lane < 0) begin
    env.error($sformatf("word %0d has no lane of kind %0d under DEAD_MASK %h", held, kind, mask));
    return;
  end
  name = {mp_register(target, lane), parity ? string'(".parity_q") : string'(".data_q")};
  index = du_flop(name);
  if (index < 0) begin
    if (mp_missing < 10) env.error($sformatf("%s is not in the design", name));
    mp_missing++;
    return;
  end
  bit_index = int'(rng.below(32'(upset_flop_width[index])));
  if (accept) begin
    for (longint neighbor = owner - 1; neighbor <= owner + 1; neighbor++) begin
      env.command(int'(neighbor) + 64, FcAccept, int'(rng.below(4)));
      mp_accepted.push_back(neighbor);
    end
  end

  env.wait_until(cycle);
  #1ps;
  if (env.now() != cycle)
    env.error($sformatf("%s: flip in cycle %0d, %0d wanted", name, env.now(), cycle));
  du_flip(index, bit_index);
  if (env.now() != cycle)
    env.error($sformatf("%s: flip ended in cycle %0d", name, env.now()));
  mp_owner[owner] = 1'b1;
  mp_flips++;
  mp_kinds[kind]++;
  $display("mask_parity_upset: %s bit %0d in cycle %0d (%s of slot %0d, channel %0d), owner slot %0d%s",
           name, bit_index, env.relative(cycle),
           next ? string'("after word 3") : $sformatf("word %0d", word), slot,
           LanesPerWord * held + lane, owner, accept ? string'(", accepted") : string'(""));
endtask

task automatic test_mask_parity_upset();
  bz_rng rng;
  logic [NumChannels-1:0] mask;
  int counts_before[NumCounters];
  int counts_after[NumCounters];
  longint hits_before;
  int suspect_before;
  longint first_judged;
  longint last_owner;
  int cases;
  int judged;
  int owners_seen;
  int records_seen;
  int records_flagged;
  logic [NumSticky-1:0] sticky;
  int indices[$];
  rng = new(seed + 4400);
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;
  mask = mask_corners_edges() | mask_clusters();
  mask_bring_up(16'(ShapeReset), {2'(ModeEither), 2'(ModeDistance)}, mask);
  mask_watch = 1'b1;
  du_start();
  env.wait_cycles(200);
  env.read_counters(counts_before);
  hits_before = du_enc_hits;
  suspect_before = int'(env.suspect_frames_seen);
  first_judged = env.relative(env.now()) / 4 + 4;

  // A frame or record that differs from the model is taken when it carries its flag; the
  // flags themselves are judged below, slot by slot.
  env.upset_mode = 1'b1;

  // every register at words 0, 1 and 3, and the activation register after word 3, once on
  // a data bit and once on the parity bit
  cases = 0;
  for (int parity = 0; parity < 2; parity++) begin
    for (int target = 0; target < MpRegisters; target++) begin
      foreach (MpWords[w]) begin
        mp_upset(rng, mask, target, MpWords[w], 1'b0, parity[0], cases % 2 == 0, cases % 3);
        cases++;
      end
    end
    mp_upset(rng, mask, 2, 3, 1'b1, parity[0], 1'b1, cases % 3);
    cases++;
    mp_upset(rng, mask, 2, 3, 1'b1, parity[0], 1'b0, (cases + 1) % 3);
    cases++;
  end
  last_owner = -1;
  foreach (mp_owner[slot]) if (slot > last_owner) last_owner = slot;

  // frames and records out, then the counters
  env.wait_until(env.cycle_of(int'(last_owner + 72), 0));
  env.drain(5_000);
  env.read_counters(counts_after);
  env.read_sticky(sticky);

  // exactly the owners suspect among the slots around the upsets
  judged = 0;
  owners_seen = 0;
  foreach (mask_suspect[slot]) begin
    if (slot < first_judged || slot > last_owner + 8) continue;
    judged++;
    if (mp_owner.exists(slot)) begin
      owners_seen++;
      if (!mask_suspect[slot])
        env.error($sformatf("slot %0d owns an upset value and is not suspect", slot));
    end else if (mask_suspect[slot]) begin
      env.error($sformatf("slot %0d is suspect without owning an upset value%s", slot,
                          (mp_owner.exists(slot - 1) || mp_owner.exists(slot + 1)) ?
                          string'(" (a neighbor of an owner)") : string'("")));
    end
  end
  if (owners_seen != mp_owner.num())
    env.error($sformatf("frames of %0d of %0d owning slots seen", owners_seen, mp_owner.num()));

  // raw suspect in the records of the owners only, events numbered in accept order
  records_seen = 0;
  records_flagged = 0;
  foreach (mp_accepted[number]) begin
    if (!mask_raw_suspect.exists(number)) begin
      if (mask_record_kind.exists(number))
        env.error($sformatf("event %0d (slot %0d) has a record of type %h", number,
                            mp_accepted[number], mask_record_kind[number]));
      else env.error($sformatf("no record of event %0d (slot %0d)", number, mp_accepted[number]));
      continue;
    end
    records_seen++;
    if (mask_raw_suspect[number]) records_flagged++;
    if (mask_raw_suspect[number] !== mp_owner.exists(mp_accepted[number]))
      env.error($sformatf("record of slot %0d has raw suspect %b, %s", mp_accepted[number],
                          mask_raw_suspect[number], mp_owner.exists(mp_accepted[number]) ?
                          "it owns an upset value" : "it owns none"));
  end

  // one hit cycle for every flip
  if (du_enc_hits - hits_before != longint'(mp_flips))
    env.error($sformatf("%0d parity-hit cycles for %0d flips", du_enc_hits - hits_before,
                        mp_flips));
  if (counts_after[CntParityHits] - counts_before[CntParityHits] != mp_flips)
    env.error($sformatf("PARITY_HITS went from %0d to %0d for %0d flips",
                        counts_before[CntParityHits], counts_after[CntParityHits], mp_flips));
  if (counts_after[CntSuspectFrames] - counts_before[CntSuspectFrames] !=
      int'(env.suspect_frames_seen) - suspect_before)
    env.error($sformatf("SUSPECT_FRAMES went from %0d to %0d, %0d suspect frames seen",
                        counts_before[CntSuspectFrames], counts_after[CntSuspectFrames],
                        int'(env.suspect_frames_seen) - suspect_before));
  if (sticky[StickyParity] !== 1'b1 || sticky[StickySuspect] !== 1'b1)
    env.error($sformatf("sticky flags %b after the upsets", sticky));
  if (mp_missing > 0) env.error($sformatf("%0d upsets found no register", mp_missing));
  if (env.escapes != 0) env.error($sformatf("%0d outputs differ without a flag", env.escapes));
  indices = {CntFramingErrors, CntDecParityHits, CntGoldenCorrected, CntGoldenUncorrectable,
             CntTmrCorrected};
  env.check_counters(indices);
  $display("mask_parity_upset: %0d cases, %0d flips (lanes masked %0d, beside a mask %0d, clear %0d), %0d slots judged, %0d owners suspect, %0d records (%0d raw suspect), PARITY_HITS %0d -> %0d",
           cases, mp_flips, mp_kinds[0], mp_kinds[1], mp_kinds[2], judged, owners_seen,
           records_seen, records_flagged, counts_before[CntParityHits],
           counts_after[CntParityHits]);
  pass_or_fail(500, mp_accepted.size());
endtask
