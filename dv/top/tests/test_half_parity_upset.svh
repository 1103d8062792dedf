// The latent register of latent k holds the slot's latent in cycle 13 after the slot's word
// 3, when the scorer and the decoder take it.
localparam int HpuPasses = 2;
localparam int HpuHeld = 13;

int hpu_data[NumLatents];
int hpu_parity[NumLatents];

// slots that own an upset value, and what the owners' frames showed
bit hpu_owner[longint];
int hpu_owner_latent[longint];
int hpu_flips;
int hpu_carried;
int hpu_hidden;
int hpu_unused;
longint hpu_accepted[$];

function automatic logic [15:0] hpu_shape(input int pass);
  if (pass == 0) return 16'(make_format_shape(2, 8, 16, 8, 2, 1'b1));
  return 16'(make_format_shape(2, 8, 8, 8, 4, 1'b1));
endfunction

function automatic bit hpu_find_registers();
  bit found;
  found = 1'b1;
  for (int k = 0; k < NumLatents; k++) begin
    string name;
    name = $sformatf("u_encoder.u_dense.g_latent[%0d].u_latent.u_latent_reg", k);
    hpu_data[k] = du_flop({name, ".data_q"});
    hpu_parity[k] = du_flop({name, ".parity_q"});
    if (hpu_data[k] < 0 || upset_flop_width[hpu_data[k]] != LatentWidth || hpu_parity[k] < 0) begin
      env.error($sformatf("%s is not in the design with %0d data bits and a parity bit", name,
                          LatentWidth));
      found = 1'b0;
    end
  end
  return found;
endfunction

// The owner's frame must be a good half-link data frame with suspect set. Only latent k may
// differ from the model, as the model value or with the flipped bit, and the anomaly bits
// only when a data bit was flipped.
function automatic void hpu_check_owner(input longint slot, input int k, input bit parity,
                                        input int bit_index, input bz_shape_t shape);
  logic [127:0] seen;
  logic [63:0] frame;
  logic [127:0] expected;
  logic [63:0] mask;
  int width;
  int field;
  logic [5:0] model_field;
  logic [5:0] seen_field;
  if (!lk_words.exists(slot)) begin
    env.error($sformatf("no frame of slot %0d at the port", slot));
    return;
  end
  seen = lk_words[slot];
  if (lk_decode(seen) != LinkHalf || !lk_upper_zero(seen)) begin
    env.error($sformatf("slot %0d owns an upset latent and its words %h are no half-link frame",
                        slot, seen));
    return;
  end
  frame = lk_low_halves(seen);
  expected = env.chain.frame_in(slot, 1'b1);
  if (frame[63:62] != TrigHeaderData || frame[9] !== 1'b1)
    env.error($sformatf("slot %0d owns an upset latent %0d and its frame %h is not a suspect data frame",
                        slot, k, frame));
  width = LatentWidth - int'(shape.latent_bits);
  field = 20 + width * k;
  mask = '1;
  mask[9] = 1'b0;
  mask[7:0] = '0;
  if (!parity) mask[53:52] = '0;
  if (k < shape_latents(shape)) begin
    model_field = '0;
    seen_field = '0;
    for (int b = 0; b < width; b++) begin
      mask[field+b] = 1'b0;
      model_field[b] = expected[field+b];
      seen_field[b] = frame[field+b];
    end
    if (seen_field == model_field) hpu_hidden++;
    else if (!parity && bit_index < width && seen_field == (model_field ^ (6'd1 << bit_index)))
      hpu_carried++;
    else
      env.error($sformatf("slot %0d: latent %0d field %h, model %h, data bit %0d flipped%s", slot,
                          k, seen_field, model_field, bit_index,
                          parity ? string'(" (parity)") : string'("")));
  end else begin
    hpu_unused++;
  end
  if (((frame ^ expected[63:0]) & mask) != 0)
    env.error($sformatf("slot %0d frame %h differs from the model %h beyond latent %0d", slot,
                        frame, expected[63:0], k));
endfunction

// one bit of latent k's register in the cycle that it holds the latent of a slot a few
// slots ahead, the owner and its neighbours read out when asked
task automatic hpu_upset(bz_rng rng, input int k, input bit parity, input int bit_index,
                         input bit accept, input bz_shape_t shape);
  longint slot;
  longint cycle;
  logic [63:0] held;
  logic [5:0] model_latent;
  int index;
  slot = env.relative(env.now()) / 4 + 3;
  cycle = env.cycle_of(int'(slot), 3) + HpuHeld;
  if (accept) begin
    for (longint neighbour = slot - 1; neighbour <= slot + 1; neighbour++) begin
      env.command(int'(neighbour) + 64, FcAccept, int'(rng.below(4)));
      hpu_accepted.push_back(neighbour);
    end
  end
  index = parity ? hpu_parity[k] : hpu_data[k];

  env.wait_until(cycle);
  #1ps;
  upset_peek_flop(hpu_data[k], held);
  model_latent = (k < shape_latents(shape)) ? 6'(env.chain.history[slot].enc.latent[k]) : 6'd0;
  if (held[5:0] !== model_latent)
    env.error($sformatf("latent %0d register holds %h in cycle %0d of slot %0d, the model's latent is %h",
                        k, held[5:0], HpuHeld, slot, model_latent));
  du_flip(index, bit_index);
  if (env.now() != cycle) env.error($sformatf("flip in cycle %0d, %0d wanted", env.now(), cycle));
  hpu_owner[slot] = 1'b1;
  hpu_owner_latent[slot] = k;
  hpu_flips++;

  // the owner's frame, once the model has its throttle
  env.wait_until(env.cycle_of(int'(slot) + 11, 0));
  hpu_check_owner(slot, k, parity, bit_index, shape);
  $display("half_parity_upset: %s bit %0d of latent %0d (value %h) in cycle %0d of slot %0d%s",
           parity ? "parity" : "data", bit_index, k, held[5:0], HpuHeld, slot,
           accept ? string'(", accepted") : string'(""));
endtask

task automatic hpu_pass(bz_rng rng, input int pass);
  logic [15:0] shape;
  bz_shape_t fields;
  int counts[NumCounters];
  int hits_before;
  int suspect_before;
  int flips_before;
  int records_before;
  int flagged_frames_before;
  int flagged_records_before;
  longint enc_hits_before;
  longint last_owner;
  int owners;
  int judged;
  int cases[$];
  logic [NumSticky-1:0] added;
  int indices[$];
  shape = hpu_shape(pass);
  fields = bz_shape_t'(shape[ShapeWidth-1:0]);

  // every latent once on a data bit and once on its parity bit, a data bit inside the W
  // bits for half of them; in the second pass latents 8 to 15 lie past K
  for (int k = 0; k < NumLatents; k++) begin
    cases.push_back(2 * k);
    cases.push_back(2 * k + 1);
  end
  for (int i = cases.size() - 1; i > 0; i--) begin
    int j;
    int held;
    j = int'(rng.below(32'(i + 1)));
    held = cases[i];
    cases[i] = cases[j];
    cases[j] = held;
  end

  lk_watch = 1'b0;
  if (env.lock_cycle >= 0) env.hard_reset(8);
  bring_up_shape(64, shape, (pass == 0) ? {2'(ModeEither), 2'(ModeDistance)} : 4'h0);
  lk_restart();
  lk_watch = 1'b1;
  hpu_owner.delete();
  hpu_owner_latent.delete();
  hpu_accepted.delete();
  env.upset_mode = 1'b1;
  env.wait_cycles(200);
  up_read16(up_counter_pointer(CntParityHits), hits_before);
  suspect_before = int'(env.suspect_frames_seen);
  flips_before = hpu_flips;
  records_before = int'(env.records_checked);
  flagged_frames_before = int'(env.flagged_frames);
  flagged_records_before = int'(env.flagged_records);
  enc_hits_before = du_enc_hits;

  foreach (cases[i]) begin
    int k;
    bit parity;
    int bit_index;
    int width;
    k = cases[i] / 2;
    parity = cases[i] % 2 == 1;
    width = LatentWidth - int'(fields.latent_bits);
    if (parity) bit_index = 0;
    else if (k % 2 == 0) bit_index = int'(rng.below(32'(width)));
    else bit_index = width + int'(rng.below(32'(LatentWidth - width)));
    hpu_upset(rng, k, parity, bit_index, i % 3 == 0, fields);
    env.wait_cycles(4 * int'(rng.below(4)) + int'(rng.below(4)));
  end
  last_owner = -1;
  foreach (hpu_owner[slot]) if (slot > last_owner) last_owner = slot;
  env.wait_until(env.cycle_of(int'(last_owner) + 72, 0));
  env.drain(5_000);

  // exactly the owners suspect, and every slot from the lock a good half-link data frame
  judged = 0;
  owners = 0;
  for (longint slot = 0; slot <= last_owner + 8; slot++) begin
    logic [63:0] frame;
    if (!lk_words.exists(slot) || lk_decode(lk_words[slot]) != LinkHalf) begin
      env.error($sformatf("slot %0d: no good half-link frame at the port", slot));
      continue;
    end
    frame = lk_low_halves(lk_words[slot]);
    judged++;
    if (frame[63:62] != TrigHeaderData) begin
      env.error($sformatf("slot %0d: frame %h is no data frame", slot, frame));
    end else if (hpu_owner.exists(slot)) begin
      owners++;
      if (frame[9] !== 1'b1)
        env.error($sformatf("slot %0d owns an upset of latent %0d and is not suspect", slot,
                            hpu_owner_latent[slot]));
    end else if (frame[9] !== 1'b0) begin
      env.error($sformatf("slot %0d is suspect without owning an upset value%s", slot,
                          (hpu_owner.exists(slot - 1) || hpu_owner.exists(slot + 1)) ?
                          string'(" (a neighbour of an owner)") : string'("")));
    end
  end
  if (owners != hpu_owner.num())
    env.error($sformatf("frames of %0d of %0d owning slots seen", owners, hpu_owner.num()));

  // one parity-hit cycle and one suspect frame for every flip, records unflagged
  env.read_counters(counts);
  if (du_enc_hits - enc_hits_before != longint'(hpu_flips - flips_before))
    env.error($sformatf("pass %0d: %0d parity-hit cycles for %0d flips", pass,
                        du_enc_hits - enc_hits_before, hpu_flips - flips_before));
  if (counts[CntParityHits] - hits_before != hpu_flips - flips_before)
    env.error($sformatf("pass %0d: PARITY_HITS went from %0d to %0d for %0d flips", pass,
                        hits_before, counts[CntParityHits], hpu_flips - flips_before));
  if (counts[CntSuspectFrames] != hpu_owner.num() ||
      int'(env.suspect_frames_seen) - suspect_before != hpu_owner.num())
    env.error($sformatf("pass %0d: SUSPECT_FRAMES %0d, %0d suspect frames seen for %0d owners",
                        pass, counts[CntSuspectFrames],
                        int'(env.suspect_frames_seen) - suspect_before, hpu_owner.num()));
  added = env.chain.flags();
  added[StickyParity] = 1'b1;
  added[StickySuspect] = 1'b1;
  env.check_sticky(added);
  if (int'(env.flagged_records) != flagged_records_before)
    env.error($sformatf("pass %0d: %0d records differ from the model", pass,
                        int'(env.flagged_records) - flagged_records_before));
  if (int'(env.records_checked) - records_before < hpu_accepted.size())
    env.error($sformatf("pass %0d: %0d records for %0d accepts", pass,
                        int'(env.records_checked) - records_before, hpu_accepted.size()));
  if (env.escapes != 0) env.error($sformatf("%0d outputs differ without a flag", env.escapes));
  indices = {CntTmrCorrected, CntGoldenCorrected, CntGoldenUncorrectable, CntBufferCorrected,
             CntBufferUncorrectable, CntFramingErrors, CntAccepts, CntDroppedAccepts,
             CntDecGoldenCorrected, CntDecGoldenUncorrectable, CntDecParityHits};
  env.check_counters(indices);
  $display("half_parity_upset: pass %0d, SHAPE %h (%0d latents of %0d bits, decoder %s), %0d flips, %0d slots judged, %0d owners suspect, %0d frames flagged apart from the model, PARITY_HITS %0d -> %0d, SUSPECT_FRAMES %0d, %0d records",
           pass, shape, shape_latents(fields), LatentWidth - int'(fields.latent_bits),
           (pass == 0) ? "on" : "off", hpu_flips - flips_before, judged, owners,
           int'(env.flagged_frames) - flagged_frames_before, hits_before, counts[CntParityHits],
           counts[CntSuspectFrames], int'(env.records_checked) - records_before);
  lk_watch = 1'b0;
endtask

task automatic test_half_parity_upset();
  bz_rng rng;
  rng = new(seed + 5200);
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  if (!hpu_find_registers()) pass_or_fail(0, 0);
  hpu_flips = 0;
  hpu_carried = 0;
  hpu_hidden = 0;
  hpu_unused = 0;
  for (int pass = 0; pass < HpuPasses; pass++) hpu_pass(rng, pass);
  $display("half_parity_upset: %0d flips on %0d latent registers, owner frames with the flipped bit %0d, with the model's latent field %0d, of latents past K %0d",
           hpu_flips, NumLatents, hpu_carried, hpu_hidden, hpu_unused);
  pass_or_fail(1000, 20);
endtask
