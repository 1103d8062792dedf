module bz_capture_lane
  import bz_pkg::*;
(
    input  logic                                           clk_i,
    input  logic [              2:0]                       rst_ni,
    input  logic [  SampleWidth-1:0]                       sample_i,
    input  logic [WordsPerFrame-1:0][   PedestalWidth-1:0] pedestal_words_i,
    input  logic [WordsPerFrame-1:0][       GainWidth-1:0] gain_words_i,
    input  logic [WordsPerFrame-1:0][ZsThresholdWidth-1:0] threshold_words_i,
    input  logic [WordsPerFrame-1:0]                       pedestal_error_i,
    input  logic [WordsPerFrame-1:0]                       gain_error_i,
    input  logic [WordsPerFrame-1:0]                       threshold_error_i,
    input  logic [   PhaseWidth-1:0]                       quarter_i,
    input  logic [   ScaleWidth-1:0]                       scale_i,
    input  logic [   ShiftWidth-1:0]                       act_shift_i,
    output logic [  EnergyWidth-1:0]                       energy_o,
    output logic [  SampleWidth-1:0]                       raw_o,
    output logic [     ActWidth-1:0]                       act_o,
    output logic                                           pedestal_fail_o,
    output logic                                           gain_fail_o,
    output logic                                           threshold_fail_o,
    output logic                                           input_error_o,
    output logic                                           energy_error_o,
    output logic                                           act_error_o,
    output logic                                           raw_delay_error_o,
    output logic                                           raw_error_o,
    output logic                                           select_mismatch_o,
    output logic                                           shift_mismatch_o
);

  localparam int unsigned ProductWidth = SampleWidth + GainWidth;
  localparam int unsigned ShiftedWidth = ProductWidth - GainShift;
  localparam int unsigned ScaledWidth = EnergyWidth + ScaleWidth;
  localparam int unsigned RoundWidth = ScaledWidth + 1;
  localparam logic [EnergyWidth-1:0] EnergyMax = '1;
  localparam logic [ActWidth-1:0] ActMax = '1;

  typedef struct packed {
    logic [SampleWidth-1:0] raw;
    logic [EnergyWidth-1:0] energy;
  } energy_t;

  logic [PhaseWidth-1:0] input_quarter;
  logic [PedestalWidth-1:0] pedestal;
  logic [GainWidth-1:0] gain;
  logic [ZsThresholdWidth-1:0] threshold;
  logic [SampleWidth-1:0] sample_q;
  energy_t energy_d;
  energy_t energy_q;
  logic [ActWidth-1:0] act_d;
  logic [SampleWidth-1:0] raw_delay_q;
  logic [ShiftWidth-1:0] act_shift_q;

  logic below;
  logic [SampleWidth-1:0] difference;
  logic [SampleWidth-1:0] diff;
  logic [ShiftedWidth-1:0] shifted;
  logic [EnergyWidth-1:0] energy_clamped;
  logic keep;
  logic [ScaledWidth-1:0] scaled;
  logic [RoundWidth-1:0] half_shifted;
  logic [RoundWidth-1:0] rounded;

  // input register
  bz_par_reg #(
      .Width(SampleWidth)
  ) u_input_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (sample_i),
      .q_o    (sample_q),
      .error_o(input_error_o)
  );

  // Own copy of the quarter of the word in the input register, so that the select does
  // not fan out from the slot grid. It is loaded with the phase, which is the quarter of
  // the next cycle because the phase steps by one in every cycle after lock.
  bz_tmr_reg #(
      .T         (logic [PhaseWidth-1:0]),
      .ResetValue('0)
  ) u_input_quarter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (quarter_i),
      .q_o       (input_quarter),
      .mismatch_o(select_mismatch_o)
  );

  // The words come straight from the bank registers and are not registered here, so that
  // a scrub write in the cycle of use takes effect only at the next use.
  assign pedestal = pedestal_words_i[input_quarter];
  assign gain = gain_words_i[input_quarter];
  assign threshold = threshold_words_i[input_quarter];
  assign pedestal_fail_o = pedestal_error_i[input_quarter];
  assign gain_fail_o = gain_error_i[input_quarter];
  assign threshold_fail_o = threshold_error_i[input_quarter];

  // pedestal, gain, saturation and zero suppression
  always_comb begin
    {below, difference} = {1'b0, sample_q} - {1'b0, pedestal};
    diff = below ? '0 : difference;
    shifted = ShiftedWidth'((ProductWidth'(diff) * ProductWidth'(gain)) >> GainShift);
    energy_clamped = (shifted > ShiftedWidth'(EnergyMax)) ? EnergyMax : shifted[EnergyWidth-1:0];

    // No threshold exceeds the clamp value, so the unclamped energy is compared, which
    // keeps the clamp off the path to the register.
    keep = shifted >= ShiftedWidth'(threshold);
    energy_d.energy = keep ? energy_clamped : '0;
    energy_d.raw = keep ? diff : '0;
  end

  // The energy has a parity bit of its own, which keeps the parity tree short on the
  // lane's longest path.
  bz_par_reg #(
      .Width     ($bits(energy_t)),
      .GroupWidth(EnergyWidth)
  ) u_energy_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (energy_d),
      .q_o    (energy_q),
      .error_o(energy_error_o)
  );

  // Own copy of the shift setting, one cycle behind it, to keep the setting's net short
  bz_tmr_reg #(
      .T         (logic [ShiftWidth-1:0]),
      .ResetValue(ActShiftReset)
  ) u_act_shift (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (act_shift_i),
      .q_o       (act_shift_q),
      .mismatch_o(shift_mismatch_o)
  );

  // Scale, then shift in one extra low bit so that bit 0 of the result is the rounding bit.
  // This also covers shifts past the operand width without an out-of-range index.
  always_comb begin
    scaled = ScaledWidth'(energy_q.energy) * ScaledWidth'(scale_i);
    half_shifted = {scaled, 1'b0} >> act_shift_q;
    rounded = (half_shifted >> 1) + RoundWidth'(half_shifted[0]);
    act_d = (rounded > RoundWidth'(ActMax)) ? ActMax : rounded[ActWidth-1:0];
  end

  bz_par_reg #(
      .Width(ActWidth)
  ) u_act_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (act_d),
      .q_o    (act_o),
      .error_o(act_error_o)
  );

  // raw value, delayed to the buffer write
  bz_par_reg #(
      .Width(SampleWidth)
  ) u_raw_delay_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (energy_q.raw),
      .q_o    (raw_delay_q),
      .error_o(raw_delay_error_o)
  );

  bz_par_reg #(
      .Width(SampleWidth)
  ) u_raw_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (raw_delay_q),
      .q_o    (raw_o),
      .error_o(raw_error_o)
  );

  assign energy_o = energy_q.energy;

`ifndef SYNTHESIS
  // a zero-suppressed channel carries neither energy nor raw value
  a_suppressed_raw :
  assert property (@(posedge clk_i) !keep |-> energy_d.energy == '0 && energy_d.raw == '0);

  a_energy_bound :
  assert property (@(posedge clk_i) keep |-> energy_d.energy >= threshold);
`endif

endmodule
