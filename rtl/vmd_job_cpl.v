// Completion records in descriptor order

`include "vmd_defs.vh"

module vmd_job_cpl (
    input wire clk,
    input wire rst_n,

    // Completion ring
    input wire [ `VMD_AXI_ADDR_W-1:0] cpl_base,
    input wire [`VMD_RING_LOG2_W-1:0] cpl_size,
    input wire [ `VMD_RING_IDX_W-1:0] cpl_prod,
    input wire [ `VMD_RING_IDX_W-1:0] cpl_cons,

    // Table head, muxed by head_ptr
    output wire [    `VMD_SLOT_W-1:0] head_ptr,
    input  wire                       head_ready,
    input  wire [               31:0] head_tag,
    input  wire                       head_invalid,
    input  wire [   `VMD_FIELD_W-1:0] head_field,
    input  wire                       head_read_failed,
    input  wire [                3:0] head_read_detail,
    input  wire [`VMD_AXI_ADDR_W-1:0] head_read_addr,
    input  wire                       head_write_failed,
    input  wire [                1:0] head_write_resp,
    input  wire [`VMD_AXI_ADDR_W-1:0] head_write_addr,
    input  wire                       head_aborted,
    input  wire [               31:0] head_llr_bytes,
    input  wire [               31:0] head_pivots,
    input  wire [               31:0] head_cycles,
    input  wire [`VMD_RING_IDX_W-1:0] head_index,

    // Halt and purge
    input wire                   kill,
    input wire                   purge,
    input wire [`VMD_SLOT_W-1:0] alloc_ptr,

    // Record write port
    output wire                       cpl_valid,
    input  wire                       cpl_ready,
    output wire [`VMD_AXI_ADDR_W-1:0] cpl_addr,
    output wire [`VMD_AXI_DATA_W-1:0] cpl_data,
    input  wire                       cpl_done_valid,
    input  wire                       cpl_done_err,

    // Written records
    output wire                       cpl_retire,
    output wire                       cpl_failed,
    output wire [`VMD_RING_IDX_W-1:0] cpl_failed_index,
    output wire                       cpl_idle,
    output wire [                2:0] cpl_state,
    output wire                       event_valid,
    output wire [               31:0] event_tag,
    output wire [  `VMD_STATUS_W-1:0] event_status,
    output wire [   `VMD_FIELD_W-1:0] event_detail,
    output wire [               31:0] event_pivot_blocks
);

  localparam SLOTS = `VMD_SLOTS;
  localparam SLOT_W = `VMD_SLOT_W;
  localparam BEAT_W = `VMD_AXI_DATA_W;
  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;

  // Completion states
  localparam [2:0] CPL_IDLE = 3'd0;
  localparam [2:0] CPL_BUILD = 3'd1;
  localparam [2:0] CPL_ADDR_HI = 3'd2;
  localparam [2:0] CPL_SPACE = 3'd3;
  localparam [2:0] CPL_REQ = 3'd4;
  localparam [2:0] CPL_RESP = 3'd5;

  reg [2:0] cpl_state_reg;
  reg [SLOT_W-1:0] head_ptr_reg;
  reg [32:0] cpl_addr_lo_reg;
  reg [ADDR_W-1:0] cpl_addr_reg;
  reg cpl_valid_reg;
  reg cpl_full_reg;
  reg [31:0] rec_tag_reg;
  reg [`VMD_STATUS_W-1:0] rec_status_reg;
  reg [`VMD_FIELD_W-1:0] rec_detail_reg;
  reg [ADDR_W-1:0] rec_addr_reg;
  reg [31:0] rec_pivots_reg;
  reg [31:0] rec_llr_bytes_reg;
  reg [31:0] rec_cycles_reg;
  reg [IDX_W-1:0] rec_index_reg;
  reg [IDX_W-1:0] rec_cpl_index_reg;
  reg event_valid_reg;

  wire [IDX_W-1:0] cpl_mask = ~({IDX_W{1'b1}} << cpl_size);
  wire cpl_start = cpl_state_reg == CPL_IDLE && !kill && head_ready;

  assign cpl_retire = cpl_state_reg == CPL_RESP && cpl_done_valid;
  assign cpl_failed = cpl_retire && cpl_done_err;

  // Track a full completion ring one cycle behind the indices
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_full_reg <= 1'b1;
    end else begin
      cpl_full_reg <= ((cpl_prod + 1'b1) & cpl_mask) == cpl_cons;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_state_reg   <= CPL_IDLE;
      cpl_valid_reg   <= 1'b0;
      head_ptr_reg    <= {SLOT_W{1'b0}};
      event_valid_reg <= 1'b0;
    end else begin
      event_valid_reg <= cpl_retire && !cpl_done_err;
      case (cpl_state_reg)
        CPL_IDLE: begin
          if (cpl_start) begin
            cpl_state_reg <= CPL_BUILD;
          end
        end
        CPL_BUILD: begin
          cpl_state_reg <= CPL_ADDR_HI;
        end
        CPL_ADDR_HI: begin
          cpl_state_reg <= CPL_SPACE;
        end
        CPL_SPACE: begin
          if (!cpl_full_reg) begin
            cpl_state_reg <= CPL_REQ;
            cpl_valid_reg <= 1'b1;
          end
        end
        CPL_REQ: begin
          if (cpl_ready) begin
            cpl_state_reg <= CPL_RESP;
            cpl_valid_reg <= 1'b0;
          end
        end
        CPL_RESP: begin
          if (cpl_done_valid) begin
            cpl_state_reg <= CPL_IDLE;
            head_ptr_reg  <= (head_ptr_reg == SLOTS - 1) ? {SLOT_W{1'b0}} : head_ptr_reg + 1'b1;
          end
        end
        default: cpl_state_reg <= CPL_IDLE;
      endcase

      // Purge empties the whole table, so the head restarts at the next allocation
      if (purge) begin
        head_ptr_reg <= alloc_ptr;
      end
    end
  end

  // Resolve the head job's status and build its record
  always @(posedge clk) begin
    if (cpl_state_reg == CPL_BUILD) begin
      cpl_addr_lo_reg   <= {1'b0, cpl_base[31:0]} + {11'd0, cpl_prod, 6'd0};
      rec_cpl_index_reg <= cpl_prod;
      rec_tag_reg       <= head_tag;
      rec_pivots_reg    <= head_pivots;
      rec_index_reg     <= head_index;
      rec_llr_bytes_reg <= head_llr_bytes;
      if (head_invalid) begin
        rec_status_reg <= `VMD_ST_DESC_INVALID;
        rec_detail_reg <= head_field;
        rec_addr_reg   <= {ADDR_W{1'b0}};
      end else if (head_read_failed) begin
        rec_status_reg <= `VMD_ST_READ_ERROR;
        rec_detail_reg <= {4'd0, head_read_detail};
        rec_addr_reg   <= head_read_addr;
      end else if (head_write_failed) begin
        rec_status_reg <= `VMD_ST_WRITE_ERROR;
        rec_detail_reg <= {4'd0, `VMD_STREAM_WRITE, head_write_resp};
        rec_addr_reg   <= head_write_addr;
      end else if (head_aborted) begin
        rec_status_reg <= `VMD_ST_ABORTED;
        rec_detail_reg <= {`VMD_FIELD_W{1'b0}};
        rec_addr_reg   <= {ADDR_W{1'b0}};
      end else begin
        rec_status_reg <= `VMD_ST_OK;
        rec_detail_reg <= {`VMD_FIELD_W{1'b0}};
        rec_addr_reg   <= {ADDR_W{1'b0}};
      end
    end
    if (cpl_state_reg == CPL_ADDR_HI) begin
      cpl_addr_reg <= {cpl_base[ADDR_W-1:32] + cpl_addr_lo_reg[32], cpl_addr_lo_reg[31:0]};
    end

    // Take the cycle count as the record issues; a job that wrote no data counts until here
    if (cpl_state_reg == CPL_SPACE && !cpl_full_reg) begin
      rec_cycles_reg <= head_cycles;
    end
  end

  reg [BEAT_W-1:0] record;

  always @(*) begin
    record                      = {BEAT_W{1'b0}};
    record[`VMD_C_TAG]          = rec_tag_reg;
    record[`VMD_C_STATUS]       = rec_status_reg;
    record[`VMD_C_DETAIL]       = rec_detail_reg;
    record[`VMD_C_FLAGS]        = {7'd0, rec_pivots_reg != 32'd0};
    record[`VMD_C_DESC_INDEX]   = rec_index_reg;
    record[`VMD_C_PIVOT_BLOCKS] = rec_pivots_reg;
    record[`VMD_C_ERROR_ADDR]   = rec_addr_reg;
    record[`VMD_C_LLR_BYTES]    = rec_llr_bytes_reg;
    record[`VMD_C_CYCLES]       = rec_cycles_reg;
  end

  assign cpl_valid = cpl_valid_reg;
  assign cpl_addr = cpl_addr_reg;
  assign cpl_data = record;

  assign head_ptr = head_ptr_reg;
  assign cpl_failed_index = rec_cpl_index_reg;
  assign cpl_idle = cpl_state_reg == CPL_IDLE;
  assign cpl_state = cpl_state_reg;
  assign event_valid = event_valid_reg;
  assign event_tag = rec_tag_reg;
  assign event_status = rec_status_reg;
  assign event_detail = rec_detail_reg;
  assign event_pivot_blocks = rec_pivots_reg;

endmodule
