module formal_tmr (
    input  logic       clk_i,
    input  logic [2:0] rst_ni,
    input  logic       en_i,
    input  logic [4:0] d_i,
    output logic [4:0] q_o,
    output logic       mismatch_o
);

  bz_tmr_reg #(
      .T(logic [4:0]),
      .ResetValue(5'h15)
  ) u_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en_i),
      .d_i       (d_i),
      .q_o       (q_o),
      .mismatch_o(mismatch_o)
  );

endmodule
