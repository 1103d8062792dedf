localparam int HcuShift = 14;
localparam int HcuPasses = 2;

string hcu_names[$] = '{
    "u_setup",
    "u_active",
    "u_seq",
    "u_swap_request",
    "u_last",
    "u_marks",
    "u_request",
    "u_update",
    "u_events"
};

// registers flipped in the cycle of a swap, by their place in the list above
int hcu_swap_registers[$] = '{1, 2, 4, 0, 5};

int hcu_index[9][3];

function automatic bit hcu_find_registers();
  bit found;
  found = 1'b1;
  foreach (hcu_names[i]) begin
    for (int copy = 0; copy < 3; copy++) begin
      hcu_index[i][copy] = hu_flop($sformatf("u_hist.%s.g_copy[%0d].value_q", hcu_names[i],
                                             copy));
      found &= hcu_index[i][copy] >= 0;
    end
  end
  return found;
endfunction

// One copy of every triplicated register of the histogram flipped under traffic, each flip
// its own mismatch cycle, then copies flipped in the cycle of a snapshot swap. A bin is
// marked first, so that a mark copy can be cleared as well as set.
task automatic test_hist_copy_upset();
  bz_rng rng;
  int planned;
  int ranked[$];
  int bits[$];
  int bank;
  int marked;
  int flips;
  int slot;
  rng = new(seed + 4900);
  planned_cycles = 1_500_000;
  env.ro_rx.ready_percent = 100;
  env.digitizer.full_scale_percent = 10;
  env.quiet = 1'b1;
  planned = 0;
  if (!hcu_find_registers()) pass_or_fail(0, 0);

  prepare();
  env.write_settings(64);
  env.hist_write_setup(hist_setup_byte(HistSourceScore, HcuShift, 1'b1));
  env.enter_run();
  env.start_frames(env.now() + 100);
  env.wait_until(env.now() + 104);
  env.wait_until(env.cycle_of(100, 3));

  // a busy bin marked by a double error
  hu_busiest(ranked);
  if (ranked.size() == 0) begin
    env.error("no bin holds frames");
    pass_or_fail(0, 0);
  end
  bank = hu_active_bank();
  marked = ranked[0];
  bits = {
    int'(rng.below(HistCountWidth)),
    HistCountWidth + int'(rng.below(HistCodeWidth - HistCountWidth))
  };
  hu_at(hu_next(0), "double error");
  hu_flip_word(bank, marked, bits);
  env.wait_cycles(4 * 30);

  // each copy of each register at a phase that turns with every flip
  flips = 0;
  for (int pass = 0; pass < HcuPasses; pass++) begin
    foreach (hcu_names[i]) begin
      for (int copy = 0; copy < 3; copy++) begin
        int index;
        int bit_index;
        index = hcu_index[i][copy];
        if (hcu_names[i] == "u_marks" && pass == 0) bit_index = HistWords * bank + marked;
        else bit_index = int'(rng.below(upset_flop_width[index]));
        env.wait_cycles(37 + int'(rng.below(8)));
        while (env.relative(env.now()) % 4 != flips % 4) env.wait_cycles(1);
        #1ps;
        du_flip(index, bit_index);
        flips++;
      end
    end
  end

  // copies in the cycle of a snapshot swap, phase 1 of the swap's slot; the bank with the
  // mark is read after the first
  foreach (hcu_swap_registers[i]) begin
    int copy;
    int index;
    logic [31:0] value;
    copy = int'(rng.below(3));
    index = hcu_index[hcu_swap_registers[i]][copy];
    slot = env.slot_number + 4;
    env.command(slot, FcSnapshot, int'(rng.below(4)));
    hu_at(4 * longint'(slot) + 1, "flip in a swap cycle");
    du_flip(index, int'(rng.below(upset_flop_width[index])));
    flips++;
    env.wait_until(env.cycle_of(slot + 12, 3));
    hist_check_swap($sformatf("snapshot swap with a flip in %s",
                              hcu_names[hcu_swap_registers[i]]));
    planned += HistLatchedValues;
    if (i == 0) begin
      env.hist_read_word(marked, value);
      if (!value[HistUncorrectableBit])
        env.error($sformatf("marked bin %0d reads %h", marked, value));
      env.hist_read_word(HistExcluded, value);
      planned += 2;
    end
  end

  env.wait_cycles(4 * 40);
  hu_snapshot(2, slot);
  hist_check_swap("last snapshot swap");
  env.hist_read_kept(2);
  planned += HistLatchedValues + HistBankValues;
  $display("hist_copy_upset: %0d copy flips, bin %0d of bank %0d marked before them", flips,
           marked, bank);
  hu_expect_model(CntHistUncorrectable, 1, "marked bin");
  hu_finish(planned, 800, flips);
endtask
