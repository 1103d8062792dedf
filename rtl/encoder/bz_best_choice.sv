module bz_best_choice
  import bz_pkg::*;
(
    input  logic                                              clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic          [             2:0]                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [LanesPerWord-1:0][EnergyWidth-1:0] energy_i,
    input  logic          [LanesPerWord-1:0]                  dead_i,
    input  logic          [  PhaseWidth-1:0]                  quarter_i,
    input  logic                                              valid_i,
    input  logic                                              take_i,
    output bz_best_list_t                                     list_o,
    output logic                                              list_error_o,
    output logic                                              parity_hit_o,
    output logic                                              mismatch_o
);

  localparam int unsigned HoldEntries = 3;
  localparam int unsigned TakeEntry = HoldEntries - 1;
  localparam logic [PhaseWidth-1:0] LastQuarter = '1;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] quarter;
  } code_ctl_t;

  // the parity of the entry covers its error flag, so a flip of the flag is seen too
  typedef struct packed {
    logic error;
    bz_best_list_t list;
  } hold_entry_t;

  // codes of the word
  logic [LanesPerWord-1:0][BestCodeWidth-1:0] codes_d;
  logic [LanesPerWord-1:0][BestCodeWidth-1:0] codes_q;
  logic code_error;
  code_ctl_t code_ctl_q;
  logic code_ctl_mismatch;

  always_comb begin
    for (int j = 0; j < LanesPerWord; j++) begin
      codes_d[j] = dead_i[j] ? '0 : best_code(energy_i[j]);
    end
  end

  bz_par_reg #(
      .Width(LanesPerWord * BestCodeWidth)
  ) u_code_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (codes_d),
      .q_o    (codes_q),
      .error_o(code_error)
  );

  bz_tmr_reg #(
      .T         (code_ctl_t),
      .ResetValue('0)
  ) u_code_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ('{valid: valid_i, quarter: quarter_i}),
      .q_o       (code_ctl_q),
      .mismatch_o(code_ctl_mismatch)
  );

  // selection and merge
  logic select_valid;
  logic [PhaseWidth-1:0] select_quarter;
  logic [BestEntries-1:0][BestEntryWidth-1:0] select_list;
  logic select_error;
  logic select_hit;
  logic select_mismatch;

  bz_best_select #(
      .CodeWidth(BestCodeWidth)
  ) u_select (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (code_ctl_q.valid),
      .quarter_i   (code_ctl_q.quarter),
      .codes_i     (codes_q),
      .error_i     (code_error),
      .valid_o     (select_valid),
      .quarter_o   (select_quarter),
      .list_o      (select_list),
      .error_o     (select_error),
      .parity_hit_o(select_hit),
      .mismatch_o  (select_mismatch)
  );

  // Hold chain. Each final list enters entry 0 and moves one entry on with every later
  // final list, one per slot, so the list of a slot sits in the last entry at its take.
  logic shift;
  hold_entry_t [HoldEntries-1:0] hold_d;
  hold_entry_t [HoldEntries-1:0] hold_q;
  logic [HoldEntries-1:0] hold_error;
  logic [HoldEntries-1:0] hold_valid_d;
  logic [HoldEntries-1:0] hold_valid_q;
  logic hold_valid_mismatch;
  logic [HoldEntries-1:0] hold_read;

  assign shift = select_valid && select_quarter == LastQuarter;

  // an entry of code 0 leaves as 16 zero bits
  always_comb begin
    hold_d[0].error = select_error;
    for (int k = 0; k < BestEntries; k++) begin
      hold_d[0].list[k] = (select_list[k][BestCodeWidth-1:0] == '0) ? '0 : select_list[k];
    end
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

  // the taken entry is emptied unless a list moves in at the same edge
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

  // Entries are checked as they move on, the last one as it leaves at its take. Reading
  // the last one at the move rather than at take_i keeps take_i off the hit output.
  assign hold_read = shift ? hold_valid_q : '0;

  assign list_o = hold_q[TakeEntry].list;
  assign list_error_o = hold_valid_q[TakeEntry] &&
      (hold_q[TakeEntry].error || hold_error[TakeEntry]);
  assign parity_hit_o = (code_ctl_q.valid && code_error) || select_hit ||
      (|(hold_read & hold_error));
  assign mismatch_o = code_ctl_mismatch || select_mismatch || hold_valid_mismatch;

`ifndef SYNTHESIS
  localparam int unsigned FinalToTake = HoldEntries * WordsPerFrame;

  a_hold_filled_in_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      hold_valid_q inside {3'b000, 3'b001, 3'b011, 3'b111});

  // the taken list is ordered by key, and its empty entries are zero
  logic list_ordered;
  logic list_empty_zero;

  always_comb begin
    list_ordered = 1'b1;
    list_empty_zero = 1'b1;
    for (int k = 0; k + 1 < BestEntries; k++) begin
      if ({list_o[k].code, ~list_o[k].channel} <= {list_o[k+1].code, ~list_o[k+1].channel} &&
          list_o[k+1].code != '0) begin
        list_ordered = 1'b0;
      end
    end
    for (int k = 0; k < BestEntries; k++) begin
      if (list_o[k].code == '0 && list_o[k] != '0) list_empty_zero = 1'b0;
      if (k > 0 && list_o[k-1].code == '0 && list_o[k].code != '0) list_ordered = 1'b0;
    end
  end

  a_take_ordered :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      take_i && hold_valid_q[TakeEntry] && !list_error_o |-> list_ordered && list_empty_zero);

  // with a list every slot, the one taken left the selection twelve cycles before
  /* verilator lint_off TICKCOUNT */
  // verilog_format: off
  a_take_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   take_i && !list_error_o && $past(shift, FinalToTake)
                   && $past(shift, FinalToTake - WordsPerFrame)
                   && $past(shift, FinalToTake - 2 * WordsPerFrame)
                   |-> hold_valid_q[TakeEntry] && list_o == $past(hold_d[0].list, FinalToTake));
  // verilog_format: on
  /* verilator lint_on TICKCOUNT */

  // one final list per slot
  a_shift_spacing :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      shift |=> !shift [* WordsPerFrame - 1]);
`endif

endmodule
