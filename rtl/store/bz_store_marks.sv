module bz_store_marks
  import bz_pkg::*;
#(
    parameter int unsigned Words = ParamWords,
    parameter int unsigned AddrWidth = ParamAddrWidth
) (
    input  logic                 clk_i,
    input  logic [          2:0] rst_ni,
    input  logic                 rst_voted_ni,
    input  logic                 checking_i,
    input  logic                 set_valid_i,
    input  logic                 set_value_i,
    input  logic [AddrWidth-1:0] set_addr_i,
    input  logic                 clear_valid_i,
    input  logic [AddrWidth-1:0] clear_addr_i,
    input  logic                 lookup_valid_i,
    input  logic [AddrWidth-1:0] lookup_addr_i,
    output logic                 set_valid_o,
    output logic                 set_value_o,
    output logic [AddrWidth-1:0] set_addr_o,
    output logic                 clear_valid_o,
    output logic [AddrWidth-1:0] clear_addr_o,
    output logic                 lookup_bad_o,
    output logic                 error_o,
    output logic                 mismatch_o
);

  localparam int unsigned MarkGroupSize = 64;
  localparam int unsigned MarkGroups = (Words + MarkGroupSize - 1) / MarkGroupSize;
  localparam int unsigned OffsetWidth = $clog2(MarkGroupSize);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [MarkGroups-1:0] group_mask_t;

  typedef struct packed {
    logic  valid;
    logic  value;
    addr_t addr;
  } mark_event_t;

  typedef struct packed {
    logic  valid;
    addr_t addr;
  } addr_slot_t;

  typedef struct packed {
    logic    select;
    logic    value;
    offset_t offset;
  } mark_copy_t;

  function automatic logic in_group(input addr_t addr, input int unsigned group);
    return 32'(addr >> OffsetWidth) == group;
  endfunction

  logic [Words-1:0] bad_q;
  logic [MarkGroups*MarkGroupSize-1:0] bad_padded;

  mark_event_t mark_set_d;
  mark_event_t mark_set_q;
  addr_slot_t mark_clear_d;
  addr_slot_t mark_clear_q;
  mark_copy_t [MarkGroups-1:0] set_copy;
  mark_copy_t [MarkGroups-1:0] clear_copy;
  group_mask_t set_enable;
  group_mask_t clear_enable;
  group_mask_t copy_error;
  group_mask_t group_bad_q;
  logic set_mismatch;
  logic clear_mismatch;

  // Marks are plain flops, not triplicated. Every scrub read rewrites its word's
  // mark, so the sweep repairs an upset mark within one round, and a wrong mark
  // only drops or adds one priority scrub.
  //
  // The marks sit in groups of 64, and every group has its own registered copy of the
  // set, clear and lookup requests, decoded to a group select. This keeps the address
  // nets near their loads, at the cost of one cycle on each mark write and two on a
  // parity report. A copy is checked by parity, and a failing copy neither writes its
  // marks nor lets a report through.
  assign mark_set_d = '{valid: set_valid_i, value: set_value_i, addr: set_addr_i};
  assign mark_clear_d = '{valid: clear_valid_i, addr: clear_addr_i};

  // registered mark writes, for the forwarding in the report path
  bz_tmr_reg #(
      .T(mark_event_t),
      .ResetValue('0)
  ) u_mark_set (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (mark_set_d),
      .q_o       (mark_set_q),
      .mismatch_o(set_mismatch)
  );

  bz_tmr_reg #(
      .T(addr_slot_t),
      .ResetValue('0)
  ) u_mark_clear (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (mark_clear_d),
      .q_o       (mark_clear_q),
      .mismatch_o(clear_mismatch)
  );

  assign bad_padded = (MarkGroups * MarkGroupSize)'(bad_q);

  for (genvar g = 0; g < MarkGroups; g++) begin : g_mark_group
    logic [MarkGroupSize-1:0] marks;
    logic set_error;
    logic clear_error;
    logic lookup_error;

    (* keep *) mark_copy_t set_q;
    (* keep *) mark_copy_t clear_q;
    (* keep *) mark_copy_t lookup_q;
    (* keep *) logic [2:0] parity_q;

    (* keep *) always_ff @(posedge clk_i or negedge rst_voted_ni) begin
      if (!rst_voted_ni) begin
        set_q    <= '0;
        clear_q  <= '0;
        lookup_q <= '0;
        parity_q <= '0;
      end else begin
        set_q <= '{
            select: mark_set_d.valid && in_group(mark_set_d.addr, g),
            value: mark_set_d.value,
            offset: mark_set_d.addr[OffsetWidth-1:0]
        };
        clear_q <= '{
            select: mark_clear_d.valid && in_group(mark_clear_d.addr, g),
            value: 1'b0,
            offset: mark_clear_d.addr[OffsetWidth-1:0]
        };
        lookup_q <= '{
            select: lookup_valid_i && in_group(lookup_addr_i, g),
            value: 1'b0,
            offset: lookup_addr_i[OffsetWidth-1:0]
        };
        parity_q <= {
          ^{lookup_valid_i && in_group(lookup_addr_i, g), lookup_addr_i[OffsetWidth-1:0]},
          ^{mark_clear_d.valid && in_group(mark_clear_d.addr, g), mark_clear_d.addr[OffsetWidth-1:0]},
          ^{mark_set_d.valid && in_group(mark_set_d.addr, g), mark_set_d.value,
            mark_set_d.addr[OffsetWidth-1:0]}
        };
      end
    end

    assign set_error = ^{set_q, parity_q[0]};
    assign clear_error = ^{clear_q, parity_q[1]};
    assign lookup_error = ^{lookup_q, parity_q[2]};

    assign set_copy[g] = set_q;
    assign clear_copy[g] = clear_q;
    assign set_enable[g] = set_q.select && !set_error;
    assign clear_enable[g] = clear_q.select && !clear_error;
    assign copy_error[g] = set_error || clear_error || lookup_error;
    assign marks = bad_padded[g*MarkGroupSize+:MarkGroupSize];

    // a failing lookup copy reads as marked, so the report is dropped and comes again
    always_ff @(posedge clk_i or negedge rst_voted_ni) begin
      if (!rst_voted_ni) begin
        group_bad_q[g] <= 1'b0;
      end else begin
        group_bad_q[g] <= lookup_error || (lookup_q.select && marks[lookup_q.offset]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_voted_ni) begin
    if (!rst_voted_ni) begin
      bad_q <= '0;
    end else begin
      // the test of the group's enables only lets simulation skip idle groups, each bit's
      // condition below is the same without it
      for (int g = 0; g < MarkGroups; g++) begin
        if (set_enable[g] || clear_enable[g]) begin
          for (int i = 0; i < MarkGroupSize; i++) begin
            if (g * MarkGroupSize + i < Words) begin
              if (set_enable[g] && set_copy[g].offset == offset_t'(i)) begin
                bad_q[g*MarkGroupSize+i] <= set_copy[g].value;
              end
              if (clear_enable[g] && clear_copy[g].offset == offset_t'(i)) begin
                bad_q[g*MarkGroupSize+i] <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // outputs
  assign set_valid_o = mark_set_q.valid;
  assign set_value_o = mark_set_q.value;
  assign set_addr_o = mark_set_q.addr;
  assign clear_valid_o = mark_clear_q.valid;
  assign clear_addr_o = mark_clear_q.addr;
  assign lookup_bad_o = group_bad_q != '0;
  assign error_o = copy_error != '0;
  assign mismatch_o = set_mismatch || clear_mismatch;

`ifndef SYNTHESIS
  // a mark copy that passed parity selects exactly the group of its address
  a_mark_group :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   $countones(set_enable) <= 1 && $countones(clear_enable) <= 1);
`endif

endmodule
