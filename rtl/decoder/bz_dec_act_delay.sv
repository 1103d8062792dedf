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
    output logic        [DecRowsPerStep-1:0]                             error_o
);

  // Word q arrives in cycle 2+q and its rows are taken by the error stage in cycles 21+q
  // (row 2q) and 22+q (row 2q+1), so a word shifts through 19 full stages and its odd row
  // through one half stage more. This takes 2,613 flops against 2,649 for five slot entries
  // used in turn.
  localparam int unsigned WordStages = 19;
  localparam int unsigned RowsPerWord = LanesPerWord / GridSize;
  localparam int unsigned RowOld = 0;
  localparam int unsigned RowEven = 1;
  localparam int unsigned RowOdd = 2;

  // The parity of a stage is formed again from its input, so an upset seen in one stage
  // would pass the next one clean. Each word therefore carries a flag that collects the
  // parity verdict of every stage it has passed.
  typedef struct packed {
    logic flagged;
    logic [RowsPerWord-1:0][GridSize-1:0][ActWidth-1:0] rows;
  } word_stage_t;

  typedef struct packed {
    logic flagged;
    logic [GridSize-1:0][ActWidth-1:0] row;
  } half_stage_t;

  // Parity groups of equal size. A flag alone in a group of one bit would have a parity flop
  // equal to itself, which synthesis merges away.
  localparam int unsigned WordGroups = ($bits(word_stage_t) + 31) / 32;
  localparam int unsigned WordGroupWidth = ($bits(word_stage_t) + WordGroups - 1) / WordGroups;
  localparam int unsigned HalfGroups = ($bits(half_stage_t) + 31) / 32;
  localparam int unsigned HalfGroupWidth = ($bits(half_stage_t) + HalfGroups - 1) / HalfGroups;

  word_stage_t [WordStages:0] stage;
  logic [WordStages:1] stage_error;
  half_stage_t half_d;
  half_stage_t half_q;
  logic half_error;

  assign stage[0] = '{flagged: 1'b0, rows: act_i.act};

  for (genvar k = 1; k <= WordStages; k++) begin : g_stage
    word_stage_t stage_d;

    if (k == 1) begin : g_first
      assign stage_d = stage[0];
    end else begin : g_next
      assign stage_d = '{flagged: stage[k-1].flagged || stage_error[k-1], rows: stage[k-1].rows};
    end

    bz_par_reg #(
        .Width     ($bits(word_stage_t)),
        .GroupWidth(WordGroupWidth)
    ) u_stage (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (stage_d),
        .q_o    (stage[k]),
        .error_o(stage_error[k])
    );
  end

  // odd row of the word before, one cycle more
  assign half_d = '{
          flagged: stage[WordStages].flagged || stage_error[WordStages],
          row: stage[WordStages].rows[1]
      };

  bz_par_reg #(
      .Width     ($bits(half_stage_t)),
      .GroupWidth(HalfGroupWidth)
  ) u_half (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (half_d),
      .q_o    (half_q),
      .error_o(half_error)
  );

  // rows 2i-1, 2i and 2i+1 in the cycle of grid step i
  assign rows_o[RowOld]   = half_q.row;
  assign rows_o[RowEven]  = stage[WordStages].rows[0];
  assign rows_o[RowOdd]   = stage[WordStages].rows[1];
  assign error_o[RowOld]  = half_q.flagged || half_error;
  assign error_o[RowEven] = stage[WordStages].flagged || stage_error[WordStages];
  assign error_o[RowOdd]  = error_o[RowEven];

`ifndef SYNTHESIS
  // the stages carry the words of a slot in quarter order, one per cycle
  a_quarter_order :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      act_i.valid && act_i.quarter != '1 |=>
      act_i.valid && act_i.quarter == $past(
      act_i.quarter
  ) + 1'b1);

  // a parity error in one stage reaches the flag of the next
  for (genvar k = 1; k < WordStages; k++) begin : g_flag_check
    a_flag_carried :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
        stage_error[k] |=> stage[k+1].flagged);
  end

  a_half_flag_carried :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      stage_error[WordStages] |=> half_q.flagged);
`endif

endmodule
