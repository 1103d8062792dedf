// cell positions of the crafted frames
localparam int SuperPositions = SuperSize * SuperSize;
// one channel of each cell gets gain 16, so that its energy equals its sample less the
// pedestal and a crafted sum can be made exact
localparam int SuperFinePosition = 5;
localparam int SuperFineGain = 16;

// TRIG_PAYLOAD in one transfer, as a setting
task automatic sp_write_payload(input int payload);
  logic [7:0] data[$];
  data = {8'(payload)};
  env.write_setting(RegTrigPayload, data);
  if (int'(env.chain.cfg.trig_payload) != payload)
    env.error($sformatf("TRIG_PAYLOAD %0d did not reach the chain model", payload));
endtask

task automatic sp_write_esum_shift(input int shift);
  logic [7:0] data[$];
  data = {8'(shift)};
  env.write_setting(RegEsumShift, data);
  if (int'(env.chain.cfg.esum_shift) != shift)
    env.error($sformatf("ESUM_SHIFT %0d did not reach the chain model", shift));
endtask

// Bring-up in a shape and payload as bc_bring_up, with ESUM_SHIFT written when esum_shift
// is not negative.
task automatic sp_bring_up(input logic [15:0] shape, input int payload, input logic [3:0] mode,
                           input int esum_shift = -1, input longint lock_delay = 100);
  bz_shape_t fields;
  fields = bz_shape_t'(shape[ShapeWidth-1:0]);
  env.params.draw_decoder(seed * 7 + 6);
  env.params.zero_unread(fields);
  prepare_both();
  env.write_settings(64);
  if (esum_shift >= 0) sp_write_esum_shift(esum_shift);
  env.write_shape(shape);
  env.write_anomaly_mode(mode);
  sp_write_payload(payload);
  if (env.chain.cfg.shape != fields) $fatal(1, "sp_bring_up: SHAPE did not reach the model");
  env.enter_run();
  env.start_frames(env.now() + lock_delay);
  env.wait_until(env.now() + lock_delay + 4);
endtask

// channel of a cell position, cell k = 2a + b at rows 4a to 4a + 3 and columns 4b to 4b + 3
function automatic int sp_channel(input int k, input int position);
  return GridSize * (SuperSize * (k / 2) + position / SuperSize) + SuperSize * (k % 2) +
      position % SuperSize;
endfunction

// Zero suppression below 4 on every channel and 0 on the fine channels, whose gain is 16.
// The other gains stay at their draw (200 to 320), so a cell can reach every exponent.
function automatic void sp_params(bz_rng rng);
  for (int c = 0; c < NumChannels; c++)
    env.params.words[ParamZsThresholdBase+c] = 16'(rng.below(4));
  for (int k = 0; k < SuperCells; k++) begin
    env.params.words[ParamGainBase+sp_channel(k, SuperFinePosition)] = 16'(SuperFineGain);
    env.params.words[ParamZsThresholdBase+sp_channel(k, SuperFinePosition)] = 16'd0;
  end
endfunction

// half-link code of a sum by the specification
function automatic int sp_code(input longint sum);
  int lead;
  if (sum < 8) return int'(sum);
  lead = 3;
  for (int b = 3; b < SuperSumWidth; b++) if (sum[b]) lead = b;
  return ((lead - 2) << 3) | int'((sum >> (lead - 3)) & 7);
endfunction

// sums and peaks of the four cells of a frame without masked channels
function automatic void sp_cells(input logic [767:0] samples, output longint sum[SuperCells],
                                 output int peak[SuperCells]);
  for (int k = 0; k < SuperCells; k++) begin
    longint highest;
    sum[k] = 0;
    peak[k] = 0;
    highest = 0;
    for (int p = 0; p < SuperPositions; p++) begin
      int c;
      longint e;
      c = sp_channel(k, p);
      e = bc_energy(c, int'(samples[12*c+:12]));
      sum[k] += e;
      if (e > highest) begin
        highest = e;
        peak[k] = p;
      end
    end
  end
endfunction

// the latent field of the specification: cells on the full link, codes on the half link
function automatic logic [95:0] sp_field(input logic [767:0] samples, input bit half);
  longint sum[SuperCells];
  int peak[SuperCells];
  logic [95:0] field;
  sp_cells(samples, sum, peak);
  field = '0;
  for (int k = 0; k < SuperCells; k++) begin
    if (half) field[8*k+:8] = 8'(sp_code(sum[k]));
    else field[24*k+:24] = {4'(peak[k]), 20'(sum[k])};
  end
  return field;
endfunction

// largest sample of channel c whose energy is at most limit
function automatic int sp_sample_at_most(input int c, input longint limit);
  int x;
  if (bc_energy(c, 4095) <= limit) return 4095;
  x = int'(env.params.ped(c) + (limit * 16) / env.params.gain(c));
  if (x > 4095) x = 4095;
  while (x < 4095 && bc_energy(c, x + 1) <= limit) x++;
  while (x > 0 && bc_energy(c, x) > limit) x--;
  return x;
endfunction

function automatic void sp_set(ref logic [767:0] samples, input int k, input int position,
                               input int x);
  samples[12*sp_channel(k, position)+:12] = 12'(x);
endfunction

function automatic longint sp_energy_at(input logic [767:0] samples, input int k,
                                        input int position);
  int c;
  c = sp_channel(k, position);
  return bc_energy(c, int'(samples[12*c+:12]));
endfunction

// some of the cell's other channels below a given energy
function automatic void sp_fill_below(ref logic [767:0] samples, bz_rng rng, input int k,
                                      input longint high, input int skip_a, input int skip_b);
  for (int p = 0; p < SuperPositions; p++) begin
    if (p == skip_a || p == skip_b || high <= 0 || !rng.chance(60)) continue;
    sp_set(samples, k, p, sp_sample_at_most(sp_channel(k, p), longint'(rng.below(32'(high)))));
  end
endfunction

// the cell's highest energy at the given position alone
function automatic void sp_cell_peak(ref logic [767:0] samples, bz_rng rng, input int k,
                                     input int position);
  int x;
  longint high;
  x = sp_sample_at_most(sp_channel(k, position), 1000 + longint'(rng.below(60000)));
  sp_set(samples, k, position, x);
  high = sp_energy_at(samples, k, position);
  if (high == 0) $fatal(1, "no sample gives cell %0d position %0d an energy", k, position);
  sp_fill_below(samples, rng, k, high, position, position);
endfunction

// The cell's highest energy at two positions, both in the same word of the cell or one in
// each. Each pair is searched for an energy that both channels reach exactly.
function automatic void sp_cell_tie(ref logic [767:0] samples, bz_rng rng, input int k,
                                    input bit across);
  for (int attempt = 0; attempt < 16; attempt++) begin
    int first;
    int second;
    int start;
    if (across) begin
      first = int'(rng.below(8));
      second = 8 + int'(rng.below(8));
    end else begin
      first = 8 * int'(rng.below(2)) + int'(rng.below(8));
      second = 8 * (first / 8) + (first % 8 + 1 + int'(rng.below(7))) % 8;
    end
    start = 200 + int'(rng.below(3000));
    for (int step = 0; step < 800; step++) begin
      int x;
      int y;
      longint e;
      x = start + step;
      if (x > 4095) break;
      e = bc_energy(sp_channel(k, first), x);
      if (e == 0) continue;
      y = sp_sample_at_most(sp_channel(k, second), e);
      if (bc_energy(sp_channel(k, second), y) != e) continue;
      sp_set(samples, k, first, x);
      sp_set(samples, k, second, y);
      sp_fill_below(samples, rng, k, e, first, second);
      return;
    end
  end
  $fatal(1, "no tie of %s found in cell %0d", across ? "two words" : "one word", k);
endfunction

// A cell sum in the range of a code exponent, 1 to 7 for exponent 0. The coarse channels
// are filled in random order up to a drawn target, and the fine channel makes up the rest.
function automatic void sp_cell_sum(ref logic [767:0] samples, bz_rng rng, input int k,
                                    input int exponent);
  longint low;
  longint high;
  longint capacity;
  longint target;
  longint left;
  longint sum;
  int order[$];
  low = (exponent == 0) ? 1 : longint'(1) << (exponent + 2);
  high = (exponent == 0) ? 7 : (longint'(1) << (exponent + 3)) - 1;
  capacity = 0;
  for (int p = 0; p < SuperPositions; p++) begin
    capacity += bc_energy(sp_channel(k, p), 4095);
    if (p != SuperFinePosition) order.push_back(p);
  end
  if (capacity < high) high = capacity;
  if (high < low) $fatal(1, "cell %0d reaches no sum of exponent %0d", k, exponent);
  target = low + longint'(rng.below(32'(high - low + 1)));
  for (int i = order.size() - 1; i > 0; i--) begin
    int j;
    int held;
    j = int'(rng.below(32'(i + 1)));
    held = order[i];
    order[i] = order[j];
    order[j] = held;
  end
  order.push_back(SuperFinePosition);
  left = target;
  foreach (order[i]) begin
    sp_set(samples, k, order[i], sp_sample_at_most(sp_channel(k, order[i]), left));
    left -= sp_energy_at(samples, k, order[i]);
  end
  sum = target - left;
  if (sum < low || sum > high)
    $fatal(1, "cell %0d sum %0d outside %0d to %0d of exponent %0d", k, sum, low, high,
           exponent);
endfunction

// Crafted frames: the peak of every cell at each position in turn, ties in one word or
// across the two words of every cell, cell sums of every code exponent, no energy and full
// scale. The channels a kind leaves alone are at sample 0.
localparam int SuperPeakKinds = SuperPositions;
localparam int SuperTieWithin = SuperPeakKinds;
localparam int SuperTieAcross = SuperPeakKinds + 1;
localparam int SuperExponents = 18;
localparam int SuperSumKinds = (SuperExponents + SuperCells - 1) / SuperCells;
localparam int SuperEmpty = SuperTieAcross + 1 + SuperSumKinds;
localparam int SuperFull = SuperEmpty + 1;
localparam int SuperCraftKinds = SuperFull + 1;

function automatic logic [767:0] sp_craft(bz_rng rng, input int kind);
  logic [767:0] samples;
  samples = '0;
  if (kind == SuperFull) return {768{1'b1}};
  if (kind == SuperEmpty) return samples;
  for (int k = 0; k < SuperCells; k++) begin
    if (kind < SuperPeakKinds) sp_cell_peak(samples, rng, k, (kind + 5 * k) % SuperPositions);
    else if (kind == SuperTieWithin || kind == SuperTieAcross)
      sp_cell_tie(samples, rng, k, kind == SuperTieAcross);
    else
      sp_cell_sum(samples, rng, k,
                  (SuperCells * (kind - SuperTieAcross - 1) + k) % SuperExponents);
  end
  return samples;
endfunction

// Crafted frames on every step-th slot from a few slots ahead, until stopped, kept for
// sp_check_crafted.
bit sp_craft_on;
bit sp_craft_running;
logic [767:0] sp_crafted[longint];
int sp_craft_count[SuperCraftKinds];

task automatic sp_start_crafting(bz_rng rng, input int step);
  sp_craft_on = 1'b1;
  sp_craft_running = 1'b1;
  fork
    begin
      int slot;
      int kind;
      slot = env.slot_number + 6;
      kind = 0;
      while (sp_craft_on) begin
        if (slot % step == 0) begin
          bz_slot crafted;
          crafted = new();
          crafted.samples = sp_craft(rng, kind);
          crafted.fault = FaultNone;
          crafted.fault_word = 0;
          crafted.frame = 1'b1;
          env.forced[env.fe_slot_of(slot)] = crafted;
          sp_crafted[slot] = crafted.samples;
          sp_craft_count[kind]++;
          kind = (kind + 1) % SuperCraftKinds;
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 4, 0));
      end
      sp_craft_running = 1'b0;
    end
  join_none
endtask

task automatic sp_stop_crafting();
  sp_craft_on = 1'b0;
  wait (!sp_craft_running);
endtask

// The crafted slots of first to last against the field of the specification for the
// payload, cells or list; returns the slots judged.
function automatic int sp_check_crafted(input string name, input longint first,
                                        input longint last, input bit half, input int payload);
  int judged;
  judged = 0;
  foreach (sp_crafted[slot]) begin
    logic [95:0] expected;
    logic [95:0] seen;
    if (slot < first || slot > last) continue;
    if (!lk_words.exists(slot)) begin
      env.error($sformatf("%s: no frame of crafted slot %0d", name, slot));
      continue;
    end
    if (payload == PayloadSuper) expected = sp_field(sp_crafted[slot], half);
    else expected = bc_list(sp_crafted[slot], half ? BestEntriesHalf : BestEntries);
    seen = bc_field(lk_words[slot], half);
    if (seen !== expected)
      env.error($sformatf("%s: crafted slot %0d sends the field %h, the specification gives %h",
                          name, slot, seen, expected));
    judged++;
  end
  return judged;
endfunction

// Full-link data frames of first to last against the energy sum they carry:
// min((S0 + S1 + S2 + S3) >> ESUM_SHIFT, 1023) must equal bits 19:10. Returns the frames
// judged and, in unsaturated, those whose sum is below 1023.
function automatic int sp_check_esum(input string name, input longint first, input longint last,
                                     output int unsaturated);
  int judged;
  int wrong;
  judged = 0;
  wrong = 0;
  unsaturated = 0;
  for (longint slot = first; slot <= last; slot++) begin
    logic [127:0] frame;
    longint total;
    longint expected;
    if (!lk_words.exists(slot) || lk_decode(lk_words[slot]) != LinkFull) continue;
    frame = lk_words[slot];
    if (frame[127:126] != TrigHeaderData || frame[9] !== 1'b0) continue;
    total = 0;
    for (int k = 0; k < SuperCells; k++) total += longint'(frame[20+24*k+:20]);
    expected = total >> env.chain.cfg.esum_shift;
    if (expected > 1023) expected = 1023;
    else unsaturated++;
    if (longint'(frame[19:10]) != expected) begin
      if (wrong < 8)
        env.error($sformatf("%s: slot %0d cells add up to %0d, energy sum %0d at ESUM_SHIFT %0d, %0d expected",
                            name, slot, total, frame[19:10], env.chain.cfg.esum_shift, expected));
      wrong++;
    end
    judged++;
  end
  return judged;
endfunction
