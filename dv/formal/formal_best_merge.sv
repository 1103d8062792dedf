module formal_best_merge_check
  import bz_pkg::*;
#(
    parameter int unsigned LowEntries  = 1,
    parameter int unsigned HighEntries = 1,
    parameter int unsigned OutEntries  = 2,
    parameter int unsigned CodeWidth   = BestCodeWidth
) (
    input logic [ LowEntries-1:0][ChannelWidth+CodeWidth-1:0] low_i,
    input logic [HighEntries-1:0][ChannelWidth+CodeWidth-1:0] high_i
);

  localparam int unsigned EntryWidth = ChannelWidth + CodeWidth;
  localparam int unsigned Entries = LowEntries + HighEntries;

  logic [OutEntries-1:0][EntryWidth-1:0] list;

  bz_best_merge #(
      .LowEntries (LowEntries),
      .HighEntries(HighEntries),
      .OutEntries (OutEntries),
      .CodeWidth  (CodeWidth)
  ) u_merge (
      .low_i (low_i),
      .high_i(high_i),
      .list_o(list)
  );

  function automatic logic [CodeWidth-1:0] code_of(input logic [EntryWidth-1:0] entry);
    return entry[CodeWidth-1:0];
  endfunction

  function automatic logic [ChannelWidth-1:0] channel_of(input logic [EntryWidth-1:0] entry);
    return entry[EntryWidth-1:CodeWidth];
  endfunction

  // higher code first, then the lower channel
  function automatic logic [EntryWidth-1:0] key_of(input logic [EntryWidth-1:0] entry);
    return {code_of(entry), ~channel_of(entry)};
  endfunction

  // the union, first list in front
  logic [Entries-1:0][EntryWidth-1:0] union_entries;

  assign union_entries = {high_i, low_i};

  // Lists as the select passes them: entries of a code above 0 first, in falling key
  // order, and entries of code 0 behind them with any channel, since the running list
  // restarts as zeros of channel 0. Only the channels of the entries above code 0 must
  // lie in the second list above those of the first.
  logic strict;

  always_comb begin
    strict = 1'b1;
    for (int k = 0; k + 1 < int'(LowEntries); k++) begin
      if (code_of(low_i[k]) == '0) assume (code_of(low_i[k+1]) == '0);
      if (code_of(low_i[k+1]) != '0) assume (key_of(low_i[k]) > key_of(low_i[k+1]));
      if (key_of(low_i[k]) <= key_of(low_i[k+1])) strict = 1'b0;
    end
    for (int k = 0; k + 1 < int'(HighEntries); k++) begin
      if (code_of(high_i[k]) == '0) assume (code_of(high_i[k+1]) == '0);
      if (code_of(high_i[k+1]) != '0) assume (key_of(high_i[k]) > key_of(high_i[k+1]));
      if (key_of(high_i[k]) <= key_of(high_i[k+1])) strict = 1'b0;
    end
    for (int i = 0; i < int'(LowEntries); i++) begin
      for (int j = 0; j < int'(HighEntries); j++) begin
        if (code_of(low_i[i]) != '0 && code_of(high_i[j]) != '0) begin
          assume (channel_of(high_i[j]) > channel_of(low_i[i]));
        end
        if (channel_of(high_i[j]) <= channel_of(low_i[i])) strict = 1'b0;
      end
    end
  end

  // Rank of an entry of the union: the entries of a code above 0 whose key exceeds its
  // own, or for the strict lists every entry whose key exceeds its own.
  logic [Entries-1:0][7:0] rank;
  logic [Entries-1:0][7:0] strict_rank;
  logic [7:0] listed;

  always_comb begin
    listed = '0;
    for (int n = 0; n < int'(Entries); n++) begin
      rank[n] = '0;
      strict_rank[n] = '0;
      if (code_of(union_entries[n]) != '0) listed += 8'd1;
      for (int m = 0; m < int'(Entries); m++) begin
        if (key_of(union_entries[m]) > key_of(union_entries[n])) begin
          strict_rank[n] += 8'd1;
          if (code_of(union_entries[m]) != '0) rank[n] += 8'd1;
        end
      end
    end
  end

  // Place k holds the entry of rank k while the union has one above code 0, then entries
  // of code 0. No output value occurs more often than in the union, so no entry is
  // doubled or made up. For strict lists every place is the entry of its rank.
  always_comb begin
    for (int k = 0; k < int'(OutEntries); k++) begin
      int unsigned outputs;
      int unsigned inputs;
      if (k < int'(listed)) begin
        assert (code_of(list[k]) != '0);
        for (int n = 0; n < int'(Entries); n++) begin
          if (code_of(union_entries[n]) != '0 && rank[n] == 8'(k)) begin
            assert (list[k] == union_entries[n]);
          end
        end
      end else begin
        assert (code_of(list[k]) == '0);
      end
      outputs = 0;
      inputs  = 0;
      for (int other = 0; other < int'(OutEntries); other++) begin
        if (list[other] == list[k]) outputs++;
      end
      for (int n = 0; n < int'(Entries); n++) begin
        if (union_entries[n] == list[k]) inputs++;
      end
      assert (outputs <= inputs);
      if (strict) begin
        for (int n = 0; n < int'(Entries); n++) begin
          if (strict_rank[n] == 8'(k)) assert (list[k] == union_entries[n]);
        end
      end
    end
  end

endmodule

// every list length that bz_best_select merges, at the full code
module formal_best_merge
  import bz_pkg::*;
(
    input logic [1:0][BestEntryWidth-1:0] pair_i,
    input logic [3:0][BestEntryWidth-1:0] quad_i,
    input logic [7:0][BestEntryWidth-1:0] half_i,
    input logic [11:0][BestEntryWidth-1:0] word_i
);

  // lanes into pairs
  formal_best_merge_check #(
      .LowEntries (1),
      .HighEntries(1),
      .OutEntries (2)
  ) u_pair (
      .low_i (pair_i[0]),
      .high_i(pair_i[1])
  );

  // pairs into quads
  formal_best_merge_check #(
      .LowEntries (2),
      .HighEntries(2),
      .OutEntries (4)
  ) u_quad (
      .low_i (quad_i[1:0]),
      .high_i(quad_i[3:2])
  );

  // quads into halves
  formal_best_merge_check #(
      .LowEntries (4),
      .HighEntries(4),
      .OutEntries (BestEntries)
  ) u_half (
      .low_i (half_i[3:0]),
      .high_i(half_i[7:4])
  );

  // halves into the word's list, and the word into the running list
  formal_best_merge_check #(
      .LowEntries (BestEntries),
      .HighEntries(BestEntries),
      .OutEntries (BestEntries)
  ) u_word (
      .low_i (word_i[5:0]),
      .high_i(word_i[11:6])
  );

endmodule
