localparam int PayloadCompareRuns = 3;
localparam int PayloadCompareSlots = 700;
// a score shift that spreads the frames over the bins
localparam int PayloadCompareShift = 14;

logic [127:0] pcmp_words[PayloadCompareRuns][longint];
logic [31:0] pcmp_records[PayloadCompareRuns][$];
logic [HistCodeWidth-1:0] pcmp_banks[PayloadCompareRuns][HistBanks][HistWords];
logic [31:0] pcmp_hist[HistWords];
logic [7:0] pcmp_seq[PayloadCompareRuns];

// HIST_SEQ and the latched values, with the whole frozen bank in the same transfer when
// whole is set, every value checked against the model
task automatic pcmp_read_bank(input int run, input bit whole);
  logic [7:0] data[$];
  longint first;
  longint last;
  bz_hist_period period;
  int wrong;
  env.chain.hist.settle();
  env.reg_read(RegHistSeq, whole ? 1 + 4 * HistWords : 1, data);
  env.read_window(0, first, last);
  env.hist_read_tail(data[0], first, last, period);
  pcmp_seq[run] = data[0];
  if (period == null) begin
    env.error($sformatf("histogram read of run %0d not kept", run));
    return;
  end
  if (!whole) return;
  wrong = env.hist_values_wrong;
  for (int w = 0; w < HistWords; w++) begin
    pcmp_hist[w] = {data[4*w+4], data[4*w+3], data[4*w+2], data[4*w+1]};
    env.hist_check_word(period, w, pcmp_hist[w]);
  end
  if (env.hist_values_wrong == wrong) env.coverage.hist_period(period);
endtask

// One run of the same seeded frames and commands after a hard reset, in one payload. The
// front end is drawn afresh just before the lock, so that every run sees the same frames in
// the same slots, and the accepts, the snapshot and the copy of both histogram banks are
// placed by slot number.
task automatic pcmp_pass(input int run, input int payload, input bit whole);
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
  env.hist_write_setup(hist_setup_byte(HistSourceScore, PayloadCompareShift, 1'b1));
  sp_write_payload(payload);
  env.enter_run();
  env.digitizer = new(seed + 6500);
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  lk_restart();
  lk_watch = 1'b1;
  bc_record_words.delete();
  bc_record_watch = 1'b1;

  accepts = 0;
  for (int slot = 8; slot < PayloadCompareSlots - 80; slot++) begin
    if (commands.chance(15)) begin
      env.command(slot, FcAccept, int'(commands.below(4)));
      accepts++;
    end
  end
  snapshot_slot = PayloadCompareSlots - 20;
  env.command(snapshot_slot, FcSnapshot, 0);
  env.wait_until(env.cycle_of(snapshot_slot + 12, 3));
  #1ps;
  for (int b = 0; b < HistBanks; b++) begin
    for (int w = 0; w < HistWords; w++) pcmp_banks[run][b][w] = `BZ_HIST.bank_q[b][w];
  end

  pcmp_read_bank(run, whole);
  env.wait_until(env.cycle_of(PayloadCompareSlots + 20, 0));
  env.drain(20_000);
  env.wait_cycles(100);
  bc_record_watch = 1'b0;
  lk_watch = 1'b0;
  foreach (lk_words[slot]) pcmp_words[run][slot] = lk_words[slot];
  pcmp_records[run] = bc_record_words;
  $display("payload_compare: TRIG_PAYLOAD %0d, %0d frames, %0d accepts, %0d record words, HIST_SEQ %0d",
           payload, lk_words.num(), accepts, bc_record_words.size(), pcmp_seq[run]);
endtask

// Every run against the first, all fields of each frame but the latent field equal
task automatic pcmp_compare_frames(input int run, output int compared, output int fields_apart);
  int wrong;
  compared = 0;
  fields_apart = 0;
  wrong = 0;
  for (longint slot = 0; slot < PayloadCompareSlots; slot++) begin
    logic [127:0] latents;
    logic [127:0] other;
    if (!pcmp_words[0].exists(slot) || !pcmp_words[run].exists(slot)) begin
      env.error($sformatf("slot %0d missing from run 0 or %0d", slot, run));
      continue;
    end
    latents = pcmp_words[0][slot];
    other = pcmp_words[run][slot];
    if (latents[127:126] != TrigHeaderData || other[127:126] != TrigHeaderData) begin
      env.error($sformatf("slot %0d: no data frame in runs 0 and %0d (%h, %h)", slot, run,
                          latents, other));
      continue;
    end
    compared++;
    if (latents[115:20] != other[115:20]) fields_apart++;
    if (latents[125:116] != other[125:116] || latents[19:8] != other[19:8]) begin
      wrong++;
      if (wrong <= 8)
        env.error($sformatf("slot %0d: tag, anomaly bits, energy sum, suspect or throttle differ, run 0 %h, run %0d %h",
                            slot, latents, run, other));
    end
  end
  if (compared < PayloadCompareSlots - 4)
    env.error($sformatf("only %0d slots compared across runs 0 and %0d", compared, run));
  if (fields_apart < compared / 2)
    env.error($sformatf("latent fields of runs 0 and %0d differ in only %0d of %0d slots, the payload did not change",
                        run, fields_apart, compared));
endtask

task automatic test_payload_compare();
  int payloads[PayloadCompareRuns];
  int compared;
  int fields_apart;
  int lists_before;
  int counted;
  int bins_used;
  // the super-cell run reads the whole bank, about 77,000 cycles at 1 Mbit/s
  planned_cycles = 180_000;
  env.ro_rx.ready_percent = 100;

  // The super-cell run reads the frozen bank over I2C against the model. The other runs
  // read HIST_SEQ and the latched values, and every run copies both banks, check bits
  // included, in the same cycle after the snapshot, for a bit-exact comparison.
  payloads = '{PayloadLatents, PayloadBest, PayloadSuper};
  for (int run = 0; run < PayloadCompareRuns; run++) begin
    lists_before = int'(env.trig_rx.best_frames);
    pcmp_pass(run, payloads[run], payloads[run] == PayloadSuper);
    if (payloads[run] == PayloadBest &&
        (int'(env.trig_rx.best_frames) - lists_before < PayloadCompareSlots - 20 ||
         env.trig_rx.list_errors != 0))
      env.error($sformatf("%0d lists decoded in the list run, %0d out of rule",
                          int'(env.trig_rx.best_frames) - lists_before, env.trig_rx.list_errors));
  end

  // every field but the latent field equal slot by slot, and the records, HIST_SEQ and
  // both banks equal across the runs
  for (int run = 1; run < PayloadCompareRuns; run++) begin
    pcmp_compare_frames(run, compared, fields_apart);
    $display("payload_compare: TRIG_PAYLOAD %0d against the latents, %0d slots compared, %0d latent fields apart",
             payloads[run], compared, fields_apart);
    if (pcmp_seq[run] != pcmp_seq[0])
      env.error($sformatf("HIST_SEQ reads %0d with TRIG_PAYLOAD %0d and %0d with the latents",
                          pcmp_seq[run], payloads[run], pcmp_seq[0]));
    for (int b = 0; b < HistBanks; b++) begin
      for (int w = 0; w < HistWords; w++) begin
        if (pcmp_banks[run][b][w] !== pcmp_banks[0][b][w])
          env.error($sformatf("histogram bank %0d word %0d holds %h with TRIG_PAYLOAD %0d and %h with the latents",
                              b, w, pcmp_banks[run][b][w], payloads[run], pcmp_banks[0][b][w]));
      end
    end
    if (pcmp_records[run].size() != pcmp_records[0].size() || pcmp_records[0].size() < 200) begin
      env.error($sformatf("%0d record words with the latents, %0d with TRIG_PAYLOAD %0d",
                          pcmp_records[0].size(), pcmp_records[run].size(), payloads[run]));
    end else begin
      foreach (pcmp_records[0][i]) begin
        if (pcmp_records[0][i] !== pcmp_records[run][i]) begin
          env.error($sformatf("record word %0d is %h with the latents and %h with TRIG_PAYLOAD %0d",
                              i, pcmp_records[0][i], pcmp_records[run][i], payloads[run]));
          break;
        end
      end
    end
  end

  // HIST_SEQ after the swaps of the setting at slot 0 and of the snapshot, and the frozen
  // bank as read, which the swap freezes with the frames of slots 0 to s - 8
  if (pcmp_seq[0] != 8'd2)
    env.error($sformatf("HIST_SEQ reads %0d, 2 expected", pcmp_seq[0]));
  counted = 0;
  bins_used = 0;
  for (int w = 0; w < HistWords; w++) begin
    counted += int'(pcmp_hist[w][HistCountWidth-1:0]);
    if (w != HistExcluded && pcmp_hist[w] != 0) bins_used++;
  end
  if (bins_used < 8)
    env.error($sformatf("only %0d bins count in the frozen bank, the shift does not spread the scores",
                        bins_used));
  if (counted != PayloadCompareSlots - 20 - 7)
    env.error($sformatf("the frozen bank counts %0d frames, slots 0 to %0d carried one", counted,
                        PayloadCompareSlots - 20 - 8));
  $display("payload_compare: HIST_SEQ %0d, %0d bins used and %0d frames counted in the frozen bank, both banks and %0d record words equal in %0d payloads",
           pcmp_seq[0], bins_used, counted, pcmp_records[0].size(), PayloadCompareRuns);
  pass_or_fail(PayloadCompareRuns * PayloadCompareSlots, 40);
endtask
