module bz_store_sweep
  import bz_pkg::*;
#(
    parameter int unsigned Words = ParamWords,
    parameter int unsigned Budget = ScrubBudget,
    parameter int unsigned AddrWidth = ParamAddrWidth,
    localparam int unsigned BudgetWidth = $clog2(Budget + 1)
) (
    input  logic                 clk_i,
    input  logic [          2:0] rst_ni,
    input  logic                 rst_voted_ni,
    input  logic                 checking_i,
    input  logic                 enable_i,
    input  logic                 grant_sweep_i,
    output logic [AddrWidth-1:0] sweep_o,
    output logic                 slow_ok_o,
    output logic                 scrub_ok_o,
    output logic                 mismatch_o
);

  localparam int unsigned LastAddr = Words - 1;
  localparam int unsigned RoundCycles = Words + Budget;
  localparam int unsigned SlowLimit = Budget;
  localparam int unsigned ScrubLimit = Budget - ScrubReserve;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BudgetWidth-1:0] budget_t;

  addr_t sweep_d;
  addr_t sweep_q;
  budget_t spent_d;
  budget_t spent_q;
  logic sweep_mismatch;
  logic budget_mismatch;

  // budget
  assign slow_ok_o  = 32'(spent_q) < SlowLimit;
  assign scrub_ok_o = 32'(spent_q) < ScrubLimit;

  // sweep pointer and round budget, both held at zero while disabled
  always_comb begin
    sweep_d = sweep_q;
    spent_d = spent_q;
    if (!enable_i) begin
      sweep_d = '0;
      spent_d = '0;
    end else if (grant_sweep_i) begin
      sweep_d = (32'(sweep_q) >= LastAddr) ? '0 : sweep_q + 1'b1;
      if (sweep_q == '0) spent_d = '0;
    end else begin
      spent_d = spent_q + 1'b1;
    end
  end

  bz_tmr_reg #(
      .T(addr_t),
      .ResetValue('0)
  ) u_pointer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (sweep_d),
      .q_o       (sweep_q),
      .mismatch_o(sweep_mismatch)
  );

  bz_tmr_reg #(
      .T(budget_t),
      .ResetValue('0)
  ) u_budget (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (spent_d),
      .q_o       (spent_q),
      .mismatch_o(budget_mismatch)
  );

  assign sweep_o = sweep_q;
  assign mismatch_o = sweep_mismatch || budget_mismatch;

`ifndef SYNTHESIS
  logic [$clog2(RoundCycles+2)-1:0] round_cycles;
  logic round_started;

  // cycles since the sweep last read word 0, a round starts afresh once enabled
  always_ff @(posedge clk_i or negedge rst_voted_ni) begin
    if (!rst_voted_ni) begin
      round_cycles  <= '0;
      round_started <= 1'b0;
    end else if (!enable_i) begin
      round_cycles  <= '0;
      round_started <= 1'b0;
    end else if (grant_sweep_i && sweep_q == '0) begin
      round_cycles  <= '0;
      round_started <= 1'b1;
    end else if (32'(round_cycles) <= RoundCycles) begin
      round_cycles <= round_cycles + 1'b1;
    end
  end

  a_round_bound :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   round_started |-> 32'(round_cycles) < RoundCycles);

  a_budget_bound :
  assert property (@(posedge clk_i) disable iff (!checking_i) 32'(spent_q) <= Budget);

  a_disabled_hold :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   !enable_i |=> sweep_q == '0 && spent_q == '0);
`endif

endmodule
