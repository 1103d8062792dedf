module bz_accept_ctrl
  import bz_pkg::*;
(
    input  logic                        clk_i,
    input  logic [                 2:0] rst_ni,
    input  logic [                 2:0] readout_rst_ni,
    input  logic                        accept_i,
    input  logic [  LbRowAddrWidth-1:0] index_i,
    input  logic [  SlotCountWidth-1:0] count_i,
    input  logic [    LatencyWidth-1:0] latency_i,
    output logic                        copy_valid_o,
    output logic [  LbRowAddrWidth-1:0] copy_row_o,
    output logic [DerandIndexWidth-1:0] copy_entry_o,
    input  logic                        copy_done_i,
    input  logic [DerandIndexWidth-1:0] copy_done_entry_i,
    input  logic                        copy_cut_i,
    output logic                        head_valid_o,
    output logic                        head_nodata_o,
    output logic [EventNumberWidth-1:0] head_event_o,
    output logic [  DropCountWidth-1:0] head_drops_o,
    output logic [DerandIndexWidth-1:0] head_entry_o,
    input  logic                        pop_i,
    input  logic                        free_i,
    input  logic                        record_done_i,
    output logic                        throttle_o,
    output logic                        held_o,
    output logic                        dropped_o,
    output logic                        lost_o,
    output logic [   DerandEntries-1:0] entry_ready_o,
    output logic                        mismatch_o
);

  localparam int unsigned UsedWidth = DerandIndexWidth + 1;
  localparam logic [DropCountWidth-1:0] DropLimit = '1;

  typedef struct packed {
    logic pending;
    logic ready;
    logic nodata;
    logic [EventNumberWidth-1:0] event_number;
    logic [DropCountWidth-1:0] drops;
  } descriptor_t;

  typedef struct packed {
    logic [DerandIndexWidth-1:0] write_pointer;
    logic [DerandIndexWidth-1:0] read_pointer;
    logic [UsedWidth-1:0] used;
    logic full;
  } queue_t;

  typedef struct packed {
    logic recovering;
    logic [OwedWidth-1:0] count;
  } owed_t;

  queue_t queue_q;
  queue_t queue_d;
  logic queue_mismatch;

  descriptor_t [DerandEntries-1:0] descriptor_q;
  descriptor_t [DerandEntries-1:0] descriptor_d;
  logic [DerandEntries-1:0] descriptor_mismatch;

  logic [EventNumberWidth-1:0] event_number_q;
  logic event_mismatch;
  owed_t owed_q;
  owed_t owed_d;
  logic owed_mismatch;
  logic [OwedWidth-1:0] lost_q;
  logic [OwedWidth-1:0] lost_d;
  logic lost_mismatch;

  logic allocate;
  logic drop;
  logic drop_lost;
  logic nodata;
  logic [DerandIndexWidth-1:0] youngest;
  logic [UsedWidth-1:0] used_next;
  logic readout_live;
  logic restart;
  logic [OwedWidth-1:0] lost_total;

  // decision, in phase 1 of the accepting slot
  // the count is the accept's own slot number, so L equal to it still reads slot 0
  assign nodata = SlotCountWidth'(latency_i) > count_i;
  assign allocate = accept_i && !queue_q.full;
  assign drop = accept_i && queue_q.full;
  assign youngest = queue_q.write_pointer - DerandIndexWidth'(1);
  assign drop_lost = drop && descriptor_q[youngest].drops == DropLimit;

  assign dropped_o = drop;

  assign copy_valid_o = allocate && !nodata;
  assign copy_row_o = index_i - latency_i;
  assign copy_entry_o = queue_q.write_pointer;

  // pointers and occupancy
  always_comb begin
    used_next = queue_q.used + UsedWidth'(allocate) - UsedWidth'(free_i);

    queue_d = queue_q;
    queue_d.used = used_next;
    queue_d.full = used_next == UsedWidth'(DerandEntries);
    if (allocate) begin
      queue_d.write_pointer = queue_q.write_pointer + DerandIndexWidth'(1);
    end
    if (pop_i) begin
      queue_d.read_pointer = queue_q.read_pointer + DerandIndexWidth'(1);
    end
  end

  bz_tmr_reg #(
      .T(queue_t),
      .ResetValue('0)
  ) u_queue (
      .clk_i,
      .rst_ni    (readout_rst_ni),
      .en_i      (1'b1),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(queue_mismatch)
  );

  // descriptors
  for (genvar e = 0; e < DerandEntries; e++) begin : g_descriptor
    always_comb begin
      descriptor_d[e] = descriptor_q[e];

      if (allocate && queue_q.write_pointer == DerandIndexWidth'(e)) begin
        descriptor_d[e].pending = 1'b1;
        descriptor_d[e].ready = nodata;
        descriptor_d[e].nodata = nodata;
        descriptor_d[e].event_number = event_number_q;
        descriptor_d[e].drops = '0;
      end

      if (drop && youngest == DerandIndexWidth'(e) && !drop_lost) begin
        descriptor_d[e].drops = descriptor_q[e].drops + DropCountWidth'(1);
      end

      // a copy cut off by a grid recovery leaves the entry with a no-data record
      if (copy_done_i && copy_done_entry_i == DerandIndexWidth'(e)) begin
        descriptor_d[e].ready = 1'b1;
        if (copy_cut_i) begin
          descriptor_d[e].nodata = 1'b1;
        end
      end

      if (pop_i && queue_q.read_pointer == DerandIndexWidth'(e)) begin
        descriptor_d[e].pending = 1'b0;
      end
    end

    bz_tmr_reg #(
        .T(descriptor_t),
        .ResetValue('0)
    ) u_descriptor (
        .clk_i,
        .rst_ni    (readout_rst_ni),
        .en_i      (1'b1),
        .d_i       (descriptor_d[e]),
        .q_o       (descriptor_q[e]),
        .mismatch_o(descriptor_mismatch[e])
    );

    assign entry_ready_o[e] = descriptor_q[e].ready;
  end

  // head of the queue
  assign head_entry_o = queue_q.read_pointer;
  assign head_valid_o = descriptor_q[queue_q.read_pointer].pending &&
      descriptor_q[queue_q.read_pointer].ready;
  assign head_nodata_o = descriptor_q[queue_q.read_pointer].nodata;
  assign head_event_o = descriptor_q[queue_q.read_pointer].event_number;
  assign head_drops_o = descriptor_q[queue_q.read_pointer].drops;

  assign throttle_o = queue_q.full;
  assign held_o = queue_q.used != '0;

  // Event number, records owed and lost records. These stay out of the readout recovery,
  // so accepts keep their numbers across it and the records it loses can be counted.
  bz_tmr_reg #(
      .T(logic [EventNumberWidth-1:0]),
      .ResetValue('0)
  ) u_event_number (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (event_number_q + EventNumberWidth'(accept_i)),
      .q_o       (event_number_q),
      .mismatch_o(event_mismatch)
  );

  bz_rst_vote u_readout_vote (
      .rst_ni(readout_rst_ni),
      .rst_no(readout_live)
  );

  // the first cycle after a readout recovery hands the records owed to the lost queue
  assign restart = owed_q.recovering && readout_live;

  always_comb begin
    owed_d.recovering = !readout_live;
    owed_d.count = (restart ? '0 : owed_q.count) + OwedWidth'(allocate) +
        OwedWidth'(drop && !drop_lost) - OwedWidth'(record_done_i);
  end

  bz_tmr_reg #(
      .T(owed_t),
      .ResetValue('0)
  ) u_owed (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (owed_d),
      .q_o       (owed_q),
      .mismatch_o(owed_mismatch)
  );

  // Drops beyond the count share the queue, so two lost records never meet in one
  // cycle. An empty queue passes a lost drop on in its decision cycle.
  assign lost_total = lost_q + (restart ? owed_q.count : '0) + OwedWidth'(drop_lost);
  assign lost_o = lost_q != '0 || (restart && owed_q.count != '0) || drop_lost;
  assign lost_d = lost_total - OwedWidth'(lost_o);

  bz_tmr_reg #(
      .T(logic [OwedWidth-1:0]),
      .ResetValue('0)
  ) u_lost (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (lost_d),
      .q_o       (lost_q),
      .mismatch_o(lost_mismatch)
  );

  assign mismatch_o = queue_mismatch || |descriptor_mismatch || event_mismatch ||
      owed_mismatch || lost_mismatch;

`ifndef SYNTHESIS
  logic reset_n;
  logic scope_n;
  logic [EventNumberWidth-1:0] last_popped_q;
  logic popped_any_q;
  logic [EventNumberWidth-1:0] pop_distance;
  logic [EventNumberWidth-1:0] event_next;
  logic [EventNumberWidth-1:0] event_next_q;
  logic [OwedWidth:0] owed_sum;
  logic [OwedWidth+1:0] books;
  logic [OwedWidth-1:0] records_held;

  // shadow state follows the voted reset, so one false reset copy does not clear it
  bz_rst_vote u_assert_rst (
      .rst_ni(rst_ni),
      .rst_no(reset_n)
  );

  assign scope_n = reset_n && readout_live;
  assign pop_distance = head_event_o - last_popped_q;
  assign owed_sum = {1'b0, restart ? OwedWidth'(0) : owed_q.count} +
      (OwedWidth + 1)'(allocate) + (OwedWidth + 1)'(drop && !drop_lost);
  assign books = (OwedWidth + 2)'(owed_q.count) + (OwedWidth + 2)'(lost_q);
  assign event_next = event_number_q + EventNumberWidth'(1);

  // records owed by the entries not yet taken by the serializer
  always_comb begin
    records_held = '0;
    for (int e = 0; e < DerandEntries; e++) begin
      if (descriptor_q[e].pending) begin
        records_held += OwedWidth'(descriptor_q[e].drops) + OwedWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    event_next_q <= event_next;
  end

  always_ff @(posedge clk_i) begin
    if (!scope_n) begin
      last_popped_q <= '0;
      popped_any_q  <= 1'b0;
    end else if (pop_i) begin
      last_popped_q <= head_event_o;
      popped_any_q  <= 1'b1;
    end
  end

  // no overflow: an allocation finds its entry idle and the count in range
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   allocate |-> queue_q.used < UsedWidth'(DerandEntries) &&
                   !descriptor_q[queue_q.write_pointer].pending);

  a_used_range :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   queue_q.used <= UsedWidth'(DerandEntries));

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!scope_n) free_i |-> queue_q.used != '0);

  // the serializer takes only a visible head
  a_pop_visible :
  assert property (@(posedge clk_i) disable iff (!scope_n) pop_i |-> head_valid_o);

  // drops land on an entry the serializer has not taken yet
  a_drop_pending :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   drop |-> descriptor_q[youngest].pending &&
                   !(pop_i && queue_q.read_pointer == youngest));

  // records in order: every popped event number is later than the one before
  a_records_in_order :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   pop_i && popped_any_q |->
                   pop_distance != '0 && !pop_distance[EventNumberWidth-1]);

  // a cut completes a copy, and only into an entry still waiting for it
  a_cut_done :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   copy_cut_i |-> copy_done_i && descriptor_q[copy_done_entry_i].pending &&
                   !descriptor_q[copy_done_entry_i].ready);

  // records owed never underflow, and nothing of the readout is busy in its reset
  a_owed_underflow :
  assert property (@(posedge clk_i) disable iff (!reset_n) record_done_i |-> owed_sum != '0);

  a_recovery_quiet :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   !readout_live |-> !pop_i && !free_i && !record_done_i && !copy_done_i);

  // the lost queue sends one event in every cycle until it is empty, and never wraps
  a_lost_drain :
  assert property (@(posedge clk_i) disable iff (!reset_n) lost_q != '0 |-> lost_o);

  a_books_range :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   books < (OwedWidth + 2)'(1 << OwedWidth));

  // the event number counts every accept, also in the readout's reset
  a_event_step :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   accept_i |=> event_number_q == event_next_q);

  cov_derand_full_accept :
  cover property (@(posedge clk_i) disable iff (!scope_n)
                  accept_i && queue_q.used == UsedWidth'(DerandEntries));

  cov_drop_count_saturated :
  cover property (@(posedge clk_i) disable iff (!scope_n)
                  drop && descriptor_q[youngest].drops == DropLimit - DropCountWidth'(1));

  cov_restart_owed :
  cover property (@(posedge clk_i) disable iff (!reset_n) restart && owed_q.count != '0);

  cov_accept_in_recovery :
  cover property (@(posedge clk_i) disable iff (!reset_n) accept_i && !readout_live);

  cov_copy_cut :
  cover property (@(posedge clk_i) disable iff (!scope_n) copy_cut_i);
`endif

endmodule
