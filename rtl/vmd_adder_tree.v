// Pipelined adder tree with copy splits

module vmd_adder_tree #(
    parameter COUNT = 64,
    parameter IN_W  = 33
) (
    input  wire                                                                        clk,
    input  wire                                                                        rst_n,
    // Levels above span_log keep the copy sums apart
    input  wire [                                                                 2:0] span_log,
    // With eight copies, pass copies 4 to 7 instead of 0 to 3
    input  wire                                                                        copy_high,
    input  wire [                                                      COUNT*IN_W-1:0] in_data,
    output wire [((COUNT >= 32) ? 4 : (COUNT >= 16) ? 2 : 1)*(IN_W+$clog2(COUNT))-1:0] sums
);

  localparam LEVELS = $clog2(COUNT);
  localparam OCTETS = (COUNT >= 16) ? COUNT / 8 : 1;
  localparam COPIES = (OCTETS > 4) ? 4 : OCTETS;
  localparam SELECT_LEVEL = 4;

  // Carry the split control down the levels, and the copy half to the select level
  wire [3*LEVELS-1:0] span;
  wire [SELECT_LEVEL-1:0] high;

  assign span[2:0] = span_log;
  assign high[0]   = copy_high;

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

    if (OCTETS > COPIES) begin : g_high
      reg [SELECT_LEVEL-2:0] high_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          high_reg <= {(SELECT_LEVEL - 1) {1'b0}};
        end else begin
          high_reg <= high[SELECT_LEVEL-2:0];
        end
      end

      assign high[SELECT_LEVEL-1:1] = high_reg;
    end else begin : g_no_high
      assign high[SELECT_LEVEL-1:1] = {(SELECT_LEVEL - 1) {1'b0}};
    end
  endgenerate

  // Register every level. Level L holds COUNT >> L sums of IN_W + L bits,
  // and at least COPIES entries, so that unmerged copy sums pass through.
  // Above the 8-PE level at most four copy sums go on; with eight copies
  // each op is issued twice and the first level above picks one half.
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam SUMS = COUNT >> level;
      localparam NODES = (SUMS > COPIES) ? SUMS : COPIES;
      localparam NODE_W = IN_W + level;
      localparam PREV_SUMS = 2 * SUMS;
      localparam PREV_NODES = (level == 1) ? COUNT :
          ((level <= 3) ? PREV_SUMS : ((PREV_SUMS > COPIES) ? PREV_SUMS : COPIES));
      localparam SELECT = (level == SELECT_LEVEL) && (OCTETS > COPIES);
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
          if (SELECT) begin : g_select
            assign own = high[SELECT_LEVEL-1] ?
                g_level[level-1].sums_reg[(node+COPIES)*(NODE_W-1)+:NODE_W-1] :
                g_level[level-1].sums_reg[node*(NODE_W-1)+:NODE_W-1];
          end else if (node < PREV_NODES) begin : g_own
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
