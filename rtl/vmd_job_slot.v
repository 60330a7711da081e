// Job table slot state and status

`include "vmd_defs.vh"

module vmd_job_slot (
    input wire clk,
    input wire rst_n,

    // Events that name this slot
    input wire                                       alloc,
    input wire [                `VMD_RING_IDX_W-1:0] alloc_index,
    input wire                                       fetch_requesting,
    input wire                                       cancel,
    input wire                                       checked,
    input wire [                   `VMD_FIELD_W-1:0] check_field,
    input wire                                       started,
    input wire                                       skipped,
    input wire                                       flush,
    input wire                                       read_error,
    input wire [                  `VMD_STREAM_W-1:0] read_error_stream,
    input wire [                                1:0] read_error_resp,
    input wire [`VMD_AXI_ADDR_W-`VMD_BEAT_SHIFT-1:0] read_error_beat,
    input wire                                       write_done,
    input wire                                       write_done_err,
    input wire [                                1:0] write_err_resp,
    input wire [                `VMD_AXI_ADDR_W-1:0] write_err_addr,
    input wire [                               31:0] write_llr_bytes,
    input wire                                       write_resp,
    input wire [                               31:0] written_llr_bytes,
    input wire                                       pivot,
    input wire                                       retired,
    input wire                                       purge,

    // Slot state and record fields
    output wire [                2:0] state,
    output wire                       free,
    output wire                       live,
    output wire                       ready,
    output wire                       rejected,
    output wire                       done,
    output wire                       passed,
    output wire                       desc_invalid,
    output wire [   `VMD_FIELD_W-1:0] field,
    output wire                       aborted,
    output wire                       read_failed,
    output wire [                3:0] read_detail,
    output wire [`VMD_AXI_ADDR_W-1:0] read_addr,
    output wire                       write_failed,
    output wire [                1:0] write_resp_code,
    output wire [`VMD_AXI_ADDR_W-1:0] write_addr,
    output wire [               31:0] llr_bytes,
    output wire [               31:0] pivots,
    output wire [               31:0] cycles,
    output wire [`VMD_RING_IDX_W-1:0] index
);

  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;

  // Slot states
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_FETCH = 3'd1;
  localparam [2:0] SLOT_READY = 3'd2;
  localparam [2:0] SLOT_RUN = 3'd3;
  localparam [2:0] SLOT_INVALID = 3'd4;
  localparam [2:0] SLOT_DONE = 3'd5;

  reg [2:0] state_reg;
  reg [`VMD_FIELD_W-1:0] field_reg;
  reg aborted_reg;
  reg rd_err_reg;
  reg [3:0] rd_detail_reg;
  reg [ADDR_W-1:0] rd_addr_reg;
  reg wr_err_reg;
  reg [1:0] wr_resp_reg;
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [31:0] llr_bytes_reg;
  reg [31:0] pivots_reg;
  reg [31:0] cycles_reg;
  reg counting_reg;
  reg [IDX_W-1:0] index_reg;
  reg passed_reg;
  reg wrote_reg;
  reg [31:0] resp_cycles_reg;

  wire running = state_reg == SLOT_RUN;
  wire wr_done = write_done && running;
  wire purged = purge && state_reg != SLOT_FREE;
  wire read_failed_now = read_error && read_error_stream != `VMD_STREAM_DESC && running;
  wire flushed = flush && !wr_done && (state_reg == SLOT_READY || running);
  wire responded = write_resp && running;
  // An aborted job that wrote data ends its count at its last write response
  wire freeze = flushed && wrote_reg;

  // Advance the slot state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= SLOT_FREE;
      counting_reg <= 1'b0;
      rd_err_reg   <= 1'b0;
      wr_err_reg   <= 1'b0;
      aborted_reg  <= 1'b0;
      passed_reg   <= 1'b0;
      wrote_reg    <= 1'b0;
      field_reg    <= `VMD_FIELD_NONE;
    end else begin
      if (alloc) begin
        state_reg    <= SLOT_FETCH;
        counting_reg <= 1'b0;
        rd_err_reg   <= 1'b0;
        wr_err_reg   <= 1'b0;
        aborted_reg  <= 1'b0;
        passed_reg   <= 1'b0;
        wrote_reg    <= 1'b0;
        field_reg    <= `VMD_FIELD_NONE;
      end
      if (responded) begin
        wrote_reg <= 1'b1;
      end
      if (fetch_requesting) begin
        counting_reg <= 1'b1;
      end
      if (cancel) begin
        state_reg    <= SLOT_FREE;
        counting_reg <= 1'b0;
      end
      if (checked) begin
        field_reg <= check_field;
        if (check_field != `VMD_FIELD_NONE) begin
          state_reg <= SLOT_INVALID;
        end else begin
          state_reg <= SLOT_READY;
        end
      end
      if (started) begin
        state_reg  <= SLOT_RUN;
        passed_reg <= 1'b1;
      end
      if (skipped || flush) begin
        passed_reg <= 1'b1;
      end
      if (read_failed_now && !rd_err_reg) begin
        rd_err_reg <= 1'b1;
      end
      if (wr_done) begin
        state_reg    <= SLOT_DONE;
        counting_reg <= 1'b0;
        wr_err_reg   <= write_done_err;
      end
      if (flushed) begin
        state_reg   <= SLOT_DONE;
        aborted_reg <= 1'b1;
      end
      if (freeze) begin
        counting_reg <= 1'b0;
      end
      if (retired || purged) begin
        state_reg    <= SLOT_FREE;
        counting_reg <= 1'b0;
        rd_err_reg   <= 1'b0;
      end
    end
  end

  // Collect the record fields
  always @(posedge clk) begin
    if (alloc) begin
      index_reg <= alloc_index;
      cycles_reg <= 32'd0;
      pivots_reg <= 32'd0;
      llr_bytes_reg <= 32'd0;
    end else begin
      if (freeze) begin
        cycles_reg <= resp_cycles_reg;
      end else if (counting_reg) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
      if (pivot && running) begin
        pivots_reg <= pivots_reg + 1'b1;
      end
    end
    if (read_failed_now && !rd_err_reg) begin
      rd_detail_reg <= {read_error_stream, read_error_resp};
      rd_addr_reg   <= {read_error_beat, {`VMD_BEAT_SHIFT{1'b0}}};
    end
    if (responded) begin
      resp_cycles_reg <= cycles_reg + 1'b1;
    end
    if (wr_done) begin
      wr_resp_reg   <= write_err_resp;
      wr_addr_reg   <= write_err_addr;
      llr_bytes_reg <= write_llr_bytes;
    end
    if (freeze) begin
      llr_bytes_reg <= written_llr_bytes;
    end
  end

  assign state = state_reg;
  assign free = state_reg == SLOT_FREE;
  assign live = state_reg == SLOT_FETCH || state_reg == SLOT_READY || running;
  assign ready = state_reg == SLOT_READY;
  assign rejected = state_reg == SLOT_INVALID;
  assign done = state_reg == SLOT_DONE;
  assign passed = passed_reg;
  assign desc_invalid = state_reg == SLOT_INVALID || field_reg != `VMD_FIELD_NONE;
  assign field = field_reg;
  assign aborted = aborted_reg;
  assign read_failed = rd_err_reg;
  assign read_detail = rd_detail_reg;
  assign read_addr = rd_addr_reg;
  assign write_failed = wr_err_reg;
  assign write_resp_code = wr_resp_reg;
  assign write_addr = wr_addr_reg;
  assign llr_bytes = llr_bytes_reg;
  assign pivots = pivots_reg;
  assign cycles = cycles_reg;
  assign index = index_reg;

endmodule
