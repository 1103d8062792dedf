module bz_best_select
  import bz_pkg::*;
#(
    parameter int unsigned CodeWidth = BestCodeWidth
) (
    input  logic                                                clk_i,
    // the assertions read the reset copies as data in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic [             2:0]                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                valid_i,
    input  logic [  PhaseWidth-1:0]                             quarter_i,
    input  logic [LanesPerWord-1:0][             CodeWidth-1:0] codes_i,
    input  logic                                                error_i,
    output logic                                                valid_o,
    output logic [  PhaseWidth-1:0]                             quarter_o,
    output logic [ BestEntries-1:0][ChannelWidth+CodeWidth-1:0] list_o,
    output logic                                                error_o,
    output logic                                                parity_hit_o,
    output logic                                                mismatch_o
);

  localparam int unsigned QuadEntries = 4;
  localparam int unsigned Quads = LanesPerWord / QuadEntries;
  localparam int unsigned QuadLaneWidth = $clog2(QuadEntries);
  localparam int unsigned LaneWidth = $clog2(LanesPerWord);
  localparam logic [PhaseWidth-1:0] FirstQuarter = '0;

  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [CodeWidth-1:0] code;
  } item_t;

  typedef item_t [BestEntries-1:0] items_t;

  typedef struct packed {
    logic [QuadLaneWidth-1:0] lane;
    logic [CodeWidth-1:0] code;
  } quad_entry_t;

  typedef struct packed {
    logic [LaneWidth-1:0] lane;
    logic [CodeWidth-1:0] code;
  } word_entry_t;

  typedef quad_entry_t [Quads-1:0][QuadEntries-1:0] quad_stage_t;
  typedef word_entry_t [BestEntries-1:0] word_stage_t;

  typedef struct packed {
    logic valid;
    logic [PhaseWidth-1:0] quarter;
    logic error;
  } stage_ctl_t;

  // pairs, then quads, ordered
  item_t [Quads-1:0][QuadEntries-1:0] quad_items;
  quad_stage_t quad_d;
  quad_stage_t quad_q;
  logic quad_error;
  stage_ctl_t quad_ctl_d;
  stage_ctl_t quad_ctl_q;
  logic quad_ctl_mismatch;

  for (genvar g = 0; g < Quads; g++) begin : g_quad
    item_t [1:0][1:0] pair;

    for (genvar p = 0; p < 2; p++) begin : g_pair
      item_t low;
      item_t high;

      assign low = '{channel: ChannelWidth'(2 * p), code: codes_i[QuadEntries*g+2*p]};
      assign high = '{channel: ChannelWidth'(2 * p + 1), code: codes_i[QuadEntries*g+2*p+1]};

      bz_best_merge #(
          .LowEntries (1),
          .HighEntries(1),
          .OutEntries (2),
          .CodeWidth  (CodeWidth)
      ) u_pair_merge (
          .low_i (low),
          .high_i(high),
          .list_o(pair[p])
      );
    end

    bz_best_merge #(
        .LowEntries (2),
        .HighEntries(2),
        .OutEntries (QuadEntries),
        .CodeWidth  (CodeWidth)
    ) u_quad_merge (
        .low_i (pair[0]),
        .high_i(pair[1]),
        .list_o(quad_items[g])
    );
  end

  always_comb begin
    for (int g = 0; g < Quads; g++) begin
      for (int k = 0; k < QuadEntries; k++) begin
        quad_d[g][k] = '{
            lane: quad_items[g][k].channel[QuadLaneWidth-1:0],
            code: quad_items[g][k].code
        };
      end
    end
  end

  assign quad_ctl_d = '{valid: valid_i, quarter: quarter_i, error: error_i};

  bz_par_reg #(
      .Width($bits(quad_stage_t))
  ) u_quad_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (quad_d),
      .q_o    (quad_q),
      .error_o(quad_error)
  );

  bz_tmr_reg #(
      .T         (stage_ctl_t),
      .ResetValue('0)
  ) u_quad_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (quad_ctl_d),
      .q_o       (quad_ctl_q),
      .mismatch_o(quad_ctl_mismatch)
  );

  // halves, then the word's six
  word_stage_t word_d;
  word_stage_t word_q;
  logic word_error;
  stage_ctl_t word_ctl_d;
  stage_ctl_t word_ctl_q;
  logic word_ctl_mismatch;

  item_t [Quads-1:0][QuadEntries-1:0] quad_lists;
  items_t [1:0] half;
  items_t word;

  always_comb begin
    for (int g = 0; g < Quads; g++) begin
      for (int k = 0; k < QuadEntries; k++) begin
        quad_lists[g][k] = '{
            channel: ChannelWidth'(QuadEntries * g + 32'(quad_q[g][k].lane)),
            code: quad_q[g][k].code
        };
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    bz_best_merge #(
        .LowEntries (QuadEntries),
        .HighEntries(QuadEntries),
        .OutEntries (BestEntries),
        .CodeWidth  (CodeWidth)
    ) u_half_merge (
        .low_i (quad_lists[2*h]),
        .high_i(quad_lists[2*h+1]),
        .list_o(half[h])
    );
  end

  bz_best_merge #(
      .LowEntries (BestEntries),
      .HighEntries(BestEntries),
      .OutEntries (BestEntries),
      .CodeWidth  (CodeWidth)
  ) u_word_merge (
      .low_i (half[0]),
      .high_i(half[1]),
      .list_o(word)
  );

  always_comb begin
    for (int k = 0; k < BestEntries; k++) begin
      word_d[k] = '{lane: word[k].channel[LaneWidth-1:0], code: word[k].code};
    end
  end

  assign word_ctl_d = '{
          valid: quad_ctl_q.valid,
          quarter: quad_ctl_q.quarter,
          error: quad_ctl_q.error || quad_error
      };

  bz_par_reg #(
      .Width($bits(word_stage_t))
  ) u_word_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (word_d),
      .q_o    (word_q),
      .error_o(word_error)
  );

  bz_tmr_reg #(
      .T         (stage_ctl_t),
      .ResetValue('0)
  ) u_word_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (word_ctl_d),
      .q_o       (word_ctl_q),
      .mismatch_o(word_ctl_mismatch)
  );

  // running list, restarted by word 0 and by a word after a gap
  items_t list_d;
  items_t list_q;
  logic list_error;
  stage_ctl_t list_ctl_d;
  stage_ctl_t list_ctl_q;
  logic list_ctl_mismatch;
  logic restart;
  items_t running;
  items_t word_items;

  assign restart = word_ctl_q.quarter == FirstQuarter || !list_ctl_q.valid;
  assign running = restart ? '0 : list_q;

  always_comb begin
    for (int k = 0; k < BestEntries; k++) begin
      word_items[k] = '{channel: {word_ctl_q.quarter, word_q[k].lane}, code: word_q[k].code};
    end
  end

  bz_best_merge #(
      .LowEntries (BestEntries),
      .HighEntries(BestEntries),
      .OutEntries (BestEntries),
      .CodeWidth  (CodeWidth)
  ) u_list_merge (
      .low_i (running),
      .high_i(word_items),
      .list_o(list_d)
  );

  assign list_ctl_d = '{
          valid: word_ctl_q.valid,
          quarter: word_ctl_q.quarter,
          error: word_ctl_q.error || word_error || (!restart && (list_ctl_q.error || list_error))
      };

  bz_par_reg #(
      .Width($bits(items_t))
  ) u_list_reg (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .d_i    (list_d),
      .q_o    (list_q),
      .error_o(list_error)
  );

  bz_tmr_reg #(
      .T         (stage_ctl_t),
      .ResetValue('0)
  ) u_list_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (list_ctl_d),
      .q_o       (list_ctl_q),
      .mismatch_o(list_ctl_mismatch)
  );

  assign valid_o = list_ctl_q.valid;
  assign quarter_o = list_ctl_q.quarter;
  assign list_o = list_q;
  assign error_o = list_ctl_q.error || list_error;
  assign parity_hit_o = (quad_ctl_q.valid && quad_error) || (word_ctl_q.valid && word_error) ||
      (list_ctl_q.valid && list_error);
  assign mismatch_o = quad_ctl_mismatch || word_ctl_mismatch || list_ctl_mismatch;

`ifndef SYNTHESIS
  // verilog_format: off
  a_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   valid_i |-> ##BestSelectLatency
                   valid_o && quarter_o == $past(quarter_i, BestSelectLatency));

  a_no_extra_list :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
                   valid_o |-> $past(valid_i, BestSelectLatency));
  // verilog_format: on

  // ordered by key, code first and then the lower channel, with the channels of words
  // merged so far
  logic list_ordered;
  logic list_in_range;

  always_comb begin
    list_ordered  = 1'b1;
    list_in_range = 1'b1;
    for (int k = 0; k + 1 < BestEntries; k++) begin
      if (list_q[k].code < list_q[k+1].code) list_ordered = 1'b0;
      if (list_q[k+1].code != '0 && list_q[k].code == list_q[k+1].code &&
          list_q[k].channel >= list_q[k+1].channel) begin
        list_ordered = 1'b0;
      end
    end
    for (int k = 0; k < BestEntries; k++) begin
      if (list_q[k].code != '0 && list_q[k].channel[ChannelWidth-1-:PhaseWidth] > quarter_o) begin
        list_in_range = 1'b0;
      end
    end
  end

  a_list_ordered :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      valid_o && !error_o |-> list_ordered && list_in_range);
`endif

endmodule
