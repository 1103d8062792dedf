module bz_i2c_filter #(
    // five equal samples (78 ns) to change level, so any pulse that spans at
    // most four sampling edges, which covers everything under 50 ns, is dropped
    parameter int unsigned Samples = 5,
    parameter logic ResetLevel = 1'b1
) (
    input  logic       clk_i,
    input  logic [2:0] rst_ni,
    input  logic       d_i,
    output logic       q_o,
    output logic       mismatch_o
);

  localparam int unsigned CountWidth = $clog2(Samples);

  typedef struct packed {
    logic level;
    logic [CountWidth-1:0] count;
  } filter_state_t;

  localparam filter_state_t StateReset = '{level: ResetLevel, count: '0};

  filter_state_t state_q;
  filter_state_t state_d;

  always_comb begin
    state_d = state_q;
    if (d_i == state_q.level) begin
      state_d.count = '0;
    end else if (state_q.count == CountWidth'(Samples - 1)) begin
      state_d.level = d_i;
      state_d.count = '0;
    end else begin
      state_d.count = state_q.count + CountWidth'(1);
    end
  end

  bz_tmr_reg #(
      .T(filter_state_t),
      .ResetValue(StateReset)
  ) u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(mismatch_o)
  );

  assign q_o = state_q.level;

  // assertions
`ifndef SYNTHESIS
  // the voted reset also gates the assertions, which Verilator counts as a
  // synchronous use of an asynchronous reset
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(state_q.count) < Samples);

  level_needs_agreement :
  assert property (@(posedge clk_i) disable iff (!rst_n) $changed(
      state_q.level
  ) |-> $past(
      d_i
  ) == state_q.level);
`endif

endmodule
