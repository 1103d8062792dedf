module bz_fc_decode
  import bz_pkg::*;
(
    input  logic [         FcWidth-1:0] codeword_i,
    output logic [$bits(fc_code_e)-1:0] code_o,
    output logic                        corrected_o,
    output logic                        uncorrectable_o
);

  localparam int unsigned CodeWidth = $bits(fc_code_e);
  localparam int unsigned SyndromeWidth = 3;

  // hamming positions of d0 to d3
  localparam int unsigned DataPosition[CodeWidth] = '{3, 5, 6, 7};

  logic [SyndromeWidth-1:0] syndrome;
  logic parity;

  assign syndrome[2] = codeword_i[4] ^ codeword_i[5] ^ codeword_i[6] ^ codeword_i[7];
  assign syndrome[1] = codeword_i[2] ^ codeword_i[3] ^ codeword_i[6] ^ codeword_i[7];
  assign syndrome[0] = codeword_i[1] ^ codeword_i[3] ^ codeword_i[5] ^ codeword_i[7];
  assign parity = ^codeword_i;

  // odd parity means one error at the syndrome position, which is flipped back
  for (genvar i = 0; i < CodeWidth; i++) begin : g_data
    assign code_o[i] = codeword_i[DataPosition[i]]
        ^ (parity && (syndrome == SyndromeWidth'(DataPosition[i])));
  end

  assign corrected_o = parity;
  assign uncorrectable_o = !parity && (syndrome != '0);

endmodule
