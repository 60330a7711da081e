// Register file testbench

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_regs;

  int          seed;
  longint      run_cycles;
  int          errors;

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
  logic        irq;

  logic ctrl_enable, ctrl_abort;
  logic [63:0] desc_base, cpl_base;
  logic [3:0] desc_size, cpl_size;
  logic [15:0] desc_prod, desc_cons, cpl_prod, cpl_cons;
  logic [31:0] axi_attr;
  logic sched_idle, sched_busy, desc_cons_inc, cpl_event_valid;
  logic [31:0] cpl_event_tag, cpl_event_pivot_blocks;
  logic [7:0] cpl_event_status, cpl_event_detail;
  logic abort_done, fatal_valid;
  logic [1:0] fatal_cause;
  logic [15:0] fatal_index;

  vmd_regs u_regs (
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

  // ---------------------------------------------------------------------------
  // Reference model of the register file, written from the register rules.
  // A write shows from the first cycle its BVALID is high; events from the
  // scheduler show from the next cycle and land after a write of the same edge.
  // ---------------------------------------------------------------------------

  localparam logic [11:0] OFFSETS[26] = '{
      `VMD_REG_ID, `VMD_REG_VERSION, `VMD_REG_CTRL, `VMD_REG_STATUS, `VMD_REG_DESC_BASE_LO,
      `VMD_REG_DESC_BASE_HI, `VMD_REG_DESC_SIZE, `VMD_REG_DESC_PROD, `VMD_REG_DESC_CONS,
      `VMD_REG_CPL_BASE_LO, `VMD_REG_CPL_BASE_HI, `VMD_REG_CPL_SIZE, `VMD_REG_CPL_PROD,
      `VMD_REG_CPL_CONS, `VMD_REG_IRQ_STATUS, `VMD_REG_IRQ_ENABLE, `VMD_REG_LAST_TAG,
      `VMD_REG_LAST_STATUS, `VMD_REG_CNT_JOBS, `VMD_REG_CNT_DESC_INV, `VMD_REG_CNT_READ_ERR,
      `VMD_REG_CNT_WRITE_ERR, `VMD_REG_CNT_ABORTED, `VMD_REG_CNT_PIVOT, `VMD_REG_CNT_CLEAR,
      `VMD_REG_AXI_ATTR
  };

  bit          m_enable, m_abort, m_abort_done, m_halted;
  logic [1:0]  m_fatal_cause;
  logic [15:0] m_fatal_index;
  logic [63:0] m_desc_base, m_cpl_base;
  logic [3:0]  m_desc_size, m_cpl_size;
  logic [15:0] m_desc_prod, m_desc_cons, m_cpl_prod, m_cpl_cons;
  logic [3:0]  m_irq_status, m_irq_enable;
  logic [31:0] m_last_tag;
  logic [16:0] m_last_status;
  logic [31:0] m_counter[6];
  logic [14:0] m_attr;

  function automatic logic [15:0] mask_of(input logic [3:0] size);
    return 16'((32'd1 << size) - 1);
  endfunction

  function automatic bit is_mapped(input logic [11:0] address);
    return {address[11:2], 2'b00} <= `VMD_REG_AXI_ATTR;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old_value[8*b+:8] = value[8*b+:8];
    return old_value;
  endfunction

  function automatic logic [31:0] model_read(input logic [11:0] address, input bit busy,
                                             input bit idle);
    logic [11:0] offset;
    offset = {address[11:2], 2'b00};
    case (offset)
      `VMD_REG_ID: return `VMD_ID_VALUE;
      `VMD_REG_VERSION: return `VMD_VERSION_VALUE;
      `VMD_REG_CTRL: return {30'd0, m_abort, m_enable};
      `VMD_REG_STATUS:
      return {m_fatal_index, 10'd0, m_fatal_cause, m_halted, m_abort_done, busy, idle};
      `VMD_REG_DESC_BASE_LO: return {m_desc_base[31:6], 6'd0};
      `VMD_REG_DESC_BASE_HI: return m_desc_base[63:32];
      `VMD_REG_DESC_SIZE: return {28'd0, m_desc_size};
      `VMD_REG_DESC_PROD: return {16'd0, m_desc_prod & mask_of(m_desc_size)};
      `VMD_REG_DESC_CONS: return {16'd0, m_desc_cons & mask_of(m_desc_size)};
      `VMD_REG_CPL_BASE_LO: return {m_cpl_base[31:6], 6'd0};
      `VMD_REG_CPL_BASE_HI: return m_cpl_base[63:32];
      `VMD_REG_CPL_SIZE: return {28'd0, m_cpl_size};
      `VMD_REG_CPL_PROD: return {16'd0, m_cpl_prod & mask_of(m_cpl_size)};
      `VMD_REG_CPL_CONS: return {16'd0, m_cpl_cons & mask_of(m_cpl_size)};
      `VMD_REG_IRQ_STATUS: return {28'd0, m_irq_status};
      `VMD_REG_IRQ_ENABLE: return {28'd0, m_irq_enable};
      `VMD_REG_LAST_TAG: return m_last_tag;
      `VMD_REG_LAST_STATUS: return {15'd0, m_last_status};
      `VMD_REG_CNT_JOBS: return m_counter[0];
      `VMD_REG_CNT_DESC_INV: return m_counter[1];
      `VMD_REG_CNT_READ_ERR: return m_counter[2];
      `VMD_REG_CNT_WRITE_ERR: return m_counter[3];
      `VMD_REG_CNT_ABORTED: return m_counter[4];
      `VMD_REG_CNT_PIVOT: return m_counter[5];
      `VMD_REG_AXI_ATTR: return {17'd0, m_attr};
      default: return 32'd0;
    endcase
  endfunction

  task automatic model_reset();
    m_enable = 0;
    m_abort = 0;
    m_abort_done = 0;
    m_halted = 0;
    m_fatal_cause = 0;
    m_fatal_index = 0;
    m_desc_base = 0;
    m_cpl_base = 0;
    m_desc_size = 1;
    m_cpl_size = 1;
    m_desc_prod = 0;
    m_desc_cons = 0;
    m_cpl_prod = 0;
    m_cpl_cons = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_last_tag = 0;
    m_last_status = 0;
    foreach (m_counter[i]) m_counter[i] = 0;
    m_attr = 15'h0303;
  endtask

  logic [5:0] counter_cleared;   // counters cleared by the write of this edge

  task automatic model_write(input logic [11:0] address, input logic [31:0] data,
                             input logic [3:0] strobe, input bit ring_ok);
    logic [11:0] offset;
    logic [31:0] merged;
    offset = {address[11:2], 2'b00};
    merged = merge(model_read(address, 0, 0), data, strobe);
    counter_cleared = 0;
    case (offset)
      `VMD_REG_CTRL: begin
        // No effect during an abort; an abort request leaves ENABLE 0
        if (m_abort) begin
        end else if (strobe[0] && data[1]) begin
          m_abort = 1;
          m_enable = 0;
        end else begin
          m_enable = merged[0];
          if (merged[0]) begin
            m_abort_done = 0;
            m_halted = 0;
            m_fatal_cause = 0;
            m_fatal_index = 0;
          end
        end
      end
      `VMD_REG_DESC_BASE_LO: if (ring_ok) m_desc_base[31:6] = merged[31:6];
      `VMD_REG_DESC_BASE_HI: if (ring_ok) m_desc_base[63:32] = merged;
      `VMD_REG_DESC_SIZE:
      if (ring_ok && merged[3:0] != 0) begin
        m_desc_size = merged[3:0];
        m_desc_prod = 0;
        m_desc_cons = 0;
      end
      `VMD_REG_DESC_PROD: m_desc_prod = merged[15:0];
      `VMD_REG_DESC_CONS: if (ring_ok) m_desc_cons = merged[15:0];
      `VMD_REG_CPL_BASE_LO: if (ring_ok) m_cpl_base[31:6] = merged[31:6];
      `VMD_REG_CPL_BASE_HI: if (ring_ok) m_cpl_base[63:32] = merged;
      `VMD_REG_CPL_SIZE:
      if (ring_ok && merged[3:0] != 0) begin
        m_cpl_size = merged[3:0];
        m_cpl_prod = 0;
        m_cpl_cons = 0;
      end
      `VMD_REG_CPL_PROD: if (ring_ok) m_cpl_prod = merged[15:0];
      `VMD_REG_CPL_CONS: m_cpl_cons = merged[15:0];
      `VMD_REG_IRQ_STATUS: m_irq_status &= ~(strobe[0] ? data[3:0] : 4'd0);
      `VMD_REG_IRQ_ENABLE: m_irq_enable = merged[3:0];
      `VMD_REG_CNT_CLEAR: begin
        counter_cleared = strobe[0] ? data[5:0] : 6'd0;
        for (int i = 0; i < 6; i++) if (counter_cleared[i]) m_counter[i] = 0;
      end
      `VMD_REG_AXI_ATTR: m_attr = merged[14:0] & 15'h7F7F;
      default: ;
    endcase
  endtask

  typedef struct {
    bit          cons_inc;
    bit          cpl_event;
    logic [31:0] tag;
    logic [7:0]  status;
    logic [7:0]  detail;
    logic [31:0] pivots;
    bit          abort_done;
    bit          fatal;
    logic [1:0]  cause;
    logic [15:0] index;
  } event_t;

  task automatic model_event(input event_t e);
    if (e.cons_inc) m_desc_cons = (m_desc_cons + 1) & mask_of(m_desc_size);
    if (e.cpl_event) begin
      m_cpl_prod = (m_cpl_prod + 1) & mask_of(m_cpl_size);
      m_last_tag = e.tag;
      m_last_status = {e.pivots != 0, e.detail, e.status};
      m_counter[0] += 1;
      if (e.status == `VMD_ST_DESC_INVALID) m_counter[1] += 1;
      if (e.status == `VMD_ST_READ_ERROR) m_counter[2] += 1;
      if (e.status == `VMD_ST_WRITE_ERROR) m_counter[3] += 1;
      if (e.status == `VMD_ST_ABORTED) m_counter[4] += 1;
      m_counter[5] += e.pivots;
      m_irq_status[`VMD_IRQ_JOB_DONE] = 1;
      if (e.status != `VMD_ST_OK) m_irq_status[`VMD_IRQ_JOB_ERROR] = 1;
    end
    if (e.abort_done) begin
      m_enable = 0;
      m_abort = 0;
      m_abort_done = 1;
      m_irq_status[`VMD_IRQ_ABORT_DONE] = 1;
    end
    if (e.fatal) begin
      m_enable = 0;
      m_halted = 1;
      m_fatal_cause = e.cause;
      m_fatal_index = e.index;
      m_irq_status[`VMD_IRQ_FATAL] = 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int valid_pct;
  int ready_pct;
  int event_pct;
  bit first_after_reset;

  function automatic logic [11:0] pick_address();
    int choice;
    choice = $urandom_range(0, 99);
    if (choice < 8) return 12'h068 + 4 * $urandom_range(0, 1000);
    if (choice < 20) return OFFSETS[$urandom_range(0, 25)] + $urandom_range(0, 3);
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
    return OFFSETS[$urandom_range(0, 25)];
  endfunction

  function automatic logic [31:0] pick_data(input logic [11:0] address);
    logic [31:0] data;
    data = $urandom;
    // Keep ENABLE mostly low so that ring writes are accepted often
    if ({address[11:2], 2'b00} == `VMD_REG_CTRL && $urandom_range(0, 3) != 0) data[0] = 0;
    if ({address[11:2], 2'b00} == `VMD_REG_CTRL && $urandom_range(0, 7) != 0) data[1] = 0;
    return data;
  endfunction

  // Write address and data channels, driven independently
  always @(posedge clk) begin
    if (!rst_n) begin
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
    if (rst_n && (!s_axil_wvalid || s_axil_wready)) s_axil_wdata <= pick_data(s_axil_awaddr);
  end

  // Scheduler-side events; index increments only while busy, as the scheduler does
  always @(posedge clk) begin
    if (!rst_n) begin
      sched_busy      <= 1'b0;
      sched_idle      <= 1'b1;
      desc_cons_inc   <= 1'b0;
      cpl_event_valid <= 1'b0;
      abort_done      <= 1'b0;
      fatal_valid     <= 1'b0;
    end else begin
      bit busy_next;
      busy_next = ($urandom_range(0, 19) == 0) ? !sched_busy : sched_busy;
      sched_busy <= busy_next;
      sched_idle <= !busy_next && $urandom_range(0, 3) != 0;
      desc_cons_inc <= busy_next && sched_busy && $urandom_range(0, 99) < event_pct;
      cpl_event_valid <= busy_next && sched_busy && $urandom_range(0, 99) < event_pct;
      cpl_event_tag <= $urandom;
      cpl_event_status <= $urandom_range(0, 4);
      cpl_event_detail <= $urandom;
      cpl_event_pivot_blocks <= ($urandom_range(0, 1) == 0) ? 32'd0 : $urandom_range(1, 1000);
      abort_done <= $urandom_range(0, 99) < event_pct / 4;
      fatal_valid <= $urandom_range(0, 99) < event_pct / 4;
      fatal_cause <= $urandom_range(1, 2);
      fatal_index <= $urandom;
    end
  end

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } write_t;

  logic [11:0] aw_queue[$];
  logic [31:0] w_data_queue[$];
  logic [3:0]  w_strb_queue[$];
  logic [1:0]  b_expect[$];
  logic [31:0] r_expect[$];
  logic [1:0]  r_resp_expect[$];
  event_t      pending_event;
  bit          pending_valid;
  bit          bvalid_prev;
  bit          bready_prev;
  bit          busy_prev;
  bit          was_reset;
  longint      release_cycle;
  longint      reads_checked, writes_checked;
  longint      hit_same_address, hit_irq_collision, hit_counter_collision, hit_first_cycle;
  longint      hit_ring_ignored, hit_slverr;
  longint      hit_size_zero, hit_ctrl_in_abort, hit_enable_against_halt;
  logic [11:0] last_write_offset;
  bit          last_write_valid;
  longint      last_apply_cycle;
  longint      last_b_cycle;
  longint      last_r_cycle;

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
      bit write_applied;
      logic [11:0] write_offset;

      if (was_reset) begin
        if (s_axil_awready || s_axil_wready || s_axil_arready)
          fail("ready high in the cycle reset is released");
        if (s_axil_bvalid || s_axil_rvalid) fail("response valid right after reset");
        was_reset = 0;
        release_cycle = cycle;
      end

      // 1. A write shows from the cycle its response appears
      new_b = s_axil_bvalid && (!bvalid_prev || bready_prev);
      write_applied = 0;
      if (new_b) begin
        if (aw_queue.size() == 0 || w_data_queue.size() == 0) fail("write response without a write");
        else begin
          logic [11:0] address;
          address = aw_queue.pop_front();
          write_offset = {address[11:2], 2'b00};
          if (!is_mapped(address)) hit_slverr++;
          if (!(!m_enable && !busy_prev) &&
              (write_offset inside {`VMD_REG_DESC_BASE_LO, `VMD_REG_DESC_SIZE, `VMD_REG_CPL_PROD}))
            hit_ring_ignored++;
          if (pending_valid && pending_event.cpl_event && write_offset == `VMD_REG_CNT_CLEAR)
            hit_counter_collision++;
          if (pending_valid && pending_event.cpl_event && write_offset == `VMD_REG_IRQ_STATUS)
            hit_irq_collision++;
          if (write_offset inside {`VMD_REG_DESC_SIZE, `VMD_REG_CPL_SIZE} && !m_enable &&
              !busy_prev && merge(model_read(address, 0, 0), w_data_queue[0], w_strb_queue[0]) % 16 == 0)
            hit_size_zero++;
          if (write_offset == `VMD_REG_CTRL && m_abort) hit_ctrl_in_abort++;
          if (write_offset == `VMD_REG_CTRL && pending_valid &&
              (pending_event.fatal || pending_event.abort_done) && !m_abort &&
              merge(model_read(address, 0, 0), w_data_queue[0], w_strb_queue[0]) % 2 == 1)
            hit_enable_against_halt++;
          model_write(address, w_data_queue.pop_front(), w_strb_queue.pop_front(),
                      !m_enable && !busy_prev);
          b_expect.push_back(is_mapped(address) ? `VMD_RESP_OKAY : `VMD_RESP_SLVERR);
          write_applied = 1;
        end
      end

      // 2. Events of the previous cycle land after that write
      if (pending_valid) model_event(pending_event);

      // 3. Outputs to the scheduler and the interrupt line match the model
      if (ctrl_enable !== m_enable) fail($sformatf("ctrl_enable %b, model %b", ctrl_enable, m_enable));
      if (ctrl_abort !== m_abort) fail("ctrl_abort differs from model");
      if (desc_base !== {m_desc_base[63:6], 6'd0}) fail("desc_base differs from model");
      if (cpl_base !== {m_cpl_base[63:6], 6'd0}) fail("cpl_base differs from model");
      if (desc_size !== m_desc_size || cpl_size !== m_cpl_size) fail("ring size differs from model");
      if (desc_prod !== (m_desc_prod & mask_of(m_desc_size))) fail("desc_prod differs from model");
      if (desc_cons !== (m_desc_cons & mask_of(m_desc_size))) fail("desc_cons differs from model");
      if (cpl_prod !== (m_cpl_prod & mask_of(m_cpl_size))) fail("cpl_prod differs from model");
      if (cpl_cons !== (m_cpl_cons & mask_of(m_cpl_size))) fail("cpl_cons differs from model");
      if (axi_attr !== {17'd0, m_attr}) fail("axi_attr differs from model");
      if (irq !== |(m_irq_status & m_irq_enable))
        fail($sformatf("irq %b, status %h enable %h", irq, m_irq_status, m_irq_enable));

      // 4. A read samples the registers of its handshake cycle
      if (s_axil_arvalid && s_axil_arready) begin
        logic [11:0] read_offset;
        read_offset = {s_axil_araddr[11:2], 2'b00};
        r_expect.push_back(model_read(s_axil_araddr, sched_busy, sched_idle));
        r_resp_expect.push_back(is_mapped(s_axil_araddr) ? `VMD_RESP_OKAY : `VMD_RESP_SLVERR);
        if (cycle == release_cycle + 1) hit_first_cycle++;
        // The write of the next edge must not be seen by this read
        if (s_axil_bvalid == 0 || s_axil_bready) begin
          if (aw_queue.size() > 0 && w_data_queue.size() > 0 &&
              {aw_queue[0][11:2], 2'b00} == read_offset)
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
          resp = r_resp_expect.pop_front();
          if (s_axil_rdata !== value) fail($sformatf("RDATA %h, expected %h", s_axil_rdata, value));
          if (s_axil_rresp !== resp) fail($sformatf("RRESP %0d, expected %0d", s_axil_rresp, resp));
          reads_checked++;
        end
        last_r_cycle = cycle;
      end
      if ((aw_queue.size() > 0 || b_expect.size() > 0) && cycle - last_b_cycle > 200)
        fail("write stalled for 200 cycles");
      if (r_expect.size() > 0 && cycle - last_r_cycle > 200) fail("read stalled for 200 cycles");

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
  // Sequence: reset, traffic, resets in mid-traffic, a final quiet check
  // ---------------------------------------------------------------------------

  initial begin
    int resets;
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
    first_after_reset = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 100000;
    void'($urandom(seed));
    valid_pct = 60;
    ready_pct = 70;
    event_pct = 10;
    $display("regs seed %0d cycles %0d", seed, run_cycles);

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
    $display("SIZE writes of 0 %0d, CTRL writes during abort %0d, ENABLE 1 against halt %0d",
             hit_size_zero, hit_ctrl_in_abort, hit_enable_against_halt);
    if (hit_same_address == 0 || hit_irq_collision == 0 || hit_counter_collision == 0 ||
        hit_first_cycle == 0 || hit_ring_ignored == 0 || hit_slverr == 0 || hit_size_zero == 0 ||
        hit_ctrl_in_abort == 0 || hit_enable_against_halt == 0)
      fail("a collision case was never reached");
    if (errors == 0) $display("PASS: regs seed %0d", seed);
    else $fatal(1, "FAIL: regs seed %0d, %0d errors", seed, errors);
    $finish;
  end

endmodule
