// lowest bit of the SHAPE field in the register file's configuration copies
function automatic int cp_cfg_shape_offset();
  bz_cfg_t probe;
  probe = '0;
  probe.shape = bz_shape_t'(1);
  for (int i = 0; i < $bits(bz_cfg_t); i++) begin
    if (probe[i]) return i;
  end
  return 0;
endfunction

`define CP_CONV(u) dut.u_encoder.u_conv.g_filter[u].u_filter.u_shape
`define CP_LATENT(k) dut.u_encoder.u_dense.g_latent[k].u_latent.u_shape
`define CP_SCORER dut.u_encoder.u_scorer.u_shape
`define CP_GROUP(f) dut.u_decoder.u_dense.g_group[f].u_group.u_shape
`define CP_TCONV(f) dut.u_decoder.u_tconv.g_filter[f].u_filter.u_shape

// copies in target order: filter units, latents, scorer, decoder groups, decoder filters and
// the register file's SHAPE field, which is flipped at its own bits of the configuration
localparam int CpTargets = NumFilters + NumLatents + 1 + 2 * NumFilters + 1;

task automatic cp_flip(input int target, input int copy, input int bit_index);
  case (target)
    0: `BZ_FLIP_COPY(`CP_CONV(0), copy, bit_index)
    1: `BZ_FLIP_COPY(`CP_CONV(1), copy, bit_index)
    2: `BZ_FLIP_COPY(`CP_CONV(2), copy, bit_index)
    3: `BZ_FLIP_COPY(`CP_CONV(3), copy, bit_index)
    4: `BZ_FLIP_COPY(`CP_CONV(4), copy, bit_index)
    5: `BZ_FLIP_COPY(`CP_CONV(5), copy, bit_index)
    6: `BZ_FLIP_COPY(`CP_CONV(6), copy, bit_index)
    7: `BZ_FLIP_COPY(`CP_CONV(7), copy, bit_index)
    8: `BZ_FLIP_COPY(`CP_LATENT(0), copy, bit_index)
    9: `BZ_FLIP_COPY(`CP_LATENT(1), copy, bit_index)
    10: `BZ_FLIP_COPY(`CP_LATENT(2), copy, bit_index)
    11: `BZ_FLIP_COPY(`CP_LATENT(3), copy, bit_index)
    12: `BZ_FLIP_COPY(`CP_LATENT(4), copy, bit_index)
    13: `BZ_FLIP_COPY(`CP_LATENT(5), copy, bit_index)
    14: `BZ_FLIP_COPY(`CP_LATENT(6), copy, bit_index)
    15: `BZ_FLIP_COPY(`CP_LATENT(7), copy, bit_index)
    16: `BZ_FLIP_COPY(`CP_LATENT(8), copy, bit_index)
    17: `BZ_FLIP_COPY(`CP_LATENT(9), copy, bit_index)
    18: `BZ_FLIP_COPY(`CP_LATENT(10), copy, bit_index)
    19: `BZ_FLIP_COPY(`CP_LATENT(11), copy, bit_index)
    20: `BZ_FLIP_COPY(`CP_LATENT(12), copy, bit_index)
    21: `BZ_FLIP_COPY(`CP_LATENT(13), copy, bit_index)
    22: `BZ_FLIP_COPY(`CP_LATENT(14), copy, bit_index)
    23: `BZ_FLIP_COPY(`CP_LATENT(15), copy, bit_index)
    24: `BZ_FLIP_COPY(`CP_SCORER, copy, bit_index)
    25: `BZ_FLIP_COPY(`CP_GROUP(0), copy, bit_index)
    26: `BZ_FLIP_COPY(`CP_GROUP(1), copy, bit_index)
    27: `BZ_FLIP_COPY(`CP_GROUP(2), copy, bit_index)
    28: `BZ_FLIP_COPY(`CP_GROUP(3), copy, bit_index)
    29: `BZ_FLIP_COPY(`CP_GROUP(4), copy, bit_index)
    30: `BZ_FLIP_COPY(`CP_GROUP(5), copy, bit_index)
    31: `BZ_FLIP_COPY(`CP_GROUP(6), copy, bit_index)
    32: `BZ_FLIP_COPY(`CP_GROUP(7), copy, bit_index)
    33: `BZ_FLIP_COPY(`CP_TCONV(0), copy, bit_index)
    34: `BZ_FLIP_COPY(`CP_TCONV(1), copy, bit_index)
    35: `BZ_FLIP_COPY(`CP_TCONV(2), copy, bit_index)
    36: `BZ_FLIP_COPY(`CP_TCONV(3), copy, bit_index)
    37: `BZ_FLIP_COPY(`CP_TCONV(4), copy, bit_index)
    38: `BZ_FLIP_COPY(`CP_TCONV(5), copy, bit_index)
    39: `BZ_FLIP_COPY(`CP_TCONV(6), copy, bit_index)
    40: `BZ_FLIP_COPY(`CP_TCONV(7), copy, bit_index)
    default: `BZ_FLIP_COPY(`BZ_TMR_CFG, copy, cp_cfg_shape_offset() + (bit_index) % ShapeWidth)
  endcase
endtask

task automatic test_shape_copy_upset();
  bz_rng rng;
  int flips;
  int tmr_before;
  int tmr_after;
  int indices[$];
  bz_cfg_t copy_value;
  rng = new(seed + 3500);
  planned_cycles = 300_000;
  env.ro_rx.ready_percent = 100;
  bring_up_shape(64, shape_value(1, 2, 8, 4), {ModeBoth, ModeEither});
  up_start();
  env.wait_cycles(200);
  copy_value = `BZ_TMR_CFG.g_copy[0].value_q;
  if (copy_value.shape !== env.chain.cfg.shape)
    env.error($sformatf("SHAPE field of u_regfile.u_cfg copy 0 is %h, SHAPE is %h",
                        copy_value.shape, env.chain.cfg.shape));
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // Every copy of every target in turn, in every phase of the slot, far enough apart that
  // each flip is its own mismatch cycle. No window is opened, so every frame must still
  // match the model exactly and without suspect.
  flips = 0;
  for (int i = 0; i < 3 * CpTargets; i++) begin
    env.wait_cycles(37 + int'(rng.below(4)));
    #1ps;
    cp_flip(i % CpTargets, (i / CpTargets) % 3, int'(rng.below(16)));
    flips++;
  end
  env.wait_cycles(400);

  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("TMR_CORRECTED rose by %0d for %0d flips", tmr_after - tmr_before, flips));
  indices = {CntSuspectFrames, CntFramingErrors, CntParityHits, CntDecParityHits};
  env.check_counters(indices);

  // frames keep arriving during the counter reads, so the frame checks come last
  if (up_frames < 1500) env.error($sformatf("only %0d frames checked", up_frames));
  if (up_wrong != 0 || up_flagged != 0)
    env.error($sformatf(
              "%0d frames differ and %0d are suspect after voted flips", up_wrong, up_flagged));
  $display(
      "shape_copy_upset: %0d flips over %0d copies of the shape, TMR_CORRECTED %0d -> %0d, %0d frames checked, %0d suspect, %0d differ",
      flips, CpTargets, tmr_before, tmr_after, up_frames, up_flagged, up_wrong);
  pass_or_fail(1500, 0);
endtask
