module bz_tmr_reg #(
    parameter type T = logic,
    parameter T ResetValue = T'(0)
) (
    input  logic       clk_i,
    input  logic [2:0] rst_ni,
    input  logic       en_i,
    input  T           d_i,
    output T           q_o,
    output logic       mismatch_o
);

  localparam int unsigned Width = $bits(T);

  logic [2:0][Width-1:0] copies;
  logic [Width-1:0] voted;

  // majority vote
  assign voted = (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2]);

  // each copy is reset by its own synchronizer and refreshed from the vote
  for (genvar k = 0; k < 3; k++) begin : g_copy
    (* keep *) logic [Width-1:0] value_q;

    (* keep *) always_ff @(posedge clk_i or negedge rst_ni[k]) begin
      if (!rst_ni[k]) begin
        value_q <= Width'(ResetValue);
      end else if (en_i) begin
        value_q <= Width'(d_i);
      end else begin
        value_q <= voted;
      end
    end

    assign copies[k] = value_q;
  end

  assign q_o = T'(voted);
  assign mismatch_o = |((copies[0] ^ copies[1]) | (copies[0] ^ copies[2]));

`ifndef SYNTHESIS
  // refresh repairs an upset copy at the next edge, so a mismatch never lasts two cycles
  a_refresh :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) mismatch_o |=> !mismatch_o);
`endif

`ifdef FORMAL
  // proved by sby with the copies free at the start, which stands for any single upset
  logic formal_started = 1'b0;
  logic [Width-1:0] formal_expected;

  always_ff @(posedge clk_i) begin
    formal_started  <= 1'b1;
    formal_expected <= en_i ? Width'(d_i) : voted;
  end

  always_comb begin
    assume (rst_ni == 3'b111);
    if (copies[0] == copies[1]) assert (q_o == T'(copies[0]));
    if (copies[1] == copies[2]) assert (q_o == T'(copies[1]));
    if (copies[0] == copies[2]) assert (q_o == T'(copies[2]));
    if (formal_started) begin
      assert (copies[0] == formal_expected);
      assert (copies[1] == formal_expected);
      assert (copies[2] == formal_expected);
    end
  end
`endif

endmodule
