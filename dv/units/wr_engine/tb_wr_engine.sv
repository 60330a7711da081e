// Write engine unit testbench

`include "vmd_defs.vh"

module tb_wr_engine;
  import vmd_tb_pkg::*;

`ifdef WR_SMALL
  localparam int BURST_BEATS = 4;
  localparam int MAX_OUTSTANDING = 4;
`else
  localparam int BURST_BEATS = 16;
  localparam int MAX_OUTSTANDING = 128;
`endif
  localparam int SLOTS = 3;
  localparam int RES = 12;
  localparam longint unsigned CPL_BASE = 64'h0000_00F0_0000_0000;

  // Job as the testbench sees it
  typedef struct {
    int              id;
    int              slot;
    int              layers;
    int              ue_of_layer[16];
    int              qm_of_ue[16];
    int              layers_of_ue[16];
    int              first_of_ue[16];
    int              ues;
    int              prb_count;
    int              first;
    int              prbs;  // 0 for the whole job
    int              block;
    int              part;
    bit              cancel;
    int              symbols;
    longint unsigned llr_base[16];
    longint unsigned sinr_base;
    int              sinr_blocks[$];
    int              expect_bytes;
    bit              inject;
    bit              whole_words;
    longint unsigned fail_addr;
    logic [1:0]      fail_resp;
  } job_t;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  // Engine ports
  logic [SLOTS*`VMD_DESC_W-1:0] job_desc = '0;
  logic        abort = 0;
  logic        flush = 0;
  logic [2:0]  job_cancel = '0;
  wire         wr_quiet;
  logic        llr_valid = 0;
  wire         llr_ready;
  logic [1:0]  llr_slot = 0;
  logic [8:0]  llr_prb_index = 0;
  logic [3:0]  llr_symbol_index = 0;
  logic [3:0]  llr_re = 0;
  logic [3:0]  llr_layer0 = 0;
  logic [3:0]  llr_layers = 0;
  logic [511:0] llr_data = '0;
  logic        llr_group_last = 0;
  logic        llr_job_end = 0;
  logic        sinr_valid = 0;
  wire         sinr_ready;
  logic [1:0]  sinr_slot = 0;
  logic [8:0]  sinr_block_index = 0;
  logic [255:0] sinr_data = '0;
  logic        cpl_valid = 0;
  wire         cpl_ready;
  logic [63:0] cpl_addr = 0;
  logic [511:0] cpl_data = '0;
  wire         cpl_done_valid;
  wire         cpl_done_err;
  wire         wr_job_done_valid;
  wire [1:0]   wr_job_done_slot;
  wire         wr_job_done_err;
  wire [1:0]   wr_job_err_resp;
  wire [63:0]  wr_job_err_addr;
  wire [31:0]  wr_job_llr_bytes;
  wire         wr_resp_valid;
  wire [1:0]   wr_resp_slot;
  wire         wr_resp_err;
  wire [1:0]   wr_resp_code;
  wire [63:0]  wr_resp_addr;
  wire [95:0]  wr_llr_bytes;

  wire [3:0]   awid;
  wire [63:0]  awaddr;
  wire [7:0]   awlen;
  wire [2:0]   awsize;
  wire [1:0]   awburst;
  wire         awlock;
  wire [3:0]   awcache;
  wire [2:0]   awprot;
  wire         awvalid;
  wire         awready;
  wire [511:0] wdata;
  wire [63:0]  wstrb;
  wire         wlast;
  wire         wvalid;
  wire         wready;
  wire [3:0]   bid;
  wire [1:0]   bresp;
  wire         bvalid;
  wire         bready;
  wire         arready;
  wire [3:0]   rid;
  wire [511:0] rdata;
  wire [1:0]   rresp;
  wire         rlast;
  wire         rvalid;

  vmd_wr_engine #(
      .BURST_BEATS    (BURST_BEATS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_desc         (job_desc),
      .awcache          (4'h3),
      .awprot           (3'h2),
      .abort            (abort),
      .flush            (flush),
      .job_cancel       (job_cancel),
      .wr_quiet         (wr_quiet),
      .llr_valid        (llr_valid),
      .llr_ready        (llr_ready),
      .llr_slot         (llr_slot),
      .llr_prb_index    (llr_prb_index),
      .llr_symbol_index (llr_symbol_index),
      .llr_re           (llr_re),
      .llr_layer0       (llr_layer0),
      .llr_layers       (llr_layers),
      .llr_data         (llr_data),
      .llr_group_last   (llr_group_last),
      .llr_job_end      (llr_job_end),
      .sinr_valid       (sinr_valid),
      .sinr_ready       (sinr_ready),
      .sinr_slot        (sinr_slot),
      .sinr_block_index (sinr_block_index),
      .sinr_data        (sinr_data),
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
      .wr_resp_valid    (wr_resp_valid),
      .wr_resp_slot     (wr_resp_slot),
      .wr_resp_err      (wr_resp_err),
      .wr_resp_code     (wr_resp_code),
      .wr_resp_addr     (wr_resp_addr),
      .wr_llr_bytes     (wr_llr_bytes),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awlock     (awlock),
      .m_axi_awcache    (awcache),
      .m_axi_awprot     (awprot),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready)
  );

  vmd_axi_mem #(
      .WRITE_LATENCY(50)
  ) mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (4'd0),
      .s_axi_araddr (64'd0),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'd6),
      .s_axi_arburst(2'b01),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (1'b1),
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

  // Test state
  random_source rng;
  string        test_name;
  int           seed = 1;
  int           watchdog = 1000000;
  int           errors = 0;
  longint unsigned cycle = 0;
  int           llr_gap = 20;
  bit           full_words = 0;
  byte unsigned expected[longint unsigned];
  int           owner[longint unsigned];
  bit           partial_job[int];
  job_t         done_queue[$];
  int           jobs_completed = 0;
  int           cpl_count = 0;
  int           cpl_inflight = 0;
  bit           slot_busy[SLOTS+1];
  bit           sinr_done[int];
  bit           responder_on = 1;
  longint unsigned w_beats = 0;
  longint unsigned first_w = 0;
  longint unsigned last_w = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && wvalid && wready && !dut.u_axi.cpl_busy_reg) begin
      if (w_beats == 0) first_w = cycle;
      last_w = cycle;
      w_beats++;
    end
  end

  // Optional trace of the write channels
  bit trace = 0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (awvalid && awready) $display("%0d AW %h len %0d", cycle, awaddr, awlen);
      if (wvalid && wready) $display("%0d W strb %h last %0d", cycle, wstrb, wlast);
      if (bvalid && bready) $display("%0d B %0d", cycle, bresp);
      if (llr_valid && llr_ready) $display("%0d LLR slot %0d p %0d d %0d re %0d l0 %0d n %0d gl %0d end %0d",
          cycle, llr_slot, llr_prb_index, llr_symbol_index, llr_re, llr_layer0, llr_layers, llr_group_last, llr_job_end);
    end
  end

  // Events the random tests must reach
  int spill_writes = 0;
  int page_splits = 0;
  int markers = 0;
  int max_outstanding = 0;
  int sinr_two_beats = 0;
  int cancel_drops = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_stage.double_push_lane != 0) spill_writes++;
      if (dut.u_axi.marker_push) markers++;
      if (dut.u_axi.drop_go && job_cancel[dut.u_axi.cur_slot_reg]) cancel_drops++;
      if (dut.u_axi.burst_go && !dut.u_axi.burst_last && dut.u_axi.beats != BURST_BEATS) page_splits++;
      if (dut.u_axi.burst_go && dut.u_axi.cur_kind_reg == 2'd1 && dut.u_axi.cur_total_reg == 2)
        sinr_two_beats++;
      if (dut.u_axi_wr_checker.outstanding > max_outstanding)
        max_outstanding = dut.u_axi_wr_checker.outstanding;
    end
  end

  // Bus reference: LLR bytes of each job in bursts answered OKAY, taken from the AXI channels
  typedef struct {
    longint unsigned address;
    int              beats;
    int              job;
    int              llr_bytes;
    longint unsigned presented;
  } bus_burst_t;

  typedef struct {
    longint unsigned address;
    logic [1:0]      code;
  } resp_t;

  resp_t           resp_expect[$];
  longint unsigned inject_addr[int];
  logic [1:0]      inject_resp[int];
  int              resp_errors = 0;
  bus_burst_t      bus_aw[$];
  bus_burst_t      bus_b[$];
  logic [63:0]     bus_w[$];
  int              bus_beat = 0;
  int              okay_bytes[int];
  longint unsigned fail_cycle[int];
  longint unsigned aw_presented = 0;
  bit              aw_was_valid = 0;

  function automatic int job_of(longint unsigned address);
    if (address < 64'h0000_0010_0000_0000 || address >= CPL_BASE) return -1;
    return int'((address - 64'h0000_0010_0000_0000) / 64'h0000_0000_0800_0000);
  endfunction

  function automatic bit llr_address(longint unsigned address);
    return job_of(address) >= 0 &&
        ((address - 64'h0000_0010_0000_0000) % 64'h0000_0000_0800_0000) < 64'h7F0_0000;
  endfunction

  always @(posedge clk) begin : bus_reference
    int              job;
    longint unsigned address;
    bus_burst_t      burst;
    if (!rst_n) begin
      bus_aw.delete();
      bus_b.delete();
      bus_w.delete();
      bus_beat = 0;
      aw_was_valid = 0;
    end else begin
      if (awvalid && !aw_was_valid) aw_presented = cycle;
      aw_was_valid = awvalid && !awready;
      if (awvalid && awready) begin
        job = job_of(awaddr);
        if (job >= 0 && fail_cycle.exists(job) && aw_presented > fail_cycle[job] + 1)
          fail($sformatf("burst at %h of job %0d issued after its failing response", awaddr, job));
        bus_aw.push_back('{address: awaddr, beats: awlen + 1, job: job, llr_bytes: 0,
                           presented: aw_presented});
      end
      // Hold W beats that run ahead of their AW, then pair them in order
      if (wvalid && wready) bus_w.push_back(wstrb);
      while (bus_aw.size() != 0 && bus_w.size() != 0) begin
        logic [63:0] strobe;
        strobe = bus_w.pop_front();
        for (int b = 0; b < 64; b++) begin
          address = ((bus_aw[0].address >> 6) + bus_beat) * 64 + b;
          if (strobe[b] && llr_address(address)) bus_aw[0].llr_bytes++;
        end
        if (bus_beat == bus_aw[0].beats - 1) begin
          bus_b.push_back(bus_aw.pop_front());
          bus_beat = 0;
        end else begin
          bus_beat++;
        end
      end
      if (bvalid && bready && bus_b.size() != 0) begin
        burst = bus_b.pop_front();
        if (burst.job >= 0) resp_expect.push_back('{address: burst.address, code: bresp});
        if (burst.job >= 0) begin
          if (bresp == `VMD_RESP_OKAY) begin
            okay_bytes[burst.job] = (okay_bytes.exists(burst.job) ? okay_bytes[burst.job] : 0) +
                burst.llr_bytes;
          end else if (!fail_cycle.exists(burst.job)) begin
            fail_cycle[burst.job] = cycle;
          end
        end
      end
    end
  end

  // Every data response is reported in order with its code and the burst's first byte, and
  // the first error of a job names the burst of its injected beat
  always @(posedge clk) begin : response_reports
    resp_t           expect_resp;
    int              job;
    if (!rst_n || flush) begin
      resp_expect.delete();
    end else if (wr_resp_valid) begin
      if (resp_expect.size() == 0) begin
        fail("data response reported with none on the bus");
      end else begin
        expect_resp = resp_expect.pop_front();
        if (wr_resp_err != expect_resp.code[1] || wr_resp_code != expect_resp.code ||
            wr_resp_addr[63:6] != expect_resp.address[63:6])
          fail($sformatf("response report err %0d code %0d at %h, the bus answered %0d for the burst at %h",
                         wr_resp_err, wr_resp_code, wr_resp_addr, expect_resp.code, expect_resp.address));
        job = job_of(wr_resp_addr);
        if (wr_resp_err && inject_addr.exists(job)) begin
          if (wr_resp_addr != inject_addr[job] || wr_resp_code != inject_resp[job])
            fail($sformatf("job %0d: first response error %0d at %h, expected %0d at %h", job,
                           wr_resp_code, wr_resp_addr, inject_resp[job], inject_addr[job]));
          else
            $display("job %0d: response error %0d reported at %h", job, wr_resp_code, wr_resp_addr);
          inject_addr.delete(job);
          resp_errors++;
        end
      end
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $display("FAIL: cycle %0d: %s", cycle, message);
  endfunction

  // LLR byte of one job, UE, group, RE, layer and bit
  function automatic byte unsigned llr_value(int id, int ue, int prb, int symbol, int re, int layer,
                                             int bit_index);
    longint unsigned h;
    h = 64'hcbf2_9ce4_8422_2325 ^ (id * 1000003 + ue * 7919 + prb * 104729 + symbol * 1299709 +
                                   re * 15485863 + layer * 32452843 + bit_index * 49979687);
    h ^= h >> 29;
    h *= 64'hbf58_476d_1ce4_e5b9;
    h ^= h >> 32;
    return h[7:0];
  endfunction

  function automatic void expect_byte(longint unsigned address, byte unsigned value, int id);
    if (expected.exists(address)) fail($sformatf("two expected bytes at %h", address));
    expected[address] = value;
    owner[address] = id;
  endfunction

  // Build a random job in a fresh address window
  function automatic job_t random_job(int id, int slot, int max_layers, int max_prbs,
                                      int max_symbols);
    job_t job;
    int   ue;
    int   modulation;
    longint unsigned window;
    job.id = id;
    job.slot = slot;
    job.layers = rng.range(1, max_layers);
    job.prb_count = rng.range(1, max_prbs);
    job.first = 0;
    job.prbs = 0;
    job.block = 1;
    job.part = 0;
    job.cancel = 0;
    job.symbols = rng.range(1, max_symbols);
    ue = 0;
    for (int l = 0; l < 16; l++) job.layers_of_ue[l] = 0;
    for (int l = 0; l < job.layers; l++) begin
      if (l > 0 && rng.chance(40)) ue++;
      job.ue_of_layer[l] = ue;
      if (job.layers_of_ue[ue] == 0) begin
        job.first_of_ue[ue] = l;
        job.qm_of_ue[ue] = 2 * rng.range(1, 4);
      end
      job.layers_of_ue[ue]++;
    end
    job.ues = ue + 1;
    window = 64'h0000_0010_0000_0000 + 64'h0000_0000_0800_0000 * id;
    for (int u = 0; u < job.ues; u++) begin
      job.llr_base[u] = window + 64'h40_0000 * u + rng.range(0, 8191);
    end
    job.sinr_base = window + 64'h7F0_0000 + rng.range(0, 4095);
    job.sinr_blocks.delete();
    for (int b = 0; b < job.prb_count; b++) if (rng.chance(50)) job.sinr_blocks.push_back(b);
    if (max_prbs > 6) begin
      // Blocks of 1, 2 or 4 PRBs, the last one short when PRB_COUNT is not a multiple
      job.block = 1 << rng.range(0, 2);
      job.sinr_blocks.delete();
      for (int b = 0; b < (job.prb_count + job.block - 1) / job.block; b++)
        if (rng.chance(50)) job.sinr_blocks.push_back(b);
    end
    job.expect_bytes = 0;
    for (int u = 0; u < job.ues; u++)
      job.expect_bytes += RES * job.layers_of_ue[u] * job.qm_of_ue[u] * job.prb_count * job.symbols;
    job.inject = 0;
    job.whole_words = 0;
    return job;
  endfunction

  // Fixed job for the rate measurement: 16 layers in equal UEs, 256QAM or a QPSK to 256QAM mix
  function automatic job_t rate_job(int id, int slot, int ues, int prbs, bit mixed = 0,
                                    int lane = 24);
    job_t job;
    longint unsigned window;
    job.id = id;
    job.slot = slot;
    job.layers = 16;
    job.prb_count = prbs;
    job.first = 0;
    job.prbs = 0;
    job.block = 1;
    job.part = 0;
    job.cancel = 0;
    job.symbols = 2;
    job.ues = ues;
    window = 64'h0000_0010_0000_0000 + 64'h0000_0000_0800_0000 * id;
    for (int l = 0; l < 16; l++) job.layers_of_ue[l] = 0;
    for (int l = 0; l < 16; l++) begin
      job.ue_of_layer[l] = l / (16 / ues);
      if (job.layers_of_ue[l/(16/ues)] == 0) job.first_of_ue[l/(16/ues)] = l;
      job.layers_of_ue[l/(16/ues)]++;
    end
    job.expect_bytes = 0;
    for (int u = 0; u < ues; u++) begin
      job.qm_of_ue[u] = mixed ? 2 * (u % 4 + 1) : 8;
      job.llr_base[u] = window + 64'h40_0000 * u + lane;
      job.expect_bytes += RES * job.layers_of_ue[u] * job.qm_of_ue[u] * prbs * job.symbols;
    end
    job.sinr_base = window + 64'h7F0_0000;
    job.sinr_blocks.delete();
    job.inject = 0;
    job.whole_words = 1;
    return job;
  endfunction

  // Write the job's descriptor fields into its slot
  task automatic load_descriptor(job_t job);
    logic [`VMD_DESC_W-1:0] desc;
    desc = '0;
    desc[`VMD_D_TAG] = job.id;
    desc[`VMD_D_ANTENNAS] = 64;
    desc[`VMD_D_LAYERS] = job.layers;
    desc[`VMD_D_PRB_COUNT] = job.prb_count;
    desc[`VMD_D_SINR_BASE] = job.sinr_base;
    for (int l = 0; l < 16; l++) begin
      desc[`VMD_D_LAYER_UE_LSB+4*l+:4] = (l < job.layers) ? job.ue_of_layer[l] : 4'hF;
      desc[`VMD_D_LAYER_MOD_LSB+4*l+:4] = (l < job.layers) ? job.qm_of_ue[job.ue_of_layer[l]] / 2 :
          4'd0;
    end
    for (int u = 0; u < 16; u++) desc[`VMD_D_LLR_BASE_LSB+64*u+:64] = job.llr_base[u];
    job_desc[`VMD_DESC_W*job.slot+:`VMD_DESC_W] = desc;
    repeat (30) @(posedge clk);
  endtask

  // Expected LLR bytes from the chunk formula
  function automatic void expect_job(job_t job);
    for (int p = 0; p < job.prb_count; p++) begin
      for (int d = 0; d < job.symbols; d++) begin
        for (int u = 0; u < job.ues; u++) begin
          int n = RES * job.layers_of_ue[u] * job.qm_of_ue[u];
          longint unsigned chunk = job.llr_base[u] + longint'(d * job.prb_count + p) * n;
          for (int k = 0; k < RES; k++)
            for (int i = 0; i < job.layers_of_ue[u]; i++)
              for (int b = 0; b < job.qm_of_ue[u]; b++)
                expect_byte(chunk + (k * job.layers_of_ue[u] + i) * job.qm_of_ue[u] + b,
                            llr_value(job.id, u, p, d, k, job.first_of_ue[u] + i, b), job.id);
        end
      end
    end
  endfunction

  // Address of the first byte of the first burst, in issue order, that meets an injected beat
  function automatic longint unsigned first_failing_burst(job_t job, longint unsigned fail_beat);
    for (int p = 0; p < job.prb_count; p++) begin
      for (int d = 0; d < job.symbols; d++) begin
        for (int u = 0; u < job.ues; u++) begin
          int n = RES * job.layers_of_ue[u] * job.qm_of_ue[u];
          longint unsigned start = job.llr_base[u] + longint'(d * job.prb_count + p) * n;
          longint unsigned stop = start + n;
          longint unsigned beat = start >> 6;
          longint unsigned burst_start = start;
          while ((beat << 6) < stop) begin
            int count = 0;
            longint unsigned first = beat;
            while ((beat << 6) < stop && count < BURST_BEATS &&
                   (count == 0 || (beat & 63) != 0)) begin
              beat++;
              count++;
            end
            if (fail_beat >= first && fail_beat < beat) return burst_start;
            burst_start = beat << 6;
          end
        end
      end
    end
    return 64'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  // Drive one LLR word, with a random gap before it
  task automatic send_word(int slot, int prb, int symbol, int re, int layer0, int layers,
                           logic [511:0] data, bit group_last, bit job_end);
    if (rng.chance(llr_gap)) repeat (rng.range(1, 3)) @(negedge clk);
    llr_valid = 1;
    llr_slot = slot;
    llr_prb_index = prb;
    llr_symbol_index = symbol;
    llr_re = re;
    llr_layer0 = layer0;
    llr_layers = layers;
    llr_data = data;
    llr_group_last = group_last;
    llr_job_end = job_end;
    while (!llr_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    llr_valid = 0;
    llr_data = {16{32'hDEAD_BEEF}};
  endtask

  // Demapper model: groups PRB-major, words of 1 to 8 layers, job end last
  task automatic send_llr(job_t job);
    logic [511:0] data;
    @(negedge clk);
    for (int p = job.first; p < ((job.prbs != 0) ? job.first + job.prbs : job.prb_count); p++) begin
      for (int d = 0; d < job.symbols; d++) begin
        for (int k = 0; k < RES; k++) begin
          int l = 0;
          while (l < job.layers) begin
            int n = (full_words || job.whole_words) ? ((job.layers - l < 8) ? job.layers - l : 8) :
                rng.range(1, (job.layers - l < 8) ? job.layers - l : 8);
            for (int w = 0; w < 16; w++) data[32*w+:32] = rng.next();
            for (int j = 0; j < n; j++) begin
              int layer = l + j;
              int u = job.ue_of_layer[layer];
              for (int b = 0; b < job.qm_of_ue[u]; b++)
                data[8*(8*j+b)+:8] = llr_value(job.id, u, p, d, k, layer, b);
            end
            send_word(job.slot, p, d, k, l, n, data, (k == RES - 1) && (l + n == job.layers), 0);
            l += n;
          end
        end
      end
    end
    while (!sinr_done.exists(job.id * 64 + job.part)) @(negedge clk);
    send_word(job.slot, 0, 0, 0, 0, 1, '0, 0, 1);
  endtask

  // SINR records of a job
  task automatic send_sinr(job_t job);
    foreach (job.sinr_blocks[i]) begin
      logic [255:0] data;
      int block = job.sinr_blocks[i];
      for (int w = 0; w < 8; w++) data[32*w+:32] = rng.next();
      for (int b = 0; b < 32; b++)
        expect_byte(job.sinr_base + 32 * block + b, data[8*b+:8], job.id);
      repeat (rng.range(1, 40)) @(negedge clk);
      sinr_valid = 1;
      sinr_slot = job.slot;
      sinr_block_index = block;
      sinr_data = data;
      while (!sinr_ready) @(negedge clk);
      @(posedge clk);
      @(negedge clk);
      sinr_valid = 0;
    end
    sinr_done[job.id * 64 + job.part] = 1;
  endtask

  // Scheduler model: check job ends in order, then write the completion record
  always @(posedge clk) begin : scheduler_model
    job_t job;
    if (rst_n && wr_job_done_valid) begin
      if (done_queue.size() == 0) begin
        fail($sformatf("job end on slot %0d with no job expected", wr_job_done_slot));
      end else begin
        job = done_queue.pop_front();
        if (wr_job_done_slot != job.slot)
          fail($sformatf("job %0d ended on slot %0d, expected %0d", job.id, wr_job_done_slot, job.slot));
        if (job.cancel) begin
          if (wr_job_done_err) fail($sformatf("cancelled job %0d reports an error", job.id));
          if (wr_job_llr_bytes >= job.expect_bytes)
            fail($sformatf("cancelled job %0d reports all %0d LLR bytes", job.id, wr_job_llr_bytes));
          if (wr_job_llr_bytes != (okay_bytes.exists(job.id) ? okay_bytes[job.id] : 0))
            fail($sformatf("cancelled job %0d reports %0d LLR bytes, its OKAY bursts carried %0d", job.id,
                           wr_job_llr_bytes, okay_bytes.exists(job.id) ? okay_bytes[job.id] : 0));
        end else if (job.inject) begin
          if (!wr_job_done_err || wr_job_err_resp != job.fail_resp ||
              wr_job_err_addr != job.fail_addr)
            fail($sformatf("job %0d error report %0d %0d %h, expected 1 %0d %h", job.id,
                           wr_job_done_err, wr_job_err_resp, wr_job_err_addr, job.fail_resp,
                           job.fail_addr));
          if (wr_job_llr_bytes > job.expect_bytes)
            fail($sformatf("job %0d reports %0d LLR bytes, more than %0d", job.id,
                           wr_job_llr_bytes, job.expect_bytes));
          if (wr_job_llr_bytes != (okay_bytes.exists(job.id) ? okay_bytes[job.id] : 0))
            fail($sformatf("job %0d reports %0d LLR bytes, its OKAY bursts carried %0d", job.id,
                           wr_job_llr_bytes, okay_bytes.exists(job.id) ? okay_bytes[job.id] : 0));
        end else begin
          if (wr_job_done_err) fail($sformatf("job %0d reports an error", job.id));
          if (wr_job_llr_bytes != job.expect_bytes)
            fail($sformatf("job %0d reports %0d LLR bytes, expected %0d", job.id,
                           wr_job_llr_bytes, job.expect_bytes));
        end
        $display("job %0d done on slot %0d at cycle %0d: err %0d, %0d LLR bytes", job.id,
                 wr_job_done_slot, cycle, wr_job_done_err, wr_job_llr_bytes);
        if (responder_on) fork
          write_completion(job);
        join_none
      end
    end
  end

  task automatic write_completion(job_t job);
    logic [511:0] data;
    longint unsigned address;
    cpl_inflight++;
    @(negedge clk);
    while (cpl_valid) @(negedge clk);
    address = CPL_BASE + 64 * (cpl_count++);
    for (int w = 0; w < 16; w++) data[32*w+:32] = rng.next();
    data[31:0] = job.id;
    for (int b = 0; b < 64; b++) expect_byte(address + b, data[8*b+:8], -1);
    cpl_valid = 1;
    cpl_addr = address;
    cpl_data = data;
    while (!cpl_ready) @(negedge clk);
    @(posedge clk);
    @(negedge clk);
    cpl_valid = 0;
    while (!cpl_done_valid) @(negedge clk);
    if (cpl_done_err) fail("completion record write error");
    slot_busy[job.slot] = 0;
    jobs_completed++;
    cpl_inflight--;
  endtask

  // Run a list of jobs through the three slots
  task automatic run_jobs(job_t jobs[$]);
    foreach (jobs[i]) begin
      while (slot_busy[jobs[i].slot]) @(posedge clk);
      slot_busy[jobs[i].slot] = 1;
      load_descriptor(jobs[i]);
      if (jobs[i].first == 0) expect_job(jobs[i]);
      if (jobs[i].inject) begin
        inject_addr[jobs[i].id] = jobs[i].fail_addr;
        inject_resp[jobs[i].id] = jobs[i].fail_resp;
      end
      done_queue.push_back(jobs[i]);
      fork
        send_sinr(jobs[i]);
      join_none
      send_llr(jobs[i]);
    end
  endtask

  task automatic wait_completed(int count, int limit);
    int waited = 0;
    while (jobs_completed < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (jobs_completed < count) fail($sformatf("watchdog: %0d of %0d jobs completed", jobs_completed, count));
  endtask

  // Every byte written must be expected, and every expected byte of a clean job written
  task automatic check_memory(bit require_all);
    int checked = 0;
    foreach (mem.written[index]) begin
      for (int b = 0; b < 64; b++) begin
        if (mem.written[index][b]) begin
          longint unsigned address = (index << 6) + b;
          if (!expected.exists(address)) begin
            fail($sformatf("unexpected write at %h", address));
          end else if (mem.image.get_byte(address) != expected[address]) begin
            fail($sformatf("byte at %h is %h, expected %h", address, mem.image.get_byte(address),
                           expected[address]));
          end
        end
      end
    end
    foreach (expected[address]) begin
      if (require_all && !partial_job.exists(owner[address]) && !mem.byte_written(address))
        fail($sformatf("byte at %h of job %0d not written", address, owner[address]));
      checked++;
    end
    $display("memory check: %0d expected bytes, %0d errors so far", checked, errors);
  endtask

  task automatic reset_engine(int cycles);
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
  endtask

  // Tests
  task automatic test_random(int jobs_count, int backpressure);
    job_t jobs[$];
    job_t spill;
    mem.set_backpressure(backpressure);
    for (int i = 0; i < jobs_count; i++) jobs.push_back(random_job(i, i % SLOTS, 16, 6, 3));

    // One UE of five 256QAM layers in whole words ends every chunk with a spilling segment
    spill = rate_job(jobs_count, jobs_count % SLOTS, 1, 2);
    spill.layers = 5;
    spill.layers_of_ue[0] = 5;
    spill.llr_base[0] += rng.range(0, 63);
    spill.expect_bytes = RES * 5 * 8 * 2 * spill.symbols;
    jobs.push_back(spill);
    jobs_count++;
    run_jobs(jobs);
    wait_completed(jobs_count, 400000);
    repeat (100) @(posedge clk);
    check_memory(1);
  endtask

  task automatic test_errors();
    job_t jobs[$];
    mem.set_backpressure(10);
    for (int i = 0; i < 8; i++) begin
      job_t job = random_job(i, i % SLOTS, 16, 5, 3);
      if (i % 3 == 1) begin
        int u;
        int n;
        int chunk;
        longint unsigned address;

        // Fail an early chunk of a long job, so that later chunks are dropped
        job.prb_count = 6;
        job.symbols = 3;
        job.expect_bytes = 0;
        for (int v = 0; v < job.ues; v++)
          job.expect_bytes += RES * job.layers_of_ue[v] * job.qm_of_ue[v] * job.prb_count * job.symbols;
        u = rng.range(0, job.ues - 1);
        n = RES * job.layers_of_ue[u] * job.qm_of_ue[u];
        chunk = rng.range(0, 3);
        address = job.llr_base[u] + longint'(chunk) * n + rng.range(0, n - 1);
        job.inject = 1;
        job.fail_resp = rng.chance(50) ? `VMD_RESP_SLVERR : `VMD_RESP_DECERR;
        mem.inject_bresp(address, job.fail_resp);
        job.fail_addr = first_failing_burst(job, address >> 6);
        partial_job[job.id] = 1;
        $display("job %0d: %s injected at %h, first failing burst at %h", job.id,
                 job.fail_resp == `VMD_RESP_SLVERR ? "SLVERR" : "DECERR", address, job.fail_addr);
      end
      jobs.push_back(job);
    end
    run_jobs(jobs);
    wait_completed(8, 400000);
    repeat (100) @(posedge clk);
    check_memory(1);
  endtask

  // LLR bytes of a job that memory has seen written
  function automatic int llr_bytes_written(job_t job);
    int count;
    longint unsigned length;
    count = 0;
    for (int u = 0; u < job.ues; u++) begin
      length = RES * job.layers_of_ue[u] * job.qm_of_ue[u] * job.prb_count * job.symbols;
      for (longint unsigned a = job.llr_base[u]; a < job.llr_base[u] + length; a++)
        if (mem.byte_written(a)) count++;
    end
    return count;
  endfunction

  task automatic test_abort();
    job_t jobs[$];
    job_t clean[$];
    job_t dummy;
    int waited;
    mem.set_write_latency(400);
    mem.set_backpressure(20);
    for (int i = 0; i < 6; i++) begin
      jobs.push_back(random_job(i, i % SLOTS, 16, 6, 3));
      partial_job[i] = 1;
    end
    fork
      run_jobs(jobs);
    join_none
    repeat (600) @(posedge clk);
    if (dut.u_axi_wr_checker.outstanding == 0) fail("abort test started with no burst outstanding");
    $display("abort at cycle %0d with %0d bursts outstanding", cycle,
             dut.u_axi_wr_checker.outstanding);
    responder_on = 0;
    abort <= 1;

    // A completion record requested under abort is still written; slot 3 is a dummy owner
    dummy = jobs[0];
    dummy.slot = SLOTS;
    write_completion(dummy);
    waited = 0;
    while (!(wr_quiet && cpl_inflight == 0) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (!wr_quiet) fail("wr_quiet not raised under abort");
    if (dut.u_axi_wr_checker.outstanding != 0) fail("responses outstanding at wr_quiet");
    if (awvalid || wvalid) fail("AW or W valid at wr_quiet");
    $display("quiet at cycle %0d, %0d cycles after abort", cycle, waited);

    // Every unfinished job's slot counts the LLR bytes that reached memory
    foreach (done_queue[i]) begin
      int written;
      written = llr_bytes_written(done_queue[i]);
      $display("job %0d on slot %0d: %0d LLR bytes written before the abort, slot count %0d",
               done_queue[i].id, done_queue[i].slot, written,
               wr_llr_bytes[32*done_queue[i].slot+:32]);
      if (wr_llr_bytes[32*done_queue[i].slot+:32] != written)
        fail($sformatf("slot %0d counts %0d LLR bytes, %0d were written", done_queue[i].slot,
                       wr_llr_bytes[32*done_queue[i].slot+:32], written));
    end
    repeat (200) begin
      @(posedge clk);
      if (!wr_quiet || awvalid || wvalid) fail("write activity after wr_quiet");
    end
    disable fork;
    llr_valid = 0;
    sinr_valid = 0;
    cpl_valid = 0;
    @(posedge clk);
    $display("flush at cycle %0d", cycle);
    flush <= 1;
    @(posedge clk);
    flush <= 0;
    abort <= 0;
    done_queue.delete();
    for (int s = 0; s < SLOTS; s++) slot_busy[s] = 0;
    responder_on = 1;
    mem.set_write_latency(50);
    jobs_completed = 0;
    repeat (10) @(posedge clk);
    clean.push_back(random_job(20, 0, 16, 4, 2));
    clean.push_back(random_job(21, 1, 16, 4, 2));
    run_jobs(clean);
    wait_completed(2, 200000);
    repeat (100) @(posedge clk);
    check_memory(1);
  endtask

  // Cycles per 16-layer group with LLR words back to back, 24 PRBs of 2 symbols, against the
  // array's 48. The full run covers 1 to 16 UEs of 256QAM and 16 UEs of mixed modulation at byte
  // lane 24; the array run covers 16 one-layer UEs at lanes 40 and 57, where groups of 48 W beats
  // alternate with groups of 32. With a write latency given, the outstanding bursts rather than the
  // write port bound the engine, so only the array's rate is checked.
  task automatic test_rate(bit array_only);
    localparam int GROUPS = 48;
    localparam int ARRAY_GROUP_CYCLES = 48;
    job_t jobs[$];
    int ue_counts[$];
    bit mixes[$];
    int lanes[$];
    real per_group;
    longint span;
    string modulation;
    int latency;
    bit slow;
    llr_gap = 0;
    full_words = 1;
    mem.set_backpressure(0);
    slow = $value$plusargs("wr_latency=%d", latency);
    if (slow) begin
      mem.set_write_latency(latency);
      $display("write responses %0d cycles after WLAST", latency);
    end
    if (array_only) begin
      ue_counts = '{16, 16};
      mixes = '{0, 1};
      lanes = '{40, 57};
    end else begin
      ue_counts = '{1, 2, 4, 8, 16, 16};
      mixes = '{0, 0, 0, 0, 0, 1};
      lanes = '{24, 24, 24, 24, 24, 24};
    end
    foreach (ue_counts[i]) begin
      w_beats = 0;
      max_outstanding = 0;
      jobs.delete();
      jobs.push_back(rate_job(i, i % SLOTS, ue_counts[i], 24, mixes[i], lanes[i]));
      run_jobs(jobs);
      wait_completed(i + 1, 100000);
      span = last_w - first_w + 1;
      per_group = real'(span) / real'(GROUPS);
      modulation = mixes[i] ? "mixed" : "256QAM";
      $display("rate, 16 layers, %0d UEs, %s, LLR_BASE at byte lane %0d: %0d W beats in %0d cycles, %.1f cycles per group, %0d bursts outstanding at most",
               ue_counts[i], modulation, lanes[i], w_beats, span, per_group, max_outstanding);
      if (per_group > ARRAY_GROUP_CYCLES)
        fail($sformatf("%0d UEs take %.1f cycles per group, the array %0d", ue_counts[i], per_group,
                       ARRAY_GROUP_CYCLES));
      if (!slow && real'(w_beats) / real'(span) < 0.9)
        fail($sformatf("%0d UEs use the write port in %.3f of the cycles, below 0.9", ue_counts[i],
                       real'(w_beats) / real'(span)));
    end
    check_memory(1);
  endtask

  // Random backpressure on AW, W and B, changing every few hundred cycles, over random jobs and
  // jobs of 16 one-layer UEs
  task automatic test_stall();
    job_t jobs[$];
    for (int i = 0; i < 9; i++) begin
      if (i % 3 == 0) jobs.push_back(rate_job(i, i % SLOTS, 16, rng.range(2, 6), rng.chance(50),
                                              rng.range(0, 63)));
      else jobs.push_back(random_job(i, i % SLOTS, 16, 6, 3));
    end
    llr_gap = 5;
    fork
      begin
        forever begin
          mem.set_backpressure(rng.range(0, 4) * 15);
          repeat (rng.range(50, 400)) @(posedge clk);
        end
      end
    join_none
    run_jobs(jobs);
    wait_completed(9, 600000);
    disable fork;
    mem.set_backpressure(0);
    repeat (100) @(posedge clk);
    check_memory(1);
  endtask

  // A BRESP error on one UE's chunk in the middle of a group of 16 one-layer UEs, with other jobs
  // in flight on the other slots
  task automatic test_error_mid();
    job_t jobs[$];
    job_t job;
    int u;
    int n;
    int chunk;
    longint unsigned address;
    mem.set_backpressure(rng.range(0, 3) * 10);
    jobs.push_back(random_job(0, 0, 16, 4, 2));
    job = rate_job(1, 1, 16, 6, rng.chance(50), rng.range(0, 63));
    job.symbols = 3;
    job.expect_bytes = 0;
    for (int v = 0; v < job.ues; v++)
      job.expect_bytes += RES * job.qm_of_ue[v] * job.prb_count * job.symbols;
    u = rng.range(5, 10);
    n = RES * job.qm_of_ue[u];
    chunk = rng.range(2, 8);
    address = job.llr_base[u] + longint'(chunk) * n + rng.range(0, n - 1);
    job.inject = 1;
    job.fail_resp = rng.chance(50) ? `VMD_RESP_SLVERR : `VMD_RESP_DECERR;
    mem.inject_bresp(address, job.fail_resp);
    job.fail_addr = first_failing_burst(job, address >> 6);
    partial_job[job.id] = 1;
    $display("job %0d: %s injected at %h on UE %0d, first failing burst at %h", job.id,
             job.fail_resp == `VMD_RESP_SLVERR ? "SLVERR" : "DECERR", address, u, job.fail_addr);
    jobs.push_back(job);
    jobs.push_back(random_job(2, 2, 16, 4, 2));
    jobs.push_back(random_job(3, 0, 16, 4, 2));
    run_jobs(jobs);
    wait_completed(4, 400000);
    repeat (100) @(posedge clk);
    if (!fail_cycle.exists(job.id)) fail("the injected error was never answered");
    check_memory(1);
  endtask

  // Long write latency: the outstanding limit, not the memory, holds the engine back
  task automatic test_limit();
    job_t jobs[$];
    llr_gap = 0;
    full_words = 1;
    mem.set_write_latency(1000);
    jobs.push_back(rate_job(0, 0, 16, 24));
    jobs.push_back(random_job(1, 1, 16, 6, 3));
    run_jobs(jobs);
    wait_completed(2, 100000);
    check_memory(1);
    if (max_outstanding != MAX_OUTSTANDING)
      fail($sformatf("at most %0d bursts outstanding, expected the limit %0d", max_outstanding,
                     MAX_OUTSTANDING));
  endtask

  // Cut a job into slices of whole blocks, each an entry of its own on the next slot
  function automatic void cut_job(job_t job, int length, ref job_t slices[$]);
    int part = 0;
    for (int first = 0; first < job.prb_count; first += length) begin
      job_t slice = job;
      slice.first = first;
      slice.prbs = (job.prb_count - first < length) ? job.prb_count - first : length;
      slice.part = part++;
      slice.slot = slices.size() % SLOTS;
      slice.sinr_blocks.delete();
      foreach (job.sinr_blocks[i])
        if (job.sinr_blocks[i] * job.block >= first && job.sinr_blocks[i] * job.block < first + slice.prbs)
          slice.sinr_blocks.push_back(job.sinr_blocks[i]);
      slice.expect_bytes = 0;
      for (int u = 0; u < job.ues; u++)
        slice.expect_bytes += RES * job.layers_of_ue[u] * job.qm_of_ue[u] * slice.prbs * job.symbols;
      slices.push_back(slice);
    end
  endfunction

  // Jobs run as slices: the LLR chunks and SINR records of every slice land where the whole
  // job puts them, each slice ends with its own byte count, and memory ends up holding exactly
  // the whole jobs' bytes. Blocks of 2 and 4 PRBs, slices of one to three blocks, short last
  // blocks in the last slice.
  task automatic test_slices();
    job_t slices[$];
    int   count = 0;
    mem.set_backpressure(20);
    for (int i = 0; i < 6; i++) begin
      job_t job = random_job(i, 0, 16, 11, 2);
      int   length;
      job.block = (i % 2 == 0) ? 2 : 4;
      if (i < 2) job.prb_count = 4 * job.block + job.block / 2 + 1 - (i == 0);
      else job.prb_count = rng.range(job.block + 1, 11);
      job.expect_bytes = 0;
      for (int u = 0; u < job.ues; u++)
        job.expect_bytes += RES * job.layers_of_ue[u] * job.qm_of_ue[u] * job.prb_count * job.symbols;
      job.sinr_blocks.delete();
      for (int b = 0; b < (job.prb_count + job.block - 1) / job.block; b++) job.sinr_blocks.push_back(b);
      length = job.block * rng.range(1, 3);
      count = slices.size();
      cut_job(job, length, slices);
      $display("job %0d: %0d PRBs in blocks of %0d, %0d slices of %0d PRBs, the last %0d", i,
               job.prb_count, job.block, slices.size() - count, length, slices[$].prbs);
    end
    foreach (slices[i]) slices[i].slot = i % SLOTS;
    run_jobs(slices);
    wait_completed(slices.size(), 600000);
    repeat (100) @(posedge clk);
    check_memory(1);
  endtask

  // job_cancel of one entry while its words arrive: its bursts not yet loaded are dropped, the
  // others are written, and it ends with the bytes answered OKAY. The entries on the other slots
  // run to the end.
  task automatic test_cancel();
    job_t jobs[$];
    job_t victim;
    int   waited;
    mem.set_backpressure(20);
    mem.set_write_latency(200);
    jobs.push_back(random_job(0, 0, 16, 4, 2));
    victim = random_job(1, 1, 16, 6, 3);
    victim.prb_count = 6;
    victim.symbols = 3;
    victim.expect_bytes = 0;
    for (int u = 0; u < victim.ues; u++)
      victim.expect_bytes += RES * victim.layers_of_ue[u] * victim.qm_of_ue[u] * 6 * 3;
    victim.cancel = 1;
    partial_job[victim.id] = 1;
    jobs.push_back(victim);
    jobs.push_back(random_job(2, 2, 16, 4, 2));
    jobs.push_back(random_job(3, 0, 16, 4, 2));
    fork
      begin
        waited = 0;
        while (!(okay_bytes.exists(victim.id) && okay_bytes[victim.id] > 0) && waited < 200000) begin
          @(negedge clk);
          waited++;
        end
        job_cancel[victim.slot] = 1'b1;
        fail_cycle[victim.id] = cycle;
        $display("job %0d: cancel at cycle %0d with %0d LLR bytes answered OKAY", victim.id, cycle,
                 okay_bytes.exists(victim.id) ? okay_bytes[victim.id] : 0);
        while (!(wr_job_done_valid && wr_job_done_slot == victim.slot)) @(negedge clk);
        job_cancel[victim.slot] = 1'b0;
      end
    join_none
    run_jobs(jobs);
    wait_completed(4, 600000);
    repeat (100) @(posedge clk);
    check_memory(1);
    if (!fail_cycle.exists(victim.id)) fail("the cancel was never raised");
    if (cancel_drops == 0) fail("the cancel dropped no burst");
    $display("cancel: %0d chunks dropped, %0d of %0d LLR bytes of job %0d written", cancel_drops,
             okay_bytes.exists(victim.id) ? okay_bytes[victim.id] : 0, victim.expect_bytes, victim.id);
  endtask

  task automatic test_reset();
    job_t jobs[$];
    mem.set_backpressure(10);
    for (int i = 0; i < 3; i++) jobs.push_back(random_job(i, i % SLOTS, 16, 6, 3));
    fork
      run_jobs(jobs);
    join_none
    repeat (700) @(posedge clk);
    $display("reset in mid-traffic at cycle %0d", cycle);
    rst_n <= 0;
    @(posedge clk);
    disable fork;
    llr_valid = 0;
    sinr_valid = 0;
    cpl_valid = 0;
    repeat (5) begin
      @(posedge clk);
      if (llr_ready || sinr_ready || cpl_ready || awvalid || wvalid)
        fail("port open while in reset");
    end
    rst_n <= 1;
    @(posedge clk);
    if (llr_ready || sinr_ready || cpl_ready) fail("port open in the cycle reset is released");
    expected.delete();
    owner.delete();
    mem.clear_written();
    done_queue.delete();
    sinr_done.delete();
    for (int s = 0; s < SLOTS; s++) slot_busy[s] = 0;
    jobs_completed = 0;
    jobs.delete();
    for (int i = 10; i < 14; i++) jobs.push_back(random_job(i, i % SLOTS, 16, 4, 3));
    run_jobs(jobs);
    wait_completed(4, 200000);
    repeat (100) @(posedge clk);
    check_memory(1);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("watchdog=%d", watchdog));
    trace = $test$plusargs("trace");
    rng = new(seed);
    mem.reseed(seed + 7);
    $display("test %s, seed %0d", test_name, seed);
    reset_engine(rng.range(3, 10));
    case (test_name)
      "random": test_random(12, 0);
      "backpressure": test_random(12, 30);
      "errors": test_errors();
      "abort": test_abort();
      "rate": test_rate(0);
      "rate_array": test_rate(1);
      "stall": test_stall();
      "error_mid": test_error_mid();
      "reset": test_reset();
      "limit": test_limit();
      "slices": test_slices();
      "cancel": test_cancel();
      default: fail({"unknown test ", test_name});
    endcase
    if (mem.protocol_errors != 0) fail($sformatf("%0d AXI protocol errors", mem.protocol_errors));
    $display("events: %0d spill writes, %0d 4 KB splits, %0d markers, %0d two-beat SINR records, %0d bursts outstanding at most",
             spill_writes, page_splits, markers, sinr_two_beats, max_outstanding);
    if (test_name == "random" || test_name == "backpressure") begin
      if (spill_writes == 0 || page_splits == 0 || sinr_two_beats == 0)
        fail("random run missed a spill write, a 4 KB split or a two-beat SINR record");
    end
    if (test_name == "errors" && markers == 0) fail("error run dropped no chunk");
    if ((test_name == "errors" || test_name == "error_mid") && resp_errors == 0)
      fail("no response error was reported");
    if (errors == 0) begin
      $display("PASS: wr_engine %s seed %0d", test_name, seed);
      $finish;
    end else begin
      $display("FAIL: wr_engine %s seed %0d, %0d errors", test_name, seed, errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    repeat (watchdog) @(posedge clk);
    $display("FAIL: cycle watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
