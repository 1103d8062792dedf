module tb_top;

  import bz_pkg::*;
  import bz_model_pkg::*;
  import bz_tb_pkg::*;

  `include "bz_paths.svh"

  // The clock starts low at its declaration. A random start value of 1 set low by the clock
  // process would make a falling edge at time 0, before the power-on reset.
  logic clk = 1'b0;
  bz_tb_if vif (.clk(clk));
  bz_env env;
  // Each test sets its planned length in cycles. A test still running at one and a half
  // times it has stopped making progress and fails.
  longint unsigned planned_cycles = 2_000_000;
  longint unsigned seed = 1;
  string test_name;
  bit verdict;

  // 64 MHz, the half periods alternate to keep 15.625 ns exact
  initial begin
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
      .cfg_copy2  (`BZ_TMR_CFG.g_copy[2].value_q),
      .events     (dut.events),
      .dec_swept  (dut.dec_ws_status.swept),
      .fe_valid   (vif.fe_valid),
      .fe_first   (vif.fe_first),
      .unit_stride({
        dut.u_encoder.u_conv.g_filter[5].u_filter.u_shape.g_copy[0].value_q[3],
        dut.u_encoder.u_conv.g_filter[4].u_filter.u_shape.g_copy[0].value_q[3],
        dut.u_encoder.u_conv.g_filter[3].u_filter.u_shape.g_copy[0].value_q[3],
        dut.u_encoder.u_conv.g_filter[2].u_filter.u_shape.g_copy[0].value_q[3],
        dut.u_encoder.u_conv.g_filter[1].u_filter.u_shape.g_copy[0].value_q[3],
        dut.u_encoder.u_conv.g_filter[0].u_filter.u_shape.g_copy[0].value_q[3]
      }),
      .recovery   (vif.recovery),
      .wd_status  (dut.wd_status),
      .store_round({dut.dec_ws_status.round, dut.ws_status.round}),
      .held       (dut.held),
      .verdict    (dut.verdict),
      .trig_req   (dut.trig_req),
      .trig_first (vif.trig_first),
      .trig_valid (vif.trig_valid),
      .trig_data  (vif.trig_data),
      .sda_oe     (vif.sda_oe),
      .energy        (dut.u_encoder.u_capture.energy_o),
      .energy_dead   (dut.u_encoder.u_capture.energy_dead_o),
      .energy_quarter(dut.u_encoder.u_capture.energy_quarter_o),
      .energy_valid  (dut.u_encoder.u_capture.energy_valid_o)
  );

  // recoveries in effect, each scope's reset lines voted against the hard reset's
  function automatic logic vote(input logic [2:0] lines);
    return (lines[0] & lines[1]) | (lines[0] & lines[2]) | (lines[1] & lines[2]);
  endfunction

  always_comb begin
    vif.recovery[ScopeGrid] = vote(dut.rst_n) & ~vote(dut.grid_rst_n);
    vif.recovery[ScopeStore] = vote(dut.rst_store_n) & ~vote(dut.store_rst_n);
    vif.recovery[ScopeDecStore] = vote(dut.rst_store_n) & ~vote(dut.dec_store_rst_n);
    vif.recovery[ScopeReadout] = vote(dut.rst_n) & ~vote(dut.readout_rst_n);
    vif.recovery[ScopeI2c] = vote(dut.rst_n) & ~vote(dut.i2c_rst_n);
    vif.round = {dut.dec_ws_status.round, dut.ws_status.round};
  end

  // golden codewords for deposits
  logic [ ParamDataWidth-1:0] golden_data;
  logic [GoldenCodeWidth-1:0] golden_code;

  bz_secded_enc #(
      .DataWidth(ParamDataWidth)
  ) u_golden_enc (
      .data_i(golden_data),
      .code_o(golden_code)
  );

  // histogram codewords for deposits
  logic [HistCountWidth-1:0] hist_data;
  logic [ HistCodeWidth-1:0] hist_code;

  bz_secded_enc #(
      .DataWidth(HistCountWidth)
  ) u_hist_enc (
      .data_i(hist_data),
      .code_o(hist_code)
  );

  // every flop and memory of the elaborated design, generated at build time
  `include "bz_upset_targets.svh"

  // cycle watchdog
  always @(posedge clk) begin
    if (vif.cycle > planned_cycles + planned_cycles / 2) begin
      $fatal(1, "watchdog: test %s still running after %0d cycles, planned for %0d", test_name,
             vif.cycle, planned_cycles);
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

  // decoder words into the decoder's golden sram, by decoder-local address
  task automatic deposit_dec_golden(input int first = 0, input int count = DecParamWords);
    for (int address = first; address < first + count; address++) begin
      golden_data = env.params.dec_words[address];
      #1ps;
      `BZ_DEC_GOLDEN_MEM[address] = golden_code;
    end
  endtask

  // upset injector

  // flip one golden bit, data bits 15:0 and check bits above
  task automatic upset_golden(input int address, input int bit_index);
    `BZ_GOLDEN_MEM[address][bit_index] = ~`BZ_GOLDEN_MEM[address][bit_index];
  endtask

  task automatic upset_dec_golden(input int address, input int bit_index);
    `BZ_DEC_GOLDEN_MEM[address][bit_index] = ~`BZ_DEC_GOLDEN_MEM[address][bit_index];
  endtask

  task automatic upset_bank(input int quarter, input int row, input int bit_index);
    case (quarter)
      0: `BZ_BANK_MEM(0) [row][bit_index] = ~`BZ_BANK_MEM(0) [row][bit_index];
      1: `BZ_BANK_MEM(1) [row][bit_index] = ~`BZ_BANK_MEM(1) [row][bit_index];
      2: `BZ_BANK_MEM(2) [row][bit_index] = ~`BZ_BANK_MEM(2) [row][bit_index];
      default: `BZ_BANK_MEM(3) [row][bit_index] = ~`BZ_BANK_MEM(3) [row][bit_index];
    endcase
  endtask

  // A histogram bank word set to the codeword of a count with the given bits inverted, or
  // one stored bit inverted, each noted in the model for the cycle it is made in
  task automatic hist_deposit(input int bank, input int word, input longint count,
                              input logic [HistCodeWidth-1:0] flips);
    hist_data = HistCountWidth'(count);
    #1ps;
    `BZ_HIST.bank_q[bank][word] = hist_code ^ flips;
    env.chain.hist.deposit(env.relative(env.now()), bank, word, 1'b1, count, flips);
  endtask

  task automatic hist_flip(input int bank, input int word, input int bit_index);
    logic [HistCodeWidth-1:0] mask;
    mask = '0;
    mask[bit_index] = 1'b1;
    `BZ_HIST.bank_q[bank][word] = `BZ_HIST.bank_q[bank][word] ^ mask;
    env.chain.hist.deposit(env.relative(env.now()), bank, word, 1'b0, 0, mask);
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

  // both stores deposited during reset, then one round of the encoder's store
  task automatic prepare_both();
    vif.rst_n = 1'b0;
    env.wait_cycles(4);
    deposit_golden();
    deposit_dec_golden();
    env.hard_reset(8);
    env.wait_cycles(ScrubRoundCycles + 100);
  endtask

  // decoder enabled in the given mode before the run state and the first frame
  task automatic bring_up_decoder(input int latency, input logic [3:0] mode,
                                  input longint lock_delay = 100);
    prepare_both();
    env.write_settings(latency);
    env.write_anomaly_mode(mode);
    env.enter_run();
    env.start_frames(env.now() + lock_delay);
    env.wait_until(env.now() + lock_delay + 4);
  endtask

  // Shape bring-up: random words where the shape reads and 0 elsewhere in both stores,
  // deposited during reset, then settings, SHAPE and ANOMALY_MODE, and the run state
  // before the first frame.
  task automatic bring_up_shape(input int latency, input logic [15:0] shape,
                                input logic [3:0] mode = 4'h0, input longint lock_delay = 100);
    bz_shape_t fields;
    fields = bz_shape_t'(shape[ShapeWidth-1:0]);
    if (!model_shape_accepted(shape))
      $fatal(1, "bring_up_shape: SHAPE %h is refused by the block", shape);
    env.params.draw_decoder(seed * 7 + 6);
    env.params.zero_unread(fields);
    prepare_both();
    env.write_settings(latency);
    env.write_shape(shape);
    env.write_anomaly_mode(mode);
    if (env.chain.cfg.shape != fields) $fatal(1, "bring_up_shape: SHAPE did not reach the model");
    env.enter_run();
    env.start_frames(env.now() + lock_delay);
    env.wait_until(env.now() + lock_delay + 4);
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

  // Decoder probes. Row i of h' is taken in cycle 18+i of its slot, step i of the grid in
  // cycle 21+i and err in cycle 28, each checked for its valid and index, and the slot is
  // compared with the chain model once its err is in. Slots of a loose window are skipped.
  bit dec_probe_on;
  int unsigned dec_probe_slots;
  int unsigned dec_probe_mismatches;
  logic [DenseInputs*DecHiddenWidth-1:0] dec_probe_hidden[longint];
  logic [NumChannels*ActWidth-1:0] dec_probe_grid[longint];
  longint dec_probe_err[longint];

  function automatic bit dec_probe_wanted(input longint slot);
    if (slot < 0 || !env.chain.history.exists(slot) || !env.chain.history[slot].present) return 0;
    return !env.in_window(env.loose_first, env.loose_last, slot, TriggerLatency - 1);
  endfunction

  function automatic void dec_probe_compare(input longint slot);
    bz_enc_result expected;
    int wrong;
    bit hidden_zero;
    bit hidden_max;
    bit recon_zero;
    bit recon_max;
    expected = env.chain.history[slot].enc;
    wrong = 0;
    hidden_zero = 0;
    hidden_max = 0;
    recon_zero = 0;
    recon_max = 0;
    for (int n = 0; n < DenseInputs; n++) begin
      longint value = longint'(dec_probe_hidden[slot][DecHiddenWidth*n+:DecHiddenWidth]);
      if (value != expected.hidden[n]) begin
        if (wrong < 4)
          env.error($sformatf("decoder slot %0d: h'[%0d] is %0d, model %0d", slot, n, value,
                              expected.hidden[n]));
        wrong++;
      end
      hidden_zero |= value == 0;
      hidden_max |= value == 255;
    end
    for (int c = 0; c < NumChannels; c++) begin
      longint value = longint'(dec_probe_grid[slot][ActWidth*c+:ActWidth]);
      if (value != expected.recon_grid[c]) begin
        if (wrong < 4)
          env.error($sformatf("decoder slot %0d: x' of channel %0d is %0d, model %0d", slot, c,
                              value, expected.recon_grid[c]));
        wrong++;
      end
      recon_zero |= value == 0;
      recon_max |= value == 255;
    end
    if (dec_probe_err[slot] != expected.err) begin
      env.error($sformatf("decoder slot %0d: err is %0d, model %0d", slot, dec_probe_err[slot],
                          expected.err));
      wrong++;
    end
    dec_probe_slots++;
    if (wrong > 0) dec_probe_mismatches++;
    else env.coverage.decoder_slot(hidden_zero, hidden_max, recon_zero, recon_max, expected.err);
    if (dec_probe_hidden.exists(slot - 2048)) dec_probe_hidden.delete(slot - 2048);
    if (dec_probe_grid.exists(slot - 2048)) dec_probe_grid.delete(slot - 2048);
    if (dec_probe_err.exists(slot - 2048)) dec_probe_err.delete(slot - 2048);
  endfunction

  function automatic void dec_probe_sample(input longint cycle);
    longint slot;
    int step;

    // h' row of the slot whose cycle 18 + step this is
    slot = (cycle - 21) / 4;
    step = int'((cycle - 21) % 4);
    if (cycle >= 21 && dec_probe_wanted(slot)) begin
      if (`BZ_DECODER.hidden.valid !== 1'b1 || `BZ_DECODER.hidden.row !== PhaseWidth'(step))
        env.error($sformatf("decoder slot %0d: h' row %0d not valid in cycle %0d (valid %b row %0d)",
                            slot, step, 18 + step, `BZ_DECODER.hidden.valid,
                            `BZ_DECODER.hidden.row));
      if (!dec_probe_hidden.exists(slot)) dec_probe_hidden[slot] = 'x;
      for (int f = 0; f < NumFilters; f++) begin
        for (int j = 0; j < ConvOutSize; j++) begin
          dec_probe_hidden[slot][DecHiddenWidth*(16*f+4*step+j)+:DecHiddenWidth] =
              `BZ_DECODER.hidden.values[4*f+j];
        end
      end
    end

    // grid step of the slot whose cycle 21 + step this is; step i completes rows 2i-1 and
    // 2i, and step 3 also row 7
    slot = (cycle - 24) / 4;
    step = int'((cycle - 24) % 4);
    if (cycle >= 24 && dec_probe_wanted(slot)) begin
      if (`BZ_DECODER.grid.valid !== 1'b1 || `BZ_DECODER.grid.step !== PhaseWidth'(step))
        env.error($sformatf("decoder slot %0d: grid step %0d not valid in cycle %0d (valid %b step %0d)",
                            slot, step, 21 + step, `BZ_DECODER.grid.valid,
                            `BZ_DECODER.grid.step));
      if (!dec_probe_grid.exists(slot)) dec_probe_grid[slot] = 'x;
      for (int index = 0; index < DecRowsPerStep; index++) begin
        int row = 2 * step - 1 + index;
        if (row < 0 || (index == 2 && step != 3)) continue;
        for (int column = 0; column < GridSize; column++) begin
          dec_probe_grid[slot][ActWidth*(GridSize*row+column)+:ActWidth] =
              `BZ_DECODER.grid.rows[index][column];
        end
      end
    end

    // err of the slot whose cycle 28 this is
    slot = (cycle - 31) / 4;
    if (cycle >= 31 && (cycle - 31) % 4 == 0 && dec_probe_wanted(slot)) begin
      if (`BZ_DECODER.rsp_o.valid !== 1'b1)
        env.error($sformatf("decoder slot %0d: response not valid in cycle 28", slot));
      dec_probe_err[slot] = longint'(`BZ_DECODER.err_q);
      if (dec_probe_hidden.exists(slot) && dec_probe_grid.exists(slot)) dec_probe_compare(slot);
      else env.error($sformatf("decoder slot %0d: rows missing at its err", slot));
    end
  endfunction

  always @(negedge clk) begin
    if (dec_probe_on && env.lock_cycle >= 0 && env.now() >= env.lock_cycle)
      dec_probe_sample(env.relative(env.now()));
  end

  // parity-hit events of the block with the units that raised them, the first few printed
  int unsigned parity_events_shown;

  always @(negedge clk) begin
    if (vif.rst_n === 1'b1 && (dut.events.parity_hit === 1'b1 ||
                               dut.events.dec_parity_hit === 1'b1) && parity_events_shown < 10) begin
      parity_events_shown++;
      $display("parity event in cycle %0d (lock %0d): encoder %b store %b decoder %b decoder store %b buffer %b readout %b others %b, merged %b%b",
               env.now(),
               env.lock_cycle, dut.encoder_events.parity_hit, dut.store_events.parity_hit,
               dut.decoder_events.dec_parity_hit, dut.dec_store_events.dec_parity_hit,
               dut.buffer_events.parity_hit, dut.readout_events.parity_hit,
               dut.framer_events.parity_hit | dut.timing_events.parity_hit |
               dut.regfile_events.parity_hit | dut.i2c_events.parity_hit |
               dut.seu_events.parity_hit, dut.events.parity_hit, dut.events.dec_parity_hit);
    end
  end

  // Reads of both golden srams, taken from the request the sram samples at the next edge.
  // A read of a word listed in golden_clean is classified by its distance from the clean
  // codeword, which is what the store's GOLDEN_* or DEC_GOLDEN_* counters must show.
  localparam int EncoderStore = 0;
  localparam int DecoderStore = 1;
  logic [GoldenCodeWidth-1:0] golden_clean[2][int];
  int unsigned golden_single_reads[2];
  int unsigned golden_double_reads[2];
  int golden_last_double[2] = '{-1, -1};
  longint golden_read_cycle[2][int];
  longint golden_error_cycle[2][int];
  longint golden_single_cycles[2][$];
  longint golden_double_cycles[2][$];
  int unsigned golden_requests[2];
  bit golden_to_model;

  function automatic void golden_read(input int store, input int address,
                                      input logic [GoldenCodeWidth-1:0] code);
    int distance;
    golden_read_cycle[store][address] = env.now();
    if (!golden_clean[store].exists(address)) return;
    distance = $countones(code ^ golden_clean[store][address]);
    if (distance == 1) begin
      golden_single_reads[store]++;
      golden_single_cycles[store].push_back(env.now());
    end
    if (distance == 2) begin
      golden_double_reads[store]++;
      golden_last_double[store] = address;
      golden_double_cycles[store].push_back(env.now());
    end
    if (distance > 0) golden_error_cycle[store][address] = env.now();
    if (golden_to_model && (distance == 1 || distance == 2))
      env.regs.golden_error((store == DecoderStore) ? DecParamSpaceBase + address : address,
                            distance == 2);
  endfunction

  always @(negedge clk) begin
    if (`BZ_GOLDEN_RAM.req_i === 1'b1) begin
      golden_requests[EncoderStore]++;
      if (`BZ_GOLDEN_RAM.we_i === 1'b0)
        golden_read(EncoderStore, int'(`BZ_GOLDEN_RAM.addr_i),
                    `BZ_GOLDEN_MEM[`BZ_GOLDEN_RAM.addr_i]);
    end
    if (`BZ_DEC_GOLDEN_RAM.req_i === 1'b1) begin
      golden_requests[DecoderStore]++;
      if (`BZ_DEC_GOLDEN_RAM.we_i === 1'b0)
        golden_read(DecoderStore, int'(`BZ_DEC_GOLDEN_RAM.addr_i),
                    `BZ_DEC_GOLDEN_MEM[`BZ_DEC_GOLDEN_RAM.addr_i]);
    end
  end

  // clean codeword of a golden word as it stands, before an upset
  task automatic golden_note_clean(input int store, input int address);
    golden_clean[store][address] = (store == EncoderStore) ? `BZ_GOLDEN_MEM[address] :
        `BZ_DEC_GOLDEN_MEM[address];
  endtask

  task automatic golden_restore(input int store, input int address);
    if (store == EncoderStore) `BZ_GOLDEN_MEM[address] = golden_clean[store][address];
    else `BZ_DEC_GOLDEN_MEM[address] = golden_clean[store][address];
  endtask


  // counters against the models, one of them raised by events the models do not see
  task automatic check_counters_with(input int indices[$], input int index, input int added);
    int extra[NumCounters];
    foreach (extra[i]) extra[i] = 0;
    extra[index] = added;
    env.check_counters(indices, extra);
  endtask

  // Watchdog faults. A fault is two copies of a bz_tmr_reg moved or frozen, which a single
  // upset cannot do.

  // The design's assertions presume no multiple upset, so those of the units a fault
  // reaches are off from the fault until its recovery has ended. The simulator ignores the
  // scope list and turns off every assert and assume directive. Cover directives are left
  // out (directive type 5), so that the watchdog's cover points still count.
  task automatic wd_grid_assertions(input bit on);
    if (on) $assertcontrol(3, 15, 5, 0, dut.u_timing, dut.u_encoder, dut.u_decoder, dut.u_framer,
                           dut.u_buffer, dut.u_readout, dut.u_hist);
    else $assertcontrol(4, 15, 5, 0, dut.u_timing, dut.u_encoder, dut.u_decoder, dut.u_framer,
                        dut.u_buffer, dut.u_readout, dut.u_hist);
  endtask

  task automatic wd_readout_assertions(input bit on);
    if (on) $assertcontrol(3, 15, 5, 0, dut.u_readout, dut.u_buffer);
    else $assertcontrol(4, 15, 5, 0, dut.u_readout, dut.u_buffer);
  endtask

  // bits of the timing unit's grid register that step by one in every cycle, the phase
  int wd_phase_lsb = -1;

  task automatic wd_find_phase();
    int width;
    logic [63:0] samples[8];
    width = $bits(`BZ_WD_GRID.g_copy[0].value_q);
    foreach (samples[i]) begin
      samples[i] = 64'(`BZ_WD_GRID.g_copy[0].value_q);
      env.wait_cycles(1);
    end
    for (int lsb = 0; lsb + 1 < width; lsb++) begin
      bit steps;
      steps = 1'b1;
      for (int i = 0; i < 7; i++) steps &= 2'(samples[i+1] >> lsb) == 2'(samples[i] >> lsb) + 2'd1;
      if (steps) begin
        wd_phase_lsb = lsb;
        return;
      end
    end
    env.error("no phase counter found in the timing unit's grid register");
  endtask

  // copies 0 and 1 of the phase moved on by delta, in the current cycle
  task automatic wd_move_phase(input int delta);
    logic [$bits(`BZ_WD_GRID.g_copy[0].value_q)-1:0] value;
    if (wd_phase_lsb < 0) return;
    wd_grid_assertions(1'b0);
    wd_grid_assertions_later();
    #1ps;
    value = `BZ_WD_GRID.g_copy[0].value_q;
    value[wd_phase_lsb+:2] = value[wd_phase_lsb+:2] + 2'(delta);
    `BZ_WD_GRID.g_copy[0].value_q = value;
    value = `BZ_WD_GRID.g_copy[1].value_q;
    value[wd_phase_lsb+:2] = value[wd_phase_lsb+:2] + 2'(delta);
    `BZ_WD_GRID.g_copy[1].value_q = value;
  endtask

  // The side-band bit that carries a slot's presence, found from one slot sent without
  // front-end words: a bit that is 1 in every cycle while frames pass, 0 for at most eight
  // cycles while that slot passes, and 1 again after it. The latest such bit before the
  // request is kept, with its first zero counted from the slot's cycle 0. A slot a multiple
  // of eight slots later meets the bit in the same place.
  int wd_present_bit = -1;
  int wd_present_offset;
  longint wd_present_slot;

  localparam int WdSidebandMax = 512;

  task automatic wd_find_present();
    localparam int Before = 48;
    localparam int After = 40;
    int width;
    logic [WdSidebandMax-1:0] samples[Before+After];
    bz_slot faulty;
    longint zero_cycle;
    wd_present_slot = env.slot_number + 20;
    faulty = new();
    env.digitizer.plan(faulty);
    faulty.fault = FaultNoFrame;
    faulty.frame = 1'b0;
    env.forced[env.fe_slot_of(int'(wd_present_slot))] = faulty;
    env.wait_until(env.cycle_of(int'(wd_present_slot), 3) - Before);
    width = $bits(`BZ_WD_SIDEBAND.g_copy[0].value_q);
    if (width > WdSidebandMax) $fatal(1, "side-band of %0d bits, %0d handled", width, WdSidebandMax);
    foreach (samples[i]) begin
      samples[i] = WdSidebandMax'(`BZ_WD_SIDEBAND.g_copy[0].value_q);
      env.wait_cycles(1);
    end
    wd_present_bit = -1;
    for (int b = 0; b < width; b++) begin
      int first;
      int last;
      bit before_ones;
      before_ones = 1'b1;
      for (int i = 0; i < Before; i++) before_ones &= samples[i][b];
      if (!before_ones) continue;
      first = -1;
      last = -1;
      for (int i = Before; i < Before + After; i++) begin
        if (!samples[i][b]) begin
          if (first < 0) first = i - Before;
          last = i - Before;
        end
      end
      if (first < 0 || last - first >= 8 || first > TriggerLatency - 3) continue;
      if (!samples[Before+After-1][b]) continue;
      if (wd_present_bit < 0 || first > wd_present_offset) begin
        wd_present_bit = b;
        wd_present_offset = first;
      end
    end
    if (wd_present_bit < 0) env.error("no present bit found in the encoder's side-band");
    else
      $display("side-band present bit %0d, cleared from cycle %0d of the slot", wd_present_bit,
               wd_present_offset);
  endtask

  // Copies 0 and 1 of the present bit of a slot cleared where the bit holds it; the slot must
  // lie a multiple of eight slots after the one the bit was found with.
  task automatic wd_clear_present(input int slot);
    logic [$bits(`BZ_WD_SIDEBAND.g_copy[0].value_q)-1:0] value;
    if (wd_present_bit < 0) return;
    if ((longint'(slot) - wd_present_slot) % 8 != 0)
      $fatal(1, "slot %0d is not a multiple of eight slots after slot %0d", slot, wd_present_slot);
    env.wait_until(env.cycle_of(slot, 3) + wd_present_offset);
    wd_grid_assertions(1'b0);
    wd_grid_assertions_later();
    #1ps;
    value = `BZ_WD_SIDEBAND.g_copy[0].value_q;
    value[wd_present_bit] = 1'b0;
    `BZ_WD_SIDEBAND.g_copy[0].value_q = value;
    value = `BZ_WD_SIDEBAND.g_copy[1].value_q;
    value[wd_present_bit] = 1'b0;
    `BZ_WD_SIDEBAND.g_copy[1].value_q = value;
    env.chain.send_idle(slot);
  endtask

  // copies 0 and 1 of the serializer's state or link word or of the derandomizer's copy
  // control held at a value until released, as an upset of both copies leaves a state
  // machine stuck
  logic [$bits(`BZ_WD_SERIAL.g_copy[0].value_q)-1:0] wd_serial_value;
  logic [$bits(`BZ_WD_LINK.g_copy[0].value_q)-1:0] wd_link_value;
  logic [$bits(`BZ_WD_DERAND.g_copy[0].value_q)-1:0] wd_derand_value;

  task automatic wd_hold_serializer(input bit hold);
    env.ro_rx.fault_open = hold;
    if (hold) wd_readout_assertions(1'b0);
    if (hold) begin
      force `BZ_WD_SERIAL.g_copy[0].value_q = wd_serial_value;
      force `BZ_WD_SERIAL.g_copy[1].value_q = wd_serial_value;
    end else begin
      release `BZ_WD_SERIAL.g_copy[0].value_q;
      release `BZ_WD_SERIAL.g_copy[1].value_q;
      wd_readout_assertions_later();
    end
  endtask

  // the link word held idle drops ro_valid_o also on a stalled link, where the state held
  // idle leaves the word in place
  task automatic wd_hold_link(input bit hold);
    env.ro_rx.fault_open = hold;
    if (hold) wd_readout_assertions(1'b0);
    if (hold) begin
      // from the start of the next cycle, so that the bench and the watchdog see ro_valid_o
      // fall in the same cycle
      @(posedge clk);
      #1ps;
      force `BZ_WD_LINK.g_copy[0].value_q = wd_link_value;
      force `BZ_WD_LINK.g_copy[1].value_q = wd_link_value;
    end else begin
      release `BZ_WD_LINK.g_copy[0].value_q;
      release `BZ_WD_LINK.g_copy[1].value_q;
      wd_readout_assertions_later();
    end
  endtask

  // assertions back on once a released fault has been voted away and no readout recovery
  // is under way
  task automatic wd_readout_assertions_later();
    fork
      begin
        env.wait_cycles(8);
        while (vif.recovery[ScopeReadout] === 1'b1) env.wait_cycles(1);
        env.wait_cycles(2);
        wd_readout_assertions(1'b1);
      end
    join_none
  endtask

  // Assertions back on once the grid has recovered, locked again and filled its pipeline.
  // Without a grid recovery within 2,000 cycles they stay off, because the fault stays.
  task automatic wd_grid_assertions_later();
    fork
      begin
        int unsigned seen;
        longint deadline;
        seen = env.recoveries[ScopeGrid];
        deadline = env.now() + 2000;
        while (env.recoveries[ScopeGrid] == seen && env.now() < deadline) env.wait_cycles(1);
        if (env.recoveries[ScopeGrid] != seen) begin
          while (!env.locked) env.wait_cycles(1);
          env.wait_cycles(2 * TriggerLatency);
          wd_grid_assertions(1'b1);
        end else begin
          $display("assertions of the grid's units left off: no grid recovery after the fault");
        end
      end
    join_none
  endtask

  task automatic wd_hold_derand(input bit hold);
    env.ro_rx.fault_open = hold;
    if (hold) wd_readout_assertions(1'b0);
    if (hold) begin
      force `BZ_WD_DERAND.g_copy[0].value_q = wd_derand_value;
      force `BZ_WD_DERAND.g_copy[1].value_q = wd_derand_value;
    end else begin
      release `BZ_WD_DERAND.g_copy[0].value_q;
      release `BZ_WD_DERAND.g_copy[1].value_q;
      wd_readout_assertions_later();
    end
  endtask

  // the serializer's and the derandomizer's state of an idle readout, taken when no entry is
  // in use and ro_valid_o is low
  task automatic wd_sample_idle_readout();
    int waited;
    waited = 0;
    while ((vif.ro_valid !== 1'b0 || env.chain.readout.in_use(env.relative(env.now())) != 0) &&
           waited < 20_000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited >= 20_000) env.error("no idle readout to sample");
    env.wait_cycles(2);
    wd_serial_value = `BZ_WD_SERIAL.g_copy[0].value_q;
    wd_link_value = `BZ_WD_LINK.g_copy[0].value_q;
    wd_derand_value = `BZ_WD_DERAND.g_copy[0].value_q;
  endtask

  // the first cycle of the next recovery of a scope, -1 when none comes within limit cycles
  task automatic wd_wait_recovery(input scope_e scope, input longint limit, output longint first);
    int unsigned seen;
    longint deadline;
    seen = env.recoveries[scope];
    deadline = env.now() + limit;
    while (env.recoveries[scope] == seen && env.now() < deadline) env.wait_cycles(1);
    first = (env.recoveries[scope] == seen) ? -1 : env.recovery_starts[scope][$];
  endtask

  // every counter against the models, the listed ones left out
  task automatic wd_check_counters(input int left_out[$], input int extra[NumCounters] =
                                   '{default: 0});
    int indices[$];
    for (int i = 0; i < NumCounters; i++) begin
      bit skip;
      skip = 1'b0;
      foreach (left_out[j]) skip |= left_out[j] == i;
      if (!skip) indices.push_back(i);
    end
    env.check_counters(indices, extra);
  endtask

  // SEFI_RECOVERIES and I2C_TIMEOUTS that a test expects to read at its end, 0 unless the
  // test sets them; the counters are read in every test, so a false trip fails it
  int expected_sefi_recoveries;
  int expected_i2c_timeouts;

  task automatic expect_recoveries(input int sefi, input int i2c_timeouts);
    expected_sefi_recoveries = sefi;
    expected_i2c_timeouts = i2c_timeouts;
  endtask

  // counters 25 and 26 over i2c against the test's expectation and the model's count of the
  // recoveries seen on the reset lines
  task automatic check_recoveries();
    logic [7:0] data[$];
    int sefi;
    int timeouts;
    planned_cycles += 20_000;
    env.reg_read(RegWdCounterBase, 4, data);
    sefi = int'({data[1], data[0]});
    timeouts = int'({data[3], data[2]});
    if (sefi != expected_sefi_recoveries || timeouts != expected_i2c_timeouts)
      env.error($sformatf("SEFI_RECOVERIES %0d and I2C_TIMEOUTS %0d, the test expects %0d and %0d",
                          sefi, timeouts, expected_sefi_recoveries, expected_i2c_timeouts));
    if (sefi != env.regs.counter_value(CntSefiRecoveries) ||
        timeouts != env.regs.counter_value(CntI2cTimeouts))
      env.error($sformatf("SEFI_RECOVERIES %0d and I2C_TIMEOUTS %0d, the reset lines showed %0d and %0d",
                          sefi, timeouts, env.regs.counter_value(CntSefiRecoveries),
                          env.regs.counter_value(CntI2cTimeouts)));
    $display("%s: SEFI_RECOVERIES %0d, I2C_TIMEOUTS %0d, recoveries by scope %p", test_name, sefi,
             timeouts, env.recoveries);
  endtask

  task automatic pass_or_fail(input int min_frames, input int min_records);
    check_recoveries();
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
  // each store is loaded in this many parts, one test each
  localparam int FullLoadParts = 4;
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
  `include "tests/test_dec_vectors.svh"
  `include "tests/test_dec_full_scale.svh"
  `include "tests/test_dec_latency.svh"
  `include "tests/test_dec_loads.svh"
  `include "tests/test_dec_enable.svh"
  `include "tests/test_dec_stores_same_cycle.svh"
  `include "tests/test_dec_param_upset.svh"
  `include "tests/test_dec_scrub_same_cycle.svh"
  `include "tests/test_shape_vectors.svh"
  `include "tests/test_shape_unread_upset.svh"
  `include "tests/test_shape_stride1_upset.svh"
  `include "tests/test_shape_copy_upset.svh"
  `include "tests/test_shape_refused.svh"
  `include "tests/test_shape_change.svh"
  `include "tests/test_shape_latency.svh"
  `include "tests/test_shape_zero_load.svh"
  `include "tests/test_mask_vectors.svh"
  `include "tests/test_mask_shower.svh"
  `include "tests/test_mask_latency.svh"
  `include "tests/test_mask_refused.svh"
  `include "tests/test_mask_copy_upset.svh"
  `include "tests/test_mask_parity_upset.svh"
  `include "tests/test_format_vectors.svh"
  `include "tests/test_half_latency.svh"
  `include "tests/test_half_training.svh"
  `include "tests/test_link_change.svh"
  `include "tests/test_half_setup.svh"
  `include "tests/test_format_refused.svh"
  `include "tests/test_format_compat.svh"
  `include "tests/test_format_copy_upset.svh"
  `include "tests/test_half_parity_upset.svh"
  `include "tests/test_hist_common.svh"
  `include "tests/test_hist_swaps.svh"
  `include "tests/test_hist_settings.svh"
  `include "tests/test_hist_sources.svh"
  `include "tests/test_hist_reset.svh"
  `include "tests/test_hist_upset_common.svh"
  `include "tests/test_hist_saturation.svh"
  `include "tests/test_hist_word_upset.svh"
  `include "tests/test_hist_update_upset.svh"
  `include "tests/test_hist_parity_upset.svh"
  `include "tests/test_hist_copy_upset.svh"
  `include "tests/test_wd_frame.svh"
  `include "tests/test_wd_lock.svh"
  `include "tests/test_wd_readout.svh"
  `include "tests/test_wd_grid_inflight.svh"
  `include "tests/test_wd_readout_full.svh"
  `include "tests/test_best_common.svh"
  `include "tests/test_best_latency.svh"
  `include "tests/test_super_common.svh"
  `include "tests/test_super_latency.svh"
  `include "tests/test_payload_change.svh"
  `include "tests/test_payload_refused.svh"
  `include "tests/test_best_parity_upset.svh"
  `include "tests/test_payload_copy_upset.svh"
  `include "tests/test_super_parity_upset.svh"
  `include "tests/test_payload_compare.svh"
  `include "tests/test_best_vectors.svh"
  `include "tests/test_super_vectors.svh"
  `include "tests/test_wd_grid_format.svh"

  // Each test runs in a process of its own, so that the simulator compiles every test as a
  // coroutine of its own and not all of them as one.
  string test_names[$];
  bit test_start;

`define BZ_TEST(name, call) \
  initial begin \
    test_names.push_back(name); \
    wait (test_start); \
    if (test_name == name) begin \
      call; \
      if (!verdict) $fatal(1, "test %s returned without a verdict", test_name); \
    end \
  end

  `BZ_TEST("vectors", test_vectors())
  `BZ_TEST("accuracy", test_accuracy())
  `BZ_TEST("main", test_main())
  `BZ_TEST("sustained", test_sustained())
  `BZ_TEST("readout", test_readout())
  `BZ_TEST("latency", test_latency())
  `BZ_TEST("stall", test_stall())
  `BZ_TEST("reset", test_reset())
  `BZ_TEST("fast_commands", test_fast_commands())
  `BZ_TEST("counter_reset", test_counter_reset())
  `BZ_TEST("i2c", test_i2c())
  `BZ_TEST("upset", test_upset())
  `BZ_TEST("buffer_upset", test_buffer_upset())
  `BZ_TEST("lost", test_lost())
  `BZ_TEST("param_upset", test_param_upset())
  `BZ_TEST("scrub_same_cycle", test_scrub_same_cycle())
  `BZ_TEST("golden_double", test_golden_double())
  `BZ_TEST("reset_sync_upset", test_reset_sync_upset())
  `BZ_TEST("tmr_transition", test_tmr_transition())
  `BZ_TEST("full_scale", test_full_scale())
  `BZ_TEST("campaign", test_campaign())
  `BZ_TEST("dense_select_upset", test_dense_select_upset())
  `BZ_TEST("conv_shift_upset", test_conv_shift_upset())
  `BZ_TEST("run_pending", test_run_pending())
  `BZ_TEST("store_write_upset", test_store_write_upset())
  `BZ_TEST("bank_select_upset", test_bank_select_upset())
  `BZ_TEST("phase_upset", test_phase_upset())
  `BZ_TEST("framer_word_upset", test_framer_word_upset())
  `BZ_TEST("dec_vectors", test_dec_vectors())
  `BZ_TEST("dec_full_scale", test_dec_full_scale())
  `BZ_TEST("dec_latency", test_dec_latency())
  `BZ_TEST("dec_loads", test_dec_loads())
  `BZ_TEST("dec_enable", test_dec_enable())
  `BZ_TEST("dec_stores_same_cycle", test_dec_stores_same_cycle())
  `BZ_TEST("dec_param_upset", test_dec_param_upset())
  `BZ_TEST("dec_scrub_same_cycle", test_dec_scrub_same_cycle())
  `BZ_TEST("shape_vectors", test_shape_vectors())
  `BZ_TEST("shape_unread_upset", test_shape_unread_upset())
  `BZ_TEST("shape_stride1_upset", test_shape_stride1_upset())
  `BZ_TEST("shape_copy_upset", test_shape_copy_upset())
  `BZ_TEST("shape_refused", test_shape_refused())
  `BZ_TEST("shape_change", test_shape_change())
  `BZ_TEST("shape_latency", test_shape_latency())
  `BZ_TEST("shape_zero_load", test_shape_zero_load())
  `BZ_TEST("mask_vectors", test_mask_vectors())
  `BZ_TEST("mask_shower", test_mask_shower())
  `BZ_TEST("mask_latency", test_mask_latency())
  `BZ_TEST("mask_refused", test_mask_refused())
  `BZ_TEST("mask_copy_upset", test_mask_copy_upset())
  `BZ_TEST("mask_parity_upset", test_mask_parity_upset())
  `BZ_TEST("format_vectors", test_format_vectors())
  `BZ_TEST("half_latency", test_half_latency())
  `BZ_TEST("half_training", test_half_training())
  `BZ_TEST("link_change", test_link_change())
  `BZ_TEST("half_setup", test_half_setup())
  `BZ_TEST("format_refused", test_format_refused())
  `BZ_TEST("format_compat", test_format_compat())
  `BZ_TEST("format_copy_upset", test_format_copy_upset())
  `BZ_TEST("half_parity_upset", test_half_parity_upset())
  `BZ_TEST("hist_swaps", test_hist_swaps())
  `BZ_TEST("hist_settings", test_hist_settings())
  `BZ_TEST("hist_sources", test_hist_sources())
  `BZ_TEST("hist_reset", test_hist_reset())
  `BZ_TEST("hist_saturation", test_hist_saturation())
  `BZ_TEST("hist_word_upset", test_hist_word_upset())
  `BZ_TEST("hist_update_upset", test_hist_update_upset())
  `BZ_TEST("hist_parity_upset", test_hist_parity_upset())
  `BZ_TEST("hist_copy_upset", test_hist_copy_upset())
  `BZ_TEST("wd_frame", test_wd_frame())
  `BZ_TEST("wd_lock", test_wd_lock())
  `BZ_TEST("wd_readout", test_wd_readout())
  `BZ_TEST("wd_grid_inflight", test_wd_grid_inflight())
  `BZ_TEST("wd_readout_full", test_wd_readout_full())
  `BZ_TEST("best_latency", test_best_latency())
  `BZ_TEST("super_latency", test_super_latency())
  `BZ_TEST("payload_change", test_payload_change())
  `BZ_TEST("payload_refused", test_payload_refused())
  `BZ_TEST("payload_copy_upset", test_payload_copy_upset())
  `BZ_TEST("best_parity_upset", test_best_parity_upset())
  `BZ_TEST("super_parity_upset", test_super_parity_upset())
  `BZ_TEST("payload_compare", test_payload_compare())
  `BZ_TEST("best_vectors", test_best_vectors())
  `BZ_TEST("super_vectors", test_super_vectors())
  `BZ_TEST("wd_grid_format", test_wd_grid_format())
  `include "bz_wd_tests.svh"
`undef BZ_TEST

  // the parameter load in parts, one process for all parts
  initial begin
    int store;
    int part;
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < FullLoadParts; p++) begin
        test_names.push_back($sformatf("full_load_%s%0d", (s == EncoderStore) ? "enc" : "dec", p));
      end
    end
    wait (test_start);
    store = -1;
    part  = -1;
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < FullLoadParts; p++) begin
        if (test_name == $sformatf("full_load_%s%0d", (s == EncoderStore) ? "enc" : "dec", p)) begin
          store = s;
          part  = p;
        end
      end
    end
    if (store >= 0) begin
      test_full_load(store, part, FullLoadParts);
      if (!verdict) $fatal(1, "test %s returned without a verdict", test_name);
    end
  end

  initial begin
    bit known;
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
    test_start = 1'b0;
    void'($value$plusargs("SEED=%d", seed));
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST given");
    env = new(vif, seed);

    // power-on reset as a falling edge before the first clock edge
    #1ps;
    known = 1'b0;
    foreach (test_names[i]) known |= test_names[i] == test_name;
    if (!known) $fatal(1, "unknown test %s", test_name);
    vif.rst_n = 1'b0;
    fork
      env.run();
    join_none
    test_start = 1'b1;
  end

endmodule
