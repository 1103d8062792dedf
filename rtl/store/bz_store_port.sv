module bz_store_port
  import bz_pkg::*;
#(
    parameter int unsigned AddrWidth = ParamAddrWidth,
    parameter int unsigned DataWidth = ParamDataWidth,
    localparam int unsigned CodeWidth = DataWidth + secded_check_bits(DataWidth)
) (
    input  logic                 clk_i,
    input  logic [          2:0] rst_ni,
    input  logic                 rst_voted_ni,
    input  logic                 hard_rst_ni,
    input  logic                 checking_i,
    input  logic                 enable_i,
    input  logic                 run_i,
    input  logic                 load_req_i,
    input  logic                 readback_req_i,
    input  logic [AddrWidth-1:0] req_addr_i,
    input  logic [DataWidth-1:0] req_data_i,
    input  logic                 scrub_valid_i,
    input  logic [AddrWidth-1:0] scrub_addr_i,
    input  logic [AddrWidth-1:0] sweep_addr_i,
    input  logic                 slow_ok_i,
    input  logic                 scrub_ok_i,
    output logic                 grant_scrub_o,
    output logic                 grant_sweep_o,
    output logic                 grant_write_back_o,
    output logic                 ram_req_o,
    output logic                 ram_we_o,
    output logic [AddrWidth-1:0] ram_addr_o,
    output logic [CodeWidth-1:0] ram_wdata_o,
    input  logic [CodeWidth-1:0] ram_rdata_i,
    output logic                 read_readback_o,
    output logic                 read_priority_o,
    output logic                 read_blocked_o,
    output logic                 read_scrub_o,
    output logic                 read_good_o,
    output logic                 read_bad_o,
    output logic                 read_single_o,
    output logic                 read_double_o,
    output logic [AddrWidth-1:0] read_addr_o,
    output logic [DataWidth-1:0] read_word_o,
    output logic                 busy_o,
    output logic                 take_o,
    output logic                 mismatch_o
);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CodeWidth-1:0] code_t;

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

  typedef enum int unsigned {
    TmrPort,
    TmrRead,
    TmrDecode,
    TmrLoad,
    TmrReadback,
    TmrWriteBack,
    TmrCount
  } tmr_e;

  logic [TmrCount-1:0] mismatch;

  port_ctrl_t port_ctrl_d;
  port_ctrl_t port_ctrl_q;
  port_data_t port_data_d;
  port_data_t port_data_q;
  logic port_error;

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

  logic grant_load;
  logic grant_readback;
  logic grant_write_back;
  logic grant_scrub;
  logic grant_sweep;
  logic port_load;
  logic write_back_cancel;
  logic write_back_held;
  logic write_back_fill;

  data_t write_word;
  code_t write_code;
  data_t read_word;
  logic read_single;
  logic read_double;
  logic read_scrub;
  logic read_stale;
  logic read_good;
  logic read_bad;

  // a load of the same word at pending or port stage, and also at request stage
  function automatic logic load_held(input addr_t addr);
    return (load_q.valid && load_q.addr == addr) || (port_load && port_data_q.addr == addr);
  endfunction

  function automatic logic load_covers(input addr_t addr);
    return (load_req_i && req_addr_i == addr) || load_held(addr);
  endfunction

  assign port_load = port_ctrl_q.req && port_ctrl_q.kind == OpLoad;

  // Port arbitration, only loads and readbacks while disabled. The grant of a write-back
  // reads registers only, because the request can clear in mid-cycle with a hard reset
  // and must not split a port capture. A load still at request stage only clears the
  // slot, because it reaches the array after a write-back granted in the same cycle.
  assign write_back_cancel = !run_i || !enable_i || load_covers(write_back_q.addr);
  assign write_back_held = !run_i || !enable_i || load_held(write_back_q.addr);
  assign grant_load = load_q.valid && slow_ok_i;
  assign grant_readback = !grant_load && readback_q.valid && slow_ok_i;
  assign grant_write_back = !grant_load && !grant_readback && write_back_q.valid &&
      !write_back_held && scrub_ok_i;
  assign grant_scrub = !grant_load && !grant_readback && !grant_write_back &&
      scrub_valid_i && scrub_ok_i && enable_i;
  assign grant_sweep = !grant_load && !grant_readback && !grant_write_back && !grant_scrub &&
      enable_i;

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
      port_data_d.addr = scrub_addr_i;
    end else begin
      port_ctrl_d.kind = OpSweep;
      port_data_d.addr = sweep_addr_i;
    end
    port_ctrl_d.we  = (grant_load || grant_write_back) && hard_rst_ni;
    port_ctrl_d.req = rst_voted_ni && (grant_load || grant_readback || enable_i);
  end

  // The port flops have no asynchronous reset. rst_ni falls just after an edge, so
  // the operation already held completes at the next edge while the request flop
  // loads zero there, and the SRAM never samples a half-reset address or word.
  // The hard reset clears slow control asynchronously up to two edges earlier, so a
  // request copied at that edge may be torn. hard_rst_ni blocks every write from the
  // next edge on and drops the copies, and it reaches one bit of each, so an edge
  // that sees it fall still takes a whole operation or none.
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
  assign ram_req_o = port_ctrl_q.req && !port_error;
  assign ram_we_o = port_ctrl_q.we;
  assign ram_addr_o = port_data_q.addr;
  assign ram_wdata_o = port_data_q.wdata;

  // A scrub or sweep read is dropped at any stage that finds the store disabled, so
  // none issued before a disable is decoded after it.
  assign read_d.valid = port_ctrl_q.req && !port_ctrl_q.we &&
      (enable_i || port_ctrl_q.kind == OpReadback);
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
      .d_i    (ram_rdata_i),
      .q_o    (read_code),
      .error_o(read_code_error)
  );

  // A read that started before a load of its word was written returns the old word.
  // It may still refresh the working copy, but it must neither write back nor mark.
  assign decode_d.valid = read_q.valid && (enable_i || read_q.kind == OpReadback);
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

  assign read_scrub = decode_q.valid && !decode_q.blocked && !read_code_error && enable_i &&
      (decode_q.kind == OpSweep || decode_q.kind == OpScrub);
  assign read_stale = decode_q.stale || load_covers(decode_q.addr);
  assign read_good = read_scrub && !read_double;
  assign read_bad = read_scrub && read_double && !read_stale;

  // Pending load and readback. Each is a copy of the request that slow control holds
  // until the grant takes it, so a reset of the store loses nothing: the request is
  // copied again once the reset ends.
  always_comb begin
    load_d = load_q;
    if (grant_load) begin
      load_d.valid = 1'b0;
    end else if (load_req_i && !load_q.valid) begin
      load_d.valid = 1'b1;
      load_d.addr  = req_addr_i;
      load_d.data  = req_data_i;
    end
    if (!hard_rst_ni) load_d.valid = 1'b0;
  end

  always_comb begin
    readback_d = readback_q;
    if (grant_readback) begin
      readback_d.valid = 1'b0;
    end else if (readback_req_i && !readback_q.valid) begin
      readback_d.valid = 1'b1;
      readback_d.addr  = req_addr_i;
    end
    if (!hard_rst_ni) readback_d.valid = 1'b0;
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
  assign write_back_fill = read_good && read_single && run_i && !read_stale &&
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

  // outputs
  assign grant_scrub_o = grant_scrub;
  assign grant_sweep_o = grant_sweep;
  assign grant_write_back_o = grant_write_back;
  assign read_readback_o = decode_q.valid && decode_q.kind == OpReadback;
  assign read_priority_o = decode_q.kind == OpScrub;
  assign read_blocked_o = decode_q.blocked;
  assign read_scrub_o = read_scrub;
  assign read_good_o = read_good;
  assign read_bad_o = read_bad;
  assign read_single_o = read_single;
  assign read_double_o = read_double;
  assign read_addr_o = decode_q.addr;
  assign read_word_o = read_word;
  assign busy_o = load_q.valid || readback_q.valid || write_back_q.valid ||
      (port_ctrl_q.req && port_ctrl_q.kind != OpSweep) ||
      (read_q.valid && read_q.kind != OpSweep) || (decode_q.valid && decode_q.kind != OpSweep);
  assign take_o = (load_req_i && grant_load) || (readback_req_i && grant_readback);
  assign mismatch_o = |mismatch;

`ifndef SYNTHESIS
  a_scrub_budget :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   (grant_write_back || grant_scrub) |-> scrub_ok_i);

  a_one_operation :
  assert property (@(posedge clk_i) disable iff (!checking_i) $onehot(
      {grant_load, grant_readback, grant_write_back, grant_scrub, grant_sweep, !port_ctrl_d.req}
  ));

  a_disabled_port :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   !enable_i |-> !(grant_write_back || grant_scrub || grant_sweep));

  // a request of the kind already pending is the pending one, still held
  a_load_held :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   load_req_i && load_q.valid |->
                   req_addr_i == load_q.addr && req_data_i == load_q.data);

  a_readback_held :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   readback_req_i && readback_q.valid |-> req_addr_i == readback_q.addr);

  // the write of a taken load is in the port register at the next edge, which no reset clears
  a_load_to_port :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   grant_load && hard_rst_ni |=>
                   port_ctrl_q.req && port_ctrl_q.we && port_ctrl_q.kind == OpLoad);

  a_write_back_run :
  assert property (@(posedge clk_i) disable iff (!checking_i) grant_write_back |-> run_i);

  // no write is taken into the port while the hard reset is asserted
  a_hard_reset_no_write :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   !hard_rst_ni |=> !port_ctrl_q.we);

  a_array_write :
  assert property (@(posedge clk_i) disable iff (!checking_i)
                   (ram_req_o && port_ctrl_q.we) |->
                   (port_ctrl_q.kind == OpLoad || port_ctrl_q.kind == OpWriteBack));

  cov_golden_corrected :
  cover property (@(posedge clk_i) disable iff (!checking_i) read_scrub && read_single);

  cov_golden_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!checking_i) read_scrub && read_double);

  cov_load_cancels_write_back :
  cover property (@(posedge clk_i) disable iff (!checking_i)
                  run_i && ((write_back_q.valid && load_covers(write_back_q.addr)) ||
                            (read_good && read_single && read_stale)));

  cov_load_cancels_stale_read :
  cover property (@(posedge clk_i) disable iff (!checking_i)
                  read_scrub && read_stale && (read_double || (read_single && run_i)));
`endif

endmodule
