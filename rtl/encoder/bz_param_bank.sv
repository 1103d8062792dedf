module bz_param_bank
  import bz_pkg::*;
#(
    parameter int unsigned BaseAddr = 0,
    parameter int unsigned Count = 1,
    parameter int unsigned Width = ParamDataWidth
) (
    input  logic                                clk_i,
    input  bz_param_wr_t                        param_wr_i,
    output logic         [Count-1:0][Width-1:0] words_o,
    output logic         [Count-1:0]            error_o
);

  localparam int unsigned OffsetWidth = (Count > 1) ? $clog2(Count) : 1;

  logic in_range;
  logic [ParamAddrWidth:0] offset;

  // write decode, an address below the bank wraps to a large offset
  assign offset   = {1'b0, param_wr_i.addr} - (ParamAddrWidth + 1)'(BaseAddr);
  assign in_range = param_wr_i.valid && offset < (ParamAddrWidth + 1)'(Count);

  for (genvar i = 0; i < Count; i++) begin : g_word
    localparam logic [ParamAddrWidth-1:0] Addr = ParamAddrWidth'(BaseAddr + i);
    localparam int unsigned UsedWidth = param_width(Addr);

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
      if (in_range && offset == (ParamAddrWidth + 1)'(i)) begin
        word_q   <= param_wr_i.data[Width-1:0];
        parity_q <= param_wr_i.parity;
      end
    end

    assign words_o[i] = word_q;
    assign error_o[i] = ^{Addr, word_q & UsedMask, parity_q};
  end

`ifndef SYNTHESIS
  // verilog_format: off
  logic write_good;

  assign write_good = in_range
      && (param_wr_i.parity == param_parity(param_wr_i.addr, param_wr_i.data));

  // a word written with its own parity reads back clean
  a_write_clean :
  assert property (@(posedge clk_i) write_good |=> !error_o[$past(offset[OffsetWidth-1:0])]);

  // a word written with the wrong parity reads back failing
  a_write_bad :
  assert property (@(posedge clk_i) in_range && !write_good
                   |=> error_o[$past(offset[OffsetWidth-1:0])]);
  // verilog_format: on
`endif

endmodule
