module bz_super_cells
  import bz_pkg::*;
(
    input  logic                                                clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            [             2:0]                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            [LanesPerWord-1:0][EnergyWidth-1:0] energy_i,
    input  logic            [LanesPerWord-1:0]                  dead_i,
    input  logic            [  PhaseWidth-1:0]                  quarter_i,
    input  logic                                                valid_i,
    input  logic                                                link_half_i,
    input  logic                                                take_i,
    output bz_super_field_t                                     field_o,
    output logic                                                field_error_o,
    output logic                                                parity_hit_o,
    output logic                                                mismatch_o
);

  localparam int unsigned HalfCells = GridSize / SuperSize;
  localparam int unsigned HalfChannels = LanesPerWord / HalfCells;
  localparam int unsigned Pairs = HalfChannels / 2;
  localparam int unsigned Quads = Pairs / 2;
  localparam int unsigned PairSumWidth = EnergyWidth + 1;
  localparam int unsigned QuadSumWidth = EnergyWidth + 2;
  localparam int unsigned HalfSumWidth = SuperSumWidth - 1;
  localparam int unsigned HalfPeakWidth = SuperPeakWidth - 1;
  localparam int unsigned CellPairs = SuperCells / HalfCells;
  localparam int unsigned FieldWidth = $bits(bz_super_field_t);
  localparam int unsigned HoldEntries = 3;
  localparam int unsigned TakeEntry = HoldEntries - 1;
  localparam logic [PhaseWidth-1:0] LastQuarter = '1;

  typedef struct packed {
    logic [EnergyWidth-1:0]   energy;
    logic [HalfPeakWidth-1:0] position;
  } peak_t;

  typedef struct packed {
    logic [HalfSumWidth-1:0] sum;
    peak_t peak;
  } half_cell_t;

  // the parity of a word, cell pair or field covers its error flag, so a flip of the flag
  // is seen too
  typedef struct packed {
    logic error;
    half_cell_t [HalfCells-1:0] halves;
  } half_word_t;

  typedef struct packed {
    logic error;
    bz_super_cell_t [HalfCells-1:0] cells;
  } cell_pair_t;

  typedef struct packed {
    logic error;
    bz_super_field_t field;
  } hold_entry_t;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] quarter;
  } word_ctl_t;

  typedef struct packed {
    logic upper;
    logic complete;
    logic ready;
  } cells_ctl_t;

  // the second peak lies at the higher position and wins only with a higher energy
  function automatic peak_t higher_peak(input peak_t first, input peak_t second);
    return (second.energy > first.energy) ? second : first;
  endfunction

  // Energies of the word, masked lanes at 0. The dead bits arrive late from capture's
  // quarter select, so they are applied ahead of a register and not ahead of the trees.
  logic [LanesPerWord-1:0][EnergyWidth-1:0] energy_d;
  logic [LanesPerWord-1:0][EnergyWidth-1:0] energy_q;
  logic energy_error;
  word_ctl_t energy_ctl_q;
  logic energy_ctl_mismatch;

  always_comb begin
    for (int j = 0; j < LanesPerWord; j++) begin
      energy_d[j] = dead_i[j] ? '0 : energy_i[j];
    end
  end

  bz_par_reg #(
      .Width(LanesPerWord * EnergyWidth)
  ) u_energy_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (energy_d),
      .q_o    (energy_q),
      .error_o(energy_error)
  );

  bz_tmr_reg #(
      .T         (word_ctl_t),
      .ResetValue('0)
  ) u_energy_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ('{valid: valid_i, quarter: quarter_i}),
      .q_o       (energy_ctl_q),
      .mismatch_o(energy_ctl_mismatch)
  );

  // adder and compare trees of the word's two half cells
  half_word_t halves_d;
  half_word_t halves_q;
  logic halves_error;
  word_ctl_t word_ctl_q;
  logic word_ctl_mismatch;

  for (genvar h = 0; h < HalfCells; h++) begin : g_half
    peak_t [HalfChannels-1:0] peak;
    logic [Pairs-1:0][PairSumWidth-1:0] pair_sum;
    peak_t [Pairs-1:0] pair_peak;
    logic [Quads-1:0][QuadSumWidth-1:0] quad_sum;
    peak_t [Quads-1:0] quad_peak;

    // channel i of the half cell, row i / 4 and column i % 4 of it
    for (genvar i = 0; i < HalfChannels; i++) begin : g_channel
      localparam int unsigned Lane = GridSize * (i / SuperSize) + SuperSize * h + i % SuperSize;

      assign peak[i] = '{energy: energy_q[Lane], position: HalfPeakWidth'(i)};
    end

    for (genvar i = 0; i < Pairs; i++) begin : g_pair
      assign pair_sum[i]  = PairSumWidth'(peak[2*i].energy) + PairSumWidth'(peak[2*i+1].energy);
      assign pair_peak[i] = higher_peak(peak[2*i], peak[2*i+1]);
    end

    for (genvar i = 0; i < Quads; i++) begin : g_quad
      assign quad_sum[i]  = QuadSumWidth'(pair_sum[2*i]) + QuadSumWidth'(pair_sum[2*i+1]);
      assign quad_peak[i] = higher_peak(pair_peak[2*i], pair_peak[2*i+1]);
    end

    assign halves_d.halves[h] = '{
            sum: HalfSumWidth'(quad_sum[0]) + HalfSumWidth'(quad_sum[1]),
            peak: higher_peak(quad_peak[0], quad_peak[1])
        };
  end

  assign halves_d.error = energy_error;

  bz_par_reg #(
      .Width($bits(half_word_t))
  ) u_half_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (halves_d),
      .q_o    (halves_q),
      .error_o(halves_error)
  );

  bz_tmr_reg #(
      .T         (word_ctl_t),
      .ResetValue('0)
  ) u_word_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (energy_ctl_q),
      .q_o       (word_ctl_q),
      .mismatch_o(word_ctl_mismatch)
  );

  // upper rows of the cells, from words 0 and 2
  logic held_load;
  half_word_t held_d;
  half_word_t held_q;
  logic held_error;
  word_ctl_t held_ctl_q;
  logic held_ctl_mismatch;

  assign held_load = word_ctl_q.valid && !word_ctl_q.quarter[0];

  always_comb begin
    held_d = halves_q;
    held_d.error = halves_q.error || halves_error;
  end

  bz_par_reg #(
      .Width($bits(half_word_t))
  ) u_held_reg (
      .clk_i  (clk_i),
      .en_i   (held_load),
      .d_i    (held_d),
      .q_o    (held_q),
      .error_o(held_error)
  );

  bz_tmr_reg #(
      .T         (word_ctl_t),
      .ResetValue('0)
  ) u_held_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ('{valid: held_load, quarter: word_ctl_q.quarter}),
      .q_o       (held_ctl_q),
      .mismatch_o(held_ctl_mismatch)
  );

  // Whole cells with words 1 and 3. A channel of the lower rows lies at 8 plus its position
  // in the half cell, so it takes the peak only with a strictly higher energy.
  logic combine;
  cell_pair_t cells_d;
  cell_pair_t [CellPairs-1:0] cells_q;
  logic [CellPairs-1:0] cells_error;
  cells_ctl_t cells_ctl_d;
  cells_ctl_t cells_ctl_q;
  logic cells_ctl_mismatch;

  assign combine = word_ctl_q.valid && word_ctl_q.quarter[0] && held_ctl_q.valid &&
      held_ctl_q.quarter + 1'b1 == word_ctl_q.quarter;

  always_comb begin
    cells_d.error = halves_q.error || halves_error || held_q.error || held_error;
    for (int h = 0; h < HalfCells; h++) begin
      cells_d.cells[h].sum = SuperSumWidth'(held_q.halves[h].sum) +
          SuperSumWidth'(halves_q.halves[h].sum);
      cells_d.cells[h].peak =
          (halves_q.halves[h].peak.energy > held_q.halves[h].peak.energy) ?
          {1'b1, halves_q.halves[h].peak.position} : {1'b0, held_q.halves[h].peak.position};
    end
  end

  for (genvar p = 0; p < CellPairs; p++) begin : g_cells
    bz_par_reg #(
        .Width($bits(cell_pair_t))
    ) u_cells_reg (
        .clk_i  (clk_i),
        .en_i   (combine && word_ctl_q.quarter[1] == 1'(p)),
        .d_i    (cells_d),
        .q_o    (cells_q[p]),
        .error_o(cells_error[p])
    );
  end

  // Upper marks cells 0 and 1 of the running slot in g_cells[0], complete all four cells in
  // place. The field is formed one cycle later, when the next slot's word 1 is about to
  // replace cells 0 and 1, so the chain moves in the cycle of the take.
  always_comb begin
    cells_ctl_d.upper = cells_ctl_q.upper;
    if (combine) begin
      if (!word_ctl_q.quarter[1]) cells_ctl_d.upper = 1'b1;
    end else if (!held_load) begin
      cells_ctl_d.upper = 1'b0;
    end
    cells_ctl_d.complete = combine && word_ctl_q.quarter == LastQuarter && cells_ctl_q.upper;
    cells_ctl_d.ready = cells_ctl_q.complete;
  end

  bz_tmr_reg #(
      .T         (cells_ctl_t),
      .ResetValue('0)
  ) u_cells_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (cells_ctl_d),
      .q_o       (cells_ctl_q),
      .mismatch_o(cells_ctl_mismatch)
  );

  // own copy of LINK_HALF
  logic link_half_q;
  logic link_half_mismatch;

  bz_tmr_reg #(
      .T         (logic),
      .ResetValue(ShapeReset.link_half)
  ) u_link_half (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (link_half_i),
      .q_o       (link_half_q),
      .mismatch_o(link_half_mismatch)
  );

  // half-link codes
  bz_super_field_t cells;
  logic [FieldWidth-1:0] codes;

  assign cells = {cells_q[1].cells, cells_q[0].cells};

  always_comb begin
    codes = '0;
    for (int k = 0; k < SuperCells; k++) begin
      codes[SuperCodeWidth*k+:SuperCodeWidth] = super_code(cells[k].sum);
    end
  end

  // Hold chain. A field enters entry 0 in cycle 6 of its slot and moves one entry on with
  // every later field, one per slot, so it sits in the last entry at its take in cycle 18.
  logic shift;
  hold_entry_t [HoldEntries-1:0] hold_d;
  hold_entry_t [HoldEntries-1:0] hold_q;
  logic [HoldEntries-1:0] hold_error;
  logic [HoldEntries-1:0] hold_valid_d;
  logic [HoldEntries-1:0] hold_valid_q;
  logic hold_valid_mismatch;
  logic [HoldEntries-1:0] hold_read;

  assign shift = cells_ctl_q.ready;

  always_comb begin
    hold_d[0].error = cells_q[0].error || cells_q[1].error || (|cells_error);
    hold_d[0].field = link_half_q ? bz_super_field_t'(codes) : cells;
    for (int i = 1; i < HoldEntries; i++) begin
      hold_d[i] = hold_q[i-1];
      hold_d[i].error = hold_q[i-1].error || hold_error[i-1];
    end
  end

  for (genvar i = 0; i < HoldEntries; i++) begin : g_hold
    bz_par_reg #(
        .Width($bits(hold_entry_t))
    ) u_hold_reg (
        .clk_i  (clk_i),
        .en_i   (shift),
        .d_i    (hold_d[i]),
        .q_o    (hold_q[i]),
        .error_o(hold_error[i])
    );
  end

  // the taken entry is emptied unless a field moves in at the same edge
  always_comb begin
    hold_valid_d = hold_valid_q;
    if (shift) begin
      hold_valid_d = {hold_valid_q[HoldEntries-2:0], 1'b1};
    end else if (take_i) begin
      hold_valid_d[TakeEntry] = 1'b0;
    end
  end

  bz_tmr_reg #(
      .T         (logic [HoldEntries-1:0]),
      .ResetValue('0)
  ) u_hold_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (hold_valid_d),
      .q_o       (hold_valid_q),
      .mismatch_o(hold_valid_mismatch)
  );

  // Each register is checked in the cycle that reads it, the hold entries as the chain
  // moves and the last one as it leaves at its take. Reading the last one at the move
  // rather than at take_i keeps take_i off the hit output.
  assign hold_read = shift ? hold_valid_q : '0;

  assign field_o = hold_q[TakeEntry].field;
  assign field_error_o = hold_valid_q[TakeEntry] &&
      (hold_q[TakeEntry].error || hold_error[TakeEntry]);
  assign parity_hit_o = (energy_ctl_q.valid && energy_error) ||
      (word_ctl_q.valid && halves_error) || (combine && held_error) ||
      (shift && (|cells_error)) || (|(hold_read & hold_error));
  assign mismatch_o = energy_ctl_mismatch || word_ctl_mismatch || held_ctl_mismatch ||
      cells_ctl_mismatch || link_half_mismatch || hold_valid_mismatch;

`ifndef SYNTHESIS
  localparam int unsigned FormCycle = 6;
  localparam int unsigned TakeCycle = 18;
  localparam int unsigned FormToTake = TakeCycle - FormCycle;

  // Reference cells, summed channel by channel from the inputs. Within a cell the channels
  // come in rising position, so a later one takes the peak only with a higher energy.
  typedef struct packed {
    bz_super_field_t cells;
    logic [SuperCells-1:0][EnergyWidth-1:0] high;
  } check_t;

  function automatic check_t check_word(input check_t running, input logic [PhaseWidth-1:0] word,
                                        input logic [LanesPerWord-1:0][EnergyWidth-1:0] energies,
                                        input logic [LanesPerWord-1:0] masked);
    check_t result;
    result = running;
    for (int unsigned j = 0; j < LanesPerWord; j++) begin
      int unsigned row;
      int unsigned column;
      int unsigned number;
      int unsigned position;
      logic [EnergyWidth-1:0] live;
      row = LanesPerWord / GridSize * 32'(word) + j / GridSize;
      column = j % GridSize;
      number = GridSize / SuperSize * (row / SuperSize) + column / SuperSize;
      position = SuperSize * (row % SuperSize) + column % SuperSize;
      live = masked[j] ? '0 : energies[j];
      if (position == 0) begin
        result.cells[number] = '0;
        result.high[number]  = '0;
      end
      result.cells[number].sum = result.cells[number].sum + SuperSumWidth'(live);
      if (live > result.high[number]) begin
        result.high[number] = live;
        result.cells[number].peak = SuperPeakWidth'(position);
      end
    end
    return result;
  endfunction

  check_t check_q;
  logic [PhaseWidth:0] check_words;
  bz_super_field_t check_cells;
  logic check_ready;
  logic [FieldWidth-1:0] check_codes;

  always_ff @(posedge clk_i) begin
    if (valid_i) check_q <= check_word(check_q, quarter_i, energy_i, dead_i);
    if (rst_ni != 3'b111 || !valid_i) begin
      check_words <= '0;
      check_ready <= 1'b0;
    end else begin
      check_words <= (quarter_i == '0 || 32'(quarter_i) == 32'(check_words)) ?
          (PhaseWidth + 1)'(quarter_i) + 1'b1 : '0;
      if (quarter_i == LastQuarter) begin
        check_cells <= check_word(check_q, quarter_i, energy_i, dead_i).cells;
        check_ready <= 32'(check_words) == WordsPerFrame - 1;
      end
    end
  end

  always_comb begin
    check_codes = '0;
    for (int k = 0; k < SuperCells; k++) begin
      check_codes[SuperCodeWidth*k+:SuperCodeWidth] = super_code(check_cells[k].sum);
    end
  end

  // the field formed in cycle 6 holds the slot's four words
  a_field_reference :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      shift && check_ready && !hold_d[0].error |->
      hold_d[0].field == (link_half_q ? bz_super_field_t'(check_codes) : check_cells));

  a_half_field_narrow :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      shift && link_half_q |-> FieldWidth'(hold_d[0].field) >> (SuperCells * SuperCodeWidth) == '0);

  a_hold_filled_in_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      hold_valid_q inside {3'b000, 3'b001, 3'b011, 3'b111});

  // with a field every slot, the one taken entered the chain 12 cycles before
  /* verilator lint_off TICKCOUNT */
  // verilog_format: off
  a_take_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   take_i && !field_error_o && $past(shift, FormToTake)
                   && $past(shift, FormToTake - WordsPerFrame)
                   && $past(shift, FormToTake - 2 * WordsPerFrame)
                   |-> hold_valid_q[TakeEntry] && field_o == $past(hold_d[0].field, FormToTake));
  // verilog_format: on
  /* verilator lint_on TICKCOUNT */

  // one field per slot
  a_shift_spacing :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      shift |=> !shift [* WordsPerFrame - 1]);

  // words 1 and 3 always find the word before them held
  a_combine_after_held :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      held_load |=> !word_ctl_q.valid || combine);
`endif

endmodule
