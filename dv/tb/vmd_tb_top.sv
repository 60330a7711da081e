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
  logic         irq;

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
      .irq           (irq)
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
          m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready || irq);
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

  task automatic read_regions(string path);
    int              file;
    string           line;
    string           kind;
    longint unsigned base;
    longint unsigned length;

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
      if ($sscanf(
              line, "%s %h %d", kind, base, length
          ) != 3 || !(kind == "llr" || kind == "sinr" || kind == "cpl")) begin
        fail($sformatf("%s: cannot parse '%s'", path, line));
        continue;
      end
      region_kind.push_back(kind);
      region_base.push_back(base);
      region_length.push_back(length);
    end
    $fclose(file);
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

  // Compare every output region, the collected records and the bytes outside
  task automatic compare_outputs();
    beat_mask_t allowed[longint unsigned];
    int         mismatches;
    int         reported;
    int         outside;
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
      if (max_cycles != 0)
        check(cycles <= max_cycles, $sformatf("CYCLES %0d of job %0d above %0d", cycles, job,
                                              max_cycles));
    end
    check(mismatches == 0, $sformatf("%0d of %0d region bytes differ", mismatches, checked));
    check(stray_in_absent == 0, $sformatf("%0d bytes written for jobs never fetched",
                                          stray_in_absent));

    // Nothing written outside the regions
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
      write_register("CTRL", CTRL_ABORT);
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
    end
    if (last_response_cycle > doorbell_cycle) begin
      $display("case: span %0d cycles from the doorbell to the last write response, %0d per job",
               last_response_cycle - doorbell_cycle,
               (last_response_cycle - doorbell_cycle) / (jobs > 0 ? jobs : 1));
      $display("case: %0d read bursts of %0d beats, %0d write bursts of %0d beats", read_bursts,
               read_beats, write_bursts, write_beats);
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
  endtask

  // Register map at the header's offsets
  task automatic run_registers();
    logic [31:0] data;
    logic [ 1:0] resp;
    logic [11:0] unmapped_offsets[4];

    unmapped_offsets = '{12'h068, 12'h0FC, 12'h100, 12'hFFC};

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
    check_partial = $test$plusargs("check_partial");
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
      "regs":  run_registers();
      "reset": begin
        if (reset_kind == "traffic") run_case(1, 0);
        else run_reset_alone();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if ($test$plusargs("dump")) mem.dump({out_dir, "/final.hex"});
    if (failures == 0) $display("PASS: %s %s, seed %0d", test, case_dir, seed);
    else $display("FAIL: %0d checks failed", failures);
    $finish;
  end

endmodule
