// Register file and AXI4-Lite slave

`include "vmd_defs.vh"

module vmd_regs #(
    parameter CONTEXTS = `VMD_CTX_MAX
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [`VMD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                 2:0] s_axil_awprot,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [`VMD_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`VMD_AXIL_STRB_W-1:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`VMD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                 2:0] s_axil_arprot,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [`VMD_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [        CONTEXTS-1:0] irq,

    // Control and ring state to the scheduler, context c at index c
    output wire [                      CONTEXTS-1:0] ctrl_enable,
    output wire [                      CONTEXTS-1:0] ctrl_abort,
    output wire [      CONTEXTS*`VMD_AXI_ADDR_W-1:0] desc_base,
    output wire [     CONTEXTS*`VMD_RING_LOG2_W-1:0] desc_size,
    output wire [      CONTEXTS*`VMD_RING_IDX_W-1:0] desc_prod,
    output wire [      CONTEXTS*`VMD_RING_IDX_W-1:0] desc_cons,
    output wire [      CONTEXTS*`VMD_AXI_ADDR_W-1:0] cpl_base,
    output wire [     CONTEXTS*`VMD_RING_LOG2_W-1:0] cpl_size,
    output wire [      CONTEXTS*`VMD_RING_IDX_W-1:0] cpl_prod,
    output wire [      CONTEXTS*`VMD_RING_IDX_W-1:0] cpl_cons,
    output wire [CONTEXTS*`VMD_CTX_SLICE_PRBS_W-1:0] slice_prbs,
    output wire [    CONTEXTS*`VMD_CTX_WEIGHT_W-1:0] weight,
    output wire [                              31:0] axi_attr,

    // Status and events from the scheduler; one record event at a time
    input wire [                CONTEXTS-1:0] sched_idle,
    input wire [                CONTEXTS-1:0] sched_busy,
    input wire [                CONTEXTS-1:0] desc_cons_inc,
    input wire [                CONTEXTS-1:0] cpl_event_valid,
    input wire [                        31:0] cpl_event_tag,
    input wire [           `VMD_STATUS_W-1:0] cpl_event_status,
    input wire [            `VMD_FIELD_W-1:0] cpl_event_detail,
    input wire [                        31:0] cpl_event_pivot_blocks,
    input wire [                CONTEXTS-1:0] abort_done,
    input wire [                CONTEXTS-1:0] fatal_valid,
    input wire [   CONTEXTS*`VMD_FATAL_W-1:0] fatal_cause,
    input wire [CONTEXTS*`VMD_RING_IDX_W-1:0] fatal_index
);

  localparam ADDR_W = `VMD_AXIL_ADDR_W;
  localparam DATA_W = `VMD_AXIL_DATA_W;
  localparam STRB_W = `VMD_AXIL_STRB_W;
  localparam PAGE_SHIFT = `VMD_CTX_PAGE_SHIFT;
  localparam PAGE_W = ADDR_W - PAGE_SHIFT;
  localparam IDX_W = `VMD_RING_IDX_W;
  localparam LOG2_W = `VMD_RING_LOG2_W;
  localparam AXI_ADDR_W = `VMD_AXI_ADDR_W;
  localparam FATAL_W = `VMD_FATAL_W;
  localparam SLICE_W = `VMD_CTX_SLICE_PRBS_W;
  localparam WEIGHT_W = `VMD_CTX_WEIGHT_W;
  localparam [31:0] RESET_ATTR = `VMD_ATTR_RESET;

  // One context keeps the map of interface version 1.0, without SLICE_PRBS and WEIGHT
  localparam SLICING = CONTEXTS > 1;
  localparam [31:0] CONTEXT_COUNT = CONTEXTS;
  localparam [PAGE_W:0] PAGE_COUNT = CONTEXT_COUNT[PAGE_W:0];
  localparam [ADDR_W-1:0] LAST_OFFSET = SLICING ? `VMD_REG_WEIGHT : `VMD_REG_AXI_ATTR;

  // Offset within its page, page field cleared
  function [ADDR_W-1:0] page_offset;
    input [PAGE_SHIFT-3:0] word;
    begin
      page_offset = {{PAGE_W{1'b0}}, word, 2'b00};
    end
  endfunction

  // Registers of page 0 only
  function global_offset;
    input [ADDR_W-1:0] offset;
    begin
      global_offset = offset == `VMD_REG_ID || offset == `VMD_REG_VERSION ||
               offset == `VMD_REG_AXI_ATTR;
    end
  endfunction

  // Addresses that decode to a register
  function mapped;
    input [ADDR_W-3:0] word;
    reg [PAGE_W-1:0] page;
    reg [ADDR_W-1:0] offset;
    begin
      page = word[ADDR_W-3:PAGE_SHIFT-2];
      offset = page_offset(word[PAGE_SHIFT-3:0]);
      mapped = {1'b0, page} < PAGE_COUNT && offset <= LAST_OFFSET &&
          (page == 0 || !global_offset(offset));
    end
  endfunction

  // Registers
  reg ready_en_reg;
  reg aw_full_reg;
  reg [ADDR_W-1:0] aw_addr_reg;
  reg w_full_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg [STRB_W-1:0] w_strb_reg;
  reg b_valid_reg;
  reg [1:0] b_resp_reg;
  reg r_valid_reg;
  reg [DATA_W-1:0] r_data_reg;
  reg [1:0] r_resp_reg;
  reg [14:0] axi_attr_reg;

  // Write channel: one address and one data entry, drained into B. The readies come from
  // registers only, so BREADY never reaches AWREADY or WREADY in the same cycle.
  wire write_fire = aw_full_reg & w_full_reg & (~b_valid_reg | s_axil_bready);
  wire aw_fire = s_axil_awvalid & s_axil_awready;
  wire w_fire = s_axil_wvalid & s_axil_wready;

  assign s_axil_awready = ready_en_reg & ~aw_full_reg;
  assign s_axil_wready  = ready_en_reg & ~w_full_reg;
  assign s_axil_bvalid  = b_valid_reg;
  assign s_axil_bresp   = b_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_en_reg <= 1'b0;
      aw_full_reg  <= 1'b0;
      w_full_reg   <= 1'b0;
      b_valid_reg  <= 1'b0;
      b_resp_reg   <= `VMD_RESP_OKAY;
    end else begin
      ready_en_reg <= 1'b1;
      if (aw_fire) begin
        aw_full_reg <= 1'b1;
      end else if (write_fire) begin
        aw_full_reg <= 1'b0;
      end
      if (w_fire) begin
        w_full_reg <= 1'b1;
      end else if (write_fire) begin
        w_full_reg <= 1'b0;
      end
      if (write_fire) begin
        b_valid_reg <= 1'b1;
        b_resp_reg  <= mapped(aw_addr_reg[ADDR_W-1:2]) ? `VMD_RESP_OKAY : `VMD_RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Decode the write in its apply cycle
  wire [PAGE_W-1:0] write_page = aw_addr_reg[ADDR_W-1:PAGE_SHIFT];
  wire [ADDR_W-1:0] write_offset = page_offset(aw_addr_reg[PAGE_SHIFT-1:2]);
  wire [14:0] attr_merged = {
    w_strb_reg[1] ? w_data_reg[14:8] : axi_attr_reg[14:8],
    w_strb_reg[0] ? w_data_reg[7:0] : axi_attr_reg[7:0]
  };

  // Bus attributes
  always @(posedge clk) begin
    if (!rst_n) begin
      axi_attr_reg <= RESET_ATTR[14:0];
    end else if (write_fire && write_page == {PAGE_W{1'b0}} &&
                 write_offset == `VMD_REG_AXI_ATTR) begin
      axi_attr_reg <= attr_merged & 15'h7F7F;
    end
  end

  // Read decode: the value sampled is the one before a same-cycle write
  wire read_fire = s_axil_arvalid & s_axil_arready;
  wire [PAGE_W-1:0] read_page = s_axil_araddr[ADDR_W-1:PAGE_SHIFT];
  wire [ADDR_W-1:0] read_offset = page_offset(s_axil_araddr[PAGE_SHIFT-1:2]);
  wire [CONTEXTS*DATA_W-1:0] page_read_data;
  reg [DATA_W-1:0] global_value;
  reg [DATA_W-1:0] page_value;
  integer read_index;

  always @(*) begin
    global_value = 32'd0;
    if (read_page == {PAGE_W{1'b0}}) begin
      case (read_offset)
        `VMD_REG_ID:       global_value = `VMD_ID_VALUE;
        `VMD_REG_VERSION:  global_value = `VMD_VERSION_VALUE;
        `VMD_REG_AXI_ATTR: global_value = {17'd0, axi_attr_reg};
        default:           global_value = 32'd0;
      endcase
    end
  end

  // Select the page; a page at or past CONTEXTS reads zero
  always @(*) begin
    page_value = 32'd0;
    for (read_index = 0; read_index < CONTEXTS; read_index = read_index + 1) begin
      if (read_page == read_index[PAGE_W-1:0]) begin
        page_value = page_read_data[read_index*DATA_W+:DATA_W];
      end
    end
  end

  // Take a read only into an empty response slot, so RREADY never reaches ARREADY
  assign s_axil_arready = ready_en_reg & ~r_valid_reg;
  assign s_axil_rvalid  = r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = r_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_resp_reg  <= `VMD_RESP_OKAY;
      r_data_reg  <= 32'd0;
    end else if (read_fire) begin
      r_valid_reg <= 1'b1;
      r_resp_reg  <= mapped(s_axil_araddr[ADDR_W-1:2]) ? `VMD_RESP_OKAY : `VMD_RESP_SLVERR;
      r_data_reg  <= global_value | page_value;
    end else if (s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  // Context pages
  wire [CONTEXTS-1:0] page_write;

  genvar context_index;
  generate
    for (
        context_index = 0; context_index < CONTEXTS; context_index = context_index + 1
    ) begin : gen_page
      assign page_write[context_index] = write_fire && write_page == context_index;

      vmd_regs_page #(
          .SLICING(SLICING)
      ) u_page (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .write_valid           (page_write[context_index]),
          .write_offset          (write_offset),
          .write_data            (w_data_reg),
          .write_strobe          (w_strb_reg),
          .read_offset           (read_offset),
          .read_data             (page_read_data[context_index*DATA_W+:DATA_W]),
          .irq                   (irq[context_index]),
          .ctrl_enable           (ctrl_enable[context_index]),
          .ctrl_abort            (ctrl_abort[context_index]),
          .desc_base             (desc_base[context_index*AXI_ADDR_W+:AXI_ADDR_W]),
          .desc_size             (desc_size[context_index*LOG2_W+:LOG2_W]),
          .desc_prod             (desc_prod[context_index*IDX_W+:IDX_W]),
          .desc_cons             (desc_cons[context_index*IDX_W+:IDX_W]),
          .cpl_base              (cpl_base[context_index*AXI_ADDR_W+:AXI_ADDR_W]),
          .cpl_size              (cpl_size[context_index*LOG2_W+:LOG2_W]),
          .cpl_prod              (cpl_prod[context_index*IDX_W+:IDX_W]),
          .cpl_cons              (cpl_cons[context_index*IDX_W+:IDX_W]),
          .slice_prbs            (slice_prbs[context_index*SLICE_W+:SLICE_W]),
          .weight                (weight[context_index*WEIGHT_W+:WEIGHT_W]),
          .sched_idle            (sched_idle[context_index]),
          .sched_busy            (sched_busy[context_index]),
          .desc_cons_inc         (desc_cons_inc[context_index]),
          .cpl_event_valid       (cpl_event_valid[context_index]),
          .cpl_event_tag         (cpl_event_tag),
          .cpl_event_status      (cpl_event_status),
          .cpl_event_detail      (cpl_event_detail),
          .cpl_event_pivot_blocks(cpl_event_pivot_blocks),
          .abort_done            (abort_done[context_index]),
          .fatal_valid           (fatal_valid[context_index]),
          .fatal_cause           (fatal_cause[context_index*FATAL_W+:FATAL_W]),
          .fatal_index           (fatal_index[context_index*IDX_W+:IDX_W])
      );
    end
  endgenerate

  // Inputs and bits that hold no state here
  wire unused_bits = &{
    1'b0,
    s_axil_awprot,
    s_axil_arprot,
    s_axil_araddr[1:0],
    aw_addr_reg[1:0],
    w_data_reg[31:15],
    w_strb_reg[3:2]
  };

  assign axi_attr = {17'd0, axi_attr_reg};

endmodule
