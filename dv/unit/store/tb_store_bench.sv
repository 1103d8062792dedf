module tb_store_bench
  import bz_pkg::*;
#(
    parameter bit Decoder = 1'b0,
    // as u_store in the top, which runs only the tests of the store's own reset
    parameter bit EnableReset = 1'b0
) (
    output bit          done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  localparam string Name = Decoder ? "decoder" : EnableReset ? "encoder enabled at reset" : "encoder";
  localparam param_map_t Map = Decoder ? DecoderMap : EncoderMap;
  localparam int unsigned Words = Decoder ? DecParamWords : ParamWords;
  localparam int unsigned Budget = Decoder ? DecScrubBudget : ScrubBudget;
  localparam int unsigned Round = Words + Budget;
  localparam int unsigned ScrubShare = Budget - ScrubReserve;
  localparam int unsigned LastAddr = Words - 1;
  // test_priority's words, past the scrub share's reports and the reserve's readbacks
  localparam int unsigned PriorityBase = Words - 220;
  localparam int unsigned TestCount = EnableReset ? 6 : 22;
  localparam int unsigned ReadbackLimit = 64;
  localparam int unsigned CycleLimit = 400000;

  typedef logic [ParamAddrWidth-1:0] addr_t;
  typedef logic [ParamDataWidth-1:0] data_t;
  typedef logic [GoldenCodeWidth-1:0] code_t;

  typedef struct {
    int unsigned cycle;
    logic we;
    addr_t addr;
    code_t wdata;
  } port_op_t;

  typedef struct {
    int unsigned cycle;
    addr_t addr;
    data_t data;
  } write_op_t;

  logic clk = 1'b0;
  logic [2:0] rst_n = 3'b000;
  logic [2:0] hard_rst_n = 3'b000;
  bz_cfg_t cfg = '0;
  logic enable = EnableReset;
  bz_ws_req_t ws_req = '0;
  bz_ws_rsp_t ws_rsp;
  bz_ws_status_t status;
  bz_param_hit_t hit = '0;
  bz_param_wr_t param_wr;
  bz_events_t events;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned tests_run = 0;

  data_t model[GoldenWords];
  port_op_t port_ops[$];
  write_op_t writes[$];
  int unsigned corrected_events = 0;
  int unsigned uncorrectable_events = 0;
  int unsigned mismatch_events = 0;
  int unsigned parity_events = 0;
  bit not_idle_seen = 1'b0;
  int unsigned last_load_cycle = 0;
  int unsigned worst_latency = 0;
  bit swept_before = 1'b0;
  int unsigned swept_rise_cycle = 0;
  int unsigned swept_rises = 0;
  int unsigned last_word_cycle = 0;
  int unsigned round_log[$];
  bit round_before = 1'b0;

  addr_t hit_fifo[$];
  bit flood = 1'b0;
  int unsigned flood_low = 1;
  int unsigned flood_high = Words - 2;

  bz_weight_store #(
      .Map        (Map),
      .Budget     (Budget),
      .EnableReset(EnableReset)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .hard_rst_ni(hard_rst_n),
      .cfg_i      (cfg),
      .enable_i   (enable),
      .ws_req_i   (ws_req),
      .ws_rsp_o   (ws_rsp),
      .status_o   (status),
      .param_hit_i(hit),
      .param_wr_o (param_wr),
      .events_o   (events)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // checks and reporting
  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR %s cycle %0d: %s", Name, cycle, what);
    end
  endtask

  // reference secded, extended hamming with data in the low bits
  function automatic code_t encode(input data_t data);
    logic [4:0] check_bits;
    int unsigned position;
    check_bits = '0;
    position   = 3;
    for (int i = 0; i < ParamDataWidth; i++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int j = 0; j < 5; j++) begin
        if (((position >> j) & 1) != 0) check_bits[j] ^= data[i];
      end
      position++;
    end
    return {^{check_bits, data}, check_bits, data};
  endfunction

  // word widths of the address maps in the specification
  function automatic int unsigned word_width(input addr_t addr);
    int unsigned a;
    a = 32'(addr);
    if (Decoder) begin
      if (a < 2048) return 8;
      if (a < 2176) return 16;
      if (a < 2248) return 8;
      if (a < 2250) return 16;
      return (a % 2 == 1) ? 16 : 8;
    end
    if (a < 64) return 12;
    if (a < 128) return 10;
    if (a < 192) return 16;
    if (a == 192) return 8;
    if (a < 265) return 8;
    if (a < 273) return 16;
    if (a < 2321) return 8;
    if (a < 2337) return 16;
    if (a < 2353) return 6;
    if (a < 2369) return 8;
    return (a % 2 == 1) ? 16 : 8;
  endfunction

  function automatic logic word_parity(input addr_t addr, input data_t data);
    data_t mask;
    mask = data_t'((32'd1 << word_width(addr)) - 1);
    return ^addr ^ ^(data & mask);
  endfunction

  // monitors, sampled in mid cycle
  always @(negedge clk) begin
    if (dut.u_golden.req_i) begin
      port_ops.push_back('{cycle, dut.u_golden.we_i, addr_t'(dut.u_golden.addr_i),
                         dut.u_golden.wdata_i});
    end
    if (param_wr.valid) begin
      check(param_wr.parity == word_parity(param_wr.addr, param_wr.data), $sformatf(
            "param_wr parity of word %0d", param_wr.addr));
      check(32'(param_wr.addr) < Words, $sformatf("param_wr address %0d", param_wr.addr));
      writes.push_back('{cycle, param_wr.addr, param_wr.data});
      if (32'(param_wr.addr) == LastAddr) last_word_cycle = cycle;
    end
    if (status.swept && !swept_before) begin
      swept_rise_cycle = cycle;
      swept_rises++;
    end
    swept_before = status.swept;
    if (status.ready && !ws_req.valid) check(0, "ready without a request");
    if (status.ready && rst_n != 3'b111) check(0, "ready in reset");
    if (status.round) round_log.push_back(cycle);
    if (status.round && round_before) check(0, "round pulse longer than a cycle");
    round_before = status.round;
    if (events.golden_corrected) corrected_events++;
    if (events.golden_uncorrectable) uncorrectable_events++;
    if (events.tmr_mismatch) mismatch_events++;
    if (events.parity_hit) parity_events++;
    if (!status.idle) not_idle_seen = 1'b1;
    if (ws_req.valid && ws_req.write) last_load_cycle = cycle;
  end

  // parity report driver
  always @(posedge clk) begin
    if (hit_fifo.size() != 0) begin
      hit <= '{valid: 1'b1, addr: hit_fifo.pop_front()};
    end else if (flood) begin
      hit <= '{valid: 1'b1, addr: addr_t'(flood_low + $urandom % (flood_high - flood_low + 1))};
    end else begin
      hit <= '0;
    end
  end

  task automatic set_run(input logic run);
    @(negedge clk);
    cfg.run = run;
  endtask

  task automatic tick(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic clear_logs();
    @(posedge clk);
    port_ops.delete();
    writes.delete();
    corrected_events = 0;
    uncorrectable_events = 0;
    mismatch_events = 0;
    parity_events = 0;
    not_idle_seen = 1'b0;
  endtask

  // one-cycle requests, valid in the cycle after the next edge
  task automatic send_load(input addr_t addr, input data_t data);
    @(posedge clk);
    ws_req <= '{valid: 1'b1, write: 1'b1, addr: addr, data: data};
    @(posedge clk);
    ws_req <= '0;
  endtask

  task automatic send_readback(input addr_t addr);
    @(posedge clk);
    ws_req <= '{valid: 1'b1, write: 1'b0, addr: addr, data: '0};
    @(posedge clk);
    ws_req <= '0;
  endtask

  task automatic readback(input addr_t addr, output data_t data, output logic uncorrectable,
                          output int unsigned latency);
    int unsigned start;
    send_readback(addr);
    start   = cycle - 1;
    latency = 0;
    do begin
      @(negedge clk);
      latency = cycle - start;
    end while (!ws_rsp.valid && latency < 4 * Round);
    data = ws_rsp.data;
    uncorrectable = ws_rsp.uncorrectable;
    check(ws_rsp.valid, $sformatf("readback of %0d got no response", addr));
  endtask

  task automatic readback_expect(input addr_t addr, input data_t expected, input logic bad);
    data_t data;
    logic uncorrectable;
    int unsigned latency;
    readback(addr, data, uncorrectable, latency);
    if (latency > worst_latency) worst_latency = latency;
    check(latency <= ReadbackLimit, $sformatf("readback latency %0d", latency));
    check(uncorrectable == bad, $sformatf("readback of %0d uncorrectable %0b", addr, uncorrectable
          ));
    if (!bad) begin
      check(data == expected, $sformatf("readback of %0d: %h, expected %h", addr, data, expected));
    end
  endtask

  task automatic wait_sweep_read(input addr_t addr);
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!(dut.u_golden.req_i && !dut.u_golden.we_i && dut.u_golden.addr_i == addr) &&
               waited < 2 * Round);
    check(waited < 2 * Round, $sformatf("no sweep read of %0d", addr));
  endtask

  // load a word so that its request falls offset cycles after the sweep reads it
  task automatic load_near_sweep(input addr_t addr, input data_t value, input int offset);
    bit seen;
    if (offset >= 1) begin
      wait_sweep_read(addr);
      repeat (offset - 1) @(posedge clk);
    end else begin
      wait_sweep_read(addr_t'(32'(addr) - 1 + offset));
    end
    send_load(addr, value);
    tick(2);
    @(negedge clk);
    seen = 1'b0;
    foreach (port_ops[i]) begin
      if (!port_ops[i].we && port_ops[i].addr == addr &&
          int'(port_ops[i].cycle) == int'(last_load_cycle) - offset) begin
        seen = 1'b1;
      end
    end
    check(seen, $sformatf("stimulus: no sweep read of %0d %0d cycles before its load", addr, offset
          ));
  endtask

  task automatic reset_block(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 3'b000;
    tick(cycles);
    rst_n <= 3'b111;
  endtask

  function automatic int unsigned count_port(input addr_t addr, input logic we,
                                             input int unsigned from, input int unsigned to);
    int unsigned count;
    count = 0;
    foreach (port_ops[i]) begin
      if (port_ops[i].addr == addr && port_ops[i].we == we && port_ops[i].cycle >= from &&
          port_ops[i].cycle <= to) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned count_writes(input addr_t addr, input int unsigned from,
                                               input int unsigned to);
    int unsigned count;
    count = 0;
    foreach (writes[i]) begin
      if (writes[i].addr == addr && writes[i].cycle >= from && writes[i].cycle <= to) count++;
    end
    return count;
  endfunction

  // Full rounds seen on the broadcast port, each cut at a write of word 0. With
  // strict set, every round is 0..last in consecutive cycles and nothing else.
  task automatic check_rounds(input int unsigned rounds, input bit strict, input bit data_check);
    int unsigned starts[$];
    int unsigned seen[Words];
    int unsigned first;
    int unsigned last;
    starts.delete();
    foreach (writes[i]) if (writes[i].addr == '0) starts.push_back(i);
    check(starts.size() > rounds, $sformatf("%0d rounds seen, %0d wanted", starts.size() - 1, rounds
          ));
    for (int r = 0; r + 1 < starts.size() && r < rounds; r++) begin
      first = starts[r];
      last  = starts[r+1];
      check(writes[last].cycle - writes[first].cycle <= Round, $sformatf(
            "round of %0d cycles", writes[last].cycle - writes[first].cycle));
      foreach (seen[a]) seen[a] = 0;
      for (int unsigned i = first; i < last; i++) begin
        seen[writes[i].addr]++;
        if (data_check) begin
          check(writes[i].data == model[writes[i].addr], $sformatf(
                "word %0d written %h, expected %h",
                writes[i].addr,
                writes[i].data,
                model[writes[i].addr]
                ));
        end
        if (strict) begin
          check(32'(writes[i].addr) == i - first, $sformatf(
                "sweep order: word %0d at step %0d", writes[i].addr, i - first));
          check(writes[i].cycle == writes[first].cycle + (i - first), "sweep not one per cycle");
        end
      end
      foreach (seen[a]) begin
        if (strict) check(seen[a] == 1, $sformatf("word %0d written %0d times", a, seen[a]));
        else check(seen[a] >= 1, $sformatf("word %0d missed in round %0d", a, r));
      end
    end
  endtask

  task automatic fill_golden();
    for (int a = 0; a < GoldenWords; a++) begin
      model[a] = data_t'($urandom);
      dut.u_golden.mem[a] = encode(model[a]);
    end
  endtask

  // sweep order and timing, idle
  task automatic test_sweep();
    clear_logs();
    tick(4 * Round + 50);
    @(negedge clk);
    check_rounds(3, 1'b1, 1'b1);
    check(!not_idle_seen, "store not idle without requests");
    check(uncorrectable_events == 0 && corrected_events == 0, "golden events on clean words");
    tests_run++;
  endtask

  // readback values and latency, corrected and uncorrectable words
  task automatic test_readback();
    addr_t single_addr;
    addr_t double_addr;
    for (int i = 0; i < 20; i++) begin
      addr_t a;
      a = addr_t'($urandom % Words);
      readback_expect(a, model[a], 1'b0);
    end
    single_addr = 12'd700;
    double_addr = 12'd701;
    dut.u_golden.mem[single_addr] = encode(model[single_addr]) ^ 22'h000400;
    dut.u_golden.mem[double_addr] = encode(model[double_addr]) ^ 22'h000401;
    readback_expect(single_addr, model[single_addr], 1'b0);
    readback_expect(double_addr, '0, 1'b1);
    dut.u_golden.mem[single_addr] = encode(model[single_addr]);
    dut.u_golden.mem[double_addr] = encode(model[double_addr]);

    // under a flood of parity reports
    flood = 1'b1;
    for (int i = 0; i < 10; i++) begin
      addr_t a;
      a = addr_t'($urandom % Words);
      tick($urandom % 100);
      readback_expect(a, model[a], 1'b0);
    end
    flood = 1'b0;
    tests_run++;
  endtask

  // write-back in the run state only
  task automatic test_write_back();
    addr_t a;
    int unsigned from;
    a = 12'd1234;
    set_run(1'b0);
    clear_logs();
    from = cycle;
    dut.u_golden.mem[a] = encode(model[a]) ^ 22'h000010;
    tick(Round + 20);
    @(negedge clk);
    check(count_port(a, 1'b1, from, cycle) == 0, "write-back in the configuration state");
    check(dut.u_golden.mem[a] == (encode(model[a]) ^ 22'h000010), "golden word changed");
    check(count_writes(a, from, cycle) >= 1, "corrected word not refreshed");
    foreach (writes[i]) begin
      if (writes[i].addr == a) check(writes[i].data == model[a], "corrected word wrong");
    end
    check(corrected_events >= 1, "no golden_corrected event");

    set_run(1'b1);
    clear_logs();
    from = cycle;
    tick(Round + 20);
    @(negedge clk);
    check(count_port(a, 1'b1, from, cycle) == 1, "no single write-back in the run state");
    foreach (port_ops[i]) begin
      if (port_ops[i].we && port_ops[i].addr == a) begin
        check(port_ops[i].wdata == encode(model[a]), "write-back codeword");
      end
    end
    check(dut.u_golden.mem[a] == encode(model[a]), "golden word not repaired");
    set_run(1'b0);
    tests_run++;
  endtask

  // a load in the cycles after the sweep read a word with a single error
  task automatic test_load_cancels_write_back();
    for (int offset = -1; offset <= 5; offset++) begin
      addr_t a;
      data_t value;
      a = addr_t'(1500 + 7 * (offset + 1));
      value = ~model[a];
      set_run(1'b1);
      dut.u_golden.mem[a] = encode(model[a]) ^ 22'h000002;
      clear_logs();
      load_near_sweep(a, value, offset);
      model[a] = value;
      tick(30);
      readback_expect(a, value, 1'b0);
      check(dut.u_golden.mem[a] == encode(value), $sformatf(
            "offset %0d: golden word %h after load, expected %h",
            offset,
            dut.u_golden.mem[a],
            encode(
                value
            )
            ));
      set_run(1'b0);
    end
    tests_run++;
  endtask

  // double error, sweep read at t, load from t-1 to t+2
  task automatic test_stale_uncorrectable();
    for (int step = 0; step < 8; step++) begin
      addr_t a;
      data_t value;
      int unsigned from;
      int offset;
      bit run;
      bz_ws_status_t status_before;
      offset = step / 2 - 1;
      run = step[0];
      a = addr_t'(1800 + 3 * step);
      value = model[a] ^ 16'h5a5a;
      set_run(run);
      dut.u_golden.mem[a] = encode(model[a]) ^ 22'h030000;
      tick(5);
      status_before = status;
      clear_logs();
      load_near_sweep(a, value, offset);
      from = cycle;
      model[a] = value;
      tick(20);
      @(negedge clk);
      check(count_writes(a, from, cycle) >= 1, "load scrub did not write the new word");
      foreach (writes[i]) begin
        if (writes[i].addr == a && writes[i].cycle >= from) begin
          check(writes[i].data == value, "stale word written after the load");
        end
      end
      check(uncorrectable_events == 0, "stale read counted uncorrectable");
      check(
          status.bad_valid == status_before.bad_valid && status.bad_addr == status_before.bad_addr,
          "stale read logged as bad");

      // still accepted as a priority request
      from = cycle;
      hit_fifo.push_back(a);
      tick(12);
      @(negedge clk);
      check(count_port(a, 1'b0, from, cycle) == 1, "report for a reloaded word dropped");
      readback_expect(a, value, 1'b0);
    end
    set_run(1'b0);
    tests_run++;
  endtask

  // uncorrectable word: not written, counted, logged, reports dropped until reloaded
  task automatic test_uncorrectable();
    addr_t a;
    data_t value;
    int unsigned from;
    a = 12'd321;
    set_run(1'b1);
    dut.u_golden.mem[a] = encode(model[a]) ^ 22'h100100;
    clear_logs();
    from = cycle;
    wait_sweep_read(a);
    tick(5);
    @(negedge clk);
    check(uncorrectable_events == 1, $sformatf("%0d uncorrectable events", uncorrectable_events));
    check(status.bad_valid && status.bad_addr == a, "bad address not logged");
    check(count_writes(a, from, cycle) == 0, "uncorrectable word written to the working copy");

    // reports for it are dropped
    from = cycle;
    repeat (20) hit_fifo.push_back(a);
    tick(60);
    @(negedge clk);
    check(count_port(a, 1'b0, from, cycle) == 0, "report for an uncorrectable word taken");

    // until it is loaded again
    value = model[a] ^ 16'h00ff;
    send_load(a, value);
    model[a] = value;
    tick(10);
    from = cycle;
    hit_fifo.push_back(a);
    tick(12);
    @(negedge clk);
    check(count_port(a, 1'b0, from, cycle) == 1, "report after reload not taken");
    check(count_writes(a, from - 12, cycle) >= 1, "reloaded word not written");
    foreach (writes[i]) begin
      if (writes[i].addr == a) check(writes[i].data == value, "reloaded word value");
    end
    check(dut.u_golden.mem[a] == encode(value), "reloaded golden word");
    set_run(1'b0);
    tests_run++;
  endtask

  // port priority, budget and reserve, one queue entry per address
  task automatic test_priority();
    int unsigned round_start;
    int unsigned wrap;
    int unsigned first_index;
    int unsigned scrubs;
    int unsigned slow;
    int unsigned position;
    addr_t sweep_next;
    addr_t write_back_addr;
    addr_t load_addr;
    addr_t readback_addr;
    addr_t queued[$];
    addr_t dropped_addr;
    data_t load_value;
    int unsigned reads[addr_t];
    port_op_t op;

    set_run(1'b1);
    write_back_addr = 12'd1600;
    load_addr = addr_t'(PriorityBase);
    readback_addr = addr_t'(PriorityBase + 20);
    dropped_addr = addr_t'(PriorityBase + 80);
    load_value = 16'hbeef;

    // start at a round boundary, spend the scrub share with reports far ahead of the sweep
    clear_logs();
    wait_sweep_read('0);
    round_start = cycle;
    for (int i = 0; i < ScrubShare; i++) hit_fifo.push_back(addr_t'(1700 + i));
    tick(ScrubShare + 10);

    // slow control still has its reserve
    slow = 0;
    for (int i = 0; i < ScrubReserve; i++) begin
      readback_expect(addr_t'(2000 + i), model[2000+i], 1'b0);
      slow++;
    end

    // everything below waits for the wrap
    dut.u_golden.mem[write_back_addr] = encode(model[write_back_addr]) ^ 22'h000008;
    repeat (5) hit_fifo.push_back(addr_t'(PriorityBase + 40));
    repeat (3) hit_fifo.push_back(addr_t'(PriorityBase + 41));
    for (int i = 0; i < 6; i++) hit_fifo.push_back(addr_t'(PriorityBase + 50 + i));
    hit_fifo.push_back(dropped_addr);
    tick(20);
    send_load(load_addr, load_value);
    model[load_addr] = load_value;
    tick(3);
    send_readback(readback_addr);
    wait_sweep_read('0);
    wrap = cycle;
    tick(40);
    @(negedge clk);

    // classify port operations of the first round
    sweep_next = '0;
    scrubs = 0;
    position = 0;
    foreach (port_ops[i]) begin
      op = port_ops[i];
      if (op.cycle >= wrap) break;
      if (op.cycle < round_start) continue;
      if (!op.we && op.addr == sweep_next) begin
        sweep_next++;
      end else begin
        position++;
        if (32'(op.addr) >= 1700 && 32'(op.addr) < 1700 + ScrubShare && !op.we) scrubs++;
      end
    end
    check(sweep_next == addr_t'(Words), $sformatf("sweep reached %0d in the round", sweep_next));
    check(scrubs == ScrubShare, $sformatf("%0d priority scrubs in a flooded round", scrubs));
    check(position == ScrubShare + slow, $sformatf("%0d interruptions", position));
    check(wrap - round_start <= Round, $sformatf("round of %0d cycles", wrap - round_start));

    // after the wrap: load, readback, write-back, the load scrub, the queue, the sweep
    first_index = 0;
    while (first_index < port_ops.size() && port_ops[first_index].cycle < wrap) first_index++;
    check(port_ops[first_index].addr == '0 && !port_ops[first_index].we, "wrap read of word 0");
    op = port_ops[first_index+1];
    check(op.we && op.addr == load_addr && op.wdata == encode(load_value), "load not first");
    op = port_ops[first_index+2];
    check(!op.we && op.addr == readback_addr, "readback not second");
    op = port_ops[first_index+3];
    check(op.we && op.addr == write_back_addr && op.wdata == encode(model[write_back_addr]),
          "write-back not third");
    op = port_ops[first_index+4];
    check(!op.we && op.addr == load_addr, "load scrub not first in the queue");
    for (int i = 5; i < 12; i++) begin
      op = port_ops[first_index+i];
      check(
          !op.we && ((32'(op.addr) >= PriorityBase + 40 && 32'(op.addr) <= PriorityBase + 41) ||
                       (32'(op.addr) >= PriorityBase + 50 && 32'(op.addr) <= PriorityBase + 55)),
          $sformatf("queued scrub %0d read word %0d", i, op.addr));
      reads[op.addr] = reads.exists(op.addr) ? reads[op.addr] + 1 : 1;
      check(port_ops[first_index+i].cycle == port_ops[first_index+4].cycle + (i - 4),
            "queued scrubs not back to back");
    end
    foreach (reads[a]) check(reads[a] == 1, $sformatf("word %0d scrubbed %0d times", a, reads[a]));
    op = port_ops[first_index+12];
    check(!op.we && op.addr == 12'd1, "sweep did not resume at word 1");
    check(count_port(dropped_addr, 1'b0, wrap, cycle) == 0, "report into a full queue taken");
    check(dut.u_golden.mem[write_back_addr] == encode(model[write_back_addr]), "write-back lost");
    readback_expect(load_addr, load_value, 1'b0);
    set_run(1'b0);
    tests_run++;
  endtask

  // spend the scrub share of the round that starts next
  task automatic exhaust_scrub_share();
    wait_sweep_read('0);
    for (int i = 0; i < ScrubShare; i++) hit_fifo.push_back(addr_t'(1700 + i));
    tick(ScrubShare + 10);
    @(negedge clk);
  endtask

  // write-backs held back by the budget, then met by a load or by the end of the run state
  task automatic test_held_write_back();
    addr_t a;
    data_t value;
    code_t damaged;
    set_run(1'b1);
    a = 12'd1650;
    value = ~model[a];
    exhaust_scrub_share();
    dut.u_golden.mem[a] = encode(model[a]) ^ 22'h000020;
    wait_sweep_read(a);
    tick(5);
    send_load(a, value);
    model[a] = value;
    clear_logs();
    wait_sweep_read('0);
    tick(20);
    @(negedge clk);
    foreach (port_ops[i]) begin
      if (port_ops[i].we && port_ops[i].addr == a) begin
        check(port_ops[i].wdata == encode(value), "held write-back issued after a load");
      end
    end
    check(dut.u_golden.mem[a] == encode(value), "held write-back overwrote a load");
    readback_expect(a, value, 1'b0);

    a = 12'd1660;
    damaged = encode(model[a]) ^ 22'h000020;
    exhaust_scrub_share();
    dut.u_golden.mem[a] = damaged;
    wait_sweep_read(a);
    tick(5);
    set_run(1'b0);
    clear_logs();
    wait_sweep_read('0);
    tick(20);
    @(negedge clk);
    check(count_port(a, 1'b1, 0, cycle) == 0, "write-back after leaving the run state");
    check(dut.u_golden.mem[a] == damaged, "golden word changed in the configuration state");
    dut.u_golden.mem[a] = encode(model[a]);
    tests_run++;
  endtask

  // a queued report of a word and a load of it one cycle later
  task automatic test_load_meets_scrub();
    addr_t a;
    data_t value;
    int unsigned from;
    int unsigned last_write;
    int unsigned last_read;
    a = 12'd1400;
    value = model[a] ^ 16'h0f0f;
    wait_sweep_read(12'd2000);
    hit_fifo.push_back(a);
    @(posedge clk);
    from = cycle;
    send_load(a, value);
    model[a] = value;
    tick(20);
    @(negedge clk);
    last_write = 0;
    last_read  = 0;
    foreach (port_ops[i]) begin
      if (port_ops[i].addr == a && port_ops[i].cycle >= from) begin
        if (port_ops[i].we) last_write = port_ops[i].cycle;
        else last_read = port_ops[i].cycle;
      end
    end
    check(last_write != 0 && last_read > last_write, "no scrub of the word after its load");
    check(count_writes(a, from, cycle) >= 1, "loaded word not written");
    foreach (writes[i]) begin
      if (writes[i].addr == a && writes[i].cycle >= from + 6) begin
        check(writes[i].data == value, "old word written after the load scrub");
      end
    end
    tests_run++;
  endtask

  // rounds under a flood of reports and loads
  task automatic test_flood();
    clear_logs();
    set_run(1'b1);
    flood_low = 1;
    flood_high = Words - 2;
    flood = 1'b1;
    for (int i = 0; i < 2 * 6 * Round / 300; i++) begin
      addr_t a;
      tick(150);
      a = addr_t'(1 + $urandom % (Words - 2));
      if (i % 2 == 0) send_load(a, model[a]);
      else readback_expect(a, model[a], 1'b0);
    end
    flood = 1'b0;
    tick(Round + 10);
    @(negedge clk);
    check_rounds(6, 1'b0, 1'b1);
    set_run(1'b0);
    tests_run++;
  endtask

  // reset with a load in flight
  task automatic test_reset();
    code_t snapshot[GoldenWords];
    for (int delay = 0; delay < 5; delay++) begin
      addr_t a;
      data_t value;
      bit changed_other;
      a = addr_t'(900 + delay);
      value = ~model[a];
      flood = 1'b1;
      tick(50 + $urandom % 50);
      @(negedge clk);
      foreach (snapshot[i]) snapshot[i] = dut.u_golden.mem[i];
      fork
        send_load(a, value);
        begin
          tick(delay);
          reset_block(4);
        end
      join
      flood = 1'b0;
      changed_other = 1'b0;
      foreach (snapshot[i]) begin
        if (i != a && dut.u_golden.mem[i] != snapshot[i]) changed_other = 1'b1;
      end
      check(!changed_other, $sformatf("reset %0d cycles after a load changed another word", delay));
      check(dut.u_golden.mem[a] == snapshot[a] || dut.u_golden.mem[a] == encode(value),
            "loaded word neither old nor new after reset");
      if (dut.u_golden.mem[a] == encode(value)) model[a] = value;
      $display("reset %0d cycles after the load: load %s", delay, dut.u_golden.mem[a] == encode(
               value) ? "completed" : "not written");

      // working copy restored within a round
      clear_logs();
      tick(2 * Round + 10);
      @(negedge clk);
      check_rounds(1, 1'b1, 1'b1);
    end
    tests_run++;
  endtask

  // upsets in a triplicated copy and in the array
  task automatic test_upsets();
    addr_t a;
    clear_logs();
    tick(100);
    @(negedge clk);
    dut.u_sweep.u_pointer.g_copy[0].value_q = dut.u_sweep.u_pointer.g_copy[0].value_q ^ 12'h041;
    tick(300);
    @(negedge clk);
    dut.u_sweep.u_budget.g_copy[1].value_q = dut.u_sweep.u_budget.g_copy[1].value_q ^ 8'h80;
    tick(300);
    @(negedge clk);
    dut.u_queue.u_entries.g_copy[2].value_q = dut.u_queue.u_entries.g_copy[2].value_q ^ 1'b1;
    tick(300);
    @(negedge clk);
    dut.u_port.u_port_ctrl.g_copy[1].value_q = dut.u_port.u_port_ctrl.g_copy[1].value_q ^ 5'b01000;
    a = 12'd2000;
    dut.u_golden.mem[a] = dut.u_golden.mem[a] ^ 22'h200000;
    tick(3 * Round);
    @(negedge clk);
    check(mismatch_events == 4, $sformatf("%0d tmr mismatch cycles for 4 upsets", mismatch_events));
    check(corrected_events >= 1, "array upset not corrected");
    check_rounds(2, 1'b1, 1'b1);
    dut.u_golden.mem[a] = encode(model[a]);

    // an upset bad mark drops reports only until the sweep passes the word
    a = 12'd1111;
    wait_sweep_read(12'd1200);
    @(negedge clk);
    dut.u_marks.bad_q[a] = 1'b1;
    clear_logs();
    hit_fifo.push_back(a);
    tick(12);
    @(negedge clk);
    check(count_port(a, 1'b0, 0, cycle) == 0, "report taken despite a set mark");
    wait_sweep_read(a);
    tick(5);
    clear_logs();
    hit_fifo.push_back(a);
    tick(12);
    @(negedge clk);
    check(count_port(a, 1'b0, 0, cycle) == 1, "upset mark not cleared by the sweep");
    check(parity_events == 0, "parity event without an upset mark copy");

    // an upset in a group's copy of the mark set is caught by its parity and writes nothing
    do @(negedge clk); while (!dut.u_marks.g_mark_group[23].set_q[7]);
    a = addr_t'(23 * 64) + addr_t'(dut.u_marks.g_mark_group[23].set_q[5:0]);
    check(!dut.u_marks.g_mark_group[23].set_q[6] && !dut.u_marks.bad_q[a],
          "stimulus: word already marked");
    dut.u_marks.g_mark_group[23].set_q = dut.u_marks.g_mark_group[23].set_q ^ 8'h40;
    tick(3);
    @(negedge clk);
    check(dut.u_marks.bad_q[a] == 1'b0, "upset mark copy set a mark");
    check(parity_events == 1, $sformatf("%0d parity events for one upset mark copy", parity_events
          ));

    // an upset address bit in the port register never redirects a load
    a = 12'd1320;
    begin
      code_t other_before;
      code_t own_before;
      other_before = dut.u_golden.mem[a^12'h008];
      own_before   = dut.u_golden.mem[a];
      send_load(a, ~model[a]);
      @(posedge clk);
      @(negedge clk);
      check(dut.u_golden.req_i && dut.u_golden.we_i && dut.u_golden.addr_i == a,
            "stimulus: load not on the port");
      dut.u_port.u_port_data.data_q = dut.u_port.u_port_data.data_q ^ (1 << (GoldenCodeWidth + 3));
      tick(3);
      @(negedge clk);
      check(dut.u_golden.mem[a^12'h008] == other_before, "upset port address wrote another word");
      check(dut.u_golden.mem[a] == own_before, "load with an upset port register written");
    end

    // a readback blocked the same way still answers, flagged uncorrectable
    a = 12'd1330;
    begin
      int unsigned waited;
      send_readback(a);
      @(posedge clk);
      @(negedge clk);
      check(dut.u_golden.req_i && !dut.u_golden.we_i && dut.u_golden.addr_i == a,
            "stimulus: readback not on the port");
      dut.u_port.u_port_data.data_q = dut.u_port.u_port_data.data_q ^ (1 << (GoldenCodeWidth + 5));
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!ws_rsp.valid && waited < ReadbackLimit);
      check(ws_rsp.valid && ws_rsp.uncorrectable, "blocked readback not answered as uncorrectable");
      readback_expect(a, model[a], 1'b0);
    end

    // and a blocked sweep read writes nothing
    wait_sweep_read(12'd1340);
    dut.u_port.u_port_data.data_q = dut.u_port.u_port_data.data_q ^ (1 << (GoldenCodeWidth + 4));
    clear_logs();
    tick(8);
    @(negedge clk);
    check(count_writes(12'd1340, 0, cycle) == 0 && count_writes(12'd1340 ^ 12'h010, 0, cycle) == 0,
          "blocked sweep read wrote the working copy");
    foreach (writes[i]) begin
      check(writes[i].data == model[writes[i].addr], "wrong word after a blocked read");
    end
    tests_run++;
  endtask

  // a request held until the store takes it, as slow control drives it
  task automatic hold_request(input bz_ws_req_t request, output int unsigned taken);
    @(posedge clk);
    ws_req <= request;
    do @(negedge clk); while (!status.ready);
    taken = cycle;
    @(posedge clk);
    ws_req <= '0;
  endtask

  task automatic hold_load(input addr_t addr, input data_t data, output int unsigned taken);
    hold_request('{valid: 1'b1, write: 1'b1, addr: addr, data: data}, taken);
  endtask

  function automatic int unsigned count_rounds(input int unsigned from, input int unsigned to);
    int unsigned count;
    count = 0;
    foreach (round_log[i]) if (round_log[i] >= from && round_log[i] <= to) count++;
    return count;
  endfunction

  // held requests are taken in their second cycle, and a load waits while the budget is spent
  task automatic test_ready();
    int unsigned start;
    int unsigned taken;
    int unsigned wrap_read;
    addr_t a;
    data_t value;
    data_t data;
    logic uncorrectable;
    int unsigned latency;

    for (int i = 0; i < 6; i++) begin
      a = addr_t'(300 + 11 * i);
      value = data_t'($urandom);
      @(negedge clk);
      start = cycle;
      hold_load(a, value, taken);
      model[a] = value;
      check(taken == start + 2, $sformatf("held load taken %0d cycles after it was presented",
                                          taken - start - 1));
      tick(2);
      @(negedge clk);
      check(dut.u_golden.mem[a] == encode(value), "held load not written");

      @(negedge clk);
      start = cycle;
      hold_request('{valid: 1'b1, write: 1'b0, addr: a, data: '0}, taken);
      check(taken == start + 2, $sformatf("held readback taken %0d cycles after it was presented",
                                          taken - start - 1));
      do @(negedge clk); while (!ws_rsp.valid && cycle < taken + 10);
      check(ws_rsp.valid && cycle == taken + 4, $sformatf(
            "readback answered %0d cycles after it was taken", cycle - taken));
      check(ws_rsp.data == value && !ws_rsp.uncorrectable, "held readback data");
    end

    // a readback past the map is taken at once
    @(negedge clk);
    start = cycle;
    hold_request('{valid: 1'b1, write: 1'b0, addr: addr_t'(Words + 5), data: '0}, taken);
    check(taken == start + 1, "readback past the map not taken at once");

    // spend the round's budget, then hold a load: no take until the sweep wraps
    a = 12'd1100;
    value = ~model[a];
    exhaust_scrub_share();
    for (int i = 0; i < ScrubReserve; i++) begin
      readback(addr_t'(2000 + i), data, uncorrectable, latency);
    end
    clear_logs();
    @(negedge clk);
    start = cycle;
    hold_load(a, value, taken);
    check(taken > start + 100, $sformatf("load taken %0d cycles into a spent round",
                                         taken - start));
    wrap_read = 0;
    foreach (port_ops[i]) begin
      if (port_ops[i].cycle >= start && port_ops[i].cycle < taken && port_ops[i].addr == addr_t'(a)
          && port_ops[i].we) begin
        check(0, "load written before it was taken");
      end
      if (port_ops[i].cycle >= start && !port_ops[i].we && port_ops[i].addr == '0 && wrap_read == 0)
        wrap_read = port_ops[i].cycle;
    end
    // word 0 is on the port in the cycle after its grant, which renews the budget
    check(wrap_read != 0 && taken == wrap_read, $sformatf(
          "load taken at %0d, sweep read of word 0 at %0d", taken, wrap_read));
    tick(3);
    @(negedge clk);
    check(dut.u_golden.mem[a] == encode(value), "load held off by the budget not written");
    model[a] = value;
    tests_run++;
  endtask

  // one round pulse per pass, with the working-copy write of the last word
  task automatic test_round();
    int unsigned first;
    int unsigned taken;
    addr_t a;
    clear_logs();
    round_log.delete();
    tick(3 * Words + 20);
    @(negedge clk);
    check(round_log.size() == 3, $sformatf("%0d round pulses in three idle passes",
                                           round_log.size()));
    for (int i = 1; i < round_log.size(); i++) begin
      check(round_log[i] - round_log[i-1] == Words, $sformatf(
            "idle round of %0d cycles", round_log[i] - round_log[i-1]));
    end
    foreach (round_log[i]) begin
      bit seen;
      seen = 1'b0;
      foreach (writes[j]) if (writes[j].cycle == round_log[i] && 32'(writes[j].addr) == LastAddr)
        seen = 1'b1;
      check(seen, "round pulse without the write of the last word");
    end

    // A load with its scrub, a readback and a priority scrub of the last word take four
    // cycles from the round. The scrub's write of the last word ends no round.
    first = round_log[round_log.size()-1];
    round_log.delete();
    clear_logs();
    a = 12'd700;
    hold_load(a, model[a], taken);
    tick(20);
    hold_request('{valid: 1'b1, write: 1'b0, addr: a, data: '0}, taken);
    hit_fifo.push_back(addr_t'(LastAddr));
    tick(20);
    @(negedge clk);
    check(count_writes(addr_t'(LastAddr), 0, cycle) == 1, "stimulus: last word not scrubbed");
    do @(negedge clk); while (round_log.size() == 0);
    check(round_log[0] - first == Words + 4, $sformatf(
          "round with a load, a readback and a scrub of %0d cycles", round_log[0] - first));

    // no pulse while disabled, a full pass after the enable
    @(negedge clk);
    enable = 1'b0;
    round_log.delete();
    tick(Words + 20);
    @(negedge clk);
    check(round_log.size() == 0, "round pulse while disabled");
    first = cycle;
    enable = 1'b1;
    do @(negedge clk); while (round_log.size() == 0 && cycle < first + 2 * Round);
    check(round_log.size() == 1 && round_log[0] - first == Words + 4, $sformatf(
          "first round %0d cycles after the enable", round_log[0] - first));
    tests_run++;
  endtask

  // A reset in mid-sweep restarts at word 0 with queue and marks cleared, and the first
  // round pulse after it ends a full pass. The golden words keep their contents.
  task automatic test_reset_mid_sweep();
    code_t snapshot[GoldenWords];
    int unsigned released;
    int unsigned first_read;
    addr_t marked;
    bit other_changed;

    set_run(1'b1);
    exhaust_scrub_share();
    for (int i = 0; i < 4; i++) hit_fifo.push_back(addr_t'(PriorityBase + 60 + i));
    marked = 12'd1900;
    wait_sweep_read(12'd1000);
    @(negedge clk);
    dut.u_marks.bad_q[marked] = 1'b1;
    check(dut.u_queue.queue_q != '0, "stimulus: no scrub waiting in the queue");
    foreach (snapshot[i]) snapshot[i] = dut.u_golden.mem[i];
    clear_logs();
    round_log.delete();
    reset_block(4);
    released = cycle;
    @(negedge clk);
    check(dut.u_queue.queue_q == '0, "queue not cleared by the reset");
    check(dut.u_marks.bad_q[marked] == 1'b0, "mark not cleared by the reset");
    do @(negedge clk); while (round_log.size() == 0 && cycle < released + 2 * Round);
    check(round_log.size() == 1, "no round pulse after the reset");
    check(round_log[0] >= released + Words, $sformatf(
          "first round pulse %0d cycles after the reset", round_log[0] - released));
    first_read = 0;
    foreach (port_ops[i]) begin
      if (port_ops[i].cycle >= released && first_read == 0) begin
        first_read = port_ops[i].cycle;
        check(!port_ops[i].we && port_ops[i].addr == '0, $sformatf(
              "first access after the reset to word %0d", port_ops[i].addr));
      end
      if (port_ops[i].cycle >= released && 32'(port_ops[i].addr) >= PriorityBase + 60 &&
          32'(port_ops[i].addr) < PriorityBase + 64 && port_ops[i].cycle < round_log[0] - 1000) begin
        check(0, "queued scrub served after the reset");
      end
    end
    begin
      int unsigned after[$];
      foreach (writes[i]) if (writes[i].cycle >= released && writes[i].cycle <= round_log[0])
        after.push_back(i);
      check(after.size() == Words, $sformatf("%0d writes in the pass after the reset",
                                             after.size()));
      foreach (after[i]) begin
        check(32'(writes[after[i]].addr) == i, $sformatf("pass after the reset wrote word %0d at step %0d",
                                                        writes[after[i]].addr, i));
      end
    end
    other_changed = 1'b0;
    foreach (snapshot[i]) if (dut.u_golden.mem[i] != snapshot[i]) other_changed = 1'b1;
    check(!other_changed, "golden word changed by the reset");
    set_run(1'b0);
    tests_run++;
  endtask

  // A load held by slow control meets a reset in each cycle around its take. It is written
  // either way: before the reset if it was taken, after it otherwise.
  task automatic test_load_across_reset();
    code_t snapshot[GoldenWords];
    for (int offset = 0; offset < 6; offset++) begin
      addr_t a;
      data_t value;
      int unsigned presented;
      int unsigned taken;
      int unsigned reset_at;
      bit other_changed;
      a = addr_t'(950 + offset);
      value = ~model[a];
      tick(50 + $urandom % 50);
      @(negedge clk);
      foreach (snapshot[i]) snapshot[i] = dut.u_golden.mem[i];
      presented = cycle + 1;
      fork
        hold_load(a, value, taken);
        begin
          @(posedge clk);
          repeat (offset) @(posedge clk);
          rst_n <= 3'b000;
          reset_at = cycle + 1;
          tick(4);
          rst_n <= 3'b111;
        end
      join
      tick(5);
      @(negedge clk);
      model[a] = value;
      other_changed = 1'b0;
      foreach (snapshot[i]) if (i != a && dut.u_golden.mem[i] != snapshot[i]) other_changed = 1'b1;
      check(!other_changed, $sformatf("reset %0d cycles into a load changed another word", offset));
      check(dut.u_golden.mem[a] == encode(value), $sformatf(
            "load met by a reset %0d cycles after it was presented was lost", offset));
      check((taken < reset_at) == (offset >= 2), $sformatf(
            "reset %0d cycles after the load: taken at %0d, reset at %0d", offset, taken, reset_at));
      $display("%s: reset %0d cycles after a held load: taken %0s the reset", Name, offset,
               taken < reset_at ? "before" : "after");
    end

    // a readback taken just before a reset gets no answer, one held through it does
    for (int offset = 1; offset <= 2; offset++) begin
      addr_t a;
      int unsigned taken;
      int unsigned answers;
      a = 12'd960;
      answers = 0;
      fork
        hold_request('{valid: 1'b1, write: 1'b0, addr: a, data: '0}, taken);
        begin
          @(posedge clk);
          repeat (offset) @(posedge clk);
          rst_n <= 3'b000;
          tick(4);
          rst_n <= 3'b111;
        end
        repeat (20) begin
          @(negedge clk);
          if (ws_rsp.valid) begin
            answers++;
            check(ws_rsp.data == model[a], "readback after a reset answered wrong data");
          end
        end
      join
      check(answers == (offset == 1 ? 1 : 0), $sformatf(
            "readback met by a reset %0d cycles after it was presented: %0d answers", offset,
            answers));
    end
    tests_run++;
  endtask

  // disabled from reset with random golden words, as after power-up
  task automatic test_disabled();
    bz_ws_status_t status_before;
    addr_t loaded[$];
    addr_t a;
    data_t value;
    for (int i = 0; i < GoldenWords; i++) dut.u_golden.mem[i] = code_t'({$urandom, $urandom});
    tick(2);
    @(negedge clk);
    status_before = status;
    check(!status.swept, "swept set after reset while disabled");
    clear_logs();
    flood_low = 0;
    flood_high = Words - 1;
    flood = 1'b1;
    tick(Round + 100);

    // one upset enable copy and one upset lookup copy of a mark group
    @(negedge clk);
    dut.u_enable.g_copy[0].value_q = dut.u_enable.g_copy[0].value_q | 2'b10;
    tick(3);
    @(negedge clk);
    dut.u_marks.g_mark_group[5].lookup_q = dut.u_marks.g_mark_group[5].lookup_q ^ 8'h01;
    tick(10);

    // loads land in the golden copy and read back, a corrected word reads back too
    for (int i = 0; i < 8; i++) begin
      a = addr_t'(500 + 37 * i);
      value = data_t'($urandom);
      send_load(a, value);
      model[a] = value;
      loaded.push_back(a);
      tick(4);
      readback_expect(a, value, 1'b0);
      check(dut.u_golden.mem[a] == encode(value), $sformatf("load of %0d while disabled", a));
    end
    a = addr_t'(900);
    model[a] = data_t'($urandom);
    dut.u_golden.mem[a] = encode(model[a]) ^ 22'h000040;
    readback_expect(a, model[a], 1'b0);
    loaded.push_back(a);
    flood = 1'b0;
    tick(20);
    @(negedge clk);

    check(writes.size() == 0, $sformatf("%0d working-copy writes while disabled", writes.size()));
    check(corrected_events == 0 && uncorrectable_events == 0 && parity_events == 0, $sformatf(
          "events while disabled: %0d corrected, %0d uncorrectable, %0d parity",
          corrected_events,
          uncorrectable_events,
          parity_events
          ));
    check(mismatch_events == 1, $sformatf(
          "%0d tmr mismatch cycles for one enable upset", mismatch_events));
    check(status.bad_valid == status_before.bad_valid && status.bad_addr == status_before.bad_addr,
          "bad-address log changed while disabled");
    check(swept_rises == 0 && !status.swept, "swept while disabled");
    check(status.idle, "store not idle while disabled");

    // the port saw the loads and readbacks and nothing else, so no priority scrub
    check(port_ops.size() == 17, $sformatf(
          "%0d port operations for 8 loads and 9 readbacks", port_ops.size()));
    foreach (port_ops[i]) begin
      bit known;
      known = 1'b0;
      foreach (loaded[j]) if (port_ops[i].addr == loaded[j]) known = 1'b1;
      check(known, $sformatf("port operation on word %0d while disabled", port_ops[i].addr));
    end
    foreach (loaded[j]) begin
      int unsigned reads;
      reads = count_port(loaded[j], 1'b0, 0, cycle);
      check(reads == 1, $sformatf("word %0d read %0d times for one readback", loaded[j], reads));
    end
    tests_run++;
  endtask

  // check that writes from one sweep pass start at word 0 and cover every word in order
  task automatic check_pass(input int unsigned enabled_cycle);
    check(
        port_ops.size() != 0 && port_ops[0].addr == '0 && !port_ops[0].we &&
          port_ops[0].cycle <= enabled_cycle + 2,
        "sweep did not start at word 0 on enable");
    check(writes.size() >= Words, $sformatf("%0d writes in a pass", writes.size()));
    if (writes.size() < Words) return;
    for (int unsigned i = 0; i < Words; i++) begin
      check(32'(writes[i].addr) == i && writes[i].cycle == writes[0].cycle + i, $sformatf(
            "pass step %0d wrote word %0d at cycle %0d", i, writes[i].addr, writes[i].cycle));
    end
    check(swept_rises == 1, $sformatf("swept rose %0d times in a pass", swept_rises));
    check(
        swept_rise_cycle == writes[Words-1].cycle + 1, $sformatf(
        "swept rose at cycle %0d, last word written at %0d", swept_rise_cycle, writes[Words-1].cycle
        ));
  endtask

  // enabling starts a pass at word 0, swept follows its last write and falls on disable
  task automatic test_enable();
    int unsigned enabled_cycle;
    int unsigned disabled_cycle;
    fill_golden();
    clear_logs();
    swept_rises = 0;
    @(negedge clk);
    enable = 1'b1;
    enabled_cycle = cycle;
    tick(Round + 50);
    @(negedge clk);
    check_pass(enabled_cycle);
    check(status.swept, "swept not held");
    check(uncorrectable_events == 0 && corrected_events == 0, "golden events on clean words");

    // disabled in mid-round, enabled again
    wait_sweep_read(addr_t'(1000));
    @(negedge clk);
    enable = 1'b0;
    disabled_cycle = cycle;
    @(negedge clk);
    check(!status.swept, "swept did not fall on disable");
    tick(20);
    @(negedge clk);
    foreach (writes[i]) begin
      check(writes[i].cycle <= disabled_cycle + 1, "sweep write after disable");
    end
    clear_logs();
    swept_rises = 0;
    @(negedge clk);
    enable = 1'b1;
    enabled_cycle = cycle;
    tick(Round + 50);
    @(negedge clk);
    check_pass(enabled_cycle);

    // an uncorrectable last word ends the pass as well
    @(negedge clk);
    enable = 1'b0;
    tick(3);
    dut.u_golden.mem[Words-1] = encode(model[Words-1]) ^ 22'h000300;
    clear_logs();
    swept_rises = 0;
    @(negedge clk);
    enable = 1'b1;
    enabled_cycle = cycle;
    tick(Round + 50);
    @(negedge clk);
    foreach (writes[i]) begin
      check(32'(writes[i].addr) != Words - 1, "bad last word written");
    end
    check(uncorrectable_events == 1, $sformatf("%0d uncorrectable events in the pass",
                                               uncorrectable_events));
    check(swept_rises == 1 && status.swept, "swept did not rise after a bad last word");
    dut.u_golden.mem[Words-1] = encode(model[Words-1]);
    tests_run++;
  endtask

  // disabled with a logged bad address, damaged words and reports in the run state
  task automatic test_disable_keeps_log();
    bz_ws_status_t status_before;
    code_t double_word;
    code_t single_word;
    check(status.bad_valid, "stimulus: no bad address logged");
    @(negedge clk);
    enable = 1'b0;
    tick(3);
    @(negedge clk);
    status_before = status;
    double_word = encode(model[600]) ^ 22'h000300;
    single_word = encode(model[601]) ^ 22'h000004;
    dut.u_golden.mem[600] = double_word;
    dut.u_golden.mem[601] = single_word;
    set_run(1'b1);
    clear_logs();
    flood_low = 590;
    flood_high = 610;
    flood = 1'b1;
    tick(Round + 50);
    flood = 1'b0;
    tick(10);
    @(negedge clk);
    check(port_ops.size() == 0, $sformatf("%0d port operations while disabled", port_ops.size()));
    check(writes.size() == 0, "working-copy write while disabled");
    check(corrected_events == 0 && uncorrectable_events == 0 && parity_events == 0,
          "events while disabled");
    check(status.bad_valid == status_before.bad_valid && status.bad_addr == status_before.bad_addr,
          "bad-address log changed while disabled");
    check(dut.u_golden.mem[600] == double_word && dut.u_golden.mem[601] == single_word,
          "golden word changed while disabled");
    readback_expect(addr_t'(601), model[601], 1'b0);
    readback_expect(addr_t'(600), '0, 1'b1);
    set_run(1'b0);
    dut.u_golden.mem[600] = encode(model[600]);
    dut.u_golden.mem[601] = encode(model[601]);
    @(negedge clk);
    enable = 1'b1;
    tick(Round + 50);
    tests_run++;
  endtask

  // a single-bit error in the golden word eight ahead of the sweep, in the run state
  task automatic plant_single_error(input code_t flip, output addr_t a, output code_t clean);
    set_run(1'b1);
    tick(2);
    @(negedge clk);
    a = addr_t'((32'(dut.u_sweep.sweep_o) + 8) % Words);
    clean = dut.u_golden.mem[a];
    check(clean == encode(model[a]), $sformatf("stimulus: word %0d not clean", a));
    dut.u_golden.mem[a] = clean ^ flip;
  endtask

  // A write-back is pending in the run state and the run bit falls in the cycle before the
  // edge that grants it. The port must take at that edge the operation its register inputs
  // held before the fall: one that follows the new run value would, under clock skew, let
  // one capture mix the write enable of the old value with the address of the new one.
  task automatic test_run_split();
    addr_t a;
    code_t clean;
    int unsigned waited;
    logic [$bits(dut.u_port.port_ctrl_d)-1:0] ctrl_before;
    logic [$bits(dut.u_port.port_data_d)-1:0] data_before;
    plant_single_error(22'h000010, a, clean);

    // the cycle before the grant edge
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!dut.u_port.grant_write_back && waited < 100);
    check(dut.u_port.grant_write_back && dut.u_port.port_ctrl_d.we &&
              dut.u_port.port_data_d.addr == a && dut.u_port.port_data_d.wdata == clean,
          $sformatf("stimulus: write-back of %0d not granted", a));
    ctrl_before = dut.u_port.port_ctrl_d;
    data_before = dut.u_port.port_data_d;
    cfg.run = 1'b0;

    @(posedge clk);
    @(negedge clk);
    check(dut.u_port.port_ctrl_q == ctrl_before && dut.u_port.port_data_q == data_before,
          $sformatf(
          "run falling before the edge changed the port operation: req %0b we %0b word %0d %h in place of the write-back of %0d",
          dut.u_golden.req_i, dut.u_golden.we_i, dut.u_golden.addr_i, dut.u_golden.wdata_i, a));
    tick(3);
    @(negedge clk);
    check(dut.u_golden.mem[a] == clean, $sformatf("write-back of %0d granted and lost", a));
    dut.u_golden.mem[a] = clean;
    tests_run++;
  endtask

  // A load of a word at request stage in the cycle in which the word's write-back would be
  // granted. The request is cleared in mid-cycle as a hard reset clears slow control, with
  // the store's hard reset still high, and the port must take at the next edge what its
  // register inputs held before. Kept instead, the request must reach the array after the
  // write-back.
  task automatic test_request_split();
    for (int keep = 0; keep < 2; keep++) begin
      addr_t a;
      data_t value;
      code_t clean;
      int unsigned waited;
      int unsigned from;
      int unsigned write_back_cycle;
      int unsigned load_cycle;
      bit other_write;
      logic we_before;
      addr_t addr_before;
      logic [$bits(dut.u_port.port_ctrl_d)-1:0] ctrl_before;
      logic [$bits(dut.u_port.port_data_d)-1:0] data_before;
      plant_single_error(22'h000100, a, clean);
      value = ~model[a];
      from = cycle;

      // the edge that fills the write-back slot
      waited = 0;
      while (!(dut.u_port.write_back_fill && dut.u_port.decode_q.addr == a) && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 100, $sformatf("stimulus: no write-back of %0d", a));
      @(posedge clk);
      ws_req <= '{valid: 1'b1, write: 1'b1, addr: a, data: value};

      // the grant cycle
      @(negedge clk);
      check(dut.u_port.write_back_q.valid && dut.u_port.write_back_q.addr == a &&
                dut.u_port.write_back_q.data == model[a] && dut.u_port.load_req_i &&
                dut.u_port.req_addr_i == a && !dut.u_port.load_q.valid &&
                !dut.u_port.port_load && !dut.u_port.readback_q.valid &&
                dut.u_port.scrub_ok_i && dut.u_port.hard_rst_ni,
            $sformatf("stimulus: write-back of %0d not pending beside its load", a));
      ctrl_before = dut.u_port.port_ctrl_d;
      data_before = dut.u_port.port_data_d;
      we_before = dut.u_port.port_ctrl_d.we;
      addr_before = dut.u_port.port_data_d.addr;
      if (keep == 0) ws_req = '0;

      @(posedge clk);
      ws_req <= '0;
      @(negedge clk);
      check(dut.u_port.port_ctrl_q == ctrl_before && dut.u_port.port_data_q == data_before,
            $sformatf(
            "request %0s before the edge changed the port operation: req %0b we %0b word %0d %h in place of we %0b word %0d",
            keep != 0 ? "kept" : "cleared", dut.u_golden.req_i, dut.u_golden.we_i,
            dut.u_golden.addr_i, dut.u_golden.wdata_i, we_before, addr_before));

      // a cleared request is not copied, so it comes again
      if (keep == 0) begin
        check(!dut.u_port.load_q.valid, $sformatf("cleared load of %0d copied", a));
        send_load(a, value);
      end
      model[a] = value;
      tick(10);
      @(negedge clk);
      check(dut.u_golden.mem[a] == encode(value), $sformatf(
            "%0s request: golden word %0d %h after the load, expected %h",
            keep != 0 ? "kept" : "cleared", a, dut.u_golden.mem[a], encode(value)));

      write_back_cycle = 0;
      load_cycle = 0;
      other_write = 1'b0;
      foreach (port_ops[i]) begin
        if (port_ops[i].we && port_ops[i].addr == a && port_ops[i].cycle >= from) begin
          if (port_ops[i].wdata == clean && load_cycle == 0) write_back_cycle = port_ops[i].cycle;
          else if (port_ops[i].wdata == encode(value)) load_cycle = port_ops[i].cycle;
          else other_write = 1'b1;
        end
      end
      check(!other_write, $sformatf("word %0d written out of order or with another word", a));
      check(load_cycle != 0, $sformatf("load of %0d not written", a));
      if (keep != 0) begin
        check(write_back_cycle != 0 && write_back_cycle < load_cycle, $sformatf(
              "write-back of %0d not written ahead of the load kept beside it", a));
      end
      set_run(1'b0);
    end
    tests_run++;
  endtask

  // A reset that falls in the setup window of the edge at which the store first copies a
  // load: the hard reset clears slow control asynchronously, so that edge sees the request
  // torn, with some bits already zero. The request is presented torn for the whole cycle
  // before that edge, and all zero after it. The hard reset is seen either from that edge
  // on or from the next one, and the store's own reset falls one or two edges later.
  task automatic test_hard_reset_tear();
    localparam addr_t Addrs[8] = '{12'h6b5, 12'h3de, 12'h7f3, 12'h2eb, 12'h5ce, 12'h1f7,
                                   12'h4bd, 12'h77e};
    localparam addr_t AddrKeep[8] = '{12'hf0f, 12'hfcf, 12'h3ff, 12'hf3c, 12'hff0, 12'h0f7,
                                      12'hbbb, 12'hedd};
    localparam data_t DataKeep[8] = '{16'hf0f0, 16'h0ff0, 16'haaaa, 16'h3c3c, 16'h5555,
                                      16'hff00, 16'h00ff, 16'hc3c3};
    code_t snapshot[GoldenWords];
    for (int step = 0; step < 8; step++) begin
      // cleared bits: 0 address, 1 data, 2 both, 3 all but valid and write
      int unsigned kind;
      bit early;
      int unsigned store_delay;
      int store_shift;
      addr_t a;
      data_t value;
      bz_ws_req_t torn;
      int unsigned from;
      bit changed;
      kind = step % 4;
      early = step >= 6;
      store_delay = 1 + step % 2;
      store_shift = step % 3 - 1;
      a = Addrs[step];
      value = ~model[a] | ~DataKeep[step];
      torn = '{valid: 1'b1, write: 1'b1, addr: a, data: value};
      if (kind == 0 || kind == 2) torn.addr = a & AddrKeep[step];
      if (kind == 1 || kind == 2) torn.data = value & DataKeep[step];
      if (kind == 3) begin
        torn.addr = '0;
        torn.data = '0;
      end
      check((torn.addr != a) == (kind != 1) && (torn.data != value) == (kind != 0),
            $sformatf("stimulus: torn request %0d not torn as intended", step));

      tick(10 + $urandom % 10);
      @(negedge clk);
      foreach (snapshot[i]) snapshot[i] = dut.u_golden.mem[i];
      check(snapshot[torn.addr] != encode(torn.data), $sformatf(
            "stimulus: torn word %0d already in the golden copy", step));
      from = cycle;

      // cycle n: torn request, and in the early case the hard reset
      @(posedge clk);
      ws_req <= torn;
      if (early) hard_rst_n <= 3'b000;
      @(negedge clk);
      check(dut.u_port.load_req_i && !dut.u_port.load_q.valid && !dut.u_port.grant_load,
            $sformatf("stimulus: torn request %0d would not be copied at the next edge", step));

      // the capture edge
      @(posedge clk);
      ws_req <= '0;
      hard_rst_n <= 3'b000;
      @(negedge clk);
      if (early) begin
        check(!dut.u_port.load_q.valid, $sformatf(
              "torn request %0d copied at an edge that saw the hard reset", step));
      end else begin
        check(dut.u_port.load_q.valid && dut.u_port.load_q.addr == torn.addr &&
                  dut.u_port.load_q.data == torn.data && dut.u_port.grant_load, $sformatf(
              "stimulus: torn request %0d not copied and granted", step));
      end

      // store reset, held, then released around the hard reset's release
      repeat (store_delay) @(posedge clk);
      rst_n <= 3'b000;
      tick(4 - store_delay);
      if (store_shift < 0) begin
        rst_n <= 3'b111;
        @(posedge clk);
        hard_rst_n <= 3'b111;
      end else if (store_shift == 0) begin
        rst_n <= 3'b111;
        hard_rst_n <= 3'b111;
      end else begin
        hard_rst_n <= 3'b111;
        @(posedge clk);
        rst_n <= 3'b111;
      end
      tick(20);
      @(negedge clk);

      changed = 1'b0;
      foreach (snapshot[i]) begin
        if (dut.u_golden.mem[i] != snapshot[i]) begin
          changed = 1'b1;
          if (errors < 40) $display("%s: torn request %0d changed word %0d: %h, was %h", Name,
                                    step, i, dut.u_golden.mem[i], snapshot[i]);
        end
      end
      check(!changed, $sformatf(
            "torn request %0d (bits %0d, %0s hard reset, store reset after %0d, release %0d) changed the golden copy",
            step, kind, early ? "early" : "late", store_delay, store_shift));
      check(count_port(torn.addr, 1'b1, from, cycle) == 0, $sformatf(
            "torn request %0d written to the array", step));
      foreach (snapshot[i]) dut.u_golden.mem[i] = snapshot[i];
    end

    // A reset pulse shorter than a cycle, which the store's synchronizer can miss, with the
    // round's budget spent, so that a torn copy is neither granted nor cleared by the
    // store's reset before the hard reset is released.
    if (!EnableReset) begin
      addr_t a;
      data_t value;
      data_t data;
      logic uncorrectable;
      int unsigned latency;
      bz_ws_req_t torn;
      int unsigned from;
      bit changed;
      a = 12'h5b3;
      value = ~model[a] | 16'hf0f0;
      torn = '{valid: 1'b1, write: 1'b1, addr: a & 12'hf3f, data: value & 16'h0f0f};

      // the last reset restarted the round, so the budget is spent well before the wrap
      for (int i = 0; i < ScrubShare; i++) hit_fifo.push_back(addr_t'(1700 + i));
      tick(ScrubShare + 10);
      for (int i = 0; i < ScrubReserve; i++) begin
        readback(addr_t'(2000 + i), data, uncorrectable, latency);
      end
      @(negedge clk);
      foreach (snapshot[i]) snapshot[i] = dut.u_golden.mem[i];
      check(torn.addr != a && snapshot[torn.addr] != encode(torn.data),
            "stimulus: short reset's request not torn");
      from = cycle;
      @(posedge clk);
      ws_req <= torn;
      @(negedge clk);
      check(dut.u_port.load_req_i && !dut.u_port.load_q.valid && !dut.u_port.slow_ok_i,
            "stimulus: short reset's request not met with a spent budget");
      @(posedge clk);
      ws_req <= '0;
      hard_rst_n <= 3'b000;
      @(negedge clk);
      check(dut.u_port.load_q.valid && dut.u_port.load_q.addr == torn.addr &&
                !dut.u_port.slow_ok_i, "stimulus: short reset's torn request not copied and held");
      tick(2);
      hard_rst_n <= 3'b111;
      wait_sweep_read('0);
      tick(10);
      @(negedge clk);
      changed = 1'b0;
      foreach (snapshot[i]) if (dut.u_golden.mem[i] != snapshot[i]) changed = 1'b1;
      check(!changed, "torn request met by a short reset changed the golden copy");
      check(count_port(torn.addr, 1'b1, from, cycle) == 0,
            "torn request met by a short reset written to the array");
    end
    tests_run++;
  endtask

  initial begin
    void'($urandom(Decoder ? 32'd2027 : EnableReset ? 32'd2028 : 32'd2026));

    // the port flops are not reset, so the first edge may run one random access
    tick(3);
    fill_golden();
    tick(2);
    rst_n <= 3'b111;
    hard_rst_n <= 3'b111;
    tick(5);

    if (!EnableReset) begin
      test_disabled();
      test_enable();
      test_sweep();
      test_readback();
      test_write_back();
      test_load_cancels_write_back();
      test_stale_uncorrectable();
      test_uncorrectable();
      test_disable_keeps_log();
      test_priority();
      test_held_write_back();
      test_load_meets_scrub();
      test_flood();
      test_reset();
      test_upsets();
    end
    test_ready();
    test_round();
    test_reset_mid_sweep();
    test_load_across_reset();
    test_run_split();
    if (!EnableReset) test_request_split();
    test_hard_reset_tear();

    $display("%s: worst readback latency %0d cycles", Name, worst_latency);
    $display("%s: %0d tests, %0d checks, %0d errors, %0d cycles", Name, tests_run, checks, errors,
             cycle);
    if (tests_run != TestCount) begin
      errors++;
      $display("ERROR %s: %0d of %0d tests run", Name, tests_run, TestCount);
    end
    checks_o = checks;
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
