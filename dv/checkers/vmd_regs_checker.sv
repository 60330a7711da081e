// Register file checker

`include "vmd_defs.vh"

module vmd_regs_checker #(
    parameter int CONTEXTS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                write_fire,
    input logic [        11:0] aw_addr,
    input logic [CONTEXTS-1:0] page_write,
    input logic                bvalid,
    input logic                bready,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [        11:0] araddr,
    input logic                rvalid,
    input logic [         1:0] rresp,
    input logic [        31:0] rdata,
    input logic [CONTEXTS-1:0] irq,
    input logic [CONTEXTS-1:0] cpl_event_valid
);

  // Known at time zero so that the first reset cycle, whose flops are still unknown, is skipped
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  // Mapped offsets of a page: ID, VERSION and AXI_ATTR in page 0 only, and SLICE_PRBS and
  // WEIGHT only with more than one context
  function automatic bit mapped(input logic [11:0] address);
    logic [3:0] page;
    logic [11:0] offset;
    page   = address[11:8];
    offset = {4'd0, address[7:2], 2'b00};
    if (page >= CONTEXTS) return 0;
    if (offset > (CONTEXTS > 1 ? `VMD_REG_WEIGHT : `VMD_REG_AXI_ATTR)) return 0;
    if (page != 0 && offset inside {`VMD_REG_ID, `VMD_REG_VERSION, `VMD_REG_AXI_ATTR}) return 0;
    return 1;
  endfunction

  // Every line low through reset and in the cycle it is released
  a_irq_quiet_after_reset : assert property (@(posedge clk) in_reset |-> irq == '0);

  // A write reaches the page it addresses and no other
  a_one_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    page_write == (write_fire && aw_addr[11:8] < CONTEXTS ? CONTEXTS'(1) << aw_addr[11:8] : '0));

  function automatic logic [1:0] response(input logic [11:0] address);
    return mapped(address) ? `VMD_RESP_OKAY : `VMD_RESP_SLVERR;
  endfunction

  // Unmapped offsets answer SLVERR and read zero, mapped ones answer OKAY
  a_write_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_fire |=> bvalid && bresp == response($past(aw_addr)));
  a_read_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && arready |=> rvalid && rresp == response($past(araddr)));
  a_unmapped_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && rresp == `VMD_RESP_SLVERR |-> rdata == 32'd0);

  // One record is written at a time, so its payload is shared by the contexts
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cpl_event_valid));

endmodule
