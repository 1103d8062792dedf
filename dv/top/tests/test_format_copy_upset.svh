localparam int FcuPasses = 3;
localparam int FcuCopies = 3;
// LATENT_BITS and LINK_HALF, the format bits this test upsets
localparam int FcuFormatBits = 4;
localparam int FcuSliceBits = 1 + FilterCountWidth + LatentCountWidth + LatentBitsWidth;
localparam int FcuKinds = 3;
localparam int FcuFramer = 0;
localparam int FcuLatent = 1;
localparam int FcuRegister = 2;
localparam string FcuKindName[FcuKinds] = '{"u_framer.u_format", "latent u_shape",
                                            "u_regfile.u_cfg"};

typedef struct {
  int kind;
  int latent;
  int copy;
  int bit_index;
  int phase;
} fcu_flip_t;

int fcu_framer[FcuCopies];
int fcu_latent[NumLatents][FcuCopies];
int fcu_by_kind[FcuKinds];
int fcu_by_phase[FcuKinds][4];

// accepts on random slots while the copies are flipped, so that records are compared too
bz_rng fcu_accept_rng;
bit fcu_traffic;
bit fcu_traffic_running;
int fcu_accepts;

// two formats on the half link and a narrow one on the full link
function automatic logic [15:0] fcu_shape(input int pass);
  case (pass)
    0: return 16'(make_format_shape(2, 8, 16, 8, 2, 1'b1));
    1: return 16'(make_format_shape(2, 8, 16, 8, 3, 1'b0));
    default: return 16'(make_format_shape(2, 8, 8, 8, 4, 1'b1));
  endcase
endfunction

// lowest bit of LATENT_BITS in SHAPE, LINK_HALF above it
function automatic int fcu_format_offset();
  bz_shape_t probe;
  probe = '0;
  probe.latent_bits = 1;
  for (int i = 0; i < ShapeWidth; i++) begin
    if (probe[i]) return i;
  end
  return 0;
endfunction

function automatic bz_cfg_t fcu_cfg_copy(input int copy);
  case (copy)
    0: return `BZ_TMR_CFG.g_copy[0].value_q;
    1: return `BZ_TMR_CFG.g_copy[1].value_q;
    default: return `BZ_TMR_CFG.g_copy[2].value_q;
  endcase
endfunction

// copies by name from the generated target list
function automatic bit fcu_find_copies();
  bit found;
  found = 1'b1;
  for (int copy = 0; copy < FcuCopies; copy++) begin
    string name;
    name = $sformatf("u_framer.u_format.g_copy[%0d].value_q", copy);
    fcu_framer[copy] = du_flop(name);
    if (fcu_framer[copy] < 0 || upset_flop_width[fcu_framer[copy]] != $bits(bz_trig_format_t))
    begin
      env.error($sformatf("%s is not in the design as a %0d-bit register", name,
                          $bits(bz_trig_format_t)));
      found = 1'b0;
    end
    for (int k = 0; k < NumLatents; k++) begin
      name = $sformatf("u_encoder.u_dense.g_latent[%0d].u_latent.u_shape.g_copy[%0d].value_q", k,
                       copy);
      fcu_latent[k][copy] = du_flop(name);
      if (fcu_latent[k][copy] < 0 || upset_flop_width[fcu_latent[k][copy]] != FcuSliceBits) begin
        env.error($sformatf("%s is not in the design as a %0d-bit register", name, FcuSliceBits));
        found = 1'b0;
      end
    end
  end
  return found;
endfunction

// every copy of the format against the SHAPE written
task automatic fcu_expect_copies(input logic [15:0] value, input string when);
  bz_shape_t shape;
  logic [63:0] framer_expected;
  logic [63:0] latent_expected;
  shape = bz_shape_t'(value[ShapeWidth-1:0]);
  framer_expected = 64'({shape.link_half, shape.latent_bits});
  latent_expected = 64'({shape.conv_stride, shape.conv_filters, shape.latents, shape.latent_bits});
  for (int copy = 0; copy < FcuCopies; copy++) begin
    logic [63:0] held;
    bz_cfg_t cfg;
    upset_peek_flop(fcu_framer[copy], held);
    if (held !== framer_expected)
      env.error($sformatf("%s: u_framer.u_format copy %0d holds %h, SHAPE %h gives %h", when,
                          copy, held, value, framer_expected));
    for (int k = 0; k < NumLatents; k++) begin
      upset_peek_flop(fcu_latent[k][copy], held);
      if (held !== latent_expected)
        env.error($sformatf("%s: u_shape copy %0d of latent %0d holds %h, SHAPE %h gives %h",
                            when, copy, k, held, value, latent_expected));
    end
    cfg = fcu_cfg_copy(copy);
    if (cfg.shape !== shape)
      env.error($sformatf("%s: SHAPE field of u_regfile.u_cfg copy %0d is %h, SHAPE is %h", when,
                          copy, cfg.shape, shape));
  end
endtask

task automatic fcu_apply(input fcu_flip_t flip);
  case (flip.kind)
    FcuFramer: du_flip(fcu_framer[flip.copy], flip.bit_index);
    FcuLatent: du_flip(fcu_latent[flip.latent][flip.copy], flip.bit_index);
    default: begin
      bz_cfg_t old_value;
      bz_cfg_t new_value;
      old_value = fcu_cfg_copy(flip.copy);
      `BZ_FLIP_COPY(`BZ_TMR_CFG, flip.copy, cp_cfg_shape_offset() + flip.bit_index)
      new_value = fcu_cfg_copy(flip.copy);
      if ((old_value.shape ^ new_value.shape) !== ShapeWidth'(1) << flip.bit_index ||
          $countones(old_value ^ new_value) != 1)
        env.error($sformatf("flip of SHAPE bit %0d in u_regfile.u_cfg copy %0d changed %h to %h",
                            flip.bit_index, flip.copy, old_value.shape, new_value.shape));
    end
  endcase
endtask

task automatic fcu_start_traffic();
  fcu_traffic = 1'b1;
  fcu_traffic_running = 1'b1;
  fork
    begin
      int slot;
      slot = env.slot_number + 4;
      while (fcu_traffic) begin
        if (fcu_accept_rng.chance(20)) begin
          env.command(slot, FcAccept, int'(fcu_accept_rng.below(4)));
          fcu_accepts++;
        end
        slot++;
        env.wait_until(env.cycle_of(slot - 3, 0));
      end
      fcu_traffic_running = 1'b0;
    end
  join_none
endtask

task automatic fcu_stop_traffic();
  fcu_traffic = 1'b0;
  wait (!fcu_traffic_running);
  env.wait_cycles(200);
  env.drain(5_000);
endtask

// Every bit of the format in every copy of the framer and the register file in each phase
// of the slot, and every LATENT_BITS bit of every copy of every latent slice, in random
// order under traffic. No window is opened, so every frame and record must equal the
// model, none may be suspect, and TMR_CORRECTED rises by one for each flip.
task automatic fcu_pass(bz_rng rng, input int pass, inout int flips_total);
  logic [15:0] shape;
  bz_shape_t fields;
  fcu_flip_t plan[$];
  int flips;
  int tmr_before;
  int tmr_after;
  int shape_read;
  int frames_before;
  int half_before;
  int full_before;
  int suspect_before;
  int accepts_before;
  int indices[$];
  logic [NumSticky-1:0] added;
  shape = fcu_shape(pass);
  fields = bz_shape_t'(shape[ShapeWidth-1:0]);

  // flips of the pass
  for (int copy = 0; copy < FcuCopies; copy++) begin
    for (int phase = 0; phase < 4; phase++) begin
      for (int bit_index = 0; bit_index < FcuFormatBits; bit_index++) begin
        plan.push_back(fcu_flip_t'{FcuFramer, 0, copy, bit_index, phase});
        plan.push_back(fcu_flip_t'{FcuRegister, 0, copy, fcu_format_offset() + bit_index, phase});
      end
    end
    for (int k = 0; k < NumLatents; k++) begin
      for (int bit_index = 0; bit_index < LatentBitsWidth; bit_index++)
        plan.push_back(fcu_flip_t'{FcuLatent, k, copy, bit_index, (k + bit_index + copy) % 4});
    end
  end
  for (int i = plan.size() - 1; i > 0; i--) begin
    fcu_flip_t held;
    int j;
    j = int'(rng.below(32'(i + 1)));
    held = plan[i];
    plan[i] = plan[j];
    plan[j] = held;
  end

  // bring-up in the format, traffic, and the copies checked before any flip
  // bring_up_shape pulls the reset before the receivers know of it, so a running block
  // is reset through the environment first
  if (env.lock_cycle >= 0) env.hard_reset(8);
  bring_up_shape(64, shape, {2'(ModeBoth), 2'(ModeEither)});
  frames_before = int'(env.frames_checked);
  half_before = int'(env.half_frames_checked);
  full_before = int'(env.full_frames_checked);
  suspect_before = int'(env.suspect_frames_seen);
  accepts_before = fcu_accepts;
  fcu_start_traffic();
  env.wait_cycles(200);
  fcu_expect_copies(shape, $sformatf("pass %0d before the flips", pass));
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // flips at least six cycles apart, so that each is its own mismatch cycle
  flips = 0;
  foreach (plan[i]) begin
    env.wait_cycles(6 + int'(rng.below(8)));
    while (env.relative(env.now()) % 4 != plan[i].phase) env.wait_cycles(1);
    #1ps;
    fcu_apply(plan[i]);
    flips++;
    fcu_by_kind[plan[i].kind]++;
    fcu_by_phase[plan[i].kind][plan[i].phase]++;
  end
  env.wait_cycles(400);
  fcu_expect_copies(shape, $sformatf("pass %0d after the flips", pass));

  // SHAPE unchanged, one TMR_CORRECTED per flip
  up_read16(RegShape, shape_read);
  if (shape_read != int'(shape))
    env.error($sformatf("pass %0d: SHAPE reads %h after the flips, %h written", pass, shape_read,
                        shape));
  env.reg_check(RegShape, 2);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("pass %0d: TMR_CORRECTED went from %0d to %0d for %0d flips", pass,
                        tmr_before, tmr_after, flips));
  fcu_stop_traffic();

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
  if (fields.link_half && int'(env.half_frames_checked) - half_before < 500)
    env.error($sformatf("pass %0d: only %0d half-link frames compared", pass,
                        int'(env.half_frames_checked) - half_before));
  if (!fields.link_half && int'(env.full_frames_checked) - full_before < 500)
    env.error($sformatf("pass %0d: only %0d full-link frames compared", pass,
                        int'(env.full_frames_checked) - full_before));
  if (fcu_accepts - accepts_before < 50)
    env.error($sformatf("pass %0d: only %0d accepts", pass, fcu_accepts - accepts_before));
  $display("format_copy_upset: pass %0d, SHAPE %h (%0d latents of %0d bits, %s link), %0d flips, TMR_CORRECTED %0d -> %0d, %0d frames compared, %0d suspect, %0d accepts",
           pass, shape, shape_latents(fields), LatentWidth - int'(fields.latent_bits),
           fields.link_half ? "half" : "full", flips, tmr_before, tmr_after,
           int'(env.frames_checked) - frames_before,
           int'(env.suspect_frames_seen) - suspect_before, fcu_accepts - accepts_before);
  flips_total += flips;
endtask

task automatic test_format_copy_upset();
  bz_rng rng;
  int flips;
  rng = new(seed + 5100);
  fcu_accept_rng = new(seed + 5110);
  planned_cycles = 600_000;
  env.ro_rx.ready_percent = 100;
  if (!fcu_find_copies()) pass_or_fail(0, 0);

  flips = 0;
  foreach (fcu_by_kind[kind]) fcu_by_kind[kind] = 0;
  foreach (fcu_by_phase[kind, phase]) fcu_by_phase[kind][phase] = 0;
  for (int pass = 0; pass < FcuPasses; pass++) fcu_pass(rng, pass, flips);

  foreach (fcu_by_phase[kind, phase]) begin
    if (fcu_by_phase[kind][phase] == 0)
      env.error($sformatf("%s never flipped in phase %0d", FcuKindName[kind], phase));
  end
  $display("format_copy_upset: %0d flips in %0d passes (framer %0d, latent slices %0d, register file %0d), %0d frames (%0d half) and %0d records compared, %0d suspect, %0d accepts",
           flips, FcuPasses, fcu_by_kind[FcuFramer], fcu_by_kind[FcuLatent],
           fcu_by_kind[FcuRegister],
           env.frames_checked, env.half_frames_checked, env.records_checked,
           env.suspect_frames_seen, fcu_accepts);
  pass_or_fail(1500, fcu_accepts / 2);
endtask
