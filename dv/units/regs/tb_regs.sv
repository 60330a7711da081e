// Register file testbench

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_regs #(
    parameter int CONTEXTS = 1
);

  localparam bit SLICING = CONTEXTS > 1;

  int          seed;
  longint      run_cycles;
  int          errors;
  bit          directed;

  logic        clk;
  logic        rst_n;
  logic [11:0] s_axil_awaddr;
  logic [ 2:0] s_axil_awprot;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [ 2:0] s_axil_arprot;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;

  // Scheduler side, context c at index c
  logic [CONTEXTS-1:0] irq;
  logic [CONTEXTS-1:0] ctrl_enable, ctrl_abort;
  logic [CONTEXTS-1:0][63:0] desc_base, cpl_base;
  logic [CONTEXTS-1:0][3:0] desc_size, cpl_size;
  logic [CONTEXTS-1:0][15:0] desc_prod, desc_cons, cpl_prod, cpl_cons;
  logic [CONTEXTS-1:0][8:0] slice_prbs;
  logic [CONTEXTS-1:0][3:0] weight;
  logic [31:0] axi_attr;
  logic [CONTEXTS-1:0] sched_idle, sched_busy, desc_cons_inc, cpl_event_valid;
  logic [31:0] cpl_event_tag, cpl_event_pivot_blocks;
  logic [7:0] cpl_event_status, cpl_event_detail;
  logic [CONTEXTS-1:0] abort_done, fatal_valid;
  logic [CONTEXTS-1:0][1:0] fatal_cause;
  logic [CONTEXTS-1:0][15:0] fatal_index;

  vmd_regs #(
      .CONTEXTS(CONTEXTS)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq                   (irq),
      .ctrl_enable           (ctrl_enable),
      .ctrl_abort            (ctrl_abort),
      .desc_base             (desc_base),
      .desc_size             (desc_size),
      .desc_prod             (desc_prod),
      .desc_cons             (desc_cons),
      .cpl_base              (cpl_base),
      .cpl_size              (cpl_size),
      .cpl_prod              (cpl_prod),
      .cpl_cons              (cpl_cons),
      .slice_prbs            (slice_prbs),
      .weight                (weight),
      .axi_attr              (axi_attr),
      .sched_idle            (sched_idle),
      .sched_busy            (sched_busy),
      .desc_cons_inc         (desc_cons_inc),
      .cpl_event_valid       (cpl_event_valid),
      .cpl_event_tag         (cpl_event_tag),
      .cpl_event_status      (cpl_event_status),
      .cpl_event_detail      (cpl_event_detail),
      .cpl_event_pivot_blocks(cpl_event_pivot_blocks),
      .abort_done            (abort_done),
      .fatal_valid           (fatal_valid),
      .fatal_cause           (fatal_cause),
      .fatal_index           (fatal_index)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    $display("FAIL: cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  `include "vmd_axil_tasks.svh"

  // ---------------------------------------------------------------------------
  // Reference model of the register pages, written from the register rules.
  // A write shows from the first cycle its BVALID is high; events from the
  // scheduler show from the next cycle and land after a write of the same edge.
  // A single-context build has the map of interface version 1.0, without
  // SLICE_PRBS and WEIGHT.
  // ---------------------------------------------------------------------------

  localparam logic [11:0] OFFSETS[28] = '{
      `VMD_REG_ID, `VMD_REG_VERSION, `VMD_REG_CTRL, `VMD_REG_STATUS, `VMD_REG_DESC_BASE_LO,
      `VMD_REG_DESC_BASE_HI, `VMD_REG_DESC_SIZE, `VMD_REG_DESC_PROD, `VMD_REG_DESC_CONS,
      `VMD_REG_CPL_BASE_LO, `VMD_REG_CPL_BASE_HI, `VMD_REG_CPL_SIZE, `VMD_REG_CPL_PROD,
      `VMD_REG_CPL_CONS, `VMD_REG_IRQ_STATUS, `VMD_REG_IRQ_ENABLE, `VMD_REG_LAST_TAG,
      `VMD_REG_LAST_STATUS, `VMD_REG_CNT_JOBS, `VMD_REG_CNT_DESC_INV, `VMD_REG_CNT_READ_ERR,
      `VMD_REG_CNT_WRITE_ERR, `VMD_REG_CNT_ABORTED, `VMD_REG_CNT_PIVOT, `VMD_REG_CNT_CLEAR,
      `VMD_REG_AXI_ATTR, `VMD_REG_SLICE_PRBS, `VMD_REG_WEIGHT
  };

  bit          m_enable      [CONTEXTS];
  bit          m_abort       [CONTEXTS];
  bit          m_abort_done  [CONTEXTS];
  bit          m_halted      [CONTEXTS];
  logic [ 1:0] m_fatal_cause [CONTEXTS];
  logic [15:0] m_fatal_index [CONTEXTS];
  logic [63:0] m_desc_base   [CONTEXTS];
  logic [63:0] m_cpl_base    [CONTEXTS];
  logic [ 3:0] m_desc_size   [CONTEXTS];
  logic [ 3:0] m_cpl_size    [CONTEXTS];
  logic [15:0] m_desc_prod   [CONTEXTS];
  logic [15:0] m_desc_cons   [CONTEXTS];
  logic [15:0] m_cpl_prod    [CONTEXTS];
  logic [15:0] m_cpl_cons    [CONTEXTS];
  logic [ 3:0] m_irq_status  [CONTEXTS];
  logic [ 3:0] m_irq_enable  [CONTEXTS];
  logic [31:0] m_last_tag    [CONTEXTS];
  logic [16:0] m_last_status [CONTEXTS];
  logic [31:0] m_counter     [CONTEXTS] [6];
  logic [ 8:0] m_slice_prbs  [CONTEXTS];
  logic [ 3:0] m_weight      [CONTEXTS];
  logic [14:0] m_attr;

  function automatic logic [15:0] mask_of(input logic [3:0] size);
    return 16'((32'd1 << size) - 1);
  endfunction

  function automatic int page_of(input logic [11:0] address);
    return int'(address[11:8]);
  endfunction

  function automatic logic [11:0] offset_of(input logic [11:0] address);
    return {4'd0, address[7:2], 2'b00};
  endfunction

  function automatic bit is_global(input logic [11:0] offset);
    return offset inside {`VMD_REG_ID, `VMD_REG_VERSION, `VMD_REG_AXI_ATTR};
  endfunction

  // Pages below CONTEXTS, offsets of the table, the global ones in page 0 only
  function automatic bit is_mapped(input logic [11:0] address);
    logic [11:0] offset;
    offset = offset_of(address);
    if (page_of(address) >= CONTEXTS) return 0;
    if (offset > (SLICING ? `VMD_REG_WEIGHT : `VMD_REG_AXI_ATTR)) return 0;
    if (page_of(address) != 0 && is_global(offset)) return 0;
    return 1;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old_value[8*b+:8] = value[8*b+:8];
    return old_value;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] address,
                                             input logic [CONTEXTS-1:0] busy,
                                             input logic [CONTEXTS-1:0] idle);
    int c;
    if (!is_mapped(address)) return 32'd0;
    c = page_of(address);
    case (offset_of(address))
      `VMD_REG_ID: return `VMD_ID_VALUE;
      `VMD_REG_VERSION: return `VMD_VERSION_VALUE;
      `VMD_REG_AXI_ATTR: return {17'd0, m_attr};
      `VMD_REG_CTRL: return {30'd0, m_abort[c], m_enable[c]};
      `VMD_REG_STATUS:
      return {m_fatal_index[c], 10'd0, m_fatal_cause[c], m_halted[c], m_abort_done[c], busy[c],
              idle[c]};
      `VMD_REG_DESC_BASE_LO: return {m_desc_base[c][31:6], 6'd0};
      `VMD_REG_DESC_BASE_HI: return m_desc_base[c][63:32];
      `VMD_REG_DESC_SIZE: return {28'd0, m_desc_size[c]};
      `VMD_REG_DESC_PROD: return {16'd0, m_desc_prod[c] & mask_of(m_desc_size[c])};
      `VMD_REG_DESC_CONS: return {16'd0, m_desc_cons[c] & mask_of(m_desc_size[c])};
      `VMD_REG_CPL_BASE_LO: return {m_cpl_base[c][31:6], 6'd0};
      `VMD_REG_CPL_BASE_HI: return m_cpl_base[c][63:32];
      `VMD_REG_CPL_SIZE: return {28'd0, m_cpl_size[c]};
      `VMD_REG_CPL_PROD: return {16'd0, m_cpl_prod[c] & mask_of(m_cpl_size[c])};
      `VMD_REG_CPL_CONS: return {16'd0, m_cpl_cons[c] & mask_of(m_cpl_size[c])};
      `VMD_REG_IRQ_STATUS: return {28'd0, m_irq_status[c]};
      `VMD_REG_IRQ_ENABLE: return {28'd0, m_irq_enable[c]};
      `VMD_REG_LAST_TAG: return m_last_tag[c];
      `VMD_REG_LAST_STATUS: return {15'd0, m_last_status[c]};
      `VMD_REG_CNT_JOBS: return m_counter[c][0];
      `VMD_REG_CNT_DESC_INV: return m_counter[c][1];
      `VMD_REG_CNT_READ_ERR: return m_counter[c][2];
      `VMD_REG_CNT_WRITE_ERR: return m_counter[c][3];
      `VMD_REG_CNT_ABORTED: return m_counter[c][4];
      `VMD_REG_CNT_PIVOT: return m_counter[c][5];
      `VMD_REG_SLICE_PRBS: return {23'd0, m_slice_prbs[c]};
      `VMD_REG_WEIGHT: return {28'd0, m_weight[c]};
      default: return 32'd0;
    endcase
  endfunction

  task automatic model_reset();
    for (int c = 0; c < CONTEXTS; c++) begin
      m_enable[c] = 0;
      m_abort[c] = 0;
      m_abort_done[c] = 0;
      m_halted[c] = 0;
      m_fatal_cause[c] = 0;
      m_fatal_index[c] = 0;
      m_desc_base[c] = 0;
      m_cpl_base[c] = 0;
      m_desc_size[c] = 1;
      m_cpl_size[c] = 1;
      m_desc_prod[c] = 0;
      m_desc_cons[c] = 0;
      m_cpl_prod[c] = 0;
      m_cpl_cons[c] = 0;
      m_irq_status[c] = 0;
      m_irq_enable[c] = 0;
      m_last_tag[c] = 0;
      m_last_status[c] = 0;
      for (int i = 0; i < 6; i++) m_counter[c][i] = 0;
      m_slice_prbs[c] = 0;
      m_weight[c] = 1;
    end
    m_attr = 15'h0303;
  endtask

  task automatic model_write(input logic [11:0] address, input logic [31:0] data,
                             input logic [3:0] strobe, input logic [CONTEXTS-1:0] locked);
    int c;
    bit ring_ok;
    logic [31:0] merged;
    logic [5:0] cleared;
    if (!is_mapped(address)) return;
    c = page_of(address);
    ring_ok = !locked[c];
    merged = merge(model_read(address, '0, '0), data, strobe);
    case (offset_of(address))
      `VMD_REG_AXI_ATTR: m_attr = merged[14:0] & 15'h7F7F;
      `VMD_REG_CTRL: begin
        // No effect during an abort; an abort request leaves ENABLE 0
        if (m_abort[c]) begin
        end else if (strobe[0] && data[1]) begin
          m_abort[c]  = 1;
          m_enable[c] = 0;
        end else begin
          m_enable[c] = merged[0];
          if (merged[0]) begin
            m_abort_done[c] = 0;
            m_halted[c] = 0;
            m_fatal_cause[c] = 0;
            m_fatal_index[c] = 0;
          end
        end
      end
      `VMD_REG_DESC_BASE_LO: if (ring_ok) m_desc_base[c][31:6] = merged[31:6];
      `VMD_REG_DESC_BASE_HI: if (ring_ok) m_desc_base[c][63:32] = merged;
      `VMD_REG_DESC_SIZE:
      if (ring_ok && merged[3:0] != 0) begin
        m_desc_size[c] = merged[3:0];
        m_desc_prod[c] = 0;
        m_desc_cons[c] = 0;
      end
      `VMD_REG_DESC_PROD: m_desc_prod[c] = merged[15:0];
      `VMD_REG_DESC_CONS: if (ring_ok) m_desc_cons[c] = merged[15:0];
      `VMD_REG_CPL_BASE_LO: if (ring_ok) m_cpl_base[c][31:6] = merged[31:6];
      `VMD_REG_CPL_BASE_HI: if (ring_ok) m_cpl_base[c][63:32] = merged;
      `VMD_REG_CPL_SIZE:
      if (ring_ok && merged[3:0] != 0) begin
        m_cpl_size[c] = merged[3:0];
        m_cpl_prod[c] = 0;
        m_cpl_cons[c] = 0;
      end
      `VMD_REG_CPL_PROD: if (ring_ok) m_cpl_prod[c] = merged[15:0];
      `VMD_REG_CPL_CONS: m_cpl_cons[c] = merged[15:0];
      `VMD_REG_IRQ_STATUS: m_irq_status[c] &= ~(strobe[0] ? data[3:0] : 4'd0);
      `VMD_REG_IRQ_ENABLE: m_irq_enable[c] = merged[3:0];
      `VMD_REG_CNT_CLEAR: begin
        cleared = strobe[0] ? data[5:0] : 6'd0;
        for (int i = 0; i < 6; i++) if (cleared[i]) m_counter[c][i] = 0;
      end
      `VMD_REG_SLICE_PRBS: m_slice_prbs[c] = merged[8:0];
      `VMD_REG_WEIGHT: if (merged[3:0] != 0) m_weight[c] = merged[3:0];
      default: ;
    endcase
  endtask

  typedef struct {
    logic [CONTEXTS-1:0]       cons_inc;
    logic [CONTEXTS-1:0]       cpl_event;
    logic [31:0]               tag;
    logic [7:0]                status;
    logic [7:0]                detail;
    logic [31:0]               pivots;
    logic [CONTEXTS-1:0]       abort_done;
    logic [CONTEXTS-1:0]       fatal;
    logic [CONTEXTS-1:0][1:0]  cause;
    logic [CONTEXTS-1:0][15:0] index;
  } event_t;

  task automatic model_event(input event_t e);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (e.cons_inc[c]) m_desc_cons[c] = (m_desc_cons[c] + 1) & mask_of(m_desc_size[c]);
      if (e.cpl_event[c]) begin
        m_cpl_prod[c] = (m_cpl_prod[c] + 1) & mask_of(m_cpl_size[c]);
        m_last_tag[c] = e.tag;
        m_last_status[c] = {e.pivots != 0, e.detail, e.status};
        m_counter[c][0] += 1;
        if (e.status == `VMD_ST_DESC_INVALID) m_counter[c][1] += 1;
        if (e.status == `VMD_ST_READ_ERROR) m_counter[c][2] += 1;
        if (e.status == `VMD_ST_WRITE_ERROR) m_counter[c][3] += 1;
        if (e.status == `VMD_ST_ABORTED) m_counter[c][4] += 1;
        m_counter[c][5] += e.pivots;
        m_irq_status[c][`VMD_IRQ_JOB_DONE] = 1;
        if (e.status != `VMD_ST_OK) m_irq_status[c][`VMD_IRQ_JOB_ERROR] = 1;
      end
      if (e.abort_done[c]) begin
        m_enable[c] = 0;
        m_abort[c] = 0;
        m_abort_done[c] = 1;
        m_irq_status[c][`VMD_IRQ_ABORT_DONE] = 1;
      end
      if (e.fatal[c]) begin
        m_enable[c] = 0;
        m_halted[c] = 1;
        m_fatal_cause[c] = e.cause[c];
        m_fatal_index[c] = e.index[c];
        m_irq_status[c][`VMD_IRQ_FATAL] = 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random stimulus
  // ---------------------------------------------------------------------------

  int valid_pct;
  int ready_pct;
  int event_pct;
  bit first_after_reset;

  function automatic logic [11:0] pick_offset();
    int choice;
    choice = $urandom_range(0, 99);
    if (choice < 10) return 12'(4 * $urandom_range(0, 63));
    if (choice < 25) return OFFSETS[$urandom_range(0, 27)] + $urandom_range(0, 3);
    // Bias toward a few registers so that collisions are common
    if (choice < 60) begin
      case ($urandom_range(0, 5))
        0: return `VMD_REG_IRQ_STATUS;
        1: return `VMD_REG_CNT_CLEAR;
        2: return `VMD_REG_CTRL;
        3: return `VMD_REG_DESC_PROD;
        4: return `VMD_REG_CNT_JOBS;
        default: return `VMD_REG_CPL_CONS;
      endcase
    end
    return OFFSETS[$urandom_range(0, 27)];
  endfunction

  // Mostly the pages of the contexts, page 0 half of the time, sometimes an unmapped page
  function automatic logic [11:0] pick_address();
    int page;
    if ($urandom_range(0, 9) == 0) page = $urandom_range(0, 15);
    else if ($urandom_range(0, 1) == 0) page = 0;
    else page = $urandom_range(0, CONTEXTS - 1);
    return {4'(page), 8'(pick_offset())};
  endfunction

  function automatic logic [31:0] pick_data(input logic [11:0] address);
    logic [31:0] data;
    data = $urandom;
    // Keep ENABLE mostly low so that ring writes are accepted often
    if (offset_of(address) == `VMD_REG_CTRL && $urandom_range(0, 3) != 0) data[0] = 0;
    if (offset_of(address) == `VMD_REG_CTRL && $urandom_range(0, 7) != 0) data[1] = 0;
    if (offset_of(address) == `VMD_REG_WEIGHT && $urandom_range(0, 3) == 0) data[3:0] = 0;
    return data;
  endfunction

  // Write address and data channels, driven independently
  always @(posedge clk) begin
    if (directed) begin
    end else if (!rst_n) begin
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
      s_axil_bready  <= 1'b0;
      s_axil_arvalid <= 1'b0;
      s_axil_rready  <= 1'b0;
      s_axil_awprot  <= 3'd0;
      s_axil_arprot  <= 3'd0;
    end else begin
      if (!s_axil_awvalid || s_axil_awready) begin
        s_axil_awvalid <= first_after_reset || $urandom_range(0, 99) < valid_pct;
        s_axil_awaddr  <= pick_address();
        s_axil_awprot  <= 3'($urandom);
      end
      if (!s_axil_wvalid || s_axil_wready) begin
        s_axil_wvalid <= first_after_reset || $urandom_range(0, 99) < valid_pct;
        s_axil_wstrb  <= ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
      end
      if (!s_axil_arvalid || s_axil_arready) begin
        s_axil_arvalid <= first_after_reset || $urandom_range(0, 99) < valid_pct;
        s_axil_araddr  <= pick_address();
        s_axil_arprot  <= 3'($urandom);
      end
      s_axil_bready <= $urandom_range(0, 99) < ready_pct;
      s_axil_rready <= $urandom_range(0, 99) < ready_pct;
    end
  end

  // Write data follows its own address choice loosely; the value is random
  always @(posedge clk) begin
    if (!directed && rst_n && (!s_axil_wvalid || s_axil_wready))
      s_axil_wdata <= pick_data(s_axil_awaddr);
  end

  // Scheduler-side events per context. Indices advance only while the context is busy, as
  // the scheduler does, and one record event is reported at a time.
  always @(posedge clk) begin
    if (directed) begin
    end else if (!rst_n) begin
      sched_busy      <= '0;
      sched_idle      <= '1;
      desc_cons_inc   <= '0;
      cpl_event_valid <= '0;
      abort_done      <= '0;
      fatal_valid     <= '0;
    end else begin
      logic [CONTEXTS-1:0] busy_next;
      int record_context;
      record_context = $urandom_range(0, CONTEXTS - 1);
      cpl_event_valid <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        busy_next[c] = ($urandom_range(0, 19) == 0) ? !sched_busy[c] : sched_busy[c];
        sched_idle[c] <= !busy_next[c] && $urandom_range(0, 3) != 0;
        desc_cons_inc[c] <= busy_next[c] && sched_busy[c] && $urandom_range(0, 99) < event_pct;
        abort_done[c] <= $urandom_range(0, 99) < event_pct / 4;
        fatal_valid[c] <= $urandom_range(0, 99) < event_pct / 4;
        fatal_cause[c] <= 2'($urandom_range(1, 2));
        fatal_index[c] <= 16'($urandom);
      end
      sched_busy <= busy_next;
      if (busy_next[record_context] && sched_busy[record_context] &&
          $urandom_range(0, 99) < event_pct)
        cpl_event_valid[record_context] <= 1'b1;
      cpl_event_tag <= $urandom;
      cpl_event_status <= 8'($urandom_range(0, 4));
      cpl_event_detail <= 8'($urandom);
      cpl_event_pivot_blocks <= ($urandom_range(0, 1) == 0) ? 32'd0 : $urandom_range(1, 1000);
    end
  end

  // ---------------------------------------------------------------------------
  // Checking against the model, in every mode
  // ---------------------------------------------------------------------------

  logic   [      11:0] aw_queue      [$];
  logic   [      31:0] w_data_queue  [$];
  logic   [       3:0] w_strb_queue  [$];
  logic   [       1:0] b_expect      [$];
  logic   [      31:0] r_expect      [$];
  logic   [       1:0] r_resp_expect [$];
  event_t              pending_event;
  bit                  pending_valid;
  bit                  bvalid_prev;
  bit                  bready_prev;
  logic   [CONTEXTS-1:0] busy_prev;
  bit                  was_reset;
  longint              release_cycle;
  longint reads_checked, writes_checked;
  longint hit_same_address, hit_irq_collision, hit_counter_collision, hit_first_cycle;
  longint hit_ring_ignored, hit_slverr;
  longint hit_size_zero, hit_ctrl_in_abort, hit_enable_against_halt;
  longint hit_weight_zero, hit_global_elsewhere, hit_two_halts, hit_event_beside_write;
  longint last_b_cycle;
  longint last_r_cycle;

  function automatic bit locked(input int c);
    return m_enable[c] || busy_prev[c];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Ready low through reset and in the cycle it is released
      model_reset();
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      b_expect.delete();
      r_expect.delete();
      r_resp_expect.delete();
      pending_valid = 0;
      bvalid_prev = 0;
      bready_prev = 0;
      was_reset = 1;
      last_b_cycle = cycle;
      last_r_cycle = cycle;
    end else begin
      bit new_b;
      event_t e;

      if (was_reset) begin
        if (s_axil_awready || s_axil_wready || s_axil_arready)
          fail("ready high in the cycle reset is released");
        if (s_axil_bvalid || s_axil_rvalid) fail("response valid right after reset");
        if (irq !== '0) fail("irq high in the cycle reset is released");
        was_reset = 0;
        release_cycle = cycle;
      end

      // 1. A write shows from the cycle its response appears
      new_b = s_axil_bvalid && (!bvalid_prev || bready_prev);
      if (new_b) begin
        if (aw_queue.size() == 0 || w_data_queue.size() == 0) fail("write response without a write");
        else begin
          logic [11:0] address;
          logic [11:0] offset;
          logic [31:0] merged;
          logic [CONTEXTS-1:0] lock;
          int page;
          address = aw_queue.pop_front();
          offset = offset_of(address);
          page = page_of(address);
          merged = merge(model_read(address, '0, '0), w_data_queue[0], w_strb_queue[0]);
          for (int c = 0; c < CONTEXTS; c++) lock[c] = locked(c);
          if (!is_mapped(address)) hit_slverr++;
          if (is_mapped(address) && lock[page] &&
              (offset inside {`VMD_REG_DESC_BASE_LO, `VMD_REG_DESC_SIZE, `VMD_REG_CPL_PROD}))
            hit_ring_ignored++;
          if (is_mapped(address) && pending_valid && pending_event.cpl_event[page] &&
              offset == `VMD_REG_CNT_CLEAR)
            hit_counter_collision++;
          if (is_mapped(address) && pending_valid && pending_event.cpl_event[page] &&
              offset == `VMD_REG_IRQ_STATUS)
            hit_irq_collision++;
          if (is_mapped(address) && offset inside {`VMD_REG_DESC_SIZE, `VMD_REG_CPL_SIZE} &&
              !lock[page] && merged[3:0] == 0)
            hit_size_zero++;
          if (is_mapped(address) && offset == `VMD_REG_CTRL && m_abort[page]) hit_ctrl_in_abort++;
          if (is_mapped(address) && offset == `VMD_REG_CTRL && pending_valid &&
              (pending_event.fatal[page] || pending_event.abort_done[page]) && !m_abort[page] &&
              merged[0])
            hit_enable_against_halt++;
          if (is_mapped(address) && offset == `VMD_REG_WEIGHT && merged[3:0] == 0)
            hit_weight_zero++;
          if (page > 0 && page < CONTEXTS && is_global(offset)) hit_global_elsewhere++;
          if (is_mapped(address) && pending_valid && page < CONTEXTS &&
              (pending_event.cpl_event | pending_event.abort_done | pending_event.fatal) &
              ~(CONTEXTS'(1) << page))
            hit_event_beside_write++;
          model_write(address, w_data_queue.pop_front(), w_strb_queue.pop_front(), lock);
          b_expect.push_back(is_mapped(address) ? `VMD_RESP_OKAY : `VMD_RESP_SLVERR);
        end
      end

      // 2. Events of the previous cycle land after that write
      if (pending_valid) begin
        model_event(pending_event);
        if ($countones(pending_event.fatal | pending_event.abort_done) > 1) hit_two_halts++;
      end

      // 3. Outputs to the scheduler and the interrupt lines match the model
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctrl_enable[c] !== m_enable[c])
          fail($sformatf("context %0d: ctrl_enable %b, model %b", c, ctrl_enable[c], m_enable[c]));
        if (ctrl_abort[c] !== m_abort[c]) fail($sformatf("context %0d: ctrl_abort differs", c));
        if (desc_base[c] !== {m_desc_base[c][63:6], 6'd0})
          fail($sformatf("context %0d: desc_base differs", c));
        if (cpl_base[c] !== {m_cpl_base[c][63:6], 6'd0})
          fail($sformatf("context %0d: cpl_base differs", c));
        if (desc_size[c] !== m_desc_size[c] || cpl_size[c] !== m_cpl_size[c])
          fail($sformatf("context %0d: ring size differs", c));
        if (desc_prod[c] !== (m_desc_prod[c] & mask_of(m_desc_size[c])))
          fail($sformatf("context %0d: desc_prod differs", c));
        if (desc_cons[c] !== (m_desc_cons[c] & mask_of(m_desc_size[c])))
          fail($sformatf("context %0d: desc_cons differs", c));
        if (cpl_prod[c] !== (m_cpl_prod[c] & mask_of(m_cpl_size[c])))
          fail($sformatf("context %0d: cpl_prod differs", c));
        if (cpl_cons[c] !== (m_cpl_cons[c] & mask_of(m_cpl_size[c])))
          fail($sformatf("context %0d: cpl_cons differs", c));
        if (slice_prbs[c] !== m_slice_prbs[c] || weight[c] !== m_weight[c])
          fail($sformatf("context %0d: slice_prbs %0d weight %0d, model %0d %0d", c,
                         slice_prbs[c], weight[c], m_slice_prbs[c], m_weight[c]));
        if (irq[c] !== |(m_irq_status[c] & m_irq_enable[c]))
          fail($sformatf("context %0d: irq %b, status %h enable %h", c, irq[c], m_irq_status[c],
                         m_irq_enable[c]));
      end
      if (axi_attr !== {17'd0, m_attr}) fail("axi_attr differs from model");

      // 4. A read samples the registers of its handshake cycle
      if (s_axil_arvalid && s_axil_arready) begin
        r_expect.push_back(model_read(s_axil_araddr, sched_busy, sched_idle));
        r_resp_expect.push_back(is_mapped(s_axil_araddr) ? `VMD_RESP_OKAY : `VMD_RESP_SLVERR);
        if (cycle == release_cycle + 1) hit_first_cycle++;
        if (page_of(s_axil_araddr) > 0 && page_of(s_axil_araddr) < CONTEXTS &&
            is_global(offset_of(s_axil_araddr)))
          hit_global_elsewhere++;
        // The write of the next edge must not be seen by this read
        if (s_axil_bvalid == 0 || s_axil_bready) begin
          if (aw_queue.size() > 0 && w_data_queue.size() > 0 &&
              aw_queue[0][11:2] == s_axil_araddr[11:2])
            hit_same_address++;
        end
      end
      if (s_axil_awvalid && s_axil_awready) aw_queue.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) begin
        w_data_queue.push_back(s_axil_wdata);
        w_strb_queue.push_back(s_axil_wstrb);
      end

      // 5. Responses
      if (s_axil_bvalid && s_axil_bready) begin
        if (b_expect.size() == 0) fail("unexpected B");
        else begin
          logic [1:0] resp;
          resp = b_expect.pop_front();
          if (s_axil_bresp !== resp) fail($sformatf("BRESP %0d, expected %0d", s_axil_bresp, resp));
          writes_checked++;
        end
        last_b_cycle = cycle;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        if (r_expect.size() == 0) fail("unexpected R");
        else begin
          logic [31:0] value;
          logic [1:0] resp;
          value = r_expect.pop_front();
          resp  = r_resp_expect.pop_front();
          if (s_axil_rdata !== value) fail($sformatf("RDATA %h, expected %h", s_axil_rdata, value));
          if (s_axil_rresp !== resp) fail($sformatf("RRESP %0d, expected %0d", s_axil_rresp, resp));
          reads_checked++;
        end
        last_r_cycle = cycle;
      end
      // Measure a stall from the last response or from the cycle the channel was idle
      if (aw_queue.size() == 0 && b_expect.size() == 0) last_b_cycle = cycle;
      else if (cycle - last_b_cycle > 200) fail("write stalled for 200 cycles");
      if (r_expect.size() == 0) last_r_cycle = cycle;
      else if (cycle - last_r_cycle > 200) fail("read stalled for 200 cycles");

      // 6. Capture this cycle's events for the next edge
      e.cons_inc = desc_cons_inc;
      e.cpl_event = cpl_event_valid;
      e.tag = cpl_event_tag;
      e.status = cpl_event_status;
      e.detail = cpl_event_detail;
      e.pivots = cpl_event_pivot_blocks;
      e.abort_done = abort_done;
      e.fatal = fatal_valid;
      e.cause = fatal_cause;
      e.index = fatal_index;
      pending_event = e;
      pending_valid = 1;
      bvalid_prev = s_axil_bvalid;
      bready_prev = s_axil_bready;
      busy_prev = sched_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // Directed page tests, with expected values typed in from the register table
  // ---------------------------------------------------------------------------

  `include "tb_regs_pages.svh"

  // ---------------------------------------------------------------------------
  // Random traffic: reset, traffic, resets in mid-traffic, a final quiet check
  // ---------------------------------------------------------------------------

  task automatic run_random();
    int resets;
    valid_pct = 60;
    ready_pct = 70;
    event_pct = 10;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    for (resets = 0; resets < 8; resets++) begin
      // Release reset; every channel offers a transfer in the first cycle after it
      @(negedge clk);
      rst_n = 1'b1;
      first_after_reset = 1;
      @(negedge clk);
      first_after_reset = 0;
      valid_pct = $urandom_range(20, 100);
      ready_pct = $urandom_range(20, 100);
      event_pct = $urandom_range(2, 30);
      repeat (run_cycles / 8) @(negedge clk);
      // Reset in mid-traffic for a few cycles
      $display("reset %0d at cycle %0d: %0d reads and %0d writes checked", resets, cycle,
               reads_checked, writes_checked);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 4)) @(negedge clk);
    end
    rst_n = 1'b1;
    repeat (50) @(negedge clk);

    $display("reads %0d writes %0d, same-address read and write %0d, W1C against event %0d,",
             reads_checked, writes_checked, hit_same_address, hit_irq_collision);
    $display("counter clear against increment %0d, access in first cycle after reset %0d,",
             hit_counter_collision, hit_first_cycle);
    $display("ring writes while enabled or busy %0d, unmapped writes %0d,", hit_ring_ignored,
             hit_slverr);
    $display("SIZE writes of 0 %0d, CTRL writes during abort %0d, ENABLE 1 against halt %0d,",
             hit_size_zero, hit_ctrl_in_abort, hit_enable_against_halt);
    $display("WEIGHT writes of 0 %0d, global offsets outside page 0 %0d, halts of two",
             hit_weight_zero, hit_global_elsewhere);
    $display("contexts in one cycle %0d, events of one context beside a write of another %0d",
             hit_two_halts, hit_event_beside_write);
    if (hit_same_address == 0 || hit_irq_collision == 0 || hit_counter_collision == 0 ||
        hit_first_cycle == 0 || hit_ring_ignored == 0 || hit_slverr == 0 || hit_size_zero == 0 ||
        hit_ctrl_in_abort == 0 || hit_enable_against_halt == 0)
      fail("a collision case was never reached");
    if (SLICING && (hit_weight_zero == 0 || hit_global_elsewhere == 0 || hit_two_halts == 0 ||
                    hit_event_beside_write == 0))
      fail("a case of several contexts was never reached");
  endtask

  initial begin
    string mode;
    errors = 0;
    reads_checked = 0;
    writes_checked = 0;
    hit_same_address = 0;
    hit_irq_collision = 0;
    hit_counter_collision = 0;
    hit_first_cycle = 0;
    hit_ring_ignored = 0;
    hit_slverr = 0;
    hit_size_zero = 0;
    hit_ctrl_in_abort = 0;
    hit_enable_against_halt = 0;
    hit_weight_zero = 0;
    hit_global_elsewhere = 0;
    hit_two_halts = 0;
    hit_event_beside_write = 0;
    first_after_reset = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 100000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    directed = mode == "pages";
    void'($urandom(seed));
    $display("regs %0d contexts, mode %s, seed %0d cycles %0d", CONTEXTS, mode, seed, run_cycles);

    if (directed) run_pages();
    else if (mode == "random") run_random();
    else fail($sformatf("unknown mode %s", mode));

    if (errors == 0) $display("PASS: regs %s, %0d contexts, seed %0d", mode, CONTEXTS, seed);
    else $fatal(1, "FAIL: regs %s, %0d contexts, seed %0d, %0d errors", mode, CONTEXTS, seed, errors);
    $finish;
  end

endmodule
