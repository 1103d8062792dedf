// shapes whose latents fill the field of their link
localparam logic [15:0] BestFullShape = 16'(ShapeReset);
localparam logic [15:0] BestHalfShape = 16'(make_format_shape(2, 8, 16, 8, 2, 1'b1));

// TRIG_PAYLOAD in one transfer, as a setting
task automatic bc_write_payload(input bit best);
  logic [7:0] data[$];
  data = {8'(best)};
  env.write_setting(RegTrigPayload, data);
  if (env.chain.cfg.trig_payload != best)
    env.error($sformatf("TRIG_PAYLOAD %0d did not reach the chain model", best));
endtask

// Bring-up in a shape and payload: both stores deposited during reset, then settings,
// SHAPE, ANOMALY_MODE and TRIG_PAYLOAD, and the run state before the first frame. A
// half-link shape is written before the lock, so that no frame of the old width is sent.
task automatic bc_bring_up(input logic [15:0] shape, input bit best, input logic [3:0] mode,
                           input longint lock_delay = 100);
  bz_shape_t fields;
  fields = bz_shape_t'(shape[ShapeWidth-1:0]);
  env.params.draw_decoder(seed * 7 + 6);
  env.params.zero_unread(fields);
  prepare_both();
  env.write_settings(64);
  env.write_shape(shape);
  env.write_anomaly_mode(mode);
  bc_write_payload(best);
  if (env.chain.cfg.shape != fields) $fatal(1, "bc_bring_up: SHAPE did not reach the model");
  env.enter_run();
  env.start_frames(env.now() + lock_delay);
  env.wait_until(env.now() + lock_delay + 4);
endtask

// capture of one channel by the specification, DEAD_MASK at 0
function automatic longint bc_energy(input int c, input int x);
  longint d;
  longint e;
  d = longint'(x) - env.params.ped(c);
  if (d < 0) d = 0;
  e = (d * env.params.gain(c)) >>> 4;
  if (e > 65535) e = 65535;
  if (e < env.params.zs(c)) e = 0;
  return e;
endfunction

function automatic int bc_code(input longint energy);
  int lead;
  if (energy < 64) return int'(energy);
  lead = 6;
  for (int b = 6; b < 16; b++) if (energy[b]) lead = b;
  return ((lead - 5) << 6) | int'((energy >> (lead - 6)) & 63);
endfunction

// lowest sample of channel c whose code lies in [low, high], -1 when none does
function automatic int bc_sample_for(input int c, input int low, input int high);
  for (int x = 0; x < 4096; x++) begin
    int code;
    code = bc_code(bc_energy(c, x));
    if (code >= low && code <= high) return x;
    if (code > high) return -1;
  end
  return -1;
endfunction

function automatic int bc_exponent_low(input int exponent);
  return (exponent == 0) ? 1 : exponent << 6;
endfunction

function automatic int bc_exponent_high(input int exponent);
  return (exponent << 6) | 63;
endfunction

// The list of a frame by the specification: the n channels of highest code, the lower
// channel first on equal codes, entry k at bits 16k+15:16k, entries of code 0 left at 0.
function automatic logic [95:0] bc_list(input logic [767:0] samples, input int count);
  int code[NumChannels];
  bit taken[NumChannels];
  logic [95:0] field;
  foreach (code[c]) begin
    code[c] = bc_code(bc_energy(c, int'(samples[12*c+:12])));
    taken[c] = 1'b0;
  end
  field = '0;
  for (int k = 0; k < count; k++) begin
    int best;
    best = -1;
    for (int c = 0; c < NumChannels; c++) begin
      if (!taken[c] && (best < 0 || code[c] > code[best])) best = c;
    end
    taken[best] = 1'b1;
    if (code[best] != 0) field[16*k+:16] = {6'(best), 10'(code[best])};
  end
  return field;
endfunction

// Crafted frames that reach the corners of the list: 0 to 6 channels with energy, the
// exponents 0 to 5 and 5 to 10 on six channels, and two channels of one code at the top
// of the list, in one front-end word or in two. The other channels are at sample 0.
localparam int BestCraftKinds = 11;
localparam int BestCraftTieWithin = 9;
localparam int BestCraftTieAcross = 10;

function automatic void bc_set(ref logic [767:0] samples, input int c, input int exponent);
  int x;
  x = bc_sample_for(c, bc_exponent_low(exponent), bc_exponent_high(exponent));
  if (x < 0) $fatal(1, "no sample gives channel %0d an energy of exponent %0d", c, exponent);
  samples[12*c+:12] = 12'(x);
endfunction

function automatic logic [767:0] bc_craft(bz_rng rng, input int kind);
  logic [767:0] samples;
  int channels[$];
  samples = '0;
  while (channels.size() < 6) begin
    int c;
    bit seen;
    c = int'(rng.below(NumChannels));
    seen = 1'b0;
    foreach (channels[i]) seen |= channels[i] == c;
    if (!seen) channels.push_back(c);
  end
  if (kind <= 6) begin
    for (int i = 0; i < kind; i++) bc_set(samples, channels[i], 1 + int'(rng.below(10)));
  end else if (kind == 7 || kind == 8) begin
    for (int i = 0; i < 6; i++) bc_set(samples, channels[i], (kind == 7) ? i : 5 + i);
  end else begin
    int first;
    int second;
    int code;
    int x;
    first = int'(rng.below(NumChannels));
    if (kind == BestCraftTieWithin)
      second = 16 * (first / 16) + (first % 16 + 1 + int'(rng.below(15))) % 16;
    else second = 16 * ((first / 16 + 1 + int'(rng.below(3))) % 4) + int'(rng.below(16));

    // exponent 8 steps by 128 per code, more than a sample step of any gain, so every
    // channel reaches every code of it
    code = bc_exponent_low(8) + int'(rng.below(64));
    x = bc_sample_for(first, code, code);
    if (x < 0) $fatal(1, "no sample gives channel %0d the code %0d", first, code);
    samples[12*first+:12] = 12'(x);
    x = bc_sample_for(second, code, code);
    if (x < 0) $fatal(1, "no sample gives channel %0d the code %0d of channel %0d", second, code, first);
    samples[12*second+:12] = 12'(x);
    for (int i = 0; i < 4; i++) begin
      if (channels[i] != first && channels[i] != second)
        bc_set(samples, channels[i], 1 + int'(rng.below(7)));
    end
  end
  return samples;
endfunction

// Crafted frames on every step-th slot from a few slots ahead, until stopped. Their lists
// by the specification are kept for bc_check_crafted.
bit bc_craft_on;
bit bc_craft_running;
logic [767:0] bc_crafted[longint];
int bc_craft_count[BestCraftKinds];

task automatic bc_start_crafting(bz_rng rng, input int step);
  bc_craft_on = 1'b1;
  bc_craft_running = 1'b1;
  fork
    begin
      int slot;
      int kind;
      slot = env.slot_number + 6;
      kind = 0;
      while (bc_craft_on) begin
        if (slot % step == 0) begin
          bz_slot crafted;
          crafted = new();
          crafted.samples = bc_craft(rng, kind);
          crafted.fault = FaultNone;
          crafted.fault_word = 0;
          crafted.frame = 1'b1;
          env.forced[env.fe_slot_of(slot)] = crafted;
          bc_crafted[slot] = crafted.samples;
          bc_craft_count[kind]++;
          kind = (kind + 1) % BestCraftKinds;
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 4, 0));
      end
      bc_craft_running = 1'b0;
    end
  join_none
endtask

task automatic bc_stop_crafting();
  bc_craft_on = 1'b0;
  wait (!bc_craft_running);
endtask

// latent field of a port frame of either link, at bit 0
function automatic logic [95:0] bc_field(input logic [127:0] words, input bit half);
  logic [63:0] low;
  if (!half) return words[115:20];
  low = lk_low_halves(words);
  return 96'(low[51:20]);
endfunction

// the crafted slots of first to last against the list of the specification; returns the
// slots judged
function automatic int bc_check_crafted(input string name, input longint first,
                                        input longint last, input bit half);
  int judged;
  judged = 0;
  foreach (bc_crafted[slot]) begin
    logic [95:0] expected;
    logic [95:0] seen;
    if (slot < first || slot > last) continue;
    if (!lk_words.exists(slot)) begin
      env.error($sformatf("%s: no frame of crafted slot %0d", name, slot));
      continue;
    end
    expected = bc_list(bc_crafted[slot], half ? BestEntriesHalf : BestEntries);
    seen = bc_field(lk_words[slot], half);
    if (seen !== expected)
      env.error($sformatf("%s: crafted slot %0d sends the list %h, the specification gives %h",
                          name, slot, seen, expected));
    judged++;
  end
  return judged;
endfunction

// zero suppression low enough for energies of exponent 0 on every channel
function automatic void bc_low_thresholds(bz_rng rng);
  for (int c = 0; c < NumChannels; c++)
    env.params.words[ParamZsThresholdBase+c] = 16'(rng.below(8));
endfunction

// records as the link hands them over
bit bc_record_watch;
logic [31:0] bc_record_words[$];

always @(posedge clk) begin
  if (bc_record_watch && vif.ro_valid === 1'b1 && vif.ro_ready === 1'b1)
    bc_record_words.push_back(vif.ro_data);
end
