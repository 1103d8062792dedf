module bz_best_merge
  import bz_pkg::*;
#(
    parameter int unsigned LowEntries  = BestEntries,
    parameter int unsigned HighEntries = BestEntries,
    parameter int unsigned OutEntries  = BestEntries,
    parameter int unsigned CodeWidth   = BestCodeWidth
) (
    input  logic [ LowEntries-1:0][ChannelWidth+CodeWidth-1:0] low_i,
    input  logic [HighEntries-1:0][ChannelWidth+CodeWidth-1:0] high_i,
    output logic [ OutEntries-1:0][ChannelWidth+CodeWidth-1:0] list_o
);

  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [CodeWidth-1:0] code;
  } item_t;

  item_t [ LowEntries-1:0] low;
  item_t [HighEntries-1:0] high;
  item_t [ OutEntries-1:0] list;

  assign low  = low_i;
  assign high = high_i;
  assign list_o = list;

  // Top OutEntries of two ordered lists by rank. Every channel of high lies above every
  // channel of low, so high passes low only with a higher code and no channel compare is
  // needed. Item i of low goes to place k when exactly k - i items of high pass it, and
  // the same for high.
  always_comb begin
    list = '0;
    for (int k = 0; k < int'(OutEntries); k++) begin
      for (int i = 0; i < int'(LowEntries) && i <= k; i++) begin
        int   ahead;
        logic passed;
        logic held;
        ahead  = k - i;
        passed = 1'b1;
        held   = 1'b1;
        if (ahead > 0 && ahead <= int'(HighEntries)) passed = high[ahead-1].code > low[i].code;
        if (ahead < int'(HighEntries)) held = !(high[ahead].code > low[i].code);
        if (ahead <= int'(HighEntries) && passed && held) list[k] |= low[i];
      end
      for (int j = 0; j < int'(HighEntries) && j <= k; j++) begin
        int   ahead;
        logic passed;
        logic held;
        ahead  = k - j;
        passed = 1'b1;
        held   = 1'b1;
        if (ahead > 0 && ahead <= int'(LowEntries)) passed = !(high[j].code > low[ahead-1].code);
        if (ahead < int'(LowEntries)) held = high[j].code > low[ahead].code;
        if (ahead <= int'(LowEntries) && passed && held) list[k] |= high[j];
      end
    end
  end

endmodule
