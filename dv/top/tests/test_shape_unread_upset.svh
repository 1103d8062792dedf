// Working words that the shape leaves unread. Points 0 to 13 are upset in the first shape
// (stride 1, two filters, eight latents, four decoder filters, decoder enabled) and the rest
// in the second (stride 2, three filters, 12 latents, decoder disabled).
localparam int UrFirstShapePoints = 14;
localparam int UrPoints = 21;

function automatic void ur_dense(input int k, input int n, output string bank, output int word,
                                 output string what);
  bank = $sformatf("u_encoder.u_dense.g_latent[%0d].u_latent.u_weight_bank", k);
  word = n;
  what = $sformatf("DW[%0d][%0d]", k, n);
endfunction

function automatic void ur_point(input int point, output string bank, output int word,
                                 output string what);
  case (point)
    // step 0 at stride 1, a latent past LATENTS, an idle lane
    0: ur_dense(2, 17, bank, word, what);
    1: ur_dense(5, 50, bank, word, what);
    2: ur_dense(11, 70, bank, word, what);
    3: ur_dense(3, 105, bank, word, what);
    4: begin
      bank = "u_encoder.u_dense.g_latent[12].u_latent.u_bias_bank";
      word = 0;
      what = "DB[12]";
    end
    5: begin
      bank = "u_encoder.u_scorer.u_mean_bank";
      word = 9;
      what = "MEAN[9]";
    end
    6: begin
      bank = "u_encoder.u_scorer.u_inv_var_bank";
      word = 15;
      what = "IV[15]";
    end
    7: begin
      bank = "u_encoder.u_conv.g_filter[4].u_filter.u_weight_bank";
      word = 7;
      what = "CW[4][2][1]";
    end
    8: begin
      bank = "u_encoder.u_conv.g_filter[2].u_filter.u_bias_bank";
      word = 0;
      what = "CB[2]";
    end

    // decoder groups and filters past DEC_FILTERS, and a group in use at a latent past LATENTS
    9: begin
      bank = "u_decoder.u_dense.g_group[6].u_group.u_weight_bank";
      word = 16 * 4 + 3;
      what = "EW[100][3]";
    end
    10: begin
      bank = "u_decoder.u_dense.g_group[2].u_group.u_weight_bank";
      word = 16 * 8 + 13;
      what = "EW[40][13]";
    end
    11: begin
      bank = "u_decoder.u_dense.g_group[4].u_group.u_bias_bank";
      word = 13;
      what = "EB[77]";
    end
    12: begin
      bank = "u_decoder.u_tconv.g_filter[5].u_filter.u_weight_bank";
      word = 4;
      what = "TW[5][1][1]";
    end
    13: begin
      bank = "u_decoder.u_tconv.g_filter[7].u_filter.u_weight_bank";
      word = 2;
      what = "TW[7][0][2]";
    end

    // second shape: lanes of filters past CONV_FILTERS at stride 2, and latents past LATENTS
    14: ur_dense(4, 89, bank, word, what);
    15: ur_dense(10, 115, bank, word, what);
    16: begin
      bank = "u_encoder.u_conv.g_filter[6].u_filter.u_weight_bank";
      word = 0;
      what = "CW[6][0][0]";
    end
    17: begin
      bank = "u_encoder.u_conv.g_filter[3].u_filter.u_bias_bank";
      word = 0;
      what = "CB[3]";
    end
    18: begin
      bank = "u_encoder.u_scorer.u_mean_bank";
      word = 13;
      what = "MEAN[13]";
    end
    19: begin
      bank = "u_encoder.u_scorer.u_inv_var_bank";
      word = 12;
      what = "IV[12]";
    end
    default: begin
      bank = "u_encoder.u_dense.g_latent[14].u_latent.u_bias_bank";
      word = 0;
      what = "DB[14]";
    end
  endcase
endfunction

int ur_largest_repair;
int ur_upsets;
int ur_flagged;

// One bit of an unread working word. Nothing may flag, count or differ from the model, and
// the sweep alone must restore the word within one round.
task automatic ur_upset(input int point, bz_rng rng);
  string bank;
  string what;
  string name;
  int word;
  int address;
  int word_flop;
  int parity_flop;
  int bit_index;
  bit parity_field;
  logic [63:0] value_before;
  logic [63:0] parity_before;
  logic [63:0] expected;
  longint fault_cycle;
  longint repair_cycle;
  longint enc_hits;
  longint dec_hits;
  int flagged;
  int wrong;
  ur_point(point, bank, word, what);
  address = campaign_bank_base(bank) + word;
  name = $sformatf("%s at %0d (%s word %0d)", what, address, bank, word);
  word_flop = du_flop($sformatf("%s.g_word[%0d].word_q", bank, word));
  parity_flop = du_flop($sformatf("%s.g_word[%0d].parity_q", bank, word));
  if (campaign_bank_base(bank) < 0 || word_flop < 0 || parity_flop < 0) begin
    env.error($sformatf("%s: bank or word not in the target list", name));
    return;
  end
  if (env.chain.word_read(address >= DecParamSpaceBase, address))
    env.error($sformatf("%s: the model reads this word in SHAPE %h", name, env.chain.cfg.shape));

  env.wait_cycles(int'(rng.below(4)));
  du_peek_index[0] = word_flop;
  du_peek_index[1] = parity_flop;
  du_peek_count = 2;
  du_peek_now();
  value_before = du_peek_value[0];
  parity_before = du_peek_value[1];
  expected = 64'(campaign_word(address)) & ((64'd1 << upset_flop_width[word_flop]) - 1);
  if (value_before !== expected)
    env.error($sformatf("%s holds %h before the upset, the loaded word is %h", name,
                        value_before, expected));
  parity_field = rng.chance(20);
  bit_index = parity_field ? 0 : int'(rng.below(32'(upset_flop_width[word_flop])));
  enc_hits = du_enc_hits;
  dec_hits = du_dec_hits;
  flagged = int'(up_flagged);
  wrong = int'(up_wrong);
  fault_cycle = env.now();
  #1ps;
  du_flip(parity_field ? parity_flop : word_flop, bit_index);
  ur_upsets++;

  // repair by the sweep, looked for in every cycle
  repair_cycle = -1;
  while (repair_cycle < 0 && env.now() - fault_cycle <= 2 * ScrubRoundCycles) begin
    du_peek_now();
    if (du_peek_value[0] === value_before && du_peek_value[1] === parity_before)
      repair_cycle = env.now();
  end
  du_peek_count = 0;
  if (repair_cycle < 0) begin
    env.error($sformatf("%s not repaired %0d cycles after the upset", name, 2 * ScrubRoundCycles));
    repair_cycle = env.now();
  end else if (repair_cycle - fault_cycle > ScrubRoundCycles) begin
    env.error($sformatf("%s repaired after %0d cycles", name, repair_cycle - fault_cycle));
  end
  if (repair_cycle - fault_cycle > ur_largest_repair)
    ur_largest_repair = int'(repair_cycle - fault_cycle);

  // frames in flight at the repair are out before the judgement
  env.wait_cycles(2 * TriggerLatency);
  if (du_enc_hits != enc_hits || du_dec_hits != dec_hits)
    env.error($sformatf("%s: %0d encoder and %0d decoder parity-hit cycles after the upset", name,
                        du_enc_hits - enc_hits, du_dec_hits - dec_hits));
  ur_flagged += int'(up_flagged) - flagged;
  if (int'(up_flagged) != flagged || int'(up_wrong) != wrong)
    env.error($sformatf("%s: %0d frames suspect and %0d differ after the upset", name,
                        int'(up_flagged) - flagged, int'(up_wrong) - wrong));
  $display("shape_unread_upset: %s %s bit %0d upset at cycle %0d, repaired after %0d cycles",
           name, parity_field ? string'("parity") : string'("data"), bit_index, fault_cycle,
           repair_cycle - fault_cycle);
endtask

task automatic test_shape_unread_upset();
  bz_rng rng;
  int counts_before[NumCounters];
  int counts_after[NumCounters];
  int indices[$];
  int suspect_before;
  logic [NumSticky-1:0] sticky;
  rng = new(seed + 3300);
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  bring_up_shape(64, shape_value(1, 2, 8, 4), {ModeEither, ModeBoth});
  up_start();
  du_start();
  env.wait_cycles(200);
  env.read_counters(counts_before);
  suspect_before = int'(env.suspect_frames_seen);

  // first shape
  for (int point = 0; point < UrFirstShapePoints; point++) ur_upset(point, rng);

  // second shape, the decoder disabled
  env.leave_run();
  env.write_shape(shape_value(2, 3, 12, 8));
  env.write_anomaly_mode({ModeDistance, ModeDistance});
  env.enter_run();
  env.wait_cycles(200);
  for (int point = UrFirstShapePoints; point < UrPoints; point++) ur_upset(point, rng);

  // counters and flags, then the frames still in flight
  env.wait_cycles(400);
  env.read_counters(counts_after);
  foreach (counts_after[i]) begin
    if ((i == CntParityHits || i == CntDecParityHits) && counts_after[i] != counts_before[i])
      env.error($sformatf("counter %0d went from %0d to %0d", i, counts_before[i],
                          counts_after[i]));
  end
  // The frames in flight around the change of shape are suspect, and the model counts them
  // from the request to the status read, so the count is taken from the frames seen.
  if (counts_after[CntSuspectFrames] - counts_before[CntSuspectFrames] !=
      int'(env.suspect_frames_seen) - suspect_before)
    env.error($sformatf("SUSPECT_FRAMES went from %0d to %0d, %0d suspect frames seen",
                        counts_before[CntSuspectFrames], counts_after[CntSuspectFrames],
                        int'(env.suspect_frames_seen) - suspect_before));
  indices = {CntParityHits, CntDecParityHits, CntFramingErrors};
  env.check_counters(indices);
  env.read_sticky(sticky);
  if (sticky[StickyParity] !== 1'b0 || sticky[StickyDecParity] !== 1'b0)
    env.error($sformatf("sticky flags %b after upsets of unread words", sticky));
  if (up_frames < 4000) env.error($sformatf("only %0d frames checked", up_frames));
  $display(
      "shape_unread_upset: %0d upsets of unread words, largest repair %0d cycles (target %0d), %0d frames checked, %0d suspect after an upset, PARITY_HITS %0d -> %0d, DEC_PARITY_HITS %0d -> %0d",
      ur_upsets, ur_largest_repair, ScrubRoundCycles, up_frames, ur_flagged,
      counts_before[CntParityHits], counts_after[CntParityHits], counts_before[CntDecParityHits],
      counts_after[CntDecParityHits]);
  pass_or_fail(4000, 0);
endtask
