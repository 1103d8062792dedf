module formal_scrub
  import bz_pkg::*;
#(
    parameter bit Decoder = 1'b0
) (
    input  logic          clk_i,
    input  bz_cfg_t       cfg_i,
    input  bz_ws_req_t    ws_req_i,
    input  bz_param_hit_t param_hit_i,
    output bz_ws_rsp_t    ws_rsp_o,
    output bz_ws_status_t status_o,
    output bz_param_wr_t  param_wr_o,
    output bz_events_t    events_o
);

  localparam param_map_t Map = Decoder ? DecoderMap : EncoderMap;
  localparam int unsigned Budget = Decoder ? DecScrubBudget : ScrubBudget;

  // The initial value stands for power-up, the proof starts from it and resets once.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic started = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */
  logic [2:0] rst_ni;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = {3{started}};

  // Every request, parity report and setting is free in every cycle. The store is
  // enabled throughout, as the round bound holds only while it is.
  bz_weight_store #(
      .Map   (Map),
      .Budget(Budget)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hard_rst_ni(rst_ni),
      .cfg_i      (cfg_i),
      .enable_i   (1'b1),
      .ws_req_i   (ws_req_i),
      .ws_rsp_o   (ws_rsp_o),
      .status_o   (status_o),
      .param_hit_i(param_hit_i),
      .param_wr_o (param_wr_o),
      .events_o   (events_o)
  );

endmodule
