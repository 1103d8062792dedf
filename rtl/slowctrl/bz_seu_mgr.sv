module bz_seu_mgr
  import bz_pkg::*;
(
    input  logic                                           clk_i,
    input  logic       [            2:0]                   rst_ni,
    input  bz_events_t                                     events_i,
    input  logic                                           clear_counters_i,
    input  logic       [  NumSticky-1:0]                   sticky_clear_i,
    output logic       [NumCounters-1:0][CounterWidth-1:0] counters_o,
    output logic       [  NumSticky-1:0]                   sticky_o,
    output bz_events_t                                     events_o
);

  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [NumSticky-1:0] sticky_t;

  logic rst_n;
  logic [NumCounters-1:0] count_event;
  sticky_t sticky_set;
  logic [NumCounters-1:0] counter_mismatch;
  logic sticky_mismatch;

  bz_rst_vote u_rst_vote (
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // event sources
  always_comb begin
    count_event = '0;
    count_event[CntTmrCorrected] = events_i.tmr_mismatch;
    count_event[CntGoldenCorrected] = events_i.golden_corrected;
    count_event[CntGoldenUncorrectable] = events_i.golden_uncorrectable;
    count_event[CntBufferCorrected] = events_i.buffer_corrected;
    count_event[CntBufferUncorrectable] = events_i.buffer_uncorrectable;
    count_event[CntParityHits] = events_i.parity_hit;
    count_event[CntSuspectFrames] = events_i.suspect_frame;
    count_event[CntFcCorrected] = events_i.fc_corrected;
    count_event[CntFcUncorrectable] = events_i.fc_uncorrectable;
    count_event[CntFcUnassigned] = events_i.fc_unassigned;
    count_event[CntFcReplaced] = events_i.fc_replaced;
    count_event[CntFcPrelock] = events_i.fc_prelock;
    count_event[CntFramingErrors] = events_i.framing_error;
    count_event[CntRefusedWrites] = events_i.refused_write;
    count_event[CntDroppedAccepts] = events_i.dropped_accept;
    count_event[CntLostRecords] = events_i.lost_record;
    count_event[CntLinkResets] = events_i.link_reset;
    count_event[CntTrainingFrames] = events_i.training_frame;
    count_event[CntAccepts] = events_i.accept;
    count_event[CntDecGoldenCorrected] = events_i.dec_golden_corrected;
    count_event[CntDecGoldenUncorrectable] = events_i.dec_golden_uncorrectable;
    count_event[CntDecParityHits] = events_i.dec_parity_hit;
    count_event[CntHistCorrected] = events_i.hist_corrected;
    count_event[CntHistUncorrectable] = events_i.hist_uncorrectable;
    count_event[CntHistParityHits] = events_i.hist_parity_hit;
    count_event[CntSefiRecoveries] = events_i.sefi_recovery;
    count_event[CntI2cTimeouts] = events_i.i2c_timeout;
  end

  always_comb begin
    sticky_set = '0;
    sticky_set[StickyTmr] = events_i.tmr_mismatch;
    sticky_set[StickyGoldenCorrected] = events_i.golden_corrected;
    sticky_set[StickyGoldenUncorrectable] = events_i.golden_uncorrectable;
    sticky_set[StickyBufferCorrected] = events_i.buffer_corrected;
    sticky_set[StickyBufferUncorrectable] = events_i.buffer_uncorrectable;
    sticky_set[StickyParity] = events_i.parity_hit;
    sticky_set[StickySuspect] = events_i.suspect_frame;
    sticky_set[StickyFcCorrected] = events_i.fc_corrected;
    sticky_set[StickyFcError] = events_i.fc_uncorrectable || events_i.fc_unassigned
        || events_i.fc_replaced || events_i.fc_prelock;
    sticky_set[StickyFraming] = events_i.framing_error;
    sticky_set[StickyRefused] = events_i.refused_write;
    sticky_set[StickyLatencyRefused] = events_i.latency_refused;
    sticky_set[StickyDrop] = events_i.dropped_accept;
    sticky_set[StickyLost] = events_i.lost_record;
    sticky_set[StickyDecGoldenCorrected] = events_i.dec_golden_corrected;
    sticky_set[StickyDecGoldenUncorrectable] = events_i.dec_golden_uncorrectable;
    sticky_set[StickyDecParity] = events_i.dec_parity_hit;
    sticky_set[StickyShapeRefused] = events_i.shape_refused;
    sticky_set[StickyHistCorrected] = events_i.hist_corrected;
    sticky_set[StickyHistUncorrectable] = events_i.hist_uncorrectable;
    sticky_set[StickyHistParity] = events_i.hist_parity_hit;
    sticky_set[StickyWdFrame] = events_i.wd_frame;
    sticky_set[StickyWdLock] = events_i.wd_lock;
    sticky_set[StickyWdScrub] = events_i.wd_scrub;
    sticky_set[StickyWdReadout] = events_i.wd_readout;
    sticky_set[StickyWdI2c] = events_i.i2c_timeout;
  end

  // saturating counters, a clear beats an event
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    counter_t count_d;

    always_comb begin
      count_d = counters_o[i];
      if (clear_counters_i) begin
        count_d = '0;
      end else if (count_event[i] && (counters_o[i] != '1)) begin
        count_d = counters_o[i] + CounterWidth'(1);
      end
    end

    bz_tmr_reg #(
        .T(counter_t),
        .ResetValue(counter_t'('0))
    ) u_count (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .en_i(1'b1),
        .d_i(count_d),
        .q_o(counters_o[i]),
        .mismatch_o(counter_mismatch[i])
    );
  end

  // sticky flags, a set beats a clear
  sticky_t sticky_d;

  assign sticky_d = sticky_set | (sticky_o & ~sticky_clear_i);

  bz_tmr_reg #(
      .T(sticky_t),
      .ResetValue(sticky_t'('0))
  ) u_sticky (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(sticky_d),
      .q_o(sticky_o),
      .mismatch_o(sticky_mismatch)
  );

  always_comb begin
    events_o = '0;
    events_o.tmr_mismatch = (|counter_mismatch) || sticky_mismatch;
  end

  // assertions
`ifndef SYNTHESIS
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter_check
    cleared_to_zero :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        clear_counters_i |=> counters_o[i] == '0);

    counts_by_one :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !clear_counters_i |=> counters_o[i] == $past(
        counters_o[i]
    ) + CounterWidth'($past(
        count_event[i]
    ) && ($past(
        counters_o[i]
    ) != '1)));
  end

  set_beats_clear :
  assert property (@(posedge clk_i) disable iff (!rst_n) 1'b1 |=> (sticky_o & $past(
      sticky_set
  )) == $past(
      sticky_set
  ));

  cleared_without_set :
  assert property (@(posedge clk_i) disable iff (!rst_n) 1'b1 |=> (sticky_o & $past(
      sticky_clear_i & ~sticky_set
  )) == '0);
`endif

endmodule
