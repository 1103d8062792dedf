module bz_prbs7
  import bz_pkg::*;
#(
    parameter int unsigned Bits     = 96,
    parameter int unsigned PartBits = Bits
) (
    input  logic [$bits(PrbsSeed)-1:0] state_i,
    output logic [           Bits-1:0] bits_o,
    output logic [$bits(PrbsSeed)-1:0] part_state_o,
    output logic [$bits(PrbsSeed)-1:0] state_o
);

  localparam int unsigned StateWidth = $bits(PrbsSeed);

  // unrolled x^7 + x^6 + 1 generator, first bit in the most significant position
  always_comb begin
    logic [StateWidth-1:0] state;
    logic feedback;
    state = state_i;
    part_state_o = state_i;
    bits_o = '0;
    for (int i = Bits - 1; i >= 0; i--) begin
      feedback = state[6] ^ state[5];
      bits_o[i] = feedback;
      state = {state[StateWidth-2:0], feedback};
      if (Bits - i == PartBits) part_state_o = state;
    end
    state_o = state;
  end

endmodule
