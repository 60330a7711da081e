// Gate-level testbench

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_gate;

  localparam MEM_BEATS_LOG2 = 15;
  localparam MEM_BEATS = 1 << MEM_BEATS_LOG2;
  localparam READ_LATENCY = 40;
  localparam WRITE_LATENCY = 12;
  localparam QUEUE_DEPTH = 64;
  localparam RESET_CYCLES = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = !clk;

  // Register port
  reg [`VMD_AXIL_ADDR_W-1:0] s_axil_awaddr = 0;
  reg s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  reg [`VMD_AXIL_DATA_W-1:0] s_axil_wdata = 0;
  reg s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready = 1'b0;
  reg [`VMD_AXIL_ADDR_W-1:0] s_axil_araddr = 0;
  reg s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [`VMD_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready = 1'b0;

  // Memory port
  wire [`VMD_AXI_ID_W-1:0] m_axi_arid;
  wire [`VMD_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [`VMD_AXI_LEN_W-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_arready;
  reg [`VMD_AXI_ID_W-1:0] m_axi_rid = 0;
  reg [`VMD_AXI_DATA_W-1:0] m_axi_rdata = 0;
  reg m_axi_rlast = 1'b0;
  reg m_axi_rvalid = 1'b0;
  wire m_axi_rready;
  wire [`VMD_AXI_ID_W-1:0] m_axi_awid;
  wire [`VMD_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [`VMD_AXI_LEN_W-1:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire m_axi_awready;
  wire [`VMD_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`VMD_AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_wready;
  reg [`VMD_AXI_ID_W-1:0] m_axi_bid = 0;
  reg m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  wire irq;

  vmd_top u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hf),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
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
      .m_axi_rresp   (2'b00),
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
      .m_axi_bresp   (2'b00),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .irq           (irq)
  );

  // Cycle count and watchdog
  integer cycle = 0;
  integer max_cycles = 2000000;
  integer errors = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Check every handshake output and the interrupt once reset is released
  wire [10:0] control_outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };
  reg checking = 1'b0;
  integer unknown_cycles = 0;

  always @(negedge clk) begin
    if (checking && ^control_outputs === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles <= 5) begin
        $display("FAIL: unknown control output at cycle %0d: %b", cycle, control_outputs);
      end
    end
  end

  // Sample the block's outputs mid-cycle, so the models below see the values of the coming
  // edge whatever the order of the gate-level and behavioral events at that edge
  reg awready_s;
  reg wready_s;
  reg bvalid_s;
  reg arready_s;
  reg rvalid_s;
  reg [31:0] rdata_s;
  reg arvalid_s;
  reg [`VMD_AXI_ADDR_W-1:0] araddr_s;
  reg [`VMD_AXI_LEN_W-1:0] arlen_s;
  reg [`VMD_AXI_ID_W-1:0] arid_s;
  reg rready_s;
  reg awvalid_s;
  reg [`VMD_AXI_ADDR_W-1:0] awaddr_s;
  reg [`VMD_AXI_ID_W-1:0] awid_s;
  reg wvalid_s;
  reg [`VMD_AXI_DATA_W-1:0] wdata_s;
  reg [`VMD_AXI_STRB_W-1:0] wstrb_s;
  reg wlast_s;
  reg bready_s;

  always @(negedge clk) begin
    awready_s <= s_axil_awready;
    wready_s  <= s_axil_wready;
    bvalid_s  <= s_axil_bvalid;
    arready_s <= s_axil_arready;
    rvalid_s  <= s_axil_rvalid;
    rdata_s   <= s_axil_rdata;
    arvalid_s <= m_axi_arvalid;
    araddr_s  <= m_axi_araddr;
    arlen_s   <= m_axi_arlen;
    arid_s    <= m_axi_arid;
    rready_s  <= m_axi_rready;
    awvalid_s <= m_axi_awvalid;
    awaddr_s  <= m_axi_awaddr;
    awid_s    <= m_axi_awid;
    wvalid_s  <= m_axi_wvalid;
    wdata_s   <= m_axi_wdata;
    wstrb_s   <= m_axi_wstrb;
    wlast_s   <= m_axi_wlast;
    bready_s  <= m_axi_bready;
  end

  // Memory image, one beat per entry
  reg [`VMD_AXI_DATA_W-1:0] mem[0:MEM_BEATS-1];
  reg [MEM_BEATS-1:0] written;

  function [MEM_BEATS_LOG2-1:0] beat_index;
    input [`VMD_AXI_ADDR_W-1:0] address;
    begin
      beat_index = address[MEM_BEATS_LOG2+5:6];
    end
  endfunction

  // Read bursts: accept while the queue has room, return after the latency
  reg [`VMD_AXI_ADDR_W-1:0] ar_addr_q[0:QUEUE_DEPTH-1];
  reg [`VMD_AXI_LEN_W-1:0] ar_len_q[0:QUEUE_DEPTH-1];
  reg [`VMD_AXI_ID_W-1:0] ar_id_q[0:QUEUE_DEPTH-1];
  integer ar_due_q[0:QUEUE_DEPTH-1];
  integer ar_head = 0;
  integer ar_tail = 0;
  integer r_beat = 0;

  reg arready_reg = 1'b0;
  assign m_axi_arready = arready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_head = 0;
      ar_tail = 0;
      r_beat = 0;
      m_axi_rvalid <= 1'b0;
      arready_reg  <= 1'b0;
    end else begin
      if (m_axi_rvalid && rready_s) begin
        if (m_axi_rlast) begin
          ar_head = ar_head + 1;
          r_beat  = 0;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if (arvalid_s && arready_reg) begin
        ar_addr_q[ar_tail%QUEUE_DEPTH] = araddr_s;
        ar_len_q[ar_tail%QUEUE_DEPTH] = arlen_s;
        ar_id_q[ar_tail%QUEUE_DEPTH] = arid_s;
        ar_due_q[ar_tail%QUEUE_DEPTH] = cycle + READ_LATENCY;
        ar_tail = ar_tail + 1;
      end
      arready_reg <= (ar_tail - ar_head) < QUEUE_DEPTH;
      if (ar_head != ar_tail && ar_due_q[ar_head%QUEUE_DEPTH] <= cycle) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= ar_id_q[ar_head%QUEUE_DEPTH];
        m_axi_rdata  <= mem[beat_index(ar_addr_q[ar_head%QUEUE_DEPTH])+r_beat];
        m_axi_rlast  <= r_beat == ar_len_q[ar_head%QUEUE_DEPTH];
      end else begin
        m_axi_rvalid <= 1'b0;
      end
    end
  end

  // Write bursts: data beats follow their address in order, a response after the latency
  reg [`VMD_AXI_ADDR_W-1:0] aw_addr_q[0:QUEUE_DEPTH-1];
  reg [`VMD_AXI_ID_W-1:0] aw_id_q[0:QUEUE_DEPTH-1];
  reg [`VMD_AXI_ID_W-1:0] b_id_q[0:QUEUE_DEPTH-1];
  integer b_due_q[0:QUEUE_DEPTH-1];
  integer aw_head = 0;
  integer aw_tail = 0;
  integer b_head = 0;
  integer b_tail = 0;
  integer w_beat = 0;
  integer lane;
  reg [MEM_BEATS_LOG2-1:0] w_index;

  reg awready_reg = 1'b0;
  reg wready_reg = 1'b0;
  assign m_axi_awready = awready_reg;
  assign m_axi_wready  = wready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head = 0;
      aw_tail = 0;
      b_head = 0;
      b_tail = 0;
      w_beat = 0;
      m_axi_bvalid <= 1'b0;
      awready_reg  <= 1'b0;
      wready_reg   <= 1'b0;
    end else begin
      if (m_axi_bvalid && bready_s) begin
        b_head = b_head + 1;
      end
      if (wvalid_s && wready_reg) begin
        w_index = beat_index(aw_addr_q[aw_head%QUEUE_DEPTH]) + w_beat;
        for (lane = 0; lane < `VMD_AXI_STRB_W; lane = lane + 1) begin
          if (wstrb_s[lane]) begin
            mem[w_index][8*lane+:8] = wdata_s[8*lane+:8];
          end
        end
        written[w_index] = 1'b1;
        if (wlast_s) begin
          b_id_q[b_tail%QUEUE_DEPTH] = aw_id_q[aw_head%QUEUE_DEPTH];
          b_due_q[b_tail%QUEUE_DEPTH] = cycle + WRITE_LATENCY;
          b_tail = b_tail + 1;
          aw_head = aw_head + 1;
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      if (awvalid_s && awready_reg) begin
        aw_addr_q[aw_tail%QUEUE_DEPTH] = awaddr_s;
        aw_id_q[aw_tail%QUEUE_DEPTH] = awid_s;
        aw_tail = aw_tail + 1;
      end
      awready_reg <= (aw_tail - aw_head) < QUEUE_DEPTH;
      wready_reg  <= aw_head != aw_tail;
      m_axi_bvalid <= b_head != b_tail && b_due_q[b_head%QUEUE_DEPTH] <= cycle;
      m_axi_bid    <= b_id_q[b_head%QUEUE_DEPTH];
    end
  end

  // Register accesses
  task write_register;
    input [`VMD_AXIL_ADDR_W-1:0] address;
    input [31:0] data;
    begin
      @(posedge clk);
      s_axil_awaddr  <= address;
      s_axil_awvalid <= 1'b1;
      s_axil_wdata   <= data;
      s_axil_wvalid  <= 1'b1;
      s_axil_bready  <= 1'b1;
      @(posedge clk);
      while (s_axil_awvalid || s_axil_wvalid) begin
        if (awready_s) s_axil_awvalid <= 1'b0;
        if (wready_s) s_axil_wvalid <= 1'b0;
        @(posedge clk);
      end
      while (!bvalid_s) @(posedge clk);
      s_axil_bready <= 1'b0;
    end
  endtask

  task read_register;
    input [`VMD_AXIL_ADDR_W-1:0] address;
    output [31:0] data;
    begin
      @(posedge clk);
      s_axil_araddr  <= address;
      s_axil_arvalid <= 1'b1;
      s_axil_rready  <= 1'b1;
      @(posedge clk);
      while (!arready_s) @(posedge clk);
      s_axil_arvalid <= 1'b0;
      while (!rvalid_s) @(posedge clk);
      data = rdata_s;
      s_axil_rready <= 1'b0;
    end
  endtask

  // Case setup from the plusargs
  reg [1023:0] memory_file;
  reg [1023:0] dump_file;
  reg [63:0] desc_base;
  reg [63:0] cpl_base;
  integer desc_log2;
  integer cpl_log2;
  integer jobs;
  reg [31:0] data;
  reg [31:0] produced;
  integer beat;
  integer file;

  initial begin
    if (!$value$plusargs("memory=%s", memory_file) || !$value$plusargs("dump=%s", dump_file) ||
        !$value$plusargs("desc_base=%h", desc_base) || !$value$plusargs("cpl_base=%h", cpl_base) ||
        !$value$plusargs("desc_log2=%d", desc_log2) || !$value$plusargs("cpl_log2=%d", cpl_log2) ||
        !$value$plusargs("jobs=%d", jobs)) begin
      $display("FAIL: missing plusarg");
      $finish;
    end
    if ($value$plusargs("max_cycles=%d", max_cycles)) begin
      $display("gate: watchdog at %0d cycles", max_cycles);
    end

    // Load the image
    for (beat = 0; beat < MEM_BEATS; beat = beat + 1) begin
      mem[beat] = {`VMD_AXI_DATA_W{1'b0}};
    end
    written = {MEM_BEATS{1'b0}};
    $readmemh(memory_file, mem);

    // Reset from an unknown state, then check the control outputs from here on
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    checking = 1'b1;
    repeat (8) @(posedge clk);
    $display("gate: reset released, control outputs %b at cycle %0d", control_outputs, cycle);
    read_register(`VMD_REG_ID, data);
    $display("gate: ID reads %h", data);
    if (^data === 1'bx) begin
      $display("FAIL: ID read is unknown");
      errors = errors + 1;
    end

    // Program the rings and ring the doorbell
    write_register(`VMD_REG_DESC_BASE_LO, desc_base[31:0]);
    write_register(`VMD_REG_DESC_BASE_HI, desc_base[63:32]);
    write_register(`VMD_REG_DESC_SIZE, desc_log2);
    write_register(`VMD_REG_CPL_BASE_LO, cpl_base[31:0]);
    write_register(`VMD_REG_CPL_BASE_HI, cpl_base[63:32]);
    write_register(`VMD_REG_CPL_SIZE, cpl_log2);
    write_register(`VMD_REG_IRQ_ENABLE, {`VMD_IRQ_W{1'b1}});
    write_register(`VMD_REG_CTRL, 32'd1 << `VMD_CTRL_ENABLE);
    write_register(`VMD_REG_DESC_PROD, jobs);
    $display("gate: doorbell for %0d jobs at cycle %0d", jobs, cycle);

    // Collect completions on the interrupt
    produced = 0;
    while (produced != jobs) begin
      while (!irq) @(posedge clk);
      read_register(`VMD_REG_IRQ_STATUS, data);
      write_register(`VMD_REG_IRQ_STATUS, data);
      read_register(`VMD_REG_CPL_PROD, produced);
      write_register(`VMD_REG_CPL_CONS, produced);
      $display("gate: %0d completion records at cycle %0d", produced, cycle);
    end
    repeat (20) @(posedge clk);

    // Write out every beat the block wrote
    file = $fopen(dump_file, "w");
    for (beat = 0; beat < MEM_BEATS; beat = beat + 1) begin
      if (written[beat]) begin
        $fwrite(file, "%0h %h\n", beat, mem[beat]);
      end
    end
    $fclose(file);
    if (unknown_cycles != 0) begin
      $display("FAIL: control outputs unknown in %0d cycles", unknown_cycles);
      errors = errors + 1;
    end
    $display("gate: finished at cycle %0d with %0d errors", cycle, errors);
    $finish;
  end

endmodule
