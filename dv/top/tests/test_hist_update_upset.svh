localparam int HupShift = 14;

typedef enum int {
  HupCodeWrite,
  HupCodeRead,
  HupControlWrite,
  HupControlRead,
  HupRequestRead
} hup_kind_e;

// One upset in the update of the frame of a slot a few slots ahead. Cycle 31 of the frame
// is 4 * slot + 34, cycle 32 the one after. The codeword register is loaded at the end of
// cycle 31, so a flip in cycle 32 sits between the read and the write and the update must
// correct it, while a flip in cycle 31 meets the register before it takes the word.
task automatic hup_upset(bz_rng rng, input hup_kind_e kind, input int code_index,
                         input int control_index[3], input int request_index[3],
                         inout int corrected, inout int tmr_flips);
  longint slot;
  longint cycle;
  int copy;
  int bit_index;
  string text;
  slot = env.relative(env.now()) / 4 + 2;
  cycle = 4 * slot + 34 + ((kind == HupCodeWrite || kind == HupControlWrite) ? 1 : 0);
  copy = int'(rng.below(3));
  case (kind)
    HupCodeWrite, HupCodeRead: bit_index = int'(rng.below(HistCodeWidth));
    HupControlWrite, HupControlRead:
    bit_index = int'(rng.below(upset_flop_width[control_index[copy]]));
    default: bit_index = int'(rng.below(upset_flop_width[request_index[copy]]));
  endcase
  if (kind == HupCodeWrite) begin
    env.chain.hist.flip_update(slot, bit_index);
    corrected++;
  end
  hu_at(cycle, "update upset");
  case (kind)
    HupCodeWrite, HupCodeRead: begin
      du_flip(code_index, bit_index);
      text = $sformatf("update_code_q bit %0d", bit_index);
    end
    HupControlWrite, HupControlRead: begin
      du_flip(control_index[copy], bit_index);
      text = $sformatf("u_update copy %0d bit %0d", copy, bit_index);
      tmr_flips++;
    end
    default: begin
      du_flip(request_index[copy], bit_index);
      text = $sformatf("u_request copy %0d bit %0d", copy, bit_index);
      tmr_flips++;
    end
  endcase
  if (!env.quiet)
    $display("hist_update_upset: %s in cycle %0d of slot %0d's frame", text,
             cycle - 4 * slot - 3, slot);
  env.wait_cycles(4 * int'(rng.range(3, 6)));
endtask

// Upsets of the update's registers between its read and its write, under traffic at a
// shift that spreads the frames over the bins. No value read may change; a flip in the
// codeword register is a single error and counts in HIST_CORRECTED.
task automatic test_hist_update_upset();
  bz_rng rng;
  int planned;
  int code_index;
  int control_index[3];
  int request_index[3];
  int corrected;
  int tmr_flips;
  int upsets;
  int counts[5];
  int slot;
  bit missing;
  rng = new(seed + 4700);
  planned_cycles = 1_000_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;

  missing = 1'b0;
  code_index = hu_flop("u_hist.update_code_q", HistCodeWidth);
  missing |= code_index < 0;
  for (int copy = 0; copy < 3; copy++) begin
    control_index[copy] = hu_flop($sformatf("u_hist.u_update.g_copy[%0d].value_q", copy));
    request_index[copy] = hu_flop($sformatf("u_hist.u_request.g_copy[%0d].value_q", copy));
    missing |= control_index[copy] < 0 || request_index[copy] < 0;
  end
  if (missing) pass_or_fail(0, 0);

  prepare();
  env.write_settings(64);
  env.hist_write_setup(hist_setup_byte(HistSourceScore, HupShift, 1'b1));
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(100, 3));

  // every kind on several frames, in turn
  corrected = 0;
  tmr_flips = 0;
  upsets = 0;
  foreach (counts[i]) counts[i] = 0;
  for (int round = 0; round < 6; round++) begin
    for (int kind = 0; kind < 5; kind++) begin
      hup_upset(rng, hup_kind_e'(kind), code_index, control_index, request_index, corrected,
                tmr_flips);
      counts[kind]++;
      upsets++;
    end
  end
  for (int i = 0; i < 6; i++) begin
    hup_upset(rng, HupCodeWrite, code_index, control_index, request_index, corrected, tmr_flips);
    counts[HupCodeWrite]++;
    upsets++;
  end
  $display("hist_update_upset: %0d upsets, %0d in the codeword between read and write, %0d in it in cycle 31, %0d and %0d in u_update copies in cycles 32 and 31, %0d in u_request copies in cycle 31",
           upsets, counts[HupCodeWrite], counts[HupCodeRead], counts[HupControlWrite],
           counts[HupControlRead], counts[HupRequestRead]);

  env.wait_cycles(4 * 20);
  hu_snapshot(1, slot);
  hist_check_swap("snapshot swap after update upsets");
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;
  hu_expect_model(CntHistCorrected, corrected, "codeword upsets between read and write");
  hu_expect_model(CntHistUncorrectable, 0, "update upsets");
  hu_finish(planned, 500, tmr_flips);
endtask
