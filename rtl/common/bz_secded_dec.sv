module bz_secded_dec #(
    parameter int unsigned DataWidth = 16,
    localparam int unsigned CodeWidth = DataWidth + bz_pkg::secded_check_bits(DataWidth)
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  localparam int unsigned HammingBits = bz_pkg::secded_check_bits(DataWidth) - 1;
  localparam int unsigned LastPosition = DataWidth + HammingBits;

  logic [DataWidth-1:0] data;
  logic [HammingBits-1:0] check;
  logic [HammingBits-1:0] syndrome;
  logic parity_error;
  logic syndrome_valid;

  assign data = code_i[DataWidth-1:0];
  assign check = code_i[DataWidth+:HammingBits];
  assign parity_error = ^code_i;

  for (genvar j = 0; j < HammingBits; j++) begin : g_syndrome
    localparam logic [DataWidth-1:0] Mask = DataWidth'(bz_pkg::secded_mask(DataWidth, j));
    assign syndrome[j] = check[j] ^ (^(data & Mask));
  end

  // a syndrome past the last position can only come from three or more flips
  assign syndrome_valid = 32'(syndrome) <= LastPosition;

  for (genvar i = 0; i < DataWidth; i++) begin : g_correct
    localparam logic [HammingBits-1:0] Position = HammingBits'(bz_pkg::secded_position(i));
    assign data_o[i] = data[i] ^ (parity_error && syndrome_valid && syndrome == Position);
  end

  assign single_o = parity_error && syndrome_valid;
  assign double_o = (!parity_error && syndrome != '0) || (parity_error && !syndrome_valid);

endmodule
