// Slice pick with a weighted turn among the contexts

`include "vmd_defs.vh"

module vmd_job_pick #(
    parameter CONTEXTS = 1,
    parameter CTX_W    = (CONTEXTS > 2) ? 2 : 1,
    parameter SEQ_W    = 2
) (
    input wire clk,
    input wire rst_n,

    // Contexts with a slice ready, and the pick point
    input wire [  CONTEXTS-1:0] slice_ready,
    input wire                  pick_point,
    input wire [CONTEXTS*4-1:0] weight,

    // Store state per context
    input wire [CONTEXTS*SEQ_W-1:0] store_seq,
    input wire [CONTEXTS*9-1:0] store_next_first,
    input wire [CONTEXTS*9-1:0] store_left,
    input wire [CONTEXTS*10-1:0] store_slice_len,

    // Committed pick
    output wire             pick_busy,
    output wire             pick_commit,
    output wire [CTX_W-1:0] pick_ctx,
    output wire [SEQ_W-1:0] pick_seq,
    output wire [      8:0] pick_first,
    output wire [      8:0] pick_prbs,
    output wire             pick_last,

    // Contexts that the next pick passes over for want of a slice
    output wire [CONTEXTS-1:0] pick_skip
);

  localparam [CTX_W:0] CTX_COUNT = CONTEXTS[CTX_W:0];
  localparam [CTX_W-1:0] LAST_CTX = CTX_COUNT[CTX_W-1:0] - 1'b1;

  reg [CTX_W-1:0] turn_ctx_reg;
  reg [3:0] turn_taken_reg;
  reg pending_reg;
  reg [CTX_W-1:0] pending_ctx_reg;
  reg pending_same_reg;

  // Rotate and find the first ready context from the turn
  wire keep_turn = turn_taken_reg < weight[4*turn_ctx_reg+:4];
  reg [CTX_W-1:0] found_ctx;
  reg found;
  reg [CONTEXTS-1:0] passed;
  integer step;
  reg [CTX_W:0] probe;

  always @(*) begin
    found_ctx = turn_ctx_reg;
    found     = 1'b0;
    passed    = {CONTEXTS{1'b0}};
    for (step = 0; step < CONTEXTS; step = step + 1) begin
      probe = {1'b0, turn_ctx_reg} + step[CTX_W:0] + {{CTX_W{1'b0}}, !keep_turn};
      if (probe >= CTX_COUNT) begin
        probe = probe - CTX_COUNT;
      end
      if (!found && slice_ready[probe[CTX_W-1:0]]) begin
        found     = 1'b1;
        found_ctx = probe[CTX_W-1:0];
      end else if (!found) begin
        passed[probe[CTX_W-1:0]] = 1'b1;
      end
    end
  end

  // Cut the slice from the picked context's store
  wire [8:0] left = store_left[9*pending_ctx_reg+:9];
  wire [9:0] slice_len = store_slice_len[10*pending_ctx_reg+:10];
  wire whole = slice_len == 10'd0 || slice_len >= {1'b0, left};
  wire [8:0] prbs = whole ? left : slice_len[8:0];

  assign pick_commit = pending_reg && slice_ready[pending_ctx_reg] && pick_point;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= 1'b0;
      turn_ctx_reg   <= LAST_CTX;
      turn_taken_reg <= 4'hF;
    end else begin
      pending_reg <= 1'b0;
      if (!pending_reg && pick_point && found) begin
        pending_reg      <= 1'b1;
        pending_ctx_reg  <= found_ctx;
        pending_same_reg <= keep_turn && found_ctx == turn_ctx_reg;
      end

      // Count the slice in the turn, or hand the turn on
      if (pick_commit) begin
        turn_ctx_reg   <= pending_ctx_reg;
        turn_taken_reg <= pending_same_reg ? turn_taken_reg + 1'b1 : 4'd1;
      end
    end
  end

  assign pick_busy  = pending_reg;
  assign pick_ctx   = pending_ctx_reg;
  assign pick_seq   = store_seq[SEQ_W*pending_ctx_reg+:SEQ_W];
  assign pick_first = store_next_first[9*pending_ctx_reg+:9];
  assign pick_prbs  = prbs;
  assign pick_last  = whole;

  // Name the skipped contexts only when a ready one stops the search
  assign pick_skip  = found ? passed : {CONTEXTS{1'b0}};

endmodule
