localparam int BestCompareSlots = 700;
// a score shift that spreads the frames over the bins
localparam int BestCompareShift = 14;

logic [127:0] bcmp_words[2][longint];
logic [31:0] bcmp_records[2][$];
logic [31:0] bcmp_hist[2][HistWords];
logic [7:0] bcmp_seq[2];
bit bcmp_kept[2];

// The frozen bank as a host reads it: HIST_SEQ and the 33 words in one transfer, then the
// latched values and HIST_SEQ again. Every word is checked against the model and kept for
// the other run.
task automatic bcmp_read_bank(input bit best);
  logic [7:0] data[$];
  longint first;
  longint last;
  bz_hist_period period;
  int wrong;
  env.chain.hist.settle();
  env.reg_read(RegHistSeq, 1 + 4 * HistWords, data);
  env.read_window(0, first, last);
  env.hist_read_tail(data[0], first, last, period);
  bcmp_seq[best] = data[0];
  bcmp_kept[best] = period != null;
  if (period == null) begin
    env.error($sformatf("histogram read with TRIG_PAYLOAD %0d not kept", best));
    return;
  end
  wrong = env.hist_values_wrong;
  for (int w = 0; w < HistWords; w++) begin
    bcmp_hist[best][w] = {data[4*w+4], data[4*w+3], data[4*w+2], data[4*w+1]};
    env.hist_check_word(period, w, bcmp_hist[best][w]);
  end
  if (env.hist_values_wrong == wrong) env.coverage.hist_period(period);
endtask

// One run of the same seeded frames and commands after a hard reset, in one payload. The
// front end is drawn afresh just before the lock, so that both runs see the same frames in
// the same slots, and the accepts and the snapshot are placed by slot number.
task automatic bcmp_pass(input bit best);
  bz_rng commands;
  int accepts;
  int snapshot_slot;
  commands = new(seed + 6510);
  lk_watch = 1'b0;
  if (env.lock_cycle >= 0) env.hard_reset(8);
  env.params.draw_decoder(seed * 7 + 6);
  prepare_both();
  env.write_settings(64);
  env.write_anomaly_mode({2'(ModeEither), 2'(ModeBoth)});
  env.hist_write_setup(hist_setup_byte(HistSourceScore, BestCompareShift, 1'b1));
  bc_write_payload(best);
  env.enter_run();
  env.digitizer = new(seed + 6500);
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  lk_restart();
  lk_watch = 1'b1;
  bc_record_words.delete();
  bc_record_watch = 1'b1;

  accepts = 0;
  for (int slot = 8; slot < BestCompareSlots - 80; slot++) begin
    if (commands.chance(15)) begin
      env.command(slot, FcAccept, int'(commands.below(4)));
      accepts++;
    end
  end
  snapshot_slot = BestCompareSlots - 20;
  env.command(snapshot_slot, FcSnapshot, 0);
  env.wait_until(env.cycle_of(snapshot_slot + 12, 3));

  bcmp_read_bank(best);
  env.wait_until(env.cycle_of(BestCompareSlots + 20, 0));
  env.drain(20_000);
  env.wait_cycles(100);
  bc_record_watch = 1'b0;
  lk_watch = 1'b0;
  foreach (lk_words[slot]) bcmp_words[best][slot] = lk_words[slot];
  bcmp_records[best] = bc_record_words;
  $display("best_compare: TRIG_PAYLOAD %0d, %0d frames, %0d accepts, %0d record words, EXCLUDED %0d",
           best, lk_words.num(), accepts, bc_record_words.size(), bcmp_hist[best][HistExcluded]);
endtask

task automatic test_best_compare();
  int compared;
  int fields_apart;
  int suspect;
  int wrong;
  int lists_before;
  int words;
  int counted;
  int bins_used;
  // each run reads the whole bank, about 77,000 cycles at 1 Mbit/s
  planned_cycles = 240_000;
  env.ro_rx.ready_percent = 100;

  bcmp_pass(1'b0);
  lists_before = int'(env.trig_rx.best_frames);
  bcmp_pass(1'b1);
  if (int'(env.trig_rx.best_frames) - lists_before < BestCompareSlots - 20 ||
      env.trig_rx.list_errors != 0)
    env.error($sformatf("%0d lists decoded in the list run, %0d out of rule",
                        int'(env.trig_rx.best_frames) - lists_before, env.trig_rx.list_errors));

  // every field but the latent field equal slot by slot
  compared = 0;
  fields_apart = 0;
  suspect = 0;
  wrong = 0;
  for (longint slot = 0; slot < BestCompareSlots; slot++) begin
    logic [127:0] latents;
    logic [127:0] list;
    if (!bcmp_words[0].exists(slot) || !bcmp_words[1].exists(slot)) begin
      env.error($sformatf("slot %0d missing from a run", slot));
      continue;
    end
    latents = bcmp_words[0][slot];
    list = bcmp_words[1][slot];
    if (latents[127:126] != TrigHeaderData || list[127:126] != TrigHeaderData) begin
      env.error($sformatf("slot %0d: no data frame in both runs (%h, %h)", slot, latents, list));
      continue;
    end
    compared++;
    suspect += int'(latents[9]);
    if (latents[115:20] != list[115:20]) fields_apart++;
    if (latents[125:116] != list[125:116] || latents[19:8] != list[19:8]) begin
      wrong++;
      if (wrong <= 8)
        env.error($sformatf("slot %0d: tag, anomaly bits, energy sum, suspect or throttle differ, latents %h, list %h",
                            slot, latents, list));
    end
  end
  if (compared < BestCompareSlots - 4)
    env.error($sformatf("only %0d slots compared across the runs", compared));
  if (fields_apart < compared / 2)
    env.error($sformatf("latent fields differ in only %0d of %0d slots, the payload did not change",
                        fields_apart, compared));

  // HIST_SEQ after the swaps of the setting at slot 0 and of the snapshot, every word of the
  // frozen bank, and the records equal
  if (bcmp_seq[0] != 8'd2 || bcmp_seq[1] != 8'd2)
    env.error($sformatf("HIST_SEQ reads %0d with the latents and %0d with the list, 2 expected",
                        bcmp_seq[0], bcmp_seq[1]));
  words = 0;
  counted = 0;
  bins_used = 0;
  for (int w = 0; w < HistWords; w++) begin
    if (bcmp_hist[0][w] !== bcmp_hist[1][w]) begin
      env.error($sformatf("histogram word %0d reads %h with the latents and %h with the list", w,
                          bcmp_hist[0][w], bcmp_hist[1][w]));
      continue;
    end
    words++;
    counted += int'(bcmp_hist[0][w][HistCountWidth-1:0]);
    if (w != HistExcluded && bcmp_hist[0][w] != 0) bins_used++;
  end

  if (bins_used < 8)
    env.error($sformatf("only %0d bins count in the frozen bank, the shift does not spread the scores",
                        bins_used));

  // the snapshot's swap freezes the frames of slots 0 to s - 8
  if (counted != BestCompareSlots - 20 - 7)
    env.error($sformatf("the frozen bank counts %0d frames, slots 0 to %0d carried one", counted,
                        BestCompareSlots - 20 - 8));
  if (bcmp_records[0].size() != bcmp_records[1].size() || bcmp_records[0].size() < 200) begin
    env.error($sformatf("%0d record words with the latents, %0d with the list",
                        bcmp_records[0].size(), bcmp_records[1].size()));
  end else begin
    foreach (bcmp_records[0][i]) begin
      if (bcmp_records[0][i] !== bcmp_records[1][i]) begin
        env.error($sformatf("record word %0d is %h with the latents and %h with the list", i,
                            bcmp_records[0][i], bcmp_records[1][i]));
        break;
      end
    end
  end
  $display("best_compare: %0d slots equal but for the latent field (%0d fields apart, %0d suspect), HIST_SEQ %0d, %0d histogram words (%0d bins used, %0d frames counted) and %0d record words equal",
           compared - wrong, fields_apart, suspect, bcmp_seq[0], words, bins_used, counted,
           bcmp_records[0].size());
  pass_or_fail(2 * BestCompareSlots, 40);
endtask
