module bz_ram_1p #(
    parameter int unsigned Words = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  // IHP SG13G2 macros: 256-deep arrays in 64-bit columns, deeper ones in 16-bit columns
  localparam bit Shallow = Words <= 256;
  localparam int unsigned ColumnWidth = Shallow ? 64 : 16;
  localparam int unsigned MacroAddrWidth = Shallow ? 8 : 12;
  localparam int unsigned Columns = (Width + ColumnWidth - 1) / ColumnWidth;

  if (Words > 4096) begin : g_unsupported
    $error("bz_ram_1p: no macro mapping for %0d words", Words);
  end

  for (genvar c = 0; c < Columns; c++) begin : g_column
    localparam int unsigned Low = c * ColumnWidth;
    localparam int unsigned Used = (Width - Low < ColumnWidth) ? Width - Low : ColumnWidth;
    localparam int unsigned MacroWidth = Shallow ? ((Used <= 16) ? 16 : (Used <= 32) ? 32 :
                                                    (Used <= 48) ? 48 : 64) :
                                                   ((Used <= 8) ? 8 : 16);

    logic [MacroAddrWidth-1:0] addr;
    logic [MacroWidth-1:0] wdata;
    logic [MacroWidth-1:0] rdata;

    assign addr = MacroAddrWidth'(addr_i);
    assign wdata = MacroWidth'(wdata_i[Low+:Used]);
    assign rdata_o[Low+:Used] = rdata[Used-1:0];

    if (Shallow && MacroWidth == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Shallow && MacroWidth == 48) begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Shallow && MacroWidth == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (Shallow) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (MacroWidth == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else begin : g_4096x8
      RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (req_i),
          .A_WEN      (req_i & we_i),
          .A_REN      (req_i & ~we_i),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       ({MacroWidth{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end

`else

  // behavioral model; the upset injector deposits into mem
  logic [Width-1:0] mem[Words];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // the edge-asserted reset of a user can leave one random request in the first two
  // edges after power-up, so the range check starts at the third edge
  logic [1:0] edges_seen;

  initial edges_seen = '0;

  always @(posedge clk_i) begin
    if (edges_seen != 2'd3) edges_seen <= edges_seen + 2'd1;
  end

  a_addr_range :
  assert property (@(posedge clk_i) disable iff (edges_seen != 2'd3) req_i |-> 32'(addr_i) < Words);

`endif

endmodule
