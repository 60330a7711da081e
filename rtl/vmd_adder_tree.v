// Pipelined adder tree

module vmd_adder_tree #(
    parameter COUNT = 64,
    parameter IN_W  = 33
) (
    input  wire                          clk,
    input  wire [        COUNT*IN_W-1:0] in_data,
    output wire [IN_W+$clog2(COUNT)-1:0] sum
);

  localparam LEVELS = $clog2(COUNT);

  // Register every level; level L holds COUNT >> L sums of IN_W + L bits
  genvar level, node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = COUNT >> level;
      localparam NODE_W = IN_W + level;
      reg [NODES*NODE_W-1:0] sums_reg;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        wire [NODE_W-2:0] left;
        wire [NODE_W-2:0] right;

        if (level == 1) begin : g_leaf
          assign left  = in_data[(2*node)*IN_W+:IN_W];
          assign right = in_data[(2*node+1)*IN_W+:IN_W];
        end else begin : g_inner
          assign left  = g_level[level-1].sums_reg[(2*node)*(NODE_W-1)+:NODE_W-1];
          assign right = g_level[level-1].sums_reg[(2*node+1)*(NODE_W-1)+:NODE_W-1];
        end

        always @(posedge clk) begin
          sums_reg[node*NODE_W+:NODE_W] <= {left[NODE_W-2], left} + {right[NODE_W-2], right};
        end
      end
    end
  endgenerate

  assign sum = g_level[LEVELS].sums_reg;

endmodule
