module bz_latency_buffer
  import bz_pkg::*;
#(
    parameter type lb_wr_t = bz_lb_wr_t,
    parameter type lb_meta_wr_t = bz_lb_meta_wr_t,
    parameter type rd_req_t = bz_lb_rd_req_t,
    parameter type rd_rsp_t = bz_lb_rd_rsp_t
) (
    input  logic              clk_i,
    input  logic        [2:0] rst_ni,
    input  logic        [2:0] grid_rst_ni,
    input  logic        [2:0] read_rst_ni,
    // the shared slot struct is wider than needed here, only the phase is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_slot_t          slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lb_wr_t            lb_wr_i,
    input  lb_meta_wr_t       lb_meta_wr_i,
    input  rd_req_t           rd_req_i,
    output rd_rsp_t           rd_rsp_o,
    output bz_events_t        events_o
);

  localparam int unsigned Banks = WordsPerFrame;
  localparam int unsigned ReadCycles = WordsPerFrame;
  localparam int unsigned RemainingWidth = $clog2(ReadCycles);
  localparam int unsigned Slices = 8;
  localparam int unsigned SliceWidth = LbRowWidth / Slices;

  typedef struct packed {
    logic active;
    logic [RemainingWidth-1:0] remaining;
    logic [LbRowAddrWidth-1:0] row;
    logic meta_pending;
  } sequencer_t;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] quarter;
    logic meta_valid;
  } response_t;

  typedef struct packed {
    logic flight;
    logic pending;
  } cut_t;

  sequencer_t sequencer_q;
  sequencer_t sequencer_d;
  response_t response_q;
  response_t response_d;
  logic sequencer_mismatch;
  logic response_mismatch;
  cut_t cut_q;
  cut_t cut_d;
  logic cut_mismatch;
  logic grid_running;
  logic read_running;
  logic copy_end;
  logic [Slices-1:0] select_mismatch;
  logic [Slices-1:0][SliceWidth-1:0] response_data;

  logic read_active;
  logic [LbRowAddrWidth-1:0] read_row;
  logic [PhaseWidth-1:0] write_bank;
  logic [PhaseWidth-1:0] read_bank;
  logic meta_read;

  logic [LbRowWidth-1:0] bank_wdata;
  logic [Banks-1:0][LbRowWidth-1:0] bank_rdata;
  logic [MetaCodeWidth-1:0] meta_wdata;
  logic [MetaCodeWidth-1:0] meta_rdata;

  // secded encode of a quarter
  // data bit i goes to codeword i mod 2, and the row interleaves the two codewords bit by bit,
  // so the 192 data bits keep their own positions and the check bits fill 207:192
  logic [1:0][LbHalfDataWidth-1:0] half_data;
  logic [1:0][LbHalfCodeWidth-1:0] half_code;

  for (genvar i = 0; i < LbHalfDataWidth; i++) begin : g_split
    assign half_data[0][i] = lb_wr_i.data[2*i];
    assign half_data[1][i] = lb_wr_i.data[2*i+1];
  end

  for (genvar h = 0; h < 2; h++) begin : g_encode
    bz_secded_enc #(
        .DataWidth(LbHalfDataWidth)
    ) u_encode (
        .data_i(half_data[h]),
        .code_o(half_code[h])
    );
  end

  for (genvar i = 0; i < LbHalfCodeWidth; i++) begin : g_interleave
    assign bank_wdata[2*i]   = half_code[0][i];
    assign bank_wdata[2*i+1] = half_code[1][i];
  end

  bz_secded_enc #(
      .DataWidth(MetaDataWidth)
  ) u_meta_encode (
      .data_i(lb_meta_wr_i.meta),
      .code_o(meta_wdata)
  );

  // read sequencer
  // the bank two ahead of the one being written is always free, and the write bank steps by
  // one every cycle, so four reads in a row see every quarter once
  assign write_bank = lb_wr_i.valid ? lb_wr_i.quarter : slot_i.phase;
  assign read_bank = write_bank + PhaseWidth'(2);

  assign read_active = rd_req_i.valid || sequencer_q.active;
  assign read_row = sequencer_q.active ? sequencer_q.row : rd_req_i.row;
  assign meta_read = (sequencer_q.active ? sequencer_q.meta_pending : rd_req_i.valid) &&
      !lb_meta_wr_i.valid;

  always_comb begin
    sequencer_d = sequencer_q;
    if (sequencer_q.active) begin
      sequencer_d.remaining = sequencer_q.remaining - RemainingWidth'(1);
      sequencer_d.active = sequencer_q.remaining != '0;
      if (meta_read) begin
        sequencer_d.meta_pending = 1'b0;
      end
    end else if (rd_req_i.valid) begin
      sequencer_d.active = 1'b1;
      sequencer_d.remaining = RemainingWidth'(ReadCycles - 2);
      sequencer_d.row = rd_req_i.row;
      sequencer_d.meta_pending = !meta_read;
    end
  end

  bz_tmr_reg #(
      .T(sequencer_t),
      .ResetValue('0)
  ) u_sequencer (
      .clk_i,
      .rst_ni    (read_rst_ni),
      .en_i      (1'b1),
      .d_i       (sequencer_d),
      .q_o       (sequencer_q),
      .mismatch_o(sequencer_mismatch)
  );

  // response side-band, one cycle behind the reads
  assign response_d.valid = read_active;
  assign response_d.quarter = read_bank;
  assign response_d.meta_valid = meta_read;

  bz_tmr_reg #(
      .T(response_t),
      .ResetValue('0)
  ) u_response (
      .clk_i,
      .rst_ni    (read_rst_ni),
      .en_i      (1'b1),
      .d_i       (response_d),
      .q_o       (response_q),
      .mismatch_o(response_mismatch)
  );

  // A grid recovery stops the read sequencer but not the readout, so a copy requested and not
  // fully answered when the grid reset starts is reported in the first cycle after it, from
  // flags that only a hard reset clears. A readout recovery resets the readout itself and gets
  // no report, also one that follows the grid's at once. The write side keeps no state here.
  bz_rst_vote u_grid_vote (
      .rst_ni(grid_rst_ni),
      .rst_no(grid_running)
  );

  bz_rst_vote u_read_vote (
      .rst_ni(read_rst_ni),
      .rst_no(read_running)
  );

  assign copy_end = response_q.valid && !sequencer_q.active;

  always_comb begin
    cut_d.flight  = read_running && (rd_req_i.valid || (cut_q.flight && !copy_end));
    cut_d.pending = !grid_running && (cut_q.pending || cut_q.flight || rd_req_i.valid);
  end

  bz_tmr_reg #(
      .T(cut_t),
      .ResetValue('0)
  ) u_cut (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (cut_d),
      .q_o       (cut_q),
      .mismatch_o(cut_mismatch)
  );

  // data banks
  for (genvar q = 0; q < Banks; q++) begin : u_bank
    logic write;
    logic read;

    assign write = lb_wr_i.valid && lb_wr_i.quarter == PhaseWidth'(q);
    assign read  = read_active && read_bank == PhaseWidth'(q);

    bz_ram_1p #(
        .Words(LbRows),
        .Width(LbRowWidth)
    ) u_ram (
        .clk_i,
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (write ? lb_wr_i.row : read_row),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[q])
    );
  end

  // metadata array
  bz_ram_1p #(
      .Words(LbRows),
      .Width(MetaCodeWidth)
  ) u_meta (
      .clk_i,
      .req_i  (lb_meta_wr_i.valid || meta_read),
      .we_i   (lb_meta_wr_i.valid),
      .addr_i (lb_meta_wr_i.valid ? lb_meta_wr_i.row : read_row),
      .wdata_i(meta_wdata),
      .rdata_o(meta_rdata)
  );

  // Response, straight from the macros. Every slice of the row has its own triplicated
  // copy of the bank select, so no select net spans the whole row.
  for (genvar s = 0; s < Slices; s++) begin : g_slice
    logic [PhaseWidth-1:0] select;

    bz_tmr_reg #(
        .T(logic [PhaseWidth-1:0]),
        .ResetValue('0)
    ) u_select (
        .clk_i,
        .rst_ni    (read_rst_ni),
        .en_i      (1'b1),
        .d_i       (read_bank),
        .q_o       (select),
        .mismatch_o(select_mismatch[s])
    );

    assign response_data[s] = bank_rdata[select][s*SliceWidth+:SliceWidth];
  end

  always_comb begin
    rd_rsp_o = '0;
    rd_rsp_o.valid = response_q.valid;
    rd_rsp_o.quarter = response_q.quarter;
    rd_rsp_o.data = response_data;
    rd_rsp_o.meta_valid = response_q.meta_valid;
    rd_rsp_o.meta = meta_rdata;
    rd_rsp_o.cut = cut_q.pending && grid_running && read_running;
  end

  always_comb begin
    events_o = '0;
    events_o.tmr_mismatch = sequencer_mismatch || response_mismatch || |select_mismatch ||
        cut_mismatch;
  end

`ifndef SYNTHESIS
  localparam int unsigned SinceWidth = 3;
  localparam logic [SinceWidth-1:0] CopyCycles = SinceWidth'(ReadCycles);

  logic [Banks-1:0] read_mask_q;
  logic reset_n;
  logic [SinceWidth-1:0] since_request_q;
  logic cut_owed_q;

  // shadow state follows the voted reset, so one false reset copy does not clear it
  bz_rst_vote u_assert_rst (
      .rst_ni(rst_ni),
      .rst_no(reset_n)
  );

  always_ff @(posedge clk_i) begin
    if (!read_running) begin
      read_mask_q <= '0;
    end else if (read_active) begin
      read_mask_q <= (sequencer_q.active ? read_mask_q : '0) | (Banks'(1) << read_bank);
    end
  end

  // Cycles since the last request, counted on through a grid recovery and ended by a readout
  // recovery. A copy is owed a cut when the grid reset starts before its last response, in
  // cycle 4 after the request.
  always_ff @(posedge clk_i) begin
    if (!reset_n) begin
      since_request_q <= CopyCycles;
      cut_owed_q <= 1'b0;
    end else begin
      if (!read_running && grid_running) since_request_q <= CopyCycles;
      else if (rd_req_i.valid) since_request_q <= '0;
      else if (since_request_q != CopyCycles) since_request_q <= since_request_q + 1'b1;
      if (!grid_running && (rd_req_i.valid || since_request_q < CopyCycles)) begin
        cut_owed_q <= 1'b1;
      end else if (grid_running) begin
        cut_owed_q <= 1'b0;
      end
    end
  end

  // requests come no closer than one slot apart
  a_request_spacing :
  assert property (@(posedge clk_i) disable iff (!read_running) rd_req_i.valid |-> !sequencer_q.active);

  // the sequencer reads only while the write banks step, which they do from the lock on
  a_request_locked :
  assert property (@(posedge clk_i) disable iff (!grid_running) rd_req_i.valid |-> slot_i.locked);

  // the capture writes the bank of the current phase
  a_write_bank :
  assert property (@(posedge clk_i) disable iff (!grid_running)
                   lb_wr_i.valid |-> lb_wr_i.quarter == slot_i.phase);

  // four reads cover every quarter once
  a_quarters_once :
  assert property (@(posedge clk_i) disable iff (!read_running)
                   sequencer_q.active && sequencer_q.remaining == '0 |->
                   (read_mask_q | (Banks'(1) << read_bank)) == '1);

  a_quarter_unread :
  assert property (@(posedge clk_i) disable iff (!read_running)
                   sequencer_q.active |-> !read_mask_q[read_bank]);

  // the metadata word is read within the four cycles
  a_meta_read :
  assert property (@(posedge clk_i) disable iff (!read_running)
                   sequencer_q.active && sequencer_q.remaining == '0 |->
                   !sequencer_q.meta_pending || meta_read);

  // a cut comes alone, in the first cycle after a grid reset, exactly when a copy was owed
  // verilog_format: off
  a_cut_after_grid_reset :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   rd_rsp_o.cut |-> $rose(grid_running) && read_running);

  a_cut_owed :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   $rose(grid_running) |-> rd_rsp_o.cut == (cut_owed_q && read_running));
  // verilog_format: on

  a_cut_alone :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   rd_rsp_o.cut |-> !rd_rsp_o.valid && !rd_rsp_o.meta_valid);

  cov_cut :
  cover property (@(posedge clk_i) disable iff (!reset_n) rd_rsp_o.cut);
`endif

endmodule
