module bz_timing
  import bz_pkg::*;
#(
    parameter type slot_t = bz_slot_t,
    parameter type cmd_t  = bz_cmd_t
) (
    input  logic                           clk_i,
    input  logic       [              2:0] rst_ni,
    input  logic       [              2:0] grid_rst_ni,
    input  logic                           fe_valid_i,
    input  logic                           fe_first_i,
    input  logic                           fc_valid_i,
    input  logic       [      FcWidth-1:0] fc_data_i,
    // verilator lint_off UNUSEDSIGNAL
    // only PERIOD_LEN is used here, the other settings belong to other units
    input  bz_cfg_t                        cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output slot_t                          slot_o,
    output cmd_t                           cmd_o,
    output logic                           cal_pulse_o,
    output logic       [CrossingWidth-1:0] snap_crossing_o,
    output logic       [  PeriodWidth-1:0] snap_period_o,
    output bz_events_t                     events_o
);

  localparam int unsigned CodeWidth = $bits(fc_code_e);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(WordsPerFrame - 1);
  localparam logic [SlotCountWidth-1:0] CountLimit = SlotCountWidth'(LbRows);
  localparam int unsigned NumTmr = 7;

  typedef struct packed {
    logic locked;
    logic [PhaseWidth-1:0] phase;
  } grid_t;

  typedef struct packed {
    logic [LbRowAddrWidth-1:0] index;
    logic [SlotCountWidth-1:0] count;
    logic [CrossingWidth-1:0] crossing;
    logic [PeriodWidth-1:0] period;
  } numbers_t;

  typedef struct packed {
    logic valid;
    logic [FcWidth-1:0] data;
  } fc_byte_t;

  typedef struct packed {
    logic [CrossingWidth-1:0] crossing;
    logic [PeriodWidth-1:0]   period;
  } snap_t;

  typedef struct packed {
    logic fc_corrected;
    logic fc_uncorrectable;
    logic fc_unassigned;
    logic fc_replaced;
    logic fc_prelock;
  } timing_events_t;

  grid_t grid_d;
  grid_t grid_q;
  numbers_t numbers_d;
  numbers_t numbers_q;
  fc_byte_t held_d;
  fc_byte_t held_q;
  fc_byte_t last_d;
  fc_byte_t last_q;
  cmd_t cmd_d;
  cmd_t cmd_q;
  snap_t snap_d;
  snap_t snap_q;
  timing_events_t events_d;
  timing_events_t events_q;
  logic [NumTmr-1:0] mismatch;

  logic grid_running;
  logic lock_now;
  logic in_slot;
  logic slot_start;
  logic slot_end;
  logic [CodeWidth-1:0] code;
  logic corrected;
  logic uncorrectable;
  logic command;
  logic crossing_reset;
  logic period_reset;
  logic wrap;

  // The grid takes no lock while a recovery holds it in reset, so a byte in those cycles
  // counts as before lock. The voted reset lines are flop outputs and safe to read as data.
  bz_rst_vote u_grid_vote (
      .rst_ni(grid_rst_ni),
      .rst_no(grid_running)
  );

  // lock and phase
  assign lock_now = !grid_q.locked && fe_valid_i && fe_first_i;
  assign in_slot = grid_q.locked || (lock_now && grid_running);
  assign slot_start = grid_q.locked && (grid_q.phase == '0);
  assign slot_end = grid_q.locked && (grid_q.phase == LastPhase);

  assign grid_d.locked = 1'b1;
  assign grid_d.phase = lock_now ? PhaseWidth'(1) : grid_q.phase + 1'b1;

  bz_tmr_reg #(
      .T(grid_t),
      .ResetValue('0)
  ) u_grid (
      .clk_i,
      .rst_ni    (grid_rst_ni),
      .en_i      (in_slot),
      .d_i       (grid_d),
      .q_o       (grid_q),
      .mismatch_o(mismatch[0])
  );

  // fast-command bytes of the current slot, triplicated rather than parity-protected so that
  // an upset is repaired instead of costing the command or adding to its hamming errors
  assign held_d.valid = !slot_end;
  assign held_d.data  = fc_data_i;

  bz_tmr_reg #(
      .T(fc_byte_t),
      .ResetValue('0)
  ) u_held (
      .clk_i,
      .rst_ni    (grid_rst_ni),
      .en_i      (slot_end || (in_slot && fc_valid_i)),
      .d_i       (held_d),
      .q_o       (held_q),
      .mismatch_o(mismatch[1])
  );

  // last byte of the slot, decoded in the next phase 0
  assign last_d = fc_valid_i ? fc_byte_t'{valid: 1'b1, data: fc_data_i} : held_q;

  bz_tmr_reg #(
      .T(fc_byte_t),
      .ResetValue('0)
  ) u_last (
      .clk_i,
      .rst_ni    (grid_rst_ni),
      .en_i      (slot_end),
      .d_i       (last_d),
      .q_o       (last_q),
      .mismatch_o(mismatch[2])
  );

  // decode
  bz_fc_decode u_decode (
      .codeword_i     (last_q.data),
      .code_o         (code),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  assign command = slot_start && last_q.valid && !uncorrectable;
  assign crossing_reset = command && (code == FcCrossingReset);
  assign period_reset = command && (code == FcPeriodReset);

  always_comb begin
    cmd_d = '0;
    cmd_d.accept = command && (code == FcAccept);
    cmd_d.link_reset = command && (code == FcLinkReset);
    cmd_d.cal_pulse = command && (code == FcCalPulse);
    cmd_d.snapshot = command && (code == FcSnapshot);
    cmd_d.crossing_reset = crossing_reset;
    cmd_d.period_reset = period_reset;
  end

  bz_tmr_reg #(
      .T(cmd_t),
      .ResetValue('0)
  ) u_cmd (
      .clk_i,
      .rst_ni    (grid_rst_ni),
      .en_i      (1'b1),
      .d_i       (cmd_d),
      .q_o       (cmd_q),
      .mismatch_o(mismatch[3])
  );

  // slot numbers, updated at the end of phase 0
  // a crossing number left above a lowered PERIOD_LEN wraps at once instead of running to 4095
  assign wrap = numbers_q.crossing >= cfg_i.period_len;

  always_comb begin
    numbers_d.index = numbers_q.index + 1'b1;
    numbers_d.count = (numbers_q.count == CountLimit) ? CountLimit : numbers_q.count + 1'b1;
    numbers_d.crossing = (crossing_reset || wrap) ? '0 : numbers_q.crossing + 1'b1;
    numbers_d.period = numbers_q.period;
    if (period_reset) begin
      numbers_d.period = '0;
    end else if (wrap) begin
      numbers_d.period = numbers_q.period + 1'b1;
    end
    if (lock_now) begin
      numbers_d = '0;
    end
  end

  bz_tmr_reg #(
      .T(numbers_t),
      .ResetValue('0)
  ) u_numbers (
      .clk_i,
      .rst_ni    (grid_rst_ni),
      .en_i      (slot_start || lock_now),
      .d_i       (numbers_d),
      .q_o       (numbers_q),
      .mismatch_o(mismatch[4])
  );

  // counter snapshot, taken in phase 1 of the slot
  assign snap_d.crossing = numbers_q.crossing;
  assign snap_d.period   = numbers_q.period;

  bz_tmr_reg #(
      .T(snap_t),
      .ResetValue('0)
  ) u_snap (
      .clk_i,
      .rst_ni,
      .en_i      (cmd_q.snapshot),
      .d_i       (snap_d),
      .q_o       (snap_q),
      .mismatch_o(mismatch[5])
  );

  // events
  assign events_d.fc_corrected = slot_start && last_q.valid && corrected;
  assign events_d.fc_uncorrectable = slot_start && last_q.valid && uncorrectable;
  assign events_d.fc_unassigned = command && (code > CodeWidth'(FcSnapshot));
  assign events_d.fc_replaced = in_slot && fc_valid_i && held_q.valid;
  assign events_d.fc_prelock = !in_slot && fc_valid_i;

  // The events stay out of a grid recovery, so the bytes of its reset cycles count as before
  // lock and the events of the cycle before it are not lost.
  bz_tmr_reg #(
      .T(timing_events_t),
      .ResetValue('0)
  ) u_events (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (events_d),
      .q_o       (events_q),
      .mismatch_o(mismatch[6])
  );

  // outputs
  always_comb begin
    slot_o = '0;
    slot_o.locked = grid_q.locked;
    slot_o.phase = grid_q.phase;
    slot_o.index = numbers_q.index;
    slot_o.count = numbers_q.count;
    slot_o.crossing = numbers_q.crossing;
    slot_o.period = numbers_q.period;
  end

  // the pad takes the voted command flops, so one upset copy never fires a calibration pulse
  assign cmd_o = cmd_q;
  assign cal_pulse_o = cmd_q.cal_pulse;
  assign snap_crossing_o = snap_q.crossing;
  assign snap_period_o = snap_q.period;

  always_comb begin
    events_o = '0;
    events_o.fc_corrected = events_q.fc_corrected;
    events_o.fc_uncorrectable = events_q.fc_uncorrectable;
    events_o.fc_unassigned = events_q.fc_unassigned;
    events_o.fc_replaced = events_q.fc_replaced;
    events_o.fc_prelock = events_q.fc_prelock;
    // counted with the pulse itself, so a recovery that drops a command drops its count too
    events_o.link_reset = cmd_q.link_reset;
    events_o.accept = cmd_q.accept;
    events_o.tmr_mismatch = |mismatch;
  end

`ifndef SYNTHESIS
  logic assert_rst_n;

  bz_rst_vote u_assert_rst (
      .rst_ni,
      .rst_no(assert_rst_n)
  );

  // verible splits system calls inside properties, so this block keeps its own layout
  // verilog_format: off

  // grid
  a_locked_stays :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      grid_q.locked |=> grid_q.locked);

  a_lock_in_phase_1 :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      $rose(grid_q.locked) |-> grid_q.phase == PhaseWidth'(1));

  a_phase_step :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      grid_q.locked |=> grid_q.phase == $past(grid_q.phase) + 1'b1);

  // slot numbers move only into phase 1
  a_numbers_hold :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      grid_q.locked && $past(grid_q.locked) && grid_q.phase != PhaseWidth'(1)
      |-> $stable(numbers_q));

  a_index_step :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      grid_q.locked && $past(grid_q.locked) && grid_q.phase == PhaseWidth'(1)
      |-> numbers_q.index == $past(numbers_q.index) + 1'b1);

  a_count_limit :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      numbers_q.count <= CountLimit);

  a_crossing_step :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      grid_q.locked && $past(grid_q.locked) && grid_q.phase == PhaseWidth'(1)
      |-> numbers_q.crossing == '0 || numbers_q.crossing == $past(numbers_q.crossing) + 1'b1);

  // command pulses
  a_cmd_phase :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      (|cmd_q) |-> grid_q.locked && grid_q.phase == PhaseWidth'(1));

  a_cmd_onehot :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      $onehot0(cmd_q));

  a_no_prelock_bytes :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      !grid_q.locked |-> !held_q.valid && !last_q.valid);

  a_held_cleared :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      slot_end |=> !held_q.valid);

  // counter resets pulse with the numbers they set
  a_crossing_reset_number :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      cmd_q.crossing_reset |-> numbers_q.crossing == '0);

  a_period_reset_number :
  assert property (@(posedge clk_i) disable iff (!grid_running)
      cmd_q.period_reset |-> numbers_q.period == '0);

  // no lock and no byte taken while the grid is held in reset
  a_no_lock_in_reset :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      !grid_running |-> !in_slot);

  // the snapshot survives a grid recovery and moves only on its command
  a_snapshot_held :
  assert property (@(posedge clk_i) disable iff (!assert_rst_n)
      !$past(cmd_q.snapshot) |-> $stable(snap_q));

  // verilog_format: on
`endif

endmodule
