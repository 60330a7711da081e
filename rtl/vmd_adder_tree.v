// Pipelined adder tree with copy splits

module vmd_adder_tree #(
    parameter COUNT = 64,
    parameter IN_W  = 33
) (
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // Levels above span_log keep the copy sums apart
    input  wire [                                                     2:0] span_log,
    input  wire [                                          COUNT*IN_W-1:0] in_data,
    output wire [((COUNT >= 16) ? COUNT / 8 : 1)*(IN_W+$clog2(COUNT))-1:0] sums
);

  localparam LEVELS = $clog2(COUNT);
  localparam COPIES = (COUNT >= 16) ? COUNT / 8 : 1;

  // Carry the split control down the levels
  wire [3*LEVELS-1:0] span;

  assign span[2:0] = span_log;

  genvar level, node;
  generate
    for (level = 1; level < LEVELS; level = level + 1) begin : g_span
      reg [2:0] span_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          span_reg <= 3'd0;
        end else begin
          span_reg <= span[3*(level-1)+:3];
        end
      end

      assign span[3*level+:3] = span_reg;
    end
  endgenerate

  // Register every level. Level L holds COUNT >> L sums of IN_W + L bits,
  // and at least COPIES entries, so that unmerged copy sums pass through.
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam SUMS = COUNT >> level;
      localparam NODES = (SUMS > COPIES) ? SUMS : COPIES;
      localparam NODE_W = IN_W + level;
      localparam PREV_NODES = (level == 1) ? COUNT : ((2 * SUMS > COPIES) ? 2 * SUMS : COPIES);
      wire merge = (span[3*(level-1)+:3] >= level);
      reg [NODES*NODE_W-1:0] sums_reg;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [NODE_W-2:0] left;
        wire [NODE_W-2:0] right;
        wire [NODE_W-2:0] own;

        if (level == 1) begin : g_leaf
          assign left  = in_data[(2*node)*IN_W+:IN_W];
          assign right = in_data[(2*node+1)*IN_W+:IN_W];
          assign own   = in_data[node*IN_W+:IN_W];
        end else begin : g_inner
          if (node < SUMS) begin : g_pair
            assign left  = g_level[level-1].sums_reg[(2*node)*(NODE_W-1)+:NODE_W-1];
            assign right = g_level[level-1].sums_reg[(2*node+1)*(NODE_W-1)+:NODE_W-1];
          end else begin : g_no_pair
            assign left  = {(NODE_W - 1) {1'b0}};
            assign right = {(NODE_W - 1) {1'b0}};
          end
          if (node < PREV_NODES) begin : g_own
            assign own = g_level[level-1].sums_reg[node*(NODE_W-1)+:NODE_W-1];
          end else begin : g_no_own
            assign own = {(NODE_W - 1) {1'b0}};
          end
        end

        // Add a pair, or pass a copy sum on
        always @(posedge clk) begin
          if (merge || (level == 1)) begin
            sums_reg[node*NODE_W+:NODE_W] <= {left[NODE_W-2], left} + {right[NODE_W-2], right};
          end else begin
            sums_reg[node*NODE_W+:NODE_W] <= {own[NODE_W-2], own};
          end
        end
      end
    end
  endgenerate

  assign sums = g_level[LEVELS].sums_reg;

endmodule
