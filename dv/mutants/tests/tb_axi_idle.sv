// Write master idle flag around completion records

`include "vmd_defs.vh"

module tb_axi_idle;

  localparam UE_BYTES_W = 11;
  localparam STAGE_AW = 6;
  localparam CMD_W = 2 + `VMD_SLOT_W + 64 + 52 + UE_BYTES_W + STAGE_AW;
  localparam RECORDS = 20;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg rst_n = 1'b0;
  reg cpl_valid = 1'b0;
  reg [`VMD_AXI_ADDR_W-1:0] cpl_addr = 0;
  reg [`VMD_AXI_DATA_W-1:0] cpl_data = 0;
  reg m_axi_awready = 1'b0;
  reg m_axi_wready = 1'b0;
  reg m_axi_bvalid = 1'b0;

  wire cmd_ready;
  wire payload_pop;
  wire stage_rd_en;
  wire [STAGE_AW-1:0] stage_rd_addr;
  wire release_valid;
  wire [4:0] release_beats;
  wire cpl_ready;
  wire cpl_done_valid;
  wire cpl_done_err;
  wire wr_job_done_valid;
  wire [`VMD_SLOT_W-1:0] wr_job_done_slot;
  wire wr_job_done_err;
  wire [1:0] wr_job_err_resp;
  wire [`VMD_AXI_ADDR_W-1:0] wr_job_err_addr;
  wire [31:0] wr_job_llr_bytes;
  wire [`VMD_AXI_ID_W-1:0] m_axi_awid;
  wire [`VMD_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [`VMD_AXI_LEN_W-1:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [`VMD_AXI_DATA_W-1:0] m_axi_wdata;
  wire [`VMD_AXI_STRB_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire idle;

  vmd_wr_axi #(
      .UE_BYTES_W(UE_BYTES_W),
      .STAGE_AW  (STAGE_AW)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (1'b0),
      .abort            (1'b0),
      .job_cancel       ({`VMD_SLOTS{1'b0}}),
      .ports_ready      (1'b1),
      .awcache          (4'd3),
      .awprot           (3'd0),
      .cmd_valid        (1'b0),
      .cmd_ready        (cmd_ready),
      .cmd_data         ({CMD_W{1'b0}}),
      .payload_data     (256'd0),
      .payload_pop      (payload_pop),
      .stage_rd_en      (stage_rd_en),
      .stage_rd_addr    (stage_rd_addr),
      .stage_rd_data    ({`VMD_AXI_DATA_W{1'b0}}),
      .release_valid    (release_valid),
      .release_beats    (release_beats),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_addr         (cpl_addr),
      .cpl_data         (cpl_data),
      .cpl_done_valid   (cpl_done_valid),
      .cpl_done_err     (cpl_done_err),
      .wr_job_done_valid(wr_job_done_valid),
      .wr_job_done_slot (wr_job_done_slot),
      .wr_job_done_err  (wr_job_done_err),
      .wr_job_err_resp  (wr_job_err_resp),
      .wr_job_err_addr  (wr_job_err_addr),
      .wr_job_llr_bytes (wr_job_llr_bytes),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        ({`VMD_AXI_ID_W{1'b0}}),
      .m_axi_bresp      (2'b00),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .idle             (idle)
  );

  // Answer as a slave with random ready and one response after each last beat
  integer bursts = 0;
  integer lasts = 0;
  integer responses = 0;
  integer response_wait = 0;

  always @(posedge clk) begin
    m_axi_awready <= $urandom_range(0, 2) != 0;
    m_axi_wready  <= $urandom_range(0, 2) != 0;
    if (m_axi_awvalid && m_axi_awready) bursts = bursts + 1;
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) lasts = lasts + 1;
    if (m_axi_bvalid && m_axi_bready) begin
      m_axi_bvalid <= 1'b0;
      responses = responses + 1;
    end else if (!m_axi_bvalid && responses < bursts && responses < lasts) begin
      if (response_wait == 0) response_wait = $urandom_range(1, 12);
      response_wait = response_wait - 1;
      if (response_wait == 0) m_axi_bvalid <= 1'b1;
    end
  end

  // Check idle from each accepted record to its response
  integer errors = 0;
  integer busy_cycles = 0;
  integer done_count = 0;
  reg record_open = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (record_open && idle) begin
        errors = errors + 1;
        if (errors <= 5) $display("FAIL: idle set at %0t with a completion record in flight", $time);
      end
      if (record_open) busy_cycles = busy_cycles + 1;
      if (m_axi_bvalid && m_axi_bready) record_open = 1'b0;
      if (cpl_done_valid) done_count = done_count + 1;
      if (cpl_valid && cpl_ready) record_open = 1'b1;
    end
  end

  integer record;
  integer seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    for (record = 0; record < RECORDS; record = record + 1) begin
      cpl_valid <= 1'b1;
      cpl_addr  <= {$urandom, $urandom_range(0, 63), 6'd0};
      cpl_data  <= {16{$urandom}};
      @(posedge clk);
      while (!cpl_ready) @(posedge clk);
      cpl_valid <= 1'b0;
      while (record_open || !idle || done_count <= record) @(posedge clk);
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    $display("%0d completion records, %0d done, %0d cycles in flight checked", RECORDS, done_count,
             busy_cycles);
    if (done_count != RECORDS) begin
      $display("FAIL: %0d of %0d completion records finished", done_count, RECORDS);
      errors = errors + 1;
    end
    if (errors == 0) $display("write master idle around completion records: all checks passed");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
