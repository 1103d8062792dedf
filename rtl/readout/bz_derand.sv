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
    output logic                           copy_cut_o,
    input  logic    [DerandIndexWidth-1:0] fetch_entry_i,
    input  logic    [      PhaseWidth-1:0] fetch_quarter_i,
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
  localparam int unsigned Slices = 8;
  localparam int unsigned SliceWidth = LbRowWidth / Slices;
  localparam int unsigned Selects = DerandEntries * Quarters;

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
  logic cut;

  logic [DerandEntries-1:0][Quarters-1:0][LbRowWidth-1:0] data_rows;
  logic [DerandEntries-1:0][MetaCodeWidth-1:0] meta_rows;

  typedef struct packed {
    logic [DerandIndexWidth-1:0] entry;
    logic [PhaseWidth-1:0] quarter;
  } fetch_t;

  fetch_t fetch;
  logic [Slices:0] fetch_mismatch;
  logic copy_mismatch;
  logic [Slices-1:0][SliceWidth-1:0] row_q;
  logic [MetaCodeWidth-1:0] meta_q;

  // copy sequencer
  // the response entry is taken over when the request leaves, because the last quarter of one
  // copy arrives in the same cycle as the next request
  assign write_data = copy_q.copying && rd_rsp_i.valid;
  assign write_meta = copy_q.copying && rd_rsp_i.meta_valid;
  assign arriving = {write_meta, Quarters'(write_data) << rd_rsp_i.quarter};
  assign written_all = copy_q.written | arriving;

  // A grid recovery that resets the buffer's read side loses the rows still to come. The
  // buffer then sends a cut, and a copy still missing rows when the next request leaves
  // is cut as well, because a grid recovery can fall between the two.
  assign cut = copy_q.copying && (rd_rsp_i.cut || (copy_q.request && written_all != '1));

  assign copy_done_o = copy_q.copying && (written_all == '1 || cut);
  assign copy_done_entry_o = copy_q.entry;
  assign copy_cut_o = cut;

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
      .mismatch_o(copy_mismatch)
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

  // Row fetch. The serializer names the row it will read two cycles ahead, and each
  // slice of the row register has its own triplicated copy of that select, so no select
  // net spans the whole row. The row and metadata registers hold codewords and are
  // checked by the serializer's decode.
  assign fetch = '{entry: fetch_entry_i, quarter: fetch_quarter_i};

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    fetch_t select;
    logic [Selects-1:0] hot;
    logic [SliceWidth-1:0] slice;

    bz_tmr_reg #(
        .T(fetch_t),
        .ResetValue('0)
    ) u_fetch (
        .clk_i,
        .rst_ni,
        .en_i      (1'b1),
        .d_i       (fetch),
        .q_o       (select),
        .mismatch_o(fetch_mismatch[s])
    );

    for (genvar k = 0; k < Selects; k++) begin : g_hot
      assign hot[k] = select == fetch_t'(k);
    end

    always_comb begin
      slice = '0;
      for (int k = 0; k < Selects; k++) begin
        slice |= data_rows[k/Quarters][k%Quarters][s*SliceWidth+:SliceWidth] &
            {SliceWidth{hot[k]}};
      end
    end

    always_ff @(posedge clk_i) begin
      row_q[s] <= slice;
    end
  end

  begin : g_meta
    logic [DerandIndexWidth-1:0] select;

    bz_tmr_reg #(
        .T(logic [DerandIndexWidth-1:0]),
        .ResetValue('0)
    ) u_fetch (
        .clk_i,
        .rst_ni,
        .en_i      (1'b1),
        .d_i       (fetch_entry_i),
        .q_o       (select),
        .mismatch_o(fetch_mismatch[Slices])
    );

    always_ff @(posedge clk_i) begin
      meta_q <= meta_rows[select];
    end
  end

  assign read_row_o = row_q;
  assign read_meta_o = meta_q;
  assign mismatch_o = copy_mismatch || |fetch_mismatch;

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

  // the rows in the row and metadata registers are the ones the serializer takes, and they
  // were complete when they were fetched
  fetch_t fetched_q;
  logic fetched_filled_q;
  logic [DerandIndexWidth-1:0] meta_fetched_q;
  logic meta_fetched_filled_q;

  always_ff @(posedge clk_i) begin
    fetched_q <= g_slice[0].select;
    fetched_filled_q <= filled_q[g_slice[0].select.entry][{1'b0, g_slice[0].select.quarter}];
    meta_fetched_q <= g_meta.select;
    meta_fetched_filled_q <= filled_q[g_meta.select][Quarters];
  end

  a_read_written :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   read_valid_i |-> fetched_filled_q && fetched_q.entry == read_entry_i &&
                   fetched_q.quarter == read_quarter_i);

  a_read_meta_written :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   read_meta_valid_i |-> meta_fetched_filled_q &&
                   meta_fetched_q == read_meta_entry_i);

  // each row arrives once per copy
  a_row_once :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   copy_q.copying && !copy_q.request |-> (copy_q.written & arriving) == '0);

  // a new request waits for the previous copy to finish, unless the buffer stopped sending
  a_copy_spacing :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   copy_q.request && copy_q.copying && written_all != '1 |->
                   !rd_rsp_i.valid && !rd_rsp_i.meta_valid);

  // the buffer cuts only a copy that is still missing rows, and sends nothing after it
  a_cut_in_copy :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   rd_rsp_i.cut |-> copy_q.copying && written_all != '1 &&
                   !rd_rsp_i.valid && !rd_rsp_i.meta_valid);

  cov_copy_cut :
  cover property (@(posedge clk_i) disable iff (!reset_n) copy_cut_o);
`endif

endmodule
