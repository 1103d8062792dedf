`timescale 1ns / 1ps

// golden sram columns of the flattened netlist; BZ_GATE_RTL runs the same test on the rtl
`ifndef BZ_GOLDEN_LOW
`define BZ_GOLDEN_LOW dut.\u_store.u_golden.g_column[0].g_4096x16.u_macro .u_array.mem
`endif
`ifndef BZ_GOLDEN_HIGH
`define BZ_GOLDEN_HIGH dut.\u_store.u_golden.g_column[1].g_4096x8.u_macro .u_array.mem
`endif
`ifndef BZ_DEC_GOLDEN_LOW
`define BZ_DEC_GOLDEN_LOW dut.\u_dec_store.u_golden.g_column[0].g_4096x16.u_macro .u_array.mem
`endif
`ifndef BZ_DEC_GOLDEN_HIGH
`define BZ_DEC_GOLDEN_HIGH dut.\u_dec_store.u_golden.g_column[1].g_4096x8.u_macro .u_array.mem
`endif

module tb_gate;

  localparam real ClockPeriod = 15.625;
  localparam integer ParamWords = 2373;
  localparam integer DecParamWords = 2253;
  localparam integer DecModes = 4;
  localparam integer CaseFrames = 200;
  localparam integer WriteBytes = 10;
  localparam integer I2cHalfBit = 32;
  localparam integer FillCycles = 2747;
  localparam integer Latency = 32;
  localparam [6:0] I2cAddress = 7'b1001_000;
  localparam [7:0] RegCtrl = 8'h02;
  localparam [7:0] RegStatus = 8'h03;
  localparam [7:0] RegAnomalyMode = 8'h06;
  localparam [7:0] RegActShift = 8'h09;
  localparam [7:0] RegDecDenseShift = 8'h12;
  localparam [7:0] RegShape = 8'h52;
  localparam [7:0] RegTrigPayload = 8'hF4;
  localparam [7:0] StatusRun = 8'h02;
  localparam [7:0] StatusDecEnabled = 8'h40;
  localparam [7:0] StatusDecSwept = 8'h80;
  // bit 0 either, bit 1 reconstruction: both fields enabled and different
  localparam [3:0] DefaultAnomalyMode = 4'b01_10;
  localparam integer SweptPolls = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg fe_valid = 1'b0;
  reg fe_first = 1'b0;
  reg [191:0] fe_data = '0;
  reg scl = 1'b1;
  reg sda_drive = 1'b1;

  wire sda_oe;
  wire sda_line = sda_drive & ~sda_oe;
  wire cal_pulse;
  wire trig_valid;
  wire trig_first;
  wire [31:0] trig_data;
  wire ro_valid;
  wire ro_first;
  wire ro_last;
  wire [31:0] ro_data;

  bz_top dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fe_valid_i  (fe_valid),
      .fe_first_i  (fe_first),
      .fe_data_i   (fe_data),
      .fc_valid_i  (1'b0),
      .fc_data_i   (8'h00),
      .cal_pulse_o (cal_pulse),
      .scl_i       (scl),
      .sda_i       (sda_line),
      .sda_oe_o    (sda_oe),
      .i2c_addr_i  (I2cAddress[2:0]),
      .trig_valid_o(trig_valid),
      .trig_first_o(trig_first),
      .trig_data_o (trig_data),
      .ro_valid_o  (ro_valid),
      .ro_ready_i  (1'b1),
      .ro_first_o  (ro_first),
      .ro_last_o   (ro_last),
      .ro_data_o   (ro_data)
  );

  always #(ClockPeriod / 2) clk = ~clk;

  // cycle count, watchdog and verdict
  integer cycle = 0;
  integer cycle_limit = 1000;
  integer frames = CaseFrames;
  integer errors = 0;
  reg checking = 1'b0;
  reg reset_only = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) begin
      $display("TEST FAILED gate: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (cycle % 500 == 0) begin
      $display("at cycle %0d", cycle);
      $fflush();
    end
  end

  task automatic error(input [8*200-1:0] message);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR cycle %0d: %0s", cycle, message);
    end
  endtask

  // control outputs must be known in every cycle once the block is out of reset
  wire [39:0] control = {
    trig_valid, trig_first, trig_data, ro_valid, ro_first, ro_last, sda_oe, cal_pulse
  };
  integer unknown_cycles = 0;

  always @(negedge clk) begin
    if (checking && ^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles <= 5)
        $display("ERROR cycle %0d: unknown control output, trig_valid %b trig_first %b trig_data %h ro_valid %b ro_first %b ro_last %b sda_oe %b cal_pulse %b",
                 cycle, trig_valid, trig_first, trig_data, ro_valid, ro_first, ro_last, sda_oe,
                 cal_pulse);
    end
  end

  // case files
  reg [15:0] params[0:ParamWords-1];
  reg [191:0] words[0:4*CaseFrames-1];
  reg [127:0] expected[0:CaseFrames-1];
  reg [7:0] shifts[0:3];
  reg [15:0] dec_params[0:DecParamWords-1];
  // anomaly bits of frame n with both fields at mode m in bits 2m+1:2m
  reg [2*DecModes-1:0] dec_anomaly[0:CaseFrames-1];
  reg [7:0] dec_shifts[0:1];
  reg [3:0] anomaly_mode;
  reg decoder_enabled;
  reg [8*64-1:0] cases_dir;

  // plain set, one mask of a mask set or a format set: frame n of mask k is line
  // k * case_frames + n of the expected files, and every mask runs the same frames. A mask
  // or format set takes every setting from its own settings file.
  reg mask_set;
  reg format_set;
  reg own_settings;
  reg [8*32-1:0] mask_name;
  reg [8*32-1:0] format_name;
  reg [8*32-1:0] mask_cases;
  reg [8*64-1:0] params_file;
  reg [8*64-1:0] frames_file;
  reg [8*64-1:0] expected_file;
  reg [8*64-1:0] dec_params_file;
  reg [8*64-1:0] expected_dec_file;
  reg [8*64-1:0] settings_file;
  integer case_frames;
  integer mask_index;
  integer mask_count;
  integer first_line;
  reg [63:0] dead_mask;
  reg [15:0] shape;
  reg [1:0] trig_payload;
  reg payload_found;
  integer settings_mode;
  integer settings_found;
  integer settings_enc_shifts;
  integer settings_dec_shifts;

  function automatic integer open_case(input [8*64-1:0] name);
    reg [8*192-1:0] path;
    begin
      $sformat(path, "%0s/%0s", cases_dir, name);
      open_case = $fopen(path, "r");
      if (open_case == 0) begin
        $display("TEST FAILED gate: cannot open %0s", path);
        $finish;
      end
    end
  endfunction

  task automatic load_cases;
    integer file;
    integer count;
    integer lines;
    integer fields;
    integer latent[0:19];
    reg [127:0] frame;
    reg [8*1024-1:0] line;
    integer found;
    integer other_shifts;
    integer frames_value;
    begin
      file = open_case(params_file);
      count = 0;
      while (!$feof(file)) begin
        line = 0;
        if ($fgets(line, file) && count < ParamWords) begin
          if ($sscanf(line, "%h", params[count]) == 1) count = count + 1;
        end
      end
      $fclose(file);
      if (count != ParamWords) begin
        $display("TEST FAILED gate: %0d words in %0s", count, params_file);
        $finish;
      end

      file  = open_case(frames_file);
      count = 0;
      while (!$feof(file)) begin
        line = 0;
        if ($fgets(line, file) && count < 4 * frames) begin
          if ($sscanf(line, "%h", words[count]) == 1) count = count + 1;
        end
      end
      $fclose(file);
      if (count != 4 * frames) begin
        $display("TEST FAILED gate: %0d words in %0s", count, frames_file);
        $finish;
      end

      file  = open_case(expected_file);
      count = 0;
      lines = 0;
      while (!$feof(file)) begin
        line = 0;
        if ($fgets(line, file)) begin
          fields = $sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %h",
              latent[0], latent[1], latent[2], latent[3], latent[4], latent[5], latent[6],
              latent[7], latent[8], latent[9], latent[10], latent[11], latent[12], latent[13],
              latent[14], latent[15], latent[16], latent[17], latent[18], latent[19],
              frame
          );
          if (fields == 21) begin
            if (lines >= first_line && count < frames) begin
              expected[count] = frame;
              count = count + 1;
            end
            lines = lines + 1;
          end
        end
      end
      $fclose(file);
      if (count != frames) begin
        $display("TEST FAILED gate: %0d frames in %0s", count, expected_file);
        $finish;
      end
      if (mask_set && lines != mask_count * case_frames) begin
        $display("TEST FAILED gate: %0d lines in %0s, %0d masks of %0d frames named", lines,
                 expected_file, mask_count, case_frames);
        $finish;
      end

      // a mask set's shifts are in the mask's settings file, counted when the initial
      // block read it
      if (own_settings) count = settings_enc_shifts;
      else read_settings("settings.txt", found, count, other_shifts, frames_value);
      if (count != 4) begin
        $display("TEST FAILED gate: %0d shifts in %0s", count,
                 own_settings ? settings_file : "settings.txt");
        $finish;
      end

      // every frame of the expected file carries its own CRC-8, and on the half link its
      // link words carry 0 in bits 31:16
      for (count = 0; count < frames; count = count + 1) begin
        frame = frame_of(expected[count]);
        if (crc8(frame) !== frame[7:0] || words_of(frame) !== expected[count]) begin
          $display("TEST FAILED gate: frame %0d of %0s is %h, not a frame of SHAPE %h with its CRC-8 %h",
                   count, expected_file, expected[count], shape, crc8(frame));
          $finish;
        end
      end
    end
  endtask

  task automatic load_decoder_cases;
    integer file;
    integer count;
    integer field;
    integer character;
    integer value;
    integer ignored;
    reg [1:0] bits[0:DecModes+1];
    reg [8*1024-1:0] line;
    integer found;
    integer other_shifts;
    integer frames_value;
    reg [127:0] frame;
    begin
      file = open_case(dec_params_file);
      count = 0;
      while (!$feof(file)) begin
        line = 0;
        if ($fgets(line, file) && count < DecParamWords) begin
          if ($sscanf(line, "%h", dec_params[count]) == 1) count = count + 1;
        end
      end
      $fclose(file);
      if (count != DecParamWords) begin
        $display("TEST FAILED gate: %0d words in %0s", count, dec_params_file);
        $finish;
      end

      // per frame: 64 rebuilt activations and err, then the distance bits, the
      // reconstruction bits and the anomaly bits of modes 0 to 3, each as bit 1 then bit 0
      file = open_case(expected_dec_file);
      character = $fgetc(file);
      while (character == "#") begin
        ignored = $fgets(line, file);
        character = $fgetc(file);
      end
      ignored = $ungetc(character, file);
      for (count = 0; count < first_line; count = count + 1) begin
        line = 0;
        if (!$fgets(line, file)) begin
          $display("TEST FAILED gate: %0s ends before line %0d", expected_dec_file, first_line);
          $finish;
        end
      end
      for (count = 0; count < frames; count = count + 1) begin
        for (field = 0; field < 65; field = field + 1) begin
          if ($fscanf(file, "%d", value) != 1) begin
            $display("TEST FAILED gate: frame %0d of %0s is short", count, expected_dec_file);
            $finish;
          end
        end
        for (field = 0; field < DecModes + 2; field = field + 1) begin
          if ($fscanf(file, "%b", bits[field]) != 1) begin
            $display("TEST FAILED gate: frame %0d of %0s is short", count, expected_dec_file);
            $finish;
          end
        end
        // both case files must agree on the distance bits
        frame = frame_of(expected[count]);
        if (bits[0] !== frame[(shape[14] ? 53 : 117)-:2]) begin
          $display("TEST FAILED gate: distance bits of frame %0d differ between the case files",
                   count);
          $finish;
        end
        dec_anomaly[count] = {bits[5], bits[4], bits[3], bits[2]};
      end
      $fclose(file);

      if (own_settings) count = settings_dec_shifts;
      else read_settings("settings_dec.txt", found, other_shifts, count, frames_value);
      if (count != 2) begin
        $display("TEST FAILED gate: %0d decoder shifts in %0s", count,
                 own_settings ? settings_file : "settings_dec.txt");
        $finish;
      end
    end
  endtask

  // One settings file of scripts/gen_cases.py, a "name value" line per setting and
  // DEAD_MASK as 16 hex digits with channel 63 first. Each setting goes to its register
  // image, a shape field into its bits of SHAPE after its range check; an unknown or
  // unreadable setting fails the test. found counts every setting, enc_shifts and
  // dec_shifts_found the shifts of each kind, and frames_value is the frames line's value.
  task automatic read_settings(input [8*64-1:0] file_name, output integer found,
                               output integer enc_shifts, output integer dec_shifts_found,
                               output integer frames_value);
    integer file;
    integer value;
    reg in_range;
    reg [8*1024-1:0] line;
    reg [8*32-1:0] name;
    begin
      file = open_case(file_name);
      found = 0;
      trig_payload = 2'd0;
      payload_found = 1'b0;
      enc_shifts = 0;
      dec_shifts_found = 0;
      frames_value = -1;
      while (!$feof(file)) begin
        line = 0;
        if ($fgets(line, file) && $sscanf(line, "%s", name) == 1 && name != "#") begin
          if (name == "dead_mask") begin
            if ($sscanf(line, "%s %h", name, dead_mask) != 2) begin
              $display("TEST FAILED gate: dead_mask of %0s unreadable", file_name);
              $finish;
            end
          end else if ($sscanf(line, "%s %d", name, value) != 2) begin
            $display("TEST FAILED gate: setting %0s of %0s unreadable", name, file_name);
            $finish;
          end else begin
            in_range = 1'b1;
            case (name)
              "act_shift": begin
                shifts[0] = value;
                enc_shifts = enc_shifts + 1;
              end
              "conv_shift": begin
                shifts[1] = value;
                enc_shifts = enc_shifts + 1;
              end
              "dense_shift": begin
                shifts[2] = value;
                enc_shifts = enc_shifts + 1;
              end
              "esum_shift": begin
                shifts[3] = value;
                enc_shifts = enc_shifts + 1;
              end
              "dec_dense_shift": begin
                dec_shifts[0] = value;
                dec_shifts_found = dec_shifts_found + 1;
              end
              "dec_conv_shift": begin
                dec_shifts[1] = value;
                dec_shifts_found = dec_shifts_found + 1;
              end
              "conv_stride": begin
                in_range = value == 1 || value == 2;
                shape[3] = value == 2;
              end
              "conv_filters": begin
                in_range = value >= 1 && value <= 8;
                shape[2:0] = 3'(value - 1);
              end
              "latents": begin
                in_range = value >= 1 && value <= 16;
                shape[7:4] = 4'(value - 1);
              end
              "dec_filters": begin
                in_range = value >= 1 && value <= 8;
                shape[10:8] = 3'(value - 1);
              end
              "latent_bits": begin
                in_range = value >= 2 && value <= 6;
                shape[13:11] = 3'(6 - value);
              end
              "link_half": begin
                in_range = value == 0 || value == 1;
                shape[14] = value == 1;
              end
              "trig_payload": begin
                in_range = value >= 0 && value <= 2;
                trig_payload = value[1:0];
                payload_found = 1'b1;
              end
              "anomaly_mode": settings_mode = value;
              "frames": frames_value = value;
              default: begin
                $display("TEST FAILED gate: unknown setting %0s in %0s", name, file_name);
                $finish;
              end
            endcase
            if (!in_range) begin
              $display("TEST FAILED gate: %0s of %0s out of range", name, file_name);
              $finish;
            end
          end
          found = found + 1;
        end
      end
      $fclose(file);
    end
  endtask

  // place of the mask in the list that the second line of the expected file gives
  task automatic find_mask_index;
    integer file;
    integer character;
    integer lines;
    reg listing;
    reg [8*19-1:0] tail;
    reg [8*32-1:0] word;
    begin
      file = open_case(expected_file);
      mask_index = -1;
      mask_count = 0;
      lines = 0;
      listing = 1'b0;
      tail = 0;
      word = 0;
      character = $fgetc(file);
      while (character != -1 && lines < 2) begin
        if (listing && (character == "," || character == "\n")) begin
          if (word == mask_name) mask_index = mask_count;
          mask_count = mask_count + 1;
          word = 0;
        end else if (listing && character != " ") word = {word[8*31-1:0], character[7:0]};
        if (character == "\n") begin
          lines = lines + 1;
          listing = 1'b0;
        end
        tail = {tail[8*18-1:0], character[7:0]};
        if (tail == "masks in the order ") listing = 1'b1;
        character = $fgetc(file);
      end
      $fclose(file);
      if (mask_index < 0) begin
        $display("TEST FAILED gate: mask %0s not listed in %0s", mask_name, expected_file);
        $finish;
      end
    end
  endtask

  // CRC-8/SMBUS over frame bits 127:8, most significant first
  function automatic [7:0] crc8(input [127:0] frame);
    integer i;
    reg feedback;
    begin
      crc8 = 8'h00;
      for (i = 127; i >= 8; i = i - 1) begin
        feedback = crc8[7] ^ frame[i];
        crc8 = {crc8[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
      end
    end
  endfunction

  // The expected files hold every frame as its four link words. On the half link (SHAPE
  // bit 14) word q carries bits 63-16q:48-16q of the 64-bit frame in its bits 15:0, and the
  // frame is kept in bits 63:0 here, so that crc8() over 127:8 gives its CRC-8 over 63:8.
  function automatic [127:0] frame_of(input [127:0] link_words);
    begin
      if (shape[14])
        frame_of = {64'd0, link_words[111:96], link_words[79:64], link_words[47:32],
                    link_words[15:0]};
      else frame_of = link_words;
    end
  endfunction

  function automatic [127:0] words_of(input [127:0] frame);
    begin
      if (shape[14])
        words_of = {16'd0, frame[63:48], 16'd0, frame[47:32], 16'd0, frame[31:16], 16'd0,
                    frame[15:0]};
      else words_of = frame;
    end
  endfunction

  // NumPy frame with the anomaly bits of the chosen mode, as link words: field t picks bit
  // t of the result with both fields at that mode
  function automatic [127:0] expected_frame(input integer index);
    integer t;
    reg [1:0] field;
    reg [2*DecModes-1:0] modes;
    reg [127:0] frame;
    begin
      frame = frame_of(expected[index]);
      modes = dec_anomaly[index];
      for (t = 0; t < 2; t = t + 1) begin
        field = anomaly_mode[2*t+:2];
        frame[(shape[14] ? 52 : 116)+t] = modes[2*field+t];
      end
      frame[7:0] = crc8(frame);
      expected_frame = words_of(frame);
    end
  endfunction

  // golden words: 16 data bits low, five hamming checks, overall parity on top
  function automatic [21:0] golden_code(input [15:0] data);
    integer i;
    integer j;
    integer position;
    reg [4:0] check;
    begin
      check = 0;
      position = 3;
      for (i = 0; i < 16; i = i + 1) begin
        while ((position & (position - 1)) == 0) position = position + 1;
        for (j = 0; j < 5; j = j + 1) if ((position >> j) & 1) check[j] = check[j] ^ data[i];
        position = position + 1;
      end
      golden_code = {^{check, data}, check, data};
    end
  endfunction

  task automatic deposit_golden;
    integer address;
    reg [21:0] code;
    begin
      for (address = 0; address < ParamWords; address = address + 1) begin
        code = golden_code(params[address]);
`ifdef BZ_GATE_RTL
        dut.u_store.u_golden.mem[address] = code;
`else
        `BZ_GOLDEN_LOW[address] = code[15:0];
        `BZ_GOLDEN_HIGH[address] = {2'b00, code[21:16]};
`endif
      end
    end
  endtask

  // decoder word 4,096 + a at golden address a of the decoder's store
  task automatic deposit_decoder_golden;
    integer address;
    reg [21:0] code;
    begin
      for (address = 0; address < DecParamWords; address = address + 1) begin
        code = golden_code(dec_params[address]);
`ifdef BZ_GATE_RTL
        dut.u_dec_store.u_golden.mem[address] = code;
`else
        `BZ_DEC_GOLDEN_LOW[address] = code[15:0];
        `BZ_DEC_GOLDEN_HIGH[address] = {2'b00, code[21:16]};
`endif
      end
    end
  endtask

  // i2c controller at 1 Mbit/s, the fast-mode plus limit, open drain on sda. A bit is 64
  // cycles, scl low for 0.5 us and high for 0.5 us, and a start, repeated start or stop
  // keeps scl low for 0.5 us before it and sda steady for 0.5 us around each scl edge.
  task automatic wait_cycles(input integer count);
    begin
      repeat (count) @(posedge clk);
      #2;
    end
  endtask

  task automatic i2c_start;
    begin
      sda_drive = 1'b1;
      wait_cycles(I2cHalfBit / 2);
      scl = 1'b1;
      wait_cycles(I2cHalfBit);
      sda_drive = 1'b0;
      wait_cycles(I2cHalfBit);
      scl = 1'b0;
      wait_cycles(I2cHalfBit / 2);
    end
  endtask

  task automatic i2c_stop;
    begin
      sda_drive = 1'b0;
      wait_cycles(I2cHalfBit / 2);
      scl = 1'b1;
      wait_cycles(I2cHalfBit);
      sda_drive = 1'b1;
      wait_cycles(I2cHalfBit);
    end
  endtask

  // one bit: sda set up in the low half, sampled in the middle of the high half
  task automatic i2c_bit(input drive, output sampled);
    begin
      sda_drive = drive;
      wait_cycles(I2cHalfBit / 2);
      scl = 1'b1;
      wait_cycles(I2cHalfBit / 2);
      sampled = sda_line;
      wait_cycles(I2cHalfBit / 2);
      scl = 1'b0;
      wait_cycles(I2cHalfBit / 2);
    end
  endtask

  task automatic i2c_send(input [7:0] data);
    integer i;
    reg sampled;
    begin
      for (i = 7; i >= 0; i = i - 1) i2c_bit(data[i], sampled);
      i2c_bit(1'b1, sampled);
      if (sampled !== 1'b0) begin
        error("byte not acknowledged");
        $display("  byte %h, acknowledge %b", data, sampled);
      end
    end
  endtask

  task automatic i2c_receive(input last, output [7:0] data);
    integer i;
    reg sampled;
    begin
      for (i = 7; i >= 0; i = i - 1) begin
        i2c_bit(1'b1, sampled);
        data[i] = sampled;
      end
      i2c_bit(last, sampled);
    end
  endtask

  task automatic register_write(input [7:0] pointer, input integer count,
                                input [8*WriteBytes-1:0] data);
    integer i;
    begin
      i2c_start();
      i2c_send({I2cAddress, 1'b0});
      i2c_send(pointer);
      for (i = count - 1; i >= 0; i = i - 1) i2c_send(data[8*i+:8]);
      i2c_stop();
    end
  endtask

  task automatic register_read(input [7:0] pointer, output [7:0] data);
    begin
      i2c_start();
      i2c_send({I2cAddress, 1'b0});
      i2c_send(pointer);
      i2c_start();
      i2c_send({I2cAddress, 1'b1});
      i2c_receive(1'b1, data);
      i2c_stop();
    end
  endtask

  // one register written, then the next one read after a repeated start
  task automatic register_write_read(input [7:0] pointer, input [7:0] data, output [7:0] next);
    begin
      i2c_start();
      i2c_send({I2cAddress, 1'b0});
      i2c_send(pointer);
      i2c_send(data);
      i2c_start();
      i2c_send({I2cAddress, 1'b1});
      i2c_receive(1'b1, next);
      i2c_stop();
    end
  endtask

  // trigger link capture, frames keyed by slot
  integer word_three_cycle = -1;
  integer frame_word = -1;
  integer slot = -1;
  reg [127:0] captured[0:CaseFrames-1];
  reg [127:0] assembling;
  integer first_word_cycle[0:CaseFrames-1];
  integer n;

  always @(negedge clk) begin
    if (trig_valid === 1'b1 && word_three_cycle >= 0) begin
      if (trig_first === 1'b1) begin
        slot = slot + 1;
        frame_word = 0;
        if (slot < frames) first_word_cycle[slot] = cycle;
      end
      if (frame_word >= 0 && frame_word < 4) begin
        assembling[127-32*frame_word-:32] = trig_data;
        if (frame_word == 3 && slot >= 0 && slot < frames) captured[slot] = assembling;
        frame_word = frame_word + 1;
      end
    end
  end

  reg [7:0] status;
  reg [7:0] status_run;
  integer release_cycle;
  integer mismatches;
  integer polls;
  integer mode_cycle;
  integer differing;
  reg [127:0] frame_expected;
  integer mode_value;
  reg [8*WriteBytes-1:0] mask_bytes;

  // The frame test compares the trigger frame of every case frame (+FRAMES=n takes the
  // first n) with NumPy in all 128 bits, tag and CRC-8 included, and wants its word 0
  // exactly 32 cycles after input word 3. The decoder runs in ANOMALY_MODE 4'b0110 unless
  // +ANOMALY_MODE=n names another, so the anomaly bits are those of NumPy's decoder for
  // that mode, with the CRC-8 formed again over them. A missing frame, an unacknowledged
  // byte, a wrong STATUS, DEC_SWEPT missing at the first poll, an unknown control output in
  // any cycle after reset or the watchdog fails it.
  //
  // +MASK_SET=<mask> runs one mask of the NumPy mask set named by +MASK_CASES (mask unless
  // given) in place of the plain set: that set's words and frames, every setting of the
  // mask's settings file, the anomaly mode included unless +ANOMALY_MODE names one, and
  // SHAPE with DEAD_MASK0 to DEAD_MASK7 in one transfer before ANOMALY_MODE. The frames
  // are compared with the mask's own lines of the expected files.
  //
  // +FORMAT_SET=<name> runs the NumPy format set of that name in the same way, with SHAPE
  // (its LATENT_BITS and LINK_HALF among the fields) and DEAD_MASK, 0 unless the set masks
  // channels, written before ANOMALY_MODE. On the half link the four 32-bit words of each
  // frame are compared, so bits 31:16 must be 0.
  initial begin
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    reset_only = $test$plusargs("RESET_ONLY");
    mask_set = $value$plusargs("MASK_SET=%s", mask_name) && !reset_only;
    format_set = $value$plusargs("FORMAT_SET=%s", format_name) && !reset_only;
    own_settings = mask_set || format_set;
    if (mask_set && format_set) begin
      $display("TEST FAILED gate: MASK_SET and FORMAT_SET both given");
      $finish;
    end
    if (!$value$plusargs("MASK_CASES=%s", mask_cases)) mask_cases = "mask";
    case_frames = CaseFrames;
    first_line = 0;
    mask_count = 0;
    dead_mask = 0;
    shape = 0;
    settings_mode = -1;
    if (mask_set) begin
      $sformat(params_file, "params_%0s.hex", mask_cases);
      $sformat(frames_file, "frames_%0s.hex", mask_cases);
      $sformat(expected_file, "expected_%0s.txt", mask_cases);
      $sformat(dec_params_file, "dec_params_%0s.hex", mask_cases);
      $sformat(expected_dec_file, "expected_dec_%0s.txt", mask_cases);
      $sformat(settings_file, "settings_%0s_%0s.txt", mask_cases, mask_name);
      read_settings(settings_file, settings_found, settings_enc_shifts, settings_dec_shifts,
                    case_frames);
      if (settings_found != 13) begin
        $display("TEST FAILED gate: %0d settings in %0s, 13 wanted", settings_found,
                 settings_file);
        $finish;
      end
      find_mask_index();
      if (case_frames < 1 || case_frames > CaseFrames) begin
        $display("TEST FAILED gate: %0d frames per mask, at most %0d", case_frames, CaseFrames);
        $finish;
      end
      first_line = mask_index * case_frames;
      $display("gate: mask %0s of set %0s (%0d of %0d), DEAD_MASK %h, SHAPE %h", mask_name,
               mask_cases, mask_index + 1, mask_count, dead_mask, shape);
    end else if (format_set) begin
      $sformat(params_file, "params_%0s.hex", format_name);
      $sformat(frames_file, "frames_%0s.hex", format_name);
      $sformat(expected_file, "expected_%0s.txt", format_name);
      $sformat(dec_params_file, "dec_params_%0s.hex", format_name);
      $sformat(expected_dec_file, "expected_dec_%0s.txt", format_name);
      $sformat(settings_file, "settings_%0s.txt", format_name);
      read_settings(settings_file, settings_found, settings_enc_shifts, settings_dec_shifts,
                    case_frames);
      if (settings_found != 14 + (dead_mask != 0) + payload_found) begin
        $display("TEST FAILED gate: %0d settings in %0s, %0d wanted", settings_found,
                 settings_file, 14 + (dead_mask != 0) + payload_found);
        $finish;
      end
      if (case_frames < 1 || case_frames > CaseFrames) begin
        $display("TEST FAILED gate: %0d frames in the set, at most %0d", case_frames, CaseFrames);
        $finish;
      end
      $display("gate: format set %0s, SHAPE %h (W %0d, %0s link), DEAD_MASK %h", format_name,
               shape, 6 - shape[13:11], shape[14] ? "half" : "full", dead_mask);
    end else begin
      params_file = "params.hex";
      frames_file = "frames.hex";
      expected_file = "expected.txt";
      dec_params_file = "dec_params.hex";
      expected_dec_file = "expected_dec.txt";
    end
    if (!$value$plusargs("FRAMES=%d", frames)) frames = case_frames;
    if (!$value$plusargs("ANOMALY_MODE=%d", mode_value))
      mode_value = own_settings ? settings_mode : DefaultAnomalyMode;
    anomaly_mode = mode_value[3:0];
    decoder_enabled = anomaly_mode[1:0] != 2'd0 || anomaly_mode[3:2] != 2'd0;
    if (frames < 1 || frames > case_frames) begin
      $display("TEST FAILED gate: FRAMES must be 1 to %0d", case_frames);
      $finish;
    end
    if (mode_value < 0 || mode_value > 15) begin
      $display("TEST FAILED gate: ANOMALY_MODE must be 0 to 15");
      $finish;
    end

    // a start, repeated start or stop takes 80 cycles, a byte with its acknowledge 576;
    // the decoder adds two writes and up to four STATUS reads, a mask one write of 12 bytes
    if (reset_only) cycle_limit = 400;
    else
      cycle_limit = 7400 + 4 * frames + (decoder_enabled ? 4600 + SweptPolls * 2600 : 0) +
          (own_settings ? 7200 : 0);
    if (!reset_only) begin
      load_cases();
      load_decoder_cases();
    end
    for (n = 0; n < CaseFrames; n = n + 1) begin
      captured[n] = 'x;
      first_word_cycle[n] = -1;
    end

    // from X with reset low; the golden port is deselected on an edge, then deposited
    wait_cycles(6);
    if (!reset_only) begin
      deposit_golden();
      deposit_decoder_golden();
    end
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;

    // out of reset at the second rising edge after the release
    @(posedge clk);
    @(posedge clk);
    #1;
    checking = 1'b1;
    $display("out of reset at cycle %0d", cycle);
    $fflush();
    if (reset_only) begin
      wait_cycles(200);
      if (unknown_cycles == 0 && errors == 0) $display("TEST PASSED gate_reset at cycle %0d", cycle);
      else $display("TEST FAILED gate_reset: %0d cycles with unknown control outputs", unknown_cycles);
      $finish;
    end

    // the four shifts differ from their reset values, LATENCY keeps its 64
    register_write(RegActShift, 4, {shifts[0], shifts[1], shifts[2], shifts[3]});
    $display("shifts written at cycle %0d", cycle);
    $fflush();

    // SHAPE low byte first, then one row of the grid in each DEAD_MASK register
    if (own_settings) begin
      mask_bytes = {shape[7:0], shape[15:8]};
      for (n = 0; n < 8; n = n + 1) mask_bytes = {mask_bytes[8*WriteBytes-9:0], dead_mask[8*n+:8]};
      register_write(RegShape, WriteBytes, mask_bytes);
      $display("SHAPE and DEAD_MASK written at cycle %0d", cycle);
      $fflush();
      if (trig_payload != 0) begin
        register_write(RegTrigPayload, 1, trig_payload);
        $display("TRIG_PAYLOAD %0d written at cycle %0d", trig_payload, cycle);
      end
    end

    // The decoder's sweep starts with the ANOMALY_MODE write and must have read every
    // word within 2,560 cycles, well before the first STATUS read, so DEC_SWEPT is wanted
    // at once. Later polls only keep the run going to show how late it came.
    status_run = StatusRun;
    if (decoder_enabled) begin
      register_write(RegAnomalyMode, 1, {36'd0, anomaly_mode});
      mode_cycle = cycle;
      register_write(RegDecDenseShift, 2, {dec_shifts[0], dec_shifts[1]});
      $display("anomaly mode %b and decoder shifts written at cycle %0d", anomaly_mode, cycle);
      $fflush();
      polls = 0;
      status = 8'h00;
      while (polls < SweptPolls && status[7] !== 1'b1) begin
        register_read(RegStatus, status);
        polls = polls + 1;
        $display("status %b at cycle %0d", status, cycle);
        $fflush();
      end
      if (polls > 1 || status[7] !== 1'b1) begin
        error("DEC_SWEPT not set at the first STATUS read after the ANOMALY_MODE write");
        $display("  mode written by cycle %0d, %0d reads", mode_cycle, polls);
      end
      if (status !== (StatusDecEnabled | StatusDecSwept))
        error("STATUS not decoder enabled and swept alone in the configuration state");
      status_run = StatusRun | StatusDecEnabled | StatusDecSwept;
    end

    // run request, then STATUS at the next address: run state, not locked, nothing pending
    register_write_read(RegCtrl, 8'h01, status);
    $display("status %b at cycle %0d", status, cycle);
    $fflush();
    if (status !== status_run) error("STATUS not run state alone before lock");

    // working copy complete before the first frame
    while (cycle - release_cycle < FillCycles + 100) wait_cycles(1);

    // one frame per slot, lock on the first word
    $display("first frame at cycle %0d", cycle);
    $fflush();
    for (n = 0; n < 4 * frames; n = n + 1) begin
      fe_valid = 1'b1;
      fe_first = (n % 4 == 0);
      fe_data  = words[n];
      @(negedge clk);
      if (n == 3) word_three_cycle = cycle;
      @(posedge clk);
      #2;
    end
    fe_valid = 1'b0;
    fe_first = 1'b0;
    fe_data  = '0;
    wait_cycles(Latency + 8);

    mismatches = 0;
    differing  = 0;
    for (n = 0; n < frames; n = n + 1) begin
      frame_expected = expected_frame(n);
      if (frame_expected !== expected[n]) differing = differing + 1;
      if (first_word_cycle[n] < 0) begin
        error("no trigger frame");
        $display("  slot %0d", n);
      end else if (first_word_cycle[n] != word_three_cycle + 4 * n + Latency) begin
        error("trigger word 0 not 32 cycles after input word 3");
        $display("  slot %0d: word 0 in cycle %0d, word 3 in cycle %0d", n, first_word_cycle[n],
                 word_three_cycle + 4 * n);
      end
      if (captured[n] !== frame_expected) begin
        mismatches = mismatches + 1;
        if (mismatches <= 10)
          $display("ERROR slot %0d: frame %h, NumPy %h", n, captured[n], frame_expected);
      end
    end
    if (mask_set)
      $display("gate: mask %0s of set %0s, DEAD_MASK %h, SHAPE %h", mask_name, mask_cases,
               dead_mask, shape);
    if (format_set)
      $display("gate: format set %0s, SHAPE %h, %0s link, DEAD_MASK %h", format_name, shape,
               shape[14] ? "half" : "full", dead_mask);
    $display("gate: anomaly mode %b, %0d of %0d frames with anomaly bits other than the distance bits",
             anomaly_mode, differing, frames);
    $display("gate: %0d of %0d trigger frames equal to NumPy, %0d cycles with unknown control outputs",
             frames - mismatches, frames, unknown_cycles);
    if (errors == 0 && mismatches == 0 && unknown_cycles == 0)
      $display("TEST PASSED gate at cycle %0d", cycle);
    else $display("TEST FAILED gate: %0d errors, %0d frames differ", errors, mismatches);
    $finish;
  end

endmodule
