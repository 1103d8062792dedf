module bz_derand
  import bz_pkg::*;
#(
    parameter type rd_req_t = bz_lb_rd_req_t,
    parameter type rd_rsp_t = bz_lb_rd_rsp_t
) (
    input  logic                           clk_i,
    input  logic    [                 2:0] rst_ni,
    input  logic                           copy_valid_i,
    input  logic    [  LbRowAddrWidth-1:0] copy_row_i,
    input  logic    [DerandIndexWidth-1:0] copy_entry_i,
    output rd_req_t                        rd_req_o,
    input  rd_rsp_t                        rd_rsp_i,
    output logic                           copy_done_o,
    output logic    [DerandIndexWidth-1:0] copy_done_entry_o,
    input  logic                           read_valid_i,
    input  logic    [DerandIndexWidth-1:0] read_entry_i,
    input  logic    [      PhaseWidth-1:0] read_quarter_i,
    output logic    [      LbRowWidth-1:0] read_row_o,
    input  logic                           read_meta_valid_i,
    input  logic    [DerandIndexWidth-1:0] read_meta_entry_i,
    output logic    [   MetaCodeWidth-1:0] read_meta_o,
    output logic                           mismatch_o
);

  localparam int unsigned Quarters = WordsPerFrame;
  localparam int unsigned Rows = Quarters + 1;

  typedef struct packed {
    logic request;
    logic [LbRowAddrWidth-1:0] row;
    logic [DerandIndexWidth-1:0] request_entry;
    logic copying;
    logic [DerandIndexWidth-1:0] entry;
    logic [Rows-1:0] written;
  } copy_t;

  copy_t copy_q;
  copy_t copy_d;
  logic [Rows-1:0] arriving;
  logic [Rows-1:0] written_all;
  logic write_data;
  logic write_meta;

  logic [DerandEntries-1:0][Quarters-1:0][LbRowWidth-1:0] data_rows;
  logic [DerandEntries-1:0][MetaCodeWidth-1:0] meta_rows;

  // copy sequencer
  // the response entry is taken over when the request leaves, because the last quarter of one
  // copy arrives in the same cycle as the next request
  assign write_data = copy_q.copying && rd_rsp_i.valid;
  assign write_meta = copy_q.copying && rd_rsp_i.meta_valid;
  assign arriving = {write_meta, Quarters'(write_data) << rd_rsp_i.quarter};
  assign written_all = copy_q.written | arriving;

  assign copy_done_o = copy_q.copying && written_all == '1;
  assign copy_done_entry_o = copy_q.entry;

  always_comb begin
    copy_d = copy_q;
    copy_d.request = copy_valid_i;
    if (copy_valid_i) begin
      copy_d.row = copy_row_i;
      copy_d.request_entry = copy_entry_i;
    end

    if (copy_q.request) begin
      copy_d.copying = 1'b1;
      copy_d.entry   = copy_q.request_entry;
      copy_d.written = '0;
    end else if (copy_done_o) begin
      copy_d.copying = 1'b0;
      copy_d.written = '0;
    end else begin
      copy_d.written = written_all;
    end
  end

  bz_tmr_reg #(
      .T(copy_t),
      .ResetValue('0)
  ) u_copy (
      .clk_i,
      .rst_ni,
      .en_i      (1'b1),
      .d_i       (copy_d),
      .q_o       (copy_q),
      .mismatch_o(mismatch_o)
  );

  always_comb begin
    rd_req_o = '0;
    rd_req_o.valid = copy_q.request;
    rd_req_o.row = copy_q.row;
  end

  // entry rows, flops without reset under secded
  always_ff @(posedge clk_i) begin
    if (write_data) begin
      data_rows[copy_q.entry][rd_rsp_i.quarter] <= rd_rsp_i.data;
    end
    if (write_meta) begin
      meta_rows[copy_q.entry] <= rd_rsp_i.meta;
    end
  end

  assign read_row_o  = data_rows[read_entry_i][read_quarter_i];
  assign read_meta_o = meta_rows[read_meta_entry_i];

`ifndef SYNTHESIS
  logic reset_n;
  logic [DerandEntries-1:0][Rows-1:0] filled_q;

  // shadow state follows the voted reset, so one false reset copy does not clear it
  bz_rst_vote u_assert_rst (
      .rst_ni(rst_ni),
      .rst_no(reset_n)
  );

  // rows written since the entry was last allocated
  always_ff @(posedge clk_i) begin
    if (!reset_n) begin
      filled_q <= '0;
    end else begin
      if (copy_valid_i) begin
        filled_q[copy_entry_i] <= '0;
      end
      if (write_data) begin
        filled_q[copy_q.entry][{1'b0, rd_rsp_i.quarter}] <= 1'b1;
      end
      if (write_meta) begin
        filled_q[copy_q.entry][Quarters] <= 1'b1;
      end
    end
  end

  // the serializer never reads a row the copy has not written
  a_read_written :
  assert property (@(posedge clk_i) disable iff (!reset_n) read_valid_i |-> filled_q[read_entry_i][{
    1'b0, read_quarter_i
  }]);

  a_read_meta_written :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   read_meta_valid_i |-> filled_q[read_meta_entry_i][Quarters]);

  // each row arrives once per copy
  a_row_once :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   copy_q.copying && !copy_q.request |-> (copy_q.written & arriving) == '0);

  // a new request waits for the previous copy to finish
  a_copy_spacing :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   copy_q.request && copy_q.copying |-> copy_done_o);
`endif

endmodule
