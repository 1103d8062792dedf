module bz_weight_store
  import bz_pkg::*;
#(
    parameter type ws_req_t = bz_ws_req_t,
    parameter type ws_rsp_t = bz_ws_rsp_t,
    parameter type ws_status_t = bz_ws_status_t,
    parameter type param_hit_t = bz_param_hit_t,
    parameter type param_wr_t = bz_param_wr_t,
    parameter int unsigned QueueDepth = 8
) (
    input  logic             clk_i,
    input  logic       [2:0] rst_ni,
    // only the run state is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_cfg_t          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ws_req_t          ws_req_i,
    output ws_rsp_t          ws_rsp_o,
    output ws_status_t       status_o,
    input  param_hit_t       param_hit_i,
    output param_wr_t        param_wr_o,
    output bz_events_t       events_o
);

  localparam int unsigned AddrWidth = ParamAddrWidth;
  localparam int unsigned DataWidth = ParamDataWidth;
  localparam int unsigned CodeWidth = GoldenCodeWidth;
  localparam int unsigned RamAddrWidth = $clog2(GoldenWords);
  localparam int unsigned LastAddr = ParamWords - 1;
  localparam int unsigned SlowLimit = ScrubBudget;
  localparam int unsigned ScrubLimit = ScrubBudget - ScrubReserve;
  localparam int unsigned BudgetWidth = $clog2(ScrubBudget + 1);
  localparam int unsigned IndexWidth = $clog2(QueueDepth);
  localparam int unsigned MarkGroupSize = 64;
  localparam int unsigned MarkGroups = (ParamWords + MarkGroupSize - 1) / MarkGroupSize;
  localparam int unsigned OffsetWidth = $clog2(MarkGroupSize);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [BudgetWidth-1:0] budget_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [QueueDepth-1:0] entry_mask_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [MarkGroups-1:0] group_mask_t;

  typedef enum logic [2:0] {
    OpSweep,
    OpScrub,
    OpReadback,
    OpLoad,
    OpWriteBack
  } op_e;

  typedef struct packed {
    logic req;
    logic we;
    op_e  kind;
  } port_ctrl_t;

  typedef struct packed {
    addr_t addr;
    code_t wdata;
  } port_data_t;

  typedef struct packed {
    logic  valid;
    logic  blocked;
    op_e   kind;
    addr_t addr;
  } read_stage_t;

  typedef struct packed {
    logic  valid;
    logic  blocked;
    logic  stale;
    op_e   kind;
    addr_t addr;
  } decode_stage_t;

  typedef struct packed {
    logic  valid;
    addr_t addr;
    data_t data;
  } word_slot_t;

  typedef struct packed {
    logic  valid;
    addr_t addr;
  } addr_slot_t;

  typedef struct packed {
    logic  valid;
    logic  load;
    addr_t addr;
  } entry_t;

  typedef entry_t [QueueDepth-1:0] queue_t;

  typedef struct packed {
    logic  valid;
    logic  scrub;
    addr_t addr;
  } wr_ctrl_t;

  typedef struct packed {
    data_t data;
    logic  parity;
  } wr_data_t;

  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    logic parity;
  } golden_events_t;

  typedef struct packed {
    logic  valid;
    logic  value;
    addr_t addr;
  } mark_event_t;

  typedef struct packed {
    logic    select;
    logic    value;
    offset_t offset;
  } mark_copy_t;

  typedef struct packed {
    logic  valid;
    logic  known;
    logic  bad;
    addr_t addr;
  } hit_stage_t;

  typedef enum int unsigned {
    TmrPort,
    TmrRead,
    TmrDecode,
    TmrLoad,
    TmrReadback,
    TmrWriteBack,
    TmrQueue,
    TmrSweep,
    TmrBudget,
    TmrBad,
    TmrResponse,
    TmrWrite,
    TmrEvents,
    TmrMarkSet,
    TmrMarkClear,
    TmrHitLookup,
    TmrHitInsert,
    TmrCount
  } tmr_e;

  function automatic logic in_range(input addr_t addr);
    return 32'(addr) < ParamWords;
  endfunction

  function automatic logic in_group(input addr_t addr, input int unsigned group);
    return 32'(addr >> OffsetWidth) == group;
  endfunction

  function automatic index_t first_index(input entry_mask_t mask);
    index_t index;
    index = '0;
    for (int i = QueueDepth - 1; i >= 0; i--) begin
      if (mask[i]) index = index_t'(i);
    end
    return index;
  endfunction

  // the voted reset also clears the port request on the clock, on purpose
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [TmrCount-1:0] mismatch;

  port_ctrl_t port_ctrl_d;
  port_ctrl_t port_ctrl_q;
  port_data_t port_data_d;
  port_data_t port_data_q;
  logic port_error;
  logic ram_req;
  code_t ram_rdata;

  read_stage_t read_d;
  read_stage_t read_q;
  decode_stage_t decode_d;
  decode_stage_t decode_q;
  code_t read_code;
  logic read_code_error;
  word_slot_t load_d;
  word_slot_t load_q;
  addr_slot_t readback_d;
  addr_slot_t readback_q;
  word_slot_t write_back_d;
  word_slot_t write_back_q;
  queue_t queue_d;
  queue_t queue_q;
  addr_t sweep_d;
  addr_t sweep_q;
  budget_t spent_d;
  budget_t spent_q;
  addr_slot_t bad_log_d;
  addr_slot_t bad_log_q;
  ws_rsp_t response_d;
  ws_rsp_t response_q;
  wr_ctrl_t write_ctrl_d;
  wr_ctrl_t write_ctrl_q;
  wr_data_t write_data_d;
  wr_data_t write_data_q;
  logic write_error;
  golden_events_t events_d;
  golden_events_t events_q;
  logic [ParamWords-1:0] bad_q;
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
  hit_stage_t hit_lookup_d;
  hit_stage_t hit_lookup_q;
  hit_stage_t hit_insert_d;
  hit_stage_t hit_insert_q;
  logic hit_bad;

  logic load_req;
  logic readback_req;
  logic readback_outside;
  logic slow_ok;
  logic scrub_ok;
  logic grant_load;
  logic grant_readback;
  logic grant_write_back;
  logic grant_scrub;
  logic grant_sweep;
  logic port_load;
  logic write_back_cancel;
  logic write_back_fill;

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
  logic hit_valid;
  logic hit_take;
  logic load_slot_found;

  data_t write_word;
  code_t write_code;
  data_t read_word;
  logic read_single;
  logic read_double;
  logic read_scrub;
  logic read_stale;
  logic read_good;
  logic read_bad;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // requests from slow control
  assign load_req = ws_req_i.valid && ws_req_i.write && in_range(ws_req_i.addr);
  assign readback_req = ws_req_i.valid && !ws_req_i.write && in_range(ws_req_i.addr);
  assign readback_outside = ws_req_i.valid && !ws_req_i.write && !in_range(ws_req_i.addr);

  // a load of the same word at request, pending or port stage
  function automatic logic load_covers(input addr_t addr);
    return (load_req && ws_req_i.addr == addr) || (load_q.valid && load_q.addr == addr) ||
        (port_load && port_data_q.addr == addr);
  endfunction

  assign port_load = port_ctrl_q.req && port_ctrl_q.kind == OpLoad;

  // budget
  assign slow_ok   = 32'(spent_q) < SlowLimit;
  assign scrub_ok  = 32'(spent_q) < ScrubLimit;

  // Priority queue of eight flop entries, searched in parallel. A report is served in
  // the cycle after it arrives while the budget lasts, so entries pile up only once it
  // is spent, and a report that finds the queue full is dropped and comes again.
  for (genvar i = 0; i < QueueDepth; i++) begin : g_entry
    assign entry_valid[i] = queue_q[i].valid;
    assign load_match[i] = queue_q[i].valid && queue_q[i].addr == ws_req_i.addr;
    assign hit_match[i] = queue_q[i].valid && queue_q[i].addr == hit_insert_q.addr;
    assign pick_any[i] = queue_q[i].valid && !(load_req && load_match[i]);
    assign pick_load[i] = pick_any[i] && queue_q[i].load;
    assign victim_mask[i] = queue_q[i].valid && !queue_q[i].load;
  end

  assign pick_mask = (pick_load != '0) ? pick_load : pick_any;
  assign pick_index = first_index(pick_mask);

  // port arbitration
  assign write_back_cancel = !cfg_i.run || load_covers(write_back_q.addr);
  assign grant_load = load_q.valid && slow_ok;
  assign grant_readback = !grant_load && readback_q.valid && slow_ok;
  assign grant_write_back = !grant_load && !grant_readback && write_back_q.valid &&
      !write_back_cancel && scrub_ok;
  assign grant_scrub = !grant_load && !grant_readback && !grant_write_back &&
      (pick_mask != '0) && scrub_ok;
  assign grant_sweep = !grant_load && !grant_readback && !grant_write_back && !grant_scrub;

  assign write_word = grant_load ? load_q.data : write_back_q.data;

  bz_secded_enc #(
      .DataWidth(DataWidth)
  ) u_encode (
      .data_i(write_word),
      .code_o(write_code)
  );

  always_comb begin
    port_data_d.wdata = write_code;
    if (grant_load) begin
      port_ctrl_d.kind = OpLoad;
      port_data_d.addr = load_q.addr;
    end else if (grant_readback) begin
      port_ctrl_d.kind = OpReadback;
      port_data_d.addr = readback_q.addr;
    end else if (grant_write_back) begin
      port_ctrl_d.kind = OpWriteBack;
      port_data_d.addr = write_back_q.addr;
    end else if (grant_scrub) begin
      port_ctrl_d.kind = OpScrub;
      port_data_d.addr = queue_q[pick_index].addr;
    end else begin
      port_ctrl_d.kind = OpSweep;
      port_data_d.addr = sweep_q;
    end
    port_ctrl_d.we  = grant_load || grant_write_back;
    port_ctrl_d.req = rst_n;
  end

  // The port flops have no asynchronous reset. rst_ni falls just after an edge, so
  // the operation already held completes at the next edge while the request flop
  // loads zero there, and the SRAM never samples a half-reset address or word.
  bz_tmr_reg #(
      .T(port_ctrl_t),
      .ResetValue('0)
  ) u_port_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (3'b111),
      .en_i      (1'b1),
      .d_i       (port_ctrl_d),
      .q_o       (port_ctrl_q),
      .mismatch_o(mismatch[TmrPort])
  );

  bz_par_reg #(
      .Width($bits(port_data_t))
  ) u_port_data (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (port_data_d),
      .q_o    (port_data_q),
      .error_o(port_error)
  );

  // An upset address or word is never sent to the array. A blocked scrub is dropped
  // and a blocked readback answers uncorrectable, so slow control is never left waiting.
  assign ram_req = port_ctrl_q.req && !port_error;

  bz_ram_1p #(
      .Words(GoldenWords),
      .Width(CodeWidth)
  ) u_golden (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (port_ctrl_q.we),
      .addr_i (RamAddrWidth'(port_data_q.addr)),
      .wdata_i(port_data_q.wdata),
      .rdata_o(ram_rdata)
  );

  // read stage
  assign read_d.valid = port_ctrl_q.req && !port_ctrl_q.we;
  assign read_d.blocked = port_error;
  assign read_d.kind = port_ctrl_q.kind;
  assign read_d.addr = port_data_q.addr;

  bz_tmr_reg #(
      .T(read_stage_t),
      .ResetValue('0)
  ) u_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (read_d),
      .q_o       (read_q),
      .mismatch_o(mismatch[TmrRead])
  );

  // The macro output is registered before decoding because its access time leaves too
  // little of the cycle. A read whose codeword register fails parity is discarded.
  bz_par_reg #(
      .Width(CodeWidth)
  ) u_read_code (
      .clk_i  (clk_i),
      .en_i   (read_q.valid),
      .d_i    (ram_rdata),
      .q_o    (read_code),
      .error_o(read_code_error)
  );

  // A read that started before a load of its word was written returns the old word.
  // It may still refresh the working copy, but it must neither write back nor mark.
  assign decode_d.valid = read_q.valid;
  assign decode_d.blocked = read_q.blocked;
  assign decode_d.stale = load_covers(read_q.addr);
  assign decode_d.kind = read_q.kind;
  assign decode_d.addr = read_q.addr;

  bz_tmr_reg #(
      .T(decode_stage_t),
      .ResetValue('0)
  ) u_decode_stage (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (decode_d),
      .q_o       (decode_q),
      .mismatch_o(mismatch[TmrDecode])
  );

  bz_secded_dec #(
      .DataWidth(DataWidth)
  ) u_decode (
      .code_i  (read_code),
      .data_o  (read_word),
      .single_o(read_single),
      .double_o(read_double)
  );

  assign read_scrub = decode_q.valid && !decode_q.blocked && !read_code_error &&
      (decode_q.kind == OpSweep || decode_q.kind == OpScrub);
  assign read_stale = decode_q.stale || load_covers(decode_q.addr);
  assign read_good = read_scrub && !read_double;
  assign read_bad = read_scrub && read_double && !read_stale;

  // pending load and readback
  always_comb begin
    load_d = load_q;
    if (grant_load) load_d.valid = 1'b0;
    if (load_req) begin
      load_d.valid = 1'b1;
      load_d.addr  = ws_req_i.addr;
      load_d.data  = ws_req_i.data;
    end
  end

  always_comb begin
    readback_d = readback_q;
    if (grant_readback) readback_d.valid = 1'b0;
    if (readback_req) begin
      readback_d.valid = 1'b1;
      readback_d.addr  = ws_req_i.addr;
    end
  end

  bz_tmr_reg #(
      .T(word_slot_t),
      .ResetValue('0)
  ) u_load (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (load_d),
      .q_o       (load_q),
      .mismatch_o(mismatch[TmrLoad])
  );

  bz_tmr_reg #(
      .T(addr_slot_t),
      .ResetValue('0)
  ) u_readback (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (readback_d),
      .q_o       (readback_q),
      .mismatch_o(mismatch[TmrReadback])
  );

  // write-back slot
  assign write_back_fill = read_good && read_single && cfg_i.run && !read_stale &&
      !(write_back_q.valid && !grant_write_back && !write_back_cancel);

  always_comb begin
    write_back_d = write_back_q;
    if (grant_write_back || write_back_cancel) write_back_d.valid = 1'b0;
    if (write_back_fill) begin
      write_back_d.valid = 1'b1;
      write_back_d.addr  = decode_q.addr;
      write_back_d.data  = read_word;
    end
  end

  bz_tmr_reg #(
      .T(word_slot_t),
      .ResetValue('0)
  ) u_write_back (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (write_back_d),
      .q_o       (write_back_q),
      .mismatch_o(mismatch[TmrWriteBack])
  );

  // queue insertion, a load may take the place of a parity report
  assign load_slot_found = (load_match != '0) || (entry_valid != '1) || (victim_mask != '0);
  assign hit_valid = param_hit_i.valid && in_range(param_hit_i.addr);
  assign hit_take = hit_insert_q.valid && !hit_bad && (hit_match == '0) &&
      !(load_req && hit_insert_q.addr == ws_req_i.addr);

  always_comb begin
    if (load_match != '0) begin
      load_index = first_index(load_match);
    end else if (entry_valid != '1) begin
      load_index = first_index(~entry_valid);
    end else begin
      load_index = first_index(victim_mask);
    end
    hit_free = ~entry_valid;
    if (load_req) hit_free[load_index] = 1'b0;
    hit_index = first_index(hit_free);
  end

  always_comb begin
    queue_d = queue_q;
    if (grant_scrub) queue_d[pick_index].valid = 1'b0;
    if (hit_take && hit_free != '0) begin
      queue_d[hit_index].valid = 1'b1;
      queue_d[hit_index].load  = 1'b0;
      queue_d[hit_index].addr  = hit_insert_q.addr;
    end
    if (load_req && load_slot_found) begin
      queue_d[load_index].valid = 1'b1;
      queue_d[load_index].load  = 1'b1;
      queue_d[load_index].addr  = ws_req_i.addr;
    end
  end

  bz_tmr_reg #(
      .T(queue_t),
      .ResetValue('0)
  ) u_queue (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(mismatch[TmrQueue])
  );

  // sweep pointer and round budget
  always_comb begin
    sweep_d = sweep_q;
    spent_d = spent_q;
    if (grant_sweep) begin
      sweep_d = (32'(sweep_q) >= LastAddr) ? '0 : sweep_q + 1'b1;
      if (sweep_q == '0) spent_d = '0;
    end else begin
      spent_d = spent_q + 1'b1;
    end
  end

  bz_tmr_reg #(
      .T(addr_t),
      .ResetValue('0)
  ) u_sweep (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (sweep_d),
      .q_o       (sweep_q),
      .mismatch_o(mismatch[TmrSweep])
  );

  bz_tmr_reg #(
      .T(budget_t),
      .ResetValue('0)
  ) u_budget (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (spent_d),
      .q_o       (spent_q),
      .mismatch_o(mismatch[TmrBudget])
  );

  // Marks are plain flops, not triplicated. Every scrub read rewrites its word's
  // mark, so the sweep repairs an upset mark within one round, and a wrong mark
  // only drops or adds one priority scrub.
  //
  // The marks sit in groups of 64, and every group has its own registered copy of the
  // set, clear and lookup requests, decoded to a group select. This keeps the address
  // nets near their loads, at the cost of one cycle on each mark write and two on a
  // parity report. A copy is checked by parity, and a failing copy neither writes its
  // marks nor lets a report through.
  assign mark_set_d = '{valid: read_good || read_bad, value: read_bad, addr: decode_q.addr};
  assign mark_clear_d = '{valid: load_req, addr: ws_req_i.addr};

  bz_tmr_reg #(
      .T(mark_event_t),
      .ResetValue('0)
  ) u_mark_set (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (mark_set_d),
      .q_o       (mark_set_q),
      .mismatch_o(mismatch[TmrMarkSet])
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
      .mismatch_o(mismatch[TmrMarkClear])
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

    (* keep *) always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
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
            select: hit_valid && in_group(param_hit_i.addr, g),
            value: 1'b0,
            offset: param_hit_i.addr[OffsetWidth-1:0]
        };
        parity_q <= {
          ^{hit_valid && in_group(param_hit_i.addr, g), param_hit_i.addr[OffsetWidth-1:0]},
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
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        group_bad_q[g] <= 1'b0;
      end else begin
        group_bad_q[g] <= lookup_error || (lookup_q.select && marks[lookup_q.offset]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= '0;
    end else begin
      for (int g = 0; g < MarkGroups; g++) begin
        for (int i = 0; i < MarkGroupSize; i++) begin
          if (g * MarkGroupSize + i < ParamWords) begin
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

  // Parity reports. The lookup sees the marks as they were two cycles before the
  // report is queued, so the mark writes of those two cycles are forwarded by address.
  always_comb begin
    hit_lookup_d = '{valid: hit_valid, known: 1'b0, bad: 1'b0, addr: param_hit_i.addr};

    hit_insert_d = hit_lookup_q;
    if (mark_set_q.valid && mark_set_q.addr == hit_lookup_q.addr) begin
      hit_insert_d.known = 1'b1;
      hit_insert_d.bad   = mark_set_q.value;
    end
    if (mark_clear_q.valid && mark_clear_q.addr == hit_lookup_q.addr) begin
      hit_insert_d.known = 1'b1;
      hit_insert_d.bad   = 1'b0;
    end

    hit_bad = hit_insert_q.known ? hit_insert_q.bad : (group_bad_q != '0);
    if (mark_set_q.valid && mark_set_q.addr == hit_insert_q.addr) hit_bad = mark_set_q.value;
    if (mark_clear_q.valid && mark_clear_q.addr == hit_insert_q.addr) hit_bad = 1'b0;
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
      .mismatch_o(mismatch[TmrHitLookup])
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
      .mismatch_o(mismatch[TmrHitInsert])
  );

  assign bad_log_d = read_bad ? '{valid: 1'b1, addr: decode_q.addr} : bad_log_q;

  bz_tmr_reg #(
      .T(addr_slot_t),
      .ResetValue('0)
  ) u_bad_log (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (bad_log_d),
      .q_o       (bad_log_q),
      .mismatch_o(mismatch[TmrBad])
  );

  // readback response, an address past the map reads as zero without an array access
  always_comb begin
    response_d = '0;
    if (decode_q.valid && decode_q.kind == OpReadback) begin
      response_d.valid = 1'b1;
      response_d.uncorrectable = read_double || decode_q.blocked;
      response_d.data = read_word;
    end else if (readback_outside) begin
      response_d.valid = 1'b1;
    end
  end

  bz_tmr_reg #(
      .T(ws_rsp_t),
      .ResetValue('0)
  ) u_response (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (response_d),
      .q_o       (response_q),
      .mismatch_o(mismatch[TmrResponse])
  );

  // working copy write
  assign write_ctrl_d.valid  = read_good;
  assign write_ctrl_d.scrub  = read_good && decode_q.kind == OpScrub;
  assign write_ctrl_d.addr   = decode_q.addr;
  assign write_data_d.data   = read_word;
  assign write_data_d.parity = param_parity(decode_q.addr, read_word);

  bz_tmr_reg #(
      .T(wr_ctrl_t),
      .ResetValue('0)
  ) u_write_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (write_ctrl_d),
      .q_o       (write_ctrl_q),
      .mismatch_o(mismatch[TmrWrite])
  );

  bz_par_reg #(
      .Width($bits(wr_data_t))
  ) u_write_data (
      .clk_i  (clk_i),
      .en_i   (read_good),
      .d_i    (write_data_d),
      .q_o    (write_data_q),
      .error_o(write_error)
  );

  // A write whose data register failed parity still goes out. The word then fails its
  // own parity in the bank and is scrubbed at first use, where a dropped write would
  // leave the old word in use with good parity.
  always_comb begin
    param_wr_o = '0;
    param_wr_o.valid = write_ctrl_q.valid;
    param_wr_o.addr = write_ctrl_q.addr;
    param_wr_o.data = write_data_q.data;
    param_wr_o.parity = write_data_q.parity;
  end

  // events
  assign events_d.corrected = read_scrub && read_single;
  assign events_d.uncorrectable = read_bad;
  assign events_d.parity = copy_error != '0 || (write_ctrl_q.valid && write_error);

  bz_tmr_reg #(
      .T(golden_events_t),
      .ResetValue('0)
  ) u_events (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (events_d),
      .q_o       (events_q),
      .mismatch_o(mismatch[TmrEvents])
  );

  always_comb begin
    events_o = '0;
    events_o.golden_corrected = events_q.corrected;
    events_o.golden_uncorrectable = events_q.uncorrectable;
    events_o.parity_hit = events_q.parity;
    events_o.tmr_mismatch = |mismatch;
  end

  // outputs
  assign ws_rsp_o = response_q;

  always_comb begin
    status_o = '0;
    status_o.idle = !(load_q.valid || readback_q.valid || write_back_q.valid ||
                      (entry_valid != '0) || (port_ctrl_q.req && port_ctrl_q.kind != OpSweep) ||
                      (read_q.valid && read_q.kind != OpSweep) ||
                      (decode_q.valid && decode_q.kind != OpSweep) || write_ctrl_q.scrub);
    status_o.bad_valid = bad_log_q.valid;
    status_o.bad_addr = bad_log_q.addr;
  end

`ifndef SYNTHESIS
  // The reset of this unit asserts on a clock edge, so after power-up the first edges
  // run on random state before any reset. Checking starts once a reset has been seen.
  logic reset_seen;
  logic checking;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign checking = rst_n && reset_seen;

  logic [$clog2(ScrubRoundCycles+2)-1:0] round_cycles;
  logic round_started;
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

  // cycles since the sweep last read word 0
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      round_cycles  <= '0;
      round_started <= 1'b0;
    end else if (grant_sweep && sweep_q == '0) begin
      round_cycles  <= '0;
      round_started <= 1'b1;
    end else if (32'(round_cycles) <= ScrubRoundCycles) begin
      round_cycles <= round_cycles + 1'b1;
    end
  end

  a_round_bound :
  assert property (@(posedge clk_i) disable iff (!checking)
                   round_started |-> 32'(round_cycles) < ScrubRoundCycles);

  a_budget_bound :
  assert property (@(posedge clk_i) disable iff (!checking) 32'(spent_q) <= ScrubBudget);

  a_scrub_budget :
  assert property (@(posedge clk_i) disable iff (!checking)
                   (grant_write_back || grant_scrub) |-> 32'(spent_q) < ScrubLimit);

  a_one_operation :
  assert property (@(posedge clk_i) disable iff (!checking) $onehot(
      {grant_load, grant_readback, grant_write_back, grant_scrub, grant_sweep}
  ));

  a_queue_unique :
  assert property (@(posedge clk_i) disable iff (!checking) !queue_duplicate);

  a_load_queued :
  assert property (@(posedge clk_i) disable iff (!checking) load_req |-> load_slot_found);

  a_load_overrun :
  assert property (@(posedge clk_i) disable iff (!checking) load_req |-> !load_q.valid || grant_load);

  a_readback_overrun :
  assert property (@(posedge clk_i) disable iff (!checking)
                   readback_req |-> !readback_q.valid || grant_readback);

  a_write_back_run :
  assert property (@(posedge clk_i) disable iff (!checking) grant_write_back |-> cfg_i.run);

  a_array_write :
  assert property (@(posedge clk_i) disable iff (!checking)
                   (ram_req && port_ctrl_q.we) |->
                   (port_ctrl_q.kind == OpLoad || port_ctrl_q.kind == OpWriteBack));

  a_response_single :
  assert property (@(posedge clk_i) disable iff (!checking)
                   !(readback_outside && decode_q.valid && decode_q.kind == OpReadback));

  // a mark copy that passed parity selects exactly the group of its address
  a_mark_group :
  assert property (@(posedge clk_i) disable iff (!checking)
                   $countones(set_enable) <= 1 && $countones(clear_enable) <= 1);

  cov_golden_corrected :
  cover property (@(posedge clk_i) disable iff (!checking) read_scrub && read_single);

  cov_golden_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!checking) read_scrub && read_double);

  cov_queue_full :
  cover property (@(posedge clk_i) disable iff (!checking) entry_valid == '1);

  cov_load_cancels_write_back :
  cover property (@(posedge clk_i) disable iff (!checking)
                  cfg_i.run && ((write_back_q.valid && load_covers(write_back_q.addr)) ||
                                (read_good && read_single && read_stale)));

  cov_load_cancels_stale_read :
  cover property (@(posedge clk_i) disable iff (!checking)
                  read_scrub && read_stale && (read_double || (read_single && cfg_i.run)));
`endif

endmodule
