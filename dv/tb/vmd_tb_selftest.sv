// Memory model and AXI4-Lite driver self-test

module vmd_tb_selftest;

  import vmd_tb_pkg::*;

  localparam int READ_LATENCY = 300;
  localparam int WRITE_LATENCY = 50;
  localparam int MAX_READS = 64;
  localparam longint unsigned READ_BASE = 64'h0000_0001_2340_0000;
  localparam longint unsigned WRITE_BASE = 64'h0000_0002_0000_0000;
  localparam int REGION_BEATS = 1024;

  logic                 clk = 0;
  logic                 rst_n = 0;

  // AXI4 master side
  logic         [  3:0] arid = '0;
  logic         [ 63:0] araddr = '0;
  logic         [  7:0] arlen = '0;
  logic         [  2:0] arsize = 3'd6;
  logic         [  1:0] arburst = 2'b01;
  logic                 arvalid;
  logic                 arready;
  logic         [  3:0] rid;
  logic         [511:0] rdata;
  logic         [  1:0] rresp;
  logic                 rlast;
  logic                 rvalid;
  logic                 rready;
  logic         [  3:0] awid = '0;
  logic         [ 63:0] awaddr = '0;
  logic         [  7:0] awlen = '0;
  logic         [  2:0] awsize = 3'd6;
  logic         [  1:0] awburst = 2'b01;
  logic                 awvalid;
  logic                 awready;
  logic         [511:0] wdata = '0;
  logic         [ 63:0] wstrb = '0;
  logic                 wlast = 0;
  logic                 wvalid;
  logic                 wready;
  logic         [  3:0] bid;
  logic         [  1:0] bresp;
  logic                 bvalid;
  logic                 bready;

  // AXI4-Lite between driver and register model
  logic         [ 11:0] axil_awaddr;
  logic         [  2:0] axil_awprot;
  logic                 axil_awvalid;
  logic                 axil_awready;
  logic         [ 31:0] axil_wdata;
  logic         [  3:0] axil_wstrb;
  logic                 axil_wvalid;
  logic                 axil_wready;
  logic         [  1:0] axil_bresp;
  logic                 axil_bvalid;
  logic                 axil_bready;
  logic         [ 11:0] axil_araddr;
  logic         [  2:0] axil_arprot;
  logic                 axil_arvalid;
  logic                 axil_arready;
  logic         [ 31:0] axil_rdata;
  logic         [  1:0] axil_rresp;
  logic                 axil_rvalid;
  logic                 axil_rready;

  int                   failures = 0;
  int                   seed = 1;
  int                   backpressure = 0;
  random_source         rng;
  hex_image             golden = new();
  string                out_dir = "build";

  always #1 clk = ~clk;

  vmd_axi_mem #(
      .READ_LATENCY (READ_LATENCY),
      .WRITE_LATENCY(WRITE_LATENCY),
      .MAX_READS    (MAX_READS)
  ) mem (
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
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready)
  );

  vmd_axil_master axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axil_awaddr (axil_awaddr),
      .m_axil_awprot (axil_awprot),
      .m_axil_awvalid(axil_awvalid),
      .m_axil_awready(axil_awready),
      .m_axil_wdata  (axil_wdata),
      .m_axil_wstrb  (axil_wstrb),
      .m_axil_wvalid (axil_wvalid),
      .m_axil_wready (axil_wready),
      .m_axil_bresp  (axil_bresp),
      .m_axil_bvalid (axil_bvalid),
      .m_axil_bready (axil_bready),
      .m_axil_araddr (axil_araddr),
      .m_axil_arprot (axil_arprot),
      .m_axil_arvalid(axil_arvalid),
      .m_axil_arready(axil_arready),
      .m_axil_rdata  (axil_rdata),
      .m_axil_rresp  (axil_rresp),
      .m_axil_rvalid (axil_rvalid),
      .m_axil_rready (axil_rready)
  );

  // Behavioral register slave: 16 RW words at 0x000 to 0x03C, SLVERR above.
  // Ready is random and the slave ignores accesses in the first cycle after
  // reset, so the driver's first-cycle access sees a slow slave.
  logic         [31:0] register_file       [16];
  random_source        slave_rng = new(77);
  logic                aw_taken = 0;
  logic                w_taken = 0;
  logic         [11:0] aw_held_address;
  logic         [31:0] w_held_data;
  logic         [ 3:0] w_held_strobe;
  logic                reset_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axil_awready <= 0;
      axil_wready <= 0;
      axil_arready <= 0;
      axil_bvalid <= 0;
      axil_rvalid <= 0;
      aw_taken <= 0;
      w_taken <= 0;
      reset_seen <= 1;
      for (int i = 0; i < 16; i++) register_file[i] <= '0;
    end else begin
      reset_seen <= 0;

      // Take address and data in either order
      if (axil_awvalid && axil_awready) begin
        aw_taken <= 1;
        aw_held_address <= axil_awaddr;
      end
      if (axil_wvalid && axil_wready) begin
        w_taken <= 1;
        w_held_data <= axil_wdata;
        w_held_strobe <= axil_wstrb;
      end
      axil_awready <= !reset_seen && !aw_taken && !(axil_awvalid && axil_awready) &&
                      slave_rng.chance(60);
      axil_wready <= !reset_seen && !w_taken && !(axil_wvalid && axil_wready) &&
                     slave_rng.chance(60);

      // Answer a write once both halves are in
      if (aw_taken && w_taken && !axil_bvalid) begin
        if (aw_held_address < 12'h040) begin
          for (int b = 0; b < 4; b++)
          if (w_held_strobe[b]) register_file[aw_held_address[5:2]][8*b+:8] <= w_held_data[8*b+:8];
          axil_bresp <= 2'b00;
        end else begin
          axil_bresp <= 2'b10;
        end
        axil_bvalid <= 1;
      end
      if (axil_bvalid && axil_bready) begin
        axil_bvalid <= 0;
        aw_taken <= 0;
        w_taken <= 0;
      end

      // Answer a read
      axil_arready <= !reset_seen && !axil_rvalid && !(axil_arvalid && axil_arready) &&
                      slave_rng.chance(60);
      if (axil_arvalid && axil_arready) begin
        axil_rvalid <= 1;
        axil_rdata  <= axil_araddr < 12'h040 ? register_file[axil_araddr[5:2]] : '0;
        axil_rresp  <= axil_araddr < 12'h040 ? 2'b00 : 2'b10;
      end
      if (axil_rvalid && axil_rready) axil_rvalid <= 0;
    end
  end

  // Scripted AXI4 master: clocked engines fed from plans
  typedef struct {
    longint unsigned address;
    int              beats;
    bit              wobble;
  } plan_t;

  typedef struct {
    longint unsigned address;
    int              beats;
    longint unsigned issued;
  } request_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strobe;
    logic         last;
  } data_plan_t;

  longint unsigned       cycle = 0;
  plan_t                 read_plan             [$];
  plan_t                 address_plan          [$];
  data_plan_t            data_plan             [$];
  request_t              read_expect           [$];
  plan_t                 read_current;
  bit                    read_busy = 0;
  bit                    wobbled = 0;
  int                    read_beat = 0;
  int                    bursts_read = 0;
  int                    responses_written = 0;
  int                    min_latency = 1 << 30;
  logic            [1:0] read_resps            [$];
  logic            [1:0] write_resps           [$];
  int                    stall_percent = 0;
  int                    gap_percent = 0;
  bit                    check_read_data = 1;
  random_source          master_rng = new(5);

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      read_plan.delete();
      address_plan.delete();
      data_plan.delete();
      read_expect.delete();
      read_busy = 0;
      read_beat = 0;
      arvalid <= 0;
      awvalid <= 0;
      wvalid  <= 0;
      rready  <= 0;
      bready  <= 0;
    end else begin
      // Read address
      if (arvalid && arready) begin
        read_expect.push_back('{address: read_current.address, beats: read_current.beats,
                              issued: cycle});
        read_busy = 0;
      end else if (arvalid && read_current.wobble && !wobbled) begin
        read_current.address += 64;
        wobbled = 1;
      end
      if (!read_busy && read_plan.size() != 0 && !master_rng.chance(gap_percent)) begin
        read_current = read_plan.pop_front();
        read_busy = 1;
        wobbled = 0;
      end
      araddr  <= read_current.address;
      arlen   <= read_current.beats - 1;
      arvalid <= read_busy;

      // Read data
      if (rvalid && rready) begin
        if (read_expect.size() == 0) begin
          check(0, "R beat with no burst outstanding");
        end else begin
          if (read_beat == 0 && cycle - read_expect[0].issued < min_latency)
            min_latency = cycle - read_expect[0].issued;
          if (check_read_data)
            check(rdata == golden.get_beat((read_expect[0].address >> 6) + read_beat), $sformatf(
                  "read data at %h beat %0d", read_expect[0].address, read_beat));
          check(rlast == (read_beat == read_expect[0].beats - 1), "RLAST position");
          read_resps.push_back(rresp);
          if (read_beat == read_expect[0].beats - 1) begin
            void'(read_expect.pop_front());
            read_beat = 0;
            bursts_read++;
          end else begin
            read_beat++;
          end
        end
      end
      rready <= !master_rng.chance(stall_percent);

      // Write address and data, independent so data can lead
      if (awvalid && awready) void'(address_plan.pop_front());
      if (wvalid && wready) void'(data_plan.pop_front());
      if (address_plan.size() != 0 && (awvalid && !awready || !master_rng.chance(
              gap_percent
          ))) begin
        awaddr  <= address_plan[0].address;
        awlen   <= address_plan[0].beats - 1;
        awvalid <= 1;
      end else begin
        awvalid <= 0;
      end
      if (data_plan.size() != 0 && (wvalid && !wready || !master_rng.chance(gap_percent))) begin
        wdata  <= data_plan[0].data;
        wstrb  <= data_plan[0].strobe;
        wlast  <= data_plan[0].last;
        wvalid <= 1;
      end else begin
        wvalid <= 0;
      end

      // Write responses
      if (bvalid && bready) begin
        write_resps.push_back(bresp);
        responses_written++;
      end
      bready <= !master_rng.chance(stall_percent);
    end
  end

  function automatic void check(bit condition, string message);
    if (!condition) begin
      failures++;
      $display("FAIL: %s", message);
    end
  endfunction

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 0;
    clocks(cycles);
    rst_n <= 1;
    @(posedge clk);
  endtask

  // Plan one read burst
  function automatic void plan_read(longint unsigned address, int beats, bit wobble = 0);
    read_plan.push_back('{address: address, beats: beats, wobble: wobble});
  endfunction

  // Plan one write burst of random data and strobes, tracked in the golden copy
  function automatic void plan_write(longint unsigned address, int beats, int last_beat,
                                     bit full_strobe = 0);
    beat_t      data;
    beat_mask_t strobe;
    beat_t      beat;
    address_plan.push_back('{address: address, beats: beats, wobble: 0});
    for (int i = 0; i < beats; i++) begin
      for (int w = 0; w < 16; w++) data[32*w+:32] = rng.next();
      strobe = full_strobe ? '1 : {rng.next(), rng.next()};
      beat   = golden.get_beat((address >> 6) + i);
      for (int b = 0; b < 64; b++) if (strobe[b]) beat[8*b+:8] = data[8*b+:8];
      golden.beats[(address>>6)+i] = beat;
      data_plan.push_back('{data: data, strobe: strobe, last: i == last_beat});
    end
  endfunction

  // Draw a burst that stays inside its 4 KB page
  function automatic longint unsigned page_safe(longint unsigned base, int beats);
    longint unsigned address;
    address = base + 64 * rng.range(0, REGION_BEATS - 16);
    if ((address & 64'hFFF) + 64 * beats > 4096) address = address & ~64'hFFF;
    return address;
  endfunction

  // Check the loader on the committed image
  task automatic test_load();
    hex_image image = new();
    int       beats;
    $display("load: committed image");
    beats = mem.load("dv/tests/cases/tb_selftest/memory.hex");
    check(beats == 3, $sformatf("loaded %0d beats, expected 3", beats));
    check(mem.image.get_byte(64'h40) == 8'h00, "byte 0x40");
    check(mem.image.get_byte(64'h7F) == 8'h3F, "byte 0x7f");
    check(mem.image.get_beat(2) [31:0] == 32'h00C0_FFEE, "beat 0x80");
    check(mem.image.get_byte(64'h1_0000_0FC0) == 8'h5A, "byte 0x1_0000_0fc0");
    check(mem.image.get_byte(64'h1_0000_0FFF) == 8'hFF, "byte 0x1_0000_0fff");
    check(!mem.image.beats.exists(0), "no beat at 0");

    // Round-trip through a dump
    mem.dump({out_dir, "/selftest_dump.hex"});
    beats = image.load({out_dir, "/selftest_dump.hex"});
    check(beats == 3, "dump and reload");
    foreach (mem.image.beats[i])
      check(image.get_beat(i) == mem.image.beats[i], $sformatf("dump beat %0d", i));
  endtask

  // Fill a read region with random beats, in the memory and the golden copy
  task automatic fill_region(longint unsigned base, int beats);
    beat_t beat;
    for (int i = 0; i < beats; i++) begin
      for (int w = 0; w < 16; w++) beat[32*w+:32] = rng.next();
      mem.image.beats[(base>>6)+i] = beat;
      golden.beats[(base>>6)+i] = beat;
    end
  endtask

  task automatic test_full_rate();
    longint unsigned start;
    longint unsigned span;
    int              target;
    $display("reads: 64 bursts of 16 beats back to back");
    min_latency = 1 << 30;
    target = bursts_read + 64;
    for (int i = 0; i < 64; i++) plan_read(page_safe(READ_BASE, 16), 16);
    start = cycle;
    wait (bursts_read == target);
    span = cycle - start;
    $display("reads: span %0d cycles, first-beat latency %0d, most outstanding %0d", span,
             min_latency, mem.max_reads_outstanding);
    check(min_latency == READ_LATENCY + 1, $sformatf(
          "first beat %0d cycles after AR, expected %0d", min_latency, READ_LATENCY + 1));
    check(span <= READ_LATENCY + 1024 + 8, $sformatf("span %0d cycles for 1,024 beats", span));
    check(mem.max_reads_outstanding == MAX_READS, "outstanding reads reach the limit");
  endtask

  task automatic test_random_traffic();
    int target_reads;
    int target_writes;
    int length;
    $display("traffic: 400 reads and 300 writes, random lengths, strobes and stalls");
    stall_percent = backpressure;
    gap_percent   = backpressure;
    mem.set_write_latency(3);
    target_reads  = bursts_read + 400;
    target_writes = responses_written + 300;
    for (int i = 0; i < 400; i++) begin
      length = rng.range(1, 16);
      plan_read(page_safe(READ_BASE, length), length);
    end
    for (int i = 0; i < 300; i++) begin
      length = rng.range(1, 16);
      plan_write(page_safe(WRITE_BASE, length), length, length - 1);
    end
    wait (bursts_read == target_reads && responses_written == target_writes);
    foreach (read_resps[i]) check(read_resps[i] == 2'b00, "read response OKAY");
    foreach (write_resps[i]) check(write_resps[i] == 2'b00, "write response OKAY");
    read_resps.delete();
    write_resps.delete();
    $display("traffic: most reads outstanding %0d", mem.max_reads_outstanding);

    // Compare data and the strobe record
    begin
      int mismatches;
      mismatches = 0;
      foreach (golden.beats[i])
      if (i >= (WRITE_BASE >> 6) && mem.image.get_beat(i) != golden.beats[i]) mismatches++;
      foreach (mem.written[i])
      if (i < (WRITE_BASE >> 6) || i >= (WRITE_BASE >> 6) + REGION_BEATS) mismatches++;
      check(mismatches == 0, $sformatf("%0d write region mismatches", mismatches));
      check(!mem.byte_written(WRITE_BASE - 1) && !mem.byte_written(READ_BASE),
            "write record bounds");
    end
  endtask

  task automatic test_errors();
    int baseline;
    int target;

    $display("errors: RRESP and BRESP injection");
    mem.inject_rresp(READ_BASE + 64 * 3 + 17, 2'b10);
    target = bursts_read + 1;
    plan_read(READ_BASE, 8);
    wait (bursts_read == target);
    check(read_resps.size() == 8, "eight read beats");
    foreach (read_resps[i])
      check(read_resps[i] == (i == 3 ? 2'b10 : 2'b00), $sformatf("RRESP of beat %0d", i));
    read_resps.delete();
    mem.inject_bresp(WRITE_BASE + 64 * 5 + 63, 2'b11);
    target = responses_written + 2;
    plan_write(WRITE_BASE + 64 * 4, 4, 3);
    plan_write(WRITE_BASE + 64 * 8, 4, 3);
    wait (responses_written == target);
    check(write_resps[0] == 2'b11, "BRESP of the injected burst");
    check(write_resps[1] == 2'b00, "BRESP of a clean burst");
    write_resps.delete();

    $display("errors: protocol checks see provoked faults");
    mem.fail_on_error = 0;
    baseline = mem.protocol_errors;
    target = bursts_read + 1;
    plan_read(READ_BASE + 4096 - 128, 4);
    wait (bursts_read == target);
    check(mem.protocol_errors == baseline + 1, "4 KB crossing on AR caught");
    target = responses_written + 1;
    plan_write(WRITE_BASE + 64 * 16, 4, 2);
    wait (responses_written == target);
    check(mem.protocol_errors == baseline + 3, "early WLAST caught on two beats");
    mem.set_backpressure(100);
    target = bursts_read + 1;
    plan_read(READ_BASE, 1, 1);
    clocks(4);
    mem.set_backpressure(backpressure);
    wait (bursts_read == target);
    check(mem.protocol_errors == baseline + 4, "AR payload change caught");
    read_resps.delete();
    write_resps.delete();
    mem.fail_on_error   = 1;
    mem.protocol_errors = baseline;
  endtask

  // Reset with reads in flight: nothing stale comes back, contents stay
  task automatic test_reset();
    int stale;
    int target;

    $display("reset: reads in flight are dropped");
    stall_percent = 100;
    for (int i = 0; i < 8; i++) plan_read(READ_BASE + 1024 * i, 16);
    wait (mem.reads_outstanding == 8);
    rst_n <= 0;
    stale = 0;
    @(posedge clk);
    repeat (10) begin
      @(posedge clk);
      if (arready || awready || wready || rvalid || bvalid) stale++;
    end
    rst_n <= 1;
    stall_percent = 0;
    repeat (READ_LATENCY + 50) begin
      @(posedge clk);
      if (rvalid) stale++;
    end
    check(stale == 0, $sformatf("%0d cycles with channel activity in or after reset", stale));
    check(mem.reads_outstanding == 0, "no reads outstanding after reset");
    target = bursts_read + 4;
    for (int i = 0; i < 4; i++) plan_read(page_safe(READ_BASE, 16), 16);
    wait (bursts_read == target);
    read_resps.delete();
  endtask

  // Watch the release edge and the first driver valid after it
  longint unsigned release_cycle = 0;
  longint unsigned first_valid_cycle = 0;
  logic            reset_sampled = 0;

  always @(posedge clk) begin
    reset_sampled <= rst_n;
    if (rst_n && !reset_sampled) begin
      release_cycle = cycle;
      first_valid_cycle = 0;
    end
    if (rst_n && first_valid_cycle == 0 && (axil_awvalid || axil_arvalid))
      first_valid_cycle = cycle;
  end

  // Driver against the register model, first access in the first cycle after reset
  task automatic test_axil();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [31:0] model[16];

    $display("axil: driver against a register model");
    rst_n <= 0;
    clocks(5);
    axil.max_delay = 0;
    fork
      axil.write(12'h008, 32'hA5A5_0001, 4'hF, resp);
      begin
        clocks(2);
        rst_n <= 1;
      end
    join
    check(resp == 2'b00 && !axil.lost, "first-cycle write completes");
    check(first_valid_cycle == release_cycle + 1, $sformatf(
          "write valid %0d cycles after release", first_valid_cycle - release_cycle));
    axil.max_delay = 3;
    axil.read(12'h008, data, resp);
    check(resp == 2'b00 && data == 32'hA5A5_0001, "first-cycle write read back");
    foreach (model[i]) model[i] = i == 2 ? 32'hA5A5_0001 : '0;

    for (int n = 0; n < 300; n++) begin
      int          index;
      logic [ 3:0] strobe;
      logic [31:0] value;
      index  = rng.range(0, 19);
      strobe = rng.range(0, 15);
      value  = rng.next();
      if (rng.chance(50)) begin
        axil.write(12'(4 * index), value, strobe, resp);
        check(resp == (index < 16 ? 2'b00 : 2'b10), $sformatf("write response at %0d", index));
        if (index < 16)
          for (int b = 0; b < 4; b++) if (strobe[b]) model[index][8*b+:8] = value[8*b+:8];
      end else begin
        axil.read(12'(4 * index), data, resp);
        check(resp == (index < 16 ? 2'b00 : 2'b10), $sformatf("read response at %0d", index));
        check(data == (index < 16 ? model[index] : 32'h0), $sformatf("read data at %0d", index));
      end
    end

    // Reset in mid-access marks it lost
    fork
      axil.write(12'h00C, 32'h1234_5678, 4'hF, resp);
      begin
        clocks(2);
        rst_n <= 0;
      end
    join
    check(axil.lost, "write cut off by reset is lost");
    clocks(4);
    rst_n <= 1;
    axil.read(12'h00C, data, resp);
    check(!axil.lost && data == 32'h0, "register model reset");
  endtask

  // Stall runs: every stretch of AWREADY low is a whole number of runs
  task automatic test_stall_runs();
    int stretch;
    int stretches;
    bit counting;
    $display("stall runs: AW stalls 5 percent of draws, 40 cycles each");
    mem.set_channel_stall("aw", 5);
    mem.set_stall_run("aw", 40);
    clocks(50);
    stretch = 0;
    stretches = 0;
    counting = awready;
    for (int n = 0; n < 6000; n++) begin
      @(posedge clk);
      if (!awready) begin
        stretch++;
      end else begin
        if (counting && stretch != 0) begin
          check(stretch % 40 == 0, $sformatf("AWREADY low for %0d cycles", stretch));
          stretches++;
        end
        counting = 1;
        stretch = 0;
      end
    end
    $display("stall runs: %0d stretches of AWREADY low", stretches);
    check(stretches > 0, "no stall run seen");
    mem.set_channel_stall("aw", -1);
    mem.set_stall_run("aw", 1);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("out=%s", out_dir));
    rng = new(seed);
    master_rng = new(seed + 3000);
    mem.reseed(seed + 1000);
    axil.reseed(seed + 2000);
    $display("selftest: seed %0d, backpressure %0d percent", seed, backpressure);

    test_load();
    fill_region(READ_BASE, REGION_BEATS);
    apply_reset(7);
    test_full_rate();
    mem.set_backpressure(backpressure);
    test_random_traffic();
    test_errors();
    test_reset();
    test_axil();
    test_stall_runs();

    check(mem.protocol_errors == 0, $sformatf("%0d protocol errors", mem.protocol_errors));
    if (failures == 0)
      $display("PASS: memory model and AXI4-Lite driver self-test, seed %0d", seed);
    else $display("FAIL: %0d checks failed", failures);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL: cycle watchdog");
    $finish;
  end

endmodule
