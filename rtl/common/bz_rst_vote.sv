module bz_rst_vote (
    input  logic [2:0] rst_ni,
    output logic       rst_no
);

  assign rst_no = (rst_ni[0] & rst_ni[1]) | (rst_ni[0] & rst_ni[2]) | (rst_ni[1] & rst_ni[2]);

endmodule
