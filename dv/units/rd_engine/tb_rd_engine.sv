// Read engine unit testbench

module tb_rd_engine;

  import vmd_tb_pkg::*;

  localparam int BURST_BEATS = 16;
  localparam int MAX_OUTSTANDING = 32;
  localparam int STREAMS = 3;
  localparam int WATCHDOG = 2_000_000;

  typedef struct {
    longint unsigned addr;
    int              len;
    logic [1:0]      slot;
  } request_t;

  typedef struct {
    logic [1:0]      slot;
    longint unsigned addr;
    logic [1:0]      resp;
  } read_error_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic abort = 1'b0;
  logic flush_drive = 1'b0;
  logic abort_drive = 1'b0;

  always #1 clk = ~clk;

  // Give the engine abort and flush one cycle after they are driven, as the scheduler does,
  // so that the driven values are the engine's view of the next cycle
  always @(posedge clk) begin
    abort <= abort_drive;
    flush <= flush_drive;
  end

  // Requests
  logic [STREAMS-1:0] req_valid;
  logic [STREAMS-1:0] req_ready;
  logic [       63:0] req_addr      [STREAMS];
  logic [       15:0] req_len       [STREAMS];
  logic [        1:0] req_slot      [STREAMS];

  // Delivery
  logic [STREAMS-1:0] beat_valid;
  logic [      511:0] beat_data     [STREAMS];
  logic [STREAMS-1:0] beat_last;
  logic [STREAMS-1:0] beat_err;
  logic [        1:0] beat_slot     [STREAMS];

  logic               rd_err_valid;
  logic [        1:0] rd_err_slot;
  logic [        1:0] rd_err_stream;
  logic [        1:0] rd_err_resp;
  logic [       63:0] rd_err_addr;
  logic               rd_quiet;

  // AXI
  logic [        3:0] arid;
  logic [       63:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic               arlock;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic               arvalid;
  logic               arready;
  logic [        3:0] rid;
  logic [      511:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;

  vmd_rd_engine #(
      .BURST_BEATS    (BURST_BEATS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .abort          (abort),
      .abort_flush_next(abort_drive || flush_drive),
      .arcache        (4'h3),
      .arprot         (3'h0),
      .desc_req_valid (req_valid[0]),
      .desc_req_ready (req_ready[0]),
      .desc_req_addr  (req_addr[0]),
      .desc_req_len   (req_len[0]),
      .desc_req_slot  (req_slot[0]),
      .chan_req_valid (req_valid[1]),
      .chan_req_ready (req_ready[1]),
      .chan_req_addr  (req_addr[1]),
      .chan_req_len   (req_len[1]),
      .chan_req_slot  (req_slot[1]),
      .data_req_valid (req_valid[2]),
      .data_req_ready (req_ready[2]),
      .data_req_addr  (req_addr[2]),
      .data_req_len   (req_len[2]),
      .data_req_slot  (req_slot[2]),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arlock   (arlock),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .desc_beat_valid(beat_valid[0]),
      .desc_beat_data (beat_data[0]),
      .desc_beat_last (beat_last[0]),
      .desc_beat_err  (beat_err[0]),
      .desc_beat_slot (beat_slot[0]),
      .chan_beat_valid(beat_valid[1]),
      .chan_beat_data (beat_data[1]),
      .chan_beat_last (beat_last[1]),
      .chan_beat_err  (beat_err[1]),
      .chan_beat_slot (beat_slot[1]),
      .data_beat_valid(beat_valid[2]),
      .data_beat_data (beat_data[2]),
      .data_beat_last (beat_last[2]),
      .data_beat_err  (beat_err[2]),
      .data_beat_slot (beat_slot[2]),
      .rd_err_valid   (rd_err_valid),
      .rd_err_slot    (rd_err_slot),
      .rd_err_stream  (rd_err_stream),
      .rd_err_resp    (rd_err_resp),
      .rd_err_addr    (rd_err_addr),
      .rd_quiet       (rd_quiet)
  );

  vmd_axi_mem #(
      .READ_LATENCY(300),
      .MAX_READS   (64)
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_awid   (4'd0),
      .s_axi_awaddr (64'd0),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'd6),
      .s_axi_awburst(2'b01),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(),
      .s_axi_wdata  (512'd0),
      .s_axi_wstrb  (64'd0),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (),
      .s_axi_bid    (),
      .s_axi_bresp  (),
      .s_axi_bvalid (),
      .s_axi_bready (1'b1)
  );

  // Test state
  random_source          rng;
  string                 test_name;
  int                    seed;
  longint unsigned       cycle = 0;
  int                    errors = 0;

  request_t              pending                  [STREAMS]          [$];
  request_t              expected                 [STREAMS]          [$];
  int                    delivered_in_request     [STREAMS];
  read_error_t           expected_errors          [STREAMS]          [$];
  logic            [1:0] error_beats              [longint unsigned];
  int                    request_gap_percent = 30;

  longint unsigned       ar_count = 0;
  longint unsigned       r_count = 0;
  longint unsigned       r_last_count = 0;
  longint unsigned       delivered_beats = 0;
  longint unsigned       first_ar_cycle = 0;
  longint unsigned       last_beat_cycle = 0;
  longint unsigned       last_r_cycle = 0;
  int                    antennas = 64;
  int                    outstanding = 0;
  int                    max_outstanding = 0;
  int                    accepted                 [STREAMS];
  int                    completed                [STREAMS];
  int                    error_beats_seen = 0;
  int                    error_reports_seen = 0;
  int                    crossing_requests = 0;
  int                    aligned_requests = 0;
  int                    tail_splits = 0;
  int                    queue_full_cycles = 0;

  // Memory contents, a hash of the byte address
  function automatic byte unsigned memory_byte(longint unsigned address);
    longint unsigned mixed;
    mixed = (address + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[31:24];
  endfunction

  // Fill every beat a request touches
  function automatic void populate(longint unsigned addr, int len);
    longint unsigned first_beat;
    longint unsigned last_beat;
    beat_t           beat;
    first_beat = addr >> 6;
    last_beat  = (addr + len - 1) >> 6;
    for (longint unsigned index = first_beat; index <= last_beat; index++) begin
      if (!u_mem.image.beats.exists(index)) begin
        for (int b = 0; b < 64; b++) beat[8*b+:8] = memory_byte((index << 6) + b);
        u_mem.image.beats[index] = beat;
      end
    end
  endfunction

  // Mark one AXI beat as failing
  function automatic void inject_error(longint unsigned beat_index, logic [1:0] resp);
    error_beats[beat_index] = resp;
    u_mem.inject_rresp(beat_index << 6, resp);
  endfunction

  // Expected delivered beat i of a request
  function automatic void expect_beat(request_t request, int i, output logic [511:0] data,
                                      output logic err, output logic last);
    int offset;
    data = '0;
    err  = 1'b0;
    for (int b = 0; b < 64; b++) begin
      offset = 64 * i + b;
      if (offset < request.len) begin
        data[8*b+:8] = memory_byte(request.addr + offset);
        if (error_beats.exists((request.addr + offset) >> 6)) err = 1'b1;
      end
    end
    last = (i == (request.len + 63) / 64 - 1);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("FAIL: cycle %0d: %s", cycle, message);
  endfunction

  // Queue a request on one stream
  function automatic void add_request(int stream, longint unsigned addr, int len);
    request_t request;
    request.addr = addr;
    request.len  = len;
    request.slot = rng.range(0, 2);
    populate(addr, len);
    pending[stream].push_back(request);
  endfunction

  // Random length: mostly short, some long, some near the 16 KB top
  function automatic int random_length(int max_len);
    int pick;
    pick = rng.range(0, 99);
    if (pick < 30) return rng.range(1, 128);
    if (pick < 70) return rng.range(129, 4096);
    if (pick < 90) return rng.range(4097, max_len);
    return max_len - rng.range(0, 63);
  endfunction

  // Random address in a stream's own window, sometimes just below a 4 KB boundary
  function automatic longint unsigned random_address(int stream);
    longint unsigned base;
    base = 64'h1_0000_0000 * (stream + 1) + 64'h1000 * rng.range(0, 4095);
    if (rng.chance(25)) return base + 4096 - rng.range(1, 200);
    if (rng.chance(15)) return base + 64 * rng.range(0, 63);
    return base + rng.range(0, 4095);
  endfunction

  // Drive requests, holding each until it is taken; under abort and reset, withdraw
  always @(posedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (rst_n && req_valid[s] && req_ready[s]) begin
        if (pending[s].size() == 0) fail($sformatf("stream %0d took a request never queued", s));
        else accept(s, pending[s].pop_front());
      end
      if (!rst_n || abort || !(req_valid[s] && !req_ready[s])) begin
        if (pending[s].size() > 0 && !abort && (!rst_n || !rng.chance(request_gap_percent))) begin
          req_valid[s] <= 1'b1;
          req_addr[s]  <= pending[s][0].addr;
          req_len[s]   <= 16'(pending[s][0].len);
          req_slot[s]  <= pending[s][0].slot;
        end else begin
          req_valid[s] <= 1'b0;
          req_addr[s]  <= {rng.next(), rng.next()};
          req_len[s]   <= 16'(rng.next());
          req_slot[s]  <= 2'(rng.next());
        end
      end
    end
  end

  // Record an accepted request and the errors it must report
  function automatic void accept(int s, request_t request);
    read_error_t report;
    longint unsigned first_beat;
    longint unsigned last_beat;
    expected[s].push_back(request);
    accepted[s]++;
    if ((request.addr >> 12) != ((request.addr + request.len - 1) >> 12)) crossing_requests++;
    if (request.addr[5:0] == 6'd0) aligned_requests++;
    first_beat = request.addr >> 6;
    last_beat  = (request.addr + request.len - 1) >> 6;
    for (longint unsigned index = first_beat; index <= last_beat; index++) begin
      if (error_beats.exists(index)) begin
        report.slot = request.slot;
        report.addr = index << 6;
        report.resp = error_beats[index];
        expected_errors[s].push_back(report);
      end
    end
  endfunction

  // Check every delivered beat against the memory contents
  always @(posedge clk) begin
    logic [511:0] data;
    logic         err;
    logic         last;
    cycle++;
    if (rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (beat_valid[s]) begin
          delivered_beats++;
          last_beat_cycle = cycle;
          if (expected[s].size() == 0) begin
            fail($sformatf("stream %0d delivered a beat with no request", s));
          end else begin
            expect_beat(expected[s][0], delivered_in_request[s], data, err, last);
            if (beat_data[s] !== data)
              fail($sformatf(
                   "stream %0d request at %h len %0d beat %0d: data %h, expected %h",
                   s,
                   expected[s][0].addr,
                   expected[s][0].len,
                   delivered_in_request[s],
                   beat_data[s],
                   data
                   ));
            if (beat_err[s] !== err)
              fail($sformatf(
                   "stream %0d request at %h beat %0d: err %0d, expected %0d",
                   s,
                   expected[s][0].addr,
                   delivered_in_request[s],
                   beat_err[s],
                   err
                   ));
            if (beat_last[s] !== last)
              fail($sformatf(
                   "stream %0d request at %h beat %0d: last %0d, expected %0d",
                   s,
                   expected[s][0].addr,
                   delivered_in_request[s],
                   beat_last[s],
                   last
                   ));
            if (beat_slot[s] !== expected[s][0].slot)
              fail($sformatf(
                   "stream %0d beat slot %0d, expected %0d", s, beat_slot[s], expected[s][0].slot));
            if (err) error_beats_seen++;
            if (last) begin
              void'(expected[s].pop_front());
              delivered_in_request[s] = 0;
              completed[s]++;
            end else begin
              delivered_in_request[s]++;
            end
          end
        end
      end

      // Check error reports in order per stream
      if (rd_err_valid) begin
        error_reports_seen++;
        if (rd_err_stream > 2) begin
          fail($sformatf("error report on stream %0d", rd_err_stream));
        end else if (expected_errors[rd_err_stream].size() == 0) begin
          fail($sformatf("unexpected error report at %h on stream %0d", rd_err_addr, rd_err_stream
               ));
        end else begin
          read_error_t report;
          report = expected_errors[rd_err_stream].pop_front();
          if (rd_err_addr !== report.addr || rd_err_slot !== report.slot ||
              rd_err_resp !== report.resp)
            fail($sformatf(
                 "error report %h slot %0d resp %0d, expected %h slot %0d resp %0d",
                 rd_err_addr,
                 rd_err_slot,
                 rd_err_resp,
                 report.addr,
                 report.slot,
                 report.resp
                 ));
        end
      end

      // Count realigner events
      if (u_dut.g_realign[0].u_realign.push_count_two) tail_splits++;
      if (u_dut.g_realign[1].u_realign.push_count_two) tail_splits++;
      if (u_dut.g_realign[2].u_realign.push_count_two) tail_splits++;
      if (u_dut.g_realign[0].u_realign.next_valid_reg) queue_full_cycles++;
      if (u_dut.g_realign[1].u_realign.next_valid_reg) queue_full_cycles++;
      if (u_dut.g_realign[2].u_realign.next_valid_reg) queue_full_cycles++;

      // Count AXI traffic
      if (arvalid && arready) begin
        if (ar_count == 0) first_ar_cycle = cycle;
        ar_count++;
        outstanding++;
      end
      if (rvalid && rready) begin
        r_count++;
        last_r_cycle = cycle;
        if (rlast) begin
          r_last_count++;
          outstanding--;
        end
      end
      if (outstanding > max_outstanding) max_outstanding = outstanding;
    end
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Forget everything in flight, as after a reset or a flush
  function automatic void forget_in_flight();
    for (int s = 0; s < STREAMS; s++) begin
      expected[s].delete();
      expected_errors[s].delete();
      delivered_in_request[s] = 0;
    end
    outstanding = 0;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until every queued request has been delivered
  task automatic wait_drained(int limit);
    int waited = 0;
    while (waited < limit) begin
      @(posedge clk);
      waited++;
      if (pending[0].size() == 0 && pending[1].size() == 0 && pending[2].size() == 0 &&
          expected[0].size() == 0 && expected[1].size() == 0 && expected[2].size() == 0 &&
          !req_valid[0] && !req_valid[1] && !req_valid[2] && rd_quiet)
        break;
    end
    if (waited >= limit) fail($sformatf("traffic not drained after %0d cycles", limit));
    for (int s = 0; s < STREAMS; s++) begin
      if (expected_errors[s].size() != 0)
        fail($sformatf("stream %0d: %0d error reports missing", s, expected_errors[s].size()));
    end
  endtask

  task automatic reset_block(int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    forget_in_flight();
    rst_n <= 1'b1;
  endtask

  // Random traffic on all three streams
  task automatic queue_random(int per_stream, int max_len);
    for (int i = 0; i < per_stream; i++) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (s == 0 && rng.chance(50)) continue;
        add_request(s, random_address(s), random_length(max_len));
      end
    end
  endtask

  task automatic test_random();
    u_mem.set_backpressure(20);
    queue_random(120, 16384);
    wait_drained(1_500_000);
  endtask

  // Short requests back to back at low latency exercise the realigner queue
  task automatic test_short();
    u_mem.set_read_latency(8);
    u_mem.set_backpressure(0);
    request_gap_percent = 0;
    for (int i = 0; i < 600; i++) begin
      for (int s = 0; s < STREAMS; s++) begin
        add_request(s, random_address(s), rng.range(1, 200));
      end
    end
    wait_drained(200_000);
    request_gap_percent = 30;
    u_mem.set_backpressure(30);
    for (int i = 0; i < 300; i++) begin
      for (int s = 1; s < STREAMS; s++) add_request(s, random_address(s), rng.range(1, 300));
    end
    wait_drained(200_000);
  endtask

  // SLVERR and DECERR on chosen beats
  task automatic test_errors();
    longint unsigned addr;
    int              len;
    u_mem.set_backpressure(20);
    for (int i = 0; i < 80; i++) begin
      for (int s = 0; s < STREAMS; s++) begin
        addr = random_address(s);
        len  = random_length(8192);
        if (rng.chance(60)) begin
          longint unsigned first_beat = addr >> 6;
          longint unsigned last_beat = (addr + len - 1) >> 6;
          inject_error(first_beat + rng.range(0, int'(last_beat - first_beat)), rng.chance(50
                       ) ? 2'b10 : 2'b11);
          if (rng.chance(30)) inject_error(first_beat, 2'b10);
          if (rng.chance(30)) inject_error(last_beat, 2'b11);
        end
        add_request(s, addr, len);
      end
    end
    wait_drained(1_000_000);
    if (error_beats_seen == 0 || error_reports_seen == 0) fail("no error was exercised");
  endtask

  // Abort with every burst slot in use, drain, flush, then run clean traffic
  task automatic test_abort();
    longint unsigned ar_at_abort;
    longint unsigned abort_cycle;
    int              at_abort;
    u_mem.set_backpressure(0);
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 20; i++) begin
        add_request(1, random_address(1), rng.range(4096, 16384));
        add_request(2, random_address(2), rng.range(4096, 16384));
      end
      if (round == 2) add_request(0, random_address(0), 512);

      // Wait for the outstanding limit
      while (outstanding < MAX_OUTSTANDING) @(posedge clk);
      at_abort = outstanding;
      wait_cycles(rng.range(0, 40));
      abort_drive <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      ar_at_abort = ar_count;
      abort_cycle = cycle;
      while (!rd_quiet) @(posedge clk);
      $display("abort %0d: %0d bursts outstanding, quiet after %0d cycles, %0d AR after abort",
               round, at_abort, cycle - abort_cycle, ar_count - ar_at_abort);
      if (ar_count - ar_at_abort > 2) fail("bursts issued after abort beyond the AR queue");
      if (outstanding != 0) fail($sformatf("quiet with %0d bursts outstanding", outstanding));
      wait_cycles(rng.range(0, 10));
      if (!rd_quiet) fail("quiet dropped under abort");
      flush_drive <= 1'b1;
      @(posedge clk);
      flush_drive <= 1'b0;
      abort_drive <= 1'b0;
      @(posedge clk);
      for (int s = 0; s < STREAMS; s++) pending[s].delete();
      forget_in_flight();
      @(posedge clk);
    end

    // Clean traffic after the last flush
    queue_random(40, 16384);
    wait_drained(1_000_000);
  endtask

  // Reset in mid-traffic, with a request waiting in the first cycle after reset
  task automatic test_reset();
    u_mem.set_backpressure(20);
    for (int round = 0; round < 6; round++) begin
      queue_random(20, 16384);
      wait_cycles(rng.range(100, 3000));
      rst_n <= 1'b0;
      wait_cycles(rng.range(1, 8));
      forget_in_flight();
      for (int s = 0; s < STREAMS; s++) pending[s].delete();
      add_request(1, random_address(1), rng.range(1, 9000));
      add_request(2, random_address(2), rng.range(1, 9000));
      request_gap_percent = 0;
      rst_n <= 1'b1;
      wait_cycles(2);
      request_gap_percent = 30;
    end
    queue_random(30, 16384);
    wait_drained(1_000_000);
  endtask

  // Long streams: R-channel use from the first AR to the last R beat
  task automatic test_stream(int kind);
    real             r_use;
    real             delivered_use;
    real             limit;
    string           kind_name;
    int              group_bytes;
    int              prbs;
    longint unsigned beats_before;
    longint unsigned r_before;
    u_mem.set_backpressure(0);
    request_gap_percent = 0;
    if (kind == 0) begin
      for (int i = 0; i < 40; i++) begin
        add_request(2, 64'h2_0000_0000 + i * 64'h4000 + rng.range(0, 63), 16384);
        if (i % 4 == 0) add_request(1, 64'h3_0000_0000 + i * 64'h1000 + rng.range(0, 63), 4096);
      end
    end else begin
      // Group-sized sample reads and record-sized channel reads at byte offsets
      group_bytes = 48 * antennas;
      prbs = 24 * 64 / antennas;
      for (int prb = 0; prb < prbs; prb++) begin
        add_request(1, 64'h3_0000_0000 + prb * (64 * antennas + 3), 64 * antennas);
        for (int symbol = 0; symbol < 13; symbol++)
        add_request(2, 64'h2_0000_0000 + symbol * 64'h2_0000 + prb * group_bytes + 64'h11,
                    group_bytes);
      end
    end
    beats_before = delivered_beats;
    r_before = r_count;
    wait_drained(1_000_000);
    r_use = real'(r_count - r_before) / real'(last_r_cycle - first_ar_cycle + 1);
    delivered_use = real'(delivered_beats - beats_before) / real'(last_beat_cycle - first_ar_cycle + 1);
    kind_name = "long";
    if (kind != 0) kind_name = "group";
    $display("stream %s at %0d antennas: %0d R beats in %0d cycles from the first AR, R-channel use %.1f%%",
             kind_name, antennas, r_count - r_before,
             last_r_cycle - first_ar_cycle + 1, 100.0 * r_use);
    $display("delivered beats %0d, %.1f%% of the cycles to the last one, bursts %0d, most outstanding %0d",
             delivered_beats - beats_before, 100.0 * delivered_use, ar_count, max_outstanding);

    // Long and 64-antenna streams keep their delivered-beat target, short groups are held to 90%
    if (kind == 0 || antennas == 64) begin
      limit = 0.95;
      if (delivered_use < limit)
        fail($sformatf("delivered beat rate %.1f%% is below 95%%", 100.0 * delivered_use));
    end else begin
      limit = 0.90;
    end
    if (r_use < limit)
      fail($sformatf("R-channel use %.1f%% is below %.0f%%", 100.0 * r_use, 100.0 * limit));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("antennas=%d", antennas)) antennas = 64;
    rng = new(seed);
    u_mem.reseed(seed + 1000);
    for (int s = 0; s < STREAMS; s++) begin
      delivered_in_request[s] = 0;
      accepted[s] = 0;
      completed[s] = 0;
    end
    $display("read engine test %s, seed %0d", test_name, seed);

    reset_block(4);
    wait_cycles(1);

    case (test_name)
      "random": test_random();
      "short": test_short();
      "errors": test_errors();
      "abort": test_abort();
      "reset": test_reset();
      "stream": test_stream(0);
      "group_stream": test_stream(1);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("requests accepted %0d/%0d/%0d, completed %0d/%0d/%0d, beats %0d, AR %0d, R %0d",
             accepted[0], accepted[1], accepted[2], completed[0], completed[1], completed[2],
             delivered_beats, ar_count, r_count);
    $display("error beats delivered %0d, error reports %0d, most outstanding %0d, cycles %0d",
             error_beats_seen, error_reports_seen, max_outstanding, cycle);
    $display(
        "requests crossing 4 KB %0d, aligned %0d, two-beat realigner pushes %0d, cycles with a second beat queued %0d",
        crossing_requests, aligned_requests, tail_splits, queue_full_cycles);
    if (u_mem.protocol_errors != 0) fail("memory saw protocol errors");
    if (errors == 0) $display("PASS: read engine %s", test_name);
    else $display("FAIL: read engine %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
