module formal_best
  import bz_pkg::*;
#(
    parameter int unsigned CodeWidth = 1
) (
    input logic                                   clk_i,
    input logic [LanesPerWord-1:0][CodeWidth-1:0] codes_i,
    input logic                                   error_i
);

  localparam int unsigned EntryWidth = ChannelWidth + CodeWidth;
  localparam int unsigned KeyWidth = CodeWidth + ChannelWidth;
  localparam int unsigned HistoryDepth = BestSelectLatency + WordsPerFrame - 1;
  localparam int unsigned AgeWidth = 4;

  // The harness counts cycles from power-up, the select starts in any state.
  /* verilator lint_off PROCASSINIT */
  logic [AgeWidth-1:0] age_q = '0;
  /* verilator lint_on PROCASSINIT */
  logic [PhaseWidth-1:0] quarter_q;
  logic [HistoryDepth-1:0][LanesPerWord-1:0][CodeWidth-1:0] codes_q;
  logic [HistoryDepth-1:0] errors_q;

  // words in quarter order in every cycle, from any first quarter
  always_ff @(posedge clk_i) begin
    if (age_q != '1) age_q <= age_q + AgeWidth'(1);
    quarter_q <= quarter_q + PhaseWidth'(1);
    codes_q   <= {codes_q[HistoryDepth-2:0], codes_i};
    errors_q  <= {errors_q[HistoryDepth-2:0], error_i};
  end

  logic valid;
  logic [PhaseWidth-1:0] quarter;
  logic [BestEntries-1:0][EntryWidth-1:0] list;
  logic error;
  logic parity_hit;
  logic mismatch;

  bz_best_select #(
      .CodeWidth(CodeWidth)
  ) u_select (
      .clk_i       (clk_i),
      .rst_ni      (3'b111),
      .valid_i     (1'b1),
      .quarter_i   (quarter_q),
      .codes_i     (codes_i),
      .error_i     (error_i),
      .valid_o     (valid),
      .quarter_o   (quarter),
      .list_o      (list),
      .error_o     (error),
      .parity_hit_o(parity_hit),
      .mismatch_o  (mismatch)
  );

  // the slot's words up to the one on list_o, later words as code 0
  logic [PhaseWidth-1:0] last_quarter;
  logic [NumChannels-1:0][CodeWidth-1:0] slot_codes;
  logic slot_error;

  assign last_quarter = quarter_q - PhaseWidth'(BestSelectLatency);

  always_comb begin
    slot_error = 1'b0;
    for (int w = 0; w < WordsPerFrame; w++) begin
      for (int j = 0; j < LanesPerWord; j++) begin
        slot_codes[LanesPerWord*w+j] = '0;
      end
      for (int back = 0; back < WordsPerFrame; back++) begin
        if (32'(last_quarter) == w + back) begin
          slot_codes[LanesPerWord*w+:LanesPerWord] = codes_q[BestSelectLatency-1+back];
          slot_error |= errors_q[BestSelectLatency-1+back];
        end
      end
    end
  end

  // entries as keys, and which channels the first k entries hold
  logic [BestEntries-1:0][KeyWidth-1:0] entry_key;
  logic [BestEntries-1:0][CodeWidth-1:0] entry_code;
  logic [BestEntries-1:0][ChannelWidth-1:0] entry_channel;
  logic [BestEntries:0][NumChannels-1:0] listed;

  always_comb begin
    listed[0] = '0;
    for (int k = 0; k < BestEntries; k++) begin
      entry_code[k] = list[k][CodeWidth-1:0];
      entry_channel[k] = list[k][EntryWidth-1:CodeWidth];
      entry_key[k] = {entry_code[k], ~entry_channel[k]};
      listed[k+1] = listed[k];
      if (entry_code[k] != '0) listed[k+1][entry_channel[k]] = 1'b1;
    end
  end

  // Entry k is the key that exactly k others exceed, and those are entries 0 to k-1. An
  // entry of code 0 follows every key of a code above 0, whatever its channel. Each list
  // is checked once the slot's word 0 came after power-up, so the proof of a list can
  // lean on the list before it.
  always_comb begin
    if (age_q >= AgeWidth'(BestSelectLatency)) begin
      assert (valid);
      assert (quarter == last_quarter);
      assert (!parity_hit);
      assert (!mismatch);
    end
    if (age_q >= AgeWidth'(BestSelectLatency) + AgeWidth'(last_quarter)) begin
      assert (error == slot_error);
      for (int k = 0; k < BestEntries; k++) begin
        if (entry_code[k] != '0) begin
          assert (slot_codes[entry_channel[k]] == entry_code[k]);
          for (int c = 0; c < NumChannels; c++) begin
            if ({slot_codes[c], ~ChannelWidth'(c)} > entry_key[k]) assert (listed[k][c]);
          end
        end else begin
          for (int c = 0; c < NumChannels; c++) begin
            if (slot_codes[c] != '0) assert (listed[k][c]);
          end
        end
      end
      for (int k = 0; k + 1 < BestEntries; k++) begin
        if (entry_code[k+1] != '0) assert (entry_key[k] > entry_key[k+1]);
      end
    end
  end

endmodule
