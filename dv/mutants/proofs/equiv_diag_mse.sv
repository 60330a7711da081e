// Proof harness of the solver diagonal stage

`include "vmd_defs.vh"

module equiv_diag_mse (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              flush,
    input  wire                              diag_issue,
    input  wire [                       3:0] issue_j,
    input  wire [         `VMD_SOLVER_W-1:0] issue_y,
    input  wire [                       5:0] issue_n,
    input  wire [                       5:0] q,
    input  wire                              last_valid,
    input  wire [                       3:0] last_j,
    input  wire [         `VMD_SOLVER_W-1:0] last_y,
    input  wire [                       5:0] last_n,
    input  wire [                      15:0] lane_tree_valid,
    input  wire [16*(2*`VMD_SOLVER_W+2)-1:0] lane_tree_value,
    input  wire                              peak_clear,
    input  wire [                      32:0] sigma_n,
    output wire [                      15:0] diag_wr_valid,
    output wire [         `VMD_SOLVER_W-1:0] diag_wr_value,
    output wire [         `VMD_SOLVER_W-1:0] peak,
    output wire                              mse_valid,
    output wire [                       3:0] mse_layer,
    output wire [                      30:0] mse_value,
    output wire [                      30:0] rest_value
);

  wire [30:0] mse_value_raw;
  wire [30:0] rest_value_raw;

  // Compare the MSE only where the scale q has held for the two cycles that
  // compute it and lies in [W - 28, W - 7] for the solver word W. The solver
  // core holds q_reg through the diagonal pass, and q = bitlen(dmin) - 7 with
  // 2^(W-22) <= dmin < 2^W because a smaller pivot fails the job.
  reg  [ 5:0] q_prev_reg;
  reg  [ 5:0] q_prev2_reg;

  always @(posedge clk) begin
    q_prev_reg  <= q;
    q_prev2_reg <= q_prev_reg;
  end

  wire q_held = (q_prev_reg == q_prev2_reg) && (q_prev_reg >= 6'(`VMD_SOLVER_W - 28)) &&
      (q_prev_reg <= 6'(`VMD_SOLVER_W - 7));

  assign mse_value  = q_held ? mse_value_raw : 31'd0;
  assign rest_value = q_held ? rest_value_raw : 31'd0;

  vmd_ldl_diag u_diag (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .diag_issue     (diag_issue),
      .issue_j        (issue_j),
      .issue_y        (issue_y),
      .issue_n        (issue_n),
      .q              (q),
      .last_valid     (last_valid),
      .last_j         (last_j),
      .last_y         (last_y),
      .last_n         (last_n),
      .lane_tree_valid(lane_tree_valid),
      .lane_tree_value(lane_tree_value),
      .diag_wr_valid  (diag_wr_valid),
      .diag_wr_value  (diag_wr_value),
      .peak_clear     (peak_clear),
      .peak_reg       (peak),
      .sigma_n        (sigma_n),
      .mse_valid_reg  (mse_valid),
      .mse_layer_reg  (mse_layer),
      .mse_value_reg  (mse_value_raw),
      .rest_value_reg (rest_value_raw)
  );

endmodule
