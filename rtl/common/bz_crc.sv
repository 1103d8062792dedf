module bz_crc #(
    parameter int unsigned CrcWidth = 8,
    parameter logic [CrcWidth-1:0] Poly = '0,
    parameter int unsigned DataWidth = 32
) (
    input  logic [ CrcWidth-1:0] crc_i,
    input  logic [DataWidth-1:0] data_i,
    output logic [ CrcWidth-1:0] crc_o
);

  localparam int unsigned InWidth = CrcWidth + DataWidth;
  typedef logic [CrcWidth-1:0][InWidth-1:0] masks_t;

  // Each output bit is the parity of a fixed set of input bits. The masks are found
  // at elaboration by running the serial step on every unit vector, so synthesis
  // builds balanced parity trees instead of a chain as deep as the data.
  function automatic masks_t crc_masks();
    masks_t masks;
    logic [CrcWidth-1:0] crc;
    logic [DataWidth-1:0] data;
    logic feedback;
    for (int k = 0; k < InWidth; k++) begin
      {crc, data} = '0;
      if (k < DataWidth) data[k] = 1'b1;
      else crc[k-DataWidth] = 1'b1;
      for (int i = DataWidth - 1; i >= 0; i--) begin
        feedback = crc[CrcWidth-1] ^ data[i];
        crc = {crc[CrcWidth-2:0], 1'b0} ^ (feedback ? Poly : '0);
      end
      for (int j = 0; j < CrcWidth; j++) masks[j][k] = crc[j];
    end
    return masks;
  endfunction

  localparam masks_t Masks = crc_masks();

  for (genvar j = 0; j < CrcWidth; j++) begin : g_bit
    assign crc_o[j] = ^({crc_i, data_i} & Masks[j]);
  end

endmodule
