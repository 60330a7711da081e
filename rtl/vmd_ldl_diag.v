// Solver inverse diagonal and layer MSE

`include "vmd_defs.vh"

module vmd_ldl_diag #(
    parameter LANE_LATENCY = 4,
    parameter WORD_W = `VMD_SOLVER_W
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // diagonal request of column issue_j, aligned with its lane command
    input wire              diag_issue,
    input wire [       3:0] issue_j,
    input wire [WORD_W-1:0] issue_y,
    input wire [       5:0] issue_n,
    input wire [       5:0] q,

    // last column, straight from its reciprocal
    input wire              last_valid,
    input wire [       3:0] last_j,
    input wire [WORD_W-1:0] last_y,
    input wire [       5:0] last_n,

    // lane terms
    input wire [               15:0] lane_tree_valid,
    input wire [16*(2*WORD_W+2)-1:0] lane_tree_value,

    // diagonal entries written back
    output reg        [      15:0] diag_wr_valid,
    output reg        [WORD_W-1:0] diag_wr_value,
    input  wire                    peak_clear,
    output reg signed [WORD_W-1:0] peak_reg,

    // g and 1 - g of each layer
    input  wire [32:0] sigma_n,
    output reg         mse_valid_reg,
    output reg  [ 3:0] mse_layer_reg,
    output reg  [30:0] mse_value_reg,
    output reg  [30:0] rest_value_reg
);

  localparam N = 16;
  localparam TOKEN_DEPTH = LANE_LATENCY + 1;
  localparam PRODUCT_W = 2 * WORD_W + 2;
  localparam TREE_W = PRODUCT_W + 4;
  localparam MSE_PRODUCT_W = WORD_W + 34;
  localparam [TREE_W-1:0] POS_MAX = {{(TREE_W - WORD_W + 1) {1'b0}}, {(WORD_W - 1) {1'b1}}};
  localparam [TREE_W-1:0] NEG_MAX = ~POS_MAX;

  wire [3:0] diag_wr_layer;

  // carry each diagonal request past the lane multipliers
  reg [TOKEN_DEPTH-1:0] token_pipe;
  reg [3:0] token_j_pipe[0:TOKEN_DEPTH-1];
  reg [WORD_W:0] token_y_pipe[0:TOKEN_DEPTH-1];
  reg [5:0] token_shift_pipe[0:TOKEN_DEPTH-1];
  integer stage;
  integer tree_lane;
  integer group_index;

  wire [5:0] diag_shift = issue_n - q;

  // the last column has no terms, so its diagonal enters the tree stage directly
  wire [5:0] last_shift = last_n - q;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      token_pipe <= 0;
    end else begin
      token_pipe <= {
        token_pipe[TOKEN_DEPTH-2:0] | {last_valid, {(TOKEN_DEPTH - 2) {1'b0}}}, diag_issue
      };
    end
  end

  always @(posedge clk) begin
    token_j_pipe[0]     <= issue_j;
    token_y_pipe[0]     <= {1'b0, issue_y} + ({{WORD_W{1'b0}}, 1'b1} << (diag_shift - 6'd1));
    token_shift_pipe[0] <= diag_shift;
    for (stage = 1; stage < TOKEN_DEPTH; stage = stage + 1) begin
      token_j_pipe[stage]     <= token_j_pipe[stage-1];
      token_y_pipe[stage]     <= token_y_pipe[stage-1];
      token_shift_pipe[stage] <= token_shift_pipe[stage-1];
    end
    if (last_valid) begin
      token_j_pipe[TOKEN_DEPTH-1] <= last_j;
      token_y_pipe[TOKEN_DEPTH-1]     <= {1'b0, last_y} + ({{WORD_W{1'b0}}, 1'b1} << (last_shift - 6'd1));
      token_shift_pipe[TOKEN_DEPTH-1] <= last_shift;
    end
  end

  // sum in two carry-save stages: groups of four, then the rest with saturation
  reg signed [TREE_W-1:0] tree_group_reg[0:4];
  reg [1:0] tree_valid_pipe;
  reg [3:0] tree_j_reg;
  reg [3:0] tree_j_pipe_out;
  wire signed [TREE_W-1:0] tree_leaf[0:N-1];
  reg signed [TREE_W-1:0] tree_group[0:3];
  reg signed [TREE_W-1:0] diag_value;

  genvar g;
  for (g = 0; g < N; g = g + 1) begin : g_leaf
    assign tree_leaf[g] = lane_tree_valid[g] ?
        {{4{lane_tree_value[PRODUCT_W*g+PRODUCT_W-1]}}, lane_tree_value[PRODUCT_W*g+:PRODUCT_W]} :
        {TREE_W{1'b0}};
  end

  always @(*) begin
    for (tree_lane = 0; tree_lane < 4; tree_lane = tree_lane + 1) begin
      tree_group[tree_lane] = tree_leaf[4*tree_lane] + tree_leaf[4*tree_lane+1] +
          tree_leaf[4*tree_lane+2] + tree_leaf[4*tree_lane+3];
    end
    diag_value = tree_group_reg[4] - tree_group_reg[0] - tree_group_reg[1] - tree_group_reg[2] -
        tree_group_reg[3];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tree_valid_pipe <= 2'd0;
    end else begin
      tree_valid_pipe <= {tree_valid_pipe[0], token_pipe[TOKEN_DEPTH-1]};
    end
  end

  always @(posedge clk) begin
    for (group_index = 0; group_index < 4; group_index = group_index + 1) begin
      tree_group_reg[group_index] <= tree_group[group_index];
    end
    tree_group_reg[4] <= $signed(
        {
          {(TREE_W - WORD_W - 1) {1'b0}},
          token_y_pipe[TOKEN_DEPTH-1] >> token_shift_pipe[TOKEN_DEPTH-1]
        }
    );
    tree_j_reg <= token_j_pipe[TOKEN_DEPTH-1];
  end

  always @(*) begin
    diag_wr_valid = tree_valid_pipe[1] ? (16'd1 << tree_j_pipe_out) : 16'd0;
  end
  assign diag_wr_layer = tree_j_pipe_out;

  always @(posedge clk) begin
    tree_j_pipe_out <= tree_j_reg;
    if (diag_value > $signed(POS_MAX)) begin
      diag_wr_value <= POS_MAX[WORD_W-1:0];
    end else if (diag_value < $signed(NEG_MAX)) begin
      diag_wr_value <= NEG_MAX[WORD_W-1:0];
    end else begin
      diag_wr_value <= diag_value[WORD_W-1:0];
    end
  end

  // track the largest diagonal entry of the inverse
  always @(posedge clk) begin
    if (peak_clear) begin
      peak_reg <= {WORD_W{1'b0}};
    end else if (|diag_wr_valid && $signed(diag_wr_value) > peak_reg) begin
      peak_reg <= diag_wr_value;
    end
  end

  // Form the mean square error g = rnd(sn X_jj, q) of each layer as its diagonal
  // entry is written. The rounding half assumes q >= 1, which holds for a word of
  // 29 bits or more because a pivot below 2^(WORD_W-22) fails the item.
  wire signed [MSE_PRODUCT_W-1:0] g_product;
  wire signed [65:0] g_product_wide = {
    {(66 - MSE_PRODUCT_W) {g_product[MSE_PRODUCT_W-1]}}, g_product
  };
  reg [1:0] g_valid_pipe;
  reg [3:0] g_layer_pipe[0:1];
  reg g_sum_valid_reg;
  reg [3:0] g_sum_layer_reg;
  reg signed [65:0] g_sum_reg;
  reg signed [66:0] rest_sum_reg;
  wire signed [65:0] g_value = g_sum_reg >>> q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [66:0] rest_value = rest_sum_reg >>> q;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_ldl_mul #(
      .A_W(WORD_W + 1),
      .B_W(33)
  ) u_mul_mse (
      .clk    (clk),
      .a      ({diag_wr_value[WORD_W-1], diag_wr_value}),
      .b      (sigma_n),
      .product(g_product)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      g_valid_pipe    <= 2'b00;
      g_sum_valid_reg <= 1'b0;
      mse_valid_reg   <= 1'b0;
    end else begin
      g_valid_pipe    <= {g_valid_pipe[0], |diag_wr_valid};
      g_sum_valid_reg <= g_valid_pipe[1];
      mse_valid_reg   <= g_sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    g_layer_pipe[0] <= diag_wr_layer;
    g_layer_pipe[1] <= g_layer_pipe[0];
    g_sum_layer_reg <= g_layer_pipe[1];
    g_sum_reg <= g_product_wide + (66'sd1 <<< (q - 6'd1));
    rest_sum_reg <= (67'sd1 <<< (q + 6'd30)) + (67'sd1 <<< (q - 6'd1)) - 67'sd1 - g_product_wide;
    mse_layer_reg <= g_sum_layer_reg;
    if (g_value < 0) begin
      mse_value_reg  <= 31'd0;
      rest_value_reg <= 31'h4000_0000;
    end else if (g_value > 66'sh4000_0000) begin
      mse_value_reg  <= 31'h4000_0000;
      rest_value_reg <= 31'd0;
    end else begin
      mse_value_reg  <= g_value[30:0];
      rest_value_reg <= rest_value[30:0];
    end
  end

endmodule
