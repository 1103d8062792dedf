// copy k of frame word w is u_framer.g_frame[w].u_word.g_copy[k].value_q in the target list
localparam int FwWords = 4;
localparam int FwCopies = 3;
localparam int FwWidth = 32;
localparam int FwFlips = FwWords * FwCopies * FwWidth;

function automatic int fw_flop(input string name);
  for (int i = 0; i < UpsetFlops; i++) if (upset_flop_name[i] == name) return i;
  return -1;
endfunction

// cycle of the flip counted from the cycle in which its word is on trig_data_o, which is
// phase 3 + w of the grid
function automatic int fw_link_offset(input int word, input int phase);
  return (phase + 5 - word) % 4;
endfunction

// Every bit of every copy of the four frame-word registers is flipped once, one at a time
// under data traffic, with each word flipped in all four cycles of its frame. The vote must
// hide every flip: frames equal to the model at 32 cycles with a good CRC-8 and without
// suspect, and TMR_CORRECTED one higher per flip. No window is opened.
task automatic test_framer_word_upset();
  bz_rng rng;
  int target[FwWords][FwCopies];
  int found;
  int order[FwFlips];
  int flips;
  int offsets[FwWords][4];
  int fewest;
  int most;
  int first_slot;
  int last_slot;
  int accepts;
  int tmr_before;
  int tmr_after;
  logic [7:0] sticky;
  int indices[$];
  rng = new(seed + 2800);
  planned_cycles = 150_000;
  env.ro_rx.ready_percent = 100;

  // targets by name from the elaborated design
  found = 0;
  for (int word = 0; word < FwWords; word++) begin
    for (int copy = 0; copy < FwCopies; copy++) begin
      target[word][copy] = fw_flop($sformatf("u_framer.g_frame[%0d].u_word.g_copy[%0d].value_q",
                                             word, copy));
      if (target[word][copy] >= 0) found++;
    end
  end
  if (found != FwWords * FwCopies) begin
    env.error($sformatf("%0d of the %0d frame-word copies are in the upset targets", found,
                        FwWords * FwCopies));

    // A word without copies has its single register flipped in their place, so that a run on
    // a framer without triplicated words still shows what such a flip does to the link.
    for (int word = 0; word < FwWords; word++) begin
      for (int copy = 0; copy < FwCopies; copy++) begin
        if (target[word][copy] < 0)
          target[word][copy] = fw_flop($sformatf("u_framer.g_frame[%0d].u_word.data_q", word));
        if (target[word][copy] < 0)
          $fatal(1, "framer_word_upset: no register found for copy %0d of frame word %0d", copy,
                 word);
      end
    end
  end
  for (int word = 0; word < FwWords; word++) begin
    for (int copy = 0; copy < FwCopies; copy++) begin
      if (upset_flop_width[target[word][copy]] != FwWidth)
        $fatal(1, "framer_word_upset: %s is %0d bits, expected %0d",
               upset_flop_name[target[word][copy]], upset_flop_width[target[word][copy]], FwWidth);
    end
  end
  $display("framer_word_upset: targets %s to %s", upset_flop_name[target[0][0]],
           upset_flop_name[target[FwWords-1][FwCopies-1]]);

  // flips in random order, bit b of copy k of word w in phase (b + w + k) mod 4
  for (int i = 0; i < FwFlips; i++) order[i] = i;
  for (int i = FwFlips - 1; i > 0; i--) begin
    int j;
    int held;
    j = int'(rng.below(32'(i + 1)));
    held = order[i];
    order[i] = order[j];
    order[j] = held;
  end

  bring_up(64);
  env.wait_cycles(200);
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_before);

  // accepts over the flips, so that records leave while they are applied
  first_slot = env.slot_number + 4;
  last_slot = first_slot + 1700;
  accepts = 0;
  for (int slot = first_slot + 8; slot < last_slot; slot++) begin
    if (rng.chance(10)) begin
      env.command(slot, FcAccept, int'(rng.below(4)));
      accepts++;
    end
  end

  flips = 0;
  foreach (offsets[word, offset]) offsets[word][offset] = 0;
  for (int i = 0; i < FwFlips; i++) begin
    int word;
    int copy;
    int bit_index;
    int phase;
    int offset;
    word = order[i] / (FwCopies * FwWidth);
    copy = (order[i] / FwWidth) % FwCopies;
    bit_index = order[i] % FwWidth;
    phase = (bit_index + word + copy) % 4;

    // at least six cycles apart, so that every flip is its own mismatch cycle
    env.wait_cycles(6 + int'(rng.below(8)));
    while (env.relative(env.now()) % 4 != phase) env.wait_cycles(1);
    // through the campaign's flip process
    #1ps;
    flip_in_flop = 1'b1;
    flip_index = target[word][copy];
    flip_address = 0;
    flip_bit = bit_index;
    flip_request = 1'b1;
    wait (!flip_request);
    if ((flip_window[0] ^ flip_window[1]) !== 64'd1 << bit_index)
      env.error($sformatf("flip of %s bit %0d changed %h to %h", upset_flop_name[flip_index],
                          bit_index, flip_window[0], flip_window[1]));
    flips++;
    offset = fw_link_offset(word, phase);
    offsets[word][offset]++;
    env.coverage.framer_flip(offset);
    $display("framer_word_upset: flip %0d at cycle %0d (phase %0d, link offset %0d, word %0d next sent for slot %0d): %s bit %0d",
             flips, env.now(), phase, offset, word,
             (env.relative(env.now()) + 4 - offset - TriggerLatency - 3 - word) / 4,
             upset_flop_name[flip_index], bit_index);
  end

  if (env.slot_number > last_slot)
    env.error($sformatf("flips ended in slot %0d, accepts in slot %0d", env.slot_number, last_slot));
  env.wait_until(env.cycle_of(last_slot + 12, 3));
  env.drain(20_000);

  // counters, then what was checked
  up_read16(up_counter_pointer(CntTmrCorrected), tmr_after);
  up_read8(RegSticky0, sticky);
  indices = {CntAccepts, CntSuspectFrames, CntFramingErrors, CntParityHits, CntDroppedAccepts};
  env.check_counters(indices);
  if (tmr_after - tmr_before != flips)
    env.error($sformatf("TMR_CORRECTED rose from %0d to %0d for %0d flips", tmr_before, tmr_after,
                        flips));
  if (sticky[StickyTmr] !== 1'b1) env.error($sformatf("TMR flag clear, STICKY0 %h", sticky));
  if (flips != FwFlips) env.error($sformatf("%0d flips applied, %0d planned", flips, FwFlips));
  fewest = FwFlips;
  most = 0;
  foreach (offsets[word, offset]) begin
    if (offsets[word][offset] == 0)
      env.error($sformatf("word %0d never flipped at link offset %0d", word, offset));
    if (offsets[word][offset] < fewest) fewest = offsets[word][offset];
    if (offsets[word][offset] > most) most = offsets[word][offset];
  end
  if (env.trig_rx.crc_failures != 0)
    env.error($sformatf("%0d trigger frames fail crc-8", env.trig_rx.crc_failures));
  if (env.suspect_frames_seen != 0)
    env.error($sformatf("%0d trigger frames suspect", env.suspect_frames_seen));
  $display("framer_word_upset: %0d flips in %0d registers of %0d bits, %0d to %0d per word and link offset",
           flips, FwWords * FwCopies, FwWidth, fewest, most);
  $display("framer_word_upset: TMR_CORRECTED %0d -> %0d, %0d trigger frames received, %0d failing crc-8",
           tmr_before, tmr_after, env.trig_rx.frames, env.trig_rx.crc_failures);
  $display("framer_word_upset: %0d frames compared with the model (%0d data, %0d suspect), %0d records compared",
           env.frames_checked, env.data_frames_checked, env.suspect_frames_seen,
           env.records_checked);
  pass_or_fail(1500, accepts);
endtask
