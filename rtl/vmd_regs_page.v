// Register page of one context

`include "vmd_defs.vh"

module vmd_regs_page #(
    parameter SLICING = 1
) (
    input wire clk,
    input wire rst_n,

    // Access from the slave, offsets with the page field cleared
    input  wire                        write_valid,
    input  wire [`VMD_AXIL_ADDR_W-1:0] write_offset,
    input  wire [`VMD_AXIL_DATA_W-1:0] write_data,
    input  wire [`VMD_AXIL_STRB_W-1:0] write_strobe,
    input  wire [`VMD_AXIL_ADDR_W-1:0] read_offset,
    output wire [`VMD_AXIL_DATA_W-1:0] read_data,
    output wire                        irq,

    // Control and ring state to the scheduler
    output wire                             ctrl_enable,
    output wire                             ctrl_abort,
    output wire [      `VMD_AXI_ADDR_W-1:0] desc_base,
    output wire [     `VMD_RING_LOG2_W-1:0] desc_size,
    output wire [      `VMD_RING_IDX_W-1:0] desc_prod,
    output wire [      `VMD_RING_IDX_W-1:0] desc_cons,
    output wire [      `VMD_AXI_ADDR_W-1:0] cpl_base,
    output wire [     `VMD_RING_LOG2_W-1:0] cpl_size,
    output wire [      `VMD_RING_IDX_W-1:0] cpl_prod,
    output wire [      `VMD_RING_IDX_W-1:0] cpl_cons,
    output wire [`VMD_CTX_SLICE_PRBS_W-1:0] slice_prbs,
    output wire [    `VMD_CTX_WEIGHT_W-1:0] weight,

    // Status and events from the scheduler
    input wire                       sched_idle,
    input wire                       sched_busy,
    input wire                       desc_cons_inc,
    input wire                       cpl_event_valid,
    input wire [               31:0] cpl_event_tag,
    input wire [  `VMD_STATUS_W-1:0] cpl_event_status,
    input wire [   `VMD_FIELD_W-1:0] cpl_event_detail,
    input wire [               31:0] cpl_event_pivot_blocks,
    input wire                       abort_done,
    input wire                       fatal_valid,
    input wire [   `VMD_FATAL_W-1:0] fatal_cause,
    input wire [`VMD_RING_IDX_W-1:0] fatal_index
);

  localparam ADDR_W = `VMD_AXIL_ADDR_W;
  localparam DATA_W = `VMD_AXIL_DATA_W;
  localparam STRB_W = `VMD_AXIL_STRB_W;
  localparam IDX_W = `VMD_RING_IDX_W;
  localparam LOG2_W = `VMD_RING_LOG2_W;
  localparam IRQ_W = `VMD_IRQ_W;
  localparam CNT_N = `VMD_CNT_N;
  localparam SLICE_W = `VMD_CTX_SLICE_PRBS_W;
  localparam WEIGHT_W = `VMD_CTX_WEIGHT_W;
  localparam BASE_KEEP = 64 - `VMD_BEAT_SHIFT;

  // Apply byte strobes to a 32-bit register image
  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] new_value;
    input [STRB_W-1:0] strobe;
    integer byte_index;
    begin
      for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
        merge[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8]
                                                    : old_value[8*byte_index+:8];
      end
    end
  endfunction

  // Index mask for a ring of 2^size entries
  function [IDX_W-1:0] ring_mask;
    input [LOG2_W-1:0] size;
    begin
      ring_mask = ~({IDX_W{1'b1}} << size);
    end
  endfunction

  // Registers
  reg enable_reg;
  reg abort_reg;
  reg abort_done_reg;
  reg halted_reg;
  reg [`VMD_FATAL_W-1:0] fatal_cause_reg;
  reg [IDX_W-1:0] fatal_index_reg;
  reg [BASE_KEEP-1:0] desc_base_reg;
  reg [LOG2_W-1:0] desc_size_reg;
  reg [IDX_W-1:0] desc_prod_reg;
  reg [IDX_W-1:0] desc_cons_reg;
  reg [BASE_KEEP-1:0] cpl_base_reg;
  reg [LOG2_W-1:0] cpl_size_reg;
  reg [IDX_W-1:0] cpl_prod_reg;
  reg [IDX_W-1:0] cpl_cons_reg;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [31:0] last_tag_reg;
  reg [16:0] last_status_reg;
  reg [31:0] counter_reg[0:CNT_N-1];
  wire [SLICE_W-1:0] slice_prbs_value;
  wire [WEIGHT_W-1:0] weight_value;

  wire [IDX_W-1:0] desc_mask = ring_mask(desc_size_reg);
  wire [IDX_W-1:0] cpl_mask = ring_mask(cpl_size_reg);

  // Decode the write in its apply cycle
  wire [DATA_W-1:0] write_image;
  wire [DATA_W-1:0] write_merged = merge(write_image, write_data, write_strobe);
  wire ring_write_ok = ~enable_reg & ~sched_busy;
  wire size_zero = write_merged[LOG2_W-1:0] == {LOG2_W{1'b0}};
  wire desc_size_write = write_valid && write_offset == `VMD_REG_DESC_SIZE && ring_write_ok &&
                         !size_zero;
  wire cpl_size_write = write_valid && write_offset == `VMD_REG_CPL_SIZE && ring_write_ok &&
                        !size_zero;
  // CTRL writes have no effect during an abort, and an abort request overrides ENABLE
  wire write_ctrl = write_valid && write_offset == `VMD_REG_CTRL && !abort_reg;
  wire abort_set = write_ctrl && write_strobe[0] && write_data[`VMD_CTRL_ABORT];
  wire enable_write = write_ctrl && !abort_set;
  wire enable_set = enable_write && write_merged[`VMD_CTRL_ENABLE];
  wire write_irq_status = write_valid && write_offset == `VMD_REG_IRQ_STATUS;
  wire write_cnt_clear = write_valid && write_offset == `VMD_REG_CNT_CLEAR;
  wire [DATA_W-1:0] strobed_word = merge(32'd0, write_data, write_strobe);
  wire [IRQ_W-1:0] irq_clear = {IRQ_W{write_irq_status}} & strobed_word[IRQ_W-1:0];

  // Control and status
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg      <= 1'b0;
      abort_reg       <= 1'b0;
      abort_done_reg  <= 1'b0;
      halted_reg      <= 1'b0;
      fatal_cause_reg <= `VMD_FATAL_NONE;
      fatal_index_reg <= {IDX_W{1'b0}};
    end else begin
      if (enable_write) begin
        enable_reg <= write_merged[`VMD_CTRL_ENABLE];
      end
      if (abort_set) begin
        enable_reg <= 1'b0;
        abort_reg  <= 1'b1;
      end
      if (enable_set) begin
        abort_done_reg  <= 1'b0;
        halted_reg      <= 1'b0;
        fatal_cause_reg <= `VMD_FATAL_NONE;
        fatal_index_reg <= {IDX_W{1'b0}};
      end

      // Events from the scheduler land after a write in the same cycle
      if (abort_done) begin
        enable_reg     <= 1'b0;
        abort_reg      <= 1'b0;
        abort_done_reg <= 1'b1;
      end
      if (fatal_valid) begin
        enable_reg      <= 1'b0;
        halted_reg      <= 1'b1;
        fatal_cause_reg <= fatal_cause;
        fatal_index_reg <= fatal_index;
      end
    end
  end

  // Ring registers
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_base_reg <= {BASE_KEEP{1'b0}};
      desc_size_reg <= `VMD_RING_LOG2_MIN;
      desc_prod_reg <= {IDX_W{1'b0}};
      desc_cons_reg <= {IDX_W{1'b0}};
      cpl_base_reg  <= {BASE_KEEP{1'b0}};
      cpl_size_reg  <= `VMD_RING_LOG2_MIN;
      cpl_prod_reg  <= {IDX_W{1'b0}};
      cpl_cons_reg  <= {IDX_W{1'b0}};
    end else begin
      if (write_valid) begin
        case (write_offset)
          `VMD_REG_DESC_BASE_LO: if (ring_write_ok) desc_base_reg[25:0] <= write_merged[31:6];
          `VMD_REG_DESC_BASE_HI: if (ring_write_ok) desc_base_reg[BASE_KEEP-1:26] <= write_merged;
          `VMD_REG_DESC_SIZE: if (desc_size_write) desc_size_reg <= write_merged[LOG2_W-1:0];
          `VMD_REG_DESC_PROD: desc_prod_reg <= write_merged[IDX_W-1:0];
          `VMD_REG_DESC_CONS: if (ring_write_ok) desc_cons_reg <= write_merged[IDX_W-1:0];
          `VMD_REG_CPL_BASE_LO: if (ring_write_ok) cpl_base_reg[25:0] <= write_merged[31:6];
          `VMD_REG_CPL_BASE_HI: if (ring_write_ok) cpl_base_reg[BASE_KEEP-1:26] <= write_merged;
          `VMD_REG_CPL_SIZE: if (cpl_size_write) cpl_size_reg <= write_merged[LOG2_W-1:0];
          `VMD_REG_CPL_PROD: if (ring_write_ok) cpl_prod_reg <= write_merged[IDX_W-1:0];
          `VMD_REG_CPL_CONS: cpl_cons_reg <= write_merged[IDX_W-1:0];
          default: ;
        endcase
      end

      // Clear both indices of a resized ring
      if (desc_size_write) begin
        desc_prod_reg <= {IDX_W{1'b0}};
        desc_cons_reg <= {IDX_W{1'b0}};
      end
      if (cpl_size_write) begin
        cpl_prod_reg <= {IDX_W{1'b0}};
        cpl_cons_reg <= {IDX_W{1'b0}};
      end

      // Advance the indices owned by the scheduler
      if (desc_cons_inc) begin
        desc_cons_reg <= (desc_cons_reg + 1'b1) & desc_mask;
      end
      if (cpl_event_valid) begin
        cpl_prod_reg <= (cpl_prod_reg + 1'b1) & cpl_mask;
      end
    end
  end

  // Interrupt status, enable and line
  wire [IRQ_W-1:0] irq_event;
  wire [IRQ_W-1:0] irq_status_next;
  reg  [IRQ_W-1:0] irq_enable_next;

  assign irq_event[`VMD_IRQ_JOB_DONE] = cpl_event_valid;
  assign irq_event[`VMD_IRQ_JOB_ERROR] = cpl_event_valid && cpl_event_status != `VMD_ST_OK;
  assign irq_event[`VMD_IRQ_ABORT_DONE] = abort_done;
  assign irq_event[`VMD_IRQ_FATAL] = fatal_valid;
  assign irq_status_next = (irq_status_reg & ~irq_clear) | irq_event;

  always @(*) begin
    irq_enable_next = irq_enable_reg;
    if (write_valid && write_offset == `VMD_REG_IRQ_ENABLE) begin
      irq_enable_next = write_merged[IRQ_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_reg;

  // Last completion
  always @(posedge clk) begin
    if (!rst_n) begin
      last_tag_reg    <= 32'd0;
      last_status_reg <= 17'd0;
    end else if (cpl_event_valid) begin
      last_tag_reg    <= cpl_event_tag;
      last_status_reg <= {cpl_event_pivot_blocks != 32'd0, cpl_event_detail, cpl_event_status};
    end
  end

  // Counters: a clear and an increment in one cycle leave the increment
  wire [CNT_N-1:0] counter_clear = {CNT_N{write_cnt_clear}} & strobed_word[CNT_N-1:0];
  wire [     31:0] counter_add                                                        [0:CNT_N-1];

  assign counter_add[`VMD_CNT_JOBS] = {31'd0, cpl_event_valid};
  assign counter_add[`VMD_CNT_DESC_INV] = {
    31'd0, cpl_event_valid && cpl_event_status == `VMD_ST_DESC_INVALID
  };
  assign counter_add[`VMD_CNT_READ_ERR] = {
    31'd0, cpl_event_valid && cpl_event_status == `VMD_ST_READ_ERROR
  };
  assign counter_add[`VMD_CNT_WRITE_ERR] = {
    31'd0, cpl_event_valid && cpl_event_status == `VMD_ST_WRITE_ERROR
  };
  assign counter_add[`VMD_CNT_ABORTED] = {
    31'd0, cpl_event_valid && cpl_event_status == `VMD_ST_ABORTED
  };
  assign counter_add[`VMD_CNT_PIVOT] = cpl_event_valid ? cpl_event_pivot_blocks : 32'd0;

  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < CNT_N; counter_index = counter_index + 1
    ) begin : gen_counter
      always @(posedge clk) begin
        if (!rst_n) begin
          counter_reg[counter_index] <= 32'd0;
        end else if (counter_clear[counter_index]) begin
          counter_reg[counter_index] <= counter_add[counter_index];
        end else begin
          counter_reg[counter_index] <= counter_reg[counter_index] + counter_add[counter_index];
        end
      end
    end
  endgenerate

  // Slice length and weight, absent from a single-context map
  generate
    if (SLICING) begin : gen_slicing
      reg [ SLICE_W-1:0] slice_prbs_reg;
      reg [WEIGHT_W-1:0] weight_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          slice_prbs_reg <= {SLICE_W{1'b0}};
          weight_reg     <= `VMD_CTX_WEIGHT_MIN;
        end else if (write_valid) begin
          if (write_offset == `VMD_REG_SLICE_PRBS) begin
            slice_prbs_reg <= write_merged[SLICE_W-1:0];
          end
          if (write_offset == `VMD_REG_WEIGHT && write_merged[WEIGHT_W-1:0] != {WEIGHT_W{1'b0}}) begin
            weight_reg <= write_merged[WEIGHT_W-1:0];
          end
        end
      end

      assign slice_prbs_value = slice_prbs_reg;
      assign weight_value = weight_reg;
    end else begin : gen_single
      assign slice_prbs_value = {SLICE_W{1'b0}};
      assign weight_value = `VMD_CTX_WEIGHT_MIN;
    end
  endgenerate

  wire [DATA_W-1:0] status_word;

  assign status_word = {
    fatal_index_reg, 10'd0, fatal_cause_reg, halted_reg, abort_done_reg, sched_busy, sched_idle
  };

  // Register image at an offset, before any write of this cycle
  function [DATA_W-1:0] image;
    input [ADDR_W-1:0] offset;
    begin
      case (offset)
        `VMD_REG_CTRL: image = {30'd0, abort_reg, enable_reg};
        `VMD_REG_STATUS: image = status_word;
        `VMD_REG_DESC_BASE_LO: image = {desc_base_reg[25:0], 6'd0};
        `VMD_REG_DESC_BASE_HI: image = desc_base_reg[BASE_KEEP-1:26];
        `VMD_REG_DESC_SIZE: image = {28'd0, desc_size_reg};
        `VMD_REG_DESC_PROD: image = {16'd0, desc_prod_reg & desc_mask};
        `VMD_REG_DESC_CONS: image = {16'd0, desc_cons_reg & desc_mask};
        `VMD_REG_CPL_BASE_LO: image = {cpl_base_reg[25:0], 6'd0};
        `VMD_REG_CPL_BASE_HI: image = cpl_base_reg[BASE_KEEP-1:26];
        `VMD_REG_CPL_SIZE: image = {28'd0, cpl_size_reg};
        `VMD_REG_CPL_PROD: image = {16'd0, cpl_prod_reg & cpl_mask};
        `VMD_REG_CPL_CONS: image = {16'd0, cpl_cons_reg & cpl_mask};
        `VMD_REG_IRQ_STATUS: image = {28'd0, irq_status_reg};
        `VMD_REG_IRQ_ENABLE: image = {28'd0, irq_enable_reg};
        `VMD_REG_LAST_TAG: image = last_tag_reg;
        `VMD_REG_LAST_STATUS: image = {15'd0, last_status_reg};
        `VMD_REG_CNT_JOBS: image = counter_reg[`VMD_CNT_JOBS];
        `VMD_REG_CNT_DESC_INV: image = counter_reg[`VMD_CNT_DESC_INV];
        `VMD_REG_CNT_READ_ERR: image = counter_reg[`VMD_CNT_READ_ERR];
        `VMD_REG_CNT_WRITE_ERR: image = counter_reg[`VMD_CNT_WRITE_ERR];
        `VMD_REG_CNT_ABORTED: image = counter_reg[`VMD_CNT_ABORTED];
        `VMD_REG_CNT_PIVOT: image = counter_reg[`VMD_CNT_PIVOT];
        `VMD_REG_SLICE_PRBS: image = {{(DATA_W - SLICE_W) {1'b0}}, slice_prbs_value};
        `VMD_REG_WEIGHT: image = SLICING ? {{(DATA_W - WEIGHT_W) {1'b0}}, weight_value} : 32'd0;
        default: image = 32'd0;
      endcase
    end
  endfunction

  assign read_data   = image(read_offset);
  assign write_image = image(write_offset);

  // Bits that hold no state here
  wire unused_bits = &{1'b0, strobed_word[31:6]};

  // Outputs to the scheduler
  assign ctrl_enable = enable_reg;
  assign ctrl_abort  = abort_reg;
  assign desc_base   = {desc_base_reg, 6'd0};
  assign desc_size   = desc_size_reg;
  assign desc_prod   = desc_prod_reg & desc_mask;
  assign desc_cons   = desc_cons_reg & desc_mask;
  assign cpl_base    = {cpl_base_reg, 6'd0};
  assign cpl_size    = cpl_size_reg;
  assign cpl_prod    = cpl_prod_reg & cpl_mask;
  assign cpl_cons    = cpl_cons_reg & cpl_mask;
  assign slice_prbs  = slice_prbs_value;
  assign weight      = weight_value;

endmodule
