`timescale 1ns / 1ps

module tb_common;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // watchdog
  initial begin
    #20000000;
    $fatal(1, "watchdog: test hung");
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // secded of every width in use
  localparam int unsigned W16 = 16;
  localparam int unsigned W17 = 17;
  localparam int unsigned W96 = 96;
  localparam int unsigned C16 = W16 + bz_pkg::secded_check_bits(W16);
  localparam int unsigned C17 = W17 + bz_pkg::secded_check_bits(W17);
  localparam int unsigned C96 = W96 + bz_pkg::secded_check_bits(W96);

  logic [W16-1:0] data16, out16;
  logic [C16-1:0] code16, bad16;
  logic single16, double16;
  logic [W17-1:0] data17, out17;
  logic [C17-1:0] code17, bad17;
  logic single17, double17;
  logic [W96-1:0] data96, out96;
  logic [C96-1:0] code96, bad96;
  logic single96, double96;

  bz_secded_enc #(.DataWidth(W16)) u_enc16 (.data_i(data16), .code_o(code16));
  bz_secded_dec #(.DataWidth(W16)) u_dec16 (.code_i(bad16), .data_o(out16), .single_o(single16), .double_o(double16));
  bz_secded_enc #(.DataWidth(W17)) u_enc17 (.data_i(data17), .code_o(code17));
  bz_secded_dec #(.DataWidth(W17)) u_dec17 (.code_i(bad17), .data_o(out17), .single_o(single17), .double_o(double17));
  bz_secded_enc #(.DataWidth(W96)) u_enc96 (.data_i(data96), .code_o(code96));
  bz_secded_dec #(.DataWidth(W96)) u_dec96 (.code_i(bad96), .data_o(out96), .single_o(single96), .double_o(double96));

  // every single and double error of a few random words per width
  task automatic test_secded();
    check(C16 == 22 && C17 == 23 && C96 == 104, "secded code widths");
    for (int word = 0; word < 8; word++) begin
      data16 = 16'($urandom);
      data17 = 17'($urandom);
      data96 = {$urandom, $urandom, $urandom};
      #1;
      bad16 = code16;
      bad17 = code17;
      bad96 = code96;
      #1;
      check(out16 == data16 && !single16 && !double16, "secded16 clean word");
      check(out17 == data17 && !single17 && !double17, "secded17 clean word");
      check(out96 == data96 && !single96 && !double96, "secded96 clean word");
      for (int i = 0; i < C96; i++) begin
        for (int j = i; j < C96; j++) begin
          if (i < C16 && j < C16) begin
            bad16 = code16;
            bad16[i] = ~bad16[i];
            if (j != i) bad16[j] = ~bad16[j];
          end
          if (i < C17 && j < C17) begin
            bad17 = code17;
            bad17[i] = ~bad17[i];
            if (j != i) bad17[j] = ~bad17[j];
          end
          bad96 = code96;
          bad96[i] = ~bad96[i];
          if (j != i) bad96[j] = ~bad96[j];
          #1;
          if (i < C16 && j < C16) begin
            if (i == j) check(out16 == data16 && single16 && !double16, $sformatf("secded16 single bit %0d", i));
            else check(!single16 && double16, $sformatf("secded16 double bits %0d %0d", i, j));
          end
          if (i < C17 && j < C17) begin
            if (i == j) check(out17 == data17 && single17 && !double17, $sformatf("secded17 single bit %0d", i));
            else check(!single17 && double17, $sformatf("secded17 double bits %0d %0d", i, j));
          end
          if (i == j) check(out96 == data96 && single96 && !double96, $sformatf("secded96 single bit %0d", i));
          else check(!single96 && double96, $sformatf("secded96 double bits %0d %0d", i, j));
        end
      end
    end
  endtask

  // crc against catalogue check values over ascii "123456789"
  localparam logic [71:0] CheckString = "123456789";
  logic [7:0] crc8;
  logic [15:0] crc16;
  logic [31:0] word32 = 32'h0;
  logic [7:0] crc8_word;
  logic [7:0] crc8_bytes;
  logic [7:0] byte_crc0 = 8'h5A;
  logic [7:0] byte_crc1, byte_crc2, byte_crc3, byte_crc4;

  bz_crc #(.CrcWidth(8), .Poly(8'h07), .DataWidth(72)) u_crc8 (
      .crc_i (8'h00),
      .data_i(CheckString),
      .crc_o (crc8)
  );
  bz_crc #(.CrcWidth(16), .Poly(16'h1021), .DataWidth(72)) u_crc16 (
      .crc_i (16'hFFFF),
      .data_i(CheckString),
      .crc_o (crc16)
  );

  // a 32-bit step equals four byte steps
  bz_crc #(.CrcWidth(8), .Poly(8'h07), .DataWidth(32)) u_crc8_word (
      .crc_i (8'h5A),
      .data_i(word32),
      .crc_o (crc8_word)
  );
  bz_crc #(.CrcWidth(8), .Poly(8'h07), .DataWidth(8)) u_crc8_byte0 (
      .crc_i (byte_crc0),
      .data_i(word32[31:24]),
      .crc_o (byte_crc1)
  );
  bz_crc #(.CrcWidth(8), .Poly(8'h07), .DataWidth(8)) u_crc8_byte1 (
      .crc_i (byte_crc1),
      .data_i(word32[23:16]),
      .crc_o (byte_crc2)
  );
  bz_crc #(.CrcWidth(8), .Poly(8'h07), .DataWidth(8)) u_crc8_byte2 (
      .crc_i (byte_crc2),
      .data_i(word32[15:8]),
      .crc_o (byte_crc3)
  );
  bz_crc #(.CrcWidth(8), .Poly(8'h07), .DataWidth(8)) u_crc8_byte3 (
      .crc_i (byte_crc3),
      .data_i(word32[7:0]),
      .crc_o (byte_crc4)
  );

  task automatic test_crc();
    #1;
    check(crc8 == 8'hF4, $sformatf("crc-8/smbus check value %h", crc8));
    check(crc16 == 16'h29B1, $sformatf("crc-16/ibm-3740 check value %h", crc16));
    for (int n = 0; n < 100; n++) begin
      word32 = $urandom;
      #1;
      check(crc8_word == byte_crc4, "crc-8 word step equals byte steps");
    end
  endtask

  // tmr register with one copy disturbed in every cycle
  logic [2:0] tmr_rst_n;
  logic tmr_en;
  logic [11:0] tmr_d, tmr_q;
  logic tmr_mismatch;
  logic [11:0] tmr_model;

  bz_tmr_reg #(.T(logic [11:0]), .ResetValue(12'hA5C)) u_tmr (
      .clk_i     (clk),
      .rst_ni    (tmr_rst_n),
      .en_i      (tmr_en),
      .d_i       (tmr_d),
      .q_o       (tmr_q),
      .mismatch_o(tmr_mismatch)
  );

  task automatic test_tmr();
    int unsigned mismatches;
    tmr_en = 1'b0;
    tmr_d = '0;
    tmr_rst_n = 3'b000;
    @(negedge clk);
    check(tmr_q == 12'hA5C && !tmr_mismatch, "tmr reset value");
    tmr_rst_n = 3'b111;
    tmr_model = 12'hA5C;
    mismatches = 0;
    for (int n = 0; n < 500; n++) begin
      @(negedge clk);
      // disturb one copy after the edge, before the vote is sampled
      case (n % 3)
        0: u_tmr.g_copy[0].value_q = u_tmr.g_copy[0].value_q ^ 12'($urandom | 1);
        1: u_tmr.g_copy[1].value_q = u_tmr.g_copy[1].value_q ^ 12'($urandom | 1);
        default: u_tmr.g_copy[2].value_q = u_tmr.g_copy[2].value_q ^ 12'($urandom | 1);
      endcase
      #1;
      check(tmr_q == tmr_model, "tmr vote hides one upset copy");
      if (tmr_mismatch) mismatches++;
      tmr_en = ($urandom % 2) == 0;
      tmr_d = 12'($urandom);
      @(posedge clk);
      if (tmr_en) tmr_model = tmr_d;
    end
    check(mismatches == 500, "tmr mismatch flagged for every upset");
    @(negedge clk);
    tmr_en = 1'b0;
    @(negedge clk);
    check(!tmr_mismatch && tmr_q == tmr_model, "tmr repaired after one edge");
    // one copy falsely reset
    tmr_rst_n = 3'b101;
    #1;
    check(tmr_q == tmr_model, "tmr survives a reset of one copy");
    tmr_rst_n = 3'b111;
    @(negedge clk);
    @(negedge clk);
    check(!tmr_mismatch && tmr_q == tmr_model, "tmr repairs a false reset of one copy");
  endtask

  // parity register groups
  logic [69:0] par_d, par_q;
  logic par_en, par_error;

  bz_par_reg #(.Width(70)) u_par (
      .clk_i  (clk),
      .en_i   (par_en),
      .d_i    (par_d),
      .q_o    (par_q),
      .error_o(par_error)
  );

  task automatic test_par();
    for (int n = 0; n < 100; n++) begin
      @(negedge clk);
      par_en = 1'b1;
      par_d = {6'($urandom), $urandom, $urandom};
      @(negedge clk);
      par_en = 1'b0;
      check(par_q == par_d && !par_error, "par_reg holds data without error");
      u_par.data_q[n % 70] = ~u_par.data_q[n % 70];
      #1;
      check(par_error, $sformatf("par_reg flags flip of bit %0d", n % 70));
      u_par.parity_q[((n % 70) / 32 + 1) % 3] = ~u_par.parity_q[((n % 70) / 32 + 1) % 3];
      #1;
      // a second flip in another group is still seen
      check(par_error, "par_reg flags flips in two groups");
    end
  endtask

  // single-port ram
  logic ram_req, ram_we;
  logic [7:0] ram_addr;
  logic [22:0] ram_wdata, ram_rdata;
  logic [22:0] ram_model[256];

  bz_ram_1p #(.Words(256), .Width(23)) u_ram (
      .clk_i  (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  task automatic test_ram();
    for (int a = 0; a < 256; a++) begin
      @(negedge clk);
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = 8'(a);
      ram_wdata = 23'($urandom);
      ram_model[a] = ram_wdata;
    end
    for (int n = 0; n < 500; n++) begin
      @(negedge clk);
      ram_req = 1'b1;
      ram_we = ($urandom % 4) == 0;
      ram_addr = 8'($urandom);
      ram_wdata = 23'($urandom);
      if (ram_we) ram_model[ram_addr] = ram_wdata;
      else begin
        @(negedge clk);
        ram_req = 1'b0;
        check(ram_rdata == ram_model[ram_addr], "ram read returns last write");
        @(negedge clk);
        check(ram_rdata == ram_model[ram_addr], "ram read data held");
      end
    end
    ram_req = 1'b0;
  endtask

  // reset synchronizers
  logic [2:0] sync_async, sync_sync;
  logic sync_rst_n;
  logic voted;

  bz_rst_sync #(.SyncAssert(1'b0)) u_rst_async (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .rst_no(sync_async)
  );
  bz_rst_sync #(.SyncAssert(1'b1)) u_rst_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .rst_no(sync_sync)
  );
  bz_rst_vote u_vote (
      .rst_ni(sync_async),
      .rst_no(voted)
  );

  task automatic test_rst_sync();
    sync_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(sync_async == 3'b000 && sync_sync == 3'b000 && !voted, "resets asserted");
    sync_rst_n = 1'b1;
    @(posedge clk);  // edge E
    #0.1;
    check(sync_async == 3'b000, "reset still asserted after edge E");
    @(posedge clk);  // edge E+1
    #0.1;
    check(sync_async == 3'b111 && sync_sync == 3'b111 && voted, "reset released at edge E+1");
    #0.5;
    sync_rst_n = 1'b0;
    #0.1;
    check(sync_async == 3'b000, "async reset asserts at once");
    check(sync_sync == 3'b111, "sync-assert reset waits for an edge");
    @(posedge clk);
    #0.1;
    check(sync_sync == 3'b101 || sync_sync == 3'b111, "sync-assert reset in flight");
    @(posedge clk);
    #0.1;
    check(sync_sync == 3'b000, "sync-assert reset asserted after two edges");
    // an upset in one synchronizer leaves the vote alone
    sync_rst_n = 1'b1;
    repeat (3) @(posedge clk);
    #0.1;
    u_rst_async.g_sync[1].stage_q[1] = 1'b0;
    #1;
    check(voted, "vote ignores one false reset");
  endtask

  // parameter banks, the encoder's dense weights of the last latent and the decoder's
  // dense weights of the last filter
  localparam int unsigned EncCount = bz_pkg::DenseInputs;
  localparam int unsigned EncBase = bz_pkg::ParamDenseWeightBase + (bz_pkg::NumLatents - 1) * EncCount;
  localparam int unsigned DecCount = bz_pkg::ConvOutSize * bz_pkg::ConvOutSize * bz_pkg::NumLatents;
  localparam int unsigned DecBase = bz_pkg::DecWeightBase + (bz_pkg::NumFilters - 1) * DecCount;
  localparam int unsigned BankWidth = bz_pkg::WeightWidth;
  localparam int unsigned EncSelectWidth = 1 + $clog2(EncCount);
  localparam int unsigned DecSelectWidth = 1 + $clog2(DecCount);
  localparam int unsigned BankWordsMax = DecCount;
  localparam int unsigned SelectWidthMax = DecSelectWidth;

  logic [2:0] enc_rst_n, dec_rst_n;
  bz_pkg::bz_param_wr_t enc_wr, dec_wr;
  logic [EncCount-1:0][BankWidth-1:0] enc_words;
  logic [DecCount-1:0][BankWidth-1:0] dec_words;
  logic [EncCount-1:0] enc_errors;
  logic [DecCount-1:0] dec_errors;
  logic enc_mismatch, dec_mismatch;

  bz_param_bank #(
      .BaseAddr(EncBase),
      .Count   (EncCount),
      .Width   (BankWidth),
      .Map     (bz_pkg::EncoderMap)
  ) u_enc_bank (
      .clk_i     (clk),
      .rst_ni    (enc_rst_n),
      .param_wr_i(enc_wr),
      .words_o   (enc_words),
      .error_o   (enc_errors),
      .mismatch_o(enc_mismatch)
  );

  bz_param_bank #(
      .BaseAddr(DecBase),
      .Count   (DecCount),
      .Width   (BankWidth),
      .Map     (bz_pkg::DecoderMap)
  ) u_dec_bank (
      .clk_i     (clk),
      .rst_ni    (dec_rst_n),
      .param_wr_i(dec_wr),
      .words_o   (dec_words),
      .error_o   (dec_errors),
      .mismatch_o(dec_mismatch)
  );

  // bench copy of every word and whether it should fail parity
  logic [BankWidth-1:0] bank_model[2][BankWordsMax];
  logic bank_bad[2][BankWordsMax];

  function automatic int unsigned bank_count(input int bank);
    return (bank == 0) ? EncCount : DecCount;
  endfunction

  function automatic int unsigned bank_base(input int bank);
    return (bank == 0) ? EncBase : DecBase;
  endfunction

  function automatic bz_pkg::param_map_t bank_map(input int bank);
    return (bank == 0) ? bz_pkg::EncoderMap : bz_pkg::DecoderMap;
  endfunction

  function automatic string bank_name(input int bank);
    return (bank == 0) ? "encoder" : "decoder";
  endfunction

  function automatic int unsigned select_width(input int bank);
    return (bank == 0) ? EncSelectWidth : DecSelectWidth;
  endfunction

  function automatic logic [BankWidth-1:0] bank_word(input int bank, input int i);
    return (bank == 0) ? enc_words[i] : dec_words[i];
  endfunction

  function automatic logic bank_error(input int bank, input int i);
    return (bank == 0) ? enc_errors[i] : dec_errors[i];
  endfunction

  function automatic logic [SelectWidthMax-1:0] select_copy(input int bank, input int k);
    if (bank == 0) begin
      case (k)
        0: return SelectWidthMax'(u_enc_bank.u_select.g_copy[0].value_q);
        1: return SelectWidthMax'(u_enc_bank.u_select.g_copy[1].value_q);
        default: return SelectWidthMax'(u_enc_bank.u_select.g_copy[2].value_q);
      endcase
    end
    case (k)
      0: return SelectWidthMax'(u_dec_bank.u_select.g_copy[0].value_q);
      1: return SelectWidthMax'(u_dec_bank.u_select.g_copy[1].value_q);
      default: return SelectWidthMax'(u_dec_bank.u_select.g_copy[2].value_q);
    endcase
  endfunction

  task automatic set_select_copy(input int bank, input int k, input logic [SelectWidthMax-1:0] value);
    if (bank == 0) begin
      case (k)
        0: u_enc_bank.u_select.g_copy[0].value_q = value[EncSelectWidth-1:0];
        1: u_enc_bank.u_select.g_copy[1].value_q = value[EncSelectWidth-1:0];
        default: u_enc_bank.u_select.g_copy[2].value_q = value[EncSelectWidth-1:0];
      endcase
    end else begin
      case (k)
        0: u_dec_bank.u_select.g_copy[0].value_q = value[DecSelectWidth-1:0];
        1: u_dec_bank.u_select.g_copy[1].value_q = value[DecSelectWidth-1:0];
        default: u_dec_bank.u_select.g_copy[2].value_q = value[DecSelectWidth-1:0];
      endcase
    end
  endtask

  task automatic set_bank_rst(input int bank, input logic [2:0] value);
    if (bank == 0) enc_rst_n = value;
    else dec_rst_n = value;
  endtask

  // broadcast of one word, with its parity inverted on request
  task automatic drive_write(input int bank, input int offset, input logic [BankWidth-1:0] data,
                             input logic flip);
    bz_pkg::bz_param_wr_t wr;
    wr.valid = 1'b1;
    wr.addr = bz_pkg::ParamAddrWidth'(bank_base(bank) + offset);
    wr.data = bz_pkg::ParamDataWidth'(data);
    wr.parity = bz_pkg::map_parity(bank_map(bank), wr.addr, wr.data) ^ flip;
    if (bank == 0) enc_wr = wr;
    else dec_wr = wr;
    bank_model[bank][offset] = data;
    bank_bad[bank][offset] = flip;
  endtask

  task automatic drive_idle(input int bank);
    bz_pkg::bz_param_wr_t wr;
    wr = {1'b0, bz_pkg::ParamAddrWidth'($urandom), bz_pkg::ParamDataWidth'($urandom), 1'($urandom)};
    if (bank == 0) enc_wr = wr;
    else dec_wr = wr;
  endtask

  function automatic logic [BankWidth-1:0] fresh_word(input int bank, input int offset);
    logic [BankWidth-1:0] data;
    do data = BankWidth'($urandom); while (data == bank_model[bank][offset]);
    return data;
  endfunction

  // every word but the skipped one against the bench copy
  task automatic check_bank(input int bank, input int skip, input string what);
    string changed = "";
    string flagged = "";
    for (int i = 0; i < int'(bank_count(bank)); i++) begin
      if (i == skip) continue;
      if (bank_word(bank, i) != bank_model[bank][i] || bank_error(bank, i) != bank_bad[bank][i]) begin
        changed = {changed, $sformatf(" %0d (%h, error %b, expected %h, error %b)", i,
                                      bank_word(bank, i), bank_error(bank, i),
                                      bank_model[bank][i], bank_bad[bank][i])};
      end
      if (bank_error(bank, i) && !bank_bad[bank][i]) flagged = {flagged, $sformatf(" %0d", i)};
    end
    check(changed == "", $sformatf("%s bank %s, words changed at offsets%s", bank_name(bank),
                                   what, changed));
    check(flagged == "", $sformatf("%s bank %s, new parity errors at offsets%s", bank_name(bank),
                                   what, flagged));

    // take the bank as it reads after a reported error, so that one fault is counted once
    if (changed != "") begin
      for (int i = 0; i < int'(bank_count(bank)); i++) begin
        if (i == skip) continue;
        bank_model[bank][i] = bank_word(bank, i);
        bank_bad[bank][i] = bank_error(bank, i);
      end
    end
  endtask

  task automatic fill_bank(input int bank);
    for (int i = 0; i < int'(bank_count(bank)); i++) begin
      @(negedge clk);
      drive_write(bank, i, BankWidth'($urandom), ($urandom % 8) == 0);
    end
    @(negedge clk);
    drive_idle(bank);
    @(negedge clk);
    check_bank(bank, -1, "after fill");
  endtask

  task automatic normal_writes(input int bank, input int writes);
    int offset;
    for (int n = 0; n < writes; n++) begin
      @(negedge clk);
      offset = $urandom % bank_count(bank);
      drive_write(bank, offset, fresh_word(bank, offset), ($urandom % 8) == 0);
    end
    @(negedge clk);
    drive_idle(bank);
    @(negedge clk);
    check_bank(bank, -1, "writes after reset");
  endtask

  // Reset falls late in the cycle before the write edge and reaches the select bits at
  // different times. After the reset has cleared whatever it clears, the bits it has not
  // yet reached are put back from a snapshot, and the edge comes with the reset still low.
  task automatic torn_write(input int bank, input int target, input logic [SelectWidthMax-1:0] cleared);
    logic [BankWidth-1:0] old_word, new_word;
    logic old_bad;
    logic [SelectWidthMax-1:0] snapshot[3];
    logic [SelectWidthMax-1:0] in_flight;
    logic kept, written;
    string what;

    old_word = bank_model[bank][target];
    old_bad = bank_bad[bank][target];
    new_word = fresh_word(bank, target);
    what = $sformatf("torn write of %h to offset %0d, select bits ", new_word, target);
    for (int b = int'(select_width(bank)) - 1; b >= 0; b--) what = {what, cleared[b] ? "1" : "0"};
    what = {what, " cleared"};

    @(negedge clk);
    drive_write(bank, target, new_word, 1'b0);
    @(negedge clk);
    drive_idle(bank);
    #0.5;
    in_flight = SelectWidthMax'((1 << (select_width(bank) - 1)) | target);
    for (int k = 0; k < 3; k++) snapshot[k] = select_copy(bank, k);
    check(snapshot[0] == in_flight && snapshot[1] == in_flight && snapshot[2] == in_flight,
          $sformatf("%s bank %s, select holds the write", bank_name(bank), what));
    set_bank_rst(bank, 3'b000);
    #0.1;
    for (int k = 0; k < 3; k++) begin
      set_select_copy(bank, k, (select_copy(bank, k) & cleared) | (snapshot[k] & ~cleared));
    end

    // write edge
    @(posedge clk);
    @(negedge clk);
    // the write in flight completes whole
    kept = bank_word(bank, target) == old_word && bank_error(bank, target) == old_bad;
    written = bank_word(bank, target) == new_word && !bank_error(bank, target);
    check(written, $sformatf("%s bank %s, target reads %h error %b, old %h error %b",
                             bank_name(bank), what, bank_word(bank, target),
                             bank_error(bank, target), old_word, old_bad));
    if (kept) begin
      bank_model[bank][target] = old_word;
      bank_bad[bank][target] = old_bad;
    end else if (!written) begin
      bank_model[bank][target] = bank_word(bank, target);
      bank_bad[bank][target] = bank_error(bank, target);
    end
    check_bank(bank, target, what);

    // released just after an edge, as by the reset synchronizer
    @(posedge clk);
    #0.1;
    set_bank_rst(bank, 3'b111);
  endtask

  task automatic test_param_bank();
    logic [SelectWidthMax-1:0] masks[$];
    int targets[4];
    int unsigned width;

    enc_rst_n = 3'b000;
    dec_rst_n = 3'b000;
    drive_idle(0);
    drive_idle(1);
    repeat (2) @(negedge clk);
    @(posedge clk);
    #0.1;
    enc_rst_n = 3'b111;
    dec_rst_n = 3'b111;

    for (int bank = 0; bank < 2; bank++) begin
      fill_bank(bank);
      width = select_width(bank);

      // each select bit alone, then a few groups of bits, the hit being the top bit
      masks.delete();
      for (int b = 0; b < int'(width); b++) masks.push_back(SelectWidthMax'(1 << b));
      masks.push_back(SelectWidthMax'(3));
      masks.push_back(SelectWidthMax'((1 << (width - 1)) - 4));
      masks.push_back(SelectWidthMax'((1 << (width - 1)) - 1));
      masks.push_back(SelectWidthMax'((1 << (width - 1)) | 3));
      masks.push_back(SelectWidthMax'((1 << width) - 1));
      repeat (2) masks.push_back(SelectWidthMax'($urandom % (1 << width)));

      targets[0] = bank_count(bank) - 1;
      targets[1] = bank_count(bank) - 4;
      targets[2] = $urandom % bank_count(bank);
      targets[3] = $urandom % bank_count(bank);
      foreach (masks[m]) begin
        foreach (targets[t]) begin
          torn_write(bank, targets[t], masks[m]);
          normal_writes(bank, 6);
        end
      end
    end
  endtask

  initial begin
    ram_req = 1'b0;
    par_en = 1'b0;
    test_secded();
    test_crc();
    test_tmr();
    test_par();
    test_ram();
    test_rst_sync();
    test_param_bank();
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    end
  end

endmodule
