module bz_scrub_check
  import bz_pkg::*;
#(
    parameter int unsigned Words = ParamWords,
    parameter int unsigned Budget = ScrubBudget,
    parameter int unsigned AddrWidth = ParamAddrWidth,
    parameter int unsigned BudgetWidth = 8
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   enable_i,
    input logic                   grant_sweep_i,
    input logic [  AddrWidth-1:0] sweep_i,
    input logic [BudgetWidth-1:0] spent_i
);

  localparam int unsigned RoundCycles = Words + Budget;
  localparam int unsigned RoundWidth = $clog2(RoundCycles + 1);
  localparam int unsigned LastAddr = Words - 1;

  // The store's reset asserts on a clock edge, so the first edges after power-up run on
  // random state. Checking starts once a reset has been seen.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic reset_seen = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */
  logic checking;

  logic [RoundWidth-1:0] round_q;
  logic started_q;
  logic wrap;
  logic [31:0] round_expected;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  assign checking = rst_ni && reset_seen;

  // cycles since the sweep last read word 0, a round starts afresh once enabled
  assign wrap = grant_sweep_i && sweep_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q   <= '0;
      started_q <= 1'b0;
    end else if (!enable_i) begin
      round_q   <= '0;
      started_q <= 1'b0;
    end else if (wrap) begin
      round_q   <= '0;
      started_q <= 1'b1;
    end else if (32'(round_q) < RoundCycles) begin
      round_q <= round_q + RoundWidth'(1);
    end
  end

  // the round so far is its sweep reads plus the cycles taken from the sweep
  assign round_expected = (sweep_i == '0) ? LastAddr + 32'(spent_i) :
      32'(sweep_i) - 32'd1 + 32'(spent_i);

  a_round_bound :
  assert property (@(posedge clk_i) disable iff (!checking)
                   !started_q || 32'(round_q) < RoundCycles);

  a_budget :
  assert property (@(posedge clk_i) disable iff (!checking) 32'(spent_i) <= Budget);

  a_sweep_range :
  assert property (@(posedge clk_i) disable iff (!checking) 32'(sweep_i) <= LastAddr);

  a_round_count :
  assert property (@(posedge clk_i) disable iff (!checking)
                   started_q ? 32'(round_q) == round_expected : sweep_i == '0);

endmodule

bind bz_store_sweep bz_scrub_check #(
    .Words      (Words),
    .Budget     (Budget),
    .AddrWidth  (AddrWidth),
    .BudgetWidth(BudgetWidth)
) u_scrub_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_voted_ni),
    .enable_i     (enable_i),
    .grant_sweep_i(grant_sweep_i),
    .sweep_i      (sweep_q),
    .spent_i      (spent_q)
);
