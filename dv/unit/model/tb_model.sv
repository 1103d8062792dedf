module tb_model;

  import bz_pkg::*;
  import bz_model_pkg::*;

  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned MinFrames = 200;

  logic clk;
  int unsigned cycles;
  int errors = 0;
  int checks = 0;

  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: %s", message);
    end
  endfunction

  // catalogue check values for ascii "123456789"
  task automatic check_crc();
    byte unsigned text[$];
    ro_word_queue_t record;
    bit [15:0] residue;
    for (int i = 0; i < 9; i++) text.push_back(byte'("1") + byte'(i));
    check(bz_model_crc::crc8_bytes(text) == 8'hF4, "crc-8 check value");
    check(bz_model_crc::crc16_bytes(text) == 16'h29B1, "crc-16 check value");

    // a record with its crc appended leaves a zero remainder
    record  = bz_record_builder::short_record(RecEmpty, 24'h123456);
    residue = Crc16Init;
    foreach (record[w])
      for (int j = 31; j >= 0; j--) residue = bz_model_crc::crc16_bit(residue, record[w][j]);
    check(residue == 16'h0000, "crc-16 remainder of a short record");
    check(record[0] == 32'hE012_3456, $sformatf("empty record header %h", record[0]));
  endtask

  task automatic check_fast_commands();
    bit [3:0] code;
    fc_status_e status;
    bit [7:0] word;
    check(bz_fc_codec::encode(4'd0) == 8'h00, "idle codeword");
    check(bz_fc_codec::encode(4'd1) == 8'h0F, $sformatf(
          "accept codeword %h", bz_fc_codec::encode(4'd1)));
    check(bz_fc_codec::encode(4'd2) == 8'h33, $sformatf(
          "crossing reset codeword %h", bz_fc_codec::encode(4'd2)));
    for (int value = 0; value < 16; value++) begin
      word = bz_fc_codec::encode(4'(value));
      check(^word == 1'b0, "even parity");
      status = bz_fc_codec::decode(word, code);
      check(status == FcGood && code == 4'(value), $sformatf("decode %h", word));
      for (int i = 0; i < 8; i++) begin
        status = bz_fc_codec::decode(word ^ (8'd1 << i), code);
        check(status == FcSingle && code == 4'(value), $sformatf(
              "single error %0d bit %0d", value, i));
        for (int j = i + 1; j < 8; j++) begin
          status = bz_fc_codec::decode(word ^ (8'd1 << i) ^ (8'd1 << j), code);
          check(status == FcDouble, $sformatf("double error %0d bits %0d %0d", value, i, j));
        end
      end
    end
  endtask

  // every case set: the tuned shifts, all shifts at 0 and uneven shifts
  task automatic check_vectors(string suffix);
    bz_model_params params = new();
    bz_cfg_t cfg = bz_model_params::default_cfg();
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    frame_vector_t raws[$];
    string dir = cases_dir();
    int frame_count;
    int compared = 0;

    if (!params.load_hex({dir, "/params.hex"})) $fatal(1, "params.hex incomplete");
    frame_count = bz_model_params::load_settings({dir, "/settings", suffix, ".txt"}, cfg);
    if (load_frames({dir, "/frames.hex"}, frames) != frame_count) $fatal(1, "frames.hex count");
    if (load_expected({dir, "/expected", suffix, ".txt"}, cases) != frame_count)
      $fatal(1, "expected%s.txt count", suffix);
    if (load_raw({dir, "/raw.hex"}, raws) != frame_count) $fatal(1, "raw.hex count");
    if (frame_count < MinFrames) $fatal(1, "only %0d frames", frame_count);

    foreach (frames[n]) begin
      bz_enc_result res = bz_encoder_model::encode(params, cfg, frames[n]);
      trig_frame_t  frame;
      @(posedge clk);
      for (int k = 0; k < NumLatents; k++)
      check(res.latent[k] == cases[n].latent[k], $sformatf(
            "set%s frame %0d latent %0d: %0d expected %0d",
            suffix,
            n,
            k,
            res.latent[k],
            cases[n].latent[k]
            ));
      check(res.score == cases[n].score, $sformatf(
            "set%s frame %0d score %0d expected %0d", suffix, n, res.score, cases[n].score));
      check(res.anomaly == cases[n].anomaly, $sformatf(
            "set%s frame %0d anomaly %b expected %b", suffix, n, res.anomaly, cases[n].anomaly));
      check(res.esum_raw == cases[n].esum_raw, $sformatf(
            "set%s frame %0d esum raw %0d", suffix, n, res.esum_raw));
      check(res.esum == cases[n].esum, $sformatf("set%s frame %0d esum %0d", suffix, n, res.esum));
      check(res.raw_vector() == raws[n], $sformatf("frame %0d raw values", n));
      frame = bz_trig_builder::data_frame(8'(n), res.anomaly, res.latent_bits(), 10'(res.esum),
                                          1'b0, 1'b0);
      check(frame == cases[n].frame, $sformatf(
            "set%s frame %0d trigger frame %h expected %h", suffix, n, frame, cases[n].frame));
      compared++;
    end
    check(compared == frame_count, "every vector compared");
    $display("vectors compared in set%s: %0d", suffix, compared);
  endtask

  // crossing wrap, counter resets, training and lock timing of fast commands
  task automatic check_chain();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_slot_out out;
    bz_slot_in in;
    bz_prbs7 prbs = new();
    bit [95:0] payload;
    params.draw(7);
    chain = new(params);
    chain.cfg = bz_model_params::draw_cfg();
    chain.cfg.period_len = 12'd9;
    chain.cfg.align_len = 8'd2;
    chain.cfg.prbs_len = 16'd3;
    chain.note_run(0, 1'b1);
    for (int s = 0; s < 40; s++) begin
      in = new();
      for (int q = 0; q < WordsPerFrame; q++) begin
        in.valid[q] = (s != 5);
        in.first[q] = (q == 0);
        in.data[q]  = '0;
      end
      if (s == 14) begin
        in.fc_bytes.push_back(bz_fc_codec::encode(FcLinkReset) ^ 8'h40);
        in.fc_phases.push_back(3);
      end
      if (s == 20) begin
        in.fc_bytes.push_back(8'h03);
        in.fc_phases.push_back(0);
        in.fc_bytes.push_back(bz_fc_codec::encode(FcCrossingReset));
        in.fc_phases.push_back(2);
      end
      out = chain.step(in);
      @(posedge clk);
      if (s <= 20)
        check(out.crossing == 12'(s % 10), $sformatf("slot %0d crossing %0d", s, out.crossing));
      if (s <= 20)
        check(out.period == 16'(s / 10), $sformatf("slot %0d period %0d", s, out.period));
      if (s == 21) check(out.crossing == 0 && out.period == 2, "crossing reset at slot 21");
      if (s == 22) check(out.crossing == 1 && out.period == 2, "count after crossing reset");
      check(out.present == (s != 5), $sformatf("slot %0d presence", s));
      if (s == 5)
        check(out.frame_no_throttle[127:116] == {TrigHeaderControl, 8'd5, CtrlIdle}, "idle frame");
      if (s == 15 || s == 16) begin
        check(
            out.frame_no_throttle[127:126] == TrigHeaderControl &&
              out.frame_no_throttle[117:116] == CtrlAlign &&
              out.frame_no_throttle[115:20] == AlignPayload,
            $sformatf("slot %0d alignment", s));
      end
      if (s >= 17 && s <= 19) begin
        payload = prbs.next_payload();
        check(
            out.frame_no_throttle[117:116] == CtrlPrbs && out.frame_no_throttle[115:20] == payload,
            $sformatf("slot %0d prbs", s));
      end
      if (s == 20 || s == 4)
        check(out.frame_no_throttle[127:126] == TrigHeaderData, $sformatf("slot %0d data", s));
    end

    // the first prbs bits from seed 7f are 0, 0, 0, 0, 0, 0, 1
    check(chain.history[17].frame_no_throttle[115:109] == 7'b0000001, "prbs-7 first bits");
    check(chain.counts[CntFcCorrected] == 1, "corrected link reset counted");
    check(chain.counts[CntFcReplaced] == 1, "replaced byte counted");
    check(chain.counts[CntFramingErrors] == 1, "framing error counted");
    check(chain.counts[CntTrainingFrames] == 5, "training frames counted");
    check(chain.counts[CntLinkResets] == 1, "link reset counted");
  endtask

  // occupancy, drops and record order with a stalled link
  task automatic check_readout();
    bz_readout_model readout = new();
    bz_slot_out target = new();
    longint cycle;
    int sent = 0;
    target.present = 1'b1;
    target.crossing = 12'h123;
    target.period = 16'h0005;
    target.raw = '0;

    // twelve accepts in a row, link stalled: eight stored, four dropped on the eighth
    for (longint s = 100; s < 112; s++) begin
      readout.accept(s, target);
      readout.note_slot(s);
    end
    check(readout.counts[CntDroppedAccepts] == 4, "drops with a full derandomizer");
    check(readout.stream.size() == 12, "records expected");
    check(readout.entries[7].drops == 4, "drops counted on the youngest entry");
    for (int i = 0; i < 12; i++) begin
      check(readout.stream[i].event_number == 24'(i), "event order");
      check(readout.stream[i].kind == ((i < 8) ? RecData : RecEmpty), "record kinds");
    end
    check(readout.full_log[108] && !readout.full_log[107],
          "full from the cycle after the eighth decision");

    // release the link: the first entry frees on its word 25
    cycle = slot_cycle(112, 0);
    for (int w = 0; w < 27; w++) begin
      ro_word_t expected = readout.stream[0].words[w];
      void'(readout.transfer(cycle, expected, w == 0, w == 26));
      if (w == 25)
        check(readout.in_use(cycle) == 8 && readout.in_use(cycle + 1) == 7,
              "entry free after word 25");
      cycle++;
      sent++;
    end
    check(readout.errors == 0, readout.last_error);
    check(readout.stream[0].words[1] == {12'h123, 3'd5, 17'd0}, "tag word");
    check(sent == 27, "one record sent");
  endtask

  // reset values, refusals and parameter load and readback as software sees them
  task automatic check_registers();
    bz_model_params store = new();
    bz_reg_model regs = new(store);
    bit [7:0] data[$];
    bit [7:0] none[$];
    bit [7:0] expected_reset[bit [7:0]];
    expected_reset = '{
        8'h00: 8'hB2,
        8'h01: 8'h09,
        8'h02: 8'h00,
        8'h03: 8'h00,
        8'h08: 8'd64,
        8'h09: 8'd8,
        8'h0A: 8'd8,
        8'h0B: 8'd10,
        8'h0C: 8'd12,
        8'h0D: 8'd4,
        8'h0E: 8'd16,
        8'h0F: 8'd0,
        8'h10: 8'hFF,
        8'h11: 8'h0F,
        8'h06: 8'h00,
        8'h07: 8'h00,
        8'h12: 8'd6,
        8'h13: 8'd8,
        8'h4C: 8'h00,
        8'h50: 8'h00,
        8'h51: 8'h00,
        8'h52: 8'hFF,
        8'h53: 8'h07,
        8'h54: 8'h00,
        8'h5B: 8'h00,
        8'hF4: 8'h00
    };
    foreach (expected_reset[address]) begin
      regs.i2c_write(address, none);
      regs.i2c_read(1, data);
      check(
          data[0] == expected_reset[address], $sformatf(
          "register %h reads %h after reset, expected %h", address, data[0], expected_reset[address]
          ));
    end

    // latency outside 32 to 250 is refused in every state
    regs.i2c_write(RegLatency, '{8'd31});
    check(regs.cfg.latency == 8'd64, "latency 31 refused");
    check(regs.counts[CntRefusedWrites] == 1, "refusal counted");
    check(regs.sticky[StickyRefused] && regs.sticky[StickyLatencyRefused], "refusal flags");
    regs.i2c_write(RegSticky1, '{8'h0C});
    check(regs.sticky == '0, "flags cleared by writing one");
    regs.i2c_write(RegLatency, '{8'd250});
    check(regs.cfg.latency == 8'd250, "latency 250 taken");

    // two words loaded in one transfer, the pointer returns to the low byte of PARAM_DATA
    regs.i2c_write(RegParamAddr, '{8'h24, 8'h09, 8'h34, 8'h12, 8'h78, 8'h56});
    check(store.words[2340] == 16'h1234 && store.words[2341] == 16'h5678, "two loads");
    check(regs.param_addr == 12'd2342, "PARAM_ADDR after two loads");
    regs.i2c_write(RegParamAddr, '{8'h24, 8'h09});
    regs.i2c_read(4, data);
    check(data[0] == 8'h34 && data[1] == 8'h12 && data[2] == 8'h78 && data[3] == 8'h56,
          "readback of two words");

    // loads past the last word and in the run state are refused
    regs.i2c_write(RegParamAddr, '{8'h65, 8'h09, 8'hAA, 8'hBB});
    check(regs.param_addr == 12'd2405 && regs.counts[CntRefusedWrites] == 2, "load past the map");
    regs.i2c_write(RegCtrl, '{8'h01});
    regs.enter_run();
    regs.i2c_write(RegParamAddr, '{8'h00, 8'h00, 8'h11, 8'h22});
    check(store.words[0] == 16'h0000 && regs.counts[CntRefusedWrites] == 3, "load in run state");
    regs.i2c_write(RegActShift, '{8'd3});
    check(regs.cfg.act_shift == 5'd8 && regs.counts[CntRefusedWrites] == 4, "setting in run state");
    regs.i2c_write(RegCtrl, '{8'h02});
    check(!regs.cfg.run && regs.counts[CntRefusedWrites] == 0, "clear and back to configuration");
  endtask

  // both parameter ranges, the new settings, STATUS, the sticky bytes and the decoder events
  task automatic check_decoder_registers();
    bz_model_params store = new();
    bz_reg_model regs = new(store);
    bit [7:0] data[$];
    bit [7:0] none[$];

    // decoder words at 4096 to 6348, the last one then the pointer moves on to 6349
    regs.i2c_write(RegParamAddr, '{8'h00, 8'h10, 8'h34, 8'h12, 8'h78, 8'h56});
    check(store.dec_words[0] == 16'h1234 && store.dec_words[1] == 16'h5678, "decoder loads");
    check(regs.param_addr == 13'd4098, "PARAM_ADDR after decoder loads");
    regs.i2c_write(RegParamAddr, '{8'hCC, 8'h18, 8'hCD, 8'hAB, 8'h01, 8'h00});
    check(store.dec_words[DecParamWords-1] == 16'hABCD, "last decoder word loaded");
    check(regs.param_addr == 13'd6349 && regs.counts[CntRefusedWrites] == 1,
          "load past the decoder map refused");
    check(store.rthr(1) == 64'hCD_0000, $sformatf("RTHR[1] from the low byte: %h", store.rthr(1)));

    // the gap between the maps refuses loads and reads back zero
    regs.i2c_write(RegParamAddr, '{8'h45, 8'h09, 8'h11, 8'h22});
    check(regs.param_addr == 13'd2373 && regs.counts[CntRefusedWrites] == 2, "load at 2373");
    regs.i2c_write(RegParamAddr, '{8'hFF, 8'h0F, 8'h11, 8'h22});
    check(regs.counts[CntRefusedWrites] == 3, "load at 4095");
    regs.i2c_write(RegParamAddr, '{8'hFF, 8'h1F});
    regs.i2c_read(4, data);
    check(data[0] == 0 && data[1] == 0, "readback of 8191 is zero");
    check(regs.param_addr == 13'd1, $sformatf("PARAM_ADDR wraps through 0: %0d", regs.param_addr));
    regs.i2c_write(RegParamAddr, '{8'hFF, 8'h0F});
    regs.i2c_read(6, data);
    check({data[1], data[0]} == 16'h0000 && {data[3], data[2]} == 16'h1234 &&
            {data[5], data[4]} == 16'h5678, "readback from 4095 across into the decoder map");
    regs.i2c_write(RegParamAddr, none);
    regs.i2c_read(2, data);
    check({data[1], data[0]} == 16'h1002, "PARAM_ADDR reads 13 bits");

    // the new settings, the decoder follows ANOMALY_MODE
    regs.i2c_write(RegAnomalyMode, '{8'hF6});
    check(regs.cfg.anomaly_mode == 4'h6 && decoder_enabled(regs.cfg), "ANOMALY_MODE bits 3:0");
    regs.i2c_write(RegDecDenseShift, '{8'hE3, 8'hE4});
    check(regs.cfg.dec_dense_shift == 5'd3 && regs.cfg.dec_conv_shift == 5'd4, "decoder shifts");
    regs.i2c_write(RegAnomalyMode, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h06, "ANOMALY_MODE reads back");
    regs.i2c_write(RegStatus, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h40, $sformatf("STATUS %h with the decoder enabled, not swept", data[0]));
    regs.i2c_write(RegCtrl, '{8'h01});
    regs.enter_run();
    regs.i2c_write(RegStatus, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'hC2, $sformatf("STATUS %h in the run state", data[0]));
    regs.i2c_write(RegAnomalyMode, '{8'h00});
    regs.i2c_write(RegDecConvShift, '{8'd1});
    regs.i2c_write(RegParamAddr, '{8'h00, 8'h10, 8'h00, 8'h00});
    check(regs.cfg.anomaly_mode == 4'h6 && regs.cfg.dec_conv_shift == 5'd4 &&
            store.dec_words[0] == 16'h1234 && regs.counts[CntRefusedWrites] == 6,
          "decoder settings and loads refused in the run state");
    regs.i2c_write(RegCtrl, '{8'h00});
    regs.i2c_write(RegAnomalyMode, '{8'h00});
    regs.i2c_write(RegStatus, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h00, $sformatf("STATUS %h with the decoder disabled", data[0]));

    // decoder events count only while the decoder is enabled
    regs.golden_error(DecParamSpaceBase + 7, 1'b1);
    regs.parity_hit(1'b1);
    regs.golden_error(2000, 1'b1);
    check(regs.counts[CntDecGoldenUncorrectable] == 0 && regs.counts[CntDecParityHits] == 0 &&
            regs.dec_bad_addr == 0 && regs.counts[CntGoldenUncorrectable] == 1 &&
            regs.bad_addr == 16'h87D0, "decoder events while disabled");
    regs.i2c_write(RegAnomalyMode, '{8'h0D});
    regs.golden_error(DecParamSpaceBase + 2252, 1'b1);
    regs.golden_error(DecParamSpaceBase + 3, 1'b0);
    regs.parity_hit(1'b1);
    check(regs.counts[CntDecGoldenUncorrectable] == 1 && regs.counts[CntDecGoldenCorrected] == 1 &&
            regs.counts[CntDecParityHits] == 1 && regs.counts[CntParityHits] == 0,
          "decoder events while enabled");
    regs.i2c_write(RegCounterBase + 2 * CntDecParityHits, none);
    regs.i2c_read(2, data);
    check({data[1], data[0]} == 16'd1, "counter 21 at 0x4A");
    regs.i2c_write(RegDecBadAddr, none);
    regs.i2c_read(2, data);
    check({data[1], data[0]} == 16'h98CC, $sformatf("DEC_BAD_ADDR %h%h", data[1], data[0]));

    // sticky flags 8 to 15 in STICKY1, flag 16 in STICKY2
    regs.i2c_write(RegSticky0, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h04, $sformatf("STICKY0 %h", data[0]));
    regs.i2c_write(RegSticky1, none);
    regs.i2c_read(3, data);
    check(data[0] == 8'hC4 && data[1] == 8'h0D && data[2] == 8'h01, $sformatf(
          "STICKY1 %h and STICKY2 %h", data[0], data[2]));
    regs.i2c_write(RegSticky2, '{8'h01});
    check(regs.sticky == 17'h0C404, $sformatf("STICKY2 cleared alone: %h", regs.sticky));
    regs.i2c_write(RegSticky1, '{8'h80});
    check(regs.sticky == 17'h04404, $sformatf("STICKY1 bit 7 clears flag 15: %h", regs.sticky));
  endtask

  // the SV decoder against the NumPy decoder, every value of every frame and mode
  task automatic check_decoder_vectors(string suffix, string words);
    bz_model_params params = new();
    bz_cfg_t cfg = bz_model_params::default_cfg();
    bz_model_frame frames[$];
    bz_dec_expect cases[$];
    string dir = cases_dir();
    int frame_count;
    int compared = 0;
    string set = (suffix == "_full") ? "" : suffix;

    if (!params.load_hex({dir, "/params.hex"})) $fatal(1, "params.hex incomplete");
    if (!params.load_dec_hex({dir, "/", words})) $fatal(1, "%s incomplete", words);
    frame_count = bz_model_params::load_settings({dir, "/settings", set, ".txt"}, cfg);
    if (bz_model_params::load_settings({dir, "/settings_dec.txt"}, cfg) != frame_count)
      $fatal(1, "settings_dec.txt frame count");
    if (load_frames({dir, "/frames.hex"}, frames) != frame_count) $fatal(1, "frames.hex count");
    if (load_dec_expected({dir, "/expected_dec", suffix, ".txt"}, cases) != frame_count)
      $fatal(1, "expected_dec%s.txt unreadable or short", suffix);
    if (frame_count < MinFrames) $fatal(1, "only %0d frames", frame_count);

    foreach (frames[n]) begin
      bz_enc_result res;
      @(posedge clk);
      for (int mode = 0; mode < 16; mode++) begin
        bit [NumThresholds-1:0] expected;
        cfg.anomaly_mode = 4'(mode);
        res = bz_encoder_model::encode(params, cfg, frames[n]);
        for (int t = 0; t < NumThresholds; t++) expected[t] = cases[n].anomaly[(mode>>(2*t))%4][t];
        check(res.anomaly == expected, $sformatf(
              "dec%s frame %0d mode %h anomaly %b expected %b", suffix, n, mode, res.anomaly,
              expected));
      end
      for (int c = 0; c < NumChannels; c++) begin
        check(res.recon_grid[c] == cases[n].grid[c], $sformatf(
              "dec%s frame %0d x' %0d: %0d expected %0d", suffix, n, c, res.recon_grid[c],
              cases[n].grid[c]));
      end
      check(res.err == cases[n].err, $sformatf(
            "dec%s frame %0d err %0d expected %0d", suffix, n, res.err, cases[n].err));
      check(res.distance == cases[n].distance, $sformatf(
            "dec%s frame %0d distance %b expected %b", suffix, n, res.distance, cases[n].distance));
      check(res.recon == cases[n].recon, $sformatf(
            "dec%s frame %0d recon %b expected %b", suffix, n, res.recon, cases[n].recon));
      compared++;
    end
    check(compared == frame_count, "every decoder vector compared");
    $display("decoder vectors compared in dec%s: %0d", suffix, compared);
  endtask

  // draw_decoder() with draw() and the reset decoder shifts keeps h' and x' mostly in range
  task automatic check_drawn_decoder();
    bz_model_params params = new();
    bz_cfg_t cfg = bz_model_params::draw_cfg();
    bz_model_frame frames[$];
    string dir = cases_dir();
    int hidden_clamped = 0;
    int grid_clamped = 0;
    int recon_set[NumThresholds] = '{0, 0};
    int values = 0;
    params.draw(7);
    params.draw_decoder(8);
    void'(load_frames({dir, "/frames.hex"}, frames));
    check(cfg.dec_dense_shift == 5'd6 && cfg.dec_conv_shift == 5'd8 && cfg.anomaly_mode == 0,
          "draw_cfg keeps the decoder reset values");
    foreach (frames[n]) begin
      bz_enc_result res = bz_encoder_model::encode(params, cfg, frames[n]);
      foreach (res.hidden[i]) hidden_clamped += int'(res.hidden[i] == 0 || res.hidden[i] == 255);
      foreach (res.recon_grid[i])
        grid_clamped += int'(res.recon_grid[i] == 0 || res.recon_grid[i] == 255);
      for (int t = 0; t < NumThresholds; t++) recon_set[t] += int'(res.recon[t]);
      check(res.anomaly == res.distance, "mode 0 gives the distance bits");
      values++;
    end
    $display("drawn decoder: h' clamped %0d of %0d, x' clamped %0d of %0d, recon %0d, %0d of %0d",
             hidden_clamped, values * DenseInputs, grid_clamped, values * NumChannels, recon_set[0],
             recon_set[1], values);
    check(hidden_clamped * 10 < values * DenseInputs, "h' mostly inside 0 to 255");
    check(grid_clamped * 10 < values * NumChannels, "x' mostly inside 0 to 255");
    check(params.copy().dec_words == params.dec_words, "copy() takes the decoder words");
  endtask

  // a shape set against NumPy: latents, score, distance bits, esum, grid, err and the
  // anomaly bits of every mode, with random step-0 dense words at stride 1
  task automatic check_shape_vectors(string name);
    bz_model_params params = new();
    bz_cfg_t cfg = bz_model_params::default_cfg();
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    bz_dec_expect dec_cases[$];
    string dir = cases_dir();
    int frame_count;
    int compared = 0;

    if (!params.load_hex({dir, "/params_", name, ".hex"})) $fatal(1, "params_%s.hex", name);
    if (!params.load_dec_hex({dir, "/dec_params_", name, ".hex"}))
      $fatal(1, "dec_params_%s.hex", name);
    frame_count = bz_model_params::load_settings({dir, "/settings_", name, ".txt"}, cfg);
    if (load_frames({dir, "/frames_", name, ".hex"}, frames) != frame_count ||
        load_expected({dir, "/expected_", name, ".txt"}, cases) != frame_count ||
        load_dec_expected({dir, "/expected_dec_", name, ".txt"}, dec_cases) != frame_count)
      $fatal(1, "shape set %s does not match its frame count %0d", name, frame_count);
    if (frame_count < 100) $fatal(1, "shape set %s has %0d frames", name, frame_count);
    check(cfg.shape != ShapeReset && decoder_enabled(cfg), {"shape and mode of set ", name});

    foreach (frames[n]) begin
      bz_enc_result res = bz_encoder_model::encode(params, cfg, frames[n]);
      trig_frame_t frame;
      bit [NumThresholds-1:0] anomaly;
      @(posedge clk);
      for (int k = 0; k < NumLatents; k++)
      check(res.latent[k] == cases[n].latent[k], $sformatf(
            "%s frame %0d latent %0d: %0d expected %0d", name, n, k, res.latent[k],
            cases[n].latent[k]));
      check(res.score == cases[n].score, $sformatf(
            "%s frame %0d score %0d expected %0d", name, n, res.score, cases[n].score));
      check(res.distance == cases[n].anomaly, $sformatf("%s frame %0d distance bits", name, n));
      check(res.esum == cases[n].esum, $sformatf("%s frame %0d esum", name, n));
      frame = bz_trig_builder::data_frame(8'(n), res.distance, res.latent_bits(), 10'(res.esum),
                                          1'b0, 1'b0);
      check(frame == cases[n].frame, $sformatf("%s frame %0d trigger frame", name, n));
      for (int c = 0; c < NumChannels; c++)
      check(res.recon_grid[c] == dec_cases[n].grid[c], $sformatf(
            "%s frame %0d x' %0d: %0d expected %0d", name, n, c, res.recon_grid[c],
            dec_cases[n].grid[c]));
      check(res.err == dec_cases[n].err, $sformatf(
            "%s frame %0d err %0d expected %0d", name, n, res.err, dec_cases[n].err));
      for (int t = 0; t < NumThresholds; t++)
        anomaly[t] = dec_cases[n].anomaly[cfg.anomaly_mode[t]][t];
      check(res.anomaly == anomaly, $sformatf(
            "%s frame %0d anomaly %b expected %b", name, n, res.anomaly, anomaly));
      if (!cfg.shape.conv_stride) begin
        for (int c = 0; c < NumChannels; c++)
          check(res.a[c] > 0, $sformatf("%s frame %0d activation %0d is 0", name, n, c));
      end
      compared++;
    end
    check(compared == frame_count, "every shape vector compared");
    $display("shape vectors compared in %s (SHAPE %h): %0d", name, 16'(cfg.shape), compared);
  endtask

  // capture that passes the sample through: PED 0, GAIN 1, ZS 0, SCALE 1 and ACT_SHIFT 4
  function automatic bz_model_params plain_capture();
    bz_model_params params = new();
    for (int c = 0; c < NumChannels; c++) params.words[ParamGainBase+c] = 16'd256;
    params.words[ParamScaleAddr] = 16'd1;
    return params;
  endfunction

  function automatic bz_model_frame flat_frame(int value);
    bz_model_frame frame = new();
    foreach (frame.x[c]) frame.x[c] = sample_t'(value);
    return frame;
  endfunction

  // Stride 1 by hand. Every activation 80, filter 0 all +1, bias 0 and shift 3 give 90 at
  // every centre; step 0 (lane 6 would read rows -1 to 1 and give 60) is 0.
  task automatic check_stride1_geometry();
    bz_model_params params = plain_capture();
    bz_cfg_t cfg = bz_model_params::default_cfg();
    bz_model_frame frame = new();
    bz_enc_result res;
    int outputs;
    cfg.act_shift = 5'd4;
    cfg.conv_shift = 5'd3;
    cfg.dense_shift = 5'd7;
    cfg.shape = make_shape(1, 1, 16, 8);
    for (int i = 0; i < 9; i++) params.words[ParamConvWeightBase+i] = 16'd1;
    for (int n = 0; n < DenseInputs; n++) params.words[ParamDenseWeightBase+n] = 16'd1;
    res = bz_encoder_model::encode(params, cfg, flat_frame(80));
    outputs = 0;
    foreach (res.h[n]) begin
      int lane = 4 * (n / 16) + n % 4;
      int step = (n / 4) % 4;
      bit used = step != 0 && lane < 12;
      check(res.a[n%64] == 80, "activation 80");
      check(res.h[n] == (used ? 90 : 0), $sformatf("stride 1: h[%0d] is %0d", n, res.h[n]));
      outputs += int'(res.h[n] != 0);
    end
    check(outputs == 36, $sformatf("stride 1, one filter: %0d outputs, 36 expected", outputs));
    check(res.h[18] == 0, "step 0 lane 6 forced to 0");
    check(res.latent[0] == 25, $sformatf("latent 0 of 36 x 90: %0d", res.latent[0]));

    // an upset of +64 in the step-0 word DW[0][18] changes nothing
    params.words[ParamDenseWeightBase+18] = 16'd65;
    res = bz_encoder_model::encode(params, cfg, flat_frame(80));
    check(res.latent[0] == 25, "step-0 dense word not used");
    check(!shape_word_read(cfg.shape, 1'b0, 0, ParamDenseWeightBase + 18),
          "step-0 dense word not read");
    check(shape_word_read(cfg.shape, 1'b0, 0, ParamDenseWeightBase + 22) &&
            shape_word_steps(cfg.shape, 1'b0, 0, ParamDenseWeightBase + 22) == 4'b0010,
          "DW[0][22] read in step 1");

    // Distinct activations 8r + c + 1, filter 0 the centre tap and filter 1 twice the
    // centre tap, shift 0: lane l of step q holds A at row 2q - 1 + (l mod 12) div 6 and
    // column l mod 6 + 1, times 1 for l < 12 and 2 for 12 <= l < 24.
    cfg.shape = make_shape(1, 2, 16, 8);
    cfg.conv_shift = 5'd0;
    for (int i = 0; i < 18; i++) params.words[ParamConvWeightBase+i] = 16'd0;
    params.words[ParamConvWeightBase+4] = 16'd1;
    params.words[ParamConvWeightBase+9+4] = 16'd2;
    for (int c = 0; c < NumChannels; c++) frame.x[c] = sample_t'(c + 1);
    res = bz_encoder_model::encode(params, cfg, frame);
    for (int n = 0; n < DenseInputs; n++) begin
      int lane = 4 * (n / 16) + n % 4;
      int step = (n / 4) % 4;
      longint expected = 0;
      if (step != 0 && lane < 24) begin
        int row = 2 * step - 1 + (lane % 12) / 6;
        int col = lane % 6 + 1;
        expected = (1 + lane / 12) * (GridSize * row + col + 1);
      end
      check(res.h[n] == expected, $sformatf(
            "stride 1 geometry: h[%0d] is %0d, expected %0d", n, res.h[n], expected));
    end
    check(res.h[16*3+4*1+0] == 2 * 10, "filter 1 centre (1, 1) at g = 3, step 1");
    check(res.h[16*2+4*3+3] == 55, "filter 0 centre (6, 6) at g = 2, step 3, p = 3");

    // stride 2 with two filters keeps the padded windows of filters 0 and 1 only
    cfg.shape = make_shape(2, 2, 16, 8);
    res = bz_encoder_model::encode(params, cfg, frame);
    for (int n = 0; n < DenseInputs; n++) begin
      int f = n / 16;
      int i = (n / 4) % 4;
      int j = n % 4;
      longint expected = (f < 2) ? (f + 1) * (GridSize * 2 * i + 2 * j + 1) : 0;
      check(res.h[n] == expected, $sformatf("stride 2 two filters: h[%0d] is %0d", n, res.h[n]));
    end
  endtask

  // latents from K on, decoder filters from D on, and words the shape does not read
  task automatic check_shape_masking();
    bz_model_params params = new();
    bz_model_params noisy;
    bz_cfg_t cfg = bz_model_params::draw_cfg();
    bz_model_frame frames[$];
    bz_model_rng rng = new(31);
    string dir = cases_dir();
    int unread;
    params.draw(11);
    params.draw_decoder(12);
    void'(load_frames({dir, "/frames.hex"}, frames));
    cfg.anomaly_mode = 4'h5;
    cfg.shape = make_shape(2, 5, 6, 3);
    for (int k = 6; k < NumLatents; k++) params.words[ParamDenseBiasBase+k] = 16'h4000;

    // unread words of both stores filled at random, the result is the same
    noisy = params.copy();
    unread = 0;
    foreach (noisy.words[address]) begin
      if (!shape_word_read(cfg.shape, 1'b1, 0, address)) begin
        noisy.words[address] = 16'(rng.next());
        unread++;
      end
    end
    foreach (noisy.dec_words[index]) begin
      if (!shape_word_read(cfg.shape, 1'b1, 1, index)) begin
        noisy.dec_words[index] = 16'(rng.next());
        unread++;
      end
    end
    // 3 x 9 + 3 conv words, 10 x 128 + 6 x 48 dense weights, 3 x 10 DB/MEAN/IV, and in the
    // decoder 80 x 16 + 48 x 10 EW, 80 EB and 5 x 9 TW
    check(unread == 30 + 1280 + 288 + 30 + 1280 + 480 + 80 + 45, $sformatf(
          "unread words of shape F 5, K 6, D 3: %0d", unread));
    for (int n = 0; n < 40; n++) begin
      bz_enc_result res = bz_encoder_model::encode(params, cfg, frames[n]);
      bz_enc_result other = bz_encoder_model::encode(noisy, cfg, frames[n]);
      longint score = 0;
      @(posedge clk);
      for (int k = 0; k < NumLatents; k++) begin
        if (k >= 6) check(res.latent[k] == 0, $sformatf("frame %0d latent %0d is 0", n, k));
        else score += params.iv(k) * (res.latent[k] - params.mean(k)) ** 2;
      end
      check(res.score == score, $sformatf("frame %0d score over six latents", n));
      for (int i = 48; i < DenseInputs; i++) check(res.hidden[i] == 0, "h' of filters from D on");
      for (int i = 80; i < DenseInputs; i++) check(res.h[i] == 0, "h of filters from F on");
      check(res.latent_bits() == other.latent_bits() && res.score == other.score &&
              res.recon_grid == other.recon_grid && res.err == other.err &&
              res.anomaly == other.anomaly, $sformatf("frame %0d depends on an unread word", n));
    end
  endtask

  // words read by a shape, the parity hits they count and the SHAPE register
  task automatic check_shape_registers();
    bz_model_params store = new();
    bz_reg_model regs = new(store);
    bit [7:0] data[$];
    bit [7:0] none[$];
    bz_shape_t shape;

    regs.i2c_write(RegShape, none);
    regs.i2c_read(2, data);
    check({data[1], data[0]} == 16'h07FF, $sformatf("SHAPE reset %h%h", data[1], data[0]));
    check(make_shape(2, 8, 16, 8) == ShapeReset, "make_shape of the reset shape");

    // legal shapes are taken at the high byte, bit 15 ignored and read 0
    regs.i2c_write(RegShape, '{8'h21, 8'hE2});
    check(regs.cfg.shape == 15'h6221, $sformatf("SHAPE %h after 0xE221", regs.cfg.shape));
    regs.i2c_write(RegShape, none);
    regs.i2c_read(2, data);
    check({data[1], data[0]} == 16'h6221, "SHAPE reads 15 bits");
    regs.i2c_write(RegShape, '{8'h71});
    check(regs.cfg.shape == 15'h6221, "low byte alone stages");
    regs.i2c_write(RegShape, '{8'h21, 8'h02});
    check(regs.cfg.shape == 15'h0221 && regs.counts[CntRefusedWrites] == 0,
          "SHAPE 0x0221 of the previous register map");

    // stride 1 with three to eight filters refused in the configuration state
    for (int filters = 3; filters <= 8; filters++) begin
      shape = make_shape(1, filters, 4, 2);
      regs.i2c_write(RegShape, {8'(16'(shape)), 8'(16'(shape) >> 8)});
      check(regs.cfg.shape == 15'h0221, $sformatf("stride 1, %0d filters refused", filters));
      check(regs.counts[CntRefusedWrites] == filters - 2, "refusal counted once");
    end
    check(regs.sticky[StickyRefused] && regs.sticky[StickyShapeRefused] &&
            !regs.sticky[StickyLatencyRefused], "REFUSED and SHAPE_REFUSED");
    regs.i2c_write(RegSticky2, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h02, $sformatf("STICKY2 %h with SHAPE_REFUSED", data[0]));
    regs.i2c_write(RegSticky2, '{8'h02});
    check(!regs.sticky[StickyShapeRefused] && regs.sticky[StickyRefused], "SHAPE_REFUSED cleared");
    regs.i2c_write(RegShape, {8'(16'(make_shape(1, 2, 16, 8))), 8'h07});
    check(regs.cfg.shape == make_shape(1, 2, 16, 8), "stride 1 with two filters taken");
    check(regs.counts[CntRefusedWrites] == 6, "legal shape not counted");

    // formats: LATENT_BITS 5 to 7 and K x W past the field refused, once per write
    regs.i2c_write(RegShape, '{8'h1B, 8'hFC});
    check(regs.cfg.shape == make_shape(1, 2, 16, 8) && regs.counts[CntRefusedWrites] == 7,
          "0xFC1B refused for LATENT_BITS 7");
    regs.i2c_write(RegShape, {8'(16'(make_format_shape(2, 8, 16, 8, 6, 1'b1))),
                              8'(16'(make_format_shape(2, 8, 16, 8, 6, 1'b1)) >> 8)});
    check(regs.counts[CntRefusedWrites] == 8, "16 six-bit latents on the half link refused");
    regs.i2c_write(RegShape, {8'(16'(make_format_shape(1, 8, 16, 8, 2, 1'b1))),
                              8'(16'(make_format_shape(1, 8, 16, 8, 2, 1'b1)) >> 8)});
    check(regs.counts[CntRefusedWrites] == 9, "stride 1, 8 filters and a legal format counted once");
    regs.i2c_write(RegShape, {8'(16'(make_format_shape(2, 8, 16, 8, 2, 1'b1))),
                              8'(16'(make_format_shape(2, 8, 16, 8, 2, 1'b1)) >> 8)});
    check(regs.cfg.shape == 15'h67FF && regs.counts[CntRefusedWrites] == 9,
          "16 two-bit latents on the half link taken");
    regs.i2c_write(RegShape, {8'(16'(make_shape(1, 2, 16, 8))), 8'h07});
    regs.i2c_write(RegSticky2, '{8'h02});

    // in the run state every SHAPE write is refused with REFUSED alone
    regs.i2c_write(RegSticky1, '{8'h04});
    regs.i2c_write(RegCtrl, '{8'h01});
    regs.enter_run();
    regs.i2c_write(RegShape, '{8'hFF, 8'h07});
    regs.i2c_write(RegShape, '{8'h02, 8'h00});
    check(regs.cfg.shape == make_shape(1, 2, 16, 8) && regs.counts[CntRefusedWrites] == 11 &&
            regs.sticky[StickyRefused] && !regs.sticky[StickyShapeRefused],
          "SHAPE writes in the run state");
    regs.i2c_write(RegCtrl, '{8'h00});

    // a parity hit counts only in a word the shape reads, the decoder's only while enabled
    regs.i2c_write(RegCtrl, '{8'h02});
    check(!regs.word_parity_hit(0, ParamConvWeightBase + 9 * 2), "CW of filter 2 at stride 1");
    check(regs.word_parity_hit(0, ParamConvWeightBase + 9 * 1 + 8), "CW of filter 1");
    check(regs.word_parity_hit(0, ParamDenseWeightBase + 5), "DW[0][5], lane 1 of step 1");
    check(!regs.word_parity_hit(0, ParamDenseWeightBase + 2), "step-0 DW at stride 1");
    check(regs.word_parity_hit(0, ParamDenseWeightBase + 128 * 15 + 16 * 5 + 4 * 3 + 3),
          "DW[15][95], lane 23 of step 3");
    check(!regs.word_parity_hit(0, ParamDenseWeightBase + 16 * 6 + 4), "DW[0][100], lane 24");
    check(regs.word_parity_hit(0, ParamPedestalBase + 63) && regs.word_parity_hit(0, 2372),
          "capture words and THR always read");
    check(!regs.word_parity_hit(1, DecWeightBase), "decoder words while disabled");
    check(regs.counts[CntParityHits] == 5, $sformatf(
          "PARITY_HITS %0d from words read", regs.counts[CntParityHits]));
    regs.i2c_write(RegAnomalyMode, '{8'h01});
    shape = make_shape(2, 3, 5, 2);
    regs.i2c_write(RegShape, {8'(16'(shape)), 8'(16'(shape) >> 8)});
    check(regs.word_parity_hit(1, DecParamSpaceBase + 16 * 31 + 4), "EW[31][4]");
    check(!regs.word_parity_hit(1, 16 * 31 + 5), "EW[31][5] past K");
    check(!regs.word_parity_hit(1, 16 * 32), "EW[32][0] past D");
    check(regs.word_parity_hit(1, DecBiasBase + 31) && !regs.word_parity_hit(1, DecBiasBase + 32),
          "EB of groups 0 and 1 only");
    check(regs.word_parity_hit(1, DecConvWeightBase + 17) &&
            !regs.word_parity_hit(1, DecConvWeightBase + 18), "TW of filters 0 and 1 only");
    check(regs.word_parity_hit(1, DecParamWords - 1), "RTHR always read");
    check(!regs.word_parity_hit(0, ParamMeanBase + 5) && regs.word_parity_hit(0, ParamInvVarBase + 4),
          "MEAN[5] past K, IV[4] read");
    check(regs.counts[CntDecParityHits] == 4 && regs.counts[CntParityHits] == 6, $sformatf(
          "DEC_PARITY_HITS %0d, PARITY_HITS %0d", regs.counts[CntDecParityHits],
          regs.counts[CntParityHits]));
    check(shape_word_steps(regs.cfg.shape, 1'b1, 0, ParamDenseWeightBase + 128 * 4 + 16 * 2 + 13)
            == 4'b1000 && shape_word_steps(regs.cfg.shape, 1'b1, 0, ParamConvBiasBase + 2) == 4'hF,
          "steps of DW[4][45] and CB[2] at stride 2");
  endtask

  // accepts through the chain: no data while L > s, then the raw values of slot s - L
  task automatic check_records();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_model_frame frames[$];
    frame_vector_t raws[$];
    bz_slot_in in;
    bz_ro_record rec;
    string dir = cases_dir();
    longint cycle;
    void'(params.load_hex({dir, "/params.hex"}));
    void'(load_frames({dir, "/frames.hex"}, frames));
    void'(load_raw({dir, "/raw.hex"}, raws));
    chain = new(params);
    void'(bz_model_params::load_settings({dir, "/settings.txt"}, chain.cfg));
    chain.cfg.latency = 8'd32;
    chain.note_run(-1, 1'b1);
    for (int s = 0; s < 60; s++) begin
      in = new();
      for (int q = 0; q < WordsPerFrame; q++) begin
        in.valid[q] = 1'b1;
        in.first[q] = (q == 0);
        in.data[q]  = frames[s].word(q);
      end
      if (s == 9 || s == 49) begin
        in.fc_bytes.push_back(bz_fc_codec::encode(FcAccept));
        in.fc_phases.push_back(1);
      end
      void'(chain.step(in));
    end
    check(chain.readout.stream.size() == 2, "two records");
    rec = chain.readout.stream[0];
    check(rec.kind == RecNoData && rec.words.size() == 2 && rec.words[0] == 32'hC000_0000,
          $sformatf("no-data record %h", rec.words[0]));
    rec = chain.readout.stream[1];
    check(rec.kind == RecData && rec.words.size() == 27 && rec.words[0] == 32'hA000_0001, $sformatf(
          "data record header %h", rec.words[0]));
    check(rec.words[1] == {12'd18, 3'd0, 17'd0}, $sformatf("data record tag %h", rec.words[1]));
    for (int k = 0; k < 24; k++)
      check(rec.words[2+k] == raws[18][32*k+:32], $sformatf("raw word %0d of slot 18", k));

    // both records over a ready link
    cycle = slot_cycle(60, 0);
    foreach (chain.readout.stream[r]) begin
      foreach (chain.readout.stream[r].words[w]) begin
        void'(chain.readout.transfer(
            cycle,
            chain.readout.stream[r].words[w],
            w == 0,
            w == chain.readout.stream[r].words.size() - 1
        ));
        cycle++;
      end
    end
    check(chain.readout.errors == 0, chain.readout.last_error);
    check(chain.readout.pending_records() == 0, "every record sent");
    check(chain.counter(CntAccepts) == 2, "accepts counted");
  endtask

  // energy code by its definition: the leading one p from $clog2, exponent p - 5 and
  // E[p-1:p-6] as mantissa
  function automatic int code_by_definition(longint energy);
    int lead;
    if (energy < 64) return int'(energy);
    lead = $clog2(energy + 1) - 1;
    return ((lead - 5) * 64) + int'((energy >> (lead - 6)) % 64);
  endfunction

  task automatic check_best_code();
    int previous;
    int wrong;
    check(energy_code(0) == 0 && energy_code(63) == 63 && energy_code(64) == 64 &&
            energy_code(127) == 127 && energy_code(128) == 128 && energy_code(65535) == 703,
          "codes of 0, 63, 64, 127, 128 and 65,535");

    // first and last energy of every exponent
    for (int exponent = 1; exponent <= 10; exponent++) begin
      longint low = longint'(1) << (exponent + 5);
      longint high = (longint'(2) << (exponent + 5)) - 1;
      check(energy_code(low) == exponent * 64, $sformatf("first energy %0d of exponent %0d",
                                                         low, exponent));
      check(energy_code(high) == exponent * 64 + 63,
            $sformatf("last energy %0d of exponent %0d", high, exponent));
      check(code_energy(exponent * 64 + 17) == (longint'(64 + 17) << (exponent - 1)),
            $sformatf("energy of code %0d", exponent * 64 + 17));
    end

    // every 16-bit energy: the definition, never decreasing, and the code's energy at or
    // below the energy with nothing lost below 128
    previous = 0;
    wrong = 0;
    for (longint energy = 0; energy < 65536; energy++) begin
      int code = energy_code(energy);
      if (code != code_by_definition(energy) || code < previous || code > 703) wrong++;
      else if (code_energy(code) > energy || (energy < 128 && code_energy(code) != energy)) wrong++;
      else if (code < 703 && code_energy(code + 1) <= energy) wrong++;
      previous = code;
    end
    check(wrong == 0, $sformatf("%0d of 65,536 energies with a wrong code", wrong));
  endtask

  // Reference list: the 64 keys {code, 63 - channel} sorted from the highest, the first
  // count of them, zero entries for code 0.
  function automatic bit [95:0] sorted_field(int code[NumChannels], int count);
    bit [15:0] keys[$];
    bit [95:0] field = '0;
    for (int c = 0; c < NumChannels; c++) keys.push_back({10'(code[c]), 6'(63 - c)});
    keys.rsort();
    for (int k = 0; k < count; k++) begin
      if (keys[k][15:6] != 0) field[16*k+:16] = {6'(63 - int'(keys[k][5:0])), keys[k][15:6]};
    end
    return field;
  endfunction

  function automatic bit list_matches(int code[NumChannels], string name);
    int channel[BestEntries];
    int entry_code[BestEntries];
    bit [95:0] full;
    bit [95:0] half;
    best_list(code, BestEntries, channel, entry_code);
    full = best_field_of(channel, entry_code, BestEntries);
    half = best_field_of(channel, entry_code, BestEntriesHalf);
    check(full == sorted_field(code, BestEntries),
          $sformatf("%s: full list %h, sorted keys %h", name, full, sorted_field(code, 6)));
    check(half == sorted_field(code, BestEntriesHalf) && half[95:32] == '0,
          $sformatf("%s: half list %h, sorted keys %h", name, half, sorted_field(code, 2)));
    return full == sorted_field(code, BestEntries);
  endfunction

  task automatic check_best_list();
    int code[NumChannels];
    bz_model_rng rng = new(64'h5EED_0B57);
    int levels[6] = '{0, 1, 64, 128, 500, 703};
    int matched;

    // directed lists
    code = '{default: 0};
    void'(list_matches(code, "no energy"));
    check(sorted_field(code, BestEntries) == '0, "no energy gives an all-zero field");
    code[9] = 3;
    code[40] = 200;
    code[63] = 200;
    void'(list_matches(code, "three channels"));
    check(sorted_field(code, BestEntries) == {48'd0, 6'd9, 10'd3, 6'd63, 10'd200, 6'd40, 10'd200},
          "three channels by hand, the lower channel first of equal codes");
    code = '{default: 0};
    for (int c = 0; c < 6; c++) code[c] = energy_code(128);
    code[6] = energy_code(129);
    void'(list_matches(code, "channels 0 to 5 at 128, channel 6 at 129"));
    check(sorted_field(code, BestEntries) == {6'd5, 10'd128, 6'd4, 10'd128, 6'd3, 10'd128,
                                              6'd2, 10'd128, 6'd1, 10'd128, 6'd0, 10'd128},
          "channel 6 at 129 shares the code of 128 and is left out");
    // equal codes within one front-end word (channels 16 to 31) and across words
    code = '{default: 0};
    foreach (code[c]) if (c % 5 == 2) code[c] = 300;
    code[17] = 301;
    void'(list_matches(code, "ties within and across words"));
    code = '{default: 0};
    foreach (code[c]) code[c] = 703;
    void'(list_matches(code, "every channel saturated"));

    // drawn lists, codes from a few levels so that ties are common
    matched = 0;
    for (int n = 0; n < 500; n++) begin
      foreach (code[c]) begin
        if (n % 2 == 0) code[c] = levels[rng.range(0, 5)];
        else code[c] = (rng.range(0, 3) == 0) ? int'(rng.range(0, 703)) : 0;
      end
      matched += list_matches(code, $sformatf("drawn list %0d", n));
    end
    check(matched == 500, "every drawn list equal to the sorted keys");
  endtask

  // The encoder's list from a capture with GAIN 16 (1.0) on channels 60 to 63 and 256
  // elsewhere: zero suppression and the dead-channel mask set energies to 0, and a
  // saturated channel reaches code 703.
  task automatic check_best_capture();
    bz_model_params params = plain_capture();
    bz_cfg_t cfg = bz_model_params::default_cfg();
    bz_model_frame frame = new();
    bz_enc_result res;
    int code[NumChannels];
    trig_frame_t frame_best;
    trig_frame_t frame_latents;
    bz_trig_format_t format;
    bit [95:0] half_field;
    foreach (frame.x[c]) frame.x[c] = sample_t'(10 + c);
    frame.x[3] = 12'd4095;
    frame.x[30] = 12'd4095;
    frame.x[50] = 12'd4000;
    frame.x[20] = 12'd3000;
    params.words[ParamGainBase+3] = 16'hFFFF;
    params.words[ParamGainBase+30] = 16'hFFFF;
    params.words[ParamZsThresholdBase+50] = 16'd64001;
    foreach (frame.x[c]) begin
      if (c >= 60) params.words[ParamGainBase+c] = 16'd16;
      else if (c != 3 && c != 30 && c != 50 && c != 20)
        params.words[ParamZsThresholdBase+c] = 16'hFFFF;
    end
    cfg.dead_mask[30] = 1'b1;
    res = bz_encoder_model::encode(params, cfg, frame);
    foreach (code[c]) code[c] = energy_code(res.masked[c] ? 0 : res.e[c]);
    check(res.best_energy[3] == 65535 && res.best_code[3] == 703, "saturated channel at 703");
    check(res.best_energy[30] == 0 && res.best_energy[50] == 0,
          "masked and zero-suppressed channels at 0");
    check(res.best_field(1'b0) == sorted_field(code, BestEntries) &&
            res.best_field(1'b1) == sorted_field(code, BestEntriesHalf),
          $sformatf("capture list %h", res.best_field(1'b0)));
    check(res.best_field(1'b0) == {6'd60, 10'd70, 6'd61, 10'd71, 6'd62, 10'd72, 6'd63, 10'd73,
                                   6'd20, 10'(energy_code(48000)), 6'd3, 10'd703},
          "capture list by hand");

    // both payloads of one result differ in the latent field only
    half_field = res.best_field(1'b1);
    check(half_field == {64'd0, 6'd20, 10'(energy_code(48000)), 6'd3, 10'd703},
          "half list, the first two entries");
    format = TrigFormatReset;
    for (int half = 0; half < 2; half++) begin
      format.link_half = half[0];
      format.payload = PayloadLatents;
      frame_latents = bz_trig_builder::data_frame_in(format, 8'h21, 2'b10,
                                                     res.latent_field(format), 10'd77, 1'b0, 1'b0);
      format.payload = PayloadBest;
      frame_best = bz_trig_builder::data_frame_in(format, 8'h21, 2'b10, res.latent_field(format),
                                                  10'd77, 1'b0, 1'b0);
      if (half == 0)
        check(frame_best[115:20] == res.best_field(1'b0) &&
                frame_best[127:116] == frame_latents[127:116] &&
                frame_best[19:8] == frame_latents[19:8], "full frame of the list");
      else
        check(frame_best[51:20] == half_field[31:0] && half_field[95:32] == '0 &&
                frame_best[127:52] == frame_latents[127:52] &&
                frame_best[19:8] == frame_latents[19:8], "half frame of the list");
      check(frame_best[7:0] == bz_model_crc::crc8_in(frame_best, half[0]), "list frame crc-8");
    end
  endtask

  // half frame worked by hand: tag 5A, anomaly 01, eight 4-bit latents, energy 155,
  // throttle set, which gives field 5E3087F1 and crc-8 DD
  task automatic check_half_frame();
    bz_trig_format_t format;
    longint latent[NumLatents];
    trig_frame_t frame;
    longint values[8] = '{1, -1, 7, -8, 0, 3, -2, 5};
    latent = '{default: 0};
    foreach (values[k]) latent[k] = values[k];
    format.link_half = 1'b1;
    format.latent_bits = 3'd2;
    check(bz_trig_builder::pack_latents(latent, 8, format) == 96'h5E30_87F1, "half field");
    frame = bz_trig_builder::data_frame_in(format, 8'h5A, 2'b01, 96'h5E30_87F1, 10'h155, 1'b0,
                                           1'b1);
    check(frame == 128'h9695_E308_7F15_55DD, $sformatf("half data frame %h", frame));
    check(bz_model_crc::crc8_half(frame) == 8'hDD, "half crc-8");
    check(bz_model_crc::crc8_frame(frame) == 8'hDD, "half crc-8 equals the crc with 64 zeros");
    check(bz_trig_builder::link_word(frame, 1'b1, 0) == 32'h0000_9695 &&
            bz_trig_builder::link_word(frame, 1'b1, 1) == 32'h0000_E308 &&
            bz_trig_builder::link_word(frame, 1'b1, 2) == 32'h0000_7F15 &&
            bz_trig_builder::link_word(frame, 1'b1, 3) == 32'h0000_55DD, "half link words");
    check(bz_trig_builder::with_throttle_in(frame, 1'b1, 1'b0) == 128'h9695_E308_7F15_54DA,
          "half frame with throttle cleared");
    frame = bz_trig_builder::control_frame_in(format, 8'h10, CtrlAlign,
                                              bz_trig_builder::align_payload(format), 1'b0);
    check(frame == 128'h441B_CBCB_CBC0_00D6, $sformatf("half alignment frame %h", frame));
    format.link_half = 1'b0;
    check(bz_trig_builder::align_payload(format) == AlignPayload, "full alignment payload");
  endtask

  // latents (-1)^k (k+1) saturated to W bits and packed at every width, both links
  task automatic check_packing();
    bz_trig_format_t format;
    longint latent[NumLatents];
    bit [95:0] expected[2][5] = '{
        '{96'hC0FC_8DD0_BD89_E07E_85F0_3F81, 96'h0000_83E4_DA2E_C9C1_F45E_0FC1,
          96'h0000_0000_8787_8787_87A5_C3E1, 96'h0000_0000_0000_8E38_E38E_38F1,
          96'h0000_0000_0000_0000_9999_9999},
        '{96'h05F0_3F81, 96'h345E_0FC1, 96'h87A5_C3E1, 96'h238E_38F1, 96'h9999_9999}
    };
    int field;
    int width;
    for (int half = 0; half < 2; half++) begin
      for (int code = 0; code <= 4; code++) begin
        format.link_half = half[0];
        format.latent_bits = 3'(code);
        width = format_width(format);
        field = format_field_bits(format);
        for (int k = 0; k < NumLatents; k++)
          latent[k] = saturate_latent(((k % 2) ? -1 : 1) * (k + 1), width);
        check(bz_trig_builder::pack_latents(latent, (field / width < 16) ? field / width : 16,
                                            format) == expected[half][code],
              $sformatf("packing at W = %0d, half %0d", width, half));
      end
    end
    check(saturate_latent(40, 6) == 31 && saturate_latent(-40, 6) == -32 &&
            saturate_latent(4, 3) == 3 && saturate_latent(-5, 3) == -4 &&
            saturate_latent(-2, 2) == -2 && saturate_latent(1, 2) == 1, "saturation ranges");
  endtask

  // PRBS-7 from 7F: 32-bit payloads continue the 96-bit ones and each other
  task automatic check_prbs_widths();
    bz_prbs7 prbs = new();
    check(prbs.next_bits(32) == 96'h020C_28F2, "first 32 bits");
    check(prbs.next_bits(32) == 96'h2CEA_7D0E, "second 32 bits");
    check(prbs.next_bits(32) == 96'h24DA_DEC6, "third 32 bits");
    prbs.restart();
    check(prbs.next_payload() == 96'h020C_28F2_2CEA_7D0E_24DA_DEC6, "first 96 bits");
    check(prbs.next_bits(32) == 96'h9773_2AFE, "32 bits after 96");
  endtask

  // SHAPE values of the previous register map and the format refusals
  task automatic check_shape_rule();
    bit [15:0] taken[$] = '{16'h07FF, 16'h057B, 16'h07F1, 16'h0371, 16'h67FF, 16'h4F5F,
                            16'h0FFF, 16'h17FF, 16'h1F7F, 16'h440F, 16'h8000};
    bit [15:0] refused[$] = '{16'hFC1B, 16'h47FF, 16'h2800, 16'h3000, 16'h3800, 16'h07F2,
                              16'h5FFF, 16'h4860, 16'h4050, 16'h6F7F};
    foreach (taken[i])
      check(model_shape_accepted(taken[i]), $sformatf("SHAPE %h accepted", taken[i]));
    foreach (refused[i])
      check(!model_shape_accepted(refused[i]), $sformatf("SHAPE %h refused", refused[i]));
  endtask

  // one slot of the chain with a frame in every slot and an optional fast command
  function automatic bz_slot_out format_step(bz_chain_model chain, int command = -1);
    bz_slot_in in = new();
    for (int q = 0; q < WordsPerFrame; q++) begin
      in.valid[q] = 1'b1;
      in.first[q] = (q == 0);
      in.data[q] = {12{16'(32'h1357 * (q + 3) + chain.slot)}};
    end
    if (command >= 0) begin
      in.fc_bytes.push_back(bz_fc_codec::encode(4'(command)));
      in.fc_phases.push_back(0);
    end
    return chain.step(in);
  endfunction

  // Half link with 4-bit latents from lock, a training, then a change to the full link
  // noted open from cycle 105 while slot 27 is stepped and closed at 112, so that cycle 29
  // of slots 19 and 20 falls in it.
  task automatic check_format_chain();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_slot_out out;
    bz_trig_format_t half;
    bz_trig_format_t full;
    trig_frame_t frame;
    bit [95:0] field;
    params.draw(11);
    chain = new(params);
    chain.cfg = bz_model_params::draw_cfg();
    chain.cfg.dense_shift = 5'd0;
    chain.cfg.align_len = 8'd1;
    chain.cfg.prbs_len = 16'd3;
    chain.cfg.shape = make_format_shape(2, 8, 8, 8, 4, 1'b1);
    half = shape_format(chain.cfg.shape);
    full = TrigFormatReset;
    chain.note_format(-1, -1, half);
    chain.note_run(0, 1'b1);
    for (int s = 0; s < 40; s++) begin
      if (s == 27) chain.note_format(105, chain.FormatOpen, full);
      if (s == 28) begin
        chain.cfg.shape = ShapeReset;
        chain.close_format(112, full);
      end
      out = format_step(chain, (s == 4 || s == 15) ? FcLinkReset : -1);
      if (s == 27)
        check(chain.slot_format_open(21) && !chain.slot_format_open(18), "window open at 105");
      if (s == 10) begin
        field = '0;
        for (int k = 0; k < 8; k++) begin
          check(out.enc.latent[k] >= -8 && out.enc.latent[k] <= 7, "latent in 4 bits");
          field[4*k+:4] = 4'(out.enc.latent[k]);
        end
        check(out.enc.latent[8] == 0, "latent 8 past K");
        check(out.frame_no_throttle[127:64] == '0 && out.frame_no_throttle[63:62] == 2'b10 &&
                out.frame_no_throttle[51:20] == field[31:0], "half data frame of slot 10");
      end
    end

    // training on the half link, the sequence 32 bits per frame
    check(chain.frame(5)[63:20] == {TrigHeaderControl, 8'd5, CtrlAlign, 32'hBCBC_BCBC},
          "half alignment frame");
    check(chain.frame(6)[51:20] == 32'h020C_28F2 && chain.frame(7)[51:20] == 32'h2CEA_7D0E &&
            chain.frame(8)[51:20] == 32'h24DA_DEC6, "half PRBS frames");
    for (int s = 5; s < 12; s++) begin
      frame = chain.frame(s);
      check(frame[127:64] == '0 && bz_model_crc::crc8_half(frame) == frame[7:0],
            $sformatf("slot %0d half frame with its crc", s));
    end

    // slots 19 and 20 may take either width, 21 on takes the full link
    check(!chain.slot_format_open(18) && chain.slot_format_open(19) &&
            chain.slot_format_open(20) && !chain.slot_format_open(21), "open slots");
    check(chain.width_allowed(19, 1'b1) && chain.width_allowed(19, 1'b0) &&
            chain.width_allowed(18, 1'b1) && !chain.width_allowed(18, 1'b0) &&
            !chain.width_allowed(21, 1'b1), "widths allowed");
    frame = chain.frame_in(19, 1'b0);
    check(frame[127:116] == {TrigHeaderControl, 8'd19, CtrlPrbs} &&
            frame[115:20] == 96'h24DA_DEC6_9773_2AFE_0418_51E4, "slot 19 full PRBS frame");
    frame = chain.frame_in(19, 1'b1);
    check(frame[127:64] == '0 && frame[51:20] == 32'h24DA_DEC6, "slot 19 half PRBS frame");
    frame = chain.frame(21);
    check(frame[127:126] == TrigHeaderData &&
            bz_model_crc::crc8_frame(frame) == frame[7:0], "slot 21 full data frame");
    check(chain.frame(17)[127:64] == '0 && chain.frame(18)[51:20] == 32'h2CEA_7D0E,
          "slots 17 and 18 stay on the half link");
  endtask

  // TRIG_PAYLOAD to the list at cycle 100 and back at 200, 4-bit latents on the full link.
  // The encoder selects by the value of cycle 17 and the framer packs by that of cycle 29,
  // so slots 18 to 20 pass the latent vector through and slots 43 to 45 pack the list.
  task automatic check_payload_chain();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_trig_format_t latents;
    bz_trig_format_t best;
    trig_frame_t frame;
    bit [95:0] field;
    bit [95:0] list;
    params.draw(12);
    chain = new(params);
    chain.cfg = bz_model_params::draw_cfg();
    chain.cfg.align_len = 8'd0;
    chain.cfg.prbs_len = 16'd0;
    chain.cfg.shape = make_format_shape(2, 8, 16, 8, 4, 1'b0);
    latents = cfg_format(chain.cfg);
    best = latents;
    best.payload = PayloadBest;
    chain.note_format(-1, -1, latents);
    chain.note_format(100, 100, best);
    chain.note_format(200, 200, latents);
    chain.note_run(0, 1'b1);
    for (int s = 0; s < 60; s++) void'(format_step(chain));
    for (int s = 10; s < 50; s++) begin
      bz_enc_result res = chain.history[s].enc;
      frame = chain.frame(s);
      list = res.best_bits();
      if (s <= 17 || s >= 46) field = bz_trig_builder::pack_latents(res.latent, 16, latents);
      else if (s <= 20) field = 96'(res.latent_bits());
      else if (s <= 42) field = list;
      else begin
        field = '0;
        for (int k = 0; k < 16; k++) field[4*k+:4] = list[6*k+:4];
      end
      check(frame[115:20] == field && frame[127:126] == TrigHeaderData &&
              frame[19:10] == 10'(res.esum) && bz_model_crc::crc8_frame(frame) == frame[7:0],
            $sformatf("slot %0d field %h, expected %h", s, frame[115:20], field));
      check(chain.history[s].select_payload == ((s >= 21 && s <= 45) ? PayloadBest :
                                                                        PayloadLatents) &&
              chain.history[s].format.payload == ((s >= 18 && s <= 42) ? PayloadBest :
                                                                         PayloadLatents),
            $sformatf("slot %0d selected and packed payload", s));
    end
  endtask

  // TRIG_PAYLOAD takes 0 to 2 in the configuration state; 3 and every write in the run
  // state are refused, and the register keeps its value
  task automatic check_payload_register();
    bz_model_params store = new();
    bz_reg_model regs = new(store);
    bit [7:0] none[$];
    bit [7:0] data[$];
    regs.i2c_write(RegVersion, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h09, $sformatf("VERSION reads %h", data[0]));
    regs.i2c_write(RegTrigPayload, '{8'h02});
    regs.i2c_write(RegTrigPayload, none);
    regs.i2c_read(1, data);
    check(regs.cfg.trig_payload == PayloadSuper && data[0] == 8'h02 &&
            regs.counts[CntRefusedWrites] == 0 && cfg_format(regs.cfg).payload == PayloadSuper,
          "TRIG_PAYLOAD 2 taken");
    regs.i2c_write(RegTrigPayload, '{8'h03});
    regs.i2c_write(RegTrigPayload, none);
    regs.i2c_read(1, data);
    check(regs.cfg.trig_payload == PayloadSuper && data[0] == 8'h02 &&
            regs.counts[CntRefusedWrites] == 1 && regs.sticky[StickyRefused] &&
            !regs.sticky[StickyLatencyRefused] && !regs.sticky[StickyShapeRefused],
          "TRIG_PAYLOAD 3 refused, the value kept");
    regs.i2c_write(RegTrigPayload, '{8'h01});
    check(regs.cfg.trig_payload == PayloadBest && regs.counts[CntRefusedWrites] == 1,
          "TRIG_PAYLOAD 1 taken after a refusal");
    regs.i2c_write(RegTrigPayload, '{8'h00});
    check(regs.cfg.trig_payload == PayloadLatents, "TRIG_PAYLOAD 0 taken");
    regs.i2c_write(RegCtrl, '{8'h01});
    regs.enter_run();
    regs.i2c_write(RegTrigPayload, '{8'h02});
    regs.i2c_write(RegTrigPayload, '{8'h03});
    check(regs.cfg.trig_payload == PayloadLatents && regs.counts[CntRefusedWrites] == 3,
          "TRIG_PAYLOAD writes refused in the run state");
  endtask

  // super-cell code by its definition: the leading one p from $clog2, exponent p - 2 and
  // S[p-1:p-3] as mantissa
  function automatic int super_code_by_definition(longint sum);
    int lead;
    if (sum < 8) return int'(sum);
    lead = $clog2(sum + 1) - 1;
    return ((lead - 2) * 8) + int'((sum >> (lead - 3)) % 8);
  endfunction

  task automatic check_super_code();
    int previous;
    int wrong;
    int differ;
    check(super_code_of(0) == 0 && super_code_of(7) == 7 && super_code_of(8) == 8 &&
            super_code_of(15) == 15 && super_code_of(16) == 16 && super_code_of(300) == 8'h31 &&
            super_code_of(70000) == 8'h70 && super_code_of(SuperCellFull) == 8'h8F &&
            super_code_of((longint'(1) << SuperSumWidth) - 1) == 8'h8F,
          "codes of 0, 7, 8, 15, 16, 300, 70,000, 1,048,560 and 2^20 - 1");
    check(super_code_of(17) == 8'h10 && super_code_sum(8'h10) == 16 &&
            super_code_of(65535) == 8'h6F && super_code_sum(8'h6F) == 61440 &&
            super_code_sum(8'h8F) == 983040,
          "sums that the codes of 17, 65,535 and 1,048,560 stand for");

    // first and last sum of every exponent
    for (int exponent = 1; exponent <= 17; exponent++) begin
      longint low = longint'(1) << (exponent + 2);
      longint high = (longint'(2) << (exponent + 2)) - 1;
      check(super_code_of(low) == exponent * 8 && super_code_of(high) == exponent * 8 + 7,
            $sformatf("first sum %0d and last sum %0d of exponent %0d", low, high, exponent));
      check(super_code_sum(exponent * 8 + 5) == (longint'(8 + 5) << (exponent - 1)),
            $sformatf("sum of code %0d", exponent * 8 + 5));
    end

    // Every 20-bit sum: the definition, never decreasing, the sum between the lowest and
    // highest sum of its code, nothing lost below 16, and the package's function the same.
    previous = 0;
    wrong = 0;
    differ = 0;
    for (longint sum = 0; sum < (longint'(1) << SuperSumWidth); sum++) begin
      int code = super_code_of(sum);
      if (code != super_code_by_definition(sum) || code < previous || code > 8'h8F) wrong++;
      else if (super_code_sum(code) > sum || super_code_top(code) < sum) wrong++;
      else if (sum < 16 && super_code_sum(code) != sum) wrong++;
      if (int'(super_code(SuperSumWidth'(sum))) != code) differ++;
      previous = code;
    end
    check(wrong == 0, $sformatf("%0d of 2^20 sums with a wrong code", wrong));
    check(differ == 0, $sformatf("bz_pkg::super_code differs from the model on %0d sums", differ));
  endtask

  // capture with PED 0, ZS 0 and GAIN 16, so that the energy is the sample
  function automatic bz_model_params unit_gain_capture();
    bz_model_params params = new();
    for (int c = 0; c < NumChannels; c++) params.words[ParamGainBase+c] = 16'd16;
    params.words[ParamScaleAddr] = 16'd1;
    return params;
  endfunction

  // reference cells from rows and columns, the first position of the highest energy
  function automatic void cells_by_grid(bz_enc_result res, bit [NumChannels-1:0] mask,
                                        output longint sum[SuperCells],
                                        output int peak[SuperCells]);
    longint high[SuperCells];
    for (int k = 0; k < SuperCells; k++) begin
      sum[k] = 0;
      peak[k] = 0;
      high[k] = 0;
    end
    for (int row = 0; row < GridSize; row++) begin
      for (int col = 0; col < GridSize; col++) begin
        int k = 2 * (row / 4) + col / 4;
        longint energy = mask[8*row+col] ? 0 : res.e[8*row+col];
        sum[k] += energy;
        if (energy > high[k]) begin
          high[k] = energy;
          peak[k] = 4 * (row % 4) + col % 4;
        end
      end
    end
  endfunction

  function automatic bit cells_are(bz_enc_result res, longint sum0, longint sum1, longint sum2,
                                   longint sum3, int peak0, int peak1, int peak2, int peak3);
    return res.super_sum[0] == sum0 && res.super_sum[1] == sum1 && res.super_sum[2] == sum2 &&
        res.super_sum[3] == sum3 && res.super_peak[0] == peak0 && res.super_peak[1] == peak1 &&
        res.super_peak[2] == peak2 && res.super_peak[3] == peak3;
  endfunction

  function automatic bit cells_match(bz_enc_result res, bit [NumChannels-1:0] mask,
                                     string name);
    longint sum[SuperCells];
    int peak[SuperCells];
    bit same;
    cells_by_grid(res, mask, sum, peak);
    same = cells_are(res, sum[0], sum[1], sum[2], sum[3], peak[0], peak[1], peak[2], peak[3]) &&
        sum[0] + sum[1] + sum[2] + sum[3] == res.esum_raw;
    check(same, $sformatf("%s: cells %p peaks %p, by the grid %p %p, energy sum %0d", name,
                          res.super_sum, res.super_peak, sum, peak, res.esum_raw));
    return same;
  endfunction

  task automatic check_super_cells();
    bz_model_params params = unit_gain_capture();
    bz_cfg_t cfg = bz_model_params::default_cfg();
    bz_model_frame frame = new();
    bz_model_rng rng = new(64'h5EED_5CE1);
    bz_enc_result res;
    int matched;
    int corners[8] = '{0, 3, 4, 7, 56, 59, 60, 63};
    int cell_of_corner[8] = '{0, 0, 1, 1, 2, 2, 3, 3};
    int position_of_corner[8] = '{0, 3, 0, 3, 12, 15, 12, 15};

    // geometry: cell k = 2a + b, and the channel of each position
    foreach (corners[i])
      check(super_cell_of(corners[i]) == cell_of_corner[i] &&
              super_position_of(corners[i]) == position_of_corner[i],
            $sformatf("channel %0d in cell %0d at %0d", corners[i], super_cell_of(corners[i]),
                      super_position_of(corners[i])));
    check(super_cell_of(27) == 0 && super_position_of(27) == 15 && super_cell_of(36) == 3 &&
            super_position_of(36) == 0, "channels 27 and 36 either side of the centre");
    for (int c = 0; c < NumChannels; c++)
      check(super_channel_of(super_cell_of(c), super_position_of(c)) == c,
            $sformatf("channel %0d from its cell and position", c));

    // energy c + 1 on channel c: each cell's last position is its peak
    foreach (frame.x[c]) frame.x[c] = sample_t'(c + 1);
    res = bz_encoder_model::encode(params, cfg, frame);
    check(cells_are(res, 232, 296, 744, 808, 15, 15, 15, 15),
          $sformatf("rising energies: %p %p", res.super_sum, res.super_peak));
    void'(cells_match(res, cfg.dead_mask, "rising energies"));

    // equal energies give peak 0, and no energy leaves a zero field
    foreach (frame.x[c]) frame.x[c] = 12'd100;
    res = bz_encoder_model::encode(params, cfg, frame);
    check(cells_are(res, 1600, 1600, 1600, 1600, 0, 0, 0, 0), "equal energies");
    foreach (frame.x[c]) frame.x[c] = 12'd0;
    res = bz_encoder_model::encode(params, cfg, frame);
    check(res.super_cells() == '0 && res.super_codes() == '0, "no energy");

    // Cell 1 at equal energies in its upper rows (position 2) and lower rows (position 9),
    // cell 2 higher in the lower rows (position 12), cell 3 with its highest channel masked
    foreach (frame.x[c]) frame.x[c] = 12'd10;
    frame.x[super_channel_of(1, 2)] = 12'd3000;
    frame.x[super_channel_of(1, 9)] = 12'd3000;
    frame.x[super_channel_of(2, 3)] = 12'd3000;
    frame.x[super_channel_of(2, 12)] = 12'd3001;
    frame.x[super_channel_of(3, 5)] = 12'd4000;
    frame.x[super_channel_of(3, 6)] = 12'd20;
    cfg.dead_mask[super_channel_of(3, 5)] = 1'b1;
    res = bz_encoder_model::encode(params, cfg, frame);
    check(cells_are(res, 160, 6140, 6141, 160, 0, 2, 12, 6),
          $sformatf("ties and masked peak: %p %p", res.super_sum, res.super_peak));
    void'(cells_match(res, cfg.dead_mask, "ties and masked peak"));

    // every channel at 65,535, with one channel of cell 2 masked
    for (int c = 0; c < NumChannels; c++) params.words[ParamGainBase+c] = 16'h03FF;
    foreach (frame.x[c]) frame.x[c] = 12'd4095;
    cfg.dead_mask = '0;
    cfg.dead_mask[super_channel_of(2, 0)] = 1'b1;
    res = bz_encoder_model::encode(params, cfg, frame);
    check(cells_are(res, SuperCellFull, SuperCellFull, SuperCellFull - 65535, SuperCellFull, 0, 0,
                    1, 0) && res.super_codes() == 96'h8F8E_8F8F,
          $sformatf("saturated frame: %p %p codes %h", res.super_sum, res.super_peak,
                    res.super_codes()));

    // drawn frames against the grid, with ties from a few levels
    params = unit_gain_capture();
    for (int c = 0; c < NumChannels; c++)
      params.words[ParamZsThresholdBase+c] = 16'(rng.range(0, 300));
    matched = 0;
    for (int n = 0; n < 300; n++) begin
      int levels[4] = '{0, 250, 1000, 4095};
      cfg.dead_mask = '0;
      for (int c = 0; c < NumChannels; c++) begin
        frame.x[c] = sample_t'((n % 2 == 0) ? levels[rng.range(0, 3)] : rng.range(0, 4095));
        cfg.dead_mask[c] = (rng.range(0, 9) == 0);
      end
      res = bz_encoder_model::encode(params, cfg, frame);
      matched += cells_match(res, cfg.dead_mask, $sformatf("drawn frame %0d", n));
    end
    check(matched == 300, "every drawn frame equal to the grid's cells");
  endtask

  // fields and frames of one result worked by hand: sums 5, 300, 70,000 and 1,048,560
  task automatic check_super_field();
    bz_enc_result res = new();
    bz_trig_format_t format;
    trig_frame_t frame;
    bit [95:0] cells;
    bit [95:0] packed_cells;
    res.super_sum = '{5, 300, 70000, SuperCellFull};
    res.super_peak = '{1, 15, 0, 9};
    cells = {4'd9, 20'hFFFF0, 4'd0, 20'd70000, 4'd15, 20'd300, 4'd1, 20'd5};
    check(res.super_cells() == cells, $sformatf("full field %h", res.super_cells()));
    check(res.super_codes() == 96'h8F70_3105, $sformatf("half field %h", res.super_codes()));
    check(res.super_field(1'b0) == cells && res.super_field(1'b1) == 96'h8F70_3105,
          "field by the unit's link");
    format = TrigFormatReset;
    format.payload = PayloadSuper;
    check(res.latent_field(format) == cells, "full latent field");
    frame = bz_trig_builder::data_frame_in(format, 8'h33, 2'b01, res.latent_field(format),
                                           10'd1023, 1'b0, 1'b0);
    check(frame[115:20] == cells && frame[127:116] == {TrigHeaderData, 8'h33, 2'b01} &&
            bz_model_crc::crc8_frame(frame) == frame[7:0], "full frame of the cells");
    format.link_half = 1'b1;
    format.latent_bits = 3'd2;
    check(res.latent_field(format) == 96'h8F70_3105, "half latent field");
    frame = bz_trig_builder::data_frame_in(format, 8'h33, 2'b01, res.latent_field(format),
                                           10'd511, 1'b0, 1'b0);
    check(frame[127:64] == '0 && frame[51:20] == 32'h8F70_3105 &&
            bz_model_crc::crc8_half(frame) == frame[7:0], "half frame of the codes");

    // the unit's field on the other link, and the field packed as 4-bit latents
    check(res.latent_field(format, NumLatents, PayloadSuper, 0) == 96'(cells[31:0]),
          "cells of a full-link unit on the half link");
    format.link_half = 1'b0;
    check(res.latent_field(format, NumLatents, PayloadSuper, 1) == 96'h8F70_3105,
          "codes of a half-link unit on the full link");
    format.payload = PayloadLatents;
    packed_cells = '0;
    for (int k = 0; k < 16; k++) packed_cells[4*k+:4] = cells[6*k+:4];
    check(res.latent_field(format, 16, PayloadSuper) == packed_cells,
          "cells packed as 4-bit latents");
  endtask

  // TRIG_PAYLOAD to the super cells at cycle 100, the list at 200, the super cells at 300
  // and the latents at 400, 4-bit latents on the full link. The encoder selects by the value
  // of cycle 17 and the framer packs by that of cycle 29.
  task automatic check_super_chain();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_trig_format_t formats[5];
    int change[5] = '{-1, 100, 200, 300, 400};
    int payloads[5] = '{PayloadLatents, PayloadSuper, PayloadBest, PayloadSuper, PayloadLatents};
    trig_frame_t frame;
    bit [95:0] field;
    bit [95:0] selected;
    longint as_latent[NumLatents];
    params.draw(13);
    chain = new(params);
    chain.cfg = bz_model_params::draw_cfg();
    chain.cfg.align_len = 8'd0;
    chain.cfg.prbs_len = 16'd0;
    chain.cfg.shape = make_format_shape(2, 8, 16, 8, 4, 1'b0);
    foreach (formats[i]) begin
      formats[i] = cfg_format(chain.cfg);
      formats[i].payload = TrigPayloadWidth'(payloads[i]);
      chain.note_format(change[i], change[i], formats[i]);
    end
    chain.note_run(0, 1'b1);
    for (int s = 0; s < 110; s++) void'(format_step(chain));
    for (int s = 10; s < 105; s++) begin
      bz_enc_result res = chain.history[s].enc;
      int select = 0;
      int pack = 0;
      foreach (change[i]) begin
        if (4 * s + 17 >= change[i]) select = payloads[i];
        if (4 * s + 29 >= change[i]) pack = payloads[i];
      end
      case (select)
        PayloadBest: selected = res.best_bits();
        PayloadSuper: selected = res.super_cells();
        default: selected = 96'(res.latent_bits());
      endcase
      if (pack != PayloadLatents) field = selected;
      else begin
        foreach (as_latent[k]) as_latent[k] = (select == PayloadLatents) ? res.latent[k] :
            longint'(selected[6*k+:6]);
        field = bz_trig_builder::pack_latents(as_latent, 16, formats[0]);
      end
      frame = chain.frame(s);
      check(frame[115:20] == field && frame[19:10] == 10'(res.esum) &&
              bz_model_crc::crc8_frame(frame) == frame[7:0],
            $sformatf("slot %0d (select %0d, pack %0d) field %h, expected %h", s, select, pack,
                      frame[115:20], field));
      check(chain.history[s].select_payload == select && chain.history[s].format.payload == pack
              && !chain.history[s].super_half,
            $sformatf("slot %0d selected and packed payload", s));
    end
    check(chain.history[93].select_payload == PayloadSuper &&
            chain.history[93].format.payload == PayloadLatents &&
            chain.history[68].select_payload == PayloadBest &&
            chain.history[68].format.payload == PayloadSuper, "slots of mixed payloads met");
  endtask

  // Super cells on the half link, LINK_HALF to the full link at cycle 100. The framer packs
  // by LINK_HALF of cycle 29 and the unit forms its field with that of an earlier cycle, so
  // from slot 18 the codes go out on the full link until the unit takes the change.
  task automatic check_super_link_chain();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_trig_format_t half;
    bz_trig_format_t full;
    trig_frame_t frame;
    int first_cells = int'((100 - bz_chain_model::SuperLinkCycle + 3) / 4);
    params.draw(14);
    chain = new(params);
    chain.cfg = bz_model_params::draw_cfg();
    chain.cfg.align_len = 8'd0;
    chain.cfg.prbs_len = 16'd0;
    chain.cfg.shape = make_format_shape(2, 8, 8, 8, 4, 1'b1);
    chain.cfg.trig_payload = PayloadSuper;
    half = cfg_format(chain.cfg);
    full = half;
    full.link_half = 1'b0;
    chain.note_format(-1, -1, half);
    chain.note_format(100, 100, full);
    chain.note_run(0, 1'b1);
    check(first_cells > 18 && first_cells < 30, $sformatf("first slot of cells %0d", first_cells));
    for (int s = 0; s < 40; s++) void'(format_step(chain));
    for (int s = 10; s < 35; s++) begin
      bz_enc_result res = chain.history[s].enc;
      bit [95:0] codes = res.super_codes();
      frame = chain.frame(s);
      if (s <= 17)
        check(frame[127:64] == '0 && frame[51:20] == codes[31:0] &&
                bz_model_crc::crc8_half(frame) == frame[7:0], $sformatf("slot %0d codes", s));
      else if (s < first_cells)
        check(frame[115:20] == res.super_codes() && bz_model_crc::crc8_frame(frame) == frame[7:0],
              $sformatf("slot %0d codes on the full link", s));
      else
        check(frame[115:20] == res.super_cells() && bz_model_crc::crc8_frame(frame) == frame[7:0],
              $sformatf("slot %0d cells", s));
      check(chain.history[s].super_half == (s < first_cells) &&
              chain.history[s].format.link_half == (s <= 17),
            $sformatf("slot %0d links of the unit and the framer", s));
    end
  endtask

  // NumPy super-cell set against the model: cells, energy sum, score, err and frame
  task automatic check_super_vectors(string name);
    bz_model_params params = new();
    bz_cfg_t cfg = bz_model_params::default_cfg();
    bz_model_frame frames[$];
    bz_case_expect cases[$];
    bz_dec_expect dec_cases[$];
    bz_super_expect cells[$];
    bz_trig_format_t format;
    string dir = cases_dir();
    int frame_count;
    int compared = 0;
    int saturated = 0;

    if (!params.load_hex({dir, "/params_", name, ".hex"}) ||
        !params.load_dec_hex({dir, "/dec_params_", name, ".hex"}))
      $fatal(1, "words of super-cell set %s", name);
    frame_count = bz_model_params::load_settings({dir, "/settings_", name, ".txt"}, cfg);
    if (load_frames({dir, "/frames_", name, ".hex"}, frames) != frame_count ||
        load_expected({dir, "/expected_", name, ".txt"}, cases) != frame_count ||
        load_super_expected({dir, "/expected_", name, ".txt"}, cells) != frame_count ||
        load_dec_expected({dir, "/expected_dec_", name, ".txt"}, dec_cases) != frame_count)
      $fatal(1, "super-cell set %s does not match its frame count %0d", name, frame_count);
    if (frame_count < 100) $fatal(1, "super-cell set %s has %0d frames", name, frame_count);
    check(cfg.trig_payload == PayloadSuper && cfg.dead_mask != '0 && decoder_enabled(cfg),
          {"payload, mask and mode of set ", name});
    format = cfg_format(cfg);

    foreach (frames[n]) begin
      bz_enc_result res = bz_encoder_model::encode(params, cfg, frames[n]);
      trig_frame_t frame;
      bit [127:0] words;
      bit [NumThresholds-1:0] anomaly;
      longint total;
      @(posedge clk);
      total = 0;
      for (int k = 0; k < SuperCells; k++) begin
        check(res.super_sum[k] == cells[n].sum[k] && res.super_peak[k] == cells[n].peak[k],
              $sformatf("%s frame %0d cell %0d: sum %0d peak %0d, NumPy %0d %0d", name, n, k,
                        res.super_sum[k], res.super_peak[k], cells[n].sum[k], cells[n].peak[k]));
        total += cells[n].sum[k];
        if (res.super_sum[k] == SuperCellFull) saturated++;
      end
      check(total == res.esum_raw && total == cases[n].esum_raw,
            $sformatf("%s frame %0d: cells add up to %0d, energy sum %0d, NumPy %0d", name, n,
                      total, res.esum_raw, cases[n].esum_raw));
      check(res.esum == cases[n].esum && res.score == cases[n].score &&
              res.distance == cases[n].anomaly && res.err == dec_cases[n].err,
            $sformatf("%s frame %0d energy sum, score, distance bits or err", name, n));
      for (int t = 0; t < NumThresholds; t++)
        anomaly[t] = dec_cases[n].anomaly[cfg.anomaly_mode[t]][t];
      check(res.anomaly == anomaly, $sformatf("%s frame %0d anomaly bits", name, n));
      frame = bz_trig_builder::data_frame_in(format, 8'(n), res.distance, res.latent_field(format),
                                             10'(res.esum), 1'b0, 1'b0);
      for (int q = 0; q < WordsPerFrame; q++)
        words[127-32*q-:32] = bz_trig_builder::link_word(frame, format.link_half, q);
      check(words == cases[n].frame, $sformatf("%s frame %0d link words %h, NumPy %h", name, n,
                                                words, cases[n].frame));
      if (!format.link_half)
        check(frame[19:10] == 10'(clamp(total >>> cfg.esum_shift, 0, 1023)),
              $sformatf("%s frame %0d energy field %0d from the cells", name, n, frame[19:10]));
      compared++;
    end
    check(compared == frame_count && saturated > 0, $sformatf("%s: every vector compared", name));
    $display("super-cell vectors compared in %s (%s link, ESUM_SHIFT %0d): %0d, cells at 16 x 65,535 %0d",
             name, format.link_half ? "half" : "full", cfg.esum_shift, compared, saturated);
  endtask

  // latents of a 3-bit width are the 6-bit ones saturated to -4 to 3
  task automatic check_latent_width();
    bz_model_params params = new();
    bz_model_frame frame = new();
    bz_cfg_t cfg;
    bz_enc_result wide;
    bz_enc_result narrow;
    bit saturated = 1'b0;
    params.draw(5);
    cfg = bz_model_params::draw_cfg();
    cfg.dense_shift = 5'd2;
    for (int c = 0; c < NumChannels; c++) frame.x[c] = 12'(c * 61 + 700);
    wide = bz_encoder_model::encode(params, cfg, frame);
    cfg.shape = make_format_shape(2, 8, 16, 8, 3, 1'b0);
    narrow = bz_encoder_model::encode(params, cfg, frame);
    for (int k = 0; k < NumLatents; k++) begin
      check(narrow.latent[k] == clamp(wide.latent[k], -4, 3), $sformatf("latent %0d at 3 bits", k));
      if (narrow.latent[k] == -4 || narrow.latent[k] == 3) saturated = 1'b1;
    end
    check(saturated, "a latent reaches the 3-bit range");
  endtask

  // histogram

  // one slot as the bench gives it: the boundary, then the slot's judged frame
  function automatic void hist_slot(bz_hist_model hist, longint slot, bit snapshot = 0,
                                    longint score = 0, bit suspect = 0, bit present = 1,
                                    longint err = 0, bit decoder_on = 0);
    bz_hist_frame item = new();
    hist.boundary(slot, snapshot, 12'(slot), 16'(slot / 1000));
    item.slot = slot;
    item.present = present;
    item.score = score;
    item.err = err;
    item.suspect = suspect;
    item.decoder_on = decoder_on;
    hist.frame(item);
  endfunction

  // the count and the read value of a word of the frozen bank
  function automatic void hist_expect(bz_hist_model hist, int word, bit [31:0] value,
                                      string what);
    bz_hist_period frozen = hist.frozen();
    check(frozen.word_value(word) == value, $sformatf(
          "%s: word %0d reads %h, expected %h", what, word, frozen.word_value(word), value));
  endfunction

  task automatic check_hist_bins();
    bz_hist_setup_t setup = HistSetupReset;
    check(hist_bin(30, setup) == 30 && hist_bin(31, setup) == 31 && hist_bin(5000, setup) == 31,
          "bins at shift 0");
    setup.shift = 5'd4;
    check(hist_bin(15, setup) == 0 && hist_bin(16, setup) == 1 && hist_bin(31 * 16 - 1, setup) == 30 &&
          hist_bin(31 * 16, setup) == 31, "bins at shift 4");
    setup.shift = 5'd24;
    check(hist_bin(16_193_520, setup) == 0, "shift at the score width");
    setup.shift = 5'd31;
    check(hist_bin((longint'(1) << 24) - 1, setup) == 0, "shift 31");
    check(hist_setup_byte(1'b1, 23, 1'b0) == 8'h2F && hist_setup_byte(1'b0, 0, 1'b1) == 8'h40,
          "HIST_SETUP bytes");
  endtask

  // counting, exclusion, snapshot swaps and the latched values
  task automatic check_hist_counting();
    bz_hist_model hist = new();
    bz_hist_period frozen;
    for (int s = 0; s < 30; s++) begin
      // slot 3 suspect, slot 4 without a frame, slot 5 error source with the decoder off
      hist_slot(hist, s, s == 20, 40 + s, s == 3, s != 4);
      @(posedge clk);
    end
    // boundary 20 swaps: frames of slots 0 to 12 in the frozen bank
    check(hist.state.swaps == 1 && hist.seq() == 8'd1, "one snapshot swap");
    frozen = hist.frozen();
    check(frozen.last_setup == HistSetupReset && frozen.last_crossing == 12'd20 &&
          frozen.last_period == 16'd0, "latched values of the snapshot swap");
    hist_expect(hist, 31, 32'd11, "shift 0, slots 0 to 12");
    hist_expect(hist, HistExcluded, 32'd1, "suspect slot 3");
    check(frozen.exclusions[HistExcludedSuspect] == 1 && frozen.frames == 12, "frame tallies");
    check(hist.state.active().counts[31] == 22 - 13, "frames of slots 13 to 21 in the active bank");
    check(hist.state.next_boundary == 30, "every boundary processed");

    // a boundary waits for the frame of eight slots before
    for (int t = 30; t <= 38; t++) hist.boundary(t, 1'b0, 12'(t), 16'd0);
    check(hist.state.next_boundary == 38, "boundary 38 waits for frame 30");
    hist_slot(hist, 30, 1'b0, 5);
    check(hist.state.next_boundary == 39, "boundary 38 after frame 30");
  endtask

  // sources, the decoder state and parity hits
  task automatic check_hist_exclusion();
    bz_hist_model hist = new();
    bz_hist_state s;
    hist.host_command(HistHostSetup, bz_hist_setup_t'(hist_setup_byte(1'b1, 2, 1'b1)), -1, -1);
    for (int slot = 0; slot < 40; slot++) begin
      if (slot == 12) hist.bin_parity_hit(slot);
      hist_slot(hist, slot, slot == 30, 7, 1'b0, 1'b1, 4 * slot, slot >= 10);
      @(posedge clk);
    end
    s = hist.state;
    check(s.swaps == 2, "setting swap at slot 0 and snapshot swap at slot 30");
    check(s.periods[0].last_setup == HistSetupReset && s.periods[0].last_crossing == 0,
          "setting swap before lock latched at slot 0");
    check(s.periods[1].setting == bz_hist_setup_t'(8'h45), "active setting from HIST_SETUP");
    // slots 0 to 22: 0 to 9 with the decoder off, 12 by parity, the rest by err >> 2 = slot
    check(s.periods[1].counts[HistExcluded] == 11, $sformatf(
          "excluded %0d", s.periods[1].counts[HistExcluded]));
    check(s.periods[1].counts[10] == 1 && s.periods[1].counts[11] == 1 && s.periods[1].counts[12] == 0 &&
          s.periods[1].counts[22] == 1, "err bins");
    check(s.counts[CntHistParityHits] == 1 && s.sticky[StickyHistParity], "HIST_PARITY_HITS");
    check(s.periods[1].exclusions[HistExcludedDecoderOff] == 10 &&
          s.periods[1].exclusions[HistExcludedParity] == 1, "exclusion causes");
  endtask

  // host commands within a window, resolved by the latched values
  task automatic check_hist_host();
    bz_hist_model hist = new();
    bz_hist_period frozen;
    longint slot;
    for (slot = 0; slot < 20; slot++) hist_slot(hist, slot, 0, 100);
    // a write under way from cycle 80 holds the model at boundary 20
    hist.hold(80);
    for (; slot < 40; slot++) hist_slot(hist, slot, 0, 100);
    check(hist.state.next_boundary == 20, $sformatf("held at boundary %0d", hist.state.next_boundary));
    // taken somewhere in cycles 80 to 100: boundaries 20 to 25
    hist.host_command(HistHostSwap, '0, 80, 100);
    check(hist.pending && hist.pending_first == 20 && hist.pending_last == 25, $sformatf(
          "candidates %0d to %0d", hist.pending_first, hist.pending_last));
    check(hist.state.next_boundary == 20, "committed up to the first candidate");
    for (; slot < 60; slot++) hist_slot(hist, slot, 0, 100 + slot);
    hist.quiet = 1'b1;
    check(!hist.resolve(8'd1, HistSetupReset, 12'd26, 16'd0), "crossing of no candidate refused");
    hist.quiet = 1'b0;
    check(hist.errors == 1, "unresolved read reported");
    check(hist.resolve(8'd1, HistSetupReset, 12'd23, 16'd0) && !hist.pending, "resolved at slot 23");
    frozen = hist.frozen();
    check(frozen.counts[31] == 16 && frozen.closed_by.host && frozen.last_crossing == 23,
          "frames of slots 0 to 15 before the host swap");
    check(hist.state.next_boundary == 60, "committed after the resolution");

    // a write of the setting in force changes nothing and settles without a read
    hist.hold(slot_cycle(slot, 0));
    for (; slot < 70; slot++) hist_slot(hist, slot, 0, 5);
    hist.host_command(HistHostSetup, HistSetupReset, slot_cycle(60, 0), slot_cycle(66, 0));
    for (; slot < 90; slot++) hist_slot(hist, slot, 0, 5);
    hist.settle();
    check(!hist.pending && hist.state.swaps == 1, "no-op setting settled");

    // a host swap whose every candidate boundary also swaps for a snapshot
    hist.hold(slot_cycle(slot, 0));
    for (; slot < 110; slot++) hist_slot(hist, slot, slot >= 95 && slot <= 105, 5);
    hist.host_command(HistHostSwap, '0, slot_cycle(95, 2), slot_cycle(100, 2));
    for (; slot < 130; slot++) hist_slot(hist, slot, 0, 5);
    check(hist.pending_first == 96 && hist.pending_last == 101, "merged candidates");
    hist.settle();
    check(!hist.pending && hist.state.swaps == 1 + 11, $sformatf(
          "host swap merged into the snapshot swaps, %0d swaps", hist.state.swaps));
    check(hist.state.periods[2].closed_by == 3'b110 && hist.state.periods[1].closed_by == 3'b100,
          "two causes at the first candidate boundary");

    // a setting change swaps at its boundary with the setting it replaces latched
    hist.hold(slot_cycle(slot, 0));
    hist.host_command(HistHostSetup, bz_hist_setup_t'(8'h1C), slot_cycle(slot, 0) - 3,
                      slot_cycle(slot, 0) - 3);
    for (; slot < 150; slot++) hist_slot(hist, slot, 0, 5);
    check(hist.pending_first == 130 && hist.pending_last == 130, "one candidate");
    check(hist.resolve(8'(1 + 11 + 1), HistSetupReset, 12'd130, 16'd0), "setting swap resolved");
    check(hist.state.active().setting == bz_hist_setup_t'(8'h1C) && hist.frozen().closed_by.setting,
          "new setting active");

    // HIST_SNAPSHOT clear: the snapshot command is ignored
    hist.hold(slot_cycle(slot, 0));
    hist.host_command(HistHostSetup, bz_hist_setup_t'(8'h1C), slot_cycle(slot, 0) - 3,
                      slot_cycle(slot, 0) - 3);
    for (; slot < 170; slot++) hist_slot(hist, slot, slot == 160, 5);
    hist.settle();
    check(hist.state.swaps == 13 && hist.state.active().snapshots_ignored == 1,
          "snapshot ignored with HIST_SNAPSHOT clear");
    check(hist.seq_possible(8'd13, slot_cycle(140, 0), slot_cycle(160, 0)) &&
          !hist.seq_possible(8'd12, slot_cycle(140, 0), slot_cycle(160, 0)) &&
          hist.seq_possible(8'd12, slot_cycle(130, 0), slot_cycle(131, 1)), "HIST_SEQ windows");
  endtask

  // SECDED of the bank words, marks, saturation and the timing of deposits
  task automatic check_hist_errors();
    bz_hist_model hist = new();
    bz_hist_state s;
    longint slot;
    // bank 0 is active until boundary 40
    hist.deposit(slot_cycle(8, 2), 0, 31, 1'b0, 0, 30'h0000_0004);
    hist.deposit(slot_cycle(12, 0), 0, 5, 1'b0, 0, 30'h2000_0001);
    hist.deposit(slot_cycle(13, 0), 0, HistExcluded, 1'b1, HistCountMax - 1, '0);
    hist.deposit(slot_cycle(15, 3), 0, 31, 1'b1, 1000, '0);
    hist.deposit(slot_cycle(16, 3), 0, 30, 1'b1, 1000, '0);
    for (slot = 0; slot < 40; slot++) begin
      if (slot == 20) hist.flip_update(slot, 29);
      // slots 4 and 6 to bin 5, slot 5 to EXCLUDED, the others up to 31 to bin 31
      hist_slot(hist, slot, slot == 39, (slot == 4 || slot == 6) ? 5 : 31, slot == 5);
    end
    s = hist.state;
    // bin 31: slot 0 read the flipped word and corrected it; slot 7's update (boundary 15)
    // writes at the end of the cycle of the deposit of 1000, which is lost
    check(s.periods[0].counts[31] == 29, $sformatf("bin 31 counts %0d", s.periods[0].counts[31]));
    check(s.counts[CntHistCorrected] == 2, "corrected by the update of slot 0 and the flip of slot 20");
    check(s.periods[0].counts[30] == 1000, "deposit after the write of another word kept");
    // bin 5: slot 4 finds two errors, marks, is lost; slot 6 goes to EXCLUDED
    check(s.periods[0].marks[5] && s.counts[CntHistUncorrectable] == 1, "bin 5 marked once");
    check(s.periods[0].counts[HistExcluded] == HistCountMax, "EXCLUDED saturates");
    check(s.periods[0].updates[HistUpdateMarked] == 1 &&
          s.periods[0].exclusions[HistExcludedMarkedBin] == 1, "marked outcome");
    check(s.periods[0].word_value(5) == {1'b1, 7'd0, 24'h000001}, $sformatf(
          "marked word reads %h", s.periods[0].word_value(5)));
    check(s.sticky[StickyHistCorrected] && s.sticky[StickyHistUncorrectable], "flags 18 and 19");

    // a double error in EXCLUDED marks it, and later excluded frames are counted nowhere
    hist.deposit(slot_cycle(41, 0), 1, HistExcluded, 1'b0, 0, 30'h0000_0300);
    hist.deposit(slot_cycle(41, 0), 0, 0, 1'b0, 0, 30'h0000_0001);
    for (; slot < 70; slot++) hist_slot(hist, slot, slot == 69, 0, slot >= 40);
    s = hist.state;
    check(s.periods[1].marks[HistExcluded] && s.periods[1].exclusions[HistCountedNowhere] == 21,
          "frames counted nowhere with EXCLUDED marked");
    check(s.counts[CntHistUncorrectable] == 2, "EXCLUDED marked once");
    // the swap at boundary 69 clears bank 0 with its mark; the flip noted before is gone
    check(!s.periods[2].marks[5] && s.periods[2].flips[0] == '0, "a swap clears the new bank");
    check(s.periods[1].word_value(31) == 32'd8 && hist.frozen().number == 1, "frozen bank 1");

    // a deposit in the swap cycle into the bank being cleared is wiped
    hist.deposit(slot_cycle(75, 1), 1, 3, 1'b1, 77, '0);
    for (; slot < 90; slot++) hist_slot(hist, slot, slot == 75, 3);
    check(hist.state.periods[3].counts[3] == 12, $sformatf(
          "deposit of the swap cycle cleared, %0d counted", hist.state.periods[3].counts[3]));
  endtask

  // the registers of the histogram as the register model shows them
  task automatic check_hist_registers();
    bz_model_params store = new();
    bz_reg_model regs = new(store);
    bit [7:0] data[$];
    bit [7:0] none[$];
    bz_hist_period frozen;
    regs.i2c_write(8'h5C, none);
    regs.i2c_read(24, data);
    foreach (data[i]) check(data[i] == ((i == 6) ? 8'h40 : (i == 18) ? 8'h1F : 8'h00), $sformatf(
          "register %h reads %h after reset", 8'h5C + i, data[i]));
    regs.i2c_write(8'h6F, none);
    regs.i2c_read(1 + 4 * HistWords, data);
    check(data.size() == 133 && data.sum() with (int'(item)) == 0, "HIST_SEQ and the bank after reset");
    check(bz_reg_model::counter_index(8'h5C) == 22 && bz_reg_model::counter_index(8'h61) == 24 &&
          bz_reg_model::counter_index(8'h4C) == -1 && bz_reg_model::counter_index(8'h62) == -1 &&
          bz_reg_model::counter_address(23) == 8'h5E, "counter addresses");

    // HIST_SETUP is a setting: bit 7 dropped in the configuration state, refused in the run
    regs.i2c_write(RegHistSetup, '{8'hAB});
    check(regs.cfg.hist_setup == bz_hist_setup_t'(7'h2B), "HIST_SETUP taken without bit 7");
    regs.i2c_write(RegCtrl, '{8'h01});
    regs.enter_run();
    regs.i2c_write(RegHistSetup, '{8'h40});
    check(regs.cfg.hist_setup == bz_hist_setup_t'(7'h2B) && regs.counts[CntRefusedWrites] == 1 &&
          regs.sticky[StickyRefused], "HIST_SETUP refused in the run state");
    regs.i2c_write(RegHistCtrl, '{8'h01});
    check(regs.counts[CntRefusedWrites] == 1, "HIST_CTRL taken in the run state");

    // counters 22 to 24 and flags 18 to 20
    regs.hist.state.count(CntHistCorrected, 3);
    regs.hist.state.count(CntHistParityHits);
    regs.i2c_write(8'h5C, none);
    regs.i2c_read(6, data);
    check(data[0] == 3 && data[1] == 0 && data[2] == 0 && data[4] == 1, "HIST counters");
    regs.i2c_write(RegSticky2, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h14, $sformatf("STICKY2 %h", data[0]));
    regs.i2c_write(RegSticky2, '{8'h04});
    regs.i2c_write(RegSticky2, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h10, "HIST_CORRECTED cleared by writing 1");
    regs.i2c_write(RegCtrl, '{8'h03});
    check(regs.counter_value(CntHistCorrected) == 0, "CTRL.CLEAR clears the HIST counters");

    // a word and the latched values of the frozen bank, a word latched on its first byte
    frozen = regs.hist.frozen();
    frozen.counts[7] = 24'hABCDEF;
    frozen.last_crossing = 12'hF12;
    frozen.last_period = 16'h3456;
    regs.i2c_write(RegHistBin + 8'd28, none);
    regs.i2c_read(4, data);
    check(data[0] == 8'hEF && data[1] == 8'hCD && data[2] == 8'hAB && data[3] == 8'h00, "HIST_BIN7");
    frozen.counts[7] = 0;
    regs.i2c_write(RegHistBin + 8'd28, none);
    regs.i2c_read(1, data);
    frozen.counts[7] = 24'h123456;
    regs.i2c_read(3, data);
    check(data[0] == 8'h00 && data[1] == 8'h00, "higher bytes from the snapshot");
    regs.i2c_write(RegHistLastSetup, none);
    regs.i2c_read(12, data);
    check(data[2] == 8'h12 && data[3] == 8'h0F && data[4] == 8'h56 && data[5] == 8'h34 &&
          data[11] == 8'h00, "latched values and HIST_SEQ");
  endtask

  // the chain reports boundaries and judged frames to its histogram
  task automatic check_hist_chain();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_slot_in in;
    bz_slot_out out;
    bz_hist_period active;
    params.draw(11);
    chain = new(params);
    chain.cfg = bz_model_params::draw_cfg();
    chain.note_run(-1, 1'b1);
    for (int s = 0; s < 30; s++) begin
      in = new();
      for (int q = 0; q < WordsPerFrame; q++) begin
        in.valid[q] = 1'b1;
        in.first[q] = (q == 0);
        in.data[q]  = {16{12'(300 + 40 * s + 9 * q)}};
      end
      if (s == 19) begin
        in.fc_bytes.push_back(bz_fc_codec::encode(FcSnapshot));
        in.fc_phases.push_back(1);
      end
      out = chain.step(in);
      if (s >= 9) chain.hist_frame(s - 9, 1'b0, 1'b0);
    end
    check(chain.hist.state.swaps == 1 && chain.hist.frozen().last_crossing == 12'd20,
          "snapshot of slot 20 swaps");
    check(chain.hist.frozen().counts[31] == 13, "slots 0 to 12 counted at shift 0");
    active = chain.hist.state.active();
    check(active.counts.sum() with (item) == 8, "slots 13 to 20 in the active bank");
    chain.hist.state.count(CntHistCorrected);
    check(chain.counter(CntHistCorrected) == 1 && chain.flags()[StickyHistCorrected],
          "HIST counters merged into the chain's");
  endtask

  // WATCHDOG, counters 25 and 26, STICKY2 and STICKY3 as software sees them
  task automatic check_watchdog_registers();
    bz_model_params store = new();
    bz_reg_model regs = new(store);
    bit [7:0] data[$];
    bit [7:0] none[$];
    regs.i2c_write(RegWatchdog, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h1F, $sformatf("WATCHDOG reads %h after reset", data[0]));
    regs.i2c_write(RegWatchdog, '{8'hF5});
    check(regs.cfg.watchdog == 5'h15 && regs.counts[CntRefusedWrites] == 0,
          "WATCHDOG bits 4:0 taken in the configuration state");
    regs.i2c_write(RegCtrl, '{8'h01});
    regs.enter_run();
    regs.i2c_write(RegWatchdog, '{8'h1F});
    check(regs.cfg.watchdog == 5'h15 && regs.counts[CntRefusedWrites] == 1,
          "WATCHDOG refused in the run state");
    check(bz_reg_model::counter_index(8'h6A) == 25 && bz_reg_model::counter_index(8'h6D) == 26 &&
          bz_reg_model::counter_index(8'h69) == -1 && bz_reg_model::counter_index(8'h6E) == -1 &&
          bz_reg_model::counter_index(8'h62) == -1 && bz_reg_model::counter_address(26) == 8'h6C,
          "watchdog counter addresses");

    // a grid, a readout, a store and an I2C recovery
    regs.recovery(ScopeGrid, MonLock);
    regs.recovery(ScopeReadout, MonReadout);
    regs.recovery(ScopeDecStore, MonScrub);
    regs.recovery(ScopeI2c, MonI2c);
    regs.i2c_write(RegWdCounterBase, none);
    regs.i2c_read(4, data);
    check(data[0] == 3 && data[1] == 0 && data[2] == 1 && data[3] == 0,
          $sformatf("SEFI_RECOVERIES and I2C_TIMEOUTS read %p", data));
    regs.i2c_write(RegWatchdog, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h75, $sformatf("WATCHDOG with TAG_UNSYNC and RESTORING reads %h", data[0]));
    regs.i2c_write(RegSticky2, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'hC0, $sformatf("STICKY2 %h with WD_LOCK and WD_SCRUB", data[0]));
    regs.i2c_write(RegSticky3, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h03, $sformatf("STICKY3 %h with WD_READOUT and WD_I2C", data[0]));
    regs.i2c_write(RegSticky3, '{8'h01});
    regs.i2c_write(RegSticky3, none);
    regs.i2c_read(1, data);
    check(data[0] == 8'h02, "WD_READOUT cleared by writing 1");
    regs.i2c_write(RegCtrl, '{8'h03});
    check(regs.counter_value(CntSefiRecoveries) == 0 && regs.counter_value(CntI2cTimeouts) == 0,
          "CTRL.CLEAR clears counters 25 and 26");
  endtask

  // a readout recovery with eight entries held and drops on the youngest, and accepts
  // decided around its reset cycles
  task automatic check_readout_recovery();
    bz_readout_model readout = new();
    bz_slot_out target = new();
    longint first;
    target.present = 1'b1;
    target.raw = '0;
    for (longint s = 100; s < 120; s++) begin
      readout.accept(s, target);
      readout.note_slot(s);
    end
    check(readout.pending_records() == 20 && readout.counts[CntDroppedAccepts] == 12,
          "eight entries and twelve drops owed");
    first = slot_cycle(120, 3);
    readout.recover(first);
    check(readout.counts[CntLostRecords] == 20 && readout.pending_records() == 0,
          "every owed record lost");
    check(readout.in_use(first - 1) == 8 && readout.in_use(first) == 0,
          "entries free from the first reset cycle");
    readout.accept(121, target);
    check(readout.counts[CntLostRecords] == 21 && readout.pending_records() == 0,
          "accept decided in the reset cycles lost");
    readout.accept(122, target);
    check(readout.pending_records() == 1 && readout.stream[$].event_number == 24'd21,
          "accept after the reset keeps its event number");
    check(readout.counts[CntAccepts] == 22, "every accept counted");
  endtask

  // a grid recovery under traffic: the slot under way, the numbers, training and TAG_UNSYNC
  // until both resets, suspect frames, and a copy cut in flight
  task automatic check_grid_recovery();
    bz_model_params params = new();
    bz_chain_model chain;
    bz_slot_in in;
    bz_slot_out out;
    int suspect_before;
    params.draw(13);
    chain = new(params);
    chain.cfg = bz_model_params::draw_cfg();
    chain.cfg.latency = 8'd40;
    chain.cfg.align_len = 8'd2;
    chain.cfg.prbs_len = 16'd3;
    chain.note_run(-1, 1'b1);
    for (int s = 0; s < 60; s++) begin
      in = new();
      for (int q = 0; q < WordsPerFrame; q++) begin
        in.valid[q] = 1'b1;
        in.first[q] = (q == 0);
        in.data[q]  = {16{12'(500 + 7 * s + q)}};
      end
      if (s == 57) begin
        in.fc_bytes.push_back(bz_fc_codec::encode(FcAccept));
        in.fc_phases.push_back(0);
      end
      out = chain.step(in);
      if (s >= 9) chain.hist_frame(s - 9, 1'b0, 1'b0);
    end

    // reset in phase 3 of slot 60, after the accept of slot 58 and the one of slot 60
    in = new();
    in.fc_bytes.push_back(bz_fc_codec::encode(FcAccept));
    in.fc_phases.push_back(0);
    for (int q = 0; q < 3; q++) begin
      in.valid[q] = 1'b1;
      in.first[q] = (q == 0);
    end
    out = chain.step(in);
    in = new();
    chain.grid_cut(in, slot_cycle(61, 3));
    check(chain.readout.stream.size() == 2 && chain.readout.stream[1].kind == RecNoData,
          "copy of the accept two cycles before the reset cut");
    check(chain.readout.stream[0].kind == RecData && chain.readout.stream[0].no_data_allowed,
          "copy of the accept 14 cycles before the reset may be cut");
    check(chain.tag_unsync, "TAG_UNSYNC set by the recovery");
    check(chain.history[53].final_flags && !chain.history[53].lost && chain.history[54].lost,
          "frames requested before the reset kept, the others lost");
    check(chain.hist.state.next_boundary == 62, "every boundary before the reset processed");

    chain.relock(1000);
    suspect_before = chain.counts[CntSuspectFrames];
    for (int s = 0; s < 40; s++) begin
      in = new();
      for (int q = 0; q < WordsPerFrame; q++) begin
        in.valid[q] = 1'b1;
        in.first[q] = (q == 0);
        in.data[q]  = {16{12'(900 + 3 * s + q)}};
      end
      if (s == 11) begin
        in.fc_bytes.push_back(bz_fc_codec::encode(FcPeriodReset));
        in.fc_phases.push_back(2);
      end
      if (s == 19) begin
        in.fc_bytes.push_back(bz_fc_codec::encode(FcCrossingReset));
        in.fc_phases.push_back(1);
      end
      out = chain.step(in);
      check(out.crossing == 12'((s < 20) ? s : s - 20), $sformatf("slot %0d crossing after relock", s));
      check(out.unsync == (s < 20), $sformatf("slot %0d unsynchronized %b", s, out.unsync));
      check(out.in_training == (s < 5), $sformatf("slot %0d training %b", s, out.in_training));
      if (s == 0) check(out.frame_no_throttle[117:116] == CtrlAlign, "alignment from slot 0");
      if (s >= 9) chain.hist_frame(s - 9, 1'b0, 1'b0);
    end
    check(!chain.tag_unsync, "TAG_UNSYNC cleared at slot 20");
    check(chain.counts[CntSuspectFrames] - suspect_before == 15,
          "data frames 5 to 19 suspect and counted");
    check(chain.history[12].suspect && !chain.history[20].suspect, "suspect until slot 20");
    check(chain.counts[CntTrainingFrames] == 5 && chain.counts[CntLinkResets] == 0,
          "training after the relock counted as training frames only");
  endtask

  initial begin
    check_crc();
    check_records();
    check_registers();
    check_decoder_registers();
    check_fast_commands();
    check_vectors("");
    check_vectors("_zero");
    check_vectors("_odd");
    check_decoder_vectors("", "dec_params.hex");
    check_decoder_vectors("_zero", "dec_params.hex");
    check_decoder_vectors("_odd", "dec_params.hex");
    check_decoder_vectors("_full", "dec_params_full.hex");
    check_drawn_decoder();
    check_shape_vectors("s1f2k16");
    check_shape_vectors("s1f1");
    check_shape_vectors("s2f4k8");
    check_shape_vectors("k1");
    check_stride1_geometry();
    check_shape_masking();
    check_shape_registers();
    check_chain();
    check_readout();
    check_half_frame();
    check_packing();
    check_best_code();
    check_best_list();
    check_best_capture();
    check_prbs_widths();
    check_shape_rule();
    check_format_chain();
    check_payload_chain();
    check_payload_register();
    check_super_code();
    check_super_cells();
    check_super_field();
    check_super_chain();
    check_super_link_chain();
    check_super_vectors("super_full");
    check_super_vectors("super_full_s0");
    check_super_vectors("super_half");
    check_latent_width();
    check_hist_bins();
    check_hist_counting();
    check_hist_exclusion();
    check_hist_host();
    check_hist_errors();
    check_hist_registers();
    check_hist_chain();
    check_watchdog_registers();
    check_readout_recovery();
    check_grid_recovery();
    if (errors != 0 || checks < 3 * MinFrames * 22 + 4 * MinFrames * (16 + 64 + 3) + 16 * 38 +
                                4 * 160 * (16 + 64 + 6) + 2 * 160 * 64 + 3 * 128 + 40 * 100 + 80)
      $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("TEST PASSED model: %0d checks", checks);
    $finish;
  end

endmodule
