module bz_par_reg #(
    parameter int unsigned Width = 32,
    parameter int unsigned GroupWidth = 32
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             error_o
);

  localparam int unsigned Groups = (Width + GroupWidth - 1) / GroupWidth;

  logic [Width-1:0] data_q;
  logic [Groups-1:0] parity_d;
  logic [Groups-1:0] parity_q;
  logic [Groups-1:0] group_error;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int unsigned Low = g * GroupWidth;
    localparam int unsigned High = (Low + GroupWidth > Width) ? Width - 1 : Low + GroupWidth - 1;

    assign parity_d[g] = ^d_i[High:Low];
    assign group_error[g] = ^{data_q[High:Low], parity_q[g]};
  end

  // datapath register, not reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      data_q   <= d_i;
      parity_q <= parity_d;
    end
  end

  assign q_o = data_q;
  assign error_o = |group_error;

endmodule
