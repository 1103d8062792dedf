module bz_dec_act_delay
  import bz_pkg::*;
(
    input  logic                                                         clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic        [               2:0]                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  bz_dec_act_t                                                  act_i,
    output logic        [DecRowsPerStep-1:0][GridSize-1:0][ActWidth-1:0] rows_o,
    output logic        [DecRowsPerStep-1:0]                             error_o,
    output logic                                                         tmr_mismatch_o
);

  // Word q arrives in cycle 2+q, its rows 2q and 2q+1 leave in cycle 21+q and row 2q+1
  // once more in cycle 22+q. The rows are read one cycle earlier into the output
  // registers, from the entries written 18 and 19 cycles before. The entry pointer steps
  // in every cycle, so these are the second and the first entry after the one being
  // written, and an entry is overwritten only after its last read.
  localparam int unsigned WordAge = 19;
  localparam int unsigned OldRowAge = WordAge + 1;
  localparam int unsigned Entries = OldRowAge;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned RowsPerWord = LanesPerWord / GridSize;
  localparam int unsigned RowWidth = GridSize * ActWidth;
  localparam int unsigned EntryGroupWidth = 32;
  localparam int unsigned OutGroupWidth = 22;
  localparam int unsigned RowEven = 0;
  localparam int unsigned RowOdd = 1;
  localparam int unsigned StepRowOld = 0;
  localparam int unsigned StepRowEven = 1;
  localparam int unsigned StepRowOdd = 2;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [GridSize-1:0][ActWidth-1:0] row_t;

  // a row and the parity verdict of the entry it was read from
  typedef struct packed {
    logic flagged;
    row_t row;
  } out_row_t;

  entry_t write_entry;
  entry_t next_entry;
  logic [Entries-1:0] write_select;
  logic [Entries-1:0] word_select;
  logic [Entries-1:0] old_select;
  row_t [Entries-1:0][RowsPerWord-1:0] stored;
  logic [Entries-1:0][RowsPerWord-1:0] stored_error;

  // entry pointer
  assign next_entry = (write_entry == EntryWidth'(Entries - 1)) ? '0 : write_entry + 1'b1;

  bz_tmr_reg #(
      .T         (entry_t),
      .ResetValue('0)
  ) u_write_entry (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (next_entry),
      .q_o       (write_entry),
      .mismatch_o(tmr_mismatch_o)
  );

  for (genvar k = 0; k < Entries; k++) begin : g_select
    assign write_select[k] = write_entry == EntryWidth'(k);
    assign word_select[k]  = write_select[(k+Entries-2)%Entries];
    assign old_select[k]   = write_select[(k+Entries-1)%Entries];
  end

  // entries
  for (genvar k = 0; k < Entries; k++) begin : g_entry
    for (genvar r = 0; r < RowsPerWord; r++) begin : g_row
      bz_par_reg #(
          .Width     (RowWidth),
          .GroupWidth(EntryGroupWidth)
      ) u_row (
          .clk_i  (clk_i),
          .en_i   (act_i.valid && write_select[k]),
          .d_i    (act_i.act[r*GridSize+:GridSize]),
          .q_o    (stored[k][r]),
          .error_o(stored_error[k][r])
      );
    end
  end

  // reads, one-hot, with the parity of the entry checked at the read
  out_row_t [DecRowsPerStep-1:0] out_d;
  out_row_t [DecRowsPerStep-1:0] out_q;
  logic [DecRowsPerStep-1:0] out_error;

  always_comb begin
    out_d = '0;
    for (int k = 0; k < Entries; k++) begin
      if (word_select[k]) begin
        out_d[StepRowEven].row = out_d[StepRowEven].row | stored[k][RowEven];
        out_d[StepRowOdd].row = out_d[StepRowOdd].row | stored[k][RowOdd];
        out_d[StepRowEven].flagged = out_d[StepRowEven].flagged | stored_error[k][RowEven];
        out_d[StepRowOdd].flagged = out_d[StepRowOdd].flagged | stored_error[k][RowOdd];
      end
      if (old_select[k]) begin
        out_d[StepRowOld].row = out_d[StepRowOld].row | stored[k][RowOdd];
        out_d[StepRowOld].flagged = out_d[StepRowOld].flagged | stored_error[k][RowOdd];
      end
    end
  end

  // output registers, so that the error stage reads its rows from flops
  for (genvar r = 0; r < DecRowsPerStep; r++) begin : g_out
    bz_par_reg #(
        .Width     ($bits(out_row_t)),
        .GroupWidth(OutGroupWidth)
    ) u_out_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (out_d[r]),
        .q_o    (out_q[r]),
        .error_o(out_error[r])
    );

    assign rows_o[r]  = out_q[r].row;
    assign error_o[r] = out_q[r].flagged || out_error[r];
  end

`ifndef SYNTHESIS
  /* verilator lint_off TICKCOUNT */
  a_quarter_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      act_i.valid && act_i.quarter != '1 |=>
      act_i.valid && act_i.quarter == $past(
      act_i.quarter
  ) + 1'b1);

  a_entry_legal :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      write_entry < EntryWidth'(Entries));

  a_entry_steps :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) 1'b1 |=> write_entry == $past(
      next_entry
  ));

  // the rows read are those written for the step, unless their parity fails
  a_word_read :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      act_i.valid |-> ##WordAge
      error_o[StepRowEven] || error_o[StepRowOdd] ||
      {rows_o[StepRowOdd], rows_o[StepRowEven]} == $past(
      act_i.act, WordAge
  ));

  a_old_row_read :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      act_i.valid |-> ##OldRowAge
      error_o[StepRowOld] ||
      rows_o[StepRowOld] == $past(
      act_i.act[LanesPerWord-1:GridSize], OldRowAge
  ));
  /* verilator lint_on TICKCOUNT */
`endif

endmodule
