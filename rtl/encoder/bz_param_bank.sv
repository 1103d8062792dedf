module bz_param_bank
  import bz_pkg::*;
#(
    parameter int unsigned BaseAddr = 0,
    parameter int unsigned Count = 1,
    parameter int unsigned Width = ParamDataWidth,
    parameter param_map_t Map = EncoderMap
) (
    input  logic                                clk_i,
    input  logic         [      2:0]            rst_ni,
    input  bz_param_wr_t                        param_wr_i,
    output logic         [Count-1:0][Width-1:0] words_o,
    output logic         [Count-1:0]            error_o,
    output logic                                mismatch_o
);

  localparam int unsigned OffsetWidth = (Count > 1) ? $clog2(Count) : 1;

  typedef struct packed {
    logic hit;
    logic [OffsetWidth-1:0] offset;
  } select_t;

  // local copy of the broadcast write
  logic [ParamAddrWidth:0] broadcast_offset;
  select_t select_d;
  select_t select_q;
  (* keep *) logic [Width-1:0] write_data_q;
  (* keep *) logic write_parity_q;

  // write decode, an address below the bank wraps to a large offset
  assign broadcast_offset = {1'b0, param_wr_i.addr} - (ParamAddrWidth + 1)'(BaseAddr);
  assign select_d = '{
          hit: param_wr_i.valid && broadcast_offset < (ParamAddrWidth + 1)'(Count),
          offset: broadcast_offset[OffsetWidth-1:0]
      };

  // The word select is triplicated, because a lost or misdirected write would leave the
  // intended word in use with its old value and good parity. An upset in the word or
  // parity copy gives a written word that fails parity at use.
  // The select has no reset, like the words it steers. A reset falling in mid-cycle would
  // clear its bits at different times, and the next edge would write the held word into
  // a word whose offset differs in the bits already cleared. Held, the write in flight
  // completes whole, and the broadcast's valid, which the reset clears, stops the next.
  bz_tmr_reg #(
      .T(select_t),
      .ResetValue('0)
  ) u_select (
      .clk_i     (clk_i),
      .rst_ni    (3'b111),
      .en_i      (1'b1),
      .d_i       (select_d),
      .q_o       (select_q),
      .mismatch_o(mismatch_o)
  );

  // Synthesis would merge the equal copies of all banks into one flop and undo the
  // split, so they are kept.
  (* keep *) always_ff
    @(posedge clk_i) begin
      write_data_q   <= param_wr_i.data[Width-1:0];
      write_parity_q <= param_wr_i.parity;
    end

  for (genvar i = 0; i < Count; i++) begin : g_word
    localparam logic [ParamAddrWidth-1:0] Addr = ParamAddrWidth'(BaseAddr + i);
    localparam int unsigned UsedWidth = map_width(Map, Addr);

    // Parity covers only the word's own width, so a bank wider than its words
    // keeps the upper bits unchecked.
    localparam logic [Width-1:0] UsedMask = Width'((64'd1 << UsedWidth) - 64'd1);

    logic [Width-1:0] word_q;
    logic parity_q;

    if (UsedWidth > Width || UsedWidth == 0) begin : g_bad_width
      $error(
          "bz_param_bank: word %0d is %0d bits wide, bank is %0d", BaseAddr + i, UsedWidth, Width
      );
    end

    // working word, not reset
    always_ff @(posedge clk_i) begin
      if (select_q.hit && select_q.offset == OffsetWidth'(i)) begin
        word_q   <= write_data_q;
        parity_q <= write_parity_q;
      end
    end

    assign words_o[i] = word_q;
    assign error_o[i] = ^{Addr, word_q & UsedMask, parity_q};
  end

`ifndef SYNTHESIS
  // verilog_format: off
  logic [ParamDataWidth-1:0] write_word;
  logic [ParamAddrWidth-1:0] write_addr;
  logic write_good;

  always_comb begin
    write_word = '0;
    write_word[Width-1:0] = write_data_q;
  end

  assign write_addr = ParamAddrWidth'(BaseAddr) + ParamAddrWidth'(select_q.offset);
  assign write_good = select_q.hit
      && (write_parity_q == map_parity(Map, write_addr, write_word));

  // the copy takes every broadcast write to the bank one cycle later, and no other
  a_copy_follows :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   select_d.hit |=> select_q.hit && select_q.offset == $past(select_d.offset));

  a_copy_no_extra :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   !select_d.hit |=> !select_q.hit);

  // a word written with its own parity reads back clean
  a_write_clean :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   write_good |=> !error_o[$past(select_q.offset)]);

  // a word written with the wrong parity reads back failing
  a_write_bad :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   select_q.hit && !write_good
                   |=> error_o[$past(select_q.offset)]);
  // verilog_format: on
`endif

endmodule
