// the model does its arithmetic in 64-bit integers on purpose, so every field is widened
/* verilator lint_off WIDTHEXPAND */
// lint reports class members that only methods read or write as unused or undriven
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
// one package holds every model class, so class names cannot match the file name
/* verilator lint_off DECLFILENAME */
package bz_model_pkg;

  import bz_pkg::*;

  typedef bit [SampleWidth-1:0] sample_t;
  typedef bit [FeDataWidth-1:0] fe_word_t;
  typedef bit [FrameBits-1:0] frame_vector_t;
  typedef bit [TrigFrameWidth-1:0] trig_frame_t;
  typedef bit [RoWidth-1:0] ro_word_t;
  typedef ro_word_t ro_word_queue_t[$];
  typedef logic [7:0] bz_byte_queue_t[$];

  // register map version the model expects
  localparam bit [7:0] ModelVersion = 8'h09;

  typedef enum int {
    FcGood,
    FcSingle,
    FcDouble
  } fc_status_e;

  // cycles are counted from the lock cycle, which is phase 0 of slot 0
  function automatic longint slot_cycle(longint slot, int phase);
    return 4 * slot + phase;
  endfunction

  function automatic longint round_shift(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic longint sign_extend(longint value, int width);
    longint masked;
    masked = value & ((longint'(1) <<< width) - 1);
    if (masked[width-1]) masked = masked - (longint'(1) <<< width);
    return masked;
  endfunction

  function automatic longint low_bits(longint value, int width);
    return value & ((longint'(1) <<< width) - 1);
  endfunction

  // replacement of a masked channel from the sum and count of its live neighbors
  function automatic longint mask_interpolate(longint sum, int count);
    if (count == 0) return 0;
    return (2 * sum + count) / (2 * count);
  endfunction

  // channel on the grid and not masked
  function automatic bit channel_live(bit [NumChannels-1:0] mask, int row, int col);
    if (row < 0 || row >= GridSize || col < 0 || col >= GridSize) return 1'b0;
    return !mask[GridSize*row+col];
  endfunction

  // the case folder, given by +CASES=<dir>
  function automatic string cases_dir();
    string path;
    int fd;
    if (!$value$plusargs("CASES=%s", path)) $fatal(1, "no +CASES=<dir> given");
    fd = $fopen({path, "/params.hex"}, "r");
    if (fd == 0) $fatal(1, "case folder %s has no params.hex", path);
    $fclose(fd);
    return path;
  endfunction

  // layer shape fields as counts
  function automatic int shape_filters(bz_shape_t shape);
    return int'(shape.conv_filters) + 1;
  endfunction

  function automatic int shape_stride(bz_shape_t shape);
    return shape.conv_stride ? 2 : 1;
  endfunction

  function automatic int shape_latents(bz_shape_t shape);
    return int'(shape.latents) + 1;
  endfunction

  function automatic int shape_dec_filters(bz_shape_t shape);
    return int'(shape.dec_filters) + 1;
  endfunction

  // SHAPE as written, stride 1 or 2 and the other fields as counts
  function automatic bz_shape_t make_shape(int stride, int filters, int latents, int dec_filters);
    bz_shape_t shape;
    shape.conv_stride = (stride == 2);
    shape.conv_filters = FilterCountWidth'(filters - 1);
    shape.latents = LatentCountWidth'(latents - 1);
    shape.dec_filters = FilterCountWidth'(dec_filters - 1);
    return shape;
  endfunction

  // trigger format of a SHAPE value, and its latent width and field
  function automatic bz_trig_format_t shape_format(bz_shape_t shape);
    bz_trig_format_t format = TrigFormatReset;
    format.link_half = shape.link_half;
    format.latent_bits = shape.latent_bits;
    return format;
  endfunction

  // format of the configuration, TRIG_PAYLOAD included
  function automatic bz_trig_format_t cfg_format(bz_cfg_t cfg);
    bz_trig_format_t format = shape_format(cfg.shape);
    format.payload = cfg.trig_payload;
    return format;
  endfunction

  function automatic int format_width(bz_trig_format_t format);
    return 6 - int'(format.latent_bits);
  endfunction

  function automatic int format_field_bits(bz_trig_format_t format);
    return format.link_half ? 32 : 96;
  endfunction

  // SHAPE as written with a latent width in bits and the link width
  function automatic bz_shape_t make_format_shape(int stride, int filters, int latents,
                                                  int dec_filters, int width, bit half);
    bz_shape_t shape = make_shape(stride, filters, latents, dec_filters);
    shape.latent_bits = 3'(6 - width);
    shape.link_half = half;
    return shape;
  endfunction

  // refusal rule of a SHAPE write in the configuration state, bit 15 ignored
  function automatic bit model_shape_accepted(bit [15:0] value);
    int latents = int'(value[7:4]) + 1;
    int code = int'(value[13:11]);
    int field = value[14] ? 32 : 96;
    if (value[3] == 1'b0 && value[2:0] > 3'd1) return 1'b0;
    if (code > 4) return 1'b0;
    return latents * (6 - code) <= field;
  endfunction

  // best-choice energy code: the energy below 64, above it the exponent p - 5 of the
  // leading one p in bits 9:6 and the six bits below the leading one in bits 5:0
  function automatic int energy_code(longint energy);
    int lead = 0;
    if (energy < 64) return int'(energy);
    for (int b = 0; b < 16; b++) if (energy[b]) lead = b;
    return ((lead - 5) << 6) | int'((energy >> (lead - 6)) & 63);
  endfunction

  // energy a code stands for, the lowest energy with that code
  function automatic longint code_energy(int code);
    int exponent = code >> 6;
    if (exponent == 0) return longint'(code);
    return longint'(64 + (code & 63)) << (exponent - 1);
  endfunction

  // List of the count channels with the highest codes, a higher code first and the lower
  // channel first of two equal codes. Each pass takes the best channel not yet taken.
  function automatic void best_list(int code[NumChannels], int count,
                                    output int channel[BestEntries],
                                    output int entry_code[BestEntries]);
    bit taken[NumChannels];
    foreach (taken[c]) taken[c] = 1'b0;
    for (int k = 0; k < BestEntries; k++) begin
      int best = -1;
      channel[k] = 0;
      entry_code[k] = 0;
      if (k >= count) continue;
      for (int c = 0; c < NumChannels; c++) begin
        if (taken[c]) continue;
        if (best < 0 || code[c] > code[best]) best = c;
      end
      taken[best] = 1'b1;
      channel[k] = best;
      entry_code[k] = code[best];
    end
  endfunction

  // list entries k < count from bit 16k, an entry of code 0 as 16 zero bits
  function automatic bit [95:0] best_field_of(int channel[BestEntries],
                                              int entry_code[BestEntries], int count);
    bit [95:0] field = '0;
    for (int k = 0; k < count && k < BestEntries; k++) begin
      if (entry_code[k] != 0) field[16*k+:16] = {6'(channel[k]), 10'(entry_code[k])};
    end
    return field;
  endfunction

  // sum of a cell of 16 saturated channels
  localparam longint SuperCellFull = 16 * 65535;

  // super cell of a channel and the channel's position inside it
  function automatic int super_cell_of(int channel);
    return 2 * ((channel / GridSize) / SuperSize) + (channel % GridSize) / SuperSize;
  endfunction

  function automatic int super_position_of(int channel);
    return SuperSize * ((channel / GridSize) % SuperSize) + (channel % GridSize) % SuperSize;
  endfunction

  function automatic int super_channel_of(int number, int position);
    int row = SuperSize * (number / 2) + position / SuperSize;
    int col = SuperSize * (number % 2) + position % SuperSize;
    return GridSize * row + col;
  endfunction

  // half-link code of a cell sum: the sum below 8, above it the exponent p - 2 of the
  // leading one p in bits 7:3 and the three bits below the leading one in bits 2:0
  function automatic int super_code_of(longint sum);
    int lead = 0;
    if (sum < 8) return int'(sum);
    for (int b = 0; b < SuperSumWidth; b++) if (sum[b]) lead = b;
    return ((lead - 2) << 3) | int'((sum >> (lead - 3)) & 7);
  endfunction

  // sum a code stands for, the lowest sum with that code
  function automatic longint super_code_sum(int code);
    int exponent = code >> 3;
    if (exponent == 0) return longint'(code);
    return longint'(8 + (code & 7)) << (exponent - 1);
  endfunction

  // highest sum with that code
  function automatic longint super_code_top(int code);
    int exponent = code >> 3;
    if (exponent <= 1) return longint'(code);
    return super_code_sum(code) + (longint'(1) << (exponent - 1)) - 1;
  endfunction

  // signed W-bit saturation, the result sign-extended
  function automatic longint saturate_latent(longint value, int width);
    longint high = (longint'(1) << (width - 1)) - 1;
    return clamp(value, -high - 1, high);
  endfunction

  // dense input n = 16g + 4q + p carries a convolution output in use
  function automatic bit dense_input_used(bz_shape_t shape, int n);
    int step = (n / FilterUnitLanes) % WordsPerFrame;
    int lane = FilterUnitLanes * (n / (FilterUnitLanes * WordsPerFrame)) + n % FilterUnitLanes;
    return conv_lane_used(shape.conv_stride, shape.conv_filters, step, lane);
  endfunction

  // Steps of a slot in which the shape reads a working word, store 0 the encoder's and 1
  // the decoder's with the address inside the store. Words read once per slot outside the
  // stepped layers (capture, scorer, decoder) give every step.
  function automatic bit [WordsPerFrame-1:0] shape_word_steps(bz_shape_t shape, bit decoder_on,
                                                              int store, int address);
    bit [WordsPerFrame-1:0] every = '1;
    if (store != 0) begin
      int index = (address >= DecParamSpaceBase) ? address - DecParamSpaceBase : address;
      if (!decoder_on) return '0;
      if (index >= DecWeightBase && index < DecWeightBase + DenseInputs * NumLatents) begin
        int n = (index - DecWeightBase) / NumLatents;
        int k = (index - DecWeightBase) % NumLatents;
        return (n / 16 < shape_dec_filters(shape) && k < shape_latents(shape)) ? every : '0;
      end
      if (index >= DecBiasBase && index < DecBiasBase + DenseInputs)
        return ((index - DecBiasBase) / 16 < shape_dec_filters(shape)) ? every : '0;
      if (index >= DecConvWeightBase && index < DecConvWeightBase + NumFilters * 9)
        return ((index - DecConvWeightBase) / 9 < shape_dec_filters(shape)) ? every : '0;
      return (index < DecParamWords) ? every : '0;
    end
    if (address >= ParamConvWeightBase && address < ParamConvWeightBase + NumFilters * 9) begin
      if ((address - ParamConvWeightBase) / 9 >= shape_filters(shape)) return '0;
      return shape.conv_stride ? every : 4'b1110;
    end
    if (address >= ParamConvBiasBase && address < ParamConvBiasBase + NumFilters) begin
      if (address - ParamConvBiasBase >= shape_filters(shape)) return '0;
      return shape.conv_stride ? every : 4'b1110;
    end
    if (address >= ParamDenseWeightBase && address < ParamDenseWeightBase + NumLatents * DenseInputs)
    begin
      int k = (address - ParamDenseWeightBase) / DenseInputs;
      int n = (address - ParamDenseWeightBase) % DenseInputs;
      if (k >= shape_latents(shape) || !dense_input_used(shape, n)) return '0;
      return 4'b0001 << ((n / FilterUnitLanes) % WordsPerFrame);
    end
    if (address >= ParamDenseBiasBase && address < ParamInvVarBase + NumLatents)
      return ((address - ParamDenseBiasBase) % NumLatents < shape_latents(shape)) ? every : '0;
    return (address < ParamWords) ? every : '0;
  endfunction

  // the shape reads the word in some step, so its parity is checked
  function automatic bit shape_word_read(bz_shape_t shape, bit decoder_on, int store,
                                         int address);
    return shape_word_steps(shape, decoder_on, store, address) != '0;
  endfunction

  // small deterministic generator, independent of the simulator's thread seeds
  class bz_model_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ seed;
      if (state == 0) state = 1;
    endfunction

    // next 64 random bits (xorshift64*)
    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // uniform integer in [low, high]
    function longint range(longint low, longint high);
      return low + longint'(next() % 64'(high - low + 1));
    endfunction
  endclass

  // parameter words as software writes them
  class bz_model_params;
    bit [ParamDataWidth-1:0] words[ParamWords];
    // decoder words by their index in the decoder's store, software address 4096 + index
    bit [ParamDataWidth-1:0] dec_words[DecParamWords];

    function new();
      foreach (words[i]) words[i] = '0;
      foreach (dec_words[i]) dec_words[i] = '0;
    endfunction

    // copy of every word
    function bz_model_params copy();
      bz_model_params other = new();
      other.words = words;
      other.dec_words = dec_words;
      return other;
    endfunction

    // one word from a hex file with one word per line, lines starting with # skipped
    function bit load_hex(string path);
      int fd;
      int count;
      string line;
      bit [ParamDataWidth-1:0] value;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      count = 0;
      while (!$feof(
          fd
      ) && count < ParamWords) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%h", value) == 1) begin
          words[count] = value;
          count++;
        end
      end
      $fclose(fd);
      return count == ParamWords;
    endfunction

    // decoder words from a hex file in the same format
    function bit load_dec_hex(string path);
      int fd;
      int count;
      string line;
      bit [ParamDataWidth-1:0] value;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      count = 0;
      while (!$feof(
          fd
      ) && count < DecParamWords) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%h", value) == 1) begin
          dec_words[count] = value;
          count++;
        end
      end
      $fclose(fd);
      return count == DecParamWords;
    endfunction

    // plausible random model: weights and scales keep activations and latents off the rails
    function void draw(longint unsigned seed);
      bz_model_rng rng = new(seed);
      for (int c = 0; c < NumChannels; c++) begin
        words[ParamPedestalBase+c] = 16'(rng.range(20, 60));
        words[ParamGainBase+c] = 16'(rng.range(200, 320));
        words[ParamZsThresholdBase+c] = 16'(rng.range(0, 600));
      end
      words[ParamScaleAddr] = 16'(rng.range(12, 20));
      for (int i = 0; i < 72; i++) words[ParamConvWeightBase+i] = 16'(rng.range(-24, 40));
      for (int f = 0; f < NumFilters; f++) words[ParamConvBiasBase+f] = 16'(rng.range(-600, 600));
      for (int i = 0; i < NumLatents * DenseInputs; i++) begin
        words[ParamDenseWeightBase+i] = 16'(rng.range(-40, 40));
      end
      for (int k = 0; k < NumLatents; k++) begin
        words[ParamDenseBiasBase+k] = 16'(rng.range(-3000, 3000));
        words[ParamMeanBase+k] = 16'(rng.range(-8, 8));
        words[ParamInvVarBase+k] = 16'(rng.range(1, 64));
      end
      words[ParamScoreThrBase+0] = 16'h4000;
      words[ParamScoreThrBase+1] = 16'h0000;
      words[ParamScoreThrBase+2] = 16'h0000;
      words[ParamScoreThrBase+3] = 16'h0001;
    endfunction

    // Random decoder for the reset shifts (6 and 8). The biases centre h' near the middle
    // of its range, and the transposed-convolution weights lean positive but small, because
    // a grid point takes 8 to 32 products depending on the parity of its row and column.
    function void draw_decoder(longint unsigned seed);
      bz_model_rng rng = new(seed);
      for (int i = 0; i < DenseInputs * NumLatents; i++) begin
        dec_words[DecWeightBase+i] = 16'(rng.range(-64, 64));
      end
      for (int n = 0; n < DenseInputs; n++) dec_words[DecBiasBase+n] = 16'(rng.range(3000, 13000));
      for (int i = 0; i < NumFilters * KernelSize * KernelSize; i++) begin
        dec_words[DecConvWeightBase+i] = 16'(rng.range(-24, 40));
      end
      dec_words[DecConvBiasAddr] = 16'(rng.range(8000, 14000));
      // err of a near-empty frame against a mid-range grid is close to 64 x 118^2
      dec_words[DecRthrBase+0] = 16'h8000;
      dec_words[DecRthrBase+1] = 16'h000C;
      dec_words[DecRthrBase+2] = 16'hC000;
      dec_words[DecRthrBase+3] = 16'h000D;
    endfunction

    // shifts from a settings file of name and value lines, returns the frame count
    static function int load_settings(string path, ref bz_cfg_t cfg);
      int fd;
      int frames;
      int value;
      bit [NumChannels-1:0] mask;
      string line;
      string name;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      frames = 0;
      while (!$feof(
          fd
      )) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() == 0 || line[0] == "#") continue;

        // the mask is one 64-bit hex value, channel 63 first
        if ($sscanf(line, "%s", name) == 1 && name == "dead_mask") begin
          if ($sscanf(line, "%s %h", name, mask) != 2) $error("dead_mask unreadable");
          else cfg.dead_mask = mask;
          continue;
        end
        if ($sscanf(line, "%s %d", name, value) != 2) continue;
        case (name)
          "act_shift": cfg.act_shift = 5'(value);
          "conv_shift": cfg.conv_shift = 5'(value);
          "dense_shift": cfg.dense_shift = 5'(value);
          "esum_shift": cfg.esum_shift = 4'(value);
          "anomaly_mode": cfg.anomaly_mode = 4'(value);
          "dec_dense_shift": cfg.dec_dense_shift = 5'(value);
          "dec_conv_shift": cfg.dec_conv_shift = 5'(value);
          "conv_stride": cfg.shape.conv_stride = (value == 2);
          "conv_filters": cfg.shape.conv_filters = FilterCountWidth'(value - 1);
          "latents": cfg.shape.latents = LatentCountWidth'(value - 1);
          "dec_filters": cfg.shape.dec_filters = FilterCountWidth'(value - 1);
          "latent_bits": cfg.shape.latent_bits = LatentBitsWidth'(LatentWidth - value);
          "link_half": cfg.shape.link_half = (value != 0);
          "trig_payload": begin
            if (value < 0 || value > int'(PayloadSuper)) $error("trig_payload %0d out of range", value);
            else cfg.trig_payload = TrigPayloadWidth'(value);
          end
          "frames": frames = value;
          default: $error("unknown setting %s", name);
        endcase
      end
      $fclose(fd);
      return frames;
    endfunction

    // registers LATENCY to DEC_CONV_SHIFT as written from register LATENCY on; ANOMALY_MODE
    // sits below LATENCY and is written on its own with anomaly_mode_byte()
    static function bz_byte_queue_t settings_bytes(bz_cfg_t cfg, bit [7:0] latency);
      bz_byte_queue_t data;
      data = {
        latency,
        8'(cfg.act_shift),
        8'(cfg.conv_shift),
        8'(cfg.dense_shift),
        8'(cfg.esum_shift),
        cfg.align_len,
        cfg.prbs_len[7:0],
        cfg.prbs_len[15:8],
        cfg.period_len[7:0],
        8'(cfg.period_len[11:8]),
        8'(cfg.dec_dense_shift),
        8'(cfg.dec_conv_shift)
      };
      return data;
    endfunction

    static function bit [7:0] anomaly_mode_byte(bz_cfg_t cfg);
      return 8'(cfg.anomaly_mode);
    endfunction

    // DEAD_MASK0 to DEAD_MASK7 as written from DEAD_MASK0 on, one byte per grid row
    static function bz_byte_queue_t dead_mask_bytes(bit [NumChannels-1:0] mask);
      bz_byte_queue_t data;
      for (int row = 0; row < GridSize; row++) data.push_back(mask[GridSize*row+:GridSize]);
      return data;
    endfunction

    // SHAPE, low byte first
    static function bz_byte_queue_t shape_bytes(bz_shape_t shape);
      bz_byte_queue_t data;
      data = {8'(16'(shape)), 8'(16'(shape) >> 8)};
      return data;
    endfunction

    // 0 in every word that the shape does not read, the decoder's words taken as enabled
    function void zero_unread(bz_shape_t shape);
      foreach (words[address]) begin
        if (!shape_word_read(shape, 1'b1, 0, address)) words[address] = '0;
      end
      foreach (dec_words[index]) begin
        if (!shape_word_read(shape, 1'b1, 1, index)) dec_words[index] = '0;
      end
    endfunction

    // settings that suit draw()
    static function bz_cfg_t draw_cfg();
      bz_cfg_t cfg = default_cfg();
      cfg.act_shift   = 5'd12;
      cfg.conv_shift  = 5'd6;
      cfg.dense_shift = 5'd9;
      cfg.esum_shift  = 4'd8;
      return cfg;
    endfunction

    // register reset values as a configuration
    static function bz_cfg_t default_cfg();
      bz_cfg_t cfg;
      cfg.run = 1'b0;
      cfg.latency = LatencyReset;
      cfg.act_shift = ActShiftReset;
      cfg.conv_shift = ConvShiftReset;
      cfg.dense_shift = DenseShiftReset;
      cfg.esum_shift = EsumShiftReset;
      cfg.align_len = AlignLenReset;
      cfg.prbs_len = PrbsLenReset;
      cfg.period_len = PeriodLenReset;
      cfg.anomaly_mode = {ModeDistance, ModeDistance};
      cfg.dec_dense_shift = DecDenseShiftReset;
      cfg.dec_conv_shift = DecConvShiftReset;
      cfg.shape = ShapeReset;
      cfg.dead_mask = '0;
      cfg.hist_setup = HistSetupReset;
      cfg.watchdog = WatchdogReset;
      cfg.trig_payload = PayloadLatents;
      return cfg;
    endfunction

    // field accessors at the used width
    function longint ped(int c);
      return low_bits(words[ParamPedestalBase+c], PedestalWidth);
    endfunction

    function longint gain(int c);
      return low_bits(words[ParamGainBase+c], GainWidth);
    endfunction

    function longint zs(int c);
      return low_bits(words[ParamZsThresholdBase+c], ZsThresholdWidth);
    endfunction

    function longint scale();
      return low_bits(words[ParamScaleAddr], ScaleWidth);
    endfunction

    function longint cw(int f, int u, int v);
      return sign_extend(words[ParamConvWeightBase+9*f+3*u+v], WeightWidth);
    endfunction

    function longint cb(int f);
      return sign_extend(words[ParamConvBiasBase+f], BiasWidth);
    endfunction

    function longint dw(int k, int n);
      return sign_extend(words[ParamDenseWeightBase+DenseInputs*k+n], WeightWidth);
    endfunction

    function longint db(int k);
      return sign_extend(words[ParamDenseBiasBase+k], BiasWidth);
    endfunction

    function longint mean(int k);
      return sign_extend(words[ParamMeanBase+k], MeanWidth);
    endfunction

    function longint iv(int k);
      return low_bits(words[ParamInvVarBase+k], InvVarWidth);
    endfunction

    function longint thr(int t);
      return low_bits(words[ParamScoreThrBase+2*t], 16) |
          (low_bits(words[ParamScoreThrBase+2*t+1], 8) << 16);
    endfunction

    // decoder fields, n = 16f + 4i + j
    function longint ew(int n, int k);
      return sign_extend(dec_words[DecWeightBase+NumLatents*n+k], WeightWidth);
    endfunction

    function longint eb(int n);
      return sign_extend(dec_words[DecBiasBase+n], BiasWidth);
    endfunction

    function longint tw(int f, int u, int v);
      return sign_extend(dec_words[DecConvWeightBase+9*f+3*u+v], WeightWidth);
    endfunction

    function longint tb();
      return sign_extend(dec_words[DecConvBiasAddr], BiasWidth);
    endfunction

    function longint rthr(int t);
      return low_bits(dec_words[DecRthrBase+2*t], 16) |
          (low_bits(dec_words[DecRthrBase+2*t+1], 8) << 16);
    endfunction
  endclass

  // one input frame, 64 samples
  class bz_model_frame;
    sample_t x[NumChannels];

    // sample j of word q is channel 16q+j
    function void from_words(fe_word_t words[WordsPerFrame]);
      for (int q = 0; q < WordsPerFrame; q++) begin
        for (int j = 0; j < LanesPerWord; j++) x[16*q+j] = words[q][12*j+:12];
      end
    endfunction

    function fe_word_t word(int q);
      fe_word_t value = '0;
      for (int j = 0; j < LanesPerWord; j++) value[12*j+:12] = x[16*q+j];
      return value;
    endfunction
  endclass

  // frames from a hex file of four 192-bit words per frame
  function automatic int load_frames(string path, ref bz_model_frame frames[$]);
    int fd;
    string line;
    fe_word_t words[WordsPerFrame];
    fe_word_t value;
    int count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h", value) != 1) continue;
      words[count%WordsPerFrame] = value;
      count++;
      if (count % WordsPerFrame == 0) begin
        bz_model_frame frame = new();
        frame.from_words(words);
        frames.push_back(frame);
      end
    end
    $fclose(fd);
    return frames.size();
  endfunction

  // raw-value frame vectors, one 768-bit hex value per line
  function automatic int load_raw(string path, ref frame_vector_t raws[$]);
    int fd;
    string line;
    frame_vector_t value;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%h", value) != 1) return -1;
      raws.push_back(value);
    end
    $fclose(fd);
    return raws.size();
  endfunction

  // one line of the NumPy expected values
  class bz_case_expect;
    longint latent[NumLatents];
    longint score;
    bit [NumThresholds-1:0] anomaly;
    longint esum_raw;
    longint esum;
    trig_frame_t frame;
  endclass

  function automatic int load_expected(string path, ref bz_case_expect cases[$]);
    int fd;
    int code;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(
        fd
    )) begin
      bz_case_expect item = new();
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      code = $sscanf(
          line,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %b %d %d %h",
          item.latent[0],
          item.latent[1],
          item.latent[2],
          item.latent[3],
          item.latent[4],
          item.latent[5],
          item.latent[6],
          item.latent[7],
          item.latent[8],
          item.latent[9],
          item.latent[10],
          item.latent[11],
          item.latent[12],
          item.latent[13],
          item.latent[14],
          item.latent[15],
          item.score,
          item.anomaly,
          item.esum_raw,
          item.esum,
          item.frame
      );
      if (code != 21) return -1;
      cases.push_back(item);
    end
    $fclose(fd);
    return cases.size();
  endfunction

  // cell sums and peaks that close each line of a super-cell set's expected file
  class bz_super_expect;
    longint sum[SuperCells];
    int peak[SuperCells];
  endclass

  function automatic int load_super_expected(string path, ref bz_super_expect cells[$]);
    int fd;
    string line;
    longint latent[NumLatents];
    longint score;
    bit [NumThresholds-1:0] anomaly;
    longint esum_raw;
    longint esum;
    trig_frame_t frame;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(
        fd
    )) begin
      bz_super_expect item = new();
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %b %d %d %h %d %d %d %d %d %d %d %d",
              latent[0], latent[1], latent[2], latent[3], latent[4], latent[5], latent[6],
              latent[7], latent[8], latent[9], latent[10], latent[11], latent[12], latent[13],
              latent[14], latent[15], score, anomaly, esum_raw, esum, frame, item.sum[0],
              item.sum[1], item.sum[2], item.sum[3], item.peak[0], item.peak[1], item.peak[2],
              item.peak[3]
          ) != 29)
        return -1;
      cells.push_back(item);
    end
    $fclose(fd);
    return cells.size();
  endfunction

  // one line of the NumPy decoder results
  class bz_dec_expect;
    longint grid[NumChannels];
    longint err;
    bit [NumThresholds-1:0] distance;
    bit [NumThresholds-1:0] recon;
    // anomaly bits with both fields of ANOMALY_MODE set to the index
    bit [NumThresholds-1:0] anomaly[4];
  endclass

  // fields of a line separated by blanks
  function automatic void split_fields(string line, ref string fields[$]);
    string field = "";
    fields.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
        if (field.len() > 0) fields.push_back(field);
        field = "";
      end else begin
        field = {field, line.substr(i, i)};
      end
    end
    if (field.len() > 0) fields.push_back(field);
  endfunction

  // x' of channels 0-63, err, distance, recon and the anomaly bits of modes 0 to 3
  function automatic int load_dec_expected(string path, ref bz_dec_expect cases[$]);
    int fd;
    string line;
    string fields[$];
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    while (!$feof(
        fd
    )) begin
      bz_dec_expect item = new();
      line = "";
      void'($fgets(line, fd));
      if (line.len() == 0 || line[0] == "#") continue;
      split_fields(line, fields);
      if (fields.size() == 0) continue;
      if (fields.size() != NumChannels + 7) begin
        $fclose(fd);
        return -1;
      end
      foreach (item.grid[c]) item.grid[c] = fields[c].atoi();
      item.err = fields[NumChannels].atoi();
      item.distance = 2'(fields[NumChannels+1].atobin());
      item.recon = 2'(fields[NumChannels+2].atobin());
      for (int mode = 0; mode < 4; mode++) begin
        item.anomaly[mode] = 2'(fields[NumChannels+3+mode].atobin());
      end
      cases.push_back(item);
    end
    $fclose(fd);
    return cases.size();
  endfunction

  typedef class bz_trig_builder;

  // every intermediate value of one encoded frame
  class bz_enc_result;
    longint d[NumChannels];
    longint e[NumChannels];
    longint r[NumChannels];
    longint a[NumChannels];
    // activations after the dead-channel mask, read by the convolution and the decoder
    bit masked[NumChannels];
    int live_neighbors[NumChannels];
    longint neighbor_sum[NumChannels];
    longint a_replaced[NumChannels];
    longint conv_sum[DenseInputs];
    longint h[DenseInputs];
    longint dense_sum[NumLatents];
    longint latent[NumLatents];
    longint score;
    bit [NumThresholds-1:0] anomaly;
    longint esum_raw;
    longint esum;
    longint dec_sum[DenseInputs];
    longint hidden[DenseInputs];
    longint tconv_sum[NumChannels];
    longint recon_grid[NumChannels];
    longint err;
    bit [NumThresholds-1:0] distance;
    bit [NumThresholds-1:0] recon;
    // best-choice energies (0 when masked), their codes and the full link's list
    longint best_energy[NumChannels];
    int best_code[NumChannels];
    int best_channel[BestEntries];
    int best_entry_code[BestEntries];
    // super cells from the same energies, cell k = 2a + b
    longint super_sum[SuperCells];
    int super_peak[SuperCells];

    // raw values packed as the 768-bit frame vector
    function frame_vector_t raw_vector();
      frame_vector_t vector = '0;
      for (int c = 0; c < NumChannels; c++) vector[12*c+:12] = 12'(r[c]);
      return vector;
    endfunction

    // latents packed as frame bits 115:20 shifted down to bit 0
    function bit [NumLatents*LatentWidth-1:0] latent_bits();
      bit [NumLatents*LatentWidth-1:0] bits = '0;
      for (int k = 0; k < NumLatents; k++) bits[6*k+:6] = 6'(latent[k]);
      return bits;
    endfunction

    // the list as the encoder hands it on, entry k at bits 16k+15:16k
    function bit [95:0] best_bits();
      return best_field_of(best_channel, best_entry_code, BestEntries);
    endfunction

    // best-choice field of either link, entries 0 and 1 on the half link
    function bit [95:0] best_field(bit half);
      return best_field_of(best_channel, best_entry_code, half ? BestEntriesHalf : BestEntries);
    endfunction

    // full-link cells, cell k at bits 24k+23:24k with the peak above the sum
    function bit [95:0] super_cells();
      bit [95:0] field = '0;
      for (int k = 0; k < SuperCells; k++)
        field[SuperCellWidth*k+:SuperCellWidth] = {4'(super_peak[k]), 20'(super_sum[k])};
      return field;
    endfunction

    // half-link codes, cell k at bits 8k+7:8k and 0 above
    function bit [95:0] super_codes();
      bit [95:0] field = '0;
      for (int k = 0; k < SuperCells; k++)
        field[SuperCodeWidth*k+:SuperCodeWidth] = 8'(super_code_of(super_sum[k]));
      return field;
    endfunction

    // the unit's field, as its own copy of LINK_HALF chooses
    function bit [95:0] super_field(bit half);
      return half ? super_codes() : super_cells();
    endfunction

    // Latent field of a frame in the given format, at bit 0. The encoder selects the payload
    // with its copy of TRIG_PAYLOAD (select, -1 for the format's own), the super-cell unit
    // forms its field by its copy of LINK_HALF (super_half, -1 for the format's) and the
    // framer packs by the format's payload. The framer packs the latents only with payload
    // 0 and passes any other field on, so a field selected under one value and packed under
    // another is either packed W bits apart as if it held latents or passed on unchanged.
    function bit [95:0] latent_field(bz_trig_format_t format, int count = NumLatents,
                                     int select = -1, int super_half = -1);
      int selected = (select < 0) ? int'(format.payload) : select;
      bit unit_half = (super_half < 0) ? format.link_half : super_half[0];
      bit [95:0] bits;
      longint as_latent[NumLatents];
      case (selected)
        PayloadBest: bits = best_bits();
        PayloadSuper: bits = super_field(unit_half);
        default: bits = 96'(latent_bits());
      endcase
      if (format.payload != PayloadLatents) return format.link_half ? 96'(bits[31:0]) : bits;
      if (selected == PayloadBest || selected == PayloadSuper) begin
        foreach (as_latent[k]) as_latent[k] = longint'(bits[6*k+:6]);
        return bz_trig_builder::pack_latents(as_latent, count, format);
      end
      return bz_trig_builder::pack_latents(latent, count, format);
    endfunction
  endclass

  // filter and window centre (grid row and column) of dense input n in use; stride 2 pads
  // by one, so centre (2i, 2j) takes rows and columns 2i-1 to 2i+1
  function automatic void conv_centre(bz_shape_t shape, int n, output int f, output int row,
                                      output int col);
    int step = (n / FilterUnitLanes) % WordsPerFrame;
    int lane = FilterUnitLanes * (n / (FilterUnitLanes * WordsPerFrame)) + n % FilterUnitLanes;
    if (shape.conv_stride) begin
      f   = lane / FilterUnitLanes;
      row = 2 * step;
      col = 2 * (lane % FilterUnitLanes);
    end else begin
      f   = lane / Stride1FilterLanes;
      row = 2 * step - 1 + (lane % Stride1FilterLanes) / Stride1Columns;
      col = lane % Stride1Columns + 1;
    end
  endfunction

  class bz_encoder_model;
    // full integer encoder, $error when a sum leaves its stated width
    static function bz_enc_result encode(bz_model_params p, bz_cfg_t cfg, bz_model_frame frame);
      bz_enc_result res = new();
      longint grid[GridSize][GridSize];
      int act_shift = int'(cfg.act_shift);
      int conv_shift = int'(cfg.conv_shift);
      int dense_shift = int'(cfg.dense_shift);
      int latent_width = format_width(shape_format(cfg.shape));

      // capture
      res.esum_raw = 0;
      for (int c = 0; c < NumChannels; c++) begin
        res.d[c] = clamp(longint'(frame.x[c]) - p.ped(c), 0, 4095);
        res.e[c] = clamp((res.d[c] * p.gain(c)) >>> GainShift, 0, 65535);
        if (res.e[c] < p.zs(c)) begin
          res.e[c] = 0;
          res.r[c] = 0;
        end else begin
          res.r[c] = res.d[c];
        end
        res.a[c] = clamp(round_shift(res.e[c] * p.scale(), act_shift), 0, 255);
        res.masked[c] = cfg.dead_mask[c];
        if (!res.masked[c]) res.esum_raw += res.e[c];
      end

      // dead-channel mask, neighbors give their own activations
      for (int c = 0; c < NumChannels; c++) begin
        int row = c / GridSize;
        int col = c % GridSize;
        res.live_neighbors[c] = 0;
        res.neighbor_sum[c] = 0;
        res.a_replaced[c] = res.a[c];
        if (!res.masked[c]) begin
          grid[row][col] = res.a[c];
          continue;
        end
        for (int k = 0; k < 4; k++) begin
          int other_row = row + ((k == 0) ? -1 : (k == 1) ? 1 : 0);
          int other_col = col + ((k == 2) ? -1 : (k == 3) ? 1 : 0);
          if (channel_live(cfg.dead_mask, other_row, other_col)) begin
            res.live_neighbors[c]++;
            res.neighbor_sum[c] += res.a[GridSize*other_row+other_col];
          end
        end
        res.a_replaced[c] = mask_interpolate(res.neighbor_sum[c], res.live_neighbors[c]);
        grid[row][col] = res.a_replaced[c];
      end
      if (res.esum_raw >= (longint'(1) << EsumRawWidth)) $error("esum_raw out of range");

      // best-choice list from the energies after zero suppression, masked channels at 0
      for (int c = 0; c < NumChannels; c++) begin
        res.best_energy[c] = res.masked[c] ? 0 : res.e[c];
        res.best_code[c] = energy_code(res.best_energy[c]);
      end
      best_list(res.best_code, BestEntries, res.best_channel, res.best_entry_code);
      res.esum = clamp(res.esum_raw >>> cfg.esum_shift, 0, 1023);

      // super cells: the exact sum of the 16 energies and the first position of the highest
      for (int k = 0; k < SuperCells; k++) begin
        longint high = 0;
        res.super_sum[k] = 0;
        res.super_peak[k] = 0;
        for (int position = 0; position < SuperSize * SuperSize; position++) begin
          longint energy = res.best_energy[super_channel_of(k, position)];
          res.super_sum[k] += energy;
          if (energy > high) begin
            high = energy;
            res.super_peak[k] = position;
          end
        end
      end
      if (res.super_sum[0] + res.super_sum[1] + res.super_sum[2] + res.super_sum[3] != res.esum_raw)
        $error("super-cell sums %0d %0d %0d %0d do not add up to the energy sum %0d",
               res.super_sum[0], res.super_sum[1], res.super_sum[2], res.super_sum[3],
               res.esum_raw);
      foreach (res.super_sum[k])
        if (res.super_sum[k] >= (longint'(1) << SuperSumWidth))
          $error("super-cell sum %0d out of range", res.super_sum[k]);

      // convolution, every output out of the shape 0
      foreach (res.h[n]) begin
        res.conv_sum[n] = 0;
        res.h[n] = 0;
      end
      for (int n = 0; n < DenseInputs; n++) begin
        int f;
        int row;
        int col;
        longint y;
        if (!dense_input_used(cfg.shape, n)) continue;
        conv_centre(cfg.shape, n, f, row, col);
        y = p.cb(f);
        for (int u = 0; u < KernelSize; u++) begin
          for (int v = 0; v < KernelSize; v++) begin
            int r = row - 1 + u;
            int c = col - 1 + v;
            if (r >= 0 && r < GridSize && c >= 0 && c < GridSize) y += p.cw(f, u, v) * grid[r][c];
          end
        end
        if (y >= (longint'(1) << (ConvAccWidth - 1)) || y < -(longint'(1) << (ConvAccWidth - 1)))
          $error("conv sum %0d out of range", y);
        res.conv_sum[n] = y;
        res.h[n] = clamp(round_shift((y > 0) ? y : 0, conv_shift), 0, 255);
      end

      // dense layer, latents from K on 0
      for (int k = 0; k < NumLatents; k++) begin
        longint z;
        res.dense_sum[k] = 0;
        res.latent[k] = 0;
        if (k >= shape_latents(cfg.shape)) continue;
        z = p.db(k);
        for (int n = 0; n < DenseInputs; n++) begin
          if (dense_input_used(cfg.shape, n)) z += p.dw(k, n) * res.h[n];
        end
        if (z >= (longint'(1) << (DenseAccWidth - 1)) || z < -(longint'(1) << (DenseAccWidth - 1)))
          $error("dense sum %0d out of range", z);
        res.dense_sum[k] = z;
        res.latent[k] = saturate_latent(round_shift(z, dense_shift), latent_width);
      end

      // scorer over the latents in use
      res.score = 0;
      for (int k = 0; k < shape_latents(cfg.shape); k++) begin
        longint diff = res.latent[k] - p.mean(k);
        res.score += p.iv(k) * diff * diff;
      end
      for (int t = 0; t < NumThresholds; t++) res.distance[t] = res.score > p.thr(t);

      decode(p, cfg, res);
      res.anomaly = anomaly_bits(cfg.anomaly_mode, res.distance, res.recon);
      return res;
    endfunction

    // decoder from the latents and activations in res, whatever ANOMALY_MODE says
    static function void decode(bz_model_params p, bz_cfg_t cfg, bz_enc_result res);
      longint sum[GridSize][GridSize];
      int dense_shift = int'(cfg.dec_dense_shift);
      int conv_shift = int'(cfg.dec_conv_shift);

      // dense layer, groups from D on 0
      for (int n = 0; n < DenseInputs; n++) begin
        longint s;
        res.dec_sum[n] = 0;
        res.hidden[n]  = 0;
        if (n / 16 >= shape_dec_filters(cfg.shape)) continue;
        s = p.eb(n);
        for (int k = 0; k < shape_latents(cfg.shape); k++) s += p.ew(n, k) * res.latent[k];
        if (s >= (longint'(1) << (DecDenseAccWidth - 1)) ||
            s < -(longint'(1) << (DecDenseAccWidth - 1)))
          $error("decoder dense sum %0d out of range", s);
        res.dec_sum[n] = s;
        res.hidden[n]  = clamp(round_shift((s > 0) ? s : 0, dense_shift), 0, 255);
      end

      // transposed convolution over the filters in use, each h' spread over its footprint
      for (int r = 0; r < GridSize; r++) begin
        for (int c = 0; c < GridSize; c++) sum[r][c] = p.tb();
      end
      for (int f = 0; f < shape_dec_filters(cfg.shape); f++) begin
        for (int i = 0; i < ConvOutSize; i++) begin
          for (int j = 0; j < ConvOutSize; j++) begin
            for (int u = 0; u < KernelSize; u++) begin
              for (int v = 0; v < KernelSize; v++) begin
                int row = 2 * i - 1 + u;
                int col = 2 * j - 1 + v;
                if (row >= 0 && row < GridSize && col >= 0 && col < GridSize) begin
                  sum[row][col] += p.tw(f, u, v) * res.hidden[16*f+4*i+j];
                end
              end
            end
          end
        end
      end
      for (int ch = 0; ch < NumChannels; ch++) begin
        longint y = sum[ch/GridSize][ch%GridSize];
        if (y >= (longint'(1) << (DecConvAccWidth - 1)) ||
            y < -(longint'(1) << (DecConvAccWidth - 1)))
          $error("transposed convolution sum %0d out of range", y);
        res.tconv_sum[ch] = y;
        res.recon_grid[ch] = clamp(round_shift((y > 0) ? y : 0, conv_shift), 0, 255);
      end

      // reconstruction error
      res.err = 0;
      for (int ch = 0; ch < NumChannels; ch++) begin
        longint diff = res.a_replaced[ch] - res.recon_grid[ch];
        res.err += diff * diff;
      end
      if (res.err >= (longint'(1) << ErrWidth)) $error("err %0d out of range", res.err);
      for (int t = 0; t < NumThresholds; t++) res.recon[t] = res.err > p.rthr(t);
    endfunction
  endclass

  class bz_fc_codec;
    // (8,4) extended hamming codeword of a 4-bit code
    static function bit [7:0] encode(bit [3:0] code);
      bit [7:0] b;
      b[1] = code[0] ^ code[1] ^ code[3];
      b[2] = code[0] ^ code[2] ^ code[3];
      b[3] = code[0];
      b[4] = code[1] ^ code[2] ^ code[3];
      b[5] = code[1];
      b[6] = code[2];
      b[7] = code[3];
      b[0] = ^b[7:1];
      return b;
    endfunction

    // decode one byte, code is valid for FcGood and FcSingle
    static function fc_status_e decode(bit [7:0] data, output bit [3:0] code);
      bit [7:0] b = data;
      int syndrome;
      bit parity;
      syndrome = 4 * int'(b[4] ^ b[5] ^ b[6] ^ b[7]) + 2 * int'(b[2] ^ b[3] ^ b[6] ^ b[7]) +
          int'(b[1] ^ b[3] ^ b[5] ^ b[7]);
      parity = ^b;
      if (parity) b[syndrome] = ~b[syndrome];
      code = {b[7], b[6], b[5], b[3]};
      if (!parity && syndrome == 0) return FcGood;
      if (parity) return FcSingle;
      return FcDouble;
    endfunction
  endclass

  class bz_model_crc;
    // crc-8/smbus over bits 127:8 of a trigger frame
    static function bit [7:0] crc8_frame(trig_frame_t frame);
      bit [7:0] crc = Crc8Init;
      for (int i = 127; i >= 8; i--) crc = crc8_bit(crc, frame[i]);
      return crc;
    endfunction

    // crc-8 over bits 63:8 of a half-link frame
    static function bit [7:0] crc8_half(trig_frame_t frame);
      bit [7:0] crc = Crc8Init;
      for (int i = 63; i >= 8; i--) crc = crc8_bit(crc, frame[i]);
      return crc;
    endfunction

    static function bit [7:0] crc8_in(trig_frame_t frame, bit half);
      return half ? crc8_half(frame) : crc8_frame(frame);
    endfunction

    static function bit [7:0] crc8_bit(bit [7:0] crc, bit data);
      bit feedback = crc[7] ^ data;
      crc = crc << 1;
      if (feedback) crc ^= Crc8Poly;
      return crc;
    endfunction

    // crc-8 over bytes, most significant bit first
    static function bit [7:0] crc8_bytes(byte unsigned data[$]);
      bit [7:0] crc = Crc8Init;
      foreach (data[i]) for (int j = 7; j >= 0; j--) crc = crc8_bit(crc, data[i][j]);
      return crc;
    endfunction

    static function bit [15:0] crc16_bit(bit [15:0] crc, bit data);
      bit feedback = crc[15] ^ data;
      crc = crc << 1;
      if (feedback) crc ^= Crc16Poly;
      return crc;
    endfunction

    // crc-16/ibm-3740 over bytes, most significant bit first
    static function bit [15:0] crc16_bytes(byte unsigned data[$]);
      bit [15:0] crc = Crc16Init;
      foreach (data[i]) for (int j = 7; j >= 0; j--) crc = crc16_bit(crc, data[i][j]);
      return crc;
    endfunction

    // crc-16 over 32-bit words, bit 31 first, of the last word only bits 31:16
    static function bit [15:0] crc16_record(ro_word_t words[$]);
      bit [15:0] crc = Crc16Init;
      for (int w = 0; w < words.size(); w++) begin
        int low = (w == words.size() - 1) ? 16 : 0;
        for (int j = 31; j >= low; j--) crc = crc16_bit(crc, words[w][j]);
      end
      return crc;
    endfunction
  endclass

  class bz_prbs7;
    bit [6:0] state;

    function new();
      state = PrbsSeed;
    endfunction

    function void restart();
      state = PrbsSeed;
    endfunction

    // 96 bits, the first in bit 95
    function bit [95:0] next_payload();
      return next_bits(96);
    endfunction

    // the next count bits, the first in bit count-1 and 0 above
    function bit [95:0] next_bits(int count);
      bit [95:0] payload = '0;
      for (int i = count - 1; i >= 0; i--) begin
        bit b = state[6] ^ state[5];
        payload[i] = b;
        state = {state[5:0], b};
      end
      return payload;
    endfunction

    // payload of one PRBS frame in the given format
    function bit [95:0] next_frame_payload(bz_trig_format_t format);
      return next_bits(format_field_bits(format));
    endfunction
  endclass

  class bz_trig_builder;
    static function trig_frame_t data_frame(bit [7:0] tag, bit [1:0] anomaly, bit [95:0] latents,
                                            bit [9:0] esum, bit suspect, bit throttle);
      trig_frame_t frame = '0;
      frame[127:126] = TrigHeaderData;
      frame[125:118] = tag;
      frame[117:116] = anomaly;
      frame[115:20] = latents;
      frame[19:10] = esum;
      frame[9] = suspect;
      frame[8] = throttle;
      frame[7:0] = bz_model_crc::crc8_frame(frame);
      return frame;
    endfunction

    static function trig_frame_t control_frame(bit [7:0] tag, ctrl_type_e kind, bit [95:0] payload,
                                               bit throttle);
      trig_frame_t frame = '0;
      frame[127:126] = TrigHeaderControl;
      frame[125:118] = tag;
      frame[117:116] = kind;
      frame[115:20] = payload;
      frame[8] = throttle;
      frame[7:0] = bz_model_crc::crc8_frame(frame);
      return frame;
    endfunction

    // copy with a new throttle bit and a fresh crc
    static function trig_frame_t with_throttle(trig_frame_t frame, bit throttle);
      frame[8]   = throttle;
      frame[7:0] = bz_model_crc::crc8_frame(frame);
      return frame;
    endfunction

    // word q of a frame on the link, word 0 is bits 127:96
    static function bit [31:0] word(trig_frame_t frame, int q);
      return frame[127-32*q-:32];
    endfunction

    // Frames in either format. A half-link frame sits in bits 63:0 with bits 127:64 at 0,
    // and its fields start at the same bits counted from 63.

    // latents k < count as their low W bits from bit W*k, 0 above, the field at bit 0
    static function bit [95:0] pack_latents(longint latent[NumLatents], int count,
                                            bz_trig_format_t format);
      bit [95:0] field = '0;
      int width = format_width(format);
      int limit = format_field_bits(format);
      for (int k = 0; k < count && k < NumLatents; k++) begin
        for (int b = 0; b < width; b++) begin
          if (width * k + b < limit) field[width*k+b] = latent[k][b];
        end
      end
      return field;
    endfunction

    static function trig_frame_t data_frame_in(bz_trig_format_t format, bit [7:0] tag,
                                               bit [1:0] anomaly, bit [95:0] field,
                                               bit [9:0] esum, bit suspect, bit throttle);
      trig_frame_t frame;
      if (!format.link_half) return data_frame(tag, anomaly, field, esum, suspect, throttle);
      frame = '0;
      frame[63:62] = TrigHeaderData;
      frame[61:54] = tag;
      frame[53:52] = anomaly;
      frame[51:20] = field[31:0];
      frame[19:10] = esum;
      frame[9] = suspect;
      frame[8] = throttle;
      frame[7:0] = bz_model_crc::crc8_half(frame);
      return frame;
    endfunction

    static function trig_frame_t control_frame_in(bz_trig_format_t format, bit [7:0] tag,
                                                  ctrl_type_e kind, bit [95:0] payload,
                                                  bit throttle);
      trig_frame_t frame;
      if (!format.link_half) return control_frame(tag, kind, payload, throttle);
      frame = '0;
      frame[63:62] = TrigHeaderControl;
      frame[61:54] = tag;
      frame[53:52] = kind;
      frame[51:20] = payload[31:0];
      frame[8] = throttle;
      frame[7:0] = bz_model_crc::crc8_half(frame);
      return frame;
    endfunction

    static function bit [95:0] align_payload(bz_trig_format_t format);
      return format.link_half ? 96'(32'hBCBC_BCBC) : AlignPayload;
    endfunction

    // header of a frame of either width
    static function bit [1:0] header_in(trig_frame_t frame, bit half);
      return half ? frame[63:62] : frame[127:126];
    endfunction

    static function trig_frame_t with_throttle_in(trig_frame_t frame, bit half, bit throttle);
      frame[8] = throttle;
      frame[7:0] = bz_model_crc::crc8_in(frame, half);
      return frame;
    endfunction

    static function trig_frame_t with_suspect_in(trig_frame_t frame, bit half, bit suspect);
      frame[9] = suspect;
      frame[7:0] = bz_model_crc::crc8_in(frame, half);
      return frame;
    endfunction

    // link word q, on the half link 16 bits from bit 63 down with bits 31:16 at 0
    static function bit [31:0] link_word(trig_frame_t frame, bit half, int q);
      return half ? {16'd0, frame[63-16*q-:16]} : frame[127-32*q-:32];
    endfunction

    // bits of the latent field and the fields after it up to the energy sum
    static function trig_frame_t data_mask(bit half);
      trig_frame_t mask = '0;
      if (half) mask[53:10] = '1;
      else mask[117:10] = '1;
      return mask;
    endfunction
  endclass

  class bz_record_builder;
    // data record of 27 words, trailer flags in bits 31:28
    static function ro_word_queue_t data_record(
        bit [23:0] event_number, bit raw_suspect, bit no_frame, bit [11:0] crossing,
        bit [2:0] period_low, frame_vector_t raw, bit [3:0] trailer_flags, bit unsync = 1'b0);
      ro_word_queue_t words;
      words.push_back({RecData, raw_suspect, no_frame, unsync, 1'b0, event_number});
      words.push_back({crossing, period_low, 17'd0});
      for (int k = 0; k < 24; k++) words.push_back(raw[32*k+:32]);
      words.push_back({trailer_flags, 12'd0, 16'd0});
      words[26][15:0] = bz_model_crc::crc16_record(words);
      return words;
    endfunction

    // two-word record of type RecNoData or RecEmpty
    static function ro_word_queue_t short_record(rec_type_e kind, bit [23:0] event_number);
      ro_word_queue_t words;
      words.push_back({kind, 4'd0, event_number});
      words.push_back(32'd0);
      words[1][15:0] = bz_model_crc::crc16_record(words);
      return words;
    endfunction
  endclass

  // what the bench saw in one slot after lock
  class bz_slot_in;
    bit valid[WordsPerFrame];
    bit first[WordsPerFrame];
    fe_word_t data[WordsPerFrame];
    // fast-command bytes of the slot in arrival order, with their phases
    bit [7:0] fc_bytes[$];
    int fc_phases[$];
  endclass

  // everything the model expects for one slot
  class bz_slot_out;
    longint slot;
    bit present;
    bit [CrossingWidth-1:0] crossing;
    bit [PeriodWidth-1:0] period;
    bit [3:0] command;
    bit command_valid;
    ctrl_type_e training;
    bit in_training;
    bit suspect;
    bit raw_suspect;
    bit final_flags;
    // the flag may take either value because a state change time is open
    bit suspect_open;
    bit raw_suspect_open;
    bz_enc_result enc;
    frame_vector_t raw;
    // frame with throttle 0, the final frame needs the occupancy of slot + 8
    trig_frame_t frame_no_throttle;
    // format of the frame, and the other one it may take when SHAPE changed near cycle 29
    bz_trig_format_t format;
    bz_trig_format_t format_other;
    bit format_open;
    bit format_final;
    // TRIG_PAYLOAD of the encoder's copy in cycle 18, the register in cycle 17, and LINK_HALF
    // of the super-cell unit's copy as it forms the codes
    bit [TrigPayloadWidth-1:0] select_payload;
    bit super_half;
    int latent_count;
    // PRBS generator before and after this frame, and the training it belongs to
    bit [6:0] prbs_before;
    bit [6:0] prbs_after;
    int training_number;
    bit decoder_on;
    // crossing and period unsynchronized after a grid recovery
    bit unsync;
    // the frame never left: cut off or never requested because of a grid recovery
    bit lost;
    // the request reached the framer marked as a slot without a frame
    bit sent_idle;
  endclass

  // counter sticky flag of each event counter, -1 for none
  function automatic int counter_flag(int index);
    case (index)
      CntFcUncorrectable, CntFcUnassigned, CntFcReplaced, CntFcPrelock: return StickyFcError;
      CntFramingErrors: return StickyFraming;
      CntRefusedWrites: return StickyRefused;
      CntDroppedAccepts: return StickyDrop;
      CntLostRecords: return StickyLost;
      CntLinkResets, CntTrainingFrames, CntAccepts: return -1;
      CntDecGoldenCorrected: return StickyDecGoldenCorrected;
      CntDecGoldenUncorrectable: return StickyDecGoldenUncorrectable;
      CntDecParityHits: return StickyDecParity;
      CntHistCorrected: return StickyHistCorrected;
      CntHistUncorrectable: return StickyHistUncorrectable;
      CntHistParityHits: return StickyHistParity;
      CntSefiRecoveries: return -1;
      CntI2cTimeouts: return StickyWdI2c;
      default: return index;
    endcase
  endfunction

  // event counts and sticky flags of one part of the model
  class bz_model_events;
    int counts[NumCounters];
    bit [NumSticky-1:0] sticky;

    function void clear_events();
      foreach (counts[i]) counts[i] = 0;
      sticky = '0;
    endfunction

    // count events and set the counter's flag
    function void count(int index, int amount = 1);
      int flag = counter_flag(index);
      if (amount <= 0) return;
      counts[index] += amount;
      if (counts[index] > 65535) counts[index] = 65535;
      if (flag >= 0) sticky[flag] = 1'b1;
    endfunction
  endclass

  // one derandomizer entry or one record in the expected stream
  class bz_ro_record;
    bit [23:0] event_number;
    rec_type_e kind;
    bit holds_entry;
    longint decision_cycle;
    longint free_cycle;
    bit freed;
    int drops;
    ro_word_t words[$];
    // data words whose value the spec leaves open (raw values of an empty row)
    bit dont_care[$];
    ro_word_t header_ignore;
    // a grid recovery may have cut the copy, so the no-data record is also allowed
    bit no_data_allowed;
  endclass

  // derandomizer occupancy, drops and the expected record stream
  class bz_readout_model extends bz_model_events;
    bz_ro_record stream[$];
    bz_ro_record entries[$];
    int stream_record;
    int stream_word;
    bit [23:0] next_event;
    longint decisions[$];
    bit full_log[longint];
    ro_word_t observed[$];
    int errors;
    // header bits left open per record, set when the raw-suspect window is uncertain
    ro_word_t header_ignore;
    // trailer flag bits left open, for upset tests
    ro_word_t trailer_ignore;
    string last_error;
    // first cycles of readout recoveries, for the accepts decided around them
    longint recovery_starts[$];

    // A copy that starts after its decision takes four cycles, so a grid recovery three
    // cycles after the decision or less always cuts it. One up to CopyOpenCycles before the
    // recovery may or may not have been cut.
    localparam longint CopyCutCycles = 3;
    localparam longint CopyOpenCycles = 32;

    function new();
      reset();
    endfunction

    // hard reset, a record in flight is cut off
    function void reset();
      stream.delete();
      entries.delete();
      stream_record = 0;
      stream_word = 0;
      next_event = '0;
      full_log.delete();
      observed.delete();
      clear_events();
      errors = 0;
      header_ignore = '0;
      trailer_ignore = '0;
      last_error = "";
      recovery_starts.delete();
    endfunction

    // entries in use in a cycle, needs every transfer before that cycle observed
    function int in_use(longint cycle);
      int count = 0;
      foreach (entries[i]) begin
        if (entries[i].decision_cycle + 1 <= cycle &&
            (!entries[i].freed || entries[i].free_cycle >= cycle))
          count++;
      end
      return count;
    endfunction

    // note the occupancy of the decision cycle of a slot (for throttle)
    function void note_slot(longint slot);
      longint cycle = slot_cycle(slot, 1);
      full_log[slot] = in_use(cycle) >= DerandEntries;
      while (entries.size() > 0 && entries[0].freed && entries[0].free_cycle + 64 < cycle)
      void'(entries.pop_front());
      if (full_log.exists(slot - 64)) full_log.delete(slot - 64);
    endfunction

    // throttle of a slot's frame, known once slot + 8 has been noted
    function bit throttle_known(longint slot);
      return full_log.exists(slot + 8);
    endfunction

    function bit throttle(longint slot);
      return full_log.exists(slot + 8) ? full_log[slot+8] : 1'b0;
    endfunction

    // Readout recovery from a lock-relative cycle: every record owed is lost, the one on the
    // link is cut off, and the entries are free from that cycle on.
    function void recover(longint cycle);
      count(CntLostRecords, pending_records());
      foreach (entries[i]) begin
        if (!entries[i].freed) begin
          entries[i].freed = 1'b1;
          entries[i].free_cycle = cycle - 1;
        end
      end
      stream_record = stream.size();
      stream_word = 0;
      observed.delete();
      recovery_starts.push_back(cycle);
    endfunction

    // An accept decided in the reset cycles of a readout recovery takes its event number and
    // is lost. One decided in the two cycles before the first is stepped after the recovery,
    // so it is lost here rather than as an owed record.
    function int recovery_loss(longint cycle);
      foreach (recovery_starts[i]) begin
        if (cycle >= recovery_starts[i] && cycle < recovery_starts[i] + RecoveryCycles) return 1;
        if (cycle < recovery_starts[i] && cycle >= recovery_starts[i] - 2) return 2;
      end
      return 0;
    endfunction

    // a record taken back out of the stream after a recovery lost it
    function void lose_last(bz_ro_record rec, longint cycle);
      int loss = recovery_loss(cycle);
      if (loss == 0) return;
      void'(stream.pop_back());
      count(CntLostRecords);
      if (rec.holds_entry) begin
        rec.freed = 1'b1;
        foreach (recovery_starts[i])
          if (cycle < recovery_starts[i]) rec.free_cycle = recovery_starts[i] - 1;
      end
    endfunction

    // A grid recovery in a lock-relative cycle cuts the copies still in flight, whose entries
    // then send no-data records. A record already on the link had its copy complete.
    function void grid_cut(longint cycle);
      for (int i = stream_record; i < stream.size(); i++) begin
        bz_ro_record rec = stream[i];
        if (!rec.holds_entry || rec.kind != RecData) continue;
        if (i == stream_record && stream_word > 0) continue;
        if (rec.decision_cycle < cycle - CopyOpenCycles) continue;
        if (rec.decision_cycle >= cycle - CopyCutCycles) make_no_data(rec);
        else rec.no_data_allowed = 1'b1;
      end
    endfunction

    static function void make_no_data(bz_ro_record rec);
      rec.kind = RecNoData;
      rec.words = bz_record_builder::short_record(RecNoData, rec.event_number);
      rec.dont_care = {1'b0, 1'b0};
      rec.header_ignore = '0;
      rec.no_data_allowed = 1'b0;
    endfunction

    // the grid locked again: slot numbers restart, and lock-relative cycles move by shift
    function void relock(longint shift);
      full_log.delete();
      foreach (entries[i]) begin
        entries[i].decision_cycle -= shift;
        entries[i].free_cycle -= shift;
      end
      foreach (recovery_starts[i]) recovery_starts[i] -= shift;
    endfunction

    // one accept decision in phase 1 of its slot, target null for a no-data record
    function void accept(longint slot, bz_slot_out target);
      longint cycle = slot_cycle(slot, 1);
      bz_ro_record rec;
      bit [23:0] number = next_event;
      next_event++;
      count(CntAccepts);
      if (recovery_loss(cycle) == 1) begin
        count(CntLostRecords);
        return;
      end
      if (in_use(cycle) >= DerandEntries) begin
        bz_ro_record youngest = entries[$];
        count(CntDroppedAccepts);
        if (youngest.drops >= 65535) begin
          count(CntLostRecords);
          return;
        end
        youngest.drops++;
        rec = new();
        rec.event_number = number;
        rec.kind = RecEmpty;
        rec.words = bz_record_builder::short_record(RecEmpty, number);
        foreach (rec.words[i]) rec.dont_care.push_back(1'b0);
        stream.push_back(rec);
        lose_last(rec, cycle);
        return;
      end
      rec = new();
      rec.event_number = number;
      rec.header_ignore = (target != null && target.raw_suspect_open) ? 32'h0800_0000 : 32'h0;
      rec.holds_entry = 1'b1;
      rec.decision_cycle = cycle;
      if (target == null) begin
        rec.kind  = RecNoData;
        rec.words = bz_record_builder::short_record(RecNoData, number);
        foreach (rec.words[i]) rec.dont_care.push_back(1'b0);
      end else begin
        rec.kind = RecData;
        rec.words = bz_record_builder::data_record(
            number,
            target.raw_suspect,
            !target.present,
            target.crossing,
            target.period[2:0],
            target.raw,
            4'd0,
            target.unsync
        );
        foreach (rec.words[i]) rec.dont_care.push_back(!target.present && i >= 2 && i <= 25);
      end
      entries.push_back(rec);
      stream.push_back(rec);
      lose_last(rec, cycle);
    endfunction

    // one readout transfer, compared with the expected word, frees entries
    function bit transfer(longint cycle, ro_word_t data, bit first, bit last);
      bz_ro_record rec;
      int last_data;
      bit ok = 1'b1;
      if (stream_record >= stream.size()) begin
        last_error = $sformatf("cycle %0d: unexpected readout word %h", cycle, data);
        errors++;
        return 1'b0;
      end
      rec = stream[stream_record];
      if (stream_word == 0 && rec.no_data_allowed) begin
        if (data[31:28] == RecNoData) make_no_data(rec);
        rec.no_data_allowed = 1'b0;
      end
      observed.push_back(data);
      if (first != (stream_word == 0) || last != (stream_word == rec.words.size() - 1)) begin
        last_error = $sformatf(
            "cycle %0d: event %0d word %0d first %0b last %0b",
            cycle,
            rec.event_number,
            stream_word,
            first,
            last
        );
        ok = 1'b0;
      end
      if (stream_word == rec.words.size() - 1) begin
        // trailer carries the crc over what was actually sent
        ro_word_t expected = {4'd0, 12'd0, 16'd0};
        expected[15:0] = bz_model_crc::crc16_record(observed);
        if (((data ^ expected) & ~trailer_ignore) != 0) begin
          last_error = $sformatf("cycle %0d: event %0d trailer %h expected %h", cycle,
                                 rec.event_number, data, expected);
          ok = 1'b0;
        end
      end else if (stream_word == 0 &&
                   ((data ^ rec.words[0]) & ~(header_ignore | rec.header_ignore)) != 0) begin
        last_error = $sformatf(
            "cycle %0d: event %0d header %h expected %h",
            cycle,
            rec.event_number,
            data,
            rec.words[0]
        );
        ok = 1'b0;
      end else if (stream_word != 0 && !rec.dont_care[stream_word] &&
                   data != rec.words[stream_word]) begin
        last_error = $sformatf(
            "cycle %0d: event %0d word %0d is %h expected %h",
            cycle,
            rec.event_number,
            stream_word,
            data,
            rec.words[stream_word]
        );
        ok = 1'b0;
      end
      last_data = (rec.kind == RecData) ? 25 : 1;
      if (rec.holds_entry && stream_word == last_data) begin
        rec.freed = 1'b1;
        rec.free_cycle = cycle;
      end
      stream_word++;
      if (stream_word == rec.words.size()) begin
        stream_word = 0;
        stream_record++;
        observed.delete();
      end
      if (!ok) errors++;
      return ok;
    endfunction

    // records expected but not yet fully transferred
    function int pending_records();
      return stream.size() - stream_record;
    endfunction
  endclass

  // score histogram

  localparam longint HistCountMax = (longint'(1) << HistCountWidth) - 1;

  // why a frame went to EXCLUDED or nowhere, and what an update found
  typedef enum int {
    HistExcludedSuspect     = 0,
    HistExcludedDecoderOff  = 1,
    HistExcludedParity      = 2,
    HistExcludedMarkedBin   = 3,
    HistCountedNowhere      = 4
  } hist_exclusion_e;
  localparam int HistExclusions = 5;

  typedef enum int {
    HistUpdateClean         = 0,
    HistUpdateCorrected     = 1,
    HistUpdateUncorrectable = 2,
    HistUpdateMarked        = 3
  } hist_update_e;
  localparam int HistUpdateOutcomes = 4;

  // causes of one swap
  typedef struct packed {
    bit snapshot;
    bit host;
    bit setting;
  } hist_causes_t;

  // swaps since reset by cause, a swap of more than one cause counted also as merged
  typedef enum int {
    HistSwapSnapshot = 0,
    HistSwapHost     = 1,
    HistSwapSetting  = 2,
    HistSwapMerged   = 3
  } hist_swap_e;
  localparam int HistSwapKinds = 4;

  typedef enum int {
    HistHostSwap  = 0,
    HistHostSetup = 1
  } hist_host_e;

  // bin of a value under a setting
  function automatic int hist_bin(longint value, bz_hist_setup_t setup);
    longint shifted = value >>> int'(setup.shift);
    return (shifted > HistBins - 1) ? HistBins - 1 : int'(shifted);
  endfunction

  // HIST_SETUP byte of a setting
  function automatic bit [7:0] hist_setup_byte(bit source, int shift, bit snapshot);
    bz_hist_setup_t setup;
    setup.source = source;
    setup.shift = HistShiftWidth'(shift);
    setup.snapshot = snapshot;
    return 8'(setup);
  endfunction

  // One period of a bank, from the swap that made it active to the one that froze it.
  // Counts are the data the updates wrote, flips the bits in which the stored codeword
  // differs from the codeword of that count.
  class bz_hist_period;
    int number;
    bz_hist_setup_t setting;
    longint counts[HistWords];
    bit [HistCodeWidth-1:0] flips[HistWords];
    bit marks[HistWords];
    // a frame of unknown destination or a word the model cannot decode
    bit unknown[HistWords];
    bit closed;
    bz_hist_setup_t last_setup;
    bit [CrossingWidth-1:0] last_crossing;
    bit [PeriodWidth-1:0] last_period;
    hist_causes_t closed_by;
    longint closed_slot;
    // swaps since reset by kind, up to the one that froze this period
    int swaps_by_kind[HistSwapKinds];
    int exclusions[HistExclusions];
    int updates[HistUpdateOutcomes];
    int snapshots_ignored;
    int frames;

    function new(int index, bz_hist_setup_t setup);
      number = index;
      setting = setup;
      foreach (counts[w]) begin
        counts[w] = 0;
        flips[w] = '0;
        marks[w] = 1'b0;
        unknown[w] = 1'b0;
      end
      closed = 1'b0;
      last_setup = '0;
      last_crossing = '0;
      last_period = '0;
      closed_by = '0;
      closed_slot = -1;
      foreach (swaps_by_kind[i]) swaps_by_kind[i] = 0;
      foreach (exclusions[i]) exclusions[i] = 0;
      foreach (updates[i]) updates[i] = 0;
      snapshots_ignored = 0;
      frames = 0;
    endfunction

    function bz_hist_period copy();
      bz_hist_period other = new(number, setting);
      other.counts = counts;
      other.flips = flips;
      other.marks = marks;
      other.unknown = unknown;
      other.closed = closed;
      other.last_setup = last_setup;
      other.last_crossing = last_crossing;
      other.last_period = last_period;
      other.closed_by = closed_by;
      other.closed_slot = closed_slot;
      other.swaps_by_kind = swaps_by_kind;
      other.exclusions = exclusions;
      other.updates = updates;
      other.snapshots_ignored = snapshots_ignored;
      other.frames = frames;
      return other;
    endfunction

    function bit same(bz_hist_period other);
      return setting == other.setting && counts == other.counts && flips == other.flips &&
          marks == other.marks && unknown == other.unknown && closed == other.closed &&
          last_setup == other.last_setup && last_crossing == other.last_crossing &&
          last_period == other.last_period;
    endfunction

    // the 32-bit register a host reads; exact unless the word is unknown
    function bit [31:0] word_value(int word);
      int errors = $countones(flips[word]);
      if (marks[word] || errors == 2)
        return {1'b1, 7'd0, HistCountWidth'(counts[word]) ^ flips[word][HistCountWidth-1:0]};
      return {8'd0, HistCountWidth'(counts[word])};
    endfunction

    function bit word_known(int word);
      return !unknown[word] && $countones(flips[word]) <= 2;
    endfunction
  endclass

  // what the bench knows of a slot once its trigger frame has been judged
  class bz_hist_frame;
    longint slot;
    bit present;
    longint score;
    longint err;
    bit suspect;
    // suspect is not known, so the frame may go to its bin or to EXCLUDED
    bit uncertain;
    bit decoder_on;
    bit parity_hit;
    bit [HistCodeWidth-1:0] update_flips;
  endclass

  // the slot boundary in phase 1 of a slot, with its snapshot command and numbers
  class bz_hist_boundary;
    longint slot;
    bit snapshot;
    bit [CrossingWidth-1:0] crossing;
    bit [PeriodWidth-1:0] period;
  endclass

  // a test's deposit into a bank word, in a lock-relative cycle
  class bz_hist_deposit;
    longint cycle;
    int bank;
    int word;
    // a whole codeword of count with flips, or flips added to the word as it stands
    bit whole;
    longint count;
    bit [HistCodeWidth-1:0] flips;
  endclass

  // a host command, visible to the histogram from the boundary of slot first_slot on
  class bz_hist_host;
    hist_host_e kind;
    bz_hist_setup_t value;
    longint first_slot;
  endclass

  // everything that changes while the histogram counts
  class bz_hist_state extends bz_model_events;
    bz_hist_period periods[int];
    int swaps;
    bz_hist_setup_t setup;
    bit host_swap;
    longint swap_cycles[$];
    longint next_boundary;
    int next_deposit;
    bz_hist_host hosts[$];
    int swaps_by_kind[HistSwapKinds];

    function new();
      bz_hist_period initial_frozen;
      swaps = 0;
      setup = HistSetupReset;
      host_swap = 1'b0;
      next_boundary = 0;
      next_deposit = 0;
      foreach (swaps_by_kind[i]) swaps_by_kind[i] = 0;
      clear_events();
      periods[0] = new(0, HistSetupReset);
      initial_frozen = new(-1, '0);
      initial_frozen.closed = 1'b1;
      periods[-1] = initial_frozen;
    endfunction

    function bz_hist_state copy();
      bz_hist_state other = new();
      other.periods.delete();
      foreach (periods[n]) other.periods[n] = periods[n].copy();
      other.swaps = swaps;
      other.setup = setup;
      other.host_swap = host_swap;
      other.swap_cycles = swap_cycles;
      other.next_boundary = next_boundary;
      other.next_deposit = next_deposit;
      other.swaps_by_kind = swaps_by_kind;
      foreach (hosts[i]) other.hosts.push_back(hosts[i]);
      other.counts = counts;
      other.sticky = sticky;
      return other;
    endfunction

    function bit same(bz_hist_state other);
      if (swaps != other.swaps || setup != other.setup || host_swap != other.host_swap ||
          swap_cycles != other.swap_cycles || counts != other.counts || sticky != other.sticky)
        return 1'b0;
      foreach (periods[n]) begin
        if (!other.periods.exists(n) || !periods[n].same(other.periods[n])) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bz_hist_period active();
      return periods[swaps];
    endfunction

    function bz_hist_period frozen();
      return periods[swaps-1];
    endfunction

    // the period held by a physical bank
    function bz_hist_period in_bank(int bank);
      return (swaps % 2 == bank) ? periods[swaps] : periods[swaps-1];
    endfunction

    // swaps made before a lock-relative cycle
    function int swaps_before(longint cycle);
      int count = 0;
      foreach (swap_cycles[i]) if (swap_cycles[i] < cycle) count++;
      return count;
    endfunction
  endclass

  // Score histogram model. The chain reports every slot boundary when it steps the slot, and
  // the bench every slot's frame once its trigger frame has been judged, with the suspect
  // bit seen on the link. Boundary t is processed with the frame of slot t-8, whose request
  // in cycle 30 falls in phase 1 of slot t, so the model runs nine slots behind the ports.
  // A host command is known to be taken only within a window of cycles; until a read of the
  // latched values resolves it, the model holds back and keeps every candidate boundary.
  class bz_hist_model;
    bz_hist_state state;
    bz_hist_frame frames[longint];
    bz_hist_boundary boundaries[longint];
    bz_hist_deposit deposits[$];
    int deposit_base;
    // parity hits and update flips noted before the frame is seen
    bit parity_noted[longint];
    bit [HistCodeWidth-1:0] update_noted[longint];
    // the unresolved host command and its candidate boundaries
    bit pending;
    bz_hist_host pending_host;
    longint pending_first;
    longint pending_last;
    // no boundary from this lock-relative cycle on is committed while a write is under way
    longint hold_cycle;
    int errors;
    string last_error;
    bit quiet;
    int resolved_candidates;

    function new();
      reset();
    endfunction

    function void reset();
      state = new();
      frames.delete();
      boundaries.delete();
      deposits.delete();
      deposit_base = 0;
      parity_noted.delete();
      update_noted.delete();
      pending = 1'b0;
      hold_cycle = -1;
      errors = 0;
      last_error = "";
      resolved_candidates = 0;
    endfunction

    function void error(string text);
      errors++;
      last_error = text;
      if (!quiet) $display("ERROR hist model: %s", text);
    endfunction

    // inputs

    function void boundary(longint slot, bit snapshot, bit [CrossingWidth-1:0] crossing,
                           bit [PeriodWidth-1:0] period);
      bz_hist_boundary item = new();
      item.slot = slot;
      item.snapshot = snapshot;
      item.crossing = crossing;
      item.period = period;
      boundaries[slot] = item;
      advance();
    endfunction

    function void frame(bz_hist_frame item);
      if (parity_noted.exists(item.slot)) begin
        item.parity_hit = 1'b1;
        parity_noted.delete(item.slot);
      end
      if (update_noted.exists(item.slot)) begin
        item.update_flips ^= update_noted[item.slot];
        update_noted.delete(item.slot);
      end
      frames[item.slot] = item;
      advance();
    endfunction

    // a bin register failed parity while it held the selected bin of the slot's frame
    function void bin_parity_hit(longint slot);
      parity_noted[slot] = 1'b1;
    endfunction

    // a bit of the codeword held between the read and the write of the slot's update
    function void flip_update(longint slot, int bit_index);
      bit [HistCodeWidth-1:0] mask = '0;
      mask[bit_index] = 1'b1;
      if (update_noted.exists(slot)) update_noted[slot] ^= mask;
      else update_noted[slot] = mask;
    endfunction

    // a deposit into a bank word in a lock-relative cycle, in cycle order
    function void deposit(longint cycle, int bank, int word, bit whole, longint count,
                          bit [HistCodeWidth-1:0] flips);
      bz_hist_deposit item = new();
      if (deposits.size() > 0 && deposits[$].cycle > cycle)
        error($sformatf("deposit at cycle %0d after one at %0d", cycle, deposits[$].cycle));
      item.cycle = cycle;
      item.bank = bank;
      item.word = word;
      item.whole = whole;
      item.count = count;
      item.flips = flips;
      deposits.push_back(item);
    endfunction

    // A write that may reach HIST_SETUP or HIST_CTRL starts; nothing from this cycle on is
    // committed until it ends.
    function void hold(longint cycle);
      if (pending) settle();
      if (pending) error("a host command was written before the last one was resolved by a read");
      hold_cycle = cycle;
    endfunction

    // The write ended. A command it carried was taken in some cycle of [first, last] and is
    // seen from the first boundary after it; before lock it waits for slot 0.
    function void host_command(hist_host_e kind, bz_hist_setup_t value, longint first,
                               longint last);
      bz_hist_host item = new();
      item.kind = kind;
      item.value = value;
      hold_cycle = -1;
      if (last < 0) begin
        item.first_slot = 0;
        state.hosts.push_back(item);
        advance();
        return;
      end
      pending_host = item;
      pending_first = first_boundary_after(first < 0 ? 0 : first);
      pending_last = first_boundary_after(last);
      pending = 1'b1;
      advance();
    endfunction

    function void release_hold();
      hold_cycle = -1;
      advance();
    endfunction

    // The grid locked again shift cycles after the last lock. Every boundary before the
    // recovery has been processed, a waiting host command is seen at the first boundary of
    // the new lock, and slot numbers start from 0.
    function void relock(longint shift);
      longint last;
      if (pending) error("a histogram command was unresolved across a grid recovery");
      if (hold_cycle >= 0) error("a histogram command was being written across a grid recovery");
      if (boundaries.last(last) && last >= state.next_boundary)
        error($sformatf("boundaries up to slot %0d left unprocessed by a grid recovery", last));
      foreach (state.swap_cycles[i]) state.swap_cycles[i] -= shift;
      foreach (deposits[i]) deposits[i].cycle -= shift;
      foreach (state.hosts[i]) state.hosts[i].first_slot = 0;
      frames.delete();
      boundaries.delete();
      parity_noted.delete();
      update_noted.delete();
      state.next_boundary = 0;
    endfunction

    // first slot whose phase 1 comes after the cycle
    static function longint first_boundary_after(longint cycle);
      longint slot = (cycle < 1) ? 0 : (cycle - 1) / 4 + 1;
      while (slot_cycle(slot, 1) <= cycle) slot++;
      return slot;
    endfunction

    // processing

    function bit ready(bz_hist_state s, longint slot, bit replay);
      if (!boundaries.exists(slot)) return 1'b0;
      if (slot >= 8 && !frames.exists(slot - 8)) return 1'b0;
      if (replay) return 1'b1;
      if (pending && slot >= pending_first) return 1'b0;
      if (hold_cycle >= 0 && slot_cycle(slot, 1) >= hold_cycle) return 1'b0;
      return 1'b1;
    endfunction

    function void advance_state(bz_hist_state s, bit replay);
      while (ready(s, s.next_boundary, replay)) process(s, s.next_boundary);
    endfunction

    // the committed state as far as the inputs allow, older inputs dropped
    function void advance();
      longint oldest;
      advance_state(state, 1'b0);
      while (frames.first(oldest) && oldest < state.next_boundary - 16) frames.delete(oldest);
      while (boundaries.first(oldest) && oldest < state.next_boundary - 16)
        boundaries.delete(oldest);
      while (deposit_base < state.next_deposit) begin
        void'(deposits.pop_front());
        deposit_base++;
      end
    endfunction

    function void apply_deposits(bz_hist_state s, longint upto, int skip_bank = -1,
                                 int skip_word = -1);
      while (s.next_deposit - deposit_base < deposits.size()) begin
        bz_hist_deposit item = deposits[s.next_deposit-deposit_base];
        bz_hist_period target;
        if (item.cycle > upto) break;
        s.next_deposit++;
        target = s.in_bank(item.bank);
        if (item.bank == skip_bank && item.word == skip_word) continue;
        if (item.whole) begin
          target.counts[item.word] = item.count & HistCountMax;
          target.flips[item.word] = item.flips;
        end else begin
          target.flips[item.word] ^= item.flips;
        end
      end
    endfunction

    // word a frame's request names in the active period, -1 for none
    function int request(bz_hist_state s, bz_hist_frame f, bz_hist_period target);
      bz_hist_setup_t setting = target.setting;
      int bin;
      bit excluded;
      if (!f.present) return -1;
      target.frames++;
      bin = hist_bin(setting.source ? f.err : f.score, setting);
      if (f.parity_hit) s.count(CntHistParityHits);
      if (f.uncertain) begin
        target.unknown[bin] = 1'b1;
        target.unknown[HistExcluded] = 1'b1;
        return -1;
      end
      excluded = 1'b1;
      if (f.suspect) target.exclusions[HistExcludedSuspect]++;
      else if (setting.source && !f.decoder_on) target.exclusions[HistExcludedDecoderOff]++;
      else if (f.parity_hit) target.exclusions[HistExcludedParity]++;
      else if (target.marks[bin]) begin
        target.exclusions[HistExcludedMarkedBin]++;
        target.updates[HistUpdateMarked]++;
      end else excluded = 1'b0;
      if (!excluded) return bin;
      if (target.marks[HistExcluded]) begin
        target.exclusions[HistCountedNowhere]++;
        target.updates[HistUpdateMarked]++;
        return -1;
      end
      return HistExcluded;
    endfunction

    // read in cycle 31, decode, increment and write at the end of cycle 32, or mark;
    // returns whether the word was written
    function bit update(bz_hist_state s, bz_hist_period target, int word, bz_hist_frame f);
      bit [HistCodeWidth-1:0] read_flips = target.flips[word] ^ f.update_flips;
      int errors = $countones(read_flips);
      if (errors >= 3) begin
        target.unknown[word] = 1'b1;
        return 1'b0;
      end
      if (errors == 2) begin
        target.marks[word] = 1'b1;
        target.updates[HistUpdateUncorrectable]++;
        s.count(CntHistUncorrectable);
        return 1'b0;
      end
      if (errors == 1) begin
        target.updates[HistUpdateCorrected]++;
        s.count(CntHistCorrected);
      end else begin
        target.updates[HistUpdateClean]++;
      end
      if (target.counts[word] < HistCountMax) target.counts[word]++;
      target.flips[word] = '0;
      return 1'b1;
    endfunction

    function void swap(bz_hist_state s, bz_hist_boundary b, hist_causes_t causes);
      bz_hist_period old = s.active();
      old.closed = 1'b1;
      old.last_setup = old.setting;
      old.last_crossing = b.crossing;
      old.last_period = b.period;
      old.closed_by = causes;
      old.closed_slot = b.slot;
      if (causes.snapshot) s.swaps_by_kind[HistSwapSnapshot]++;
      if (causes.host) s.swaps_by_kind[HistSwapHost]++;
      if (causes.setting) s.swaps_by_kind[HistSwapSetting]++;
      if ($countones(causes) > 1) s.swaps_by_kind[HistSwapMerged]++;
      old.swaps_by_kind = s.swaps_by_kind;
      s.swaps++;
      s.periods[s.swaps] = new(s.swaps, s.setup);
      s.host_swap = 1'b0;
      s.swap_cycles.push_back(slot_cycle(b.slot, 1));
      if (s.periods.exists(s.swaps - 12)) s.periods.delete(s.swaps - 12);
    endfunction

    // boundary t with the request of frame t-8 in the same cycle and its update after
    function void process(bz_hist_state s, longint slot);
      bz_hist_boundary b = boundaries[slot];
      bz_hist_frame f = null;
      bz_hist_period target;
      hist_causes_t causes = '0;
      int word = -1;
      int bank;
      bit wrote;

      apply_deposits(s, slot_cycle(slot, 1));
      target = s.active();
      bank = s.swaps % 2;
      if (slot >= 8) begin
        f = frames[slot-8];
        word = request(s, f, target);
      end

      // host commands seen from this boundary on
      for (int i = 0; i < s.hosts.size(); i++) begin
        if (s.hosts[i].first_slot > slot) continue;
        if (s.hosts[i].kind == HistHostSwap) s.host_swap = 1'b1;
        else s.setup = s.hosts[i].value;
        s.hosts.delete(i);
        i--;
      end

      // swap at the end of phase 1
      if (b.snapshot && !target.setting.snapshot) target.snapshots_ignored++;
      causes.snapshot = b.snapshot && target.setting.snapshot;
      causes.host = s.host_swap;
      causes.setting = s.setup != target.setting;
      if (causes != '0) swap(s, b, causes);

      // update of frame t-8 in the bank its request named
      apply_deposits(s, slot_cycle(slot, 2));
      wrote = 1'b0;
      if (word >= 0) wrote = update(s, target, word, f);
      apply_deposits(s, slot_cycle(slot, 3), wrote ? bank : -1, wrote ? word : -1);
      s.next_boundary = slot + 1;
    endfunction

    // candidates of the pending command

    function bz_hist_state replay(longint first_slot);
      bz_hist_state s = state.copy();
      bz_hist_host item = new();
      item.kind = pending_host.kind;
      item.value = pending_host.value;
      item.first_slot = first_slot;
      s.hosts.push_back(item);
      advance_state(s, 1'b1);
      return s;
    endfunction

    function void commit(longint first_slot);
      pending_host.first_slot = first_slot;
      state.hosts.push_back(pending_host);
      pending = 1'b0;
      advance();
    endfunction

    // Every candidate already past its last boundary and all alike: the command is resolved
    // without a read (a write that changes nothing, or one that meets a snapshot swap at
    // every candidate boundary).
    function void settle();
      bz_hist_state first_state;
      if (!pending) return;
      for (longint slot = pending_first; slot <= pending_last; slot++) begin
        bz_hist_state s = replay(slot);
        if (s.next_boundary <= pending_last + 1) return;
        if (first_state == null) first_state = s;
        else if (!s.same(first_state)) return;
      end
      resolved_candidates = int'(pending_last - pending_first + 1);
      commit(pending_first);
    endfunction

    // The frozen period a read shows, from its HIST_SEQ, in a state.
    static function bz_hist_period period_for(bz_hist_state s, bit [7:0] seq);
      int number = s.swaps;
      while (number >= 0 && 8'(number) != seq) number--;
      if (number < 0 || !s.periods.exists(number - 1)) return null;
      return s.periods[number-1];
    endfunction

    // Resolve the pending command from a read of HIST_SEQ and the latched values; the
    // candidates that agree must leave one state. Returns 0 when that fails.
    function bit resolve(bit [7:0] seq, bz_hist_setup_t last_setup,
                         bit [CrossingWidth-1:0] last_crossing, bit [PeriodWidth-1:0] last_period);
      bz_hist_state chosen;
      longint chosen_slot;
      int agreeing = 0;
      bit alike = 1'b1;
      if (!pending) return 1'b1;
      for (longint slot = pending_first; slot <= pending_last; slot++) begin
        bz_hist_state s = replay(slot);
        bz_hist_period p = period_for(s, seq);
        if (p == null || p.last_setup != last_setup || p.last_crossing != last_crossing ||
            p.last_period != last_period)
          continue;
        agreeing++;
        if (chosen == null) begin
          chosen = s;
          chosen_slot = slot;
        end else if (!s.same(chosen)) alike = 1'b0;
      end
      if (agreeing == 0) begin
        error($sformatf("HIST_SEQ %0d, setting %h, crossing %0d and period %0d match no boundary from slot %0d to %0d",
                        seq, 8'(last_setup), last_crossing, last_period, pending_first,
                        pending_last));
        return 1'b0;
      end
      if (!alike) begin
        error($sformatf("%0d boundaries from slot %0d to %0d match the latched values and differ",
                        agreeing, pending_first, pending_last));
        return 1'b0;
      end
      resolved_candidates = int'(pending_last - pending_first + 1);
      commit(chosen_slot);
      return 1'b1;
    endfunction

    // what the host reads

    // every HIST_SEQ a read latched somewhere in [first, last] may show
    function bit seq_possible(bit [7:0] seq, longint first, longint last);
      int low = state.swaps_before(first);
      int high = state.swaps_before(last + 1);
      for (int n = low; n <= high; n++) if (8'(n) == seq) return 1'b1;
      return 1'b0;
    endfunction

    function bz_hist_period frozen_for(bit [7:0] seq);
      return period_for(state, seq);
    endfunction

    function bz_hist_period frozen();
      return state.frozen();
    endfunction

    function bit [7:0] seq();
      return 8'(state.swaps);
    endfunction

    // counters and flags
    function int counter(int index);
      return state.counts[index];
    endfunction

    function bit [NumSticky-1:0] flags();
      return state.sticky;
    endfunction

    function void clear_counters();
      foreach (state.counts[i]) state.counts[i] = 0;
    endfunction

    function void clear_sticky(bit [NumSticky-1:0] mask);
      state.sticky &= ~mask;
    endfunction
  endclass

  // slot-stepped model of the whole chain from the lock on
  class bz_chain_model extends bz_model_events;
    localparam int HistorySlots = 1024;
    bz_model_params params;
    bz_cfg_t cfg;
    bz_readout_model readout;
    bz_prbs7 prbs;
    longint slot;
    bit [CrossingWidth-1:0] crossing;
    bit [PeriodWidth-1:0] period;
    bit [7:0] pending_byte;
    bit pending_valid;
    int training_left_align;
    int training_left_prbs;
    bz_slot_out history[longint];
    // cycles spent in the configuration state, as [start, end) pairs
    longint config_start[$];
    longint config_end[$];
    bit in_config;
    bit [CrossingWidth-1:0] snap_crossing;
    bit [PeriodWidth-1:0] snap_period;
    longint cal_pulse_cycles[$];
    // windows in which the state change cycle is not known exactly
    longint open_first[$];
    longint open_last[$];
    // trigger format from the lock on, each change somewhere in [first, last]
    bz_trig_format_t format_base;
    bz_trig_format_t format_value[$];
    longint format_first[$];
    longint format_last[$];
    int training_number;
    bz_hist_model hist;
    // TAG_UNSYNC since a grid recovery, and the resets that have acted since
    bit tag_unsync;
    bit crossing_synced;
    bit period_synced;
    // the last slot stepped had no frame; its verdict is counted with the next slot
    bit framing_pending;
    // the last slot whose frame the histogram has been given
    longint judged_slot;
    // lock-relative cycle from which a fault deposited by a test leaves requests unknown
    longint fault_from;

    // Cycles, counted from a slot's cycle 0, of its framing verdict and of its request to the
    // framer. A grid recovery that starts after them has let the verdict count and the
    // request reach the framer and the histogram.
    localparam longint VerdictCycle = 2;
    localparam longint RequestCycle = 30;
    // the framer counts a suspect data frame from a register loaded with the request
    localparam longint SuspectCountCycle = 31;
    // the super-cell unit forms its field in cycle 6 with LINK_HALF of cycle 5
    localparam longint SuperLinkCycle = 5;

    function new(bz_model_params parameters);
      params = parameters;
      readout = new();
      prbs = new();
      hist = new();
      reset();
    endfunction

    // hard reset: lock, counters and readout start again
    function void reset();
      cfg = bz_model_params::default_cfg();
      slot = 0;
      crossing = '0;
      period = '0;
      pending_valid = 1'b0;
      training_left_align = 0;
      training_left_prbs = 0;
      history.delete();
      config_start.delete();
      config_end.delete();
      config_start.push_back(-1000);
      in_config = 1'b1;
      snap_crossing = '0;
      snap_period = '0;
      cal_pulse_cycles.delete();
      open_first.delete();
      open_last.delete();
      clear_events();
      readout.reset();
      hist.reset();
      prbs.restart();
      format_base = TrigFormatReset;
      format_value.delete();
      format_first.delete();
      format_last.delete();
      training_number = 0;
      tag_unsync = 1'b0;
      crossing_synced = 1'b0;
      period_synced = 1'b0;
      framing_pending = 1'b0;
      judged_slot = -1;
      fault_from = -1;
    endfunction

    // The format changes to value in some cycle of [first, last], lock-relative; a last of
    // FormatOpen leaves the window open until close_format(). Before lock the change holds
    // from slot 0 on.
    localparam longint FormatOpen = 64'sh7FFF_FFFF_FFFF_FFFF;

    function void note_format(longint first, longint last, bz_trig_format_t value);
      if (last < 0) begin
        format_base = value;
        return;
      end
      format_value.push_back(value);
      format_first.push_back(first);
      format_last.push_back(last);
    endfunction

    // the last window ends at last with the format that was in fact written; a window that
    // changes nothing is dropped
    function void close_format(longint last, bz_trig_format_t value);
      bz_trig_format_t previous;
      if (format_value.size() == 0) return;
      previous = (format_value.size() > 1) ? format_value[$-1] : format_base;
      if (value == previous) begin
        void'(format_value.pop_back());
        void'(format_first.pop_back());
        void'(format_last.pop_back());
        return;
      end
      format_value[$] = value;
      format_last[$] = last;
    endfunction

    // format held by SHAPE in a lock-relative cycle; open when a change window covers it
    function bz_trig_format_t format_at(longint cycle, output bit open,
                                        output bz_trig_format_t other);
      bz_trig_format_t value = format_base;
      open = 1'b0;
      other = format_base;
      foreach (format_value[i]) begin
        if (cycle < format_first[i]) break;
        other = value;
        value = format_value[i];
        open = cycle <= format_last[i];
      end
      if (!open) other = value;
      return value;
    endfunction

    // the framer samples its copy in cycle 30, which holds SHAPE of cycle 29
    function longint format_cycle(longint slot_number);
      return slot_cycle(slot_number, 0) + 29;
    endfunction

    // the encoder selects the payload in cycle 18 with TRIG_PAYLOAD of cycle 17
    function longint select_cycle(longint slot_number);
      return slot_cycle(slot_number, 0) + 17;
    endfunction

    function bit [TrigPayloadWidth-1:0] slot_select_payload(longint slot_number);
      bit open;
      bz_trig_format_t other;
      bz_trig_format_t value = format_at(select_cycle(slot_number), open, other);
      return value.payload;
    endfunction

    function longint super_link_cycle(longint slot_number);
      return slot_cycle(slot_number, 0) + SuperLinkCycle;
    endfunction

    function bit slot_super_half(longint slot_number);
      bit open;
      bz_trig_format_t other;
      bz_trig_format_t value = format_at(super_link_cycle(slot_number), open, other);
      return value.link_half;
    endfunction

    function bz_trig_format_t slot_format(longint slot_number);
      bit open;
      bz_trig_format_t other;
      return format_at(format_cycle(slot_number), open, other);
    endfunction

    function bit slot_format_open(longint slot_number);
      bit open;
      bz_trig_format_t other;
      void'(format_at(format_cycle(slot_number), open, other));
      return open;
    endfunction

    // frame of a slot from its contents, format and suspect flag, throttle 0
    function void build_frame(bz_slot_out out);
      bit [7:0] tag = out.crossing[7:0];
      bz_prbs7 generator;
      out.prbs_after = out.prbs_before;
      if (out.in_training && out.training == CtrlAlign) begin
        out.frame_no_throttle = bz_trig_builder::control_frame_in(
            out.format, tag, CtrlAlign, bz_trig_builder::align_payload(out.format), 1'b0);
      end else if (out.in_training) begin
        generator = new();
        generator.state = out.prbs_before;
        out.frame_no_throttle = bz_trig_builder::control_frame_in(
            out.format, tag, CtrlPrbs, generator.next_frame_payload(out.format), 1'b0);
        out.prbs_after = generator.state;
      end else if (out.present && !out.sent_idle) begin
        out.frame_no_throttle = bz_trig_builder::data_frame_in(
            out.format,
            tag,
            out.enc.anomaly,
            out.enc.latent_field(out.format, out.latent_count, int'(out.select_payload),
                                 int'(out.super_half)),
            10'(out.enc.esum),
            out.suspect,
            1'b0
        );
      end else begin
        out.frame_no_throttle = bz_trig_builder::control_frame_in(out.format, tag, CtrlIdle, '0,
                                                                  1'b0);
      end
    endfunction

    // A PRBS frame whose width changed moves the sequence of the frames after it in the
    // same training, which are rebuilt up to the generator itself.
    function void rebuild_from(longint slot_number);
      bz_slot_out out = history[slot_number];
      bit [6:0] state;
      build_frame(out);
      if (!(out.in_training && out.training == CtrlPrbs)) return;
      state = out.prbs_after;
      for (longint later = slot_number + 1; later < slot; later++) begin
        if (!history.exists(later)) continue;
        if (history[later].training_number != out.training_number) break;
        if (!(history[later].in_training && history[later].training == CtrlPrbs)) continue;
        history[later].prbs_before = state;
        build_frame(history[later]);
        state = history[later].prbs_after;
      end
      if (out.training_number == training_number) prbs.state = state;
    endfunction

    // the slot takes the format of its cycle 29 once that is known
    function void resolve_format(longint slot_number);
      bz_slot_out out;
      bz_trig_format_t value;
      bz_trig_format_t other;
      bit open;
      if (!history.exists(slot_number) || history[slot_number].format_final) return;
      out = history[slot_number];
      value = format_at(format_cycle(slot_number), open, other);
      out.format_final = 1'b1;
      out.format_open = open;
      out.format_other = other;
      if (value != out.format || slot_select_payload(slot_number) != out.select_payload ||
          slot_super_half(slot_number) != out.super_half) begin
        out.format = value;
        out.select_payload = slot_select_payload(slot_number);
        out.super_half = slot_super_half(slot_number);
        rebuild_from(slot_number);
      end
    endfunction

    // state change seen by the bench, in lock-relative cycles
    function void note_run(longint cycle, bit run);
      if (run && in_config) begin
        config_end.push_back(cycle);
        in_config = 1'b0;
      end else if (!run && !in_config) begin
        config_start.push_back(cycle);
        in_config = 1'b1;
      end
      cfg.run = run;
    endfunction

    // true when any cycle of [first, last] was in the configuration state
    function bit config_during(longint first, longint last);
      foreach (config_start[i]) begin
        longint stop = (i < config_end.size()) ? config_end[i] : 64'sh7FFF_FFFF_FFFF_FFFF;
        if (config_start[i] <= last && stop > first) return 1'b1;
      end
      return 1'b0;
    endfunction

    // a window of lock-relative cycles in which the state may have changed
    function void note_open(longint first, longint last);
      open_first.push_back(first);
      open_last.push_back(last);
    endfunction

    function bit open_during(longint first, longint last);
      foreach (open_first[i]) if (open_first[i] <= last && open_last[i] >= first) return 1'b1;
      return 1'b0;
    endfunction

    // a working word read by the shape in the chain's configuration, see word_steps()
    function bit word_read(int store, int address);
      return shape_word_read(cfg.shape, decoder_enabled(cfg), store, address);
    endfunction

    // steps of a slot in which the word is read, every step for words read once per slot
    function bit [WordsPerFrame-1:0] word_steps(int store, int address);
      return shape_word_steps(cfg.shape, decoder_enabled(cfg), store, address);
    endfunction

    // fast-command byte before lock
    function void prelock_byte();
      count(CntFcPrelock);
    endfunction

    // an event of the decoder or its store, which counts only while the decoder is enabled
    function void decoder_event(int index, int amount = 1);
      if (decoder_enabled(cfg)) count(index, amount);
    endfunction

    // suspect flags once the slot has left flight, suspect data frames counted once
    function void finalize(longint slot_number, bit counted = 1'b1);
      bz_slot_out out;
      if (!history.exists(slot_number) || history[slot_number].final_flags) return;
      out = history[slot_number];
      out.final_flags = 1'b1;
      out.suspect = config_during(slot_cycle(slot_number, 0), slot_cycle(slot_number, 3) + 30) ||
          out.unsync;
      out.suspect_open = open_during(slot_cycle(slot_number, 0), slot_cycle(slot_number, 3) + 30);
      out.raw_suspect = config_during(slot_cycle(slot_number, 0), slot_cycle(slot_number, 3) + 8);
      out.raw_suspect_open =
          open_during(slot_cycle(slot_number, 0), slot_cycle(slot_number, 3) + 8);
      resolve_format(slot_number);
      if (!out.in_training && out.present && !out.sent_idle) begin
        out.frame_no_throttle = bz_trig_builder::with_suspect_in(
            out.frame_no_throttle, out.format.link_half, out.suspect);
        if (out.suspect && counted) count(CntSuspectFrames);
      end
    endfunction

    // step one slot; the bench calls it after the slot's phase 3 with every transfer seen
    function bz_slot_out step(bz_slot_in in);
      bz_slot_out out = new();
      bz_model_frame frame = new();
      bit accept_now;

      if (framing_pending) count(CntFramingErrors);
      framing_pending = 1'b0;
      begin_slot(in, out, accept_now);

      // framing
      out.present = 1'b1;
      for (int q = 0; q < WordsPerFrame; q++) begin
        if (!in.valid[q] || in.first[q] != (q == 0)) out.present = 1'b0;
      end
      framing_pending = !out.present;
      frame.from_words(in.data);
      out.enc = bz_encoder_model::encode(params, cfg, frame);
      out.raw = out.enc.raw_vector();

      // flags from the configuration state so far, final once the slot has left flight
      out.suspect = config_during(slot_cycle(slot, 0), slot_cycle(slot, 3) + 30) || out.unsync;
      out.raw_suspect = config_during(slot_cycle(slot, 0), slot_cycle(slot, 3) + 8);

      // trigger frame in the format known so far, settled once cycle 29 has passed
      out.in_training = 1'b0;
      if (training_left_align > 0) begin
        training_left_align--;
        out.in_training = 1'b1;
        out.training = CtrlAlign;
      end else if (training_left_prbs > 0) begin
        training_left_prbs--;
        out.in_training = 1'b1;
        out.training = CtrlPrbs;
      end
      out.training_number = training_number;
      out.latent_count = shape_latents(cfg.shape);
      out.format = slot_format(slot);
      out.format_other = out.format;
      out.select_payload = slot_select_payload(slot);
      out.super_half = slot_super_half(slot);
      out.prbs_before = prbs.state;
      build_frame(out);
      prbs.state = out.prbs_after;
      if (out.in_training) count(CntTrainingFrames);
      history[slot] = out;
      finalize(slot - 9);

      end_slot(out, accept_now);
      slot++;
      return out;
    endfunction

    // Phase 1 of a slot: its numbers, the command of the slot before, the histogram's
    // boundary and the bytes that act at the next slot.
    function void begin_slot(bz_slot_in in, bz_slot_out out, output bit accept_now);
      bit [3:0] code;
      fc_status_e status;
      accept_now = 1'b0;
      out.slot = slot;

      // numbers before commands
      if (slot > 0) begin
        if (crossing >= cfg.period_len) begin
          crossing = '0;
          period   = period + 1'b1;
        end else begin
          crossing = crossing + 1'b1;
        end
      end

      // command from the previous slot
      out.command_valid = 1'b0;
      if (pending_valid) begin
        status = bz_fc_codec::decode(pending_byte, code);
        if (status == FcSingle) count(CntFcCorrected);
        if (status == FcDouble) count(CntFcUncorrectable);
        else if (code > 4'd6) count(CntFcUnassigned);
        else begin
          out.command_valid = 1'b1;
          out.command = code;
          case (code)
            FcAccept: accept_now = 1'b1;
            FcCrossingReset: crossing = '0;
            FcPeriodReset: period = '0;
            FcLinkReset: begin
              count(CntLinkResets);
              training_left_align = int'(cfg.align_len);
              training_left_prbs  = int'(cfg.prbs_len);
              training_number++;
              prbs.restart();
            end
            FcCalPulse: cal_pulse_cycles.push_back(slot_cycle(slot, 1));
            FcSnapshot: begin
              snap_crossing = crossing;
              snap_period   = period;
            end
            default: ;
          endcase
        end
      end

      // after a grid recovery the numbers are synchronized from the slot at which the later
      // of a crossing-counter reset and a period reset acts
      if (tag_unsync && out.command_valid) begin
        if (out.command == FcCrossingReset) crossing_synced = 1'b1;
        if (out.command == FcPeriodReset) period_synced = 1'b1;
        if (crossing_synced && period_synced) tag_unsync = 1'b0;
      end
      out.unsync = tag_unsync;
      out.crossing = crossing;
      out.period = period;
      out.decoder_on = decoder_enabled(cfg);
      hist.boundary(slot, out.command_valid && out.command == FcSnapshot, crossing, period);

      // bytes of this slot act at the next one
      pending_valid = in.fc_bytes.size() > 0;
      if (pending_valid) begin
        pending_byte = in.fc_bytes[$];
        count(CntFcReplaced, in.fc_bytes.size() - 1);
      end
    endfunction

    // the accept decision in phase 1, after the slot's own frame is in the history
    function void end_slot(bz_slot_out out, bit accept_now);
      if (accept_now) begin
        longint latency = longint'(cfg.latency);
        if (latency <= slot) finalize(slot - latency);
        readout.accept(slot, (latency <= slot) ? history[slot-latency] : null);
      end
      readout.note_slot(slot);
      if (history.exists(slot - HistorySlots)) history.delete(slot - HistorySlots);
    endfunction

    // A grid recovery starts in a lock-relative cycle, with the inputs seen so far of the
    // slot under way. That slot acts in phase 1 when the reset comes later. Frames whose
    // request came before the reset count in the histogram and, when suspect, in
    // SUSPECT_FRAMES; the others are lost.
    function void grid_cut(bz_slot_in in, longint cycle);
      bz_slot_out out;
      bit accept_now;
      if (framing_pending && slot_cycle(slot - 1, 3) + VerdictCycle < cycle)
        count(CntFramingErrors);
      framing_pending = 1'b0;
      if (cycle >= slot_cycle(slot, 2)) begin
        out = new();
        out.lost = 1'b1;
        out.final_flags = 1'b1;
        begin_slot(in, out, accept_now);
        end_slot(out, accept_now);
      end
      foreach (history[n]) begin
        if (slot_cycle(n, 3) + RequestCycle < cycle) begin
          finalize(n, slot_cycle(n, 3) + SuspectCountCycle < cycle);
        end else if (!history[n].final_flags) begin
          history[n].final_flags = 1'b1;
          history[n].lost = 1'b1;
        end
      end
      for (longint n = judged_slot + 1; slot_cycle(n, 3) + RequestCycle < cycle; n++)
        hist_frame(n, 1'b0, 1'b0);
      readout.grid_cut(cycle);
      pending_valid = 1'b0;
      training_left_align = 0;
      training_left_prbs = 0;
      tag_unsync = 1'b1;
      crossing_synced = 1'b0;
      period_synced = 1'b0;
    endfunction

    // The grid locked again, shift cycles after the last lock: slots, numbers and training
    // start as after a link reset at slot 0, and every lock-relative cycle moves.
    function void relock(longint shift);
      foreach (config_start[i]) config_start[i] -= shift;
      foreach (config_end[i]) config_end[i] -= shift;
      foreach (open_first[i]) open_first[i] -= shift;
      foreach (open_last[i]) if (open_last[i] != FormatOpen) open_last[i] -= shift;
      foreach (format_first[i]) format_first[i] -= shift;
      foreach (format_last[i]) if (format_last[i] != FormatOpen) format_last[i] -= shift;
      foreach (cal_pulse_cycles[i]) cal_pulse_cycles[i] -= shift;
      history.delete();
      slot = 0;
      crossing = '0;
      period = '0;
      pending_valid = 1'b0;
      training_left_align = int'(cfg.align_len);
      training_left_prbs = int'(cfg.prbs_len);
      training_number++;
      prbs.restart();
      judged_slot = -1;
      fault_from = -1;
      readout.relock(shift);
      hist.relock(shift);
    endfunction

    // the side-band carried the slot as one without a frame, so its frame left as an idle
    // frame and the histogram, which takes the framer's request, did not count it
    function void send_idle(longint slot_number);
      bz_slot_out out;
      if (!history.exists(slot_number)) $fatal(1, "model: slot %0d is not in the history", slot_number);
      out = history[slot_number];
      out.sent_idle = 1'b1;
      build_frame(out);
    endfunction

    // expected frame of a slot, valid once throttle_known(slot)
    function trig_frame_t frame(longint slot_number);
      if (!history.exists(slot_number))
        $fatal(1, "model: slot %0d is not in the history", slot_number);
      finalize(slot_number);
      resolve_format(slot_number);
      return bz_trig_builder::with_throttle_in(
          history[slot_number].frame_no_throttle,
          history[slot_number].format.link_half,
          readout.throttle(slot_number)
      );
    endfunction

    // expected frame in the link width the receiver saw, when the slot may take either
    function trig_frame_t frame_in(longint slot_number, bit half);
      bz_slot_out out;
      bz_trig_format_t swap;
      if (!history.exists(slot_number))
        $fatal(1, "model: slot %0d is not in the history", slot_number);
      finalize(slot_number);
      resolve_format(slot_number);
      out = history[slot_number];
      if (out.format_open && out.format.link_half != half && out.format_other.link_half == half)
          begin
        swap = out.format;
        out.format = out.format_other;
        out.format_other = swap;
        rebuild_from(slot_number);
      end
      return frame(slot_number);
    endfunction

    // link width the slot's frame takes, either width allowed when open
    function bit width_allowed(longint slot_number, bit half);
      bz_slot_out out;
      if (!history.exists(slot_number)) return 1'b0;
      resolve_format(slot_number);
      out = history[slot_number];
      return out.format.link_half == half || (out.format_open && out.format_other.link_half == half);
    endfunction

    function bit throttle_known(longint slot_number);
      return readout.throttle_known(slot_number) && history.exists(slot_number);
    endfunction

    // counter value the model predicts, readout and histogram counters merged in
    function int counter(int index);
      int value = counts[index] + readout.counts[index] + hist.counter(index);
      return value > 65535 ? 65535 : value;
    endfunction

    function bit [NumSticky-1:0] flags();
      return sticky | readout.sticky | hist.flags();
    endfunction

    // CTRL.CLEAR and sticky write-1-to-clear
    function void clear_counters();
      foreach (counts[i]) counts[i] = 0;
      foreach (readout.counts[i]) readout.counts[i] = 0;
      hist.clear_counters();
    endfunction

    function void clear_sticky(bit [NumSticky-1:0] mask);
      sticky &= ~mask;
      readout.sticky &= ~mask;
      hist.clear_sticky(mask);
    endfunction

    // The slot's trigger frame has been judged. A data frame gives its suspect bit as seen
    // on the link; a training frame or a frame that failed its CRC gives the model's, which
    // leaves the frame's destination open when the state change time was.
    function void hist_frame(longint slot_number, bit seen, bit suspect_seen);
      bz_hist_frame item = new();
      bz_slot_out out;
      if (!history.exists(slot_number)) return;
      finalize(slot_number);
      out = history[slot_number];
      if (slot_number > judged_slot) judged_slot = slot_number;
      item.slot = slot_number;
      item.present = out.present && !out.sent_idle;
      item.score = out.enc.score;
      item.err = out.enc.err;
      item.decoder_on = out.decoder_on;
      item.suspect = seen ? suspect_seen : out.suspect;
      item.uncertain = !seen && out.suspect_open;
      if (fault_from >= 0 && slot_cycle(slot_number, 3) + RequestCycle >= fault_from)
        item.uncertain = 1'b1;
      hist.frame(item);
    endfunction
  endclass

  // register map and parameter store as software sees them over i2c
  class bz_reg_model extends bz_model_events;
    bz_model_params golden;
    // chain whose counters, flags and snapshot registers software also sees
    bz_chain_model chain;
    bz_cfg_t cfg;
    bit run_request;
    bit [7:0] pointer;
    bit [7:0] staged_low[bit [7:0]];
    // the low byte of a wide register and the higher bytes after it
    bit [31:0] read_snapshot;
    bit [ParamSpaceWidth-1:0] param_addr;
    bit [15:0] readback;
    bit [15:0] readback_kept;
    bit [15:0] param_snapshot;
    bit readback_valid;
    bit [CrossingWidth-1:0] snap_crossing;
    bit [PeriodWidth-1:0] snap_period;
    // DEC_SWEPT, set by the bench when it sees the sweep done and implied by the run state
    bit dec_swept;
    bit [15:0] bad_addr;
    bit [15:0] dec_bad_addr;
    // histogram whose registers software reads, the chain's one in the bench
    bz_hist_model hist;
    // WATCHDOG bits 6:5 as the bench knows them: the stores restoring after a store
    // recovery, and TAG_UNSYNC when no chain is attached
    bit [NumStores-1:0] restoring;
    bit tag_unsync;

    function new(bz_model_params store);
      golden = store;
      hist = new();
      reset();
    endfunction

    // hard reset, the golden copy keeps its contents
    function void reset();
      cfg = bz_model_params::default_cfg();
      run_request = 1'b0;
      pointer = '0;
      staged_low.delete();
      read_snapshot = '0;
      param_addr = '0;
      readback = '0;
      readback_kept = '0;
      param_snapshot = '0;
      readback_valid = 1'b0;
      clear_events();
      snap_crossing = '0;
      snap_period = '0;
      dec_swept = 1'b0;
      bad_addr = '0;
      dec_bad_addr = '0;
      restoring = '0;
      tag_unsync = 1'b0;
      hist.reset();
    endfunction

    // a refused load or setting
    function void refuse(bit latency);
      count(CntRefusedWrites);
      if (latency) sticky[StickyLatencyRefused] = 1'b1;
    endfunction

    // SHAPE in the configuration state, refused as a whole by the rule of the register map
    function void write_shape(bz_shape_t shape);
      if (!model_shape_accepted(16'(shape))) begin
        refuse(1'b0);
        sticky[StickyShapeRefused] = 1'b1;
      end else begin
        cfg.shape = shape;
      end
    endfunction

    // counter and flags as read, chain included when attached
    function int counter_value(int index);
      int value = counts[index];
      if (chain != null) value += chain.counter(index);
      else value += hist.counter(index);
      return value > 65535 ? 65535 : value;
    endfunction

    function bit [NumSticky-1:0] flag_value();
      return (chain != null) ? (sticky | chain.flags()) : (sticky | hist.flags());
    endfunction

    // counter at a register address, -1 for none: counters 0 to 21 from RegCounterBase, the
    // histogram's from RegHistCounterBase and the watchdog's from RegWdCounterBase
    static function int counter_index(bit [7:0] address);
      if (address >= RegCounterBase && address < RegCounterBase + 2 * FirstHistCounter)
        return int'(address - RegCounterBase) / 2;
      if (address >= RegHistCounterBase &&
          address < RegHistCounterBase + 2 * (FirstWdCounter - FirstHistCounter))
        return FirstHistCounter + int'(address - RegHistCounterBase) / 2;
      if (address >= RegWdCounterBase &&
          address < RegWdCounterBase + 2 * (NumCounters - FirstWdCounter))
        return FirstWdCounter + int'(address - RegWdCounterBase) / 2;
      return -1;
    endfunction

    // address of a counter's low byte
    static function bit [7:0] counter_address(int index);
      if (index < FirstHistCounter) return RegCounterBase + 8'(2 * index);
      if (index < FirstWdCounter) return RegHistCounterBase + 8'(2 * (index - FirstHistCounter));
      return RegWdCounterBase + 8'(2 * (index - FirstWdCounter));
    endfunction

    // the four-byte histogram words, HIST_BIN0 to HIST_EXCLUDED
    static function bit hist_word_address(bit [7:0] address);
      return address >= RegHistBin && address <= RegHistLast;
    endfunction

    // software addresses that hold a word in either store
    static function bit encoder_address(int unsigned address);
      return address < ParamWords;
    endfunction

    static function bit decoder_address(int unsigned address);
      return address >= DecParamSpaceBase && address < DecParamSpaceBase + DecParamWords;
    endfunction

    function bit [15:0] golden_word(int unsigned address);
      if (encoder_address(address)) return golden.words[address];
      if (decoder_address(address)) return golden.dec_words[address-DecParamSpaceBase];
      return 16'h0000;
    endfunction

    // the pointer after a data byte at address
    function bit [7:0] next_pointer(bit [7:0] address);
      if (address == RegParamData + 1) return RegParamData;
      return address + 1'b1;
    endfunction

    // a write transfer: pointer byte then data bytes
    function void i2c_write(bit [7:0] start, bit [7:0] data[$]);
      pointer = start;
      foreach (data[i]) begin
        write_byte(pointer, data[i]);
        pointer = next_pointer(pointer);
      end
    endfunction

    // a read transfer of count bytes from the current pointer
    function void i2c_read(int count_bytes, output bit [7:0] data[$]);
      data.delete();
      repeat (count_bytes) begin
        data.push_back(read_byte(pointer));
        pointer = next_pointer(pointer);
      end
    endfunction

    // a new ANOMALY_MODE; enabling the decoder starts a new sweep round
    function void set_anomaly_mode(bit [3:0] mode);
      bit was_enabled = decoder_enabled(cfg);
      cfg.anomaly_mode = mode;
      if (!decoder_enabled(cfg) || !was_enabled) dec_swept = 1'b0;
    endfunction

    // a register write of one byte
    function void write_byte(bit [7:0] address, bit [7:0] data);
      bit [15:0] value;
      bit setting;
      if (address >= RegDeadMask && address <= RegDeadMaskLast) begin
        if (cfg.run) refuse(1'b0);
        else cfg.dead_mask[GridSize*(address-RegDeadMask)+:GridSize] = data;
        return;
      end
      case (address)
        RegCtrl: begin
          if (data[1]) begin
            foreach (counts[i]) counts[i] = 0;
            if (chain != null) chain.clear_counters();
            else hist.clear_counters();
          end
          run_request = data[0];
          if (!data[0]) cfg.run = 1'b0;
        end
        RegSticky0, RegSticky1, RegSticky2, RegSticky3: begin
          bit [NumSticky-1:0] mask;
          case (address)
            RegSticky0: mask = NumSticky'(data);
            RegSticky1: mask = NumSticky'({data, 8'd0});
            RegSticky2: mask = NumSticky'({data, 16'd0});
            default: mask = {data[NumSticky-25:0], 24'd0};
          endcase
          sticky &= ~mask;
          if (chain != null) chain.clear_sticky(mask);
          else hist.clear_sticky(mask);
        end
        RegLatency: begin
          if (data < LatencyMin || data > LatencyMax) refuse(1'b1);
          else if (cfg.run) refuse(1'b0);
          else cfg.latency = data;
        end
        RegAnomalyMode, RegActShift, RegConvShift, RegDenseShift, RegEsumShift, RegAlignLen,
            RegDecDenseShift, RegDecConvShift: begin
          if (cfg.run) refuse(1'b0);
          else begin
            case (address)
              RegAnomalyMode: set_anomaly_mode(data[3:0]);
              RegActShift: cfg.act_shift = data[4:0];
              RegConvShift: cfg.conv_shift = data[4:0];
              RegDenseShift: cfg.dense_shift = data[4:0];
              RegEsumShift: cfg.esum_shift = data[3:0];
              RegDecDenseShift: cfg.dec_dense_shift = data[4:0];
              RegDecConvShift: cfg.dec_conv_shift = data[4:0];
              default: cfg.align_len = data;
            endcase
          end
        end
        RegHistSetup: begin
          if (cfg.run) refuse(1'b0);
          else cfg.hist_setup = data[HistSetupWidth-1:0];
        end
        RegTrigPayload: begin
          if (cfg.run || data[TrigPayloadWidth-1:0] == 2'd3) refuse(1'b0);
          else cfg.trig_payload = data[TrigPayloadWidth-1:0];
        end
        RegWatchdog: begin
          if (cfg.run) refuse(1'b0);
          else cfg.watchdog = data[NumMonitors-1:0];
        end
        RegPrbsLen, RegPeriodLen, RegParamAddr, RegParamData, RegShape:
        staged_low[address] = data;
        RegPrbsLen + 1, RegPeriodLen + 1, RegParamAddr + 1, RegParamData + 1, RegShape + 1: begin
          value = {data, staged_low.exists(address - 1) ? staged_low[address-1] : 8'h00};
          setting = (address == RegPrbsLen + 1) || (address == RegPeriodLen + 1) ||
              (address == RegShape + 1);
          if (setting && cfg.run) refuse(1'b0);
          else if (address == RegShape + 1) write_shape(bz_shape_t'(value[ShapeWidth-1:0]));
          else if (address == RegPrbsLen + 1) cfg.prbs_len = value;
          else if (address == RegPeriodLen + 1) cfg.period_len = value[11:0];
          else if (address == RegParamAddr + 1) begin
            param_addr = value[ParamSpaceWidth-1:0];
            start_readback();
          end else begin
            if (cfg.run) refuse(1'b0);
            else if (encoder_address(param_addr)) begin
              golden.words[param_addr] = value;
              param_addr++;
            end else if (decoder_address(param_addr)) begin
              golden.dec_words[param_addr-DecParamSpaceBase] = value;
              param_addr++;
            end else refuse(1'b0);
          end
        end
        default: ;
      endcase
    endfunction

    // readback register after the readback completes
    function void start_readback();
      readback_kept = readback;
      readback = golden_word(param_addr);
      readback_valid = 1'b1;
    endfunction

    // the last readback lost by a store recovery, so the register keeps the word before it
    function void lose_readback();
      readback = readback_kept;
      readback_valid = 1'b0;
    endfunction

    // expected byte read at an address
    function bit [7:0] read_byte(bit [7:0] address);
      bit [31:0] value;
      if (address == RegParamData) begin
        param_snapshot = readback;
        param_addr++;
        start_readback();
        return param_snapshot[7:0];
      end
      if (address == RegParamData + 1) return param_snapshot[15:8];
      if (hist_word_address(address) && address[1:0] != 2'd0)
        return read_snapshot[8*address[1:0]+:8];
      if (address[0] == 1'b1 && wide(address - 1)) return read_snapshot[15:8];
      value = register_value(address);
      if (wide(address) || hist_word_address(address)) read_snapshot = value;
      return value[7:0];
    endfunction

    // two-byte registers, at their low byte
    function bit wide(bit [7:0] address);
      if (counter_index(address) >= 0) return address[0] == 1'b0;
      return address inside {RegPrbsLen, RegPeriodLen, RegParamAddr, RegBadAddr,
                             RegSnapCrossing, RegSnapPeriod, RegDecBadAddr, RegShape,
                             RegHistLastCrossing, RegHistLastPeriod};
    endfunction

    // Whole register value. STATUS bits that depend on timing (locked, pending, throttle,
    // training, busy) are left to the bench, and DEC_SWEPT is as last noted.
    function bit [31:0] register_value(bit [7:0] address);
      bit [NumSticky-1:0] flags;
      bz_hist_period frozen;
      if (counter_index(address) >= 0) return 32'(counter_value(counter_index(address)));
      frozen = hist.frozen();
      if (hist_word_address(address)) return frozen.word_value(int'(address - RegHistBin) / 4);
      flags = flag_value();
      case (address)
        RegId: return IdValue;
        RegVersion: return ModelVersion;
        RegCtrl: return {15'd0, run_request};
        RegStatus: return {8'd0, dec_swept, decoder_enabled(cfg), 4'd0, cfg.run, 1'b0};
        RegSticky0: return 16'(flags[7:0]);
        RegSticky1: return 16'(flags[15:8]);
        RegSticky2: return 16'(flags[23:16]);
        RegSticky3: return 16'(flags[NumSticky-1:24]);
        RegWatchdog: return {25'd0, |restoring, watchdog_unsync(), cfg.watchdog};
        RegAnomalyMode: return 16'(cfg.anomaly_mode);
        RegLatency: return cfg.latency;
        RegActShift: return cfg.act_shift;
        RegConvShift: return cfg.conv_shift;
        RegDenseShift: return cfg.dense_shift;
        RegEsumShift: return cfg.esum_shift;
        RegAlignLen: return cfg.align_len;
        RegPrbsLen: return cfg.prbs_len;
        RegPeriodLen: return cfg.period_len;
        RegDecDenseShift: return cfg.dec_dense_shift;
        RegDecConvShift: return cfg.dec_conv_shift;
        RegParamAddr: return param_addr;
        RegParamStatus: return {14'd0, readback_valid, 1'b0};
        RegBadAddr: return bad_addr;
        RegSnapCrossing: return (chain != null) ? chain.snap_crossing : snap_crossing;
        RegSnapPeriod: return (chain != null) ? chain.snap_period : snap_period;
        RegDecBadAddr: return dec_bad_addr;
        RegShape: return 16'(cfg.shape);
        RegHistSetup: return 16'(cfg.hist_setup);
        RegHistLastSetup: return 16'(frozen.last_setup);
        RegHistLastCrossing: return 16'(frozen.last_crossing);
        RegHistLastPeriod: return 16'(frozen.last_period);
        RegHistSeq: return 16'(hist.seq());
        RegTrigPayload: return 16'(cfg.trig_payload);
        default: begin
          if (address >= RegDeadMask && address <= RegDeadMaskLast)
            return 16'(cfg.dead_mask[GridSize*(address-RegDeadMask)+:GridSize]);
          return 16'd0;
        end
      endcase
    endfunction

    function bit watchdog_unsync();
      return (chain != null) ? chain.tag_unsync : tag_unsync;
    endfunction

    // a recovery counted in its first reset cycle, with the flag of the monitor that tripped
    function void recovery(scope_e scope, monitor_e monitor);
      if (scope == ScopeI2c) begin
        count(CntI2cTimeouts);
        return;
      end
      count(CntSefiRecoveries);
      case (monitor)
        MonFrame: sticky[StickyWdFrame] = 1'b1;
        MonLock: sticky[StickyWdLock] = 1'b1;
        MonScrub: sticky[StickyWdScrub] = 1'b1;
        default: sticky[StickyWdReadout] = 1'b1;
      endcase
      if (scope == ScopeStore) restoring[0] = 1'b1;
      if (scope == ScopeDecStore) restoring[1] = 1'b1;
      if (scope == ScopeGrid) tag_unsync = 1'b1;
    endfunction

    // the run state once both stores are idle, and the decoder swept while it is enabled
    function void enter_run();
      if (run_request) begin
        cfg.run = 1'b1;
        if (decoder_enabled(cfg)) dec_swept = 1'b1;
      end
    endfunction

    // the bench saw DEC_SWEPT rise
    function void note_dec_swept();
      if (decoder_enabled(cfg)) dec_swept = 1'b1;
    endfunction

    // a golden read with a single-bit or uncorrectable error, by software address; the
    // decoder's store reads nothing while the decoder is disabled
    function void golden_error(int unsigned address, bit uncorrectable);
      if (decoder_address(address)) begin
        if (!decoder_enabled(cfg)) return;
        count(uncorrectable ? CntDecGoldenUncorrectable : CntDecGoldenCorrected);
        if (uncorrectable) dec_bad_addr = {1'b1, 2'b00, 13'(address)};
      end else begin
        count(uncorrectable ? CntGoldenUncorrectable : CntGoldenCorrected);
        if (uncorrectable) bad_addr = {1'b1, 3'b000, 12'(address)};
      end
    endfunction

    // a parity hit in a working word, datapath register or select copy of either part
    function void parity_hit(bit decoder);
      if (!decoder) count(CntParityHits);
      else if (decoder_enabled(cfg)) count(CntDecParityHits);
    endfunction

    // a working word read by the shape, store 0 the encoder's and 1 the decoder's, the
    // address inside the store (decoder words by index or software address)
    function bit word_read(int store, int address);
      return shape_word_read(cfg.shape, decoder_enabled(cfg), store, address);
    endfunction

    // a use of a working word that fails parity; it counts, flags the slot and is scrubbed
    // first only when the shape reads the word, which the result tells
    function bit word_parity_hit(int store, int address);
      if (!word_read(store, address)) return 1'b0;
      parity_hit(store != 0);
      return 1'b1;
    endfunction
  endclass

endpackage
