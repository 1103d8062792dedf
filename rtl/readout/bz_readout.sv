module bz_readout
  import bz_pkg::*;
#(
    parameter type rd_req_t = bz_lb_rd_req_t,
    parameter type rd_rsp_t = bz_lb_rd_rsp_t
) (
    input  logic                     clk_i,
    input  logic       [        2:0] rst_ni,
    input  logic       [        2:0] readout_rst_ni,
    // shared structs carry fields for other units, only accept, index, count and latency are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bz_slot_t                 slot_i,
    input  bz_cmd_t                  cmd_i,
    input  bz_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output rd_req_t                  rd_req_o,
    input  rd_rsp_t                  rd_rsp_i,
    output logic                     throttle_o,
    output logic                     held_o,
    output logic                     ro_valid_o,
    input  logic                     ro_ready_i,
    output logic                     ro_first_o,
    output logic                     ro_last_o,
    output logic       [RoWidth-1:0] ro_data_o,
    output bz_events_t               events_o
);

  logic copy_valid;
  logic [LbRowAddrWidth-1:0] copy_row;
  logic [DerandIndexWidth-1:0] copy_entry;
  logic copy_done;
  logic [DerandIndexWidth-1:0] copy_done_entry;
  logic copy_cut;
  logic [DerandIndexWidth-1:0] fetch_entry;
  logic [PhaseWidth-1:0] fetch_quarter;

  logic head_valid;
  logic head_nodata;
  logic [EventNumberWidth-1:0] head_event;
  logic [DropCountWidth-1:0] head_drops;
  logic [DerandIndexWidth-1:0] head_entry;
  logic pop;
  logic free;
  logic record_done;
  logic [DerandEntries-1:0] entry_ready;

  logic read_valid;
  logic [DerandIndexWidth-1:0] read_entry;
  logic [PhaseWidth-1:0] read_quarter;
  logic [LbRowWidth-1:0] read_row;
  logic read_meta_valid;
  logic [DerandIndexWidth-1:0] read_meta_entry;
  logic [MetaCodeWidth-1:0] read_meta;

  logic dropped;
  logic lost;
  logic corrected;
  logic uncorrectable;
  logic parity_hit;
  logic accept_mismatch;
  logic derand_mismatch;
  logic serializer_mismatch;

  // a trailer transferred ends a record owed
  assign record_done = ro_valid_o && ro_ready_i && ro_last_o;

  bz_accept_ctrl u_accept_ctrl (
      .clk_i,
      .rst_ni,
      .readout_rst_ni,
      .accept_i         (cmd_i.accept),
      .index_i          (slot_i.index),
      .count_i          (slot_i.count),
      .latency_i        (cfg_i.latency),
      .copy_valid_o     (copy_valid),
      .copy_row_o       (copy_row),
      .copy_entry_o     (copy_entry),
      .copy_done_i      (copy_done),
      .copy_done_entry_i(copy_done_entry),
      .copy_cut_i       (copy_cut),
      .head_valid_o     (head_valid),
      .head_nodata_o    (head_nodata),
      .head_event_o     (head_event),
      .head_drops_o     (head_drops),
      .head_entry_o     (head_entry),
      .pop_i            (pop),
      .free_i           (free),
      .record_done_i    (record_done),
      .throttle_o       (throttle_o),
      .held_o,
      .dropped_o        (dropped),
      .lost_o           (lost),
      .entry_ready_o    (entry_ready),
      .mismatch_o       (accept_mismatch)
  );

  bz_derand #(
      .rd_req_t(rd_req_t),
      .rd_rsp_t(rd_rsp_t)
  ) u_derand (
      .clk_i,
      .rst_ni           (readout_rst_ni),
      .copy_valid_i     (copy_valid),
      .copy_row_i       (copy_row),
      .copy_entry_i     (copy_entry),
      .rd_req_o         (rd_req_o),
      .rd_rsp_i         (rd_rsp_i),
      .copy_done_o      (copy_done),
      .copy_done_entry_o(copy_done_entry),
      .copy_cut_o       (copy_cut),
      .fetch_entry_i    (fetch_entry),
      .fetch_quarter_i  (fetch_quarter),
      .read_valid_i     (read_valid),
      .read_entry_i     (read_entry),
      .read_quarter_i   (read_quarter),
      .read_row_o       (read_row),
      .read_meta_valid_i(read_meta_valid),
      .read_meta_entry_i(read_meta_entry),
      .read_meta_o      (read_meta),
      .mismatch_o       (derand_mismatch)
  );

  bz_serializer u_serializer (
      .clk_i,
      .rst_ni           (readout_rst_ni),
      .head_valid_i     (head_valid),
      .head_nodata_i    (head_nodata),
      .head_event_i     (head_event),
      .head_drops_i     (head_drops),
      .head_entry_i     (head_entry),
      .pop_o            (pop),
      .free_o           (free),
      .fetch_entry_o    (fetch_entry),
      .fetch_quarter_o  (fetch_quarter),
      .read_valid_o     (read_valid),
      .read_entry_o     (read_entry),
      .read_quarter_o   (read_quarter),
      .read_row_i       (read_row),
      .read_meta_valid_o(read_meta_valid),
      .read_meta_entry_o(read_meta_entry),
      .read_meta_i      (read_meta),
      .ro_valid_o,
      .ro_ready_i,
      .ro_first_o,
      .ro_last_o,
      .ro_data_o,
      .corrected_o      (corrected),
      .uncorrectable_o  (uncorrectable),
      .parity_hit_o     (parity_hit),
      .mismatch_o       (serializer_mismatch)
  );

  // accepts are counted by the timing unit
  always_comb begin
    events_o = '0;
    events_o.dropped_accept = dropped;
    events_o.lost_record = lost;
    events_o.buffer_corrected = corrected;
    events_o.buffer_uncorrectable = uncorrectable;
    events_o.parity_hit = parity_hit;
    events_o.tmr_mismatch = accept_mismatch || derand_mismatch || serializer_mismatch;
  end

`ifndef SYNTHESIS
  logic reset_n;
  logic scope_live;
  logic scope_n;

  // shadow state follows the voted reset, so one false reset copy does not clear it
  bz_rst_vote u_assert_rst (
      .rst_ni(rst_ni),
      .rst_no(reset_n)
  );

  bz_rst_vote u_assert_scope (
      .rst_ni(readout_rst_ni),
      .rst_no(scope_live)
  );

  assign scope_n = reset_n && scope_live;

  // accepts arrive in phase 1 only, one per slot
  a_accept_phase :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   cmd_i.accept |-> slot_i.locked && slot_i.phase == PhaseWidth'(1));

  // a record reads only rows whose copy has completed
  a_read_visible :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   read_valid || read_meta_valid |->
                   entry_ready[read_valid ? read_entry : read_meta_entry]);

  // The records owed are those of the entries waiting, with their drops, and what is
  // left of the record being sent. The count is handed over in the first cycle after a
  // readout recovery.
  a_owed_books :
  assert property (@(posedge clk_i) disable iff (!scope_n)
                   !u_accept_ctrl.restart |->
                   u_accept_ctrl.owed_q.count ==
                   u_accept_ctrl.records_held + u_serializer.records_left);

  // the link and the throttle are quiet in the readout's reset
  a_recovery_idle :
  assert property (@(posedge clk_i) disable iff (!reset_n)
                   !scope_live |-> !ro_valid_o && !throttle_o && !held_o && !rd_req_o.valid);

  cov_recovery_held :
  cover property (@(posedge clk_i) disable iff (!reset_n) held_o && !ro_valid_o ##1 !scope_live);
`endif

endmodule
