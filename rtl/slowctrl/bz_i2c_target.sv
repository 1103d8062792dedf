module bz_i2c_target
  import bz_pkg::*;
#(
    parameter type reg_req_t = bz_reg_req_t,
    parameter type reg_rsp_t = bz_reg_rsp_t
) (
    input  logic             clk_i,
    input  logic       [2:0] rst_ni,
    input  logic             scl_i,
    input  logic             sda_i,
    input  logic       [2:0] i2c_addr_i,
    output logic             sda_oe_o,
    output reg_req_t         reg_req_o,
    input  reg_rsp_t         reg_rsp_i,
    output bz_events_t       events_o
);

  localparam int unsigned HistoryDepth = 3;
  localparam int unsigned BitCountWidth = 4;
  localparam logic [BitCountWidth-1:0] BitsPerByte = BitCountWidth'(8);
  localparam logic [RegAddrWidth-1:0] RegParamDataHigh = RegParamData + RegAddrWidth'(1);

  typedef enum logic [2:0] {
    ModeIdle,
    ModeAddress,
    ModePointer,
    ModeWrite,
    ModeRead
  } mode_e;

  typedef enum logic [1:0] {
    AckNone,
    AckTarget,
    AckController
  } ack_e;

  typedef struct packed {
    logic [HistoryDepth-1:0] scl_history;
    logic [HistoryDepth-1:0] sda_history;
    mode_e mode;
    ack_e ack;
    logic [BitCountWidth-1:0] bit_count;
    logic [7:0] shift;
    logic [RegAddrWidth-1:0] pointer;
    logic sda_oe;
    reg_req_t req;
  } target_state_t;

  localparam target_state_t StateReset = '{
      scl_history: '1,
      sda_history: '1,
      mode: ModeIdle,
      ack: AckNone,
      bit_count: '0,
      shift: '0,
      pointer: '0,
      sda_oe: 1'b0,
      req: '0
  };

  // the voted reset also gates the assertions, which Verilator counts as a
  // synchronous use of an asynchronous reset
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET
  logic [1:0] line_sync;
  logic scl;
  logic sda;
  logic scl_mismatch;
  logic sda_mismatch;
  logic state_mismatch;
  target_state_t state_q;
  target_state_t state_d;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // synchronizers and glitch filters
  bz_sync #(
      .Width(2),
      .Stages(2),
      .ResetValue(2'b11)
  ) u_sync (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .d_i({scl_i, sda_i}),
      .q_o(line_sync)
  );

  bz_i2c_filter u_scl_filter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(line_sync[1]),
      .q_o(scl),
      .mismatch_o(scl_mismatch)
  );

  bz_i2c_filter u_sda_filter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_i(line_sync[0]),
      .q_o(sda),
      .mismatch_o(sda_mismatch)
  );

  // bus conditions
  // The SDA edge under test lies between the two oldest history samples, so the
  // decision is three samples late and SCL must be high on both sides of the
  // edge. An SDA change that lands near an SCL falling edge is not a condition.
  logic scl_rise;
  logic scl_fall;
  logic scl_steady_high;
  logic start_seen;
  logic stop_seen;
  logic address_match;

  assign scl_rise = scl && !state_q.scl_history[0];
  assign scl_fall = !scl && state_q.scl_history[0];
  assign scl_steady_high = scl && (&state_q.scl_history);
  assign start_seen = scl_steady_high && state_q.sda_history[2] && !state_q.sda_history[1];
  assign stop_seen = scl_steady_high && !state_q.sda_history[2] && state_q.sda_history[1];
  assign address_match = state_q.shift[7:1] == {I2cAddrBase, i2c_addr_i};

  function automatic logic [RegAddrWidth-1:0] next_pointer(input logic [RegAddrWidth-1:0] pointer);
    return (pointer == RegParamDataHigh) ? RegParamData : pointer + RegAddrWidth'(1);
  endfunction

  // next state
  always_comb begin
    state_d = state_q;
    state_d.scl_history = {state_q.scl_history[HistoryDepth-2:0], scl};
    state_d.sda_history = {state_q.sda_history[HistoryDepth-2:0], sda};
    state_d.req = '0;

    if (reg_rsp_i.valid) begin
      state_d.shift = reg_rsp_i.rdata;
    end

    if (start_seen) begin
      state_d.mode = ModeAddress;
      state_d.ack = AckNone;
      state_d.bit_count = '0;
      state_d.sda_oe = 1'b0;
    end else if (stop_seen) begin
      state_d.mode = ModeIdle;
      state_d.ack = AckNone;
      state_d.sda_oe = 1'b0;
    end else if (state_q.mode != ModeIdle && scl_rise) begin
      case (state_q.ack)
        AckNone: begin
          state_d.shift = {state_q.shift[6:0], sda};
          state_d.bit_count = state_q.bit_count + BitCountWidth'(1);
        end

        // the controller's NACK ends the read, its ACK fetches the next byte
        AckController: begin
          if (sda) begin
            state_d.mode = ModeIdle;
            state_d.ack  = AckNone;
          end else begin
            state_d.req.valid = 1'b1;
            state_d.req.addr  = state_q.pointer;
            state_d.pointer   = next_pointer(state_q.pointer);
          end
        end

        default: ;
      endcase
    end else if (state_q.mode != ModeIdle && scl_fall) begin
      if (state_q.ack != AckNone) begin
        state_d.ack = AckNone;
        state_d.bit_count = '0;
        state_d.sda_oe = (state_q.mode == ModeRead) && !state_q.shift[7];
      end else if (state_q.bit_count == BitsPerByte) begin
        case (state_q.mode)
          ModeAddress: begin
            if (address_match) begin
              state_d.ack = AckTarget;
              state_d.sda_oe = 1'b1;
              if (state_q.shift[0]) begin
                state_d.mode = ModeRead;
                state_d.req.valid = 1'b1;
                state_d.req.addr = state_q.pointer;
                state_d.pointer = next_pointer(state_q.pointer);
              end else begin
                state_d.mode = ModePointer;
              end
            end else begin
              state_d.mode = ModeIdle;
            end
          end

          ModePointer: begin
            state_d.mode = ModeWrite;
            state_d.ack = AckTarget;
            state_d.sda_oe = 1'b1;
            state_d.pointer = state_q.shift;
          end

          ModeWrite: begin
            state_d.ack = AckTarget;
            state_d.sda_oe = 1'b1;
            state_d.req.valid = 1'b1;
            state_d.req.write = 1'b1;
            state_d.req.addr = state_q.pointer;
            state_d.req.wdata = state_q.shift;
            state_d.pointer = next_pointer(state_q.pointer);
          end

          // release the line for the controller's acknowledge
          ModeRead: begin
            state_d.ack = AckController;
            state_d.sda_oe = 1'b0;
          end

          default: ;
        endcase
      end else if (state_q.mode == ModeRead) begin
        state_d.sda_oe = !state_q.shift[7];
      end
    end
  end

  bz_tmr_reg #(
      .T(target_state_t),
      .ResetValue(StateReset)
  ) u_state (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(state_mismatch)
  );

  // outputs
  assign sda_oe_o  = state_q.sda_oe;
  assign reg_req_o = state_q.req;

  always_comb begin
    events_o = '0;
    events_o.tmr_mismatch = scl_mismatch || sda_mismatch || state_mismatch;
  end

  // assertions
`ifndef SYNTHESIS
  no_drive_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n) state_q.mode == ModeIdle |-> !sda_oe_o);

  drive_starts_with_scl_low :
  assert property (@(posedge clk_i) disable iff (!rst_n) $rose(sda_oe_o) |-> !scl);

  bit_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n) state_q.bit_count <= BitsPerByte);

  read_only_in_read_mode :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      reg_req_o.valid && !reg_req_o.write |-> state_q.mode == ModeRead);

  write_only_in_write_mode :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      reg_req_o.valid && reg_req_o.write |-> state_q.mode == ModeWrite);

  response_follows_read :
  assert property (@(posedge clk_i) disable iff (!rst_n) reg_rsp_i.valid |-> $past(
      reg_req_o.valid && !reg_req_o.write
  ));

  response_away_from_scl_edges :
  assert property (@(posedge clk_i) disable iff (!rst_n) reg_rsp_i.valid |-> !scl_rise && !scl_fall);

  conditions_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(start_seen && stop_seen));
`endif

endmodule
