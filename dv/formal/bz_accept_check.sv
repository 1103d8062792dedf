module bz_accept_check
  import bz_pkg::*;
(
    input logic                                              clk_i,
    input logic [                 2:0]                       rst_ni,
    input logic [                 2:0]                       readout_rst_ni,
    input logic                                              accept_i,
    input logic [  SlotCountWidth-1:0]                       count_i,
    input logic [    LatencyWidth-1:0]                       latency_i,
    input logic                                              copy_valid_o,
    input logic [DerandIndexWidth-1:0]                       copy_entry_o,
    input logic                                              copy_done_i,
    input logic [DerandIndexWidth-1:0]                       copy_done_entry_i,
    input logic                                              copy_cut_i,
    input logic                                              head_valid_o,
    input logic [EventNumberWidth-1:0]                       head_event_o,
    input logic [  DropCountWidth-1:0]                       head_drops_o,
    input logic                                              pop_i,
    input logic                                              free_i,
    input logic                                              record_done_i,
    input logic                                              throttle_o,
    input logic                                              held_o,
    input logic                                              dropped_o,
    input logic                                              lost_o,
    input logic [DerandIndexWidth-1:0]                       write_pointer_i,
    input logic [DerandIndexWidth-1:0]                       read_pointer_i,
    input logic [  DerandIndexWidth:0]                       used_i,
    input logic                                              full_i,
    input logic [EventNumberWidth-1:0]                       event_number_i,
    input logic                                              recovering_i,
    input logic [       OwedWidth-1:0]                       owed_i,
    input logic [       OwedWidth-1:0]                       lost_queue_i,
    input logic [   DerandEntries-1:0]                       pending_i,
    input logic [   DerandEntries-1:0]                       ready_i,
    input logic [   DerandEntries-1:0]                       nodata_i,
    input logic [   DerandEntries-1:0][EventNumberWidth-1:0] events_i,
    input logic [   DerandEntries-1:0][  DropCountWidth-1:0] drops_i
);

  localparam int unsigned UsedWidth = DerandIndexWidth + 1;
  localparam logic [DropCountWidth-1:0] DropLimit = '1;
  localparam int unsigned RunWidth = 3;
  // records one entry owes at most, its own and one per drop
  localparam int unsigned EntryRecords = int'(DropLimit) + 1;

  logic reset_n;
  logic scope_live;
  logic scope_n;

  // reference model
  logic [UsedWidth-1:0] used_q;
  logic [EventNumberWidth-1:0] accepts_q;
  logic [EventNumberWidth-1:0] expected_q;
  logic [DerandIndexWidth-1:0] write_pointer_q;
  logic [DerandIndexWidth-1:0] read_pointer_q;
  logic [EventNumberWidth-1:0] head_lost_q;
  logic [DerandEntries-1:0][EventNumberWidth-1:0] lost_q;
  logic [DropCountWidth-1:0] run_q;
  logic saturated_q;
  logic busy_q;
  logic [DerandEntries-1:0] awaiting_q;
  logic [DerandEntries-1:0] nodata_q;

  // records owed, and what the serializer has left of the entry it took
  logic [OwedWidth-1:0] owed_q;
  logic [OwedWidth-1:0] remain_q;
  logic [OwedWidth-1:0] remain_after;
  logic recovering_q;
  logic [RunWidth-1:0] reset_run_q;
  logic [OwedWidth-1:0] queue_q;
  logic restart;
  logic [OwedWidth-1:0] arrivals;
  logic emit;

  logic full;
  logic allocate;
  logic drop;
  logic lost;
  logic nodata;
  logic [EventNumberWidth-1:0] skipped;

  // descriptor queue as the model sees it
  logic [UsedWidth-1:0] pending_count;
  logic [DerandIndexWidth-1:0] youngest;
  logic [DerandIndexWidth-1:0] popped;
  logic [DerandEntries-1:0] pending_expected;
  logic [EventNumberWidth-1:0] head_gap;
  logic [DerandEntries-1:0][EventNumberWidth-1:0] gap;
  logic [DerandEntries-1:0] gap_allowed;
  logic [DerandEntries-1:0] gap_expected;

  assign reset_n = &rst_ni;
  assign scope_live = (readout_rst_ni[0] & readout_rst_ni[1]) |
      (readout_rst_ni[0] & readout_rst_ni[2]) | (readout_rst_ni[1] & readout_rst_ni[2]);
  assign scope_n = reset_n && scope_live;

  // the readout's reset empties the derandomizer at once
  assign full = scope_live && used_q == UsedWidth'(DerandEntries);
  assign allocate = accept_i && !full;
  assign drop = accept_i && full;
  assign lost = drop && run_q == DropLimit;
  assign nodata = 32'(latency_i) > 32'(count_i);
  assign skipped = head_event_o - expected_q;

  assign remain_after = remain_q - OwedWidth'(record_done_i);
  assign restart = recovering_q && scope_live;
  assign arrivals = (restart ? owed_i : '0) + OwedWidth'(lost);
  assign emit = queue_q != '0 || arrivals != '0;

  // The readout scope of the model restarts in the readout's reset. The expected event
  // number follows the accepts there, since they take their numbers.
  always_ff @(posedge clk_i or negedge reset_n) begin
    if (!reset_n) begin
      used_q          <= '0;
      accepts_q       <= '0;
      expected_q      <= '0;
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      head_lost_q     <= '0;
      lost_q          <= '0;
      run_q           <= '0;
      saturated_q     <= 1'b0;
      busy_q          <= 1'b0;
      awaiting_q      <= '0;
      nodata_q        <= '0;
      remain_q        <= '0;
      owed_q          <= '0;
      recovering_q    <= 1'b0;
      reset_run_q     <= '0;
      queue_q         <= '0;
    end else begin
      if (accept_i) accepts_q <= accepts_q + EventNumberWidth'(1);

      recovering_q <= !scope_live;
      owed_q <= (restart ? '0 : owed_q) + OwedWidth'(allocate) + OwedWidth'(drop && !lost) -
          OwedWidth'(record_done_i);
      if (scope_live) begin
        reset_run_q <= '0;
      end else if (reset_run_q != '1) begin
        reset_run_q <= reset_run_q + RunWidth'(1);
      end
      queue_q <= queue_q + arrivals - OwedWidth'(emit);

      if (!scope_live) begin
        used_q          <= '0;
        expected_q      <= accepts_q + EventNumberWidth'(accept_i);
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        head_lost_q     <= '0;
        lost_q          <= '0;
        run_q           <= '0;
        saturated_q     <= 1'b0;
        busy_q          <= 1'b0;
        awaiting_q      <= '0;
        nodata_q        <= '0;
        remain_q        <= '0;
      end else begin
        used_q <= used_q + UsedWidth'(allocate) - UsedWidth'(free_i);

        if (allocate) begin
          run_q <= '0;
        end else if (drop && !lost) begin
          run_q <= run_q + DropCountWidth'(1);
        end

        // lost events sit after the youngest entry and its empty records
        if (allocate) begin
          write_pointer_q <= write_pointer_q + DerandIndexWidth'(1);
          lost_q[write_pointer_q] <= '0;
          nodata_q[write_pointer_q] <= nodata;
        end else if (lost) begin
          lost_q[write_pointer_q-DerandIndexWidth'(1)] <=
              lost_q[write_pointer_q-DerandIndexWidth'(1)] + EventNumberWidth'(1);
        end

        // a record and its empty records leave together in this model
        if (pop_i) begin
          read_pointer_q <= read_pointer_q + DerandIndexWidth'(1);
          expected_q <= head_event_o + EventNumberWidth'(1) + EventNumberWidth'(head_drops_o);
          saturated_q <= head_drops_o == DropLimit;
          head_lost_q <= lost_q[read_pointer_q];
          remain_q <= remain_after + OwedWidth'(head_drops_o) + OwedWidth'(1);
        end else begin
          remain_q <= remain_after;
        end

        if (pop_i) begin
          busy_q <= 1'b1;
        end else if (free_i) begin
          busy_q <= 1'b0;
        end

        for (int e = 0; e < DerandEntries; e++) begin
          if (copy_valid_o && copy_entry_o == DerandIndexWidth'(e)) begin
            awaiting_q[e] <= 1'b1;
          end else if (copy_done_i && copy_done_entry_i == DerandIndexWidth'(e)) begin
            awaiting_q[e] <= 1'b0;
            if (copy_cut_i) nodata_q[e] <= 1'b1;
          end
        end
      end
    end
  end

  // the entries from the read pointer on are pending, the popped one is still in use
  assign pending_count = used_q - UsedWidth'(busy_q);
  assign youngest = write_pointer_i - DerandIndexWidth'(1);
  assign popped = read_pointer_i - DerandIndexWidth'(1);

  for (genvar e = 0; e < DerandEntries; e++) begin : g_entry
    logic [DerandIndexWidth-1:0] distance;

    assign distance = DerandIndexWidth'(e) - read_pointer_i;
    assign pending_expected[e] = UsedWidth'(distance) < pending_count;
  end

  // Event numbers follow each other through every record and empty record, except for
  // the lost events after an entry whose drop count is saturated.
  assign head_gap = (pending_count != '0) ? head_event_o - expected_q : accepts_q - expected_q;

  for (genvar e = 0; e < DerandEntries; e++) begin : g_gap
    localparam logic [DerandIndexWidth-1:0] Next = DerandIndexWidth'(e + 1);
    logic [EventNumberWidth-1:0] last;
    logic [EventNumberWidth-1:0] following;

    assign last = events_i[e] + EventNumberWidth'(drops_i[e]);
    assign following = (DerandIndexWidth'(e) == youngest) ? accepts_q : events_i[Next];
    assign gap[e] = pending_i[e] ? following - last - EventNumberWidth'(1) : '0;
    assign gap_allowed[e] = gap[e] == '0 || drops_i[e] == DropLimit;
    assign gap_expected[e] = gap[e] == (pending_i[e] ? lost_q[e] : '0);
  end

  // derandomizer copies and serializer records, assumed
  m_copy_done :
  assume property (@(posedge clk_i) disable iff (!reset_n)
                   !copy_done_i || (scope_live && awaiting_q[copy_done_entry_i]));

  m_copy_cut :
  assume property (@(posedge clk_i) disable iff (!reset_n) !copy_cut_i || copy_done_i);

  m_pop :
  assume property (@(posedge clk_i) disable iff (!reset_n)
                   !pop_i || (scope_live && head_valid_o && (!busy_q || free_i) &&
                              remain_after == '0));

  m_free :
  assume property (@(posedge clk_i) disable iff (!reset_n) !free_i || (scope_live && busy_q));

  m_record_done :
  assume property (@(posedge clk_i) disable iff (!reset_n)
                   !record_done_i || (scope_live && remain_q != '0));

  // a readout recovery holds the scope in reset for at most four cycles
  m_recovery_length :
  assume property (@(posedge clk_i) disable iff (!reset_n)
                   scope_live || reset_run_q < RunWidth'(RecoveryCycles));

  // occupancy and the decision
  a_throttle :
  assert property (@(posedge clk_i) disable iff (!scope_n) throttle_o == full);

  a_held :
  assert property (@(posedge clk_i) disable iff (!scope_n) held_o == (used_q != '0));

  a_dropped :
  assert property (@(posedge clk_i) disable iff (!scope_n) dropped_o == drop);

  a_copy :
  assert property (@(posedge clk_i) disable iff (!scope_n) copy_valid_o == (allocate && !nodata));

  a_copy_idle :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   !allocate || (!pending_i[write_pointer_i] &&
                                 !awaiting_q[write_pointer_i] &&
                                 !(busy_q && write_pointer_i == popped)));

  // records in order, each skipping exactly the lost events before it
  a_record_order :
  assert property (@(posedge clk_i) disable iff (!scope_n) !pop_i || skipped == head_lost_q);

  // queue state against the model
  a_used :
  assert property (@(posedge clk_i) disable iff (!scope_n) used_i == used_q && full_i == full);

  a_used_range :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   used_q <= UsedWidth'(DerandEntries) && (!busy_q || used_q != '0));

  a_event_number :
  assert property (@(posedge clk_i) disable iff (!reset_n) event_number_i == accepts_q);

  a_pending :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   pending_i == pending_expected &&
                   write_pointer_i == read_pointer_i + DerandIndexWidth'(pending_count));

  a_ready :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   awaiting_q == (pending_i & ~ready_i) && (nodata_i & pending_i & ~ready_i) == '0);

  a_nodata :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   (pending_i & (nodata_i ^ nodata_q)) == '0);

  a_youngest_drops :
  assert property (@(posedge clk_i) disable iff (!scope_n) drops_i[youngest] == run_q);

  a_chain :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   gap_allowed == '1 && gap_expected == '1 && head_gap == head_lost_q &&
                   (head_gap == '0 || saturated_q));

  a_pointers :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   write_pointer_i == write_pointer_q && read_pointer_i == read_pointer_q);

  // Records owed: accepts that took an entry or counted a drop, less trailers sent,
  // handed to the lost queue in the first cycle after a readout recovery. That they equal
  // the records the entries and the serializer still hold is checked in simulation by
  // bz_readout, because the sum over the entries keeps the induction from finishing.
  a_recovering :
  assert property (@(posedge clk_i) disable iff (!reset_n) recovering_i == recovering_q);

  a_owed :
  assert property (@(posedge clk_i) disable iff (!reset_n) owed_i == owed_q);

  a_restart_empty :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   !restart || (remain_q == '0 && used_q == '0 && !busy_q));

  a_run_range :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   reset_run_q <= RunWidth'(RecoveryCycles) &&
                   (scope_live || recovering_q || reset_run_q == '0));

  a_remain_range :
  assert property (@(posedge clk_i) disable iff (!reset_n) remain_q <= OwedWidth'(EntryRecords));

  // lost records: one per cycle until the queue is empty, none dropped
  a_lost_queue :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   lost_queue_i == queue_q && lost_o == emit);

endmodule

bind bz_accept_ctrl bz_accept_check u_accept_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .readout_rst_ni(readout_rst_ni),
    .accept_i(accept_i),
    .count_i(count_i),
    .latency_i(latency_i),
    .copy_valid_o(copy_valid_o),
    .copy_entry_o(copy_entry_o),
    .copy_done_i(copy_done_i),
    .copy_done_entry_i(copy_done_entry_i),
    .copy_cut_i(copy_cut_i),
    .head_valid_o(head_valid_o),
    .head_event_o(head_event_o),
    .head_drops_o(head_drops_o),
    .pop_i(pop_i),
    .free_i(free_i),
    .record_done_i(record_done_i),
    .throttle_o(throttle_o),
    .held_o(held_o),
    .dropped_o(dropped_o),
    .lost_o(lost_o),
    .write_pointer_i(queue_q.write_pointer),
    .read_pointer_i(queue_q.read_pointer),
    .used_i(queue_q.used),
    .full_i(queue_q.full),
    .event_number_i(event_number_q),
    .recovering_i(owed_q.recovering),
    .owed_i(owed_q.count),
    .lost_queue_i(lost_q),
    .pending_i({
      descriptor_q[7].pending,
      descriptor_q[6].pending,
      descriptor_q[5].pending,
      descriptor_q[4].pending,
      descriptor_q[3].pending,
      descriptor_q[2].pending,
      descriptor_q[1].pending,
      descriptor_q[0].pending
    }),
    .ready_i({
      descriptor_q[7].ready,
      descriptor_q[6].ready,
      descriptor_q[5].ready,
      descriptor_q[4].ready,
      descriptor_q[3].ready,
      descriptor_q[2].ready,
      descriptor_q[1].ready,
      descriptor_q[0].ready
    }),
    .nodata_i({
      descriptor_q[7].nodata,
      descriptor_q[6].nodata,
      descriptor_q[5].nodata,
      descriptor_q[4].nodata,
      descriptor_q[3].nodata,
      descriptor_q[2].nodata,
      descriptor_q[1].nodata,
      descriptor_q[0].nodata
    }),
    .events_i({
      descriptor_q[7].event_number,
      descriptor_q[6].event_number,
      descriptor_q[5].event_number,
      descriptor_q[4].event_number,
      descriptor_q[3].event_number,
      descriptor_q[2].event_number,
      descriptor_q[1].event_number,
      descriptor_q[0].event_number
    }),
    .drops_i({
      descriptor_q[7].drops,
      descriptor_q[6].drops,
      descriptor_q[5].drops,
      descriptor_q[4].drops,
      descriptor_q[3].drops,
      descriptor_q[2].drops,
      descriptor_q[1].drops,
      descriptor_q[0].drops
    })
);
