// Directed tests of the register pages

localparam logic [1:0] OKAY = `VMD_RESP_OKAY;
localparam logic [1:0] SLVERR = `VMD_RESP_SLVERR;

function automatic logic [11:0] at(input int page, input logic [11:0] offset);
  return {4'(page), offset[7:0]};
endfunction

// Reset value of a register as the register table gives it, with STATUS.IDLE high
function automatic logic [31:0] reset_value(input logic [11:0] offset);
  case (offset)
    `VMD_REG_ID: return 32'h564D_4455;
    `VMD_REG_VERSION: return `VMD_VERSION_VALUE;
    `VMD_REG_STATUS: return 32'h0000_0001;
    `VMD_REG_DESC_SIZE: return 32'h0000_0001;
    `VMD_REG_CPL_SIZE: return 32'h0000_0001;
    `VMD_REG_AXI_ATTR: return 32'h0000_0303;
    `VMD_REG_WEIGHT: return 32'h0000_0001;
    default: return 32'd0;
  endcase
endfunction

task automatic expect_read(input logic [11:0] address, input logic [31:0] value,
                           input logic [1:0] resp_expected = OKAY);
  logic [31:0] data;
  logic [ 1:0] resp;
  axil_read(address, data, resp);
  if (data !== value || resp !== resp_expected)
    fail($sformatf("read %h: %h resp %0d, expected %h resp %0d", address, data, resp, value,
                   resp_expected));
endtask

task automatic write_reg(input logic [11:0] address, input logic [31:0] value,
                         input logic [3:0] strobe = 4'hF, input logic [1:0] resp_expected = OKAY);
  logic [1:0] resp;
  axil_write(address, value, strobe, resp);
  if (resp !== resp_expected)
    fail($sformatf("write %h: resp %0d, expected %0d", address, resp, resp_expected));
endtask

task automatic write_expect(input logic [11:0] address, input logic [31:0] value,
                            input logic [31:0] read_back);
  write_reg(address, value);
  expect_read(address, read_back);
endtask

// A write that must leave the register as it was
task automatic write_ignored(input logic [11:0] address, input logic [31:0] value);
  logic [31:0] earlier;
  logic [ 1:0] resp;
  axil_read(address, earlier, resp);
  write_reg(address, value);
  expect_read(address, earlier);
endtask

// Scheduler-side pulses, one cycle wide
task automatic record_event(input int c, input logic [31:0] tag, input logic [7:0] status,
                            input logic [7:0] detail, input logic [31:0] pivots);
  @(negedge clk);
  cpl_event_valid = CONTEXTS'(1) << c;
  cpl_event_tag = tag;
  cpl_event_status = status;
  cpl_event_detail = detail;
  cpl_event_pivot_blocks = pivots;
  @(negedge clk);
  cpl_event_valid = '0;
endtask

task automatic cons_event(input int c);
  @(negedge clk);
  desc_cons_inc = CONTEXTS'(1) << c;
  @(negedge clk);
  desc_cons_inc = '0;
endtask

task automatic abort_done_event(input logic [CONTEXTS-1:0] contexts);
  @(negedge clk);
  abort_done = contexts;
  @(negedge clk);
  abort_done = '0;
endtask

task automatic fatal_event(input logic [CONTEXTS-1:0] contexts);
  @(negedge clk);
  fatal_valid = contexts;
  for (int c = 0; c < CONTEXTS; c++) begin
    fatal_cause[c] = 2'(1 + c % 2);
    fatal_index[c] = 16'h1000 + 16'(c);
  end
  @(negedge clk);
  fatal_valid = '0;
endtask

task automatic scheduler_idle();
  sched_busy = '0;
  sched_idle = '1;
  desc_cons_inc = '0;
  cpl_event_valid = '0;
  cpl_event_tag = '0;
  cpl_event_status = '0;
  cpl_event_detail = '0;
  cpl_event_pivot_blocks = '0;
  abort_done = '0;
  fatal_valid = '0;
  fatal_cause = '0;
  fatal_index = '0;
endtask

// Every word of the 4 KB space: reset values in mapped offsets, zero and SLVERR elsewhere
task automatic check_reset_values(input string when);
  int mismatches;
  mismatches = errors;
  for (int word = 0; word < 1024; word++) begin
    logic [11:0] address;
    address = 12'(4 * word);
    if (is_mapped(address)) expect_read(address, reset_value(offset_of(address)));
    else expect_read(address, 32'd0, SLVERR);
  end
  $display("reset values of every word %s: %0d mismatches", when, errors - mismatches);
endtask

// Access types of one page, with values that differ from page to page
task automatic check_access_types(input int c);
  logic [31:0] pattern;
  pattern = 32'h0101_0101 * (c + 1);

  // Ring registers, held modulo the ring size
  write_expect(at(c, `VMD_REG_DESC_BASE_LO), 32'hFFFF_FFFF, 32'hFFFF_FFC0);
  write_expect(at(c, `VMD_REG_DESC_BASE_HI), 32'hFFFF_FFFF, 32'hFFFF_FFFF);
  write_reg(at(c, `VMD_REG_DESC_BASE_HI), 32'hA5A5_A5A5, 4'b0100);
  expect_read(at(c, `VMD_REG_DESC_BASE_HI), 32'hFFA5_FFFF);
  write_expect(at(c, `VMD_REG_CPL_BASE_LO), pattern, pattern & 32'hFFFF_FFC0);
  write_expect(at(c, `VMD_REG_CPL_BASE_HI), ~pattern, ~pattern);
  write_expect(at(c, `VMD_REG_DESC_SIZE), 32'hFFFF_FFFF, 32'h0000_000F);
  write_expect(at(c, `VMD_REG_DESC_SIZE), 32'h0000_0000, 32'h0000_000F);
  write_expect(at(c, `VMD_REG_DESC_PROD), 32'hFFFF_FFFF, 32'h0000_7FFF);
  write_expect(at(c, `VMD_REG_DESC_CONS), 32'h0001_2345, 32'h0000_2345);
  write_expect(at(c, `VMD_REG_DESC_SIZE), 32'h0000_0003, 32'h0000_0003);
  expect_read(at(c, `VMD_REG_DESC_PROD), 32'd0);
  expect_read(at(c, `VMD_REG_DESC_CONS), 32'd0);
  write_expect(at(c, `VMD_REG_CPL_SIZE), 32'h0000_0008, 32'h0000_0008);
  write_expect(at(c, `VMD_REG_CPL_PROD), 32'h0000_FFFF, 32'h0000_00FF);
  write_expect(at(c, `VMD_REG_CPL_CONS), 32'h0000_0123, 32'h0000_0023);
  write_expect(at(c, `VMD_REG_CPL_SIZE), 32'(4 + c), 32'(4 + c));
  expect_read(at(c, `VMD_REG_CPL_PROD), 32'd0);
  expect_read(at(c, `VMD_REG_CPL_CONS), 32'd0);

  // Interrupt enables and causes
  write_expect(at(c, `VMD_REG_IRQ_ENABLE), 32'hFFFF_FFFF, 32'h0000_000F);
  write_expect(at(c, `VMD_REG_IRQ_ENABLE), 32'h0000_0000, 32'h0000_0000);
  write_expect(at(c, `VMD_REG_IRQ_STATUS), 32'hFFFF_FFFF, 32'h0000_0000);

  // Read-only registers ignore writes with OKAY, CNT_CLEAR reads zero
  foreach (OFFSETS[i]) begin
    if (OFFSETS[i] inside {`VMD_REG_STATUS, `VMD_REG_LAST_TAG, `VMD_REG_LAST_STATUS,
                           `VMD_REG_CNT_JOBS, `VMD_REG_CNT_DESC_INV, `VMD_REG_CNT_READ_ERR,
                           `VMD_REG_CNT_WRITE_ERR, `VMD_REG_CNT_ABORTED, `VMD_REG_CNT_PIVOT,
                           `VMD_REG_CNT_CLEAR})
      write_expect(at(c, OFFSETS[i]), 32'hFFFF_FFFF, reset_value(OFFSETS[i]));
  end

  // Slice length and weight; a WEIGHT field of 0 is ignored
  if (SLICING) begin
    write_expect(at(c, `VMD_REG_SLICE_PRBS), 32'hFFFF_FFFF, 32'h0000_01FF);
    write_expect(at(c, `VMD_REG_SLICE_PRBS), 32'(16 + c), 32'(16 + c));
    write_expect(at(c, `VMD_REG_WEIGHT), 32'hFFFF_FFFF, 32'h0000_000F);
    write_expect(at(c, `VMD_REG_WEIGHT), 32'h0000_0000, 32'h0000_000F);
    write_expect(at(c, `VMD_REG_WEIGHT), 32'h0000_0030, 32'h0000_000F);
    write_expect(at(c, `VMD_REG_WEIGHT), 32'(2 + c), 32'(2 + c));
  end else begin
    write_reg(at(c, `VMD_REG_SLICE_PRBS), 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_read(at(c, `VMD_REG_SLICE_PRBS), 32'd0, SLVERR);
    write_reg(at(c, `VMD_REG_WEIGHT), 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_read(at(c, `VMD_REG_WEIGHT), 32'd0, SLVERR);
  end

  // Global registers exist in page 0 only
  if (c == 0) begin
    write_expect(at(0, `VMD_REG_ID), 32'hFFFF_FFFF, 32'h564D_4455);
    write_expect(at(0, `VMD_REG_VERSION), 32'hFFFF_FFFF, `VMD_VERSION_VALUE);
    write_expect(at(0, `VMD_REG_AXI_ATTR), 32'hFFFF_FFFF, 32'h0000_7F7F);
    if (axi_attr !== 32'h0000_7F7F) fail("axi_attr does not follow AXI_ATTR");
    write_expect(at(0, `VMD_REG_AXI_ATTR), 32'h0000_0303, 32'h0000_0303);
  end else begin
    foreach (OFFSETS[i]) begin
      if (is_global(OFFSETS[i])) begin
        write_reg(at(c, OFFSETS[i]), 32'hFFFF_FFFF, 4'hF, SLVERR);
        expect_read(at(c, OFFSETS[i]), 32'd0, SLVERR);
      end
    end
    expect_read(at(0, `VMD_REG_AXI_ATTR), 32'h0000_0303);
  end

  // Offsets past the table
  for (logic [11:0] offset = SLICING ? 12'h070 : 12'h068; offset <= 12'h0FC; offset += 12'h4) begin
    write_reg(at(c, offset), 32'hFFFF_FFFF, 4'hF, SLVERR);
    expect_read(at(c, offset), 32'd0, SLVERR);
  end
endtask

// ENABLE and BUSY lock the ring registers of their own context only
task automatic check_enable_and_lock(input int c);
  int other;
  other = (c + 1) % CONTEXTS;
  write_expect(at(c, `VMD_REG_CTRL), 32'h0000_0001, 32'h0000_0001);
  if (ctrl_enable !== CONTEXTS'(1) << c) fail($sformatf("ctrl_enable %b", ctrl_enable));
  write_ignored(at(c, `VMD_REG_DESC_BASE_LO), 32'h0000_1000);
  write_ignored(at(c, `VMD_REG_CPL_SIZE), 32'h0000_0002);
  if (other != c) write_expect(at(other, `VMD_REG_DESC_BASE_LO), 32'h0000_2040, 32'h0000_2040);
  write_expect(at(c, `VMD_REG_DESC_PROD), 32'h0000_0005, 32'h0000_0005);
  write_expect(at(c, `VMD_REG_CTRL), 32'h0000_0000, 32'h0000_0000);

  @(negedge clk);
  sched_busy = CONTEXTS'(1) << c;
  sched_idle = ~(CONTEXTS'(1) << c);
  expect_read(at(c, `VMD_REG_STATUS), 32'h0000_0002);
  if (other != c) expect_read(at(other, `VMD_REG_STATUS), 32'h0000_0001);
  write_ignored(at(c, `VMD_REG_CPL_SIZE), 32'h0000_0002);
  write_ignored(at(c, `VMD_REG_CPL_PROD), 32'h0000_0003);
  write_expect(at(c, `VMD_REG_CPL_CONS), 32'h0000_0003, 32'h0000_0003);
  if (other != c) write_expect(at(other, `VMD_REG_CPL_PROD), 32'h0000_0001, 32'h0000_0001);
  @(negedge clk);
  sched_busy = '0;
  sched_idle = '1;
  write_expect(at(c, `VMD_REG_DESC_BASE_LO), 32'h0000_1000, 32'h0000_1000);
endtask

// Abort of one context while every context is enabled
task automatic check_abort(input int c);
  logic [CONTEXTS-1:0] all;
  all = '1;
  for (int d = 0; d < CONTEXTS; d++) write_reg(at(d, `VMD_REG_CTRL), 32'h0000_0001);
  write_expect(at(c, `VMD_REG_CTRL), 32'h0000_0002, 32'h0000_0002);
  if (ctrl_abort !== CONTEXTS'(1) << c || ctrl_enable !== (all & ~(CONTEXTS'(1) << c)))
    fail($sformatf("abort of context %0d: ctrl_abort %b ctrl_enable %b", c, ctrl_abort,
                   ctrl_enable));

  // CTRL of the aborting context ignores writes, other pages take them
  write_expect(at(c, `VMD_REG_CTRL), 32'h0000_0001, 32'h0000_0002);
  write_expect(at(c, `VMD_REG_CTRL), 32'h0000_0003, 32'h0000_0002);
  for (int d = 0; d < CONTEXTS; d++) begin
    if (d != c) begin
      write_expect(at(d, `VMD_REG_CTRL), 32'h0000_0000, 32'h0000_0000);
      write_expect(at(d, `VMD_REG_CTRL), 32'h0000_0001, 32'h0000_0001);
    end
  end

  // The abort completes in its own page
  abort_done_event(CONTEXTS'(1) << c);
  expect_read(at(c, `VMD_REG_CTRL), 32'h0000_0000);
  expect_read(at(c, `VMD_REG_STATUS), 32'h0000_0005);
  expect_read(at(c, `VMD_REG_IRQ_STATUS), 32'h0000_0004);
  for (int d = 0; d < CONTEXTS; d++) begin
    if (d != c) begin
      expect_read(at(d, `VMD_REG_STATUS), 32'h0000_0001);
      expect_read(at(d, `VMD_REG_IRQ_STATUS), 32'h0000_0000);
    end
  end
  if (irq !== '0) fail("irq high with every cause disabled");
  write_expect(at(c, `VMD_REG_CTRL), 32'h0000_0001, 32'h0000_0001);
  expect_read(at(c, `VMD_REG_STATUS), 32'h0000_0001);
  write_expect(at(c, `VMD_REG_IRQ_STATUS), 32'h0000_0004, 32'h0000_0000);
  for (int d = 0; d < CONTEXTS; d++) write_reg(at(d, `VMD_REG_CTRL), 32'h0000_0000);
endtask

// Each line follows its own page's causes and enables
task automatic check_interrupts(input int c);
  for (int d = 0; d < CONTEXTS; d++) write_reg(at(d, `VMD_REG_IRQ_ENABLE), 32'h0000_000F);
  sched_busy = '1;
  record_event(c, 32'hC0DE_0000 + c, `VMD_ST_READ_ERROR, 8'h06, 32'd0);
  sched_busy = '0;
  @(negedge clk);
  if (irq !== CONTEXTS'(1) << c) fail($sformatf("record of context %0d: irq %b", c, irq));
  expect_read(at(c, `VMD_REG_IRQ_STATUS), 32'h0000_0003);

  // Clear without the byte strobe, then one cause at a time
  write_reg(at(c, `VMD_REG_IRQ_STATUS), 32'h0000_000F, 4'b1110);
  expect_read(at(c, `VMD_REG_IRQ_STATUS), 32'h0000_0003);
  write_expect(at(c, `VMD_REG_IRQ_STATUS), 32'h0000_0001, 32'h0000_0002);
  if (irq !== CONTEXTS'(1) << c) fail("irq low with JOB_ERROR still set");
  write_expect(at(c, `VMD_REG_IRQ_ENABLE), 32'h0000_000D, 32'h0000_000D);
  if (irq !== '0) fail("irq high with its cause disabled");
  write_expect(at(c, `VMD_REG_IRQ_ENABLE), 32'h0000_000F, 32'h0000_000F);
  if (irq !== CONTEXTS'(1) << c) fail("irq low after the cause was enabled again");
  write_expect(at(c, `VMD_REG_IRQ_STATUS), 32'h0000_0002, 32'h0000_0000);
  if (irq !== '0) fail("irq high after the clear");
endtask

// Two contexts halt in one cycle, each with its own cause and index
task automatic check_two_halts();
  logic [CONTEXTS-1:0] pair;
  pair = CONTEXTS'(1) | (CONTEXTS'(1) << (CONTEXTS - 1));
  for (int d = 0; d < CONTEXTS; d++) write_reg(at(d, `VMD_REG_CTRL), 32'h0000_0001);
  fatal_event(pair);
  @(negedge clk);
  if (irq !== pair) fail($sformatf("fatal halts: irq %b", irq));
  if (ctrl_enable !== (~pair & {CONTEXTS{1'b1}})) fail($sformatf("halts: ctrl_enable %b", ctrl_enable));
  for (int d = 0; d < CONTEXTS; d++) begin
    if (pair[d]) begin
      expect_read(at(d, `VMD_REG_STATUS), {16'h1000 + 16'(d), 10'd0, 2'(1 + d % 2), 4'b1001});
      expect_read(at(d, `VMD_REG_IRQ_STATUS), 32'h0000_0008);
      write_expect(at(d, `VMD_REG_CTRL), 32'h0000_0001, 32'h0000_0001);
      expect_read(at(d, `VMD_REG_STATUS), 32'h0000_0001);
      write_reg(at(d, `VMD_REG_IRQ_STATUS), 32'h0000_0008);
    end else begin
      expect_read(at(d, `VMD_REG_STATUS), 32'h0000_0001);
    end
    write_reg(at(d, `VMD_REG_CTRL), 32'h0000_0000);
  end
endtask

// Records and descriptor counts land in their own context's counters
task automatic check_records();
  logic [31:0] jobs[CONTEXTS], desc_inv[CONTEXTS], read_err[CONTEXTS], write_err[CONTEXTS];
  logic [31:0] aborted[CONTEXTS], pivots[CONTEXTS], last_tag[CONTEXTS], last_status[CONTEXTS];
  logic [31:0] cpl_prod_start[CONTEXTS], desc_cons_start[CONTEXTS];
  logic [ 1:0] resp;
  int fetched[CONTEXTS];
  for (int c = 0; c < CONTEXTS; c++) begin
    write_reg(at(c, `VMD_REG_CNT_CLEAR), 32'h0000_003F);
    axil_read(at(c, `VMD_REG_LAST_TAG), last_tag[c], resp);
    axil_read(at(c, `VMD_REG_LAST_STATUS), last_status[c], resp);
    axil_read(at(c, `VMD_REG_CPL_PROD), cpl_prod_start[c], resp);
    axil_read(at(c, `VMD_REG_DESC_CONS), desc_cons_start[c], resp);
    jobs[c] = 0;
    desc_inv[c] = 0;
    read_err[c] = 0;
    write_err[c] = 0;
    aborted[c] = 0;
    pivots[c] = 0;
    fetched[c] = 0;
  end
  sched_busy = '1;
  for (int n = 0; n < 40; n++) begin
    int c;
    logic [7:0] status;
    logic [7:0] detail;
    logic [31:0] tag;
    logic [31:0] count;
    c = $urandom_range(0, CONTEXTS - 1);
    status = 8'($urandom_range(0, 4));
    detail = 8'($urandom);
    tag = $urandom;
    count = ($urandom_range(0, 2) == 0) ? 32'($urandom_range(1, 500)) : 32'd0;
    cons_event(c);
    fetched[c]++;
    record_event(c, tag, status, detail, count);
    jobs[c]++;
    if (status == 1) desc_inv[c]++;
    if (status == 2) read_err[c]++;
    if (status == 3) write_err[c]++;
    if (status == 4) aborted[c]++;
    pivots[c] += count;
    last_tag[c] = tag;
    last_status[c] = {15'd0, count != 0, detail, status};
  end
  sched_busy = '0;
  for (int c = 0; c < CONTEXTS; c++) begin
    expect_read(at(c, `VMD_REG_CNT_JOBS), jobs[c]);
    expect_read(at(c, `VMD_REG_CNT_DESC_INV), desc_inv[c]);
    expect_read(at(c, `VMD_REG_CNT_READ_ERR), read_err[c]);
    expect_read(at(c, `VMD_REG_CNT_WRITE_ERR), write_err[c]);
    expect_read(at(c, `VMD_REG_CNT_ABORTED), aborted[c]);
    expect_read(at(c, `VMD_REG_CNT_PIVOT), pivots[c]);
    expect_read(at(c, `VMD_REG_LAST_TAG), last_tag[c]);
    expect_read(at(c, `VMD_REG_LAST_STATUS), last_status[c]);
    expect_read(at(c, `VMD_REG_CPL_PROD), (cpl_prod_start[c] + jobs[c]) % (1 << (4 + c)));
    expect_read(at(c, `VMD_REG_DESC_CONS), (desc_cons_start[c] + fetched[c]) % 8);
  end

  // Clear the counters of one page with strobes, the others keep theirs
  write_reg(at(CONTEXTS - 1, `VMD_REG_CNT_CLEAR), 32'h0000_003F, 4'b0010);
  expect_read(at(CONTEXTS - 1, `VMD_REG_CNT_JOBS), jobs[CONTEXTS-1]);
  write_reg(at(CONTEXTS - 1, `VMD_REG_CNT_CLEAR), 32'h0000_003F);
  for (int c = 0; c < CONTEXTS; c++) begin
    expect_read(at(c, `VMD_REG_CNT_JOBS), (c == CONTEXTS - 1) ? 32'd0 : jobs[c]);
    expect_read(at(c, `VMD_REG_CNT_PIVOT), (c == CONTEXTS - 1) ? 32'd0 : pivots[c]);
  end
endtask

// Writes and events of the other pages leave page 0 as it was
task automatic check_page_zero_alone();
  logic [31:0] earlier[28];
  logic [31:0] value;
  logic [ 1:0] resp;
  logic [63:0] desc_base_before;
  logic [15:0] cpl_prod_before;
  foreach (OFFSETS[i]) axil_read(at(0, OFFSETS[i]), earlier[i], resp);
  desc_base_before = desc_base[0];
  cpl_prod_before = cpl_prod[0];
  for (int c = 1; c < CONTEXTS; c++) begin
    foreach (OFFSETS[i]) write_reg(at(c, OFFSETS[i]), $urandom, 4'($urandom),
                                   is_mapped(at(c, OFFSETS[i])) ? OKAY : SLVERR);
    sched_busy = CONTEXTS'(1) << c;
    record_event(c, $urandom, `VMD_ST_ABORTED, 8'd0, 32'd3);
    cons_event(c);
    sched_busy = '0;
    abort_done_event(CONTEXTS'(1) << c);
    fatal_event(CONTEXTS'(1) << c);
  end
  foreach (OFFSETS[i]) begin
    axil_read(at(0, OFFSETS[i]), value, resp);
    if (value !== earlier[i])
      fail($sformatf("page 0 offset %h changed from %h to %h", OFFSETS[i], earlier[i], value));
  end
  if (desc_base[0] !== desc_base_before || cpl_prod[0] !== cpl_prod_before)
    fail("context 0's ring outputs changed");
  $display("page 0 unchanged by %0d other pages", CONTEXTS - 1);
endtask

// Reset with a write, a read and events in flight, then an access in the first cycle
task automatic reset_in_traffic();
  @(negedge clk);
  s_axil_awaddr  = at(CONTEXTS - 1, `VMD_REG_SLICE_PRBS);
  s_axil_awvalid = 1'b1;
  s_axil_wdata   = 32'h0000_0055;
  s_axil_wstrb   = 4'hF;
  s_axil_wvalid  = 1'b1;
  s_axil_araddr  = at(CONTEXTS - 1, `VMD_REG_DESC_BASE_LO);
  s_axil_arvalid = 1'b1;
  sched_busy     = '1;
  cpl_event_valid = CONTEXTS'(1);
  fatal_valid    = '1;
  @(negedge clk);
  rst_n = 1'b0;
  axil_idle();
  scheduler_idle();
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  expect_read(at(CONTEXTS - 1, `VMD_REG_STATUS), 32'h0000_0001);
endtask

task automatic run_pages();
  longint first_hits;
  axil_idle();
  scheduler_idle();
  rst_n = 1'b0;
  repeat (4) @(negedge clk);

  // A read of the last page's STATUS in the first cycle after reset
  rst_n = 1'b1;
  first_hits = hit_first_cycle;
  expect_read(at(CONTEXTS - 1, `VMD_REG_STATUS), 32'h0000_0001);
  if (hit_first_cycle != first_hits + 1) fail("the first read was not taken in the first cycle");

  check_reset_values("after reset");
  for (int c = 0; c < CONTEXTS; c++) check_access_types(c);
  for (int c = 0; c < CONTEXTS; c++) begin
    expect_read(at(c, `VMD_REG_CPL_SIZE), 32'(4 + c));
    if (SLICING) begin
      expect_read(at(c, `VMD_REG_SLICE_PRBS), 32'(16 + c));
      expect_read(at(c, `VMD_REG_WEIGHT), 32'(2 + c));
      if (slice_prbs[c] !== 9'(16 + c) || weight[c] !== 4'(2 + c))
        fail($sformatf("context %0d: slice_prbs %0d weight %0d", c, slice_prbs[c], weight[c]));
    end
  end
  $display("access types of %0d pages checked", CONTEXTS);

  for (int c = 0; c < CONTEXTS; c++) check_enable_and_lock(c);
  for (int c = 0; c < CONTEXTS; c++) check_abort(c);
  $display("enable, ring locks and abort per context checked");
  for (int c = 0; c < CONTEXTS; c++) check_interrupts(c);
  check_two_halts();
  $display("interrupt lines and halts per context checked");
  check_records();
  $display("counters and last records per context checked");
  check_page_zero_alone();

  first_hits = hit_first_cycle;
  reset_in_traffic();
  if (hit_first_cycle != first_hits + 1) fail("the read after reset was not taken in its first cycle");
  check_reset_values("after a reset in traffic");
  $display("%0d reads and %0d writes checked against the model", reads_checked, writes_checked);
endtask
