task automatic test_golden_double();
  int double_index;
  int double_address;
  int single_address;
  logic [15:0] working_before;
  logic working_parity_before;
  logic [15:0] reloaded;
  logic [15:0] words[$];
  logic [7:0] status;
  int uncorrectable;
  int uncorrectable_later;
  int corrected_before;
  int corrected;
  int bad_address;
  logic [7:0] sticky;
  logic [7:0] data[$];
  longint load_cycle;
  int load_window;
  int indices[$];
  planned_cycles = 400_000;
  env.ro_rx.ready_percent = 100;
  bring_up(64);
  up_start();
  double_index   = 321;
  double_address = ParamDenseWeightBase + double_index;
  single_address = ParamConvBiasBase + 3;
  env.wait_cycles(200);

  // double error in the golden word, the working word must be left alone
  working_before = 16'(`UP_DENSE_BANK(2).g_word[65].word_q);
  working_parity_before = `UP_DENSE_BANK(2).g_word[65].parity_q;
  #1ps;
  upset_golden(double_address, 3);
  upset_golden(double_address, 17);
  env.wait_cycles(2 * ScrubRoundCycles + 100);
  if (16'(`UP_DENSE_BANK(2).g_word[65].word_q) !== working_before ||
      `UP_DENSE_BANK(2).g_word[65].parity_q !== working_parity_before)
    env.error($sformatf(
              "working word %0d changed from %h to %h after a double golden error",
              double_address,
              working_before,
              16'(`UP_DENSE_BANK(2).g_word[65].word_q)
              ));
  up_read16(up_counter_pointer(CntGoldenUncorrectable), uncorrectable);
  if (uncorrectable < 1) env.error("GOLDEN_UNCORRECTABLE did not count the double error");
  up_read16(RegBadAddr, bad_address);
  if (bad_address !== {1'b1, 3'b000, 12'(double_address)})
    env.error($sformatf("BAD_ADDR is %h, expected valid %0d", bad_address, double_address));
  up_read8(RegSticky0, sticky);
  if (sticky[StickyGoldenUncorrectable] !== 1'b1)
    env.error($sformatf("GOLDEN_UNCORRECTABLE flag clear, STICKY0 %h", sticky));
  data = {8'(double_address), 8'(double_address >> 8)};
  env.reg_write(RegParamAddr, data);
  env.wait_cycles(100);
  up_read8(RegParamStatus, status);
  if (status[1:0] !== 2'b11)
    env.error($sformatf("PARAM_STATUS %h on the uncorrectable word, expected 03", status));

  // load the word again in the configuration state with a value that moves the latents
  env.leave_run();
  reloaded = 16
      '(-int'(env.params.dw(double_index / DenseInputs, double_index % DenseInputs)) +
        ((env.params.dw(double_index / DenseInputs, double_index % DenseInputs) >= 0) ? -60 : 60));
  up_stale_old = env.params.copy();
  load_cycle = env.now();
  up_open_window(load_cycle, 20_000);
  load_window = env.uncertain_last.size() - 1;
  words = {reloaded};
  env.param_load(double_address, words);
  env.param_check(double_address, 1);
  up_read8(RegParamStatus, status);
  if (status[0] !== 1'b0)
    env.error($sformatf("PARAM_STATUS %h after the word was loaded again", status));
  // enter_run adds a window of its own, so the load's window is closed by its index
  env.enter_run();
  env.loose_last[$] = env.relative(env.now()) + 64;
  env.uncertain_last[load_window] = env.relative(env.now()) + 64;

  // no further uncorrectable reads once the word is loaded
  up_read16(up_counter_pointer(CntGoldenUncorrectable), uncorrectable);
  env.wait_cycles(2 * ScrubRoundCycles);
  up_read16(up_counter_pointer(CntGoldenUncorrectable), uncorrectable_later);
  if (uncorrectable_later != uncorrectable)
    env.error($sformatf(
              "GOLDEN_UNCORRECTABLE rose from %0d to %0d after the word was loaded",
              uncorrectable,
              uncorrectable_later
              ));
  up_read16(RegBadAddr, bad_address);
  $display("golden_double: BAD_ADDR reads %h after the load", bad_address);
  if (bad_address !== {1'b1, 3'b000, 12'(double_address)})
    env.error(
        $sformatf(
        "BAD_ADDR is %h after the load, the last bad address was %0d", bad_address, double_address
        ));
  if (up_alt_differs == 0) env.error("the loaded value changed no frame, so its use is not shown");

  // single golden error in the run state: corrected, counted and written back
  up_read16(up_counter_pointer(CntGoldenCorrected), corrected_before);
  #1ps;
  upset_golden(single_address, 6);
  env.wait_cycles(2 * ScrubRoundCycles + 100);
  up_read16(up_counter_pointer(CntGoldenCorrected), corrected);
  if (corrected != corrected_before + 1)
    env.error(
        $sformatf(
        "GOLDEN_CORRECTED went from %0d to %0d after one single error", corrected_before, corrected
        ));
  golden_data = env.params.words[single_address];
  #1ps;
  if (`BZ_GOLDEN_MEM[single_address] !== golden_code)
    env.error($sformatf(
              "golden word %0d is %h after the write-back, expected %h",
              single_address,
              `BZ_GOLDEN_MEM[single_address],
              golden_code
              ));
  up_read8(RegSticky0, sticky);
  if (sticky[StickyGoldenCorrected] !== 1'b1)
    env.error($sformatf("GOLDEN_CORRECTED flag clear, STICKY0 %h", sticky));

  indices = {CntFramingErrors, CntParityHits};
  env.check_counters(indices);
  $display("golden_double: %0d frames checked, %0d of them differ under the old word", up_frames,
           up_alt_differs);
  pass_or_fail(3000, 0);
endtask
