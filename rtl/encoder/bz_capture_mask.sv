module bz_capture_mask
  import bz_pkg::*;
(
    input  logic                                  clk_i,
    input  logic [             2:0]               rst_ni,
    input  logic [ NumChannels-1:0]               dead_mask_i,
    input  logic [  PhaseWidth-1:0]               quarter_i,
    input  logic [LanesPerWord-1:0][ActWidth-1:0] act_i,
    output logic [LanesPerWord-1:0][ActWidth-1:0] act_o,
    output logic [ NumChannels-1:0]               dead_mask_o,
    output logic                                  hold_error_o,
    output logic                                  out_error_o,
    output logic                                  mismatch_o
);

  localparam int unsigned RowsPerWord = LanesPerWord / GridSize;
  localparam int unsigned WindowRows = RowsPerWord + 2;
  localparam int unsigned PaddedRows = GridSize + 2;
  localparam int unsigned NeighborCount = 4;
  localparam int unsigned CountWidth = $clog2(NeighborCount + 1);
  localparam int unsigned SumWidth = ActWidth + $clog2(NeighborCount);

  // The mean of three, (2S + 3) div 6, is taken as ((2S + 3) * 683) >> 12. This is exact
  // for S up to 1023, and three activations sum to at most 765.
  localparam int unsigned ThirdFactor = 683;
  localparam int unsigned ThirdShift = 12;
  localparam int unsigned ThirdWidth = SumWidth + 1 + $clog2(ThirdFactor);

  typedef logic [GridSize-1:0][ActWidth-1:0] act_row_t;

  logic [NumChannels-1:0] dead_mask_q;
  logic [PhaseWidth-1:0] hold_quarter;
  logic [1:0] copy_mismatch;
  logic [LanesPerWord-1:0][ActWidth-1:0] hold_q;
  logic [LanesPerWord-1:0][ActWidth-1:0] out_d;
  logic [LanesPerWord-1:0] hold_error;
  logic [LanesPerWord-1:0] out_error;

  // rows 2q - 1 to 2q + 2 around the held word q
  logic [PaddedRows-1:0][GridSize-1:0] padded_mask;
  logic [WindowRows-1:0][GridSize-1:0] mask_window;
  act_row_t [WindowRows-1:0] act_window;

  // own copies of the mask and of the held word's quarter
  bz_tmr_reg #(
      .T         (logic [NumChannels-1:0]),
      .ResetValue('0)
  ) u_dead_mask (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (dead_mask_i),
      .q_o       (dead_mask_q),
      .mismatch_o(copy_mismatch[0])
  );

  bz_tmr_reg #(
      .T         (logic [PhaseWidth-1:0]),
      .ResetValue('0)
  ) u_hold_quarter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (quarter_i),
      .q_o       (hold_quarter),
      .mismatch_o(copy_mismatch[1])
  );

  // The rows above row 0 and below row 7 read as masked, so that they are never live
  // and the neighbouring slots' rows in the activation and output registers are ignored.
  assign padded_mask   = {{GridSize{1'b1}}, dead_mask_q, {GridSize{1'b1}}};
  assign mask_window   = padded_mask[hold_quarter*RowsPerWord+:WindowRows];

  assign act_window[0] = act_row_t'(act_o[LanesPerWord-1-:GridSize]);
  assign act_window[1] = act_row_t'(hold_q[GridSize-1:0]);
  assign act_window[2] = act_row_t'(hold_q[LanesPerWord-1-:GridSize]);
  assign act_window[3] = act_row_t'(act_i[GridSize-1:0]);

  for (genvar j = 0; j < LanesPerWord; j++) begin : g_lane
    localparam int unsigned Row = j / GridSize + 1;
    localparam int unsigned Column = j % GridSize;

    logic [NeighborCount-1:0] live;
    logic [NeighborCount-1:0][ActWidth-1:0] neighbor;
    logic [CountWidth-1:0] live_count;
    logic [SumWidth-1:0] live_sum;
    logic [ThirdWidth-1:0] third_product;
    logic [ActWidth-1:0] third;
    logic [ActWidth-1:0] replaced;

    bz_par_reg #(
        .Width(ActWidth)
    ) u_hold_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (act_i[j]),
        .q_o    (hold_q[j]),
        .error_o(hold_error[j])
    );

    // neighbours above, below, left and right
    assign neighbor[0] = act_window[Row-1][Column];
    assign live[0] = !mask_window[Row-1][Column];
    assign neighbor[1] = act_window[Row+1][Column];
    assign live[1] = !mask_window[Row+1][Column];

    if (Column > 0) begin : g_left
      assign neighbor[2] = act_window[Row][Column-1];
      assign live[2] = !mask_window[Row][Column-1];
    end else begin : g_no_left
      assign neighbor[2] = '0;
      assign live[2] = 1'b0;
    end

    if (Column < GridSize - 1) begin : g_right
      assign neighbor[3] = act_window[Row][Column+1];
      assign live[3] = !mask_window[Row][Column+1];
    end else begin : g_no_right
      assign neighbor[3] = '0;
      assign live[3] = 1'b0;
    end

    // rounded mean of the live neighbours
    always_comb begin
      live_count = '0;
      live_sum   = '0;
      for (int k = 0; k < NeighborCount; k++) begin
        if (live[k]) begin
          live_count += CountWidth'(1);
          live_sum += SumWidth'(neighbor[k]);
        end
      end

      third_product = (ThirdWidth'({live_sum, 1'b0}) + ThirdWidth'(3)) * ThirdWidth'(ThirdFactor);
      third = ActWidth'(third_product >> ThirdShift);

      case (live_count)
        CountWidth'(1): replaced = live_sum[ActWidth-1:0];
        CountWidth'(2): replaced = ActWidth'((live_sum + SumWidth'(1)) >> 1);
        CountWidth'(3): replaced = third;
        CountWidth'(4): replaced = ActWidth'((live_sum + SumWidth'(2)) >> 2);
        default: replaced = '0;
      endcase

      out_d[j] = mask_window[Row][Column] ? replaced : hold_q[j];
    end

    bz_par_reg #(
        .Width(ActWidth)
    ) u_out_reg (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .d_i    (out_d[j]),
        .q_o    (act_o[j]),
        .error_o(out_error[j])
    );
  end

  assign dead_mask_o  = dead_mask_q;
  assign hold_error_o = |hold_error;
  assign out_error_o  = |out_error;
  assign mismatch_o   = |copy_mismatch;

`ifndef SYNTHESIS
  // reference by grid position and true division, independent of the windows above
  logic [LanesPerWord-1:0] masked_now;
  logic [LanesPerWord-1:0][ActWidth-1:0] expected;

  function automatic logic [ActWidth-1:0] reference(
      input logic [PhaseWidth-1:0] quarter, input int unsigned lane,
      input logic [NumChannels-1:0] mask, input logic [LanesPerWord-1:0][ActWidth-1:0] previous,
      input logic [LanesPerWord-1:0][ActWidth-1:0] held,
      input logic [LanesPerWord-1:0][ActWidth-1:0] next);
    int row;
    int column;
    int sum;
    int count;
    int row_step[NeighborCount];
    int column_step[NeighborCount];
    row_step = '{-1, 1, 0, 0};
    column_step = '{0, 0, -1, 1};
    row = int'((quarter * LanesPerWord + lane) / GridSize);
    column = int'(lane % GridSize);
    sum = 0;
    count = 0;
    for (int k = 0; k < NeighborCount; k++) begin
      int other_row;
      int other_column;
      int other;
      other_row = row + row_step[k];
      other_column = column + column_step[k];
      if (other_row >= 0 && other_row < GridSize && other_column >= 0 && other_column < GridSize)
      begin
        other = other_row * GridSize + other_column;
        if (!mask[other]) begin
          if (other / LanesPerWord < int'(quarter)) sum += int'(previous[other%LanesPerWord]);
          else if (other / LanesPerWord > int'(quarter)) sum += int'(next[other%LanesPerWord]);
          else sum += int'(held[other%LanesPerWord]);
          count++;
        end
      end
    end
    return (count == 0) ? '0 : ActWidth'((2 * sum + count) / (2 * count));
  endfunction

  always_comb begin
    for (int j = 0; j < LanesPerWord; j++) begin
      masked_now[j] = dead_mask_q[int'(hold_quarter)*LanesPerWord+j];
      expected[j]   = reference(hold_quarter, j, dead_mask_q, act_o, hold_q, act_i);
    end
  end

  // verilog_format: off
  for (genvar j = 0; j < LanesPerWord; j++) begin : g_check
    // an unmasked channel leaves with its own activation
    a_unmasked :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                     !masked_now[j] |=> out_error[j] || act_o[j] == $past(hold_q[j]));

    a_masked :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                     masked_now[j] |=> out_error[j] || act_o[j] == $past(expected[j]));
  end
  // verilog_format: on
`endif

endmodule
