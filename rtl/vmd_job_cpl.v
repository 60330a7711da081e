// Completion records, in order within a context and in turn across contexts

`include "vmd_defs.vh"

module vmd_job_cpl #(
    parameter CONTEXTS = 1,
    parameter CTX_W    = (CONTEXTS > 2) ? 2 : 1,
    parameter SEQ_W    = 2
) (
    input wire clk,
    input wire rst_n,

    // Completion rings
    input wire [CONTEXTS*`VMD_AXI_ADDR_W-1:0] cpl_base,
    input wire [CONTEXTS*`VMD_RING_IDX_W-1:0] cpl_prod,

    // Records at each context's write count
    input  wire [      CONTEXTS-1:0] record_ready,
    input  wire [      CONTEXTS-1:0] kill,
    input  wire [      CONTEXTS-1:0] ctx_busy,
    input  wire [CONTEXTS*SEQ_W-1:0] fetch_seq,
    output wire [CONTEXTS*SEQ_W-1:0] write_seq,

    // Selected record, muxed by head_ctx and head_seq
    output wire [          CTX_W-1:0] head_ctx,
    output wire [          SEQ_W-1:0] head_seq,
    input  wire [               31:0] head_tag,
    input  wire                       head_invalid,
    input  wire [   `VMD_FIELD_W-1:0] head_field,
    input  wire                       head_failed,
    input  wire                       head_failed_write,
    input  wire [                3:0] head_failed_detail,
    input  wire [`VMD_AXI_ADDR_W-1:0] head_failed_addr,
    input  wire                       head_aborted,
    input  wire [               31:0] head_llr_bytes,
    input  wire [               31:0] head_pivots,
    input  wire [               31:0] head_cycles,
    input  wire [`VMD_RING_IDX_W-1:0] head_index,

    // Record write port
    output wire                       cpl_valid,
    input  wire                       cpl_ready,
    output wire [`VMD_AXI_ADDR_W-1:0] cpl_addr,
    output wire [`VMD_AXI_DATA_W-1:0] cpl_data,
    input  wire                       cpl_done_valid,
    input  wire                       cpl_done_err,

    // Written records
    output wire [       CONTEXTS-1:0] cpl_failed,
    output wire [`VMD_RING_IDX_W-1:0] cpl_failed_index,
    output wire                       cpl_idle,
    output wire [                2:0] cpl_state,
    output wire [       CONTEXTS-1:0] event_valid,
    output wire [          SEQ_W-1:0] event_seq,
    output wire [               31:0] event_tag,
    output wire [  `VMD_STATUS_W-1:0] event_status,
    output wire [   `VMD_FIELD_W-1:0] event_detail,
    output wire [               31:0] event_pivot_blocks
);

  localparam BEAT_W = `VMD_AXI_DATA_W;
  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;
  localparam [CTX_W:0] CTX_COUNT = CONTEXTS[CTX_W:0];
  localparam [CTX_W-1:0] LAST_CTX = CTX_COUNT[CTX_W-1:0] - 1'b1;
  localparam integer LAST_SEQ_INDEX = 2;
  localparam [SEQ_W-1:0] LAST_SEQ = LAST_SEQ_INDEX[SEQ_W-1:0];

  // Completion states
  localparam [2:0] CPL_IDLE = 3'd0;
  localparam [2:0] CPL_BUILD = 3'd1;
  localparam [2:0] CPL_ADDR_HI = 3'd2;
  localparam [2:0] CPL_SPACE = 3'd3;
  localparam [2:0] CPL_REQ = 3'd4;
  localparam [2:0] CPL_RESP = 3'd5;

  reg [2:0] cpl_state_reg;
  reg [CTX_W-1:0] head_ctx_reg;
  reg [SEQ_W-1:0] head_seq_reg;
  reg [CTX_W-1:0] last_ctx_reg;
  reg [CONTEXTS*SEQ_W-1:0] write_seq_reg;
  reg [32:0] cpl_addr_lo_reg;
  reg [ADDR_W-1:0] cpl_addr_reg;
  reg cpl_valid_reg;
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

  wire retire = cpl_state_reg == CPL_RESP && cpl_done_valid;

  // Take the first ready context after the one written last
  wire [CONTEXTS-1:0] candidates = record_ready & ~kill;
  reg [CTX_W-1:0] next_ctx;
  reg found;
  integer step;
  reg [CTX_W:0] probe;

  always @(*) begin
    next_ctx = last_ctx_reg;
    found    = 1'b0;
    for (step = 1; step <= CONTEXTS; step = step + 1) begin
      probe = {1'b0, last_ctx_reg} + step[CTX_W:0];
      if (probe >= CTX_COUNT) begin
        probe = probe - CTX_COUNT;
      end
      if (!found && candidates[probe[CTX_W-1:0]]) begin
        found    = 1'b1;
        next_ctx = probe[CTX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_state_reg   <= CPL_IDLE;
      cpl_valid_reg   <= 1'b0;
      head_ctx_reg    <= {CTX_W{1'b0}};
      head_seq_reg    <= {SEQ_W{1'b0}};
      last_ctx_reg    <= LAST_CTX;
      event_valid_reg <= 1'b0;
    end else begin
      event_valid_reg <= retire && !cpl_done_err;
      case (cpl_state_reg)
        CPL_IDLE: begin
          if (found) begin
            cpl_state_reg <= CPL_BUILD;
            head_ctx_reg  <= next_ctx;
            head_seq_reg  <= write_seq_reg[SEQ_W*next_ctx+:SEQ_W];
          end
        end
        CPL_BUILD: begin
          cpl_state_reg <= CPL_ADDR_HI;
        end
        CPL_ADDR_HI: begin
          cpl_state_reg <= CPL_SPACE;
        end
        // The entry was reserved at the fetch, so the record never waits for space
        CPL_SPACE: begin
          cpl_state_reg <= CPL_REQ;
          cpl_valid_reg <= 1'b1;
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
            last_ctx_reg  <= head_ctx_reg;
          end
        end
        default: cpl_state_reg <= CPL_IDLE;
      endcase
    end
  end

  // Step the write count per record, and follow the fetch count once a context is empty
  genvar ctx_g;
  generate
    for (ctx_g = 0; ctx_g < CONTEXTS; ctx_g = ctx_g + 1) begin : gen_seq
      wire [SEQ_W-1:0] count = write_seq_reg[SEQ_W*ctx_g+:SEQ_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          write_seq_reg[SEQ_W*ctx_g+:SEQ_W] <= {SEQ_W{1'b0}};
        end else if (retire && head_ctx_reg == ctx_g) begin
          write_seq_reg[SEQ_W*ctx_g+:SEQ_W] <= (count == LAST_SEQ) ? {SEQ_W{1'b0}} : count + 1'b1;
        end else if (!ctx_busy[ctx_g]) begin
          write_seq_reg[SEQ_W*ctx_g+:SEQ_W] <= fetch_seq[SEQ_W*ctx_g+:SEQ_W];
        end
      end

      assign event_valid[ctx_g] = event_valid_reg && head_ctx_reg == ctx_g;
      assign cpl_failed[ctx_g]  = retire && cpl_done_err && head_ctx_reg == ctx_g;
    end
  endgenerate

  // Resolve the record's status and build it
  always @(posedge clk) begin
    if (cpl_state_reg == CPL_BUILD) begin
      cpl_addr_lo_reg <= {1'b0, cpl_base[ADDR_W*head_ctx_reg+:32]} +
          {11'd0, cpl_prod[IDX_W*head_ctx_reg+:IDX_W], 6'd0};
      rec_cpl_index_reg <= cpl_prod[IDX_W*head_ctx_reg+:IDX_W];
      rec_tag_reg <= head_tag;
      rec_pivots_reg <= head_pivots;
      rec_index_reg <= head_index;
      rec_llr_bytes_reg <= head_llr_bytes;
      if (head_invalid) begin
        rec_status_reg <= `VMD_ST_DESC_INVALID;
        rec_detail_reg <= head_field;
        rec_addr_reg   <= {ADDR_W{1'b0}};
      end else if (head_failed) begin
        rec_status_reg <= head_failed_write ? `VMD_ST_WRITE_ERROR : `VMD_ST_READ_ERROR;
        rec_detail_reg <= {4'd0, head_failed_detail};
        rec_addr_reg   <= head_failed_addr;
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
      cpl_addr_reg <= {
        cpl_base[ADDR_W*head_ctx_reg+32+:32] + cpl_addr_lo_reg[32], cpl_addr_lo_reg[31:0]
      };
    end

    // Take the cycle count as the record issues; a job that wrote no data counts until here
    if (cpl_state_reg == CPL_SPACE) begin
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

  assign write_seq = write_seq_reg;
  assign head_ctx = head_ctx_reg;
  assign head_seq = head_seq_reg;
  assign cpl_failed_index = rec_cpl_index_reg;
  assign cpl_idle = cpl_state_reg == CPL_IDLE;
  assign cpl_state = cpl_state_reg;
  assign event_seq = head_seq_reg;
  assign event_tag = rec_tag_reg;
  assign event_status = rec_status_reg;
  assign event_detail = rec_detail_reg;
  assign event_pivot_blocks = rec_pivots_reg;

endmodule
