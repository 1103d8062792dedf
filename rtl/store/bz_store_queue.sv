module bz_store_queue
  import bz_pkg::*;
#(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned AddrWidth = ParamAddrWidth
) (
    input  logic                 clk_i,
    input  logic [          2:0] rst_ni,
    input  logic                 checking_i,
    input  logic                 enable_i,
    input  logic                 load_req_i,
    input  logic [AddrWidth-1:0] load_addr_i,
    input  logic                 hit_valid_i,
    input  logic [AddrWidth-1:0] hit_addr_i,
    input  logic                 mark_set_valid_i,
    input  logic                 mark_set_value_i,
    input  logic [AddrWidth-1:0] mark_set_addr_i,
    input  logic                 mark_clear_valid_i,
    input  logic [AddrWidth-1:0] mark_clear_addr_i,
    input  logic                 lookup_bad_i,
    input  logic                 grant_scrub_i,
    output logic                 scrub_valid_o,
    output logic [AddrWidth-1:0] scrub_addr_o,
    output logic                 busy_o,
    output logic                 mismatch_o
);

  localparam int unsigned IndexWidth = $clog2(QueueDepth);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [QueueDepth-1:0] entry_mask_t;

  typedef struct packed {
    logic  valid;
    logic  load;
    addr_t addr;
  } entry_t;

  typedef entry_t [QueueDepth-1:0] queue_t;

  typedef struct packed {
    logic  valid;
    logic  known;
    logic  bad;
    addr_t addr;
  } hit_stage_t;

  function automatic index_t first_index(input entry_mask_t mask);
    index_t index;
    index = '0;
    for (int i = QueueDepth - 1; i >= 0; i--) begin
      if (mask[i]) index = index_t'(i);
    end
    return index;
  endfunction

  queue_t queue_d;
  queue_t queue_q;
  hit_stage_t hit_lookup_d;
  hit_stage_t hit_lookup_q;
  hit_stage_t hit_insert_d;
  hit_stage_t hit_insert_q;
  logic hit_bad;
  logic queue_mismatch;
  logic lookup_mismatch;
  logic insert_mismatch;

  entry_mask_t entry_valid;
  entry_mask_t load_match;
  entry_mask_t hit_match;
  entry_mask_t pick_load;
  entry_mask_t pick_any;
  entry_mask_t pick_mask;
  entry_mask_t victim_mask;
  entry_mask_t hit_free;
  index_t pick_index;
  index_t load_index;
  index_t hit_index;
  logic hit_take;
  logic load_slot_found;

  // Priority queue of eight flop entries, searched in parallel. A report is served in
  // the cycle after it arrives while the budget lasts, so entries pile up only once it
  // is spent, and a report that finds the queue full is dropped and comes again.
  for (genvar i = 0; i < QueueDepth; i++) begin : g_entry
    assign entry_valid[i] = queue_q[i].valid;
    assign load_match[i] = queue_q[i].valid && queue_q[i].addr == load_addr_i;
    assign hit_match[i] = queue_q[i].valid && queue_q[i].addr == hit_insert_q.addr;
    assign pick_any[i] = queue_q[i].valid && !(load_req_i && load_match[i]);
    assign pick_load[i] = pick_any[i] && queue_q[i].load;
    assign victim_mask[i] = queue_q[i].valid && !queue_q[i].load;
  end

  assign pick_mask = (pick_load != '0) ? pick_load : pick_any;
  assign pick_index = first_index(pick_mask);

  // queue insertion, a load may take the place of a parity report
  assign load_slot_found = (load_match != '0) || (entry_valid != '1) || (victim_mask != '0);
  assign hit_take = hit_insert_q.valid && !hit_bad && (hit_match == '0) &&
      !(load_req_i && hit_insert_q.addr == load_addr_i);

  always_comb begin
    if (load_match != '0) begin
      load_index = first_index(load_match);
    end else if (entry_valid != '1) begin
      load_index = first_index(~entry_valid);
    end else begin
      load_index = first_index(victim_mask);
    end
    hit_free = ~entry_valid;
    if (load_req_i) hit_free[load_index] = 1'b0;
    hit_index = first_index(hit_free);
  end

  // the queue empties while disabled, so the store goes idle
  always_comb begin
    queue_d = queue_q;
    if (grant_scrub_i) queue_d[pick_index].valid = 1'b0;
    if (hit_take && hit_free != '0) begin
      queue_d[hit_index].valid = 1'b1;
      queue_d[hit_index].load  = 1'b0;
      queue_d[hit_index].addr  = hit_insert_q.addr;
    end
    if (load_req_i && load_slot_found) begin
      queue_d[load_index].valid = 1'b1;
      queue_d[load_index].load  = 1'b1;
      queue_d[load_index].addr  = load_addr_i;
    end
    if (!enable_i) queue_d = '0;
  end

  bz_tmr_reg #(
      .T(queue_t),
      .ResetValue('0)
  ) u_entries (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(queue_mismatch)
  );

  // Parity reports. The lookup sees the marks as they were two cycles before the
  // report is queued, so the mark writes of those two cycles are forwarded by address.
  always_comb begin
    hit_lookup_d = '{valid: hit_valid_i, known: 1'b0, bad: 1'b0, addr: hit_addr_i};

    hit_insert_d = hit_lookup_q;
    if (mark_set_valid_i && mark_set_addr_i == hit_lookup_q.addr) begin
      hit_insert_d.known = 1'b1;
      hit_insert_d.bad   = mark_set_value_i;
    end
    if (mark_clear_valid_i && mark_clear_addr_i == hit_lookup_q.addr) begin
      hit_insert_d.known = 1'b1;
      hit_insert_d.bad   = 1'b0;
    end

    hit_bad = hit_insert_q.known ? hit_insert_q.bad : lookup_bad_i;
    if (mark_set_valid_i && mark_set_addr_i == hit_insert_q.addr) hit_bad = mark_set_value_i;
    if (mark_clear_valid_i && mark_clear_addr_i == hit_insert_q.addr) hit_bad = 1'b0;
  end

  bz_tmr_reg #(
      .T(hit_stage_t),
      .ResetValue('0)
  ) u_hit_lookup (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (hit_lookup_d),
      .q_o       (hit_lookup_q),
      .mismatch_o(lookup_mismatch)
  );

  bz_tmr_reg #(
      .T(hit_stage_t),
      .ResetValue('0)
  ) u_hit_insert (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (hit_insert_d),
      .q_o       (hit_insert_q),
      .mismatch_o(insert_mismatch)
  );

  // outputs
  assign scrub_valid_o = pick_mask != '0;
  assign scrub_addr_o = queue_q[pick_index].addr;
  assign busy_o = entry_valid != '0;
  assign mismatch_o = queue_mismatch || lookup_mismatch || insert_mismatch;

`ifndef SYNTHESIS
  logic queue_duplicate;

  always_comb begin
    queue_duplicate = 1'b0;
    for (int i = 0; i < QueueDepth; i++) begin
      for (int j = i + 1; j < QueueDepth; j++) begin
        if (queue_q[i].valid && queue_q[j].valid && queue_q[i].addr == queue_q[j].addr) begin
          queue_duplicate = 1'b1;
        end
      end
    end
  end

  a_queue_unique :
  assert property (@(posedge clk_i) disable iff (!checking_i) !queue_duplicate);

  a_load_queued :
  assert property (@(posedge clk_i) disable iff (!checking_i) load_req_i |-> load_slot_found);

  cov_queue_full :
  cover property (@(posedge clk_i) disable iff (!checking_i) entry_valid == '1);
`endif

endmodule
