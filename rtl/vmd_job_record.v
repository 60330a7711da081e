// Job record: one job's fields and the sums over its slices

`include "vmd_defs.vh"

module vmd_job_record (
    input wire clk,
    input wire rst_n,

    // Fetch
    input wire                       alloc,
    input wire [`VMD_RING_IDX_W-1:0] alloc_index,
    input wire                       requesting,
    input wire                       release_fetch,
    input wire                       tag_valid,
    input wire [               31:0] tag_data,
    input wire                       checked,
    input wire [   `VMD_FIELD_W-1:0] check_field,

    // Slices
    input wire        pick,
    input wire        pick_last,
    input wire        retire,
    input wire [31:0] retire_llr_bytes,
    input wire [15:0] retire_pivots,
    input wire        retire_aborted,
    input wire        slice_resp,

    // Errors, abort and the written record
    input wire                       error_valid,
    input wire                       error_write,
    input wire [                3:0] error_detail,
    input wire [`VMD_AXI_ADDR_W-1:0] error_addr,
    input wire                       abort_close,
    input wire                       written,

    // Record fields
    output wire                       busy,
    output wire                       ready,
    output wire                       failed,
    output wire                       invalid,
    output wire [                1:0] open,
    output wire [               31:0] tag,
    output wire [`VMD_RING_IDX_W-1:0] index,
    output wire [   `VMD_FIELD_W-1:0] field,
    output wire                       failed_write,
    output wire [                3:0] failed_detail,
    output wire [`VMD_AXI_ADDR_W-1:0] failed_addr,
    output wire                       aborted,
    output wire [               31:0] llr_bytes,
    output wire [               31:0] pivots,
    output wire [               31:0] cycles
);

  reg busy_reg;
  reg counting_reg;
  reg closed_reg;
  reg [1:0] open_reg;
  reg [`VMD_FIELD_W-1:0] field_reg;
  reg failed_reg;
  reg failed_write_reg;
  reg [3:0] failed_detail_reg;
  reg [`VMD_AXI_ADDR_W-1:0] failed_addr_reg;
  reg aborted_reg;
  reg wrote_reg;
  reg [31:0] tag_reg;
  reg [`VMD_RING_IDX_W-1:0] index_reg;
  reg [31:0] llr_bytes_reg;
  reg [31:0] pivots_reg;
  reg [31:0] cycles_reg;
  reg [31:0] resp_cycles_reg;

  wire [31:0] cycles_next = cycles_reg + 1'b1;
  wire invalid_now = field_reg != `VMD_FIELD_NONE;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= 1'b0;
      counting_reg <= 1'b0;
      closed_reg   <= 1'b0;
      open_reg     <= 2'd0;
      field_reg    <= `VMD_FIELD_NONE;
      failed_reg   <= 1'b0;
      aborted_reg  <= 1'b0;
      wrote_reg    <= 1'b0;
    end else begin
      if (alloc) begin
        busy_reg     <= 1'b1;
        counting_reg <= 1'b0;
        closed_reg   <= 1'b0;
        open_reg     <= 2'd0;
        field_reg    <= `VMD_FIELD_NONE;
        failed_reg   <= 1'b0;
        aborted_reg  <= 1'b0;
        wrote_reg    <= 1'b0;
      end
      if (requesting) begin
        counting_reg <= 1'b1;
      end
      if (checked) begin
        field_reg <= check_field;
      end

      // Count open slices
      open_reg <= open_reg + (pick ? 2'd1 : 2'd0) - (retire ? 2'd1 : 2'd0);
      if (pick && pick_last) begin
        closed_reg <= 1'b1;
      end
      if (retire && retire_aborted) begin
        aborted_reg <= 1'b1;
      end
      if (slice_resp) begin
        wrote_reg <= 1'b1;
      end

      // Keep the first error and stop picking
      if (error_valid && !failed_reg) begin
        failed_reg <= 1'b1;
        closed_reg <= 1'b1;
      end
      if (abort_close) begin
        aborted_reg <= 1'b1;
        closed_reg  <= 1'b1;
      end
      if (release_fetch || written) begin
        busy_reg     <= 1'b0;
        counting_reg <= 1'b0;
      end
    end
  end

  // Collect the record fields
  always @(posedge clk) begin
    if (alloc) begin
      index_reg     <= alloc_index;
      cycles_reg    <= 32'd0;
      llr_bytes_reg <= 32'd0;
      pivots_reg    <= 32'd0;
    end else begin
      if (counting_reg) begin
        cycles_reg <= cycles_next;
      end
      if (retire) begin
        llr_bytes_reg <= llr_bytes_reg + retire_llr_bytes;
        pivots_reg    <= pivots_reg + {16'd0, retire_pivots};
      end
    end
    if (tag_valid) begin
      tag_reg <= tag_data;
    end
    if (slice_resp) begin
      resp_cycles_reg <= cycles_next;
    end
    if (error_valid && !failed_reg) begin
      failed_write_reg  <= error_write;
      failed_detail_reg <= error_detail;
      failed_addr_reg   <= error_addr;
    end
  end

  // End at the last data write response, or count to the record without one
  assign cycles = wrote_reg ? resp_cycles_reg : cycles_reg;

  assign busy = busy_reg;
  assign ready = busy_reg && (invalid_now || (closed_reg && open_reg == 2'd0));
  assign failed = failed_reg;
  assign invalid = invalid_now;
  assign open = open_reg;
  assign tag = tag_reg;
  assign index = index_reg;
  assign field = field_reg;
  assign failed_write = failed_write_reg;
  assign failed_detail = failed_detail_reg;
  assign failed_addr = failed_addr_reg;
  assign aborted = aborted_reg;
  assign llr_bytes = llr_bytes_reg;
  assign pivots = pivots_reg;

endmodule
