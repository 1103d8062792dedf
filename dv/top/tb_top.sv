module tb_top;

  import bz_pkg::*;
  import bz_model_pkg::*;
  import bz_tb_pkg::*;

  `include "bz_paths.svh"

  logic clk;
  bz_tb_if vif (.clk(clk));
  bz_env env;
  longint unsigned watchdog_limit = 2_000_000;
  longint unsigned seed = 1;
  string test_name;
  bit verdict;

  // 64 MHz, the half periods alternate to keep 15.625 ns exact
  initial begin
    clk = 1'b0;
    forever begin
      #7812ps clk = 1'b1;
      #7813ps clk = 1'b0;
    end
  end

  initial vif.cycle = 0;
  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  bz_top dut (
      .clk_i       (clk),
      .rst_ni      (vif.rst_n),
      .fe_valid_i  (vif.fe_valid),
      .fe_first_i  (vif.fe_first),
      .fe_data_i   (vif.fe_data),
      .fc_valid_i  (vif.fc_valid),
      .fc_data_i   (vif.fc_data),
      .cal_pulse_o (vif.cal_pulse),
      .scl_i       (vif.scl),
      .sda_i       (vif.sda_line),
      .sda_oe_o    (vif.sda_oe),
      .i2c_addr_i  (vif.i2c_addr),
      .trig_valid_o(vif.trig_valid),
      .trig_first_o(vif.trig_first),
      .trig_data_o (vif.trig_data),
      .ro_valid_o  (vif.ro_valid),
      .ro_ready_i  (vif.ro_ready),
      .ro_first_o  (vif.ro_first),
      .ro_last_o   (vif.ro_last),
      .ro_data_o   (vif.ro_data)
  );

  bz_tb_cover u_cover (
      .clk        (clk),
      .rst_n      (vif.rst_n),
      .ro_valid   (vif.ro_valid),
      .ro_ready   (vif.ro_ready),
      .main_rst_n (dut.rst_n),
      .store_rst_n(dut.rst_store_n),
      .run_state  (dut.cfg.run),
      .store_idle (dut.ws_status.idle),
      .reg_req    (dut.reg_req),
      .cfg_copy0  (`BZ_TMR_CFG.g_copy[0].value_q),
      .cfg_copy1  (`BZ_TMR_CFG.g_copy[1].value_q),
      .cfg_copy2  (`BZ_TMR_CFG.g_copy[2].value_q)
  );

  // golden codewords for deposits
  logic [ ParamDataWidth-1:0] golden_data;
  logic [GoldenCodeWidth-1:0] golden_code;

  bz_secded_enc #(
      .DataWidth(ParamDataWidth)
  ) u_golden_enc (
      .data_i(golden_data),
      .code_o(golden_code)
  );

  // every flop and memory of the elaborated design, generated at build time
  `include "bz_upset_targets.svh"

  // cycle watchdog
  always @(posedge clk) begin
    if (vif.cycle > watchdog_limit) begin
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_limit);
    end
  end

  // write every parameter word into the golden sram between two clock edges
  task automatic deposit_golden(input int first = 0, input int count = ParamWords);
    for (int address = first; address < first + count; address++) begin
      golden_data = env.params.words[address];
      #1ps;
      `BZ_GOLDEN_MEM[address] = golden_code;
    end
  endtask

  // upset injector

  // flip one golden bit, data bits 15:0 and check bits above
  task automatic upset_golden(input int address, input int bit_index);
    `BZ_GOLDEN_MEM[address][bit_index] = ~`BZ_GOLDEN_MEM[address][bit_index];
  endtask

  task automatic upset_bank(input int quarter, input int row, input int bit_index);
    case (quarter)
      0: `BZ_BANK_MEM(0) [row][bit_index] = ~`BZ_BANK_MEM(0) [row][bit_index];
      1: `BZ_BANK_MEM(1) [row][bit_index] = ~`BZ_BANK_MEM(1) [row][bit_index];
      2: `BZ_BANK_MEM(2) [row][bit_index] = ~`BZ_BANK_MEM(2) [row][bit_index];
      default: `BZ_BANK_MEM(3) [row][bit_index] = ~`BZ_BANK_MEM(3) [row][bit_index];
    endcase
  endtask

  task automatic upset_meta(input int row, input int bit_index);
    `BZ_META_MEM[row][bit_index] = ~`BZ_META_MEM[row][bit_index];
  endtask

  `define BZ_FLIP_COPY(path, copy, bit_index) \
    case (copy) \
      0: path.g_copy[0].value_q[(bit_index) % $bits(path.g_copy[0].value_q)] ^= 1'b1; \
      1: path.g_copy[1].value_q[(bit_index) % $bits(path.g_copy[1].value_q)] ^= 1'b1; \
      default: path.g_copy[2].value_q[(bit_index) % $bits(path.g_copy[2].value_q)] ^= 1'b1; \
    endcase

  // one copy of a triplicated register, the bit index is taken modulo its width
  localparam int NumTmrPoints = 4;

  task automatic upset_tmr(input int point, input int copy, input int bit_index);
    case (point)
      0: `BZ_FLIP_COPY(`BZ_TMR_NUMBERS, copy, bit_index)
      1: `BZ_FLIP_COPY(`BZ_TMR_CFG, copy, bit_index)
      2: `BZ_FLIP_COPY(`BZ_TMR_QUEUE, copy, bit_index)
      default: `BZ_FLIP_COPY(`BZ_TMR_SWEEP, copy, bit_index)
    endcase
  endtask

  // random copy and bit of a random triplicated register, on a chosen cycle
  task automatic upset_random_tmr(bz_rng rng, input longint cycle);
    env.wait_until(cycle);
    #1ps;
    upset_tmr(int'(rng.below(NumTmrPoints)), int'(rng.below(3)), int'(rng.below(1024)));
  endtask

  // golden words deposited during reset, then one scrub round
  task automatic prepare();
    vif.rst_n = 1'b0;
    env.wait_cycles(4);
    deposit_golden();
    env.hard_reset(8);
    env.wait_cycles(ScrubRoundCycles + 100);
  endtask

  // default bring-up: settings and run before the first frame
  task automatic bring_up(input int latency, input bit run_before_lock = 1'b1,
                          input longint lock_delay = 100);
    prepare();
    env.write_settings(latency);
    if (run_before_lock) env.enter_run();
    env.start_frames(env.now() + lock_delay);
    env.wait_until(env.now() + lock_delay + 4);
  endtask


  // counters against the models, one of them raised by events the models do not see
  task automatic check_counters_with(input int indices[$], input int index, input int added);
    int extra[NumCounters];
    foreach (extra[i]) extra[i] = 0;
    extra[index] = added;
    env.check_counters(indices, extra);
  endtask

  task automatic pass_or_fail(input int min_frames, input int min_records);
    env.check_cal_pulses();
    verdict = 1'b1;
    if (env.finish(test_name, min_frames, min_records)) begin
      $display("TEST PASSED %s at cycle %0d", test_name, vif.cycle);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED %s with %0d errors", test_name, env.total_errors());
    end
  endtask

  `include "tests/test_vectors.svh"
  `include "tests/test_accuracy.svh"
  `include "tests/test_main.svh"
  `include "tests/test_sustained.svh"
  `include "tests/test_readout.svh"
  `include "tests/test_latency.svh"
  `include "tests/test_stall.svh"
  `include "tests/test_reset.svh"
  `include "tests/test_fast_commands.svh"
  `include "tests/test_counter_reset.svh"
  `include "tests/test_i2c.svh"
  `include "tests/test_full_load.svh"
  `include "tests/test_upset.svh"
  `include "tests/test_buffer_upset.svh"
  `include "tests/test_lost.svh"
  `include "tests/test_param_upset.svh"
  `include "tests/test_scrub_same_cycle.svh"
  `include "tests/test_golden_double.svh"
  `include "tests/test_reset_sync_upset.svh"
  `include "tests/test_tmr_transition.svh"
  `include "tests/test_full_scale.svh"
  `include "tests/test_campaign.svh"
  `include "tests/test_dense_select_upset.svh"
  `include "tests/test_conv_shift_upset.svh"
  `include "tests/test_run_pending.svh"
  `include "tests/test_store_write_upset.svh"
  `include "tests/test_bank_select_upset.svh"
  `include "tests/test_phase_upset.svh"
  `include "tests/test_framer_word_upset.svh"

  initial begin
    vif.rst_n = 1'b1;
    vif.fe_valid = 1'b0;
    vif.fe_first = 1'b0;
    vif.fe_data = '0;
    vif.fc_valid = 1'b0;
    vif.fc_data = '0;
    vif.scl = 1'b1;
    vif.sda_master = 1'b1;
    vif.i2c_addr = 3'b000;
    vif.ro_ready = 1'b0;
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    env = new(vif, seed);

    // power-on reset as a falling edge before the first clock edge
    #1ps;
    vif.rst_n = 1'b0;
    fork
      env.run();
    join_none
    case (test_name)
      "vectors": test_vectors();
      "accuracy": test_accuracy();
      "main": test_main();
      "sustained": test_sustained();
      "readout": test_readout();
      "latency": test_latency();
      "stall": test_stall();
      "reset": test_reset();
      "fast_commands": test_fast_commands();
      "counter_reset": test_counter_reset();
      "i2c": test_i2c();
      "full_load": test_full_load();
      "upset": test_upset();
      "buffer_upset": test_buffer_upset();
      "lost": test_lost();
      "param_upset": test_param_upset();
      "scrub_same_cycle": test_scrub_same_cycle();
      "golden_double": test_golden_double();
      "reset_sync_upset": test_reset_sync_upset();
      "tmr_transition": test_tmr_transition();
      "full_scale": test_full_scale();
      "campaign": test_campaign();
      "dense_select_upset": test_dense_select_upset();
      "conv_shift_upset": test_conv_shift_upset();
      "run_pending": test_run_pending();
      "store_write_upset": test_store_write_upset();
      "bank_select_upset": test_bank_select_upset();
      "phase_upset": test_phase_upset();
      "framer_word_upset": test_framer_word_upset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (!verdict) $fatal(1, "test %s returned without a verdict", test_name);
  end

endmodule
