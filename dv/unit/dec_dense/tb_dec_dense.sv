`timescale 1ns / 1ps

module tb_dec_dense;
  import bz_pkg::*;

  localparam int unsigned RowLatency = 5;
  localparam int unsigned SlotCycles = 4;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned DrainCycles = RowLatency + SlotCycles + 4;
  localparam int unsigned GroupWeights = 256;
  localparam int unsigned GroupBiases = 16;
  localparam int unsigned Outputs = ConvOutSize;
  localparam int unsigned WeightProbes = 8;
  localparam int unsigned WeightProbe[WeightProbes] = '{0, 21, 63, 101, 144, 218, 239, 255};

  typedef int latents_t[NumLatents];

  typedef struct {
    int unsigned id;
    int row;
    int unsigned due;
    bit check_values;
    bit suspect;
    int values[DecRowOutputs];
  } row_expect_t;

  typedef struct {
    int unsigned cycle;
    int unsigned addr;
  } hit_t;

  typedef enum {
    FlipNone,
    FlipWeightWord,
    FlipBiasWord,
    FlipSelect,
    FlipLatent,
    FlipProduct,
    FlipPartial,
    FlipSum,
    FlipHidden
  } flip_e;

  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned slots_sent = 0;
  int unsigned rows_checked = 0;
  int unsigned rows_seen = 0;
  int unsigned values_zero = 0;
  int unsigned values_full = 0;
  int unsigned values_inside = 0;
  int unsigned suspect_rows = 0;
  int unsigned last_slot_cycle = 0;

  always #1 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: test hung at cycle %0d", cycle);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // stimulus
  bz_dec_latents_t latents = '0;
  logic [ShiftWidth-1:0] shift = DecDenseShiftReset;
  bz_shape_t shape = ShapeReset;
  bz_param_wr_t param_wr = '0;

  // dut
  bz_param_hit_t param_hit;
  bz_dec_hidden_t hidden;
  logic hidden_suspect;
  bz_events_t events;

  bz_dec_dense u_dense (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .latents_i       (latents),
      .shift_i         (shift),
      .shape_i         (shape),
      .param_wr_i      (param_wr),
      .param_hit_o     (param_hit),
      .hidden_o        (hidden),
      .hidden_suspect_o(hidden_suspect),
      .events_o        (events)
  );

  // reference parameters, EW[n][k] and EB[n]
  int weight[DenseInputs][NumLatents];
  int bias[DenseInputs];
  bit bad_word[DecParamWords];

  row_expect_t row_queue[$];
  hit_t hits_seen[$];

  // reference arithmetic
  function automatic longint round_shift(input longint value, input int shift_by);
    if (shift_by == 0) return value;
    return (value + (64'sd1 <<< (shift_by - 1))) >>> shift_by;
  endfunction

  // filters D and latents K of the shape in use
  function automatic int filters_in_use();
    return int'(shape.dec_filters) + 1;
  endfunction

  function automatic int latents_in_use();
    return int'(shape.latents) + 1;
  endfunction

  // h'[n] is 0 for n div 16 >= D, and the latents from K on are 0
  function automatic int hidden_model(input int n, input latents_t z, input int shift_by);
    longint sum;
    longint rounded;
    if (n / 16 >= filters_in_use()) return 0;
    sum = bias[n];
    for (int k = 0; k < latents_in_use(); k++) sum += longint'(weight[n][k]) * longint'(z[k]);
    if (sum >= (64'sd1 <<< (DecDenseAccWidth - 1)) || sum < -(64'sd1 <<< (DecDenseAccWidth - 1)))
    begin
      $fatal(1, "model: sum %0d of output %0d does not fit %0d bits", sum, n, DecDenseAccWidth);
    end
    if (sum < 0) sum = 0;
    rounded = round_shift(sum, shift_by);
    return (rounded > 255) ? 255 : int'(rounded);
  endfunction

  function automatic int weight_addr(input int n, input int k);
    return DecWeightBase + NumLatents * n + k;
  endfunction

  function automatic int bias_addr(input int n);
    return DecBiasBase + n;
  endfunction

  // a word that the shape reads in row i of a group is bad
  function automatic bit row_words_bad(input int row);
    for (int f = 0; f < filters_in_use(); f++) begin
      for (int j = 0; j < Outputs; j++) begin
        int n;
        n = 16 * f + 4 * row + j;
        if (bad_word[bias_addr(n)]) return 1'b1;
        for (int k = 0; k < latents_in_use(); k++) if (bad_word[weight_addr(n, k)]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // parameter writes, one word every other cycle
  task automatic write_word(input int unsigned addr, input logic [ParamDataWidth-1:0] data,
                            input bit bad = 1'b0);
    @(negedge clk);
    param_wr.valid  = 1'b1;
    param_wr.addr   = ParamAddrWidth'(addr);
    param_wr.data   = data;
    param_wr.parity = map_parity(DecoderMap, ParamAddrWidth'(addr), data) ^ bad;
    bad_word[addr]  = bad;
    @(negedge clk);
    param_wr = '0;
  endtask

  // upper bits beyond a word's width are stored but never used, so fill them randomly
  function automatic logic [ParamDataWidth-1:0] pad(input int value, input int unsigned width);
    logic [ParamDataWidth-1:0] data;
    data = ParamDataWidth'($urandom);
    for (int b = 0; b < width; b++) data[b] = value[b];
    return data;
  endfunction

  task automatic set_weight(input int n, input int k, input int value, input bit bad = 1'b0);
    weight[n][k] = value;
    write_word(weight_addr(n, k), pad(value, WeightWidth), bad);
  endtask

  task automatic set_bias(input int n, input int value, input bit bad = 1'b0);
    bias[n] = value;
    write_word(bias_addr(n), pad(value, BiasWidth), bad);
  endtask

  typedef enum {
    FillRandom,
    FillSmallBias,
    FillMax,
    FillMin,
    FillSplit
  } fill_e;

  task automatic load(input fill_e fill);
    for (int n = 0; n < DenseInputs; n++) begin
      for (int k = 0; k < NumLatents; k++) begin
        case (fill)
          FillMax:   set_weight(n, k, 127);
          FillMin:   set_weight(n, k, -128);
          FillSplit: set_weight(n, k, (n % 2 == 0) ? 127 : -128);
          default:   set_weight(n, k, $urandom_range(255) - 128);
        endcase
      end
      case (fill)
        FillMax:       set_bias(n, 32767);
        FillMin:       set_bias(n, -32768);
        FillSplit:     set_bias(n, (n % 2 == 0) ? 32767 : -32768);
        FillSmallBias: set_bias(n, $urandom_range(8191) - 4096);
        default:       set_bias(n, $urandom_range(65535) - 32768);
      endcase
    end
  endtask

  // upsets by deposit, at a quarter period after the edge that starts the target cycle
  event flip_now;
  flip_e flip_kind = FlipNone;
  int flip_group = 0;
  int flip_index = 0;
  int flip_bit = 0;

  task automatic flip_at(input int unsigned target, input flip_e kind, input int group,
                         input int index, input int bit_index);
    fork
      begin
        while (cycle + 1 < target) @(negedge clk);
        @(posedge clk);
        #0.5;
        flip_kind  = kind;
        flip_group = group;
        flip_index = index;
        flip_bit   = bit_index;
        ->flip_now;
      end
    join_none
  endtask

  `define DEC_GROUP(f) u_dense.g_group[f].u_group
  `define DEC_FLIP(f, register) \
    `DEC_GROUP(f).register.data_q[flip_bit % $bits(`DEC_GROUP(f).register.data_q)] ^= 1'b1

  for (genvar f = 0; f < NumFilters; f++) begin : g_probe
    for (genvar p = 0; p < WeightProbes; p++) begin : g_weight
      always @(flip_now) begin
        if (flip_kind == FlipWeightWord && flip_group == f && flip_index == p) begin
          `DEC_GROUP(f).u_weight_bank.g_word[WeightProbe[p]].word_q[flip_bit] ^= 1'b1;
        end
      end
    end

    for (genvar b = 0; b < GroupBiases; b++) begin : g_bias
      always @(flip_now) begin
        if (flip_kind == FlipBiasWord && flip_group == f && flip_index == b) begin
          `DEC_GROUP(f).u_bias_bank.g_word[b].word_q[flip_bit] ^= 1'b1;
        end
      end
    end

    for (genvar j = 0; j < Outputs; j++) begin : g_select
      always @(flip_now) begin
        if (flip_kind == FlipSelect && flip_group == f && flip_index == j) begin
          `DEC_GROUP(f).g_output[j].select_q[flip_bit] ^= 1'b1;
        end
      end
    end

    always @(flip_now) begin
      if (flip_group == f) begin
        case (flip_kind)
          FlipLatent:  `DEC_FLIP(f, u_latent_reg);
          FlipProduct: `DEC_FLIP(f, u_product_reg);
          FlipPartial: `DEC_FLIP(f, u_partial_reg);
          FlipSum:     `DEC_FLIP(f, u_sum_reg);
          FlipHidden:  `DEC_FLIP(f, u_hidden_reg);
          default:     ;
        endcase
      end
    end
  end

  // upsets of one copy of a triplicated register of a group
  typedef enum {
    CopyShape,
    CopyInCtl,
    CopyProductCtl,
    CopyPartialCtl,
    CopySumCtl,
    CopyShift,
    CopyOutCtl,
    CopyHit,
    CopyParityEvent,
    CopyWeightSelect,
    CopyBiasSelect
  } copy_e;
  localparam int unsigned CopyTargets = 11;

  event copy_flip_now;
  copy_e copy_target = CopyShape;
  int copy_group = 0;
  int copy_index = 0;
  int copy_bit = 0;
  bit copy_upset = 1'b0;
  int unsigned tmr_events = 0;

  `define DEC_COPY_FLIP(f, c, register) \
    `DEC_GROUP(f).register.g_copy[c].value_q[ \
        copy_bit % $bits(`DEC_GROUP(f).register.g_copy[c].value_q)] ^= 1'b1

  for (genvar f = 0; f < NumFilters; f++) begin : g_copy_probe
    for (genvar c = 0; c < 3; c++) begin : g_copy
      always @(copy_flip_now) begin
        if (copy_group == f && copy_index == c) begin
          case (copy_target)
            CopyShape:        `DEC_COPY_FLIP(f, c, u_shape);
            CopyInCtl:        `DEC_COPY_FLIP(f, c, u_in_ctl);
            CopyProductCtl:   `DEC_COPY_FLIP(f, c, u_product_ctl);
            CopyPartialCtl:   `DEC_COPY_FLIP(f, c, u_partial_ctl);
            CopySumCtl:       `DEC_COPY_FLIP(f, c, u_sum_ctl);
            CopyShift:        `DEC_COPY_FLIP(f, c, u_shift);
            CopyOutCtl:       `DEC_COPY_FLIP(f, c, u_out_ctl);
            CopyHit:          `DEC_COPY_FLIP(f, c, u_hit);
            CopyParityEvent:  `DEC_COPY_FLIP(f, c, u_parity_event);
            CopyWeightSelect: `DEC_COPY_FLIP(f, c, u_weight_bank.u_select);
            CopyBiasSelect:   `DEC_COPY_FLIP(f, c, u_bias_bank.u_select);
            default:          ;
          endcase
        end
      end
    end
  end

  // one slot: latents for one cycle, then three cycles without, and an optional upset
  // of one register while the slot passes through it
  task automatic send_slot(input latents_t z, input flip_e flip = FlipNone, input int row = 0,
                           input int group = 0, input int index = 0, input int bit_index = 0);
    int unsigned start;
    int first_marked;
    int last_marked;
    @(negedge clk);
    start = cycle;
    last_slot_cycle = start;
    latents.valid = 1'b1;
    for (int k = 0; k < NumLatents; k++) latents.latents[k] = LatentWidth'(z[k]);

    for (int i = 0; i < ConvOutSize; i++) begin
      row_expect_t item;
      item.id = slots_sent;
      item.row = i;
      item.due = start + RowLatency + i;
      item.check_values = 1'b1;
      item.suspect = row_words_bad(i);
      for (int f = 0; f < NumFilters; f++) begin
        for (int j = 0; j < Outputs; j++) begin
          item.values[4*f+j] = hidden_model(16 * f + 4 * i + j, z, int'(shift));
        end
      end
      row_queue.push_back(item);
    end
    slots_sent++;

    // the cycle in which the register holds the row, and the rows it touches
    first_marked = row;
    last_marked  = row;
    case (flip)
      FlipSelect: flip_at(start + 1 + row, flip, group, index, bit_index);
      FlipLatent: begin
        flip_at(start + 1 + row, flip, group, index, bit_index);
        last_marked = ConvOutSize - 1;
      end
      FlipProduct: flip_at(start + 2 + row, flip, group, index, bit_index);
      FlipPartial: flip_at(start + 3 + row, flip, group, index, bit_index);
      FlipSum: flip_at(start + 4 + row, flip, group, index, bit_index);
      FlipHidden: flip_at(start + 5 + row, flip, group, index, bit_index);
      default: last_marked = -1;
    endcase
    // an upset in a group past the shape changes nothing
    if (group >= filters_in_use()) last_marked = -1;
    for (int i = first_marked; i <= last_marked; i++) begin
      row_queue[row_queue.size()-ConvOutSize+i].suspect = 1'b1;
      row_queue[row_queue.size()-ConvOutSize+i].check_values = 1'b0;
    end

    for (int c = 1; c < SlotCycles; c++) begin
      @(negedge clk);
      latents.valid   = 1'b0;
      latents.latents = {$urandom, $urandom, $urandom};
    end
  endtask

  task automatic idle(input int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      latents.valid   = 1'b0;
      latents.latents = {$urandom, $urandom, $urandom};
    end
  endtask

  task automatic drain();
    idle(DrainCycles);
    check(row_queue.size() == 0, $sformatf("%0d rows missing after drain", row_queue.size()));
    row_queue.delete();
  endtask

  // the encoder sends 0 for the latents past the shape
  function automatic latents_t random_latents();
    latents_t z;
    for (int k = 0; k < NumLatents; k++)
    z[k] = (k < latents_in_use()) ? $urandom_range(63) - 32 : 0;
    return z;
  endfunction

  function automatic latents_t constant_latents(input int value);
    latents_t z;
    for (int k = 0; k < NumLatents; k++) z[k] = (k < latents_in_use()) ? value : 0;
    return z;
  endfunction

  // row monitor
  always @(negedge clk) begin
    if (rst_n == '1 && hidden.valid) begin
      rows_seen++;
      if (row_queue.size() == 0) begin
        check(1'b0, $sformatf("unexpected row %0d", hidden.row));
      end else begin
        row_expect_t item;
        item = row_queue.pop_front();
        check(cycle == item.due, $sformatf(
              "slot %0d row %0d at cycle %0d, expected %0d", item.id, item.row, cycle, item.due));
        check(int'(hidden.row) == item.row, $sformatf(
              "slot %0d row %0d, expected %0d", item.id, hidden.row, item.row));
        check(hidden_suspect == item.suspect, $sformatf(
              "slot %0d row %0d suspect %0b, expected %0b",
              item.id,
              item.row,
              hidden_suspect,
              item.suspect
              ));
        if (item.suspect) suspect_rows++;
        if (item.check_values) begin
          rows_checked++;
          for (int v = 0; v < DecRowOutputs; v++) begin
            if (item.values[v] == 0) values_zero++;
            else if (item.values[v] == 255) values_full++;
            else values_inside++;
            check(int'(hidden.values[v]) == item.values[v], $sformatf(
                  "slot %0d row %0d h'[%0d] is %0d, expected %0d",
                  item.id,
                  item.row,
                  16 * (v / 4) + 4 * item.row + v % 4,
                  hidden.values[v],
                  item.values[v]
                  ));
          end
        end
      end
    end
  end

  // parity reports and events
  int unsigned parity_events = 0;
  bz_events_t  others;

  always @(negedge clk) begin
    if (rst_n == '1) begin
      if (param_hit.valid) hits_seen.push_back('{cycle: cycle, addr: int'(param_hit.addr)});
      if (events.parity_hit) parity_events++;
      check(copy_upset || !events.tmr_mismatch,
            "tmr mismatch without an upset of a triplicated register");
      if (events.tmr_mismatch) tmr_events++;
      others = events;
      others.parity_hit = 1'b0;
      others.tmr_mismatch = 1'b0;
      check(others == '0, "event outside parity_hit and tmr_mismatch");
    end
  end

  task automatic expect_hits(input int unsigned addr, input string what);
    bit found;
    bit other;
    found = 1'b0;
    other = 1'b0;
    foreach (hits_seen[i]) begin
      if (hits_seen[i].addr == addr) found = 1'b1;
      else other = 1'b1;
    end
    check(found, $sformatf("%s: no parity report of word %0d", what, addr));
    check(!other, $sformatf("%s: parity report of another word", what));
  endtask

  function automatic bit hit_at(input int unsigned at, input int unsigned addr);
    foreach (hits_seen[i]) if (hits_seen[i].cycle == at && hits_seen[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  task automatic expect_no_hits(input string what);
    check(hits_seen.size() == 0, $sformatf(
          "%s: %0d unexpected parity reports", what, hits_seen.size()));
    hits_seen.delete();
  endtask

  // the word flips by deposit, so the reference takes the flipped value
  function automatic int flipped(input int value, input int bit_index, input int width);
    int result;
    result = value ^ (1 << bit_index);
    result = result & ((1 << width) - 1);
    if (result >= (1 << (width - 1))) result -= (1 << width);
    return result;
  endfunction

  initial begin
    int f;
    int n;
    int k;
    int row;
    int word;
    int addr;
    int other;
    int unsigned events_before;
    int unsigned seed;

    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(32'hdec0_de25 ^ seed));

    // reset with random parameter flops and no latents
    repeat (4) @(negedge clk);
    rst_n = '1;
    idle(4);
    check(!hidden.valid && !param_hit.valid, "output valid out of reset");

    // full load
    load(FillRandom);
    idle(4);
    expect_no_hits("idle after load");

    // random slots back to back and with gaps, at the reset shift
    for (int s = 0; s < 60; s++) begin
      send_slot(random_latents());
      if (s % 3 == 0) idle($urandom_range(3));
    end
    drain();
    expect_no_hits("random slots");

    // every shift with random data
    for (int shift_value = 0; shift_value < 32; shift_value++) begin
      shift = ShiftWidth'(shift_value);
      for (int s = 0; s < 4; s++) send_slot(random_latents());
      drain();
    end

    // biases of the size of the products, where most values fall inside the range
    load(FillSmallBias);
    for (int shift_value = 4; shift_value <= 12; shift_value++) begin
      shift = ShiftWidth'(shift_value);
      for (int s = 0; s < 12; s++) send_slot(random_latents());
      drain();
    end
    expect_no_hits("small biases");

    // bias only, for the rounding of exact halves and for ReLU at small values
    for (n = 0; n < DenseInputs; n++) set_bias(n, n - 64);
    for (int shift_value = 0; shift_value < 8; shift_value++) begin
      shift = ShiftWidth'(shift_value);
      send_slot(constant_latents(0));
      drain();
    end
    for (n = 0; n < DenseInputs; n++) set_bias(n, (n % 2 == 0) ? 32767 : -32768);
    for (int shift_value = 0; shift_value < 20; shift_value++) begin
      shift = ShiftWidth'(shift_value);
      send_slot(constant_latents(0));
      drain();
    end

    // sums at the ends of the 18-bit range
    begin
      fill_e fills[3];
      fills = '{FillMax, FillMin, FillSplit};
      foreach (fills[i]) begin
        load(fills[i]);
        for (int shift_value = 0; shift_value < 32; shift_value++) begin
          shift = ShiftWidth'(shift_value);
          send_slot(constant_latents(-32));
          send_slot(constant_latents(31));
          send_slot(random_latents());
          drain();
        end
      end
    end
    load(FillRandom);
    shift = ShiftWidth'(14);
    send_slot(random_latents());
    drain();
    expect_no_hits("extremes");

    // a weight word flipped in its bank flags the row that uses it and is reported
    for (int trial = 0; trial < 16; trial++) begin
      int probe;
      int bit_index;
      f = $urandom_range(NumFilters - 1);
      probe = (trial < WeightProbes) ? trial : $urandom_range(WeightProbes - 1);
      word = WeightProbe[probe];
      bit_index = $urandom_range(WeightWidth - 1);
      n = 16 * f + word / 16;
      k = word % 16;
      row = (word / 16) / 4;
      addr = weight_addr(n, k);
      flip_at(cycle + 1, FlipWeightWord, f, probe, bit_index);
      idle(2);
      weight[n][k]   = flipped(weight[n][k], bit_index, WeightWidth);
      bad_word[addr] = 1'b1;
      events_before  = parity_events;
      send_slot(random_latents());
      send_slot(random_latents());
      idle(2);
      send_slot(random_latents());
      drain();
      expect_hits(addr, "weight word flip");
      check(hit_at(last_slot_cycle + 2 + row, addr), $sformatf(
            "weight word %0d: no report in cycle %0d", addr, last_slot_cycle + 2 + row));
      check(parity_events >= events_before + 3, "parity events for a flipped weight word");
      hits_seen.delete();
      set_weight(n, k, $urandom_range(255) - 128);
      send_slot(random_latents());
      drain();
      expect_no_hits("weight word rewritten");
    end

    // the same for a bias word
    for (int trial = 0; trial < 12; trial++) begin
      int bit_index;
      int b;
      f = $urandom_range(NumFilters - 1);
      b = $urandom_range(GroupBiases - 1);
      bit_index = $urandom_range(BiasWidth - 1);
      n = 16 * f + b;
      row = b / 4;
      addr = bias_addr(n);
      flip_at(cycle + 1, FlipBiasWord, f, b, bit_index);
      idle(2);
      bias[n] = flipped(bias[n], bit_index, BiasWidth);
      bad_word[addr] = 1'b1;
      events_before = parity_events;
      send_slot(random_latents());
      idle(1);
      send_slot(random_latents());
      drain();
      expect_hits(addr, "bias word flip");
      check(hit_at(last_slot_cycle + 4 + row, addr), $sformatf(
            "bias word %0d: no report in cycle %0d", addr, last_slot_cycle + 4 + row));
      check(parity_events >= events_before + 2, "parity events for a flipped bias word");
      hits_seen.delete();
      set_bias(n, $urandom_range(65535) - 32768);
      send_slot(random_latents());
      drain();
      expect_no_hits("bias word rewritten");
    end

    // words written with bad parity, anywhere in the layer
    for (int trial = 0; trial < 12; trial++) begin
      n = $urandom_range(DenseInputs - 1);
      k = $urandom_range(NumLatents - 1);
      set_weight(n, k, $urandom_range(255) - 128, 1'b1);
      send_slot(random_latents());
      send_slot(random_latents());
      drain();
      expect_hits(weight_addr(n, k), "weight written with bad parity");
      hits_seen.delete();
      set_weight(n, k, $urandom_range(255) - 128);
      n = $urandom_range(DenseInputs - 1);
      set_bias(n, $urandom_range(65535) - 32768, 1'b1);
      send_slot(random_latents());
      drain();
      expect_hits(bias_addr(n), "bias written with bad parity");
      hits_seen.delete();
      set_bias(n, $urandom_range(65535) - 32768);
      send_slot(random_latents());
      drain();
      expect_no_hits("words rewritten");
    end

    // two bad words used in the same cycle are reported lowest group first
    for (int trial = 0; trial < 4; trial++) begin
      f = $urandom_range(NumFilters - 2);
      other = f + 1 + $urandom_range(NumFilters - 2 - f);
      word = $urandom_range(GroupWeights - 1);
      n = 16 * f + word / 16;
      k = word % 16;
      set_weight(n, k, $urandom_range(255) - 128, 1'b1);
      set_weight(16 * other + word / 16, k, $urandom_range(255) - 128, 1'b1);
      send_slot(random_latents());
      send_slot(random_latents());
      drain();
      expect_hits(weight_addr(n, k), "lower group first");
      hits_seen.delete();
      set_weight(n, k, $urandom_range(255) - 128);
      send_slot(random_latents());
      drain();
      expect_hits(weight_addr(16 * other + word / 16, k), "higher group after repair");
      hits_seen.delete();
      set_weight(16 * other + word / 16, k, $urandom_range(255) - 128);
      send_slot(random_latents());
      drain();
      expect_no_hits("both repaired");
    end

    // a flipped select copy flags the one row that uses it
    for (int trial = 0; trial < 24; trial++) begin
      events_before = parity_events;
      send_slot(random_latents(), FlipSelect, trial % ConvOutSize, $urandom_range(NumFilters - 1),
                $urandom_range(Outputs - 1), $urandom_range(ConvOutSize - 1));
      send_slot(random_latents());
      drain();
      check(parity_events == events_before + 1, "parity event for a wrong select copy");
    end
    expect_no_hits("select copies");

    // a select copy flipped between slots is reloaded before any use
    for (int trial = 0; trial < 4; trial++) begin
      flip_at(cycle + 1, FlipSelect, $urandom_range(NumFilters - 1), $urandom_range(Outputs - 1),
              $urandom_range(ConvOutSize - 1));
      idle(2);
      send_slot(random_latents());
      drain();
    end

    // flipped datapath register bits flag the rows they hold
    for (int trial = 0; trial < 40; trial++) begin
      flip_e kinds[5];
      kinds = '{FlipLatent, FlipProduct, FlipPartial, FlipSum, FlipHidden};
      events_before = parity_events;
      row = $urandom_range(ConvOutSize - 1);
      f = $urandom_range(NumFilters - 1);
      send_slot(random_latents(), kinds[trial%5], row, f, 0, $urandom_range(4095));
      send_slot(random_latents());
      drain();
      check(parity_events > events_before, "parity event for a datapath upset");
    end
    expect_no_hits("datapath upsets");

    // reset in mid-traffic drops the rows in flight
    send_slot(random_latents());
    rst_n = '0;
    row_queue.delete();
    idle(3);
    rst_n = '1;
    idle(DrainCycles);
    check(row_queue.size() == 0, "rows after reset");
    shift = ShiftWidth'(9);
    for (int s = 0; s < 8; s++) send_slot(random_latents());
    drain();
    expect_no_hits("after reset");

    // Shapes: words that the shape does not read hold random values, half of them with bad
    // parity, and change nothing. Upsets in the registers of unused groups change nothing.
    // One read weight and one read bias with bad parity are reported and flag their rows.
    begin
      int shape_filters[3] = '{1, 4, 8};
      int shape_latents[3] = '{1, 8, 16};
      int unsigned shape_slots = 0;
      int unsigned unused_flips = 0;
      shift = ShiftWidth'(7);
      foreach (shape_filters[a]) begin
        foreach (shape_latents[b]) begin
          int filters;
          int latents_count;
          filters = shape_filters[a];
          latents_count = shape_latents[b];
          drain();
          shape.dec_filters = FilterCountWidth'(filters - 1);
          shape.latents = LatentCountWidth'(latents_count - 1);
          shape.conv_stride = 1'($urandom);
          shape.conv_filters = FilterCountWidth'($urandom);
          idle(2);
          for (n = 0; n < DenseInputs; n++) begin
            bit group_used;
            group_used = n / 16 < filters;
            for (k = 0; k < NumLatents; k++) begin
              if (group_used && k < latents_count) set_weight(n, k, $urandom_range(255) - 128);
              else set_weight(n, k, $urandom_range(255) - 128, 1'($urandom));
            end
            if (group_used) set_bias(n, $urandom_range(8191) - 4096);
            else set_bias(n, $urandom_range(65535) - 32768, 1'($urandom));
          end
          events_before = parity_events;
          for (int s = 0; s < 24; s++) begin
            send_slot(random_latents());
            if (s % 5 == 0) idle($urandom_range(2));
          end
          shape_slots += 24;
          drain();
          check(parity_events == events_before, $sformatf(
                "D %0d K %0d: %0d parity events from unread words",
                filters,
                latents_count,
                parity_events - events_before
                ));
          expect_no_hits($sformatf("D %0d K %0d, unread words", filters, latents_count));

          // registers of groups past the shape
          if (filters < NumFilters) begin
            for (int trial = 0; trial < 10; trial++) begin
              flip_e kinds[5];
              kinds = '{FlipLatent, FlipProduct, FlipPartial, FlipSum, FlipHidden};
              send_slot(random_latents(), kinds[trial%5], $urandom_range(ConvOutSize - 1),
                        filters + $urandom_range(NumFilters - 1 - filters), 0, $urandom_range(4095
                        ));
              send_slot(random_latents());
              unused_flips++;
            end
            drain();
            check(parity_events == events_before, $sformatf(
                  "D %0d: parity events from upsets of unused groups", filters));
            expect_no_hits("upsets of unused groups");
          end

          // a weight and a bias that the shape reads
          f = $urandom_range(filters - 1);
          k = $urandom_range(latents_count - 1);
          n = 16 * f + $urandom_range(15);
          set_weight(n, k, $urandom_range(255) - 128, 1'b1);
          send_slot(random_latents());
          send_slot(random_latents());
          drain();
          check(parity_events > events_before, "no parity event for a read weight");
          expect_hits(weight_addr(n, k), $sformatf(
                      "D %0d K %0d, read weight", filters, latents_count));
          hits_seen.delete();
          set_weight(n, k, $urandom_range(255) - 128);
          n = 16 * $urandom_range(filters - 1) + $urandom_range(15);
          events_before = parity_events;
          set_bias(n, $urandom_range(8191) - 4096, 1'b1);
          send_slot(random_latents());
          drain();
          check(parity_events > events_before, "no parity event for a read bias");
          expect_hits(bias_addr(n), $sformatf("D %0d K %0d, read bias", filters, latents_count));
          hits_seen.delete();
          set_bias(n, $urandom_range(8191) - 4096);
        end
      end
      $display("shapes: %0d slots, %0d upsets of unused groups", shape_slots, unused_flips);
      check(shape_slots == 216 && unused_flips == 60, "shape cases not all run");
    end

    // One copy of a triplicated register is upset while two slots pass. The vote keeps the
    // value, so rows, suspect bits and reports are unchanged, and the copy is reloaded at
    // the next edge, so exactly one cycle shows the mismatch.
    begin
      for (int trial = 0; trial < 3 * CopyTargets; trial++) begin
        int unsigned target;
        copy_target = copy_e'(trial % CopyTargets);
        copy_group = $urandom_range(NumFilters - 1);
        copy_index = $urandom_range(2);
        copy_bit = $urandom_range(4095);
        events_before = tmr_events;
        copy_upset = 1'b1;
        target = cycle + 1 + $urandom_range(7);
        fork
          begin
            while (cycle + 1 < target) @(negedge clk);
            @(posedge clk);
            #0.5;
            ->copy_flip_now;
          end
        join_none
        send_slot(random_latents());
        send_slot(random_latents());
        drain();
        copy_upset = 1'b0;
        check(tmr_events == events_before + 1, $sformatf(
              "%s copy %0d of group %0d upset: %0d mismatch cycles",
              copy_target.name(),
              copy_index,
              copy_group,
              tmr_events - events_before
              ));
      end
      expect_no_hits("copy upsets");
    end

    // the cases the sections above aim at did occur
    $display("values at 0, at 255 and inside: %0d, %0d, %0d", values_zero, values_full,
             values_inside);
    check(values_zero > 5000 && values_full > 5000 && values_inside > 10000, $sformatf(
          "values at 0, at 255 and inside: %0d, %0d, %0d", values_zero, values_full, values_inside
          ));
    check(suspect_rows >= 100, $sformatf("only %0d suspect rows", suspect_rows));
    check(rows_seen == ConvOutSize * (slots_sent - 1), $sformatf(
          "%0d rows for %0d slots", rows_seen, slots_sent));
    $display("slots %0d, rows %0d, rows checked %0d, suspect rows %0d", slots_sent, rows_seen,
             rows_checked, suspect_rows);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
