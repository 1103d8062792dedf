module bz_crc #(
    parameter int unsigned CrcWidth = 8,
    parameter logic [CrcWidth-1:0] Poly = '0,
    parameter int unsigned DataWidth = 32
) (
    input  logic [ CrcWidth-1:0] crc_i,
    input  logic [DataWidth-1:0] data_i,
    output logic [ CrcWidth-1:0] crc_o
);

  // one step over the data, most significant bit first
  always_comb begin
    logic [CrcWidth-1:0] crc;
    logic feedback;
    crc = crc_i;
    for (int i = DataWidth - 1; i >= 0; i--) begin
      feedback = crc[CrcWidth-1] ^ data_i[i];
      crc = {crc[CrcWidth-2:0], 1'b0} ^ (feedback ? Poly : '0);
    end
    crc_o = crc;
  end

endmodule
