// Velletri-MUD top-level testbench

`include "vmd_defs.vh"

module vmd_tb_top;

  import vmd_tb_pkg::*;

  import "DPI-C" function longint vmd_header_value(input string name);

  // Take the array and burst sizes of a reduced build from its file list
`ifdef VMD_TOP_PE_COUNT
  localparam int PE_COUNT = `VMD_TOP_PE_COUNT;
`else
  localparam int PE_COUNT = 64;
`endif
`ifdef VMD_TOP_BURST_BEATS
  localparam int BURST_BEATS = `VMD_TOP_BURST_BEATS;
`else
  localparam int BURST_BEATS = 16;
`endif
  localparam int MAX_OUTSTANDING = 32;
  localparam int SB_DEPTH = 1024;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int CTRL_ENABLE = 32'h1;
  localparam int CTRL_ABORT = 32'h2;
  localparam int STATUS_IDLE = 32'h1;
  localparam int STATUS_BUSY = 32'h2;
  localparam int STATUS_ABORT_DONE = 32'h4;
  localparam int STATUS_HALTED = 32'h8;
  localparam int IRQ_JOB_DONE = 32'h1;
  localparam int IRQ_ABORT_DONE = 32'h4;
  localparam int IRQ_FATAL = 32'h8;
  localparam int IRQ_ALL = 32'hF;
  localparam int ST_DESC_INVALID = 1;
  localparam int ST_ABORTED = 4;
  localparam int CYCLES_BYTE = 28;

  // Clock, reset and ports
  logic         clk = 0;
  logic         rst_n = 0;

  logic [ 11:0] s_axil_awaddr;
  logic [  2:0] s_axil_awprot;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [ 11:0] s_axil_araddr;
  logic [  2:0] s_axil_arprot;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;

  logic [  3:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  3:0] irq_lines;
  logic         irq;

  // Take context 0's line for the tests of one context
  assign irq = irq_lines[0];

  always #1 clk = ~clk;

  vmd_top #(
      .PE_COUNT       (PE_COUNT),
      .BURST_BEATS    (BURST_BEATS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .SB_DEPTH       (SB_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq_lines)
  );

  vmd_axi_mem mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready)
  );

  vmd_axil_master axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axil_awaddr (s_axil_awaddr),
      .m_axil_awprot (s_axil_awprot),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_wdata  (s_axil_wdata),
      .m_axil_wstrb  (s_axil_wstrb),
      .m_axil_wvalid (s_axil_wvalid),
      .m_axil_wready (s_axil_wready),
      .m_axil_bresp  (s_axil_bresp),
      .m_axil_bvalid (s_axil_bvalid),
      .m_axil_bready (s_axil_bready),
      .m_axil_araddr (s_axil_araddr),
      .m_axil_arprot (s_axil_arprot),
      .m_axil_arvalid(s_axil_arvalid),
      .m_axil_arready(s_axil_arready),
      .m_axil_rdata  (s_axil_rdata),
      .m_axil_rresp  (s_axil_rresp),
      .m_axil_rvalid (s_axil_rvalid),
      .m_axil_rready (s_axil_rready)
  );

  // Test state
  int                     failures = 0;
  int                     seed = 1;
  random_source           rng;
  longint unsigned        cycle = 0;
  logic            [31:0] attr_expected = 32'h0000_0303;
  bit                     irq_seen = 0;
  longint unsigned        doorbell_cycle = 0;
  longint unsigned        last_response_cycle = 0;
  longint unsigned        read_bursts = 0;
  longint unsigned        read_beats = 0;
  longint unsigned        write_bursts = 0;
  longint unsigned        write_beats = 0;
  longint unsigned        aw_cycle[$];
  longint unsigned        aw_offered[$];
  longint unsigned        aw_offered_cycle = 0;
  bit                     aw_waiting = 0;
  longint unsigned        aw_address[$];
  longint unsigned        error_response_cycle = 0;

  // Count the master's transfers for the span report
  always @(posedge clk) begin
    cycle++;
    if (irq) irq_seen = 1;
    if (m_axi_bvalid && m_axi_bready) last_response_cycle = cycle;
    if (m_axi_arvalid && m_axi_arready) read_bursts++;
    if (m_axi_rvalid && m_axi_rready) read_beats++;
    if (m_axi_awvalid && !aw_waiting) aw_offered_cycle = cycle;
    aw_waiting = m_axi_awvalid && !m_axi_awready;
    if (m_axi_awvalid && m_axi_awready) begin
      write_bursts++;
      aw_cycle.push_back(cycle);
      aw_offered.push_back(aw_offered_cycle);
      aw_address.push_back(m_axi_awaddr);
    end
    if (m_axi_bvalid && m_axi_bready && m_axi_bresp != OKAY && error_response_cycle == 0)
      error_response_cycle = cycle;
    if (m_axi_wvalid && m_axi_wready) write_beats++;
  end

  // Watch the sequencer's pass issue for an abort timed on a FILTER pass
  int              filters_counted = 0;
  bit              filter_chosen = 0;
  longint unsigned filter_chosen_cycle = 0;
  longint unsigned last_iter_cycle = 0;
  longint unsigned closest_iter_gap = 0;
  bit              iter_seen = 0;
  bit              watch_passes = 0;
  always @(posedge clk) begin
    if (watch_passes && dut.u_array_seq.pass_valid && dut.u_array_seq.pass_ready) begin
      if (dut.u_array_seq.pass_type == `VMD_PASS_ITER) begin
        last_iter_cycle = cycle;
        iter_seen = 1;
      end
      if (dut.u_array_seq.pass_type == `VMD_PASS_FILTER && iter_seen &&
          (closest_iter_gap == 0 || cycle - last_iter_cycle < closest_iter_gap))
        closest_iter_gap = cycle - last_iter_cycle;
      if (dut.u_array_seq.pass_type == `VMD_PASS_FILTER && !filter_chosen &&
          (filter_iter_window < 0 || (iter_seen && cycle - last_iter_cycle <= filter_iter_window)))
      begin
        filters_counted++;
        if (filters_counted == abort_at_filter) begin
          filter_chosen = 1;
          filter_chosen_cycle = cycle;
        end
      end
    end
  end

  function automatic void fail(string message);
    failures++;
    $display("FAIL: cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // Ports are quiet in reset and in the cycle that releases it
  logic reset_sampled = 0;
  always @(posedge clk) reset_sampled <= rst_n;

  property quiet_in_reset;
    @(posedge clk) !(rst_n && reset_sampled) |->
        !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
          m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready ||
          irq_lines != 0);
  endproperty
  assert property (quiet_in_reset)
  else fail("a port is not quiet in reset or in the release cycle");

  // AXI4-Lite responses hold until taken
  property response_held(logic valid, logic ready, logic [33:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty
  assert property (response_held(s_axil_bvalid, s_axil_bready, {32'b0, s_axil_bresp}))
  else fail("B response dropped or changed before BREADY");
  assert property (response_held(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}))
  else fail("R response dropped or changed before RREADY");

  // Fixed AXI4 request fields
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> m_axi_arid == 0 && m_axi_arlock == 0 &&
                   m_axi_arlen < BURST_BEATS && m_axi_arcache == attr_expected[3:0] &&
                   m_axi_arprot == attr_expected[6:4])
  else fail("AR request fields");
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awid == 0 && m_axi_awlock == 0 &&
                   m_axi_awlen < BURST_BEATS && m_axi_awcache == attr_expected[11:8] &&
                   m_axi_awprot == attr_expected[14:12])
  else fail("AW request fields");

  // Register access at the header's offsets
  function automatic logic [11:0] offset(string name);
    longint value;
    value = vmd_header_value(name);
    if (value < 0) begin
      fail($sformatf("register %s not in the header", name));
      return 12'hFFC;
    end
    return value[11:0];
  endfunction

  task automatic write_register(string name, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [1:0] resp;
    axil.write(offset(name), data, strobe, resp);
    check(!axil.lost && resp == OKAY, $sformatf("write of %s answered %0d", name, resp));
  endtask

  task automatic read_register(string name, output logic [31:0] data);
    logic [1:0] resp;
    axil.read(offset(name), data, resp);
    check(!axil.lost && resp == OKAY, $sformatf("read of %s answered %0d", name, resp));
  endtask

  task automatic expect_register(string name, logic [31:0] value);
    logic [31:0] data;
    read_register(name, data);
    check(data == value, $sformatf("%s reads %h, expected %h", name, data, value));
  endtask

  task automatic clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  // Reset for a random time; the first access starts in the first cycle after it
  task automatic reset_block(int low_cycles);
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("reset: %0d cycles, then ID read in the first cycle after release", low_cycles);
    rst_n <= 0;
    clocks(low_cycles);
    axil.max_delay = 0;
    fork
      axil.read(offset("ID"), data, resp);
      begin
        clocks(1);
        rst_n <= 1;
      end
    join
    axil.max_delay = 3;
    attr_expected  = vmd_header_value("ATTR_RESET");
    check(!axil.lost && resp == OKAY && data == vmd_header_value("ID_VALUE"),
          $sformatf("first-cycle ID read gave %h with response %0d", data, resp));
  endtask

  // Case files
  string           case_dir;
  string           out_dir = "build";
  hex_image        expected = new();
  string           region_kind          [$];
  longint unsigned region_base          [$];
  longint unsigned region_length        [$];
  longint unsigned desc_base = 0;
  int              desc_log2 = 4;
  longint unsigned cpl_base = 0;
  int              cpl_log2 = 4;
  int              jobs = 0;
  int              max_cycles = 0;
  int              abort_after = -1;
  int              watchdog = 5_000_000;
  int              ring_start = 0;
  int              cpl_log2_override = 0;
  int              cpl_hold = 0;
  int              abort_at_record = -1;
  int              abort_at_cycle = -1;
  int              abort_at_filter = -1;
  int              filter_iter_window = -1;
  bit              check_partial = 0;
  bit              check_abort_order = 0;
  bit              abort_exact = 0;
  int              contexts_built = 4;
  longint unsigned span_reference = 0;
  int              span_tenths = 0;
  longint unsigned span_limit = 0;
  beat_t           collected[$];
  int              backpressure = 0;
  string           stall_channels[5] = '{"ar", "r", "aw", "w", "b"};

  task automatic read_setup(string path);
    int              file;
    string           line;
    string           key;
    longint unsigned first;
    longint unsigned second;
    int              fields;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      line = hex_image::trim(line);
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "desc_base", "cpl_base": fields = $sscanf(line, "%s %h", key, first) == 2 ? 2 : 0;
        "inject_rresp", "inject_bresp":
        fields = $sscanf(line, "%s %h %d", key, first, second) == 3 ? 2 : 0;
        default: fields = $sscanf(line, "%s %d", key, first);
      endcase
      if (fields == 2) begin
        case (key)
          "desc_base": desc_base = first;
          "cpl_base": cpl_base = first;
          "inject_rresp": mem.inject_rresp(first, second[1:0]);
          "inject_bresp": mem.inject_bresp(first, second[1:0]);
          "desc_log2": desc_log2 = first;
          "cpl_log2": cpl_log2 = first;
          "jobs": jobs = first;
          "rd_latency": mem.set_read_latency(first);
          "wr_latency": mem.set_write_latency(first);
          "backpressure": backpressure = first;
          "max_cycles": max_cycles = first;
          "abort_after": abort_after = first;
          "watchdog": watchdog = first;
          default: fail($sformatf("%s: unknown key in '%s'", path, line));
        endcase
      end
      if (fields < 2) fail($sformatf("%s: cannot parse '%s'", path, line));
    end
    $fclose(file);
  endtask

  // Read the trimmed, non-blank lines of a file
  task automatic read_lines(string path, bit skip_comments, output string lines[$]);
    int    file;
    string line;

    lines.delete();
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      line = hex_image::trim(line);
      if (line.len() == 0 || (skip_comments && line[0] == "#")) continue;
      lines.push_back(line);
    end
    $fclose(file);
  endtask

  task automatic read_regions(string path);
    string           lines  [$];
    string           kind;
    longint unsigned base;
    longint unsigned length;

    read_lines(path, 1, lines);
    foreach (lines[i]) begin
      if ($sscanf(
              lines[i], "%s %h %d", kind, base, length
          ) != 3 || !(kind == "llr" || kind == "sinr" || kind == "cpl")) begin
        fail($sformatf("%s: cannot parse '%s'", path, lines[i]));
        continue;
      end
      region_kind.push_back(kind);
      region_base.push_back(base);
      region_length.push_back(length);
    end
  endtask

  // Ring positions when the rings start at ring_start
  function automatic int desc_entry(int job);
    return (ring_start + job) & ((1 << desc_log2) - 1);
  endfunction

  function automatic int cpl_mask();
    return (1 << cpl_log2) - 1;
  endfunction

  function automatic byte unsigned record_byte(int job, int offset);
    return collected[job][8*offset+:8];
  endfunction

  // Move descriptor i of the case to ring entry ring_start + i
  function automatic void relocate_descriptors();
    beat_t moved[$];
    if (ring_start == 0) return;
    for (int job = 0; job < jobs; job++)
      for (int b = 0; b < 8; b++)
        moved.push_back(mem.image.get_beat((desc_base >> 6) + 8 * job + b));
    for (int job = 0; job < jobs; job++)
      for (int b = 0; b < 8; b++)
        mem.image.beats[(desc_base >> 6) + 8 * desc_entry(job) + b] = moved[8 * job + b];
  endfunction

  // Load the memory image and program the rings
  task automatic start_case();
    int beats;
    mem.image.clear();
    mem.clear_written();
    beats = mem.load({case_dir, "/memory.hex"});
    check(beats > 0, "memory image loaded");
    relocate_descriptors();
    ring_watch_start();
    job_chan_base.delete();
    chan_logged.delete();
    for (int job = 0; job < jobs; job++) job_chan_base.push_back(descriptor_field(job, 40, 8));
    write_register("DESC_BASE_LO", desc_base[31:0]);
    write_register("DESC_BASE_HI", desc_base[63:32]);
    write_register("DESC_SIZE", desc_log2);
    write_register("CPL_BASE_LO", cpl_base[31:0]);
    write_register("CPL_BASE_HI", cpl_base[63:32]);
    write_register("CPL_SIZE", cpl_log2);
    if (ring_start != 0) begin
      write_register("DESC_CONS", desc_entry(0));
      write_register("DESC_PROD", desc_entry(0));
      write_register("CPL_PROD", ring_start & cpl_mask());
      write_register("CPL_CONS", ring_start & cpl_mask());
    end
    write_register("IRQ_ENABLE", IRQ_ALL);
    write_register("CTRL", CTRL_ENABLE);
    write_register("DESC_PROD", desc_entry(jobs));
    doorbell_cycle = cycle;
    read_bursts = 0;
    read_beats = 0;
    write_bursts = 0;
    write_beats = 0;
    aw_cycle.delete();
    aw_offered.delete();
    aw_address.delete();
    error_response_cycle = 0;
    $display("case: doorbell for %0d jobs from ring entry %0d at cycle %0d", jobs, desc_entry(0),
             cycle);
  endtask

  // Collect completion records from the ring as software would, until the
  // expected count, the end of an abort or the halt
  task automatic collect(int expected_records, bit aborting, bit halting, bit resume,
                         output int records);
    logic [31:0] produced;
    logic [31:0] status;
    logic [31:0] control;
    logic [31:0] consumed;
    int          taken;
    bit          abort_done;
    bit          abort_signalled;
    bit          halted;
    bit          resume_pending;

    collected.delete();
    resume_pending = resume;
    taken = ring_start & cpl_mask();
    records = 0;
    abort_done = 0;
    abort_signalled = 0;
    halted = 0;
    while (records < expected_records || resume_pending ||
           (aborting && (!abort_done || records != expected_records)) ||
           (halting && !halted)) begin
      for (int waited = 0; waited < 2000 && !irq; waited++) @(posedge clk);

      read_register("IRQ_STATUS", status);
      if (status != 0) write_register("IRQ_STATUS", status);
      if (resume_pending && (status & IRQ_ABORT_DONE))
        check(irq_seen, "IRQ_STATUS.ABORT_DONE set without irq");
      read_register("CPL_PROD", produced);
      if (produced != taken) begin
        check(irq_seen, "completion records written without irq");
        while (taken != produced) begin
          collected.push_back(mem.image.get_beat((cpl_base >> 6) + taken));
          taken = (taken + 1) & cpl_mask();
        end
        records = collected.size();
        $display("case: %0d completion records at cycle %0d", records, cycle);

        // Keep the ring full for a while so that the block must wait
        if (cpl_hold != 0) clocks(cpl_hold);
        write_register("CPL_CONS", produced);
      end
      irq_seen = 0;
      if (status & IRQ_FATAL) halted = 1;

      // Abort once enough records are in, then enable again when it is done
      if (abort_at_record >= 0 && records >= abort_at_record) begin
        $display("case: abort after %0d records at cycle %0d with %0d reads outstanding", records,
                 cycle, mem.reads_outstanding);
        write_register("CTRL", CTRL_ABORT);
        abort_at_record = -1;
        resume_pending  = 1;
      end
      if (resume_pending && (status & IRQ_ABORT_DONE)) begin
        control = CTRL_ABORT;
        for (int waited = 0; waited < 100 && (control & CTRL_ABORT); waited++)
          read_register("CTRL", control);
        check(control == 0, $sformatf("CTRL %h after ABORT_DONE, expected 0", control));
        read_register("STATUS", consumed);
        check((consumed & (STATUS_BUSY | STATUS_ABORT_DONE | STATUS_HALTED)) == STATUS_ABORT_DONE,
              $sformatf("STATUS %h after the abort, expected ABORT_DONE with no job in flight",
                        consumed));
        write_register("CTRL", CTRL_ENABLE);
        resume_pending = 0;
        $display("case: abort done, enabled again at cycle %0d", cycle);
      end

      // An abort ends with ABORT_DONE and CTRL.ABORT clear
      if (status & IRQ_ABORT_DONE) abort_signalled = 1;
      if (aborting && abort_signalled) begin
        read_register("CTRL", control);
        abort_done = (control & CTRL_ABORT) == 0;
        read_register("DESC_CONS", consumed);
        expected_records = (consumed - ring_start) & ((1 << desc_log2) - 1);
      end
      if (records > expected_records && !aborting) begin
        fail($sformatf("%0d records, expected %0d", records, expected_records));
        break;
      end
    end
  endtask

  // Per-job comparison mode: exact, only identity fields, or never fetched
  typedef enum int {
    JOB_EXACT,
    JOB_RELAXED,
    JOB_ABSENT,
    JOB_UNCHECKED
  } job_mode_t;

  job_mode_t       job_mode[int];
  string           inject_kind = "";
  int              inject_job = -1;
  longint unsigned inject_offset = 0;
  int              inject_resp = SLVERR;
  int              inject_ue = -1;
  longint unsigned inject_address = 0;

  // Read a little-endian field of descriptor job from the loaded image
  function automatic longint unsigned descriptor_field(int job, int byte_offset, int bytes);
    longint unsigned value;
    longint unsigned address;
    value = 0;
    address = desc_base + 512 * desc_entry(job) + byte_offset;
    for (int b = 0; b < bytes; b++) value |= longint'(mem.image.get_byte(address + b)) << (8 * b);
    return value;
  endfunction

  // Find the job whose LLR streams or SINR records a region holds
  function automatic int region_job(int r);
    for (int job = 0; job < jobs; job++) begin
      int layers;
      int ues;
      layers = descriptor_field(job, 9, 1);
      ues = 0;
      if (layers != 0)
        ues = ((descriptor_field(job, 104 + (layers - 1) / 2, 1) >> (4 * ((layers - 1) % 2))) &
               4'hF) + 1;
      if (region_base[r] == descriptor_field(job, 48, 8)) return job;
      for (int u = 0; u < ues; u++)
        if (region_base[r] == descriptor_field(job, 128 + 8 * u, 8)) return job;
    end
    return -1;
  endfunction

  // Place an injected error from a job's descriptor
  task automatic arm_injection();
    longint unsigned sample_base;
    logic [15:0]     symbol_mask;
    int              first_symbol;
    if (inject_kind == "") return;
    case (inject_kind)
      "data": begin
        sample_base = descriptor_field(inject_job, 32, 8);
        symbol_mask = descriptor_field(inject_job, 16, 2);
        first_symbol = 0;
        while (first_symbol < 13 && !symbol_mask[first_symbol]) first_symbol++;
        inject_address = sample_base + first_symbol * descriptor_field(inject_job, 24, 4) +
                         12 * descriptor_field(inject_job, 12, 2) *
                         descriptor_field(inject_job, 8, 1) * 4 + inject_offset;
        mem.inject_rresp(inject_address, inject_resp);
      end
      "chan": begin
        inject_address = descriptor_field(inject_job, 40, 8) + inject_offset;
        mem.inject_rresp(inject_address, inject_resp);
      end
      "llr": begin
        inject_address = descriptor_field(inject_job, 128 + 8 * (inject_ue < 0 ? 0 : inject_ue), 8)
                         + inject_offset;
        mem.inject_bresp(inject_address, inject_resp);
      end
      "sinr": begin
        inject_address = descriptor_field(inject_job, 48, 8) + inject_offset;
        mem.inject_bresp(inject_address, inject_resp);
      end
      "cpl": begin
        inject_address = cpl_base + 64 * ((ring_start + inject_job) & cpl_mask());
        mem.inject_bresp(inject_address, inject_resp);
      end
      "desc": begin
        inject_address = desc_base + 512 * desc_entry(inject_job) + inject_offset;
        mem.inject_rresp(inject_address, inject_resp);
      end
      default: fail($sformatf("unknown injection %s", inject_kind));
    endcase
    $display("case: %s error %0d injected for job %0d%s at %h", inject_kind, inject_resp,
             inject_job, inject_ue < 0 ? "" : $sformatf(" UE %0d", inject_ue), inject_address);
  endtask

  // Check the record of the job that took the injected error
  task automatic check_error_record();
    logic [63:0] error_address;
    int          stream;
    int          status;
    if (!(inject_kind == "data" || inject_kind == "chan" || inject_kind == "llr" ||
          inject_kind == "sinr"))
      return;
    if (inject_job >= collected.size()) begin
      fail($sformatf("no record for job %0d", inject_job));
      return;
    end
    status = inject_kind == "llr" || inject_kind == "sinr" ? 3 : 2;
    stream = inject_kind == "data" ? 2 : inject_kind == "chan" ? 1 : 3;
    for (int b = 0; b < 8; b++) error_address[8*b+:8] = record_byte(inject_job, 16 + b);
    check(record_byte(inject_job, 4) == status,
          $sformatf("job %0d status %0d, expected %0d", inject_job, record_byte(inject_job, 4),
                    status));
    check(record_byte(inject_job, 5) == (stream << 2 | inject_resp),
          $sformatf("job %0d detail %h", inject_job, record_byte(inject_job, 5)));
    // A write burst may start at any byte of a chunk, and the fault sits on a beat
    if (status == 3)
      check((error_address & ~64'h3F) <= (inject_address & ~64'h3F) &&
            error_address + 64 * BURST_BEATS > inject_address,
            $sformatf("job %0d error address %h for a fault at %h", inject_job, error_address,
                      inject_address));
    else
      check(error_address == (inject_address & ~64'h3F),
            $sformatf("job %0d error address %h for a fault at %h", inject_job, error_address,
                      inject_address));

    // A fault on one UE's stream names the first failing burst exactly
    if (inject_ue >= 0 && status == 3) begin
      int late;
      int offered_late;
      longint unsigned latest;
      check(mem.first_failed_write >= 0 && error_address == mem.first_failed_write,
            $sformatf("job %0d error address %h, first failing burst starts at %h", inject_job,
                      error_address, mem.first_failed_write));
      late = 0;
      offered_late = 0;
      latest = 0;
      foreach (aw_cycle[i]) begin
        if (address_job(aw_address[i]) != inject_job) continue;
        if (aw_cycle[i] > error_response_cycle) late++;
        if (aw_offered[i] > error_response_cycle) begin
          offered_late++;
          if (aw_offered[i] - error_response_cycle > latest)
            latest = aw_offered[i] - error_response_cycle;
        end
      end
      $display("case: error response at cycle %0d, %0d write bursts of job %0d accepted after it,",
               error_response_cycle, late, inject_job);
      $display("case: %0d of them first offered after it, the last %0d cycles after it",
               offered_late, latest);
    end
  endtask

  // Find the job whose LLR or SINR region holds an address
  function automatic int address_job(longint unsigned address);
    foreach (region_kind[r])
      if (region_kind[r] != "cpl" && address + 64 > region_base[r] &&
          address < region_base[r] + region_length[r])
        return region_job(r);
    return -1;
  endfunction

  // Check LLR_BYTES of every job that did not finish against the bytes answered OKAY
  task automatic check_partial_jobs();
    foreach (collected[job]) begin
      longint unsigned answered;
      logic [31:0]     counted;
      if (!job_mode.exists(job) || job_mode[job] != JOB_RELAXED) continue;
      answered = 0;
      foreach (region_kind[r]) begin
        if (region_kind[r] != "llr" || region_job(r) != job) continue;
        for (longint unsigned a = region_base[r]; a < region_base[r] + region_length[r]; a++)
          if (mem.byte_written(a) && !mem.byte_failed(a)) answered++;
      end
      for (int b = 0; b < 4; b++) counted[8*b+:8] = record_byte(job, 24 + b);
      $display("case: job %0d status %0d stopped with %0d LLR bytes answered OKAY", job,
               record_byte(job, 4), answered);
      check(counted == answered, $sformatf("job %0d LLR_BYTES %0d, %0d bytes answered OKAY", job,
                                           counted, answered));
    end
  endtask

  // Check that nothing was written outside the allowed bytes, and the bus protocol
  function automatic void check_outside(const ref beat_mask_t allowed[longint unsigned]);
    int outside;

    outside = 0;
    foreach (mem.written[index]) begin
      beat_mask_t stray;
      stray = mem.written[index] & ~(allowed.exists(index) ? allowed[index] : '0);
      if (stray != 0) begin
        outside++;
        if (outside <= 10)
          $display("FAIL: bytes written outside the regions in beat %h, mask %h", index << 6,
                   stray);
      end
    end
    check(outside == 0, $sformatf("%0d beats written outside the regions", outside));
    check(mem.protocol_errors == 0, $sformatf("%0d AXI4 protocol errors", mem.protocol_errors));
  endfunction

  // Compare every output region, the collected records and the bytes outside
  task automatic compare_outputs();
    beat_mask_t allowed[longint unsigned];
    int         mismatches;
    int         reported;
    int         checked;
    int         stray_in_absent;

    mismatches = 0;
    reported = 0;
    checked = 0;
    stray_in_absent = 0;

    // Records may land anywhere in the completion ring
    for (int entry = 0; entry <= cpl_mask(); entry++)
      allowed[(cpl_base >> 6) + entry] = '1;

    foreach (region_kind[r]) begin
      int owner;
      owner = region_kind[r] == "cpl" ? -1 : region_job(r);
      if (region_kind[r] != "cpl" && owner < 0)
        $display("case: region at %h belongs to no descriptor, compared exactly", region_base[r]);

      for (longint unsigned a = region_base[r]; a < region_base[r] + region_length[r]; a++) begin
        int           offset;
        int           job;
        job_mode_t    mode;
        bit           identity;
        byte unsigned actual;
        byte unsigned wanted;

        if (!allowed.exists(a >> 6)) allowed[a>>6] = '0;
        allowed[a>>6][a[5:0]] = 1;
        offset = (a - region_base[r]) % 64;
        job = region_kind[r] == "cpl" ? (a - region_base[r]) / 64 : owner;
        mode = job >= 0 && job_mode.exists(job) ? job_mode[job] : JOB_EXACT;

        // Jobs stopped by a halt have no record and any part of their outputs
        if (mode == JOB_UNCHECKED) continue;

        // Jobs never fetched leave their outputs untouched
        if (mode == JOB_ABSENT) begin
          if (region_kind[r] != "cpl" && mem.byte_written(a)) stray_in_absent++;
          continue;
        end
        if (region_kind[r] == "cpl" && offset >= CYCLES_BYTE && offset < CYCLES_BYTE + 4) continue;
        identity = region_kind[r] == "cpl" && (offset < 4 || offset == 8 || offset == 9);
        if (mode == JOB_RELAXED && check_partial && region_kind[r] != "cpl" &&
            mem.byte_written(a)) begin
          actual = mem.image.get_byte(a);
          wanted = expected.get_byte(a);
          checked++;
          if (actual != wanted) begin
            mismatches++;
            if (reported < 20) begin
              reported++;
              $display("FAIL: %s byte %h of stopped job %0d reads %h, expected %h",
                       region_kind[r], a, job, actual, wanted);
            end
          end
          continue;
        end
        if (mode == JOB_RELAXED && !identity) continue;

        // Records come from the ring, with DESC_INDEX moved by the ring start
        if (region_kind[r] == "cpl") begin
          if (job >= collected.size()) begin
            mismatches++;
            continue;
          end
          actual = record_byte(job, offset);
          wanted = offset == 8 ? desc_entry(job) % 256 : offset == 9 ? desc_entry(job) / 256 :
                   expected.get_byte(a);
        end else begin
          actual = mem.image.get_byte(a);
          wanted = expected.get_byte(a);
        end
        checked++;
        if (actual != wanted) begin
          mismatches++;
          if (reported < 20) begin
            reported++;
            $display("FAIL: %s region byte %h reads %h, expected %h", region_kind[r], a, actual,
                     wanted);
          end
        end
      end
    end

    // Check each record's CYCLES field
    foreach (collected[job]) begin
      logic [31:0] cycles;
      for (int b = 0; b < 4; b++) cycles[8*b+:8] = record_byte(job, CYCLES_BYTE + b);
      $display("case: job %0d status %0d, %0d cycles", job, record_byte(job, 4), cycles);
      check(cycles != 0, $sformatf("CYCLES of job %0d is zero", job));
      if (ring_last_data.exists(job))
        check_data_cycles($sformatf("case: job %0d", job), cycles,
                          ring_desc_read.exists(job) ?
                              request_before(ring_request, ring_desc_read[job]) : 0,
                          ring_desc_read.exists(job) ? ring_desc_read[job] : 0,
                          ring_last_data[job]);
      if (max_cycles != 0)
        check(cycles <= max_cycles, $sformatf("CYCLES %0d of job %0d above %0d", cycles, job,
                                              max_cycles));
    end
    check(mismatches == 0, $sformatf("%0d of %0d region bytes differ", mismatches, checked));
    check(stray_in_absent == 0, $sformatf("%0d bytes written for jobs never fetched",
                                          stray_in_absent));

    check_outside(allowed);
  endtask

  // Check counters and last-record registers against the collected records
  task automatic check_counters();
    int          by_status[5];
    longint      pivots;
    logic [31:0] last_tag;
    logic [31:0] last_status;

    foreach (by_status[i]) by_status[i] = 0;
    pivots = 0;
    foreach (collected[job]) begin
      byte unsigned status;
      status = record_byte(job, 4);
      if (status < 5) by_status[status]++;
      for (int b = 0; b < 4; b++) begin
        last_tag[8*b+:8] = record_byte(job, b);
        pivots += longint'(record_byte(job, 12 + b)) << (8 * b);
      end
      last_status = {15'b0, record_byte(job, 6) & 8'h1, record_byte(job, 5), status};
    end
    expect_register("CNT_JOBS", collected.size());
    expect_register("CNT_DESC_INV", by_status[1]);
    expect_register("CNT_READ_ERR", by_status[2]);
    expect_register("CNT_WRITE_ERR", by_status[3]);
    expect_register("CNT_ABORTED", by_status[4]);
    expect_register("CNT_PIVOT", pivots);
    if (collected.size() > 0) begin
      expect_register("LAST_TAG", last_tag);
      expect_register("LAST_STATUS", last_status);
    end
  endtask

  // Jobs before the abort, one run of ABORTED jobs, then at least one job after re-enable
  task automatic check_aborted_run(int records);
    int first;
    int last;
    first = -1;
    last  = -1;
    for (int job = 0; job < records; job++)
      if (record_byte(job, 4) == ST_ABORTED &&
          expected.get_byte(cpl_base + 64 * job + 4) != ST_ABORTED) begin
        logic [63:0] error_address;
        if (first < 0) first = job;
        last = job;
        for (int b = 0; b < 8; b++) error_address[8*b+:8] = record_byte(job, 16 + b);
        check(record_byte(job, 5) == 0 && error_address == 0,
              $sformatf("ABORTED job %0d has detail %h and error address %h", job,
                        record_byte(job, 5), error_address));
      end
    if (first < 0) return;
    for (int job = first; job <= last; job++)
      check(record_byte(job, 4) == ST_ABORTED,
            $sformatf("job %0d status %0d between ABORTED jobs %0d and %0d", job,
                      record_byte(job, 4), first, last));
    $display("case: jobs 0 to %0d completed before the abort, %0d to %0d ABORTED, %0d after it",
             first - 1, first, last, records - 1 - last);
    check(last < records - 1, "no job completed after the abort");
  endtask

  // One case from the generator's folder
  task automatic run_case(bit reset_in_traffic, int abort_outstanding);
    int          records;
    int          expected_records;
    bit          aborting;
    bit          resumed_abort;
    int          beats;
    logic [31:0] status;

    read_setup({case_dir, "/setup.txt"});
    read_regions({case_dir, "/regions.txt"});
    beats = expected.load({case_dir, "/expect.hex"});
    check(beats >= 0, "expected image loaded");
    if (cpl_log2_override != 0) cpl_log2 = cpl_log2_override;
    mem.set_backpressure(backpressure);
    foreach (stall_channels[i]) begin
      int percent;
      if ($value$plusargs({stall_channels[i], "_stall=%d"}, percent)) begin
        mem.set_channel_stall(stall_channels[i], percent);
        $display("case: %s channel stalls %0d percent of cycles", stall_channels[i], percent);
      end
      if ($value$plusargs({stall_channels[i], "_stall_run=%d"}, percent)) begin
        mem.set_stall_run(stall_channels[i], percent);
        $display("case: each %s stall lasts %0d cycles", stall_channels[i], percent);
      end
    end
    expected_records = 0;
    foreach (region_kind[r]) if (region_kind[r] == "cpl") expected_records += region_length[r] / 64;
    $display("case: %s, %0d jobs, %0d records expected, %0d regions, backpressure %0d",
             case_dir, jobs, expected_records, region_kind.size(), backpressure);
    if (ring_start != 0 || cpl_log2_override != 0 || cpl_hold != 0)
      $display("case: rings start at %0d, %0d completion entries, ring held %0d cycles",
               ring_start, 1 << cpl_log2, cpl_hold);

    reset_block(rng.range(8, 40));
    expect_register("VERSION", vmd_header_value("VERSION_VALUE"));
    start_case();
    arm_injection();

    // Reset in mid-traffic, then run the case again from a fresh image
    if (reset_in_traffic) begin
      clocks(rng.range(500, 4000));
      read_register("STATUS", status);
      check((status & STATUS_BUSY) != 0, "no job in flight at the reset in mid-traffic");
      $display("case: reset in mid-traffic, %0d reads outstanding", mem.reads_outstanding);
      reset_block(rng.range(8, 40));
      expect_register("CTRL", 0);
      expect_register("CPL_PROD", 0);
      start_case();
      arm_injection();
    end

    // A descriptor read error completes the jobs before it, then halts
    if (inject_kind == "desc") begin
      expected_records = inject_job;
      for (int job = inject_job; job < jobs; job++) job_mode[job] = JOB_ABSENT;
    end
    if (inject_kind == "data" || inject_kind == "chan" || inject_kind == "llr" ||
        inject_kind == "sinr")
      job_mode[inject_job] = JOB_RELAXED;

    // A completion write error halts at once and stops the jobs after it
    if (inject_kind == "cpl") begin
      expected_records = inject_job;
      for (int job = inject_job; job < jobs; job++) job_mode[job] = JOB_UNCHECKED;
    end

    // Abort as soon as the chosen FILTER pass is accepted
    if (abort_at_filter > 0) begin
      watch_passes = 1;
      for (int waited = 0; waited < 200_000 && !filter_chosen; waited++) @(posedge clk);
      if (!filter_chosen) begin
        fail($sformatf("only %0d FILTER passes accepted%s, none for the abort", filters_counted,
                       filter_iter_window < 0 ? "" : " close to an ITER pass"));
        if (iter_seen)
          $display("case: the closest FILTER pass came %0d cycles after an ITER pass",
                   closest_iter_gap);
      end else begin
        $display("case: FILTER pass %0d%s accepted at cycle %0d, %0d reads outstanding",
                 abort_at_filter, filter_iter_window < 0 ? "" :
                 $sformatf(" within %0d cycles of an ITER pass", filter_iter_window),
                 filter_chosen_cycle - doorbell_cycle, mem.reads_outstanding);
        abort_write_cycle = cycle;
        write_register("CTRL", CTRL_ABORT);
        $display("case: abort written %0d cycles after the FILTER pass was accepted",
                 cycle - filter_chosen_cycle);
      end
    end

    resumed_abort = abort_at_record >= 0 || abort_at_cycle >= 0 || abort_at_filter > 0;
    if (abort_at_cycle >= 0) begin
      while (cycle < doorbell_cycle + abort_at_cycle) @(posedge clk);
      $display("case: abort %0d cycles after the doorbell with %0d reads outstanding",
               cycle - doorbell_cycle, mem.reads_outstanding);

      // Write with no driver delay, so that the abort lands a fixed time after this cycle
      if (abort_exact) axil.max_delay = 0;
      abort_write_cycle = cycle;
      write_register("CTRL", CTRL_ABORT);
      axil.max_delay = 3;
    end
    aborting = abort_after >= 0 || abort_outstanding > 0;
    if (aborting) begin
      if (abort_outstanding > 0) begin
        for (int waited = 0; waited < 200000 && mem.reads_outstanding < abort_outstanding;
             waited++)
          @(posedge clk);
        check(mem.reads_outstanding >= abort_outstanding,
              $sformatf("only %0d reads outstanding before the abort", mem.reads_outstanding));
      end else begin
        clocks(abort_after);
      end
      $display("case: abort at cycle %0d with %0d reads outstanding", cycle,
               mem.reads_outstanding);
      write_register("CTRL", CTRL_ABORT);
    end

    collect(expected_records, aborting, inject_kind == "desc" || inject_kind == "cpl",
            abort_at_cycle >= 0 || abort_at_filter > 0, records);
    clocks(1000);
    expect_register("CPL_PROD", (ring_start + records) & cpl_mask());
    read_register("STATUS", status);
    if (aborting) begin
      check((status & STATUS_ABORT_DONE) != 0, "STATUS.ABORT_DONE after the abort");
      expect_register("CTRL", 0);
      for (int job = 0; job < jobs; job++) begin
        if (job >= records) job_mode[job] = JOB_ABSENT;
        else if (record_byte(job, 4) == ST_ABORTED &&
                 expected.get_byte(cpl_base + 64 * job + 4) != ST_ABORTED)
          job_mode[job] = JOB_RELAXED;
      end
    end else if (inject_kind == "cpl") begin
      check(status[3] == 1 && status[5:4] == 2 &&
                status[31:16] == ((ring_start + inject_job) & cpl_mask()),
            $sformatf("STATUS %h after a completion write error on job %0d", status, inject_job));
      expect_register("CTRL", 0);
      read_register("DESC_CONS", status);
      check(((status - ring_start) & ((1 << desc_log2) - 1)) > inject_job,
            $sformatf("DESC_CONS %0d does not count the failing job %0d", status, inject_job));
    end else if (inject_kind == "desc") begin
      check(status[3] == 1 && status[5:4] == 1 && status[31:16] == desc_entry(inject_job),
            $sformatf("STATUS %h after a descriptor read error on job %0d", status, inject_job));
      expect_register("CTRL", 0);
      expect_register("DESC_CONS", desc_entry(inject_job));
    end else begin
      check(status == STATUS_IDLE, $sformatf("STATUS %h at the end, expected idle", status));
      expect_register("DESC_CONS", desc_entry(jobs));
    end

    // Jobs that an abort in mid-slot stopped are compared by identity only
    if (resumed_abort) begin
      int aborted;
      aborted = 0;
      for (int job = 0; job < records; job++)
        if (record_byte(job, 4) == ST_ABORTED &&
            expected.get_byte(cpl_base + 64 * job + 4) != ST_ABORTED) begin
          job_mode[job] = JOB_RELAXED;
          aborted++;
        end
      $display("case: %0d jobs aborted in mid-slot", aborted);
      check(aborted > 0, "the abort in mid-slot stopped no job");
      if (check_abort_order) check_aborted_run(records);
    end
    if (last_response_cycle > doorbell_cycle) begin
      $display("case: span %0d cycles from the doorbell to the last write response, %0d per job",
               last_response_cycle - doorbell_cycle,
               (last_response_cycle - doorbell_cycle) / (jobs > 0 ? jobs : 1));
      $display("case: %0d read bursts of %0d beats, %0d write bursts of %0d beats", read_bursts,
               read_beats, write_bursts, write_beats);
    end

    // Compare the span with a reference run of the same case
    if (span_reference != 0) begin
      longint unsigned span;
      span = last_response_cycle - doorbell_cycle;
      $display("case: span %0d cycles against the reference %0d, %0.3f percent apart", span,
               span_reference, 100.0 * (real'(span) - real'(span_reference)) /
               real'(span_reference));
      check(span * 1000 <= span_reference * (1000 + span_tenths) &&
                span * 1000 >= span_reference * (1000 - span_tenths),
            $sformatf("span %0d cycles more than %0d.%0d percent from %0d", span, span_tenths / 10,
                      span_tenths % 10, span_reference));
    end

    // Hold the span to a figure of the specification
    if (span_limit != 0) begin
      longint unsigned span;
      span = last_response_cycle - doorbell_cycle;
      $display("case: span %0d cycles against the limit %0d", span, span_limit);
      check(last_response_cycle > doorbell_cycle && span <= span_limit,
            $sformatf("span %0d cycles above the limit %0d", span, span_limit));
    end

    // Jobs that all fail validation read their descriptors and nothing else
    if (inject_kind == "" && !aborting && !resumed_abort) begin
      int invalid;
      invalid = 0;
      for (int job = 0; job < jobs; job++)
        if (expected.get_byte(cpl_base + 64 * job + 4) == ST_DESC_INVALID) invalid++;
      if (invalid == jobs) begin
        $display("case: %0d read beats for %0d invalid descriptors", read_beats, jobs);
        check(read_beats == 8 * jobs, "reads beyond the descriptors of invalid jobs");
      end
    end
    compare_outputs();
    check_error_record();
    if (check_partial) check_partial_jobs();
    check_counters();
    ring_watch_report();
  endtask

  // Register map at the header's offsets
  task automatic run_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [11:0] unmapped_offsets[4];

    unmapped_offsets = '{12'h070, 12'h0FC, 12'h400, 12'hFFC};

    reset_block(rng.range(8, 40));
    $display("regs: reset values");
    expect_register("ID", vmd_header_value("ID_VALUE"));
    expect_register("VERSION", vmd_header_value("VERSION_VALUE"));
    check_reset_values();

    $display("regs: write and read back");
    write_register("DESC_BASE_LO", 32'hFFFF_FFFF);
    expect_register("DESC_BASE_LO", 32'hFFFF_FFC0);
    write_register("DESC_BASE_HI", 32'hFFFF_FFFF);
    expect_register("DESC_BASE_HI", 32'hFFFF_FFFF);
    write_register("DESC_BASE_HI", 32'hAABB_CCDD, 4'b0101);
    expect_register("DESC_BASE_HI", 32'hFFBB_FFDD);
    write_register("CPL_BASE_LO", 32'h1234_5678);
    expect_register("CPL_BASE_LO", 32'h1234_5640);
    write_register("CPL_BASE_HI", 32'h0000_00A5);
    expect_register("CPL_BASE_HI", 32'h0000_00A5);
    write_register("DESC_SIZE", 15);
    expect_register("DESC_SIZE", 15);
    write_register("DESC_SIZE", 0);
    expect_register("DESC_SIZE", 15);
    write_register("DESC_PROD", 32'h0001_FFFF);
    expect_register("DESC_PROD", 32'h7FFF);
    write_register("DESC_CONS", 32'h0000_1234);
    expect_register("DESC_CONS", 32'h1234);
    write_register("DESC_SIZE", 3);
    expect_register("DESC_SIZE", 3);
    expect_register("DESC_PROD", 0);
    expect_register("DESC_CONS", 0);
    write_register("DESC_PROD", 13);
    expect_register("DESC_PROD", 5);
    write_register("DESC_PROD", 0);
    write_register("CPL_SIZE", 2);
    write_register("CPL_PROD", 6);
    expect_register("CPL_PROD", 2);
    write_register("CPL_CONS", 7);
    expect_register("CPL_CONS", 3);
    write_register("CPL_PROD", 0);
    write_register("CPL_CONS", 0);
    write_register("IRQ_ENABLE", 32'hFFFF_FFFF);
    expect_register("IRQ_ENABLE", 32'hF);
    write_register("AXI_ATTR", 32'hFFFF_FFFF);
    attr_expected = 32'h0000_7F7F;
    expect_register("AXI_ATTR", 32'h0000_7F7F);
    write_register("AXI_ATTR", vmd_header_value("ATTR_RESET"));
    attr_expected = vmd_header_value("ATTR_RESET");

    $display("regs: read-only, write-one and unmapped offsets");
    write_register("ID", 32'h0);
    expect_register("ID", vmd_header_value("ID_VALUE"));
    write_register("CNT_JOBS", 32'h1234);
    expect_register("CNT_JOBS", 0);
    write_register("CNT_CLEAR", 32'h3F);
    expect_register("CNT_CLEAR", 0);
    write_register("IRQ_STATUS", 32'hF);
    expect_register("IRQ_STATUS", 0);
    foreach (unmapped_offsets[i]) begin
      logic [11:0] unmapped;
      unmapped = unmapped_offsets[i];
      axil.read(unmapped, data, resp);
      check(resp == SLVERR && data == 0,
            $sformatf("read of unmapped %h gave %h, %0d", unmapped, data, resp));
      axil.write(unmapped, 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == SLVERR, $sformatf("write of unmapped %h answered %0d", unmapped, resp));
    end

    $display("regs: enable with an empty ring, ring registers locked, abort while idle");
    write_register("CTRL", CTRL_ENABLE);
    expect_register("CTRL", CTRL_ENABLE);
    clocks(50);
    expect_register("STATUS", STATUS_IDLE);
    write_register("DESC_BASE_LO", 32'h4000);
    expect_register("DESC_BASE_LO", 32'hFFFF_FFC0);
    write_register("CPL_SIZE", 5);
    expect_register("CPL_SIZE", 2);
    write_register("CTRL", CTRL_ABORT);
    clocks(20);
    expect_register("CTRL", 0);
    read_register("STATUS", data);
    check((data & STATUS_ABORT_DONE) != 0, "STATUS.ABORT_DONE after an abort while idle");
    expect_register("IRQ_STATUS", IRQ_ABORT_DONE);
    check(irq, "irq high with ABORT_DONE enabled");
    write_register("IRQ_STATUS", IRQ_ABORT_DONE);
    clocks(4);
    check(!irq, "irq low after the clear");
    write_register("CTRL", CTRL_ENABLE);
    read_register("STATUS", data);
    check((data & STATUS_ABORT_DONE) == 0, "ENABLE clears STATUS.ABORT_DONE");
    expect_register("CNT_JOBS", 0);
  endtask

  // Every register at its reset value
  task automatic check_reset_values();
    expect_register("CTRL", 0);
    expect_register("STATUS", STATUS_IDLE);
    expect_register("DESC_BASE_LO", 0);
    expect_register("DESC_BASE_HI", 0);
    expect_register("DESC_SIZE", 1);
    expect_register("DESC_PROD", 0);
    expect_register("DESC_CONS", 0);
    expect_register("CPL_BASE_LO", 0);
    expect_register("CPL_BASE_HI", 0);
    expect_register("CPL_SIZE", 1);
    expect_register("CPL_PROD", 0);
    expect_register("CPL_CONS", 0);
    expect_register("IRQ_STATUS", 0);
    expect_register("IRQ_ENABLE", 0);
    expect_register("LAST_TAG", 0);
    expect_register("LAST_STATUS", 0);
    expect_register("CNT_JOBS", 0);
    expect_register("CNT_DESC_INV", 0);
    expect_register("CNT_READ_ERR", 0);
    expect_register("CNT_WRITE_ERR", 0);
    expect_register("CNT_ABORTED", 0);
    expect_register("CNT_PIVOT", 0);
    expect_register("CNT_CLEAR", 0);
    expect_register("AXI_ATTR", vmd_header_value("ATTR_RESET"));
  endtask

  // Reset alone, repeated, with registers written in between
  task automatic run_reset_alone();
    for (int round = 0; round < 4; round++) begin
      reset_block(rng.range(8, 64));
      check_reset_values();
      write_register("DESC_BASE_LO", rng.next());
      write_register("IRQ_ENABLE", IRQ_ALL);
      write_register("AXI_ATTR", 32'h0000_1234);
      attr_expected = 32'h0000_1234;
      write_register("CTRL", CTRL_ENABLE);
      clocks(rng.range(0, 20));
    end
    reset_block(rng.range(8, 64));
    check_reset_values();
  endtask

  // Contexts: rings, jobs, slices, faults and aborts from ctx_setup.txt
  localparam int MAX_CONTEXTS = 4;
  localparam int ST_OK = 0;
  localparam int ST_READ_ERROR = 2;
  localparam int ST_WRITE_ERROR = 3;
  localparam int PAGE_BYTES = 12'h100;

  bit              ctx_mode = 0;
  bit              ctx_used          [MAX_CONTEXTS];
  longint unsigned ctx_desc_base     [MAX_CONTEXTS];
  longint unsigned ctx_cpl_base      [MAX_CONTEXTS];
  int              ctx_desc_log2     [MAX_CONTEXTS];
  int              ctx_cpl_log2      [MAX_CONTEXTS];
  int              ctx_ring_start    [MAX_CONTEXTS];
  int              ctx_jobs          [MAX_CONTEXTS];
  int              ctx_slice         [MAX_CONTEXTS];
  int              ctx_weight        [MAX_CONTEXTS];
  int              ctx_doorbell      [MAX_CONTEXTS];
  int              ctx_hold          [MAX_CONTEXTS];
  int              ctx_late_slice    [MAX_CONTEXTS];
  int              ctx_step          [MAX_CONTEXTS];
  int              ctx_posted        [MAX_CONTEXTS];
  int              ctx_records       [MAX_CONTEXTS];
  int              ctx_expected      [MAX_CONTEXTS];
  bit              ctx_aborted       [MAX_CONTEXTS];
  bit              ctx_abort_done    [MAX_CONTEXTS];
  bit              ctx_resumed       [MAX_CONTEXTS];
  bit              ctx_resume = 0;
  int              ctx_abort_cycle = -1;
  int              ctx_abort_ctx = 0;
  bit              ctx_halted        [MAX_CONTEXTS];
  int              ctx_halt_job      [MAX_CONTEXTS];
  int              ctx_halt_cause    [MAX_CONTEXTS];
  bit              ctx_done          [MAX_CONTEXTS];
  bit              ctx_irq_seen      [MAX_CONTEXTS];
  bit              ctx_irq_stray     [MAX_CONTEXTS];
  beat_t           ctx_collected     [MAX_CONTEXTS]                                 [$];
  int              ctx_job_of        [MAX_CONTEXTS]                                 [int];

  // Jobs in case order
  int              job_ctx           [$];
  int              job_index         [$];
  int              job_entry         [$];
  int              job_cpl_entry     [$];
  logic            [31:0]            job_tag[$];
  int              job_status        [$];
  int              job_detail        [$];
  int              job_phase         [$];
  int              job_slot          [$];
  int              job_slices        [$];
  longint unsigned job_sample_base   [$];
  longint unsigned job_sample_bytes  [$];
  longint unsigned job_channel_base  [$];
  longint unsigned job_channel_bytes [$];
  longint unsigned job_doorbell      [int];
  longint unsigned job_desc_read     [int];
  longint unsigned job_first_sample  [int];
  longint unsigned job_last_data     [int];
  longint unsigned job_record_issue  [int];
  int              job_fault         [int];
  beat_t           job_record        [int];
  job_mode_t       ctx_job_mode      [int];

  // Slices and the bytes each writes
  int              range_job         [$];
  int              range_slice       [$];
  longint unsigned range_base        [$];
  longint unsigned range_length      [$];
  int              slice_first       [int]                                          [int];
  int              slice_count       [int]                                          [int];

  // Output regions with their jobs, -1 for a completion ring
  string           ctx_region_kind   [$];
  longint unsigned ctx_region_base   [$];
  longint unsigned ctx_region_length [$];
  int              ctx_region_owner  [$];

  // Faults and aborts
  int              fault_job         [$];
  string           fault_kind        [$];
  longint unsigned fault_address     [$];
  int              fault_resp        [$];
  int              fault_slice       [$];
  int              abort_ctx         [$];
  string           abort_event       [$];
  int              abort_value       [$];
  int              abort_job         [$];
  int              abort_slice       [$];
  int              abort_delay       [$];
  longint unsigned abort_not_before  [$];
  bit              abort_fired       [$];
  bit              abort_armed       [int];

  // Limits of the rate cases
  int              latency_ctx = -1;
  longint unsigned latency_limit = 0;
  longint unsigned slot_limit = 0;
  int              slot_ratio_tenths = 0;
  int              ref_slot = -1;
  longint unsigned slot_first[int];
  longint unsigned slot_last[int];
  longint unsigned ctx_start_cycle = 0;
  int              ctx_write_owner[$];
  bit              ctx_write_data[$];
  // Byte rewrites: AW and W paired in order, every data byte with its last write
  int              rewrite_aw_job[$];
  longint unsigned rewrite_aw_addr[$];
  int              rewrite_aw_len[$];
  longint unsigned rewrite_aw_cycle[$];
  logic     [63:0] rewrite_w_strobe[$];
  int              rewrite_beat = 0;
  bit              rewrite_repeated = 0;
  bit              rewrite_replayed = 0;
  int              ctx_flushes = 0;
  int              byte_flush[longint unsigned];
  longint unsigned byte_cycle[longint unsigned];
  int              slice_done_flush[string];
  int              replayed_bursts = 0;
  int              repeated_bursts = 0;
  string           repeated_first[$];
  bit              ring_watch = 0;
  int              ring_region_job[$];
  // Fetch requests, descriptor reads, write bursts awaiting B and last data responses of
  // one ring's jobs. CYCLES of a job that wrote data may differ from the span between its
  // request and its last data response by the registers in front of the counter
  localparam int DATA_CYCLES_SLACK = 2;
  longint unsigned ring_request[$];
  longint unsigned ring_desc_read[int];
  int              ring_b_job[$];
  longint unsigned ring_last_data[int];
  // Read bursts paired with their R beats, and the jobs failed by an error response
  longint unsigned read_burst_addr[$];
  int              read_burst_len[$];
  int              read_beat = 0;
  int              job_failed_flush[int];
  longint unsigned job_error_response[int];
  int              failed_slices_ended = 0;
  longint unsigned ctx_write_issue[$];
  bit              axil_busy = 0;

  // Jobs in flight, record order and fetch timing of a case's setup lines. The text places
  // a fetch at the write response that frees its record, CYCLES at the record's issue and a
  // slice's close a few cycles after its last write burst, and each is allowed 16 cycles for
  // the registered terms and the bus request between the event and what the bus shows.
  localparam int FETCH_REACTION = 16;
  localparam int CYCLES_SLACK = 16;
  localparam int CLOSE_SLACK = 16;
  int              in_flight_first   [$];
  int              in_flight_third   [$];
  bit              record_order      [MAX_CONTEXTS];
  int              cons_at           [MAX_CONTEXTS];
  longint unsigned cons_write_cycle  [MAX_CONTEXTS];
  int              fetch_at_job      [$];
  int              fetch_at_record   [$];
  int              cycles_to_record  [$];
  int              drain_answers     [$];
  int              closed_before     [$];
  bit              job_written_at_abort[int];
  int              desc_in_flight    [$];
  longint unsigned job_record_resp   [int];
  longint unsigned job_last_aw       [int];
  int              job_drain_bursts  [int];

  // Outcomes of an abort from the model: a status, or NO_BYTES for an ABORTED job that
  // writes nothing, IF_READ for a job that is ABORTED if its descriptor was read, or
  // IF_CLOSED for a job with its own status if it had issued every write burst before
  // the abort and ABORTED otherwise
  localparam int OUTCOME_NO_BYTES = 5;
  localparam int OUTCOME_IF_READ = 6;
  localparam int OUTCOME_IF_CLOSED = 7;
  int              job_outcome       [int];
  int              abort_cons        [MAX_CONTEXTS] = '{default: -1};
  longint unsigned ctx_abort_written [MAX_CONTEXTS];
  longint unsigned ctx_abort_done_at [MAX_CONTEXTS];

  // Reset at an event of the case, then run it again
  string           reset_points      [$];
  int              reset_jobs        [$];
  string           ctx_reset_at = "";
  int              ctx_reset_job = -1;
  bit              ctx_reset_fired = 0;

  // Abort windows: fetch requests, first ARVALID and AWVALID cycles, and the CTRL.ABORT
  // write's acceptance. An abort timed from a run without it names its target job and
  // kind (alloc, ar or aw) and the target's cycle in that run
  localparam int OUTCOME_NONE = 8;
  localparam int ENABLE_REACTION = 10;
  longint unsigned alloc_cycle       [MAX_CONTEXTS]                                 [$];
  longint unsigned job_ar_rise       [int];
  longint unsigned job_first_aw_rise [int];
  longint unsigned job_last_aw_rise  [int];
  bit              ar_pending = 0;
  bit              aw_pending = 0;
  bit              ctrl_watch = 0;
  longint unsigned ctrl_aw_accept = 0;
  longint unsigned ctrl_w_accept = 0;
  longint unsigned abort_landed      [MAX_CONTEXTS];
  longint unsigned abort_rise        [MAX_CONTEXTS];
  string           window_kind = "";
  int              window_job = -1;
  longint          window_target = -1;

  // Keys of the abort and halt cases
  int              hold_b_job = -1;
  int              hold_b_cycles = 0;
  longint unsigned hold_b_until = 0;
  int              hold_b_saved = -1;
  bit              hold_b_done = 0;
  int              quiet_after_flush [$];
  int              job_writes_after_flush[int];
  longint unsigned first_flush_cycle = 0;
  bit              reenable_on_fatal [MAX_CONTEXTS];
  bit              abort_and_halt    [MAX_CONTEXTS];
  int              ctx_irq_causes    [MAX_CONTEXTS];
  int              ctx_record_offset [MAX_CONTEXTS];
  bit              ctx_offset_known  [MAX_CONTEXTS];
  longint unsigned cpl_error_cycle   [MAX_CONTEXTS];
  longint unsigned enable_landed     [MAX_CONTEXTS];
  int              enable_flushes    [MAX_CONTEXTS];
  bit              axil_claim = 0;

  task automatic read_ctx_setup(string path);
    int              file;
    string           line;
    string           key;
    string           kind;
    string           word[16];
    longint unsigned value[16];
    int              c;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      line = hex_image::trim(line);
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "region": begin
          if ($sscanf(line, "%s %s %h %d %d", key, kind, value[0], value[1], value[2]) != 5)
            fail($sformatf("%s: cannot parse '%s'", path, line));
          ctx_region_kind.push_back(kind);
          ctx_region_base.push_back(value[0]);
          ctx_region_length.push_back(value[1]);
          ctx_region_owner.push_back(int'(value[2]));
        end
        "context": begin
          if ($sscanf(
                  line,
                  "%s %d %s %h %s %d %s %h %s %d %s %d %s %d %s %d %s %d %s %d %s %d %s %d %s %d",
                  key, c, word[0], value[0], word[1], value[1], word[2], value[2], word[3],
                  value[3], word[4], value[4], word[5], value[5], word[6], value[6], word[7],
                  value[7], word[8], value[8], word[9], value[9], word[10], value[10], word[11],
                  value[11]
              ) != 26 || c < 0 || c >= MAX_CONTEXTS) begin
            fail($sformatf("%s: cannot parse '%s'", path, line));
            continue;
          end
          ctx_used[c] = 1;
          ctx_desc_base[c] = value[0];
          ctx_desc_log2[c] = value[1];
          ctx_cpl_base[c] = value[2];
          ctx_cpl_log2[c] = value[3];
          ctx_ring_start[c] = value[4];
          ctx_jobs[c] = value[5];
          ctx_slice[c] = value[6];
          ctx_weight[c] = value[7];
          ctx_doorbell[c] = value[8];
          ctx_hold[c] = value[9];
          ctx_late_slice[c] = int'(value[10]);
          ctx_step[c] = value[11];
        end
        "job": begin
          if ($sscanf(
                  line,
                  "%s %d %s %d %s %d %s %d %s %d %s %h %s %d %s %d %s %d %s %d %s %d",
                  key, value[0], word[0], value[1], word[1], value[2], word[2], value[3],
                  word[3], value[4], word[4], value[5], word[5], value[6], word[6], value[7],
                  word[7], value[8], word[8], value[9], word[9], value[10]
              ) != 22 || value[0] != job_ctx.size()) begin
            fail($sformatf("%s: cannot parse '%s'", path, line));
            continue;
          end
          job_ctx.push_back(value[1]);
          job_index.push_back(value[2]);
          job_entry.push_back(value[3]);
          job_cpl_entry.push_back(value[4]);
          job_tag.push_back(value[5]);
          job_status.push_back(value[6]);
          job_detail.push_back(value[7]);
          job_phase.push_back(value[8]);
          job_slot.push_back(int'(value[9]));
          job_slices.push_back(value[10]);
          job_sample_base.push_back(0);
          job_sample_bytes.push_back(0);
          job_channel_base.push_back(0);
          job_channel_bytes.push_back(0);
          ctx_job_of[value[1]][value[2]] = value[0];
        end
        "record": begin
          beat_t record;
          if ($sscanf(line, "%s %d %h", key, value[0], record) != 3)
            fail($sformatf("%s: cannot parse '%s'", path, line));
          job_record[value[0]] = record;
        end
        "slice": begin
          if ($sscanf(line, "%s %d %d %d %d", key, value[0], value[1], value[2], value[3]) != 5)
            fail($sformatf("%s: cannot parse '%s'", path, line));
          slice_first[value[0]][value[1]] = value[2];
          slice_count[value[0]][value[1]] = value[3];
        end
        "range": begin
          if ($sscanf(line, "%s %d %d %h %d", key, value[0], value[1], value[2], value[3]) != 5)
            fail($sformatf("%s: cannot parse '%s'", path, line));
          range_job.push_back(value[0]);
          range_slice.push_back(value[1]);
          range_base.push_back(value[2]);
          range_length.push_back(value[3]);
        end
        "input": begin
          if ($sscanf(
                  line, "%s %d %h %d %h %d", key, value[0], value[1], value[2], value[3], value[4]
              ) != 6 || value[0] >= job_ctx.size())
            fail($sformatf("%s: cannot parse '%s'", path, line));
          else begin
            job_sample_base[value[0]] = value[1];
            job_sample_bytes[value[0]] = value[2];
            job_channel_base[value[0]] = value[3];
            job_channel_bytes[value[0]] = value[4];
          end
        end
        "fault": begin
          if ($sscanf(line, "%s %d %s %h %d %d", key, value[0], kind, value[1], value[2],
                      value[3]) != 6)
            fail($sformatf("%s: cannot parse '%s'", path, line));
          fault_job.push_back(value[0]);
          fault_kind.push_back(kind);
          fault_address.push_back(value[1]);
          fault_resp.push_back(value[2]);
          fault_slice.push_back(int'(value[3]));
          job_fault[value[0]] = fault_job.size() - 1;
        end
        "abort": begin
          if ($sscanf(line, "%s %d %s %d %d %d %d %d", key, value[0], kind, value[1], value[2],
                      value[3], value[4], value[5]) != 8)
            fail($sformatf("%s: cannot parse '%s'", path, line));
          abort_not_before.push_back(value[5]);
          abort_ctx.push_back(value[0]);
          abort_event.push_back(kind);
          abort_value.push_back(value[1]);
          abort_job.push_back(int'(value[2]));
          abort_slice.push_back(int'(value[3]));
          abort_delay.push_back(int'(value[4]));
          abort_fired.push_back(0);
        end
        "outcome": begin
          if ($sscanf(line, "%s %d %d", key, value[0], value[1]) != 3)
            fail($sformatf("%s: cannot parse '%s'", path, line));
          job_outcome[value[0]] = value[1];
        end
        default: begin
          // Take one or two numbers: Verilator's $sscanf returns -1 when a line has fewer fields
          if ($sscanf(line, "%s %d %d", key, value[0], value[1]) != 3 &&
              $sscanf(line, "%s %d", key, value[0]) != 2) begin
            fail($sformatf("%s: cannot parse '%s'", path, line));
            continue;
          end
          case (key)
            "rd_latency": mem.set_read_latency(value[0]);
            "wr_latency": mem.set_write_latency(value[0]);
            "watchdog": watchdog = value[0];
            "slot_limit": slot_limit = value[0];
            "slot_ratio_tenths": slot_ratio_tenths = value[0];
            "ref_slot": ref_slot = value[0];
            "latency_limit": begin
              latency_ctx   = value[0];
              latency_limit = value[1];
            end
            "in_flight": begin
              in_flight_first.push_back(value[0]);
              in_flight_third.push_back(value[1]);
            end
            "record_order": record_order[value[0]] = 1;
            "cons_at": cons_at[value[0]] = value[1];
            "fetch_at_record": begin
              fetch_at_job.push_back(value[0]);
              fetch_at_record.push_back(value[1]);
            end
            "cycles_to_record": cycles_to_record.push_back(value[0]);
            "drain_answers": drain_answers.push_back(value[0]);
            "closed_before_abort": closed_before.push_back(value[0]);
            "desc_in_flight": desc_in_flight.push_back(value[0]);
            "abort_cons": abort_cons[value[0]] = value[1];
            "hold_b": begin
              hold_b_job    = value[0];
              hold_b_cycles = value[1];
            end
            "no_write_after_flush": quiet_after_flush.push_back(value[0]);
            "reenable_on_fatal": reenable_on_fatal[value[0]] = 1;
            "abort_and_halt": abort_and_halt[value[0]] = 1;
            default: fail($sformatf("%s: unknown key in '%s'", path, line));
          endcase
        end
      endcase
    end
    $fclose(file);
  endtask

  // One register access at a time from the threads of the contexts
  task automatic ctx_access(bit write, int c, string name, inout logic [31:0] data,
                            input bit quiet = 0);
    logic [1:0] resp;
    while (axil_busy || axil_claim) @(posedge clk);
    axil_busy = 1;
    if (write) axil.write(offset(name) + PAGE_BYTES * c, data, 4'hF, resp);
    else axil.read(offset(name) + PAGE_BYTES * c, data, resp);
    axil_busy = 0;
    if (!quiet)
      check(!axil.lost && resp == OKAY, $sformatf("%s of context %0d's %s answered %0d",
                                                  write ? "write" : "read", c, name, resp));
  endtask

  task automatic ctx_write(int c, string name, logic [31:0] value);
    logic [31:0] data;
    data = value;
    ctx_access(1, c, name, data);
  endtask

  task automatic ctx_read(int c, string name, output logic [31:0] data);
    ctx_access(0, c, name, data);
  endtask

  task automatic ctx_expect(int c, string name, logic [31:0] value);
    logic [31:0] data;
    ctx_read(c, name, data);
    check(data == value, $sformatf("context %0d's %s reads %h, expected %h", c, name, data,
                                   value));
  endtask

  // Output region, job and slice of an address
  function automatic int ctx_region_of(longint unsigned address);
    foreach (ctx_region_kind[r])
      if (address + 64 > ctx_region_base[r] &&
          address < ctx_region_base[r] + ctx_region_length[r])
        return r;
    return -1;
  endfunction

  function automatic int slice_of_write(int job, longint unsigned address);
    foreach (range_job[i])
      if (range_job[i] == job && address + 64 > range_base[i] &&
          address < range_base[i] + range_length[i])
        return range_slice[i];
    return -1;
  endfunction

  function automatic int desc_job_of(longint unsigned address);
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      longint unsigned entry;
      if (!ctx_used[c] || address < ctx_desc_base[c] ||
          address >= ctx_desc_base[c] + (longint'(512) << ctx_desc_log2[c]))
        continue;
      entry = (address - ctx_desc_base[c]) / 512;
      foreach (job_ctx[g]) if (job_ctx[g] == c && job_entry[g] == entry) return g;
    end
    return -1;
  endfunction

  function automatic int sample_job_of(longint unsigned address);
    foreach (job_ctx[g])
      if (job_sample_bytes[g] != 0 && address + 64 > job_sample_base[g] &&
          address < job_sample_base[g] + job_sample_bytes[g])
        return g;
    return -1;
  endfunction

  function automatic int cpl_job_of(int r, longint unsigned address);
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      int entry;
      if (!ctx_used[c] || ctx_region_base[r] != ctx_cpl_base[c]) continue;
      entry = (address - ctx_cpl_base[c]) / 64;
      foreach (job_ctx[g])
        if (job_ctx[g] == c && job_cpl_entry[g] == entry && !job_record_issue.exists(g)) return g;
    end
    return -1;
  endfunction

  // Slice of one byte of a job's LLR chunks or SINR records
  function automatic int slice_of_byte(int job, longint unsigned address);
    foreach (range_job[i])
      if (range_job[i] == job && address >= range_base[i] &&
          address < range_base[i] + range_length[i])
        return range_slice[i];
    return -1;
  endfunction

  // Note the slices that end at a flush: every slice of an aborting context or of a job
  // that an error response failed before the flush, and the slices of other contexts
  // whose data bytes are all written
  function automatic void mark_flush();
    bit done[string];
    bit failed[string];
    bit unfinished[string];
    ctx_flushes++;
    foreach (range_job[i]) begin
      string key;
      key = $sformatf("%0d %0d", range_job[i], range_slice[i]);
      if (dut.ctrl_abort[job_ctx[range_job[i]]] === 1'b1) begin
        done[key] = 1;
        continue;
      end
      if (job_failed_flush.exists(range_job[i])) failed[key] = 1;
      for (longint unsigned a = range_base[i]; a < range_base[i] + range_length[i]; a++)
        if (!byte_flush.exists(a)) begin
          unfinished[key] = 1;
          break;
        end
      done[key] = failed.exists(key) || !unfinished.exists(key);
    end

    // Count the unfinished slices that only their job's failure ends
    foreach (done[key])
      if (done[key] && !slice_done_flush.exists(key)) begin
        slice_done_flush[key] = ctx_flushes;
        if (failed.exists(key) && unfinished.exists(key)) failed_slices_ended++;
      end
  endfunction

  // Pair W beats with their bursts and check every data byte against its last write.
  // With contexts a byte may be written again only by a slice that runs again after a
  // flush, which it had not finished, whose context was not aborting and whose job had
  // not failed. One ring has no other context, so a byte is never written again there
  function automatic void check_rewrites();
    while (rewrite_aw_job.size() != 0 && rewrite_w_strobe.size() != 0) begin
      logic [63:0] strobe;
      longint unsigned beat_addr;
      int g;
      strobe = rewrite_w_strobe.pop_front();
      g = rewrite_aw_job[0];
      beat_addr = {rewrite_aw_addr[0][63:6], 6'd0} + 64 * rewrite_beat;
      for (int b = 0; b < 64 && g >= 0; b++) begin
        longint unsigned a;
        if (!strobe[b]) continue;
        a = beat_addr + b;
        if (byte_flush.exists(a)) begin
          int slice;
          string key;
          slice = slice_of_byte(g, a);
          key = $sformatf("%0d %0d", g, slice);
          if (!ctx_mode || byte_flush[a] == ctx_flushes ||
              (slice_done_flush.exists(key) && slice_done_flush[key] > byte_flush[a] &&
               slice_done_flush[key] <= ctx_flushes)) begin
            if (!rewrite_repeated && repeated_first.size() < 20)
              repeated_first.push_back($sformatf(
                  "job %0d slice %0d: burst of cycle %0d (%h, len %0d) wrote byte %h again (%0d)",
                  g, slice, rewrite_aw_cycle[0], rewrite_aw_addr[0], rewrite_aw_len[0], a,
                  byte_cycle[a]));
            rewrite_repeated = 1;
          end else rewrite_replayed = 1;
        end
        byte_flush[a] = ctx_flushes;
        byte_cycle[a] = rewrite_aw_cycle[0];
      end

      // Count the burst at its last beat
      if (rewrite_beat == rewrite_aw_len[0]) begin
        if (rewrite_repeated) repeated_bursts++;
        else if (rewrite_replayed) replayed_bursts++;
        rewrite_repeated = 0;
        rewrite_replayed = 0;
        rewrite_beat = 0;
        void'(rewrite_aw_job.pop_front());
        void'(rewrite_aw_addr.pop_front());
        void'(rewrite_aw_len.pop_front());
        void'(rewrite_aw_cycle.pop_front());
      end else rewrite_beat++;
    end
  endfunction

  // Job of a sample or channel read, -1 for a descriptor
  function automatic int read_job_of(longint unsigned address);
    int g;
    g = sample_job_of(address);
    if (g >= 0) return g;
    foreach (job_ctx[j])
      if (job_channel_bytes[j] != 0 && address + 64 > job_channel_base[j] &&
          address < job_channel_base[j] + job_channel_bytes[j])
        return j;
    return -1;
  endfunction

  // Note the job of a read beat answered with an error
  function automatic void note_read_beat(logic [1:0] resp);
    longint unsigned beat_addr;
    int g;
    if (read_burst_addr.size() == 0) begin
      fail("R beat with no read burst");
      return;
    end
    beat_addr = {read_burst_addr[0][63:6], 6'd0} + 64 * read_beat;
    if (resp != OKAY) begin
      g = read_job_of(beat_addr);
      if (g >= 0 && !job_failed_flush.exists(g)) job_failed_flush[g] = ctx_flushes;
    end
    if (read_beat == read_burst_len[0]) begin
      read_beat = 0;
      void'(read_burst_addr.pop_front());
      void'(read_burst_len.pop_front());
    end else read_beat++;
  endfunction

  // Watch the master: descriptor reads, first sample reads, write-backs and responses
  always @(posedge clk) begin
    if (ctx_mode && rst_n) begin
      // Note fetch requests, valid rises and the acceptance of an abort write
      if (vmd_tb_probe_pkg::fetch_alloc === 1'b1 && vmd_tb_probe_pkg::alloc_ctx < MAX_CONTEXTS)
        alloc_cycle[vmd_tb_probe_pkg::alloc_ctx].push_back(cycle);
      if (m_axi_arvalid && !ar_pending) begin
        int g;
        g = desc_job_of(m_axi_araddr);
        if (g >= 0 && !job_ar_rise.exists(g)) job_ar_rise[g] = cycle;
      end
      ar_pending = m_axi_arvalid && !m_axi_arready;
      if (m_axi_awvalid && !aw_pending) begin
        int r;
        r = ctx_region_of(m_axi_awaddr);
        if (r >= 0 && ctx_region_owner[r] >= 0) begin
          if (!job_first_aw_rise.exists(ctx_region_owner[r]))
            job_first_aw_rise[ctx_region_owner[r]] = cycle;
          job_last_aw_rise[ctx_region_owner[r]] = cycle;
        end
      end
      aw_pending = m_axi_awvalid && !m_axi_awready;

      // Hold every write response for a while once the job's data beats have all been taken
      if (hold_b_job >= 0 && !hold_b_done && job_first_aw_rise.exists(hold_b_job) &&
          ctx_job_written(hold_b_job)) begin
        hold_b_done  = 1;
        hold_b_saved = mem.b_stall;
        hold_b_until = cycle + hold_b_cycles;
        mem.set_channel_stall("b", 100);
        $display("ctx: write responses held for %0d cycles from cycle %0d", hold_b_cycles,
                 cycle - ctx_start_cycle);
      end
      if (hold_b_until != 0 && cycle >= hold_b_until) begin
        hold_b_until = 0;
        mem.set_channel_stall("b", hold_b_saved);
      end
      for (int c = 0; c < MAX_CONTEXTS; c++)
        if (dut.ctrl_abort[c] === 1'b1 && abort_rise[c] == 0) abort_rise[c] = cycle;
      if (ctrl_watch && s_axil_awvalid && s_axil_awready) ctrl_aw_accept = cycle;
      if (ctrl_watch && s_axil_wvalid && s_axil_wready) ctrl_w_accept = cycle;

      if (m_axi_arvalid && m_axi_arready) begin
        int g;
        read_burst_addr.push_back(m_axi_araddr);
        read_burst_len.push_back(m_axi_arlen);
        g = desc_job_of(m_axi_araddr);
        if (g >= 0) begin
          job_desc_read[g] = cycle;
          $display("ctx: job %0d's descriptor read at cycle %0d, %0d reads outstanding", g,
                   cycle - ctx_start_cycle, mem.reads_outstanding);
          if (ctx_reset_at == "fetch" && g == ctx_reset_job) ctx_reset_fired = 1;
          foreach (abort_ctx[a])
            if (!abort_fired[a] && abort_event[a] == "fetch" && abort_job[a] == g)
              abort_armed[a] = 1;
          if (job_slot[g] >= 0 && !slot_first.exists(job_slot[g])) slot_first[job_slot[g]] = cycle;
        end else begin
          g = sample_job_of(m_axi_araddr);
          if (g >= 0 && !job_first_sample.exists(g)) job_first_sample[g] = cycle;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        int r;
        int g;
        r = ctx_region_of(m_axi_awaddr);
        g = -1;
        if (r >= 0 && ctx_region_owner[r] >= 0) begin
          g = ctx_region_owner[r];
          job_last_aw[g] = cycle;
          if (ctx_flushes > 0)
            job_writes_after_flush[g] = (job_writes_after_flush.exists(g) ?
                                         job_writes_after_flush[g] : 0) + 1;
          foreach (abort_ctx[a])
            if (!abort_fired[a] && abort_event[a] == "write_back" && abort_job[a] == g &&
                slice_of_write(g, m_axi_awaddr) ==
                    (abort_slice[a] < 0 ? job_slices[g] - 1 : abort_slice[a]))
              abort_armed[a] = 1;
        end else if (r >= 0) begin
          g = cpl_job_of(r, m_axi_awaddr);
          if (g >= 0) job_record_issue[g] = cycle;
          if (g >= 0 && ctx_reset_at == "record" && g == ctx_reset_job) ctx_reset_fired = 1;
        end
        ctx_write_owner.push_back(g);
        ctx_write_data.push_back(r >= 0 && ctx_region_owner[r] >= 0);
        rewrite_aw_job.push_back((r >= 0 && ctx_region_owner[r] >= 0) ? g : -1);
        rewrite_aw_addr.push_back(m_axi_awaddr);
        rewrite_aw_len.push_back(m_axi_awlen);
        rewrite_aw_cycle.push_back(cycle);
        ctx_write_issue.push_back(cycle);
      end
      if (m_axi_wvalid && m_axi_wready) rewrite_w_strobe.push_back(m_axi_wstrb);
      check_rewrites();
      if (dut.flush && first_flush_cycle == 0) first_flush_cycle = cycle;
      if (dut.flush) mark_flush();

      // Fail a job at an error response after the flush test, because a response in the
      // cycle of the flush cannot have been reported before it
      if (m_axi_rvalid && m_axi_rready) note_read_beat(m_axi_rresp);
      if (m_axi_bvalid && m_axi_bready && ctx_write_owner.size() != 0) begin
        int              g;
        bit              data;
        longint unsigned issued;
        g = ctx_write_owner.pop_front();
        data = ctx_write_data.pop_front();
        issued = ctx_write_issue.pop_front();
        if (data && g >= 0) begin
          job_last_data[g] = cycle;

          // Count the bursts issued before the abort and answered after it
          if (ctx_abort_written[job_ctx[g]] != 0 && issued < ctx_abort_written[job_ctx[g]])
            job_drain_bursts[g] = (job_drain_bursts.exists(g) ? job_drain_bursts[g] : 0) + 1;
        end
        if (data && g >= 0 && m_axi_bresp != OKAY && !job_failed_flush.exists(g)) begin
          job_failed_flush[g] = ctx_flushes;
          job_error_response[g] = cycle;
        end
        if (!data && g >= 0) job_record_resp[g] = cycle;
        if (!data && g >= 0 && m_axi_bresp != OKAY && cpl_error_cycle[job_ctx[g]] == 0) begin
          cpl_error_cycle[job_ctx[g]] = cycle;

          // Answer the entry's next record OKAY, because the context writes its first record
          // after the halt into the same entry
          if (reenable_on_fatal[job_ctx[g]] && job_fault.exists(g))
            mem.bresp_inject.delete(fault_address[job_fault[g]] >> 6);
        end
        if (g >= 0 && job_slot[g] >= 0) slot_last[job_slot[g]] = cycle;
      end
      // Arm on reads outstanding while the job before reads and the job is not yet fetched
      foreach (abort_ctx[a])
        if (!abort_fired[a] && abort_event[a] == "outstanding" && !abort_armed.exists(a) &&
            cycle >= ctx_start_cycle + abort_not_before[a] &&
            mem.reads_outstanding >= abort_value[a] && job_doorbell.exists(abort_job[a]) &&
            !job_desc_read.exists(abort_job[a]) && job_index[abort_job[a]] > 0 &&
            job_first_sample.exists(ctx_job_of[abort_ctx[a]][job_index[abort_job[a]]-1]))
          abort_armed[a] = 1;
      for (int c = 0; c < MAX_CONTEXTS; c++) begin
        if (irq_lines[c] && !ctx_used[c]) ctx_irq_stray[c] = 1;
        if (irq_lines[c]) ctx_irq_seen[c] = 1;
      end
    end else if (ring_watch && rst_n) begin
      // Note fetch requests, descriptor reads and the last data write response of each job
      if (vmd_tb_probe_pkg::fetch_alloc === 1'b1) ring_request.push_back(cycle);
      if (m_axi_arvalid && m_axi_arready && ring_desc_job(m_axi_araddr) >= 0)
        ring_desc_read[ring_desc_job(m_axi_araddr)] = cycle;
      if (m_axi_awvalid && m_axi_awready) ring_b_job.push_back(ring_job_of(m_axi_awaddr));
      if (m_axi_bvalid && m_axi_bready && ring_b_job.size() != 0) begin
        int job;
        job = ring_b_job.pop_front();
        if (job >= 0) ring_last_data[job] = cycle;
      end

      if (m_axi_awvalid && m_axi_awready) begin
        rewrite_aw_job.push_back(ring_job_of(m_axi_awaddr));
        rewrite_aw_addr.push_back(m_axi_awaddr);
        rewrite_aw_len.push_back(m_axi_awlen);
        rewrite_aw_cycle.push_back(cycle);
      end
      if (m_axi_wvalid && m_axi_wready) rewrite_w_strobe.push_back(m_axi_wstrb);
      check_rewrites();
      if (dut.flush) ctx_flushes++;
    end
  end

  // Job of a write burst to one ring's LLR or SINR regions, -1 for a record
  function automatic int ring_job_of(longint unsigned address);
    foreach (region_kind[r])
      if (region_kind[r] != "cpl" && address + 64 > region_base[r] &&
          address < region_base[r] + region_length[r])
        return ring_region_job[r];
    return -1;
  endfunction

  // Empty the rewrite check's bursts, beats, byte record and counts
  function automatic void rewrite_clear();
    rewrite_aw_job.delete();
    rewrite_aw_addr.delete();
    rewrite_aw_len.delete();
    rewrite_aw_cycle.delete();
    rewrite_w_strobe.delete();
    rewrite_beat = 0;
    rewrite_repeated = 0;
    rewrite_replayed = 0;
    byte_flush.delete();
    byte_cycle.delete();
    replayed_bursts = 0;
    repeated_bursts = 0;
    repeated_first.delete();
  endfunction

  // Job of a descriptor read on one ring, -1 for any other read
  function automatic int ring_desc_job(longint unsigned address);
    int job;
    if (address < desc_base || address >= desc_base + (longint'(512) << desc_log2)) return -1;
    job = (int'((address - desc_base) / 512) - ring_start) & ((1 << desc_log2) - 1);
    return job < jobs ? job : -1;
  endfunction

  // Latest fetch request at or before a descriptor read, 0 when none was seen
  function automatic longint unsigned request_before(longint unsigned requests[$],
                                                     longint unsigned read);
    longint unsigned latest;
    latest = 0;
    foreach (requests[i]) if (requests[i] <= read) latest = requests[i];
    return latest;
  endfunction

  // Check CYCLES of a job that wrote data against the span from its fetch request to its
  // last data write response. The request comes from the fetch probe rather than from the
  // descriptor's AR, because a read port busy with other jobs' bursts can hold that AR back
  // well past the few cycles by which the request leads it
  function automatic void check_data_cycles(string name, longint unsigned cycles,
                                            longint unsigned request, longint unsigned read,
                                            longint unsigned last_data);
    longint span;
    if (request == 0 || read == 0) begin
      fail($sformatf("%s wrote data, but its fetch request or descriptor read was not seen", name));
      return;
    end
    span = longint'(last_data) - longint'(request);
    $display("%s: CYCLES %0d, %0d from the fetch request to the last data write response, %0d from the descriptor read",
             name, cycles, span, longint'(last_data) - longint'(read));
    check(longint'(cycles) >= span - DATA_CYCLES_SLACK &&
              longint'(cycles) <= span + DATA_CYCLES_SLACK,
          $sformatf("%s CYCLES %0d, more than %0d from %0d (fetch request to last data write response)",
                    name, cycles, DATA_CYCLES_SLACK, span));
  endfunction

  // Start the rewrite check of one ring from an empty record
  function automatic void ring_watch_start();
    rewrite_clear();
    ring_request.delete();
    ring_desc_read.delete();
    ring_b_job.delete();
    ring_last_data.delete();
    ctx_flushes = 0;
    ring_region_job.delete();
    foreach (region_kind[r]) begin
      ring_region_job.push_back(region_kind[r] == "cpl" ? -1 : region_job(r));
      if (region_kind[r] != "cpl" && ring_region_job[r] < 0)
        fail($sformatf("no descriptor names the %s region at %h", region_kind[r], region_base[r]));
    end
    ring_watch = 1;
  endfunction

  // Report the bytes written again on one ring, which the interface never allows
  function automatic void ring_watch_report();
    $display("case: %0d data bytes written, %0d flushes, %0d write bursts wrote bytes again",
             byte_flush.size(), ctx_flushes, repeated_bursts);
    foreach (repeated_first[i]) $display("case: %s", repeated_first[i]);
    check(repeated_bursts == 0, $sformatf("%0d write bursts wrote data bytes again",
                                          repeated_bursts));
    check(rewrite_aw_job.size() == 0 && rewrite_w_strobe.size() == 0,
          $sformatf("%0d write bursts and %0d W beats left unpaired", rewrite_aw_job.size(),
                    rewrite_w_strobe.size()));
  endfunction

  // Every byte of a job's output regions written
  function automatic bit ctx_job_written(int g);
    foreach (ctx_region_owner[r])
      if (ctx_region_owner[r] == g)
        for (longint unsigned a = ctx_region_base[r]; a < ctx_region_base[r] + ctx_region_length[r];
             a++)
          if (!mem.byte_written(a)) return 0;
    return 1;
  endfunction

  // Program one context's page
  task automatic ctx_program(int c);
    ctx_write(c, "DESC_BASE_LO", ctx_desc_base[c][31:0]);
    ctx_write(c, "DESC_BASE_HI", ctx_desc_base[c][63:32]);
    ctx_write(c, "DESC_SIZE", ctx_desc_log2[c]);
    ctx_write(c, "CPL_BASE_LO", ctx_cpl_base[c][31:0]);
    ctx_write(c, "CPL_BASE_HI", ctx_cpl_base[c][63:32]);
    ctx_write(c, "CPL_SIZE", ctx_cpl_log2[c]);
    if (ctx_ring_start[c] != 0) begin
      ctx_write(c, "DESC_CONS", ctx_ring_start[c] & ((1 << ctx_desc_log2[c]) - 1));
      ctx_write(c, "DESC_PROD", ctx_ring_start[c] & ((1 << ctx_desc_log2[c]) - 1));
      ctx_write(c, "CPL_PROD", ctx_ring_start[c] & ((1 << ctx_cpl_log2[c]) - 1));
      ctx_write(c, "CPL_CONS", ctx_ring_start[c] & ((1 << ctx_cpl_log2[c]) - 1));
    end

    // Leave SLICE_PRBS and WEIGHT at reset unless the case sets them
    if (ctx_slice[c] != 0) ctx_write(c, "SLICE_PRBS", ctx_slice[c]);
    if (ctx_weight[c] != 1) ctx_write(c, "WEIGHT", ctx_weight[c]);
    ctx_write(c, "IRQ_ENABLE", IRQ_ALL);
    ctx_write(c, "CTRL", CTRL_ENABLE);
  endtask

  // Ring the doorbell for jobs up to count of one context
  task automatic ctx_post(int c, int count);
    for (int k = ctx_posted[c]; k < count; k++) job_doorbell[ctx_job_of[c][k]] = cycle;
    ctx_posted[c] = count;
    ctx_write(c, "DESC_PROD", (ctx_ring_start[c] + count) & ((1 << ctx_desc_log2[c]) - 1));
    $display("ctx: context %0d doorbell for %0d jobs at cycle %0d", c, count,
             cycle - ctx_start_cycle);
  endtask

  function automatic int ctx_phase_jobs(int c, int phase);
    int count;
    count = 0;
    foreach (job_ctx[g]) if (job_ctx[g] == c && job_phase[g] <= phase) count++;
    return count;
  endfunction

  function automatic bit phase_done(int phase);
    for (int c = 0; c < MAX_CONTEXTS; c++)
      if (ctx_used[c] && !ctx_done[c] && ctx_records[c] < ctx_phase_jobs(c, phase)) return 0;
    return 1;
  endfunction

  // Post a context's jobs: all at its doorbell cycle, or one at a time
  task automatic ctx_poster(int c);
    int first;
    while (cycle < ctx_start_cycle + ctx_doorbell[c]) @(posedge clk);
    first = ctx_phase_jobs(c, 0);
    if (ctx_step[c] == 0) begin
      if (first > 0) ctx_post(c, first);
    end else begin
      for (int k = 0; k < first; k++) begin
        if (k > 0) begin
          while (ctx_records[c] < k && !ctx_done[c]) @(posedge clk);
          clocks((k % 8) * ctx_step[c]);
        end
        if (ctx_aborted[c] || ctx_halted[c]) return;
        ctx_post(c, k + 1);
      end
    end
    if (ctx_jobs[c] == first) return;

    // Later jobs wait for every earlier job of every context
    while (!phase_done(0)) @(posedge clk);
    if ((ctx_aborted[c] && !ctx_resumed[c]) || ctx_halted[c]) return;
    if (ctx_late_slice[c] >= 0) ctx_write(c, "SLICE_PRBS", ctx_late_slice[c]);
    ctx_post(c, ctx_jobs[c]);
  endtask

  // Serve one context's completion ring until its jobs are done
  task automatic ctx_collector(int c);
    logic [31:0] status;
    logic [31:0] produced;
    logic [31:0] control;
    logic [31:0] consumed;
    int          taken;
    int          mask;

    mask = (1 << ctx_cpl_log2[c]) - 1;
    taken = ctx_ring_start[c] & mask;
    ctx_expected[c] = ctx_jobs[c];
    while (!ctx_done[c]) begin
      for (int waited = 0; waited < 2000 && !irq_lines[c]; waited++) @(posedge clk);
      ctx_read(c, "IRQ_STATUS", status);
      if (status != 0) ctx_write(c, "IRQ_STATUS", status);
      ctx_irq_causes[c] |= status;
      ctx_read(c, "CPL_PROD", produced);
      if (produced != taken) begin
        check(ctx_irq_seen[c], $sformatf("context %0d's records written without its irq", c));
        while (taken != produced) begin
          ctx_collected[c].push_back(mem.image.get_beat((ctx_cpl_base[c] >> 6) + taken));
          taken = (taken + 1) & mask;
        end
        ctx_records[c] = ctx_collected[c].size();
        $display("ctx: context %0d has %0d records at cycle %0d", c, ctx_records[c],
                 cycle - ctx_start_cycle);

        // Find by its tag the job of the first record after a halt that was enabled again
        if (reenable_on_fatal[c] && !ctx_offset_known[c] && ctx_halt_job[c] >= 0 &&
            ctx_records[c] > ctx_halt_job[c]) begin
          int first;
          first = -1;
          foreach (job_ctx[g])
            if (job_ctx[g] == c && job_tag[g] == ctx_collected[c][ctx_halt_job[c]][31:0])
              first = job_index[g];
          if (first < ctx_halt_job[c]) begin
            fail($sformatf("context %0d's first record after its halt has tag %h of no later job",
                           c, ctx_collected[c][ctx_halt_job[c]][31:0]));
            first = ctx_halt_job[c];
          end
          ctx_record_offset[c] = first - ctx_halt_job[c];
          ctx_offset_known[c] = 1;
          ctx_expected[c] = ctx_jobs[c] - ctx_record_offset[c];
          $display("ctx: context %0d's first record after its halt is job %0d, jobs %0d to %0d stopped",
                   c, first, ctx_halt_job[c], first - 1);
        end

        // Keep the ring full for a while so that the context must wait
        if (cons_at[c] == 0 || cons_write_cycle[c] != 0) begin
          if (ctx_hold[c] != 0) clocks(ctx_hold[c]);
          ctx_write(c, "CPL_CONS", produced);
        end else if (ctx_records[c] >= cons_at[c]) begin
          if (ctx_hold[c] != 0) clocks(ctx_hold[c]);
          ctx_check_full_ring(c);
          cons_write_cycle[c] = cycle;
          ctx_write(c, "CPL_CONS", produced);
          $display("ctx: context %0d's CPL_CONS first written at cycle %0d", c,
                   cycle - ctx_start_cycle);
        end
      end
      ctx_irq_seen[c] = 0;
      if (status & IRQ_FATAL) begin
        ctx_halted[c] = 1;
        ctx_read(c, "STATUS", consumed);
        $display("ctx: context %0d halted with STATUS %h at cycle %0d", c, consumed,
                 cycle - ctx_start_cycle);
      end
      if (status & IRQ_ABORT_DONE) begin
        ctx_abort_done[c] = 1;
        ctx_abort_done_at[c] = cycle;
        control = CTRL_ABORT;
        for (int waited = 0; waited < 100 && (control & CTRL_ABORT); waited++)
          ctx_read(c, "CTRL", control);
        check(control == 0, $sformatf("context %0d's CTRL %h after ABORT_DONE", c, control));

        // Enable the context again, so that its unfetched and later jobs run
        if (ctx_resume && ctx_aborted[c] && !ctx_resumed[c]) begin
          ctx_read(c, "STATUS", consumed);
          check((consumed & (STATUS_BUSY | STATUS_ABORT_DONE | STATUS_HALTED)) ==
                    STATUS_ABORT_DONE,
                $sformatf("context %0d's STATUS %h after its abort", c, consumed));
          ctx_write(c, "CTRL", CTRL_ENABLE);
          ctx_resumed[c] = 1;
          ctx_expected[c] = ctx_jobs[c];
          $display("ctx: context %0d enabled again after its abort at cycle %0d", c,
                   cycle - ctx_start_cycle);
        end
      end
      if (ctx_aborted[c] && ctx_abort_done[c] && !ctx_resumed[c]) begin
        ctx_read(c, "DESC_CONS", consumed);
        ctx_expected[c] = (consumed - ctx_ring_start[c]) & ((1 << ctx_desc_log2[c]) - 1);
      end
      if (ctx_halted[c] && ctx_halt_job[c] >= 0 && !reenable_on_fatal[c])
        ctx_expected[c] = ctx_halt_job[c];
      ctx_done[c] = ctx_records[c] >= ctx_expected[c] && (!ctx_aborted[c] || ctx_abort_done[c]) &&
                    (ctx_halt_job[c] < 0 || ctx_halted[c]);
      if (ctx_records[c] > ctx_expected[c]) begin
        fail($sformatf("context %0d has %0d records, expected %0d", c, ctx_records[c],
                       ctx_expected[c]));
        ctx_done[c] = 1;
      end
    end
    $display("ctx: context %0d done with %0d records at cycle %0d", c, ctx_records[c],
             cycle - ctx_start_cycle);
  endtask

  // A ring left full by late consumption: the counts stand and the next job waits
  task automatic ctx_check_full_ring(int c);
    logic [31:0] data;
    int          next;
    next = cons_at[c];
    ctx_read(c, "CPL_PROD", data);
    check(data == ((ctx_ring_start[c] + next) & ((1 << ctx_cpl_log2[c]) - 1)),
          $sformatf("context %0d's CPL_PROD %0d with its ring full, expected %0d", c, data,
                    next));
    ctx_read(c, "DESC_CONS", data);
    check(data == ((ctx_ring_start[c] + next) & ((1 << ctx_desc_log2[c]) - 1)),
          $sformatf("context %0d's DESC_CONS %0d with its ring full, expected %0d", c, data,
                    next));
    if (ctx_job_of[c].exists(next))
      check(!job_desc_read.exists(ctx_job_of[c][next]),
            $sformatf("context %0d fetched job %0d with its ring full", c, next));
    $display("ctx: context %0d's ring full with CPL_PROD and DESC_CONS at %0d at cycle %0d", c,
             next, cycle - ctx_start_cycle);
  endtask

  // Write CTRL.ABORT of a context when its event comes
  task automatic ctx_aborter(int a);
    int c;
    c = abort_ctx[a];
    case (abort_event[a])
      "cycle": while (cycle < ctx_start_cycle + abort_value[a]) @(posedge clk);
      "records": while (ctx_records[c] < abort_value[a] && !ctx_done[c]) @(posedge clk);
      "write_back", "fetch", "outstanding":
      while (!abort_armed.exists(a) && !phase_done(1)) @(posedge clk);
      default: fail($sformatf("unknown abort event %s", abort_event[a]));
    endcase
    if (abort_delay[a] > 0 && abort_armed.exists(a)) clocks(abort_delay[a]);
    if (ctx_done[c] || ctx_halted[c] || (abort_event[a] != "cycle" && abort_event[a] != "records"
        && !abort_armed.exists(a)))
    begin
      $display("ctx: abort %0d of context %0d not written, its event did not come in time", a, c);
      return;
    end
    ctx_aborted[c] = 1;
    abort_fired[a] = 1;
    $display("ctx: abort of context %0d on %s %0d at cycle %0d, %0d reads outstanding", c,
             abort_event[a], abort_value[a], cycle - ctx_start_cycle, mem.reads_outstanding);
    if (abort_exact) axil.max_delay = 0;
    abort_write_cycle = cycle;
    ctx_abort_written[c] = cycle;
    foreach (closed_before[i])
      job_written_at_abort[closed_before[i]] = ctx_job_written(closed_before[i]);
    foreach (job_outcome[g])
      if (job_outcome[g] == OUTCOME_IF_CLOSED) job_written_at_abort[g] = ctx_job_written(g);
    while (axil_busy || axil_claim) @(posedge clk);
    ctrl_aw_accept = 0;
    ctrl_w_accept = 0;
    ctrl_watch = 1;
    ctx_write(c, "CTRL", CTRL_ABORT);
    ctrl_watch = 0;
    axil.max_delay = 3;
    abort_landed[c] = ctrl_aw_accept > ctrl_w_accept ? ctrl_aw_accept : ctrl_w_accept;
    $display("window: abort of context %0d accepted at cycle %0d", c,
             abort_landed[c] - ctx_start_cycle);
  endtask

  // Enable a context again as soon as its completion write error halts it, during the
  // drain that the halt starts, and take the bus ahead of the other threads to do so
  task automatic ctx_reenabler(int c);
    logic [1:0] resp;
    while (!ctx_done[c] && !(cpl_error_cycle[c] != 0 && irq_lines[c])) @(posedge clk);
    if (ctx_done[c]) return;
    axil_claim = 1;
    while (axil_busy) @(posedge clk);
    axil_busy = 1;
    ctrl_aw_accept = 0;
    ctrl_w_accept = 0;
    ctrl_watch = 1;
    axil.max_delay = 0;
    axil.write(offset("CTRL") + PAGE_BYTES * c, CTRL_ENABLE, 4'hF, resp);
    axil.max_delay = 3;
    ctrl_watch = 0;
    axil_busy = 0;
    axil_claim = 0;
    check(!axil.lost && resp == OKAY, $sformatf("CTRL write of context %0d answered %0d", c,
                                                resp));
    enable_landed[c] = ctrl_aw_accept > ctrl_w_accept ? ctrl_aw_accept : ctrl_w_accept;
    $display("ctx: context %0d's record write error at cycle %0d, CTRL.ENABLE written 1 at cycle %0d",
             c, cpl_error_cycle[c] - ctx_start_cycle, enable_landed[c] - ctx_start_cycle);
  endtask

  // Bytes of a job's LLR regions answered OKAY
  function automatic longint unsigned ctx_answered(int g);
    longint unsigned answered;
    answered = 0;
    foreach (ctx_region_kind[r]) begin
      if (ctx_region_kind[r] != "llr" || ctx_region_owner[r] != g) continue;
      for (longint unsigned a = ctx_region_base[r]; a < ctx_region_base[r] + ctx_region_length[r];
           a++)
        if (mem.byte_written(a) && !mem.byte_failed(a)) answered++;
    end
    return answered;
  endfunction

  function automatic longint unsigned record_field(beat_t record, int byte_offset, int bytes);
    longint unsigned value;
    value = 0;
    for (int b = 0; b < bytes; b++) value |= longint'(record[8*(byte_offset+b)+:8]) << (8 * b);
    return value;
  endfunction

  // Job index of a context's record, past the jobs stopped by a halt that was enabled again
  function automatic int record_job(int c, int k);
    return reenable_on_fatal[c] && ctx_halt_job[c] >= 0 && k >= ctx_halt_job[c] ?
        k + ctx_record_offset[c] : k;
  endfunction

  // Check one context's records, job by job
  task automatic ctx_check_records(int c, output int written_faults);
    written_faults = 0;
    foreach (ctx_collected[c][k]) begin
      beat_t           record;
      int              g;
      int              status;
      int              f;
      longint unsigned cycles;
      longint unsigned lowest;
      longint unsigned highest;

      record = ctx_collected[c][k];
      if (!ctx_job_of[c].exists(record_job(c, k))) begin
        fail($sformatf("context %0d record %0d has no job", c, k));
        continue;
      end
      g = ctx_job_of[c][record_job(c, k)];
      status = record[39:32];
      f = job_fault.exists(g) ? job_fault[g] : -1;
      check(record[31:0] == job_tag[g] && record_field(record, 8, 2) == job_entry[g],
            $sformatf("context %0d record %0d: tag %h index %0d, expected tag %h index %0d", c, k,
                      record[31:0], record_field(record, 8, 2), job_tag[g], job_entry[g]));

      // Status: the model's, the fault's, or ABORTED when the context aborted
      if (f >= 0 && (fault_kind[f] == "data" || fault_kind[f] == "chan" ||
                     fault_kind[f] == "llr" || fault_kind[f] == "sinr") && status != ST_ABORTED) begin
        int stream;
        longint unsigned error_address;
        written_faults++;
        stream = fault_kind[f] == "data" ? 2 : fault_kind[f] == "chan" ? 1 : 3;
        ctx_job_mode[g] = JOB_RELAXED;
        error_address = record_field(record, 16, 8);
        check(status == (stream == 3 ? ST_WRITE_ERROR : ST_READ_ERROR) &&
                  record[47:40] == (stream << 2 | fault_resp[f]),
              $sformatf("job %0d (context %0d record %0d) status %0d detail %h after a %s fault",
                        g, c, k, status, record[47:40], fault_kind[f]));
        if (stream == 3)
          check(mem.byte_failed(error_address) &&
                    error_address + 64 * BURST_BEATS > fault_address[f] &&
                    error_address <= fault_address[f] &&
                    (fault_resp.size() > 1 || error_address == mem.first_failed_write),
                $sformatf("job %0d error address %h for a fault at %h, first failing byte %h", g,
                          error_address, fault_address[f], mem.first_failed_write));
        else
          check(error_address == (fault_address[f] & ~64'h3F),
                $sformatf("job %0d error address %h for a fault at %h", g, error_address,
                          fault_address[f]));
      end else if (status == ST_ABORTED && job_status[g] != ST_ABORTED) begin
        check(ctx_aborted[c], $sformatf("job %0d of context %0d ABORTED without an abort", g, c));
        ctx_job_mode[g] = JOB_RELAXED;
        check(record[47:40] == 0 && record_field(record, 16, 8) == 0,
              $sformatf("ABORTED job %0d has detail %h and error address %h", g, record[47:40],
                        record_field(record, 16, 8)));
      end else begin
        check(status == job_status[g], $sformatf(
              "job %0d (context %0d record %0d) status %0d, expected %0d", g, c, k, status,
              job_status[g]));
        ctx_job_mode[g] = JOB_EXACT;
        check(job_record.exists(g), $sformatf("no expected record for job %0d", g));
        for (int b = 0; b < 64; b++) begin
          byte unsigned wanted;
          if (b >= CYCLES_BYTE && b < CYCLES_BYTE + 4) continue;
          wanted = job_record[g][8*b+:8];
          if (record[8*b+:8] != wanted) begin
            fail($sformatf("job %0d record byte %0d reads %h, expected %h", g, b, record[8*b+:8],
                           wanted));
            break;
          end
        end
      end
      if (ctx_job_mode[g] == JOB_RELAXED) begin
        longint unsigned answered;
        answered = ctx_answered(g);
        check(record_field(record, 24, 4) == answered,
              $sformatf("job %0d LLR_BYTES %0d, %0d bytes answered OKAY", g,
                        record_field(record, 24, 4), answered));
      end

      // CYCLES runs from the fetch request to the last data response, or to the record of a
      // job that wrote no data
      cycles = record_field(record, CYCLES_BYTE, 4);
      if (job_error_response.exists(g))
        $display("ctx: job %0d's first error response at cycle %0d, %0d before its last data write response%s",
                 g, job_error_response[g] - ctx_start_cycle,
                 job_last_data[g] - job_error_response[g], first_flush_cycle == 0 ? "" :
                 $sformatf(", the first flush at cycle %0d", first_flush_cycle - ctx_start_cycle));
      if (job_last_data.exists(g)) begin
        check_data_cycles($sformatf("ctx: job %0d context %0d record %0d status %0d", g, c, k,
                                    status), cycles,
                          job_desc_read.exists(g) ?
                              request_before(alloc_cycle[c], job_desc_read[g]) : 0,
                          job_desc_read.exists(g) ? job_desc_read[g] : 0, job_last_data[g]);
        continue;
      end
      highest = job_record_issue.exists(g) && job_doorbell.exists(g) ?
          job_record_issue[g] - job_doorbell[g] : 64'hFFFF_FFFF;
      lowest = 1;
      $display("ctx: job %0d context %0d record %0d status %0d, %0d cycles (bounds %0d to %0d)",
               g, c, k, status, cycles, lowest, highest);
      check(cycles >= lowest && cycles <= highest,
            $sformatf("CYCLES %0d of job %0d outside %0d to %0d", cycles, g, lowest, highest));
    end
  endtask

  // Jobs in flight, record order, fetch timing and abort outcomes that the case names
  task automatic ctx_check_in_flight();
    foreach (in_flight_first[i]) begin
      int first;
      int third;
      first = in_flight_first[i];
      third = in_flight_third[i];
      if (!job_desc_read.exists(third) || !job_record_resp.exists(first)) begin
        fail($sformatf("job %0d has no descriptor read or job %0d no record response", third,
                       first));
        continue;
      end
      $display("ctx: job %0d fetched at cycle %0d, job %0d's record answered at cycle %0d",
               third, job_desc_read[third] - ctx_start_cycle, first,
               job_record_resp[first] - ctx_start_cycle);
      check(job_desc_read[third] < job_record_resp[first],
            $sformatf("job %0d fetched %0d cycles after job %0d's record response, not in flight with it",
                      third, job_desc_read[third] - job_record_resp[first], first));
    end
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      if (!ctx_used[c]) continue;
      if (record_order[c])
        for (int k = 1; k < ctx_collected[c].size(); k++) begin
          int earlier;
          int later;
          earlier = ctx_job_of[c][k-1];
          later = ctx_job_of[c][k];
          if (!job_record_issue.exists(earlier) || !job_record_issue.exists(later)) begin
            fail($sformatf("context %0d record %0d or %0d was not seen issued", c, k - 1, k));
            continue;
          end
          check(job_record_issue[later] > job_record_issue[earlier],
                $sformatf("context %0d record %0d issued at cycle %0d, before record %0d at %0d",
                          c, k, job_record_issue[later] - ctx_start_cycle, k - 1,
                          job_record_issue[earlier] - ctx_start_cycle));
        end
      if (cons_at[c] != 0 && ctx_job_of[c].exists(cons_at[c])) begin
        int g;
        g = ctx_job_of[c][cons_at[c]];
        if (cons_write_cycle[c] == 0 || !job_desc_read.exists(g))
          fail($sformatf("context %0d: no CPL_CONS write or no fetch of job %0d", c, g));
        else begin
          $display("ctx: job %0d fetched %0d cycles after the CPL_CONS write began", g,
                   job_desc_read[g] - cons_write_cycle[c]);
          check(job_desc_read[g] > cons_write_cycle[c],
                $sformatf("job %0d fetched before context %0d's CPL_CONS write", g, c));
        end
      end
    end
    foreach (fetch_at_job[i]) begin
      int fetched;
      int answered;
      fetched  = fetch_at_job[i];
      answered = fetch_at_record[i];
      if (!job_desc_read.exists(fetched) || !job_record_resp.exists(answered)) begin
        fail($sformatf("job %0d has no descriptor read or job %0d no record response", fetched,
                       answered));
        continue;
      end
      $display("ctx: job %0d fetched %0d cycles after job %0d's record response", fetched,
               longint'(job_desc_read[fetched]) - longint'(job_record_resp[answered]), answered);
      check(job_desc_read[fetched] > job_record_resp[answered] &&
                job_desc_read[fetched] <= job_record_resp[answered] + FETCH_REACTION,
            $sformatf("job %0d fetched at cycle %0d, not within %0d cycles after job %0d's record response at %0d",
                      fetched, job_desc_read[fetched] - ctx_start_cycle, FETCH_REACTION,
                      answered, job_record_resp[answered] - ctx_start_cycle));
    end
    foreach (cycles_to_record[i]) begin
      int              g;
      int              c;
      longint          span;
      longint unsigned cycles;
      g = cycles_to_record[i];
      c = job_ctx[g];
      if (job_index[g] >= ctx_collected[c].size() || !job_desc_read.exists(g) ||
          !job_record_issue.exists(g)) begin
        fail($sformatf("job %0d has no record, descriptor read or record issue", g));
        continue;
      end
      cycles = record_field(ctx_collected[c][job_index[g]], CYCLES_BYTE, 4);
      span = longint'(job_record_issue[g]) - longint'(job_desc_read[g]);
      $display("ctx: job %0d CYCLES %0d, %0d cycles from its fetch to its record", g, cycles,
               span);
      check(longint'(cycles) >= span - CYCLES_SLACK && longint'(cycles) <= span + CYCLES_SLACK,
            $sformatf("job %0d CYCLES %0d, more than %0d from %0d (fetch to record issue)", g,
                      cycles, CYCLES_SLACK, span));
    end
  endtask

  // The abort's window and the outcome of every job that the model names
  task automatic ctx_check_outcomes();
    foreach (drain_answers[i]) begin
      int g;
      g = drain_answers[i];
      $display("ctx: job %0d had %0d write bursts issued before the abort and answered after it",
               g, job_drain_bursts.exists(g) ? job_drain_bursts[g] : 0);
      check(job_drain_bursts.exists(g),
            $sformatf("no write burst of job %0d was answered during the drain", g));
    end
    foreach (closed_before[i]) begin
      int g;
      g = closed_before[i];
      if (!job_last_aw.exists(g) || ctx_abort_written[job_ctx[g]] == 0) begin
        fail($sformatf("job %0d wrote nothing, or its context was not aborted", g));
        continue;
      end
      $display("ctx: job %0d issued its last write burst %0d cycles before the abort", g,
               longint'(ctx_abort_written[job_ctx[g]]) - longint'(job_last_aw[g]));
      check(job_written_at_abort.exists(g) && job_written_at_abort[g] &&
                job_last_aw[g] + CLOSE_SLACK < ctx_abort_written[job_ctx[g]],
            $sformatf("job %0d had not issued every write burst %0d cycles before the abort", g,
                      CLOSE_SLACK));
    end

    // A descriptor read issued before the abort and not answered in full by then
    foreach (desc_in_flight[i]) begin
      int g;
      g = desc_in_flight[i];
      if (!job_desc_read.exists(g) || ctx_abort_written[job_ctx[g]] == 0) begin
        fail($sformatf("job %0d's descriptor was not read, or its context was not aborted", g));
        continue;
      end
      $display("ctx: abort written %0d cycles after job %0d's descriptor read, latency %0d",
               longint'(ctx_abort_written[job_ctx[g]]) - longint'(job_desc_read[g]), g,
               mem.read_latency);
      check(job_desc_read[g] < ctx_abort_written[job_ctx[g]] &&
                ctx_abort_written[job_ctx[g]] < job_desc_read[g] + mem.read_latency,
            $sformatf("job %0d's descriptor was not in flight when the abort was written", g));
    end
    foreach (job_outcome[g]) begin
      int    c;
      int    k;
      int    status;
      int    stray;
      bit    read;
      string summary;
      c = job_ctx[g];
      k = job_index[g];
      read = job_desc_read.exists(g);
      stray = 0;
      foreach (ctx_region_owner[r])
        if (ctx_region_owner[r] == g)
          for (longint unsigned a = ctx_region_base[r]; a < ctx_region_base[r] +
               ctx_region_length[r]; a++)
            if (mem.byte_written(a)) stray++;
      if (k >= ctx_collected[c].size()) begin
        check((job_outcome[g] == OUTCOME_IF_READ && !read) || job_outcome[g] == OUTCOME_NONE,
              $sformatf("job %0d has no record, expected outcome %0d%s", g, job_outcome[g],
                        read ? " (its descriptor was read)" : ""));
        check(stray == 0, $sformatf("job %0d has no record but %0d bytes written", g, stray));
        $display("ctx: job %0d has no record, its descriptor %s", g, read ? "read" : "not read");
        continue;
      end
      status = ctx_collected[c][k][39:32];
      summary = $sformatf("ctx: job %0d status %0d, LLR_BYTES %0d, %0d bytes written", g, status,
                          record_field(ctx_collected[c][k], 24, 4), stray);
      $display("%s, expected outcome %0d, descriptor read at cycle %0d", summary, job_outcome[g],
               read ? job_desc_read[g] - ctx_start_cycle : 0);
      if (job_outcome[g] == OUTCOME_NO_BYTES || job_outcome[g] == OUTCOME_IF_READ) begin
        check(status == ST_ABORTED && record_field(ctx_collected[c][k], 24, 4) == 0 &&
                  stray == 0,
              $sformatf("job %0d status %0d, LLR_BYTES %0d, %0d bytes, expected ABORTED and none",
                        g, status, record_field(ctx_collected[c][k], 24, 4), stray));
        if (job_outcome[g] == OUTCOME_IF_READ)
          check(read, $sformatf("job %0d has a record but its descriptor was not read", g));
      end else if (job_outcome[g] == OUTCOME_IF_CLOSED) begin
        bit written;
        bit closed;
        written = job_written_at_abort.exists(g) && job_written_at_abort[g];
        closed = written && job_last_aw.exists(g) &&
            job_last_aw[g] + CLOSE_SLACK < ctx_abort_written[c];
        if (closed) $display("ctx: job %0d had issued all its write bursts at the abort", g);
        else if (written) $display("ctx: job %0d had just issued all its write bursts at the abort", g);
        else $display("ctx: job %0d had not issued all its write bursts at the abort", g);
        if (closed)
          check(status == job_status[g], $sformatf("job %0d status %0d, expected its own %0d", g,
                                                    status, job_status[g]));
        else if (!written)
          check(status == ST_ABORTED, $sformatf("job %0d status %0d, expected ABORTED", g,
                                                status));
        else
          check(status == job_status[g] || status == ST_ABORTED,
                $sformatf("job %0d status %0d, expected its own %0d or ABORTED", g, status,
                          job_status[g]));
      end else begin
        check(status == job_outcome[g], $sformatf("job %0d status %0d, expected %0d", g, status,
                                                  job_outcome[g]));
      end
    end
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      logic [31:0] consumed;
      int          wanted;
      if (!ctx_used[c] || abort_cons[c] < 0) continue;
      wanted = abort_cons[c];
      foreach (job_outcome[g])
        if (job_ctx[g] == c && job_outcome[g] == OUTCOME_IF_READ && !job_desc_read.exists(g))
          wanted--;
      ctx_read(c, "DESC_CONS", consumed);
      $display("ctx: context %0d's DESC_CONS %0d after its abort, expected %0d", c,
               (consumed - ctx_ring_start[c]) & ((1 << ctx_desc_log2[c]) - 1), wanted);
      check(((consumed - ctx_ring_start[c]) & ((1 << ctx_desc_log2[c]) - 1)) == wanted,
            $sformatf("context %0d's DESC_CONS counts %0d jobs after its abort, expected %0d", c,
                      (consumed - ctx_ring_start[c]) & ((1 << ctx_desc_log2[c]) - 1), wanted));
      check(ctx_collected[c].size() == wanted,
            $sformatf("context %0d has %0d records after its abort, expected %0d", c,
                      ctx_collected[c].size(), wanted));
    end
  endtask

  // Halts enabled again, aborts that meet a halt, and jobs that must write nothing after a flush
  task automatic ctx_check_halts_and_windows();
    foreach (quiet_after_flush[i]) begin
      int g;
      int bursts;
      g = quiet_after_flush[i];
      bursts = job_writes_after_flush.exists(g) ? job_writes_after_flush[g] : 0;
      $display("ctx: job %0d issued %0d write bursts after the first flush (cycle %0d)", g, bursts,
               first_flush_cycle == 0 ? 0 : first_flush_cycle - ctx_start_cycle);
      check(first_flush_cycle != 0, $sformatf("no flush came, so job %0d ran in no drain", g));
      check(bursts == 0, $sformatf("job %0d issued %0d write bursts after the flush", g, bursts));
    end
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      if (!ctx_used[c]) continue;
      if (reenable_on_fatal[c]) begin
        if (cpl_error_cycle[c] == 0 || enable_landed[c] == 0) begin
          fail($sformatf("context %0d had no record write error or was not enabled again", c));
        end else begin
          // HALTED is set in the cycle after the failing response
          $display("ctx: context %0d enabled %0d cycles after its halt, first flush at cycle %0d",
                   c, enable_landed[c] - cpl_error_cycle[c] - 1,
                   first_flush_cycle == 0 ? 0 : first_flush_cycle - ctx_start_cycle);
          check(enable_landed[c] > cpl_error_cycle[c] &&
                    enable_landed[c] <= cpl_error_cycle[c] + 1 + ENABLE_REACTION,
                $sformatf("context %0d's CTRL.ENABLE accepted %0d cycles after its halt, not within %0d",
                          c, longint'(enable_landed[c]) - longint'(cpl_error_cycle[c]) - 1,
                          ENABLE_REACTION));
          check(first_flush_cycle > enable_landed[c],
                $sformatf("context %0d's CTRL.ENABLE was not written during the drain", c));
        end
        check(ctx_offset_known[c],
              $sformatf("context %0d wrote no record after it was enabled again", c));
      end
      if (abort_and_halt[c]) begin
        $display("ctx: context %0d's interrupt causes %h, %0d flushes", c, ctx_irq_causes[c],
                 ctx_flushes);
        check(ctx_flushes == 0, $sformatf("context %0d's abort drained with no slice computing", c));
        check(abort_fired.size() != 0 && abort_fired[0],
              $sformatf("context %0d's abort was not written", c));
      end
    end
    if (window_kind != "") ctx_check_window();
  endtask

  // The outcome of an abort timed at a fetch request (alloc), a descriptor's ARVALID (ar) or
  // a job's last AWVALID (aw). An abort accepted before the fetch request or in its cycle
  // cancels the fetch, and one accepted later lets it count unless a drain cuts it off. Near ARVALID or AWVALID either outcome is allowed, if DESC_CONS agrees
  task automatic ctx_check_window();
    int          g;
    int          c;
    int          k;
    int          status;
    bit          read;
    bit          counted;
    bit          recorded;
    logic [31:0] consumed;
    longint      landed;
    g = window_job;
    if (g < 0 || g >= job_ctx.size()) begin
      fail($sformatf("window job %0d is not in the case", g));
      return;
    end
    c = job_ctx[g];
    k = job_index[g];
    if (abort_landed[c] == 0) begin
      fail($sformatf("the abort of context %0d was not written", c));
      return;
    end
    landed = longint'(abort_landed[c] - ctx_start_cycle);
    ctx_read(c, "DESC_CONS", consumed);
    counted = ((consumed - ctx_ring_start[c]) & ((1 << ctx_desc_log2[c]) - 1)) > k;
    read = job_desc_read.exists(g);
    recorded = ctx_collected[c].size() > k;
    status = recorded ? int'(ctx_collected[c][k][39:32]) : -1;
    $display("window: job %0d: descriptor %s, %s in DESC_CONS, %s, %0d flushes, abort at %0d (%0d from the target)",
             g, read ? "read" : "not read", counted ? "counted" : "not counted",
             recorded ? $sformatf("record status %0d", status) : "no record", ctx_flushes, landed,
             window_target < 0 ? 0 : landed - window_target);
    check(counted == recorded, $sformatf("job %0d is %s in DESC_CONS but has %s", g,
                                         counted ? "counted" : "not counted",
                                         recorded ? "a record" : "no record"));
    case (window_kind)
      "alloc": begin
        if (alloc_cycle[c].size() > k) begin
          longint offset;
          offset = longint'(abort_landed[c]) - longint'(alloc_cycle[c][k]);
          $display("window: abort accepted %0d cycles after job %0d's fetch request, ctrl_abort high %0d cycles after it",
                   offset, g, longint'(abort_rise[c]) - longint'(alloc_cycle[c][k]));

          // A request after the abort's write is allowed only if it goes no further
          if (offset <= 0)
            check(!read && !counted && !recorded,
                  $sformatf("job %0d's fetch went on after an abort written %0d cycles after its request",
                            g, offset));
          else if (ctx_flushes == 0)
            check(read && counted && recorded && status == ST_ABORTED &&
                      record_field(ctx_collected[c][k], 24, 4) == 0,
                  $sformatf("job %0d, fetched %0d cycles before the abort, is not ABORTED with no bytes",
                            g, offset));
        end else begin
          $display("window: abort accepted before job %0d's fetch request", g);
          check(!read && !counted && !recorded,
                $sformatf("job %0d was fetched after its context's abort", g));
        end
      end
      "ar": begin
        if (job_ar_rise.exists(g))
          $display("window: abort accepted %0d cycles after job %0d's descriptor ARVALID",
                   longint'(abort_landed[c]) - longint'(job_ar_rise[g]), g);
        check(read == counted, $sformatf("job %0d's descriptor %s but %s", g,
                                         read ? "was read" : "was not read",
                                         counted ? "counted" : "not counted"));
        if (recorded)
          check(status == ST_ABORTED && record_field(ctx_collected[c][k], 24, 4) == 0,
                $sformatf("job %0d status %0d, expected ABORTED with no bytes", g, status));
      end
      "aw": begin
        if (job_last_aw_rise.exists(g))
          $display("window: abort accepted %0d cycles after job %0d's last AWVALID",
                   longint'(abort_landed[c]) - longint'(job_last_aw_rise[g]), g);
        check(recorded && (status == job_status[g] || status == ST_ABORTED),
              $sformatf("job %0d status %0d, expected its own %0d or ABORTED", g, status,
                        job_status[g]));
      end
      default: fail($sformatf("unknown window kind %s", window_kind));
    endcase
  endtask

  // Cycles of every job's fetch request, descriptor ARVALID and first and last AWVALID
  task automatic ctx_report_windows();
    foreach (job_ctx[g]) begin
      longint alloc;
      alloc = alloc_cycle[job_ctx[g]].size() > job_index[g] ?
          longint'(alloc_cycle[job_ctx[g]][job_index[g]] - ctx_start_cycle) : -1;
      $display("window: job %0d context %0d alloc %0d ar %0d first_aw %0d last_aw %0d", g,
               job_ctx[g], alloc,
               job_ar_rise.exists(g) ? longint'(job_ar_rise[g] - ctx_start_cycle) : -1,
               job_first_aw_rise.exists(g) ? longint'(job_first_aw_rise[g] - ctx_start_cycle) : -1,
               job_last_aw_rise.exists(g) ? longint'(job_last_aw_rise[g] - ctx_start_cycle) : -1);
    end
  endtask

  // An aborted context's records: one run of ABORTED jobs, and jobs after it once enabled again
  task automatic ctx_check_aborted_run(int c);
    int first;
    int last;
    first = -1;
    last  = -1;
    foreach (ctx_collected[c][k])
      if (ctx_collected[c][k][39:32] == ST_ABORTED && ctx_job_of[c].exists(k) &&
          job_status[ctx_job_of[c][k]] != ST_ABORTED) begin
        if (first < 0) first = k;
        last = k;
      end
    if (first < 0) begin
      $display("ctx: context %0d's abort ended no job", c);
      return;
    end
    for (int k = first; k <= last; k++)
      check(ctx_collected[c][k][39:32] == ST_ABORTED,
            $sformatf("context %0d record %0d status %0d between ABORTED records %0d and %0d", c,
                      k, ctx_collected[c][k][39:32], first, last));
    $display("ctx: context %0d records 0 to %0d before the abort, %0d to %0d ABORTED, %0d after it",
             c, first - 1, first, last, ctx_collected[c].size() - 1 - last);
    if (ctx_resumed[c])
      check(last < ctx_collected[c].size() - 1,
            $sformatf("context %0d completed no job after its abort", c));
  endtask

  // Compare every region of every job, and the bytes outside
  task automatic ctx_compare_outputs();
    beat_mask_t allowed[longint unsigned];
    int         mismatches;
    int         reported;
    int         stray;
    longint     checked;

    mismatches = 0;
    reported = 0;
    stray = 0;
    checked = 0;
    foreach (ctx_region_kind[r]) begin
      int        g;
      job_mode_t mode;
      g = ctx_region_owner[r];
      mode = g >= 0 && ctx_job_mode.exists(g) ? ctx_job_mode[g] : JOB_ABSENT;
      for (longint unsigned a = ctx_region_base[r]; a < ctx_region_base[r] + ctx_region_length[r];
           a++) begin
        if (!allowed.exists(a >> 6)) allowed[a>>6] = '0;
        allowed[a>>6][a[5:0]] = 1;
        if (g < 0) continue;
        if (mode == JOB_ABSENT) begin
          if (mem.byte_written(a)) stray++;
          continue;
        end
        if (mode != JOB_EXACT && !mem.byte_written(a)) continue;
        checked++;
        if (mem.image.get_byte(a) != expected.get_byte(a)) begin
          mismatches++;
          if (reported < 20) begin
            reported++;
            $display("FAIL: %s byte %h of job %0d reads %h, expected %h", ctx_region_kind[r], a, g,
                     mem.image.get_byte(a), expected.get_byte(a));
          end
        end
      end
    end
    check(mismatches == 0, $sformatf("%0d of %0d region bytes differ", mismatches, checked));
    check(stray == 0, $sformatf("%0d bytes written for jobs with no record", stray));
    check_outside(allowed);
  endtask

  // A faulted job's slices: earlier ones whole, later ones untouched after a read error
  task automatic ctx_check_slices();
    bit flushed;

    // A flush for any context's abort ends the slices of a failed job without their writes
    flushed = 0;
    foreach (abort_fired[a]) if (abort_fired[a]) flushed = 1;
    foreach (fault_job[f]) begin
      int    g;
      int    missing;
      int    late;
      string summary;
      g = fault_job[f];
      if (fault_slice[f] < 0 || !ctx_job_mode.exists(g) || ctx_job_mode[g] != JOB_RELAXED ||
          ctx_aborted[job_ctx[g]])
        continue;
      missing = 0;
      late = 0;
      foreach (range_job[i]) begin
        if (range_job[i] != g) continue;
        for (longint unsigned a = range_base[i]; a < range_base[i] + range_length[i]; a++) begin
          if (range_slice[i] < fault_slice[f] && !flushed && !mem.byte_written(a)) missing++;
          if (range_slice[i] > fault_slice[f] && mem.byte_written(a)) late++;
        end
      end
      // Print in two parts, because Verilator takes a concatenated format for a value
      summary = $sformatf("ctx: job %0d %s fault in slice %0d of %0d:", g, fault_kind[f],
                          fault_slice[f], job_slices[g]);
      $display("%s %0d bytes of earlier slices missing, %0d bytes of later slices written",
               summary, missing, late);
      check(missing == 0, $sformatf("job %0d: %0d bytes of slices before the failing one unwritten",
                                    g, missing));
      if (fault_kind[f] == "data" || fault_kind[f] == "chan")
        check(late == 0, $sformatf("job %0d: %0d bytes of cancelled slices written", g, late));
    end
  endtask

  // Counters, last record and status of one page
  task automatic ctx_check_page(int c);
    int          by_status[5];
    longint      pivots;
    beat_t       last;
    logic [31:0] status;
    logic [31:0] consumed;
    int          mask;

    foreach (by_status[i]) by_status[i] = 0;
    pivots = 0;
    foreach (ctx_collected[c][k]) begin
      last = ctx_collected[c][k];
      if (last[39:32] < 5) by_status[last[39:32]]++;
      pivots += record_field(last, 12, 4);
    end
    ctx_expect(c, "CNT_JOBS", ctx_collected[c].size());
    ctx_expect(c, "CNT_DESC_INV", by_status[1]);
    ctx_expect(c, "CNT_READ_ERR", by_status[2]);
    ctx_expect(c, "CNT_WRITE_ERR", by_status[3]);
    ctx_expect(c, "CNT_ABORTED", by_status[4]);
    ctx_expect(c, "CNT_PIVOT", pivots);
    if (ctx_collected[c].size() > 0) begin
      ctx_expect(c, "LAST_TAG", last[31:0]);
      ctx_expect(c, "LAST_STATUS", {15'b0, last[48], last[47:40], last[39:32]});
    end
    mask = (1 << ctx_desc_log2[c]) - 1;
    ctx_expect(c, "CPL_PROD", (ctx_ring_start[c] + ctx_collected[c].size()) &
               ((1 << ctx_cpl_log2[c]) - 1));
    ctx_read(c, "STATUS", status);
    ctx_read(c, "DESC_CONS", consumed);
    if (ctx_halt_job[c] >= 0 && !reenable_on_fatal[c]) begin
      int g;
      g = ctx_job_of[c][ctx_halt_job[c]];
      if (abort_and_halt[c])
        check(status[2] == 1 && (ctx_irq_causes[c] & (IRQ_ABORT_DONE | IRQ_FATAL)) ==
                  (IRQ_ABORT_DONE | IRQ_FATAL),
              $sformatf("context %0d's STATUS %h and interrupt causes %h, expected ABORT_DONE and HALTED with both causes",
                        c, status, ctx_irq_causes[c]));
      check(status[3] == 1 && status[5:4] == ctx_halt_cause[c] &&
                status[31:16] == (ctx_halt_cause[c] == 1 ? job_entry[g] : job_cpl_entry[g]),
            $sformatf("context %0d's STATUS %h after its fatal error on job %0d", c, status,
                      ctx_halt_job[c]));
      ctx_expect(c, "CTRL", 0);
      if (ctx_halt_cause[c] == 1)
        check(consumed == job_entry[g], $sformatf("context %0d's DESC_CONS %0d, expected %0d", c,
                                                  consumed, job_entry[g]));
    end else if (ctx_aborted[c] && !ctx_resumed[c]) begin
      check((status & (STATUS_BUSY | STATUS_ABORT_DONE | STATUS_HALTED)) == STATUS_ABORT_DONE,
            $sformatf("context %0d's STATUS %h after its abort", c, status));
      ctx_expect(c, "CTRL", 0);
    end else begin
      check(status == STATUS_IDLE, $sformatf("context %0d's STATUS %h at the end", c, status));
      check(consumed == ((ctx_ring_start[c] + ctx_jobs[c]) & mask),
            $sformatf("context %0d's DESC_CONS %0d at the end", c, consumed));
    end
  endtask

  // Reset and program every context, arm the faults
  task automatic ctx_start();
    int beats;
    mem.image.clear();
    mem.clear_written();
    beats = mem.load({case_dir, "/memory.hex"});
    check(beats > 0, "memory image loaded");
    foreach (fault_job[f]) begin
      if (fault_kind[f] == "data" || fault_kind[f] == "chan" || fault_kind[f] == "desc")
        mem.inject_rresp(fault_address[f], fault_resp[f]);
      else mem.inject_bresp(fault_address[f], fault_resp[f]);
      $display("ctx: %s fault %0d on job %0d (context %0d job %0d) slice %0d at %h", fault_kind[f],
               fault_resp[f], fault_job[f], job_ctx[fault_job[f]], job_index[fault_job[f]],
               fault_slice[f], fault_address[f]);
    end
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      ctx_posted[c] = 0;
      ctx_records[c] = 0;
      ctx_aborted[c] = 0;
      ctx_abort_done[c] = 0;
      ctx_resumed[c] = 0;
      ctx_halted[c] = 0;
      ctx_done[c] = !ctx_used[c];
      ctx_irq_seen[c] = 0;
      ctx_collected[c].delete();
      if (ctx_used[c]) ctx_program(c);
    end
    job_doorbell.delete();
    job_desc_read.delete();
    job_first_sample.delete();
    job_last_data.delete();
    job_record_issue.delete();
    slot_first.delete();
    slot_last.delete();
    ctx_write_owner.delete();
    ctx_write_data.delete();
    rewrite_clear();
    slice_done_flush.delete();
    read_burst_addr.delete();
    read_burst_len.delete();
    read_beat = 0;
    job_failed_flush.delete();
    job_error_response.delete();
    failed_slices_ended = 0;
    ctx_write_issue.delete();
    job_record_resp.delete();
    job_last_aw.delete();
    job_drain_bursts.delete();
    job_written_at_abort.delete();
    foreach (ctx_abort_written[c]) begin
      ctx_abort_written[c] = 0;
      ctx_abort_done_at[c] = 0;
      cons_write_cycle[c]  = 0;
    end
    abort_armed.delete();
    foreach (abort_fired[a]) abort_fired[a] = 0;
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      alloc_cycle[c].delete();
      abort_landed[c] = 0;
      abort_rise[c] = 0;
      ctx_irq_causes[c] = 0;
      ctx_record_offset[c] = 0;
      ctx_offset_known[c] = 0;
      cpl_error_cycle[c] = 0;
      enable_landed[c] = 0;
    end
    job_ar_rise.delete();
    job_first_aw_rise.delete();
    job_last_aw_rise.delete();
    ar_pending = 0;
    aw_pending = 0;
    hold_b_until = 0;
    hold_b_done = 0;
    job_writes_after_flush.delete();
    first_flush_cycle = 0;
    chan_logged.delete();
    wb_logged.delete();
    sample_reads.delete();
    ctx_start_cycle = cycle;
  endtask

  // Several contexts from the generator's folder
  task automatic run_contexts(bit reset_in_traffic);
    int written_faults;
    int contexts;

    watchdog = 1_000_000;
    read_ctx_setup({case_dir, "/ctx_setup.txt"});

    // Add an abort of one context at a given cycle, when the case has none
    if (ctx_abort_cycle >= 0) begin
      check(abort_ctx.size() == 0, "an abort cycle given for a case with an abort of its own");
      abort_ctx.push_back(ctx_abort_ctx);
      abort_event.push_back("cycle");
      abort_value.push_back(ctx_abort_cycle);
      abort_job.push_back(-1);
      abort_slice.push_back(-1);
      abort_delay.push_back(0);
      abort_not_before.push_back(0);
      abort_fired.push_back(0);
    end
    check(expected.load({case_dir, "/expect.hex"}) >= 0, "expected image loaded");
    mem.set_backpressure(backpressure);
    foreach (stall_channels[i]) begin
      int percent;
      if ($value$plusargs({stall_channels[i], "_stall=%d"}, percent))
        mem.set_channel_stall(stall_channels[i], percent);
      if ($value$plusargs({stall_channels[i], "_stall_run=%d"}, percent))
        mem.set_stall_run(stall_channels[i], percent);
    end
    contexts = 0;
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      ctx_halt_job[c]   = -1;
      ctx_halt_cause[c] = 0;
      if (ctx_used[c]) contexts++;
    end
    foreach (fault_job[f])
      if (fault_kind[f] == "desc" || fault_kind[f] == "cpl") begin
        ctx_halt_job[job_ctx[fault_job[f]]] = job_index[fault_job[f]];
        ctx_halt_cause[job_ctx[fault_job[f]]] = fault_kind[f] == "desc" ? 1 : 2;
      end
    $display("ctx: %s, %0d contexts, %0d jobs, %0d faults, %0d aborts, backpressure %0d",
             case_dir, contexts, job_ctx.size(), fault_job.size(), abort_ctx.size(), backpressure);
    for (int c = 0; c < MAX_CONTEXTS; c++)
      if (ctx_used[c])
        $display("ctx: context %0d: %0d jobs, SLICE_PRBS %0d, WEIGHT %0d, rings of %0d and %0d, %s",
                 c, ctx_jobs[c], ctx_slice[c], ctx_weight[c], 1 << ctx_desc_log2[c],
                 1 << ctx_cpl_log2[c], ctx_hold[c] ? $sformatf("held %0d cycles", ctx_hold[c]) :
                 "served at once");

    reset_block(rng.range(8, 40));
    ctx_mode = 1;
    ctx_start();

    // Stop at once when a page cannot be programmed, because no record would come
    if (failures != 0) begin
      $display("FAIL: the pages of the case could not be programmed, the run stops");
      return;
    end

    // Reset in mid-traffic, read page 2 in the first cycle after it, then run again
    if (reset_in_traffic) begin
      fork
        begin
          for (int c = 0; c < MAX_CONTEXTS; c++)
            if (ctx_used[c]) begin
              automatic int context_number = c;
              fork
                ctx_poster(context_number);
              join_none
            end
          clocks(rng.range(500, 4000));
          while (axil_busy) @(posedge clk);
          disable fork;
        end
      join
      $display("ctx: reset in mid-traffic at cycle %0d, %0d reads outstanding",
               cycle - ctx_start_cycle, mem.reads_outstanding);
      ctx_reset_page_read(ctx_used[2] ? 2 : 0);
      for (int c = 0; c < MAX_CONTEXTS; c++) if (ctx_used[c]) ctx_expect(c, "CTRL", 0);
      ctx_start();
    end

    // Reset at each named event of the case, check the pages, then start again
    for (int point = 0; point < reset_points.size(); point++) begin
      ctx_reset_at = reset_points[point];
      ctx_reset_job = reset_jobs[point];
      ctx_reset_fired = 0;
      fork
        begin
          for (int c = 0; c < MAX_CONTEXTS; c++)
            if (ctx_used[c]) begin
              automatic int context_number = c;
              fork
                ctx_poster(context_number);
                ctx_collector(context_number);
              join_none
            end
          for (int waited = 0; waited < 200_000 && !ctx_reset_fired; waited++) @(posedge clk);
          while (axil_busy) @(posedge clk);
          disable fork;
        end
      join
      check(ctx_reset_fired, $sformatf("the %s of job %0d for reset %0d did not come", ctx_reset_at,
                                       ctx_reset_job, point));
      ctx_reset_at = "";
      ctx_report_reset_point(point);
      ctx_reset_page_read(ctx_used[2] ? 2 : 0);
      ctx_check_reset_values();
      ctx_start();
    end

    fork
      begin
        for (int c = 0; c < MAX_CONTEXTS; c++)
          if (ctx_used[c]) begin
            automatic int context_number = c;
            fork
              ctx_poster(context_number);
              ctx_collector(context_number);
            join_none
            if (reenable_on_fatal[c])
              fork
                ctx_reenabler(context_number);
              join_none
          end
        foreach (abort_ctx[a]) begin
          automatic int abort_number = a;
          fork
            ctx_aborter(abort_number);
          join_none
        end
        wait fork;
      end
    join
    clocks(1000);

    // Check every page, record and byte
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      if (!ctx_used[c]) begin
        check(!ctx_irq_stray[c], $sformatf("irq line %0d of an unused context rose", c));
        continue;
      end
      ctx_check_records(c, written_faults);
      if (check_abort_order && ctx_aborted[c]) ctx_check_aborted_run(c);
      ctx_check_page(c);
    end
    ctx_check_in_flight();
    ctx_check_outcomes();
    ctx_check_halts_and_windows();
    ctx_report_windows();
    foreach (job_ctx[g]) begin
      int c;
      c = job_ctx[g];
      if (ctx_job_mode.exists(g)) continue;
      ctx_job_mode[g] = JOB_ABSENT;

      // Jobs stopped by a completion write error have no record and correct bytes
      if (ctx_halt_cause[c] == 2 && job_index[g] >= ctx_halt_job[c] &&
          job_index[g] < ((ctx_halt_job[c] + 2 < ctx_jobs[c]) ? ctx_halt_job[c] + 2 : ctx_jobs[c]))
        ctx_job_mode[g] = JOB_UNCHECKED;
      if (reenable_on_fatal[c] && job_index[g] >= ctx_halt_job[c] &&
          job_index[g] < ctx_halt_job[c] + ctx_record_offset[c])
        ctx_job_mode[g] = JOB_UNCHECKED;
    end
    ctx_compare_outputs();
    ctx_check_slices();
    ctx_report_rates();
    $display("ctx: %0d flushes, %0d write bursts rewrote bytes of a slice running again after one",
             ctx_flushes, replayed_bursts);
    $display("ctx: %0d unfinished slices of failed jobs ended by a flush", failed_slices_ended);
    foreach (repeated_first[i]) $display("ctx: %s", repeated_first[i]);
    check(repeated_bursts == 0, $sformatf(
          "%0d write bursts wrote data bytes again outside a slice's run after a flush",
          repeated_bursts));
    foreach (job_ctx[g])
      $display("ctx: job %0d of context %0d read %0d sample bursts", g, job_ctx[g],
               sample_reads.exists(g) ? sample_reads[g] : 0);
  endtask

  // State of every context when the reset comes
  task automatic ctx_report_reset_point(int point);
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      int fetched;
      int issued;
      int answered;
      if (!ctx_used[c]) continue;
      fetched  = 0;
      issued   = 0;
      answered = 0;
      foreach (job_ctx[g])
        if (job_ctx[g] == c) begin
          if (job_desc_read.exists(g)) fetched++;
          if (job_record_issue.exists(g)) issued++;
          if (job_record_resp.exists(g)) answered++;
        end
      $display("ctx: reset %0d at cycle %0d: context %0d has %0d jobs fetched, %0d records issued, %0d answered, %0d collected",
               point, cycle - ctx_start_cycle, c, fetched, issued, answered,
               ctx_collected[c].size());
    end
  endtask

  // Reset, then read a page in the first cycle after the release
  task automatic ctx_reset_page_read(int page);
    logic [31:0] data;
    logic [ 1:0] resp;
    rst_n <= 0;
    clocks(rng.range(8, 40));
    axil.max_delay = 0;
    fork
      axil.read(offset("STATUS") + PAGE_BYTES * page, data, resp);
      begin
        clocks(1);
        rst_n <= 1;
      end
    join
    axil.max_delay = 3;
    attr_expected  = vmd_header_value("ATTR_RESET");
    check(!axil.lost && resp == OKAY && data == STATUS_IDLE,
          $sformatf("page %0d STATUS read in the first cycle after reset gave %h, response %0d",
                    page, data, resp));
  endtask

  // Slot spans and start latencies of the rate cases
  task automatic ctx_report_rates();
    foreach (slot_first[s]) begin
      longint unsigned span;
      if (!slot_last.exists(s)) continue;
      span = slot_last[s] - slot_first[s];
      $display("ctx: slot %0d spans %0d cycles from its first descriptor fetch to its last write response",
               s, span);
      if (slot_limit != 0 && s != ref_slot)
        check(span <= slot_limit, $sformatf("slot %0d spans %0d cycles, above %0d", s, span,
                                             slot_limit));
      if (slot_ratio_tenths != 0 && s != ref_slot && slot_last.exists(ref_slot)) begin
        longint unsigned reference;
        reference = slot_last[ref_slot] - slot_first[ref_slot];
        $display("ctx: slot %0d takes %0.2f percent more than slot %0d", s,
                 100.0 * (real'(span) - real'(reference)) / real'(reference), ref_slot);
        check(span * 1000 <= reference * (1000 + slot_ratio_tenths),
              $sformatf("slot %0d spans %0d cycles, more than %0d.%0d percent above %0d", s, span,
                        slot_ratio_tenths / 10, slot_ratio_tenths % 10, reference));
      end
    end
    if (latency_ctx >= 0)
      foreach (job_ctx[g]) begin
        if (job_ctx[g] != latency_ctx) continue;
        if (!job_first_sample.exists(g) || !job_doorbell.exists(g)) begin
          fail($sformatf("job %0d has no doorbell or no sample read", g));
          continue;
        end
        $display("ctx: job %0d of context %0d starts %0d cycles after its doorbell", g,
                 latency_ctx, job_first_sample[g] - job_doorbell[g]);
        check(job_first_sample[g] - job_doorbell[g] <= latency_limit,
              $sformatf("job %0d starts %0d cycles after its doorbell, above %0d", g,
                        job_first_sample[g] - job_doorbell[g], latency_limit));
      end
  endtask

  // Per-page registers and their reset values
  string ctx_reset_names[] = '{
      "CTRL", "STATUS", "DESC_BASE_LO", "DESC_BASE_HI", "DESC_SIZE", "DESC_PROD", "DESC_CONS",
      "CPL_BASE_LO", "CPL_BASE_HI", "CPL_SIZE", "CPL_PROD", "CPL_CONS", "IRQ_STATUS",
      "IRQ_ENABLE", "LAST_TAG", "LAST_STATUS", "CNT_JOBS", "CNT_DESC_INV", "CNT_READ_ERR",
      "CNT_WRITE_ERR", "CNT_ABORTED", "CNT_PIVOT", "CNT_CLEAR"
  };
  int ctx_reset_values[] = '{0, STATUS_IDLE, 0, 0, 1, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                             0, 0, 0};

  // Every register of every page of the case at its reset value
  task automatic ctx_check_reset_values();
    for (int c = 0; c < MAX_CONTEXTS; c++) begin
      if (!ctx_used[c]) continue;
      foreach (ctx_reset_names[i]) ctx_expect(c, ctx_reset_names[i], ctx_reset_values[i]);
      ctx_expect(c, "SLICE_PRBS", 0);
      ctx_expect(c, "WEIGHT", 1);
    end
    $display("ctx: every page of the case reads its reset values");
  endtask

  // Register pages of several contexts
  task automatic run_ctx_registers(int contexts);
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [11:0] unmapped[$];

    reset_block(rng.range(8, 40));
    $display("ctx regs: %0d pages, reset values", contexts);
    expect_register("ID", vmd_header_value("ID_VALUE"));
    expect_register("VERSION", vmd_header_value("VERSION_VALUE"));
    check(vmd_header_value("CTX_PAGE_BYTES") == PAGE_BYTES, "page size of the header");
    for (int c = 0; c < contexts; c++) begin
      foreach (ctx_reset_names[i]) ctx_expect(c, ctx_reset_names[i], ctx_reset_values[i]);
      ctx_expect(c, "SLICE_PRBS", 0);
      ctx_expect(c, "WEIGHT", 1);
    end

    $display("ctx regs: write every page, read every page back");
    for (int c = 0; c < contexts; c++) begin
      ctx_write(c, "DESC_BASE_LO", 32'h1000_0000 * (c + 1) + 32'h0123_45FF);
      ctx_write(c, "DESC_BASE_HI", 32'hA000_0000 + c);
      ctx_write(c, "CPL_BASE_LO", 32'h0000_1000 * (c + 1));
      ctx_write(c, "DESC_SIZE", c + 2);
      ctx_write(c, "CPL_SIZE", c + 3);
      ctx_write(c, "DESC_PROD", 32'h1_0001 + c);
      ctx_write(c, "IRQ_ENABLE", 32'hFFFF_FFF0 | (1 << c));
      ctx_write(c, "SLICE_PRBS", 32'hFFFF_FE00 | (16 + c));
      ctx_write(c, "WEIGHT", c + 2);
    end
    for (int c = 0; c < contexts; c++) begin
      ctx_expect(c, "DESC_BASE_LO", (32'h1000_0000 * (c + 1) + 32'h0123_45FF) & 32'hFFFF_FFC0);
      ctx_expect(c, "DESC_BASE_HI", 32'hA000_0000 + c);
      ctx_expect(c, "CPL_BASE_LO", 32'h0000_1000 * (c + 1));
      ctx_expect(c, "DESC_SIZE", c + 2);
      ctx_expect(c, "CPL_SIZE", c + 3);
      ctx_expect(c, "DESC_PROD", (1 + c) & ((1 << (c + 2)) - 1));
      ctx_expect(c, "IRQ_ENABLE", 1 << c);
      ctx_expect(c, "SLICE_PRBS", 16 + c);
      ctx_expect(c, "WEIGHT", c + 2);
    end

    $display("ctx regs: strobes, field widths and a WEIGHT of 0");
    for (int c = 0; c < contexts; c++) begin
      logic [31:0] value;
      value = 32'hAABB_CCDD;
      axil.write(offset("DESC_BASE_HI") + PAGE_BYTES * c, value, 4'b0101, resp);
      check(resp == OKAY, $sformatf("strobed write to context %0d answered %0d", c, resp));
      ctx_expect(c, "DESC_BASE_HI", 32'hA0BB_00DD);
      ctx_write(c, "SLICE_PRBS", 32'hFFFF_FFFF);
      ctx_expect(c, "SLICE_PRBS", 32'h1FF);
      ctx_write(c, "WEIGHT", 0);
      ctx_expect(c, "WEIGHT", c + 2);
      ctx_write(c, "WEIGHT", 32'hFFFF_FFFF);
      ctx_expect(c, "WEIGHT", 15);
      ctx_write(c, "SLICE_PRBS", 0);
      ctx_write(c, "WEIGHT", 1);
      ctx_write(c, "DESC_PROD", 0);
    end

    $display("ctx regs: global registers in page 0 only, unmapped offsets and pages");
    for (int c = 1; c < contexts; c++) begin
      unmapped.push_back(PAGE_BYTES * c + offset("ID"));
      unmapped.push_back(PAGE_BYTES * c + offset("VERSION"));
      unmapped.push_back(PAGE_BYTES * c + offset("AXI_ATTR"));
    end
    for (int c = 0; c < contexts; c++) begin
      unmapped.push_back(PAGE_BYTES * c + 12'h070);
      unmapped.push_back(PAGE_BYTES * c + 12'h0A4);
      unmapped.push_back(PAGE_BYTES * c + 12'h0FC);
    end
    if (contexts < 16) unmapped.push_back(PAGE_BYTES * contexts);
    unmapped.push_back(12'hFFC);
    foreach (unmapped[i]) begin
      axil.read(unmapped[i], data, resp);
      check(resp == SLVERR && data == 0,
            $sformatf("read of unmapped %h gave %h, %0d", unmapped[i], data, resp));
      axil.write(unmapped[i], 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == SLVERR, $sformatf("write of unmapped %h answered %0d", unmapped[i], resp));
    end
    expect_register("AXI_ATTR", vmd_header_value("ATTR_RESET"));

    $display("ctx regs: ring registers locked per context, abort while idle per context");
    for (int c = 0; c < contexts; c++) begin
      ctx_write(c, "IRQ_ENABLE", IRQ_ALL);
      ctx_write(c, "CTRL", CTRL_ENABLE);
      ctx_read(c, "DESC_BASE_LO", data);
      ctx_write(c, "DESC_BASE_LO", 32'h4000);
      ctx_expect(c, "DESC_BASE_LO", data);
      if (c + 1 < contexts) begin
        ctx_write(c + 1, "DESC_BASE_LO", 32'h8000);
        ctx_expect(c + 1, "DESC_BASE_LO", 32'h8000);
      end
      clocks(20);
      check(irq_lines == 0, $sformatf("irq lines %b with no cause", irq_lines));
      ctx_write(c, "CTRL", CTRL_ABORT);
      clocks(20);
      ctx_expect(c, "CTRL", 0);
      ctx_read(c, "STATUS", data);
      check((data & STATUS_ABORT_DONE) != 0, $sformatf(
            "context %0d's STATUS %h after an abort while idle", c, data));
      ctx_expect(c, "IRQ_STATUS", IRQ_ABORT_DONE);
      check(irq_lines == 4'(1 << c), $sformatf("irq lines %b after context %0d's abort", irq_lines,
                                                c));
      for (int other = 0; other < contexts; other++)
        if (other != c) ctx_expect(other, "IRQ_STATUS", 0);
      ctx_write(c, "IRQ_STATUS", IRQ_ABORT_DONE);
      clocks(4);
      check(irq_lines == 0, $sformatf("irq lines %b after the clear", irq_lines));
      ctx_write(c, "CTRL", CTRL_ENABLE);
      ctx_read(c, "STATUS", data);
      check((data & STATUS_ABORT_DONE) == 0, "ENABLE clears STATUS.ABORT_DONE");
      ctx_write(c, "CTRL", 0);
      ctx_expect(c, "CNT_JOBS", 0);
    end
  endtask

  // Pass monitor: every pass and job start at the sequencer, the abort and flush
  // around them, and the first channel read of each job
  localparam int PASS_TYPES = 5;
  string           pass_names           [PASS_TYPES] = '{"GRAM", "FILTER", "RE", "MF", "ITER"};
  int              pass_log = 0;
  int              pass_in_flight       [PASS_TYPES];
  int              pass_order           [$];
  string           reference_event      [longint unsigned];
  longint unsigned job_chan_base        [$];
  bit              chan_logged          [int];
  bit              wb_logged            [string];
  int              sample_reads         [int];
  longint unsigned abort_write_cycle = 0;
  bit              abort_was_high = 0;
  int              abort_rises = 0;
  int              passes_in_abort = 0;
  int              starts_in_abort = 0;

  function automatic longint unsigned monitor_base();
    return ctx_mode ? ctx_start_cycle : doorbell_cycle;
  endfunction

  function automatic void log_event(string kind, string detail = "");
    if (pass_log != 0)
      $fdisplay(pass_log, "%s %0d%s", kind, cycle - monitor_base(), detail);
  endfunction

  // Read the events of a reference run of the same case and seed
  task automatic read_pass_reference(string path);
    string           lines[$];
    string           kind;
    longint unsigned at;

    read_lines(path, 0, lines);
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "%s %d", kind, at) != 2) begin
        fail($sformatf("%s: cannot parse '%s'", path, lines[i]));
        continue;
      end
      if (reference_event.exists(at)) reference_event[at] = {reference_event[at], ",", kind};
      else reference_event[at] = kind;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (pass_in_flight[t]) pass_in_flight[t] = 0;
      pass_order.delete();
      abort_was_high = 0;
    end else begin
      int    kind;
      string flight;

      // Passes in flight by type, from acceptance to pass_done, which comes in acceptance order
      kind = int'(dut.u_array_seq.pass_type);
      if (dut.u_array_seq.pass_valid && dut.u_array_seq.pass_ready && kind < PASS_TYPES) begin
        pass_in_flight[kind]++;
        pass_order.push_back(kind);
        log_event(pass_names[kind]);
        if (dut.u_array_seq.abort || dut.u_array_seq.flush) begin
          passes_in_abort++;
          fail($sformatf("%s pass accepted with abort %0d and flush %0d", pass_names[kind],
                         dut.u_array_seq.abort, dut.u_array_seq.flush));
        end
      end
      if (dut.u_array_seq.pass_done_valid && pass_order.size() != 0)
        pass_in_flight[pass_order.pop_front()]--;
      if (dut.u_array_seq.job_start_valid && dut.u_array_seq.job_start_ready) begin
        log_event("START");
        if (dut.u_array_seq.abort) begin
          starts_in_abort++;
          fail("job start accepted with abort high");
        end
      end

      // The first cycle of every abort, with what the sequencer presents then
      flight = "";
      foreach (pass_in_flight[t])
        if (pass_in_flight[t] > 0)
          flight = {flight, $sformatf(" %s %0d", pass_names[t], pass_in_flight[t])};
      if (dut.u_array_seq.abort && !abort_was_high) begin
        abort_rises++;
        $display("monitor: abort rose at cycle %0d, %0d cycles after the CTRL write started", cycle -
                 monitor_base(), cycle - abort_write_cycle);
        $display("monitor: pass presented %s, in flight:%s", dut.u_array_seq.pass_valid ?
                 pass_names[int'(dut.u_array_seq.pass_type) % PASS_TYPES] : "none",
                 flight == "" ? " none" : flight);
        if (reference_event.exists(cycle - monitor_base()))
          $display("monitor: in this cycle the reference run had %s",
                   reference_event[cycle-monitor_base()]);
        else $display("monitor: in this cycle the reference run had nothing");
      end
      if (dut.u_array_seq.flush)
        $display("monitor: flush at cycle %0d, pass presented %s, in flight:%s", cycle -
                 monitor_base(), dut.u_array_seq.pass_valid ?
                 pass_names[int'(dut.u_array_seq.pass_type) % PASS_TYPES] : "none",
                 flight == "" ? " none" : flight);
      abort_was_high = dut.u_array_seq.abort;

      // The first channel read of each job, and each slice's first write burst
      if (m_axi_arvalid && m_axi_arready && !ctx_mode)
        foreach (job_chan_base[j])
          if (m_axi_araddr == job_chan_base[j] && !chan_logged.exists(j)) begin
            chan_logged[j] = 1;
            log_event("CHAN", $sformatf(" %0d", j));
          end
      if (m_axi_arvalid && m_axi_arready && ctx_mode) begin
        int g;
        g = sample_job_of(m_axi_araddr);
        if (g >= 0) sample_reads[g] = sample_reads.exists(g) ? sample_reads[g] + 1 : 1;
      end
      if (m_axi_arvalid && m_axi_arready && ctx_mode)
        foreach (job_ctx[g])
          if (job_channel_bytes[g] != 0 && m_axi_araddr == job_channel_base[g] &&
              !chan_logged.exists(g)) begin
            chan_logged[g] = 1;
            log_event("CHAN", $sformatf(" %0d", g));
          end
      if (m_axi_awvalid && m_axi_awready && ctx_mode) begin
        int r;
        r = ctx_region_of(m_axi_awaddr);
        if (r >= 0 && ctx_region_owner[r] >= 0) begin
          string key;
          key = $sformatf(" %0d %0d", ctx_region_owner[r],
                          slice_of_write(ctx_region_owner[r], m_axi_awaddr));
          if (!wb_logged.exists(key)) begin
            wb_logged[key] = 1;
            log_event("WB", key);
          end
        end
      end
    end
  end

  initial begin
    string test;
    string reset_kind;
    int    abort_outstanding;

    test = "case";
    reset_kind = "";
    abort_outstanding = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("reset_kind=%s", reset_kind));
    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("abort_outstanding=%d", abort_outstanding));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("inject_kind=%s", inject_kind));
    void'($value$plusargs("inject_job=%d", inject_job));
    void'($value$plusargs("inject_offset=%h", inject_offset));
    void'($value$plusargs("inject_resp=%d", inject_resp));
    void'($value$plusargs("ring_start=%d", ring_start));
    void'($value$plusargs("cpl_log2=%d", cpl_log2_override));
    void'($value$plusargs("cpl_hold=%d", cpl_hold));
    void'($value$plusargs("abort_at_record=%d", abort_at_record));
    void'($value$plusargs("abort_at_cycle=%d", abort_at_cycle));
    void'($value$plusargs("abort_at_filter=%d", abort_at_filter));
    void'($value$plusargs("filter_iter_window=%d", filter_iter_window));
    void'($value$plusargs("inject_ue=%d", inject_ue));
    void'($value$plusargs("contexts=%d", contexts_built));
    void'($value$plusargs("span_reference=%d", span_reference));
    void'($value$plusargs("span_tenths=%d", span_tenths));
    void'($value$plusargs("span_limit=%d", span_limit));
    check_partial = $test$plusargs("check_partial");
    check_abort_order = $test$plusargs("check_abort_order");
    abort_exact = $test$plusargs("abort_exact");
    ctx_resume = $test$plusargs("ctx_resume");
    void'($value$plusargs("ctx_abort_cycle=%d", ctx_abort_cycle));
    void'($value$plusargs("ctx_abort_ctx=%d", ctx_abort_ctx));
    void'($value$plusargs("window_kind=%s", window_kind));
    void'($value$plusargs("window_job=%d", window_job));
    void'($value$plusargs("window_target=%d", window_target));
    for (int point = 0; point < 8; point++) begin
      string kind;
      int    job;
      if (!$value$plusargs($sformatf("ctx_reset_kind%0d=%%s", point), kind)) break;
      if (!$value$plusargs($sformatf("ctx_reset_job%0d=%%d", point), job))
        fail($sformatf("reset point %0d names no job", point));
      reset_points.push_back(kind);
      reset_jobs.push_back(job);
    end
    begin
      string path;
      if ($value$plusargs("pass_log=%s", path)) begin
        pass_log = $fopen(path, "w");
        if (pass_log == 0) fail($sformatf("cannot write %s", path));
      end
      if ($value$plusargs("pass_reference=%s", path)) read_pass_reference(path);
    end
    rng = new(seed);
    mem.reseed(seed + 1000);
    axil.reseed(seed + 2000);
    $display("vmd_tb_top: test %s, seed %0d", test, seed);

    // Cycle watchdog; a case's setup can lengthen it
    fork
      begin
        clocks(1000);
        clocks(watchdog);
        fail($sformatf("cycle watchdog after %0d cycles", watchdog));
        $finish;
      end
    join_none

    case (test)
      "case":  run_case(reset_kind == "traffic", abort_outstanding);
      "contexts": run_contexts(reset_kind == "traffic");
      "ctx_regs": run_ctx_registers(contexts_built);
      "regs":  run_registers();
      "reset": begin
        if (reset_kind == "traffic") run_case(1, 0);
        else run_reset_alone();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if ($test$plusargs("dump")) mem.dump({out_dir, "/final.hex"});
    if (pass_log != 0) $fclose(pass_log);
    if (abort_rises != 0 || passes_in_abort != 0 || starts_in_abort != 0)
      $display("monitor: %0d aborts, %0d passes accepted in abort or flush, %0d job starts in abort",
               abort_rises, passes_in_abort, starts_in_abort);
    if (failures == 0) $display("PASS: %s %s, seed %0d", test, case_dir, seed);
    else $display("FAIL: %0d checks failed", failures);
    $finish;
  end

endmodule
