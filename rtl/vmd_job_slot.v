// Job table entry: one slice and its figures

`include "vmd_defs.vh"

module vmd_job_slot #(
    parameter CTX_W = 1,
    parameter SEQ_W = 2
) (
    input wire clk,
    input wire rst_n,

    // Pick into this entry
    input wire             alloc,
    input wire [CTX_W-1:0] alloc_ctx,
    input wire [SEQ_W-1:0] alloc_seq,
    input wire [      8:0] alloc_first,
    input wire [      8:0] alloc_prbs,

    // Events that name this entry
    input wire        copy_done,
    input wire        offered,
    input wire        started,
    input wire        stop,
    input wire        cancel_now,
    input wire        read_error,
    input wire        pivot,
    input wire        write_done,
    input wire [31:0] write_llr_bytes,
    input wire        flush,
    input wire        flush_abort,
    input wire        record_failed,
    input wire [31:0] written_llr_bytes,
    input wire        retire,

    // Entry fields
    output wire [      2:0] state,
    output wire [CTX_W-1:0] ctx,
    output wire [SEQ_W-1:0] seq,
    output wire [      8:0] first,
    output wire [      8:0] prbs,
    output wire             fail,
    output wire             cancelled,

    // Figures of an ended slice
    output wire [31:0] end_llr_bytes,
    output wire [15:0] end_pivots,
    output wire        end_aborted
);

  // Entry states
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_LOAD = 3'd1;
  localparam [2:0] SLOT_READY = 3'd2;
  localparam [2:0] SLOT_RUN = 3'd3;
  localparam [2:0] SLOT_END = 3'd4;

  reg [2:0] state_reg;
  reg [CTX_W-1:0] ctx_reg;
  reg [SEQ_W-1:0] seq_reg;
  reg [8:0] first_reg;
  reg [8:0] prbs_reg;
  reg read_failed_reg;
  reg cancel_reg;
  reg [31:0] llr_bytes_reg;
  reg [15:0] pivots_reg;
  reg aborted_reg;

  wire loading = state_reg == SLOT_LOAD;
  wire ready = state_reg == SLOT_READY;
  wire running = state_reg == SLOT_RUN;
  // Loading and unoffered entries have no work downstream and end at once
  wire idle_entry = loading || (ready && !offered);
  wire end_quiet = idle_entry && (stop || cancel_now);
  wire flushed = flush && !write_done && (ready || running);
  wire replay = flushed && !flush_abort && !record_failed;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= SLOT_FREE;
      ctx_reg         <= {CTX_W{1'b0}};
      read_failed_reg <= 1'b0;
      cancel_reg      <= 1'b0;
      aborted_reg     <= 1'b0;
    end else begin
      if (alloc) begin
        state_reg       <= SLOT_LOAD;
        ctx_reg         <= alloc_ctx;
        read_failed_reg <= 1'b0;
        cancel_reg      <= 1'b0;
        aborted_reg     <= 1'b0;
      end
      if (loading && copy_done) begin
        state_reg <= SLOT_READY;
      end
      if (ready && started) begin
        state_reg <= SLOT_RUN;
      end
      if (cancel_now && (loading || ready || running)) begin
        cancel_reg <= 1'b1;
      end
      if (read_error && running) begin
        read_failed_reg <= 1'b1;
      end
      if (end_quiet) begin
        state_reg   <= SLOT_END;
        aborted_reg <= stop;
      end
      if (running && write_done) begin
        state_reg <= SLOT_END;
      end
      if (flushed) begin
        state_reg   <= replay ? SLOT_READY : SLOT_END;
        aborted_reg <= flush_abort;
      end
      if (replay) begin
        read_failed_reg <= 1'b0;
        cancel_reg      <= 1'b0;
      end
      if (retire) begin
        state_reg       <= SLOT_FREE;
        read_failed_reg <= 1'b0;
        cancel_reg      <= 1'b0;
      end
    end
  end

  // Keep the slice fields and figures
  always @(posedge clk) begin
    if (alloc) begin
      seq_reg    <= alloc_seq;
      first_reg  <= alloc_first;
      prbs_reg   <= alloc_prbs;
      pivots_reg <= 16'd0;
    end else if (replay) begin
      pivots_reg <= 16'd0;
    end else if (pivot && running) begin
      pivots_reg <= pivots_reg + 1'b1;
    end
    if (alloc || end_quiet) begin
      llr_bytes_reg <= 32'd0;
    end
    if (end_quiet) begin
      pivots_reg <= 16'd0;
    end
    if (running && write_done) begin
      llr_bytes_reg <= write_llr_bytes;
    end
    if (flushed) begin
      llr_bytes_reg <= written_llr_bytes;
    end
  end

  assign state = state_reg;
  assign ctx = ctx_reg;
  assign seq = seq_reg;
  assign first = first_reg;
  assign prbs = prbs_reg;
  assign fail = read_failed_reg || cancel_reg;
  assign cancelled = cancel_reg;
  assign end_llr_bytes = llr_bytes_reg;
  assign end_pivots = pivots_reg;
  assign end_aborted = aborted_reg;

endmodule
