module bz_wd_monitor #(
    parameter int unsigned Bound = 1024
) (
    input  logic       clk_i,
    input  logic [2:0] rst_ni,
    input  logic       clear_i,
    input  logic       step_i,
    input  logic       hold_i,
    output logic       trip_o,
    output logic       mismatch_o
);

  localparam int unsigned CountWidth = (Bound > 1) ? $clog2(Bound) : 1;
  localparam logic [CountWidth-1:0] LastCount = CountWidth'(Bound - 1);

  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;

  // the count is the number of steps before this one in which the condition held
  assign trip_o = !clear_i && step_i && hold_i && count_q == LastCount;

  always_comb begin
    count_d = count_q;
    if (clear_i || trip_o || (step_i && !hold_i)) begin
      count_d = '0;
    end else if (step_i) begin
      count_d = count_q + 1'b1;
    end
  end

  bz_tmr_reg #(
      .T         (logic [CountWidth-1:0]),
      .ResetValue('0)
  ) u_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (count_d),
      .q_o       (count_q),
      .mismatch_o(mismatch_o)
  );

`ifndef SYNTHESIS
  logic assert_rst_n;
  int unsigned check_run;

  bz_rst_vote u_assert_rst (
      .rst_ni,
      .rst_no(assert_rst_n)
  );

  // consecutive steps with the condition held, kept apart from the voted count
  always_ff @(posedge clk_i) begin
    if (!assert_rst_n) begin
      check_run <= 0;
    end else if (clear_i || (step_i && !hold_i) || trip_o) begin
      check_run <= 0;
    end else if (step_i) begin
      check_run <= check_run + 1;
    end
  end

  a_trip_at_bound :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      trip_o == (!clear_i && step_i && hold_i && check_run == Bound - 1));

  a_count_below_bound :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n) 32'(count_q) < Bound);
`endif

endmodule
