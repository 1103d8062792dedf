module formal_accept
  import bz_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        readout_live_i,
    input  logic                        accept_i,
    input  logic [  LbRowAddrWidth-1:0] index_i,
    input  logic [  SlotCountWidth-1:0] count_i,
    input  logic [    LatencyWidth-1:0] latency_i,
    input  logic                        copy_done_i,
    input  logic [DerandIndexWidth-1:0] copy_done_entry_i,
    input  logic                        copy_cut_i,
    input  logic                        pop_i,
    input  logic                        free_i,
    input  logic                        record_done_i,
    output logic                        copy_valid_o,
    output logic [  LbRowAddrWidth-1:0] copy_row_o,
    output logic [DerandIndexWidth-1:0] copy_entry_o,
    output logic                        head_valid_o,
    output logic                        head_nodata_o,
    output logic [EventNumberWidth-1:0] head_event_o,
    output logic [  DropCountWidth-1:0] head_drops_o,
    output logic [DerandIndexWidth-1:0] head_entry_o,
    output logic                        throttle_o,
    output logic                        held_o,
    output logic                        dropped_o,
    output logic                        lost_o,
    output logic [   DerandEntries-1:0] entry_ready_o
);

  // The initial value stands for power-up, the proof starts from it and resets once.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic started = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */
  logic [2:0] rst_ni;
  logic [2:0] readout_rst_ni;
  logic mismatch;

  always_ff @(posedge clk_i) started <= 1'b1;
  assign rst_ni = {3{started}};

  // readout recoveries at any time, as long and as often as the checker allows
  assign readout_rst_ni = rst_ni & {3{readout_live_i}};

  // derandomizer rows and serializer records come from free inputs, constrained by the checker
  bz_accept_ctrl u_accept_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .readout_rst_ni   (readout_rst_ni),
      .accept_i         (accept_i),
      .index_i          (index_i),
      .count_i          (count_i),
      .latency_i        (latency_i),
      .copy_valid_o     (copy_valid_o),
      .copy_row_o       (copy_row_o),
      .copy_entry_o     (copy_entry_o),
      .copy_done_i      (copy_done_i),
      .copy_done_entry_i(copy_done_entry_i),
      .copy_cut_i       (copy_cut_i),
      .head_valid_o     (head_valid_o),
      .head_nodata_o    (head_nodata_o),
      .head_event_o     (head_event_o),
      .head_drops_o     (head_drops_o),
      .head_entry_o     (head_entry_o),
      .pop_i            (pop_i),
      .free_i           (free_i),
      .record_done_i    (record_done_i),
      .throttle_o       (throttle_o),
      .held_o           (held_o),
      .dropped_o        (dropped_o),
      .lost_o           (lost_o),
      .entry_ready_o    (entry_ready_o),
      .mismatch_o       (mismatch)
  );

  // no upsets, the TMR proof covers them
  always_comb begin
    if (started) assert (!mismatch);
  end

endmodule
