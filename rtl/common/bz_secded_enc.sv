module bz_secded_enc #(
    parameter int unsigned DataWidth = 16,
    localparam int unsigned CodeWidth = DataWidth + bz_pkg::secded_check_bits(DataWidth)
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  localparam int unsigned HammingBits = bz_pkg::secded_check_bits(DataWidth) - 1;

  logic [HammingBits-1:0] check;

  for (genvar j = 0; j < HammingBits; j++) begin : g_check
    localparam logic [DataWidth-1:0] Mask = DataWidth'(bz_pkg::secded_mask(DataWidth, j));
    assign check[j] = ^(data_i & Mask);
  end

  // data low, hamming checks above it, overall parity on top
  assign code_o = {^{check, data_i}, check, data_i};

endmodule
