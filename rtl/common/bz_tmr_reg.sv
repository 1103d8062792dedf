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

    always_ff @(posedge clk_i or negedge rst_ni[k]) begin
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

endmodule
