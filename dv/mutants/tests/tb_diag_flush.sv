// Solver diagonal stage flush and reset

`include "vmd_defs.vh"

module tb_diag_flush;

  localparam LANE_LATENCY = 4;
  localparam WAIT_CYCLES = 24;
  localparam WORD_W = `VMD_SOLVER_W;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg rst_n = 1'b0;
  reg flush = 1'b0;
  reg diag_issue = 1'b0;
  reg [3:0] issue_j = 4'd0;
  reg [WORD_W-1:0] issue_y = {WORD_W{1'b0}};
  reg [5:0] issue_n = 6'd20;
  reg [5:0] q = 6'd8;

  wire [15:0] diag_wr_valid;
  wire [WORD_W-1:0] diag_wr_value;
  wire signed [WORD_W-1:0] peak;
  wire mse_valid;
  wire [3:0] mse_layer;
  wire [30:0] mse_value;
  wire [30:0] rest_value;

  vmd_ldl_diag #(
      .LANE_LATENCY(LANE_LATENCY)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .diag_issue     (diag_issue),
      .issue_j        (issue_j),
      .issue_y        (issue_y),
      .issue_n        (issue_n),
      .q              (q),
      .last_valid     (1'b0),
      .last_j         (4'd0),
      .last_y         ({WORD_W{1'b0}}),
      .last_n         (6'd0),
      .lane_tree_valid(16'd0),
      .lane_tree_value({16 * (2 * WORD_W + 2) {1'b0}}),
      .diag_wr_valid  (diag_wr_valid),
      .diag_wr_value  (diag_wr_value),
      .peak_clear     (1'b0),
      .peak_reg       (peak),
      .sigma_n        (33'd4096),
      .mse_valid_reg  (mse_valid),
      .mse_layer_reg  (mse_layer),
      .mse_value_reg  (mse_value),
      .rest_value_reg (rest_value)
  );

  integer errors = 0;
  integer writes;
  integer mses;

  // Count diagonal writes and MSE results over a window
  task automatic watch(input integer cycles);
    writes = 0;
    mses   = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (diag_wr_valid != 16'd0) writes = writes + 1;
      if (mse_valid) mses = mses + 1;
    end
  endtask

  task automatic issue(input integer layer);
    diag_issue <= 1'b1;
    issue_j    <= layer[3:0];
    issue_y    <= WORD_W'($urandom);
    @(posedge clk);
    diag_issue <= 1'b0;
  endtask

  integer delay;
  integer seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    watch(4);

    // Check that one request gives one write and one MSE
    issue(5);
    watch(WAIT_CYCLES);
    $display("reference request: %0d diagonal writes, %0d MSE results", writes, mses);
    if (writes != 1 || mses != 1) begin
      $display("FAIL: one request gave %0d writes and %0d MSE results, expected 1 and 1", writes,
               mses);
      errors = errors + 1;
    end

    // Flush the request at every stage it passes
    for (delay = 0; delay <= LANE_LATENCY + 8; delay = delay + 1) begin
      issue(delay % 16);
      repeat (delay) @(posedge clk);
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      watch(WAIT_CYCLES);
      $display("flush %0d cycles after the request: %0d writes, %0d MSE results after it", delay,
               writes, mses);
      if (writes != 0 || mses != 0) begin
        $display("FAIL: output after a flush %0d cycles behind the request", delay);
        errors = errors + 1;
      end
    end

    // Reset while requests arrive, then expect silence
    rst_n      <= 1'b0;
    diag_issue <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n      <= 1'b1;
    diag_issue <= 1'b0;
    watch(WAIT_CYCLES);
    $display("reset under requests: %0d writes, %0d MSE results after it", writes, mses);
    if (writes != 0 || mses != 0) begin
      $display("FAIL: output after a reset taken under requests");
      errors = errors + 1;
    end

    if (errors == 0) $display("diagonal stage flush and reset: all checks passed");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
