// Iterative Gram buffer flush and reset

`include "vmd_defs.vh"

module tb_gram_flush;

  localparam ENTRY_W = 2 * `VMD_GRAM_W;
  localparam LAYERS = 4;
  localparam WAIT_CYCLES = 40;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg rst_n = 1'b0;
  reg flush = 1'b0;
  reg start = 1'b0;
  reg gram_valid = 1'b0;
  reg [7:0] gram_index = 8'd0;
  reg [3:0] gram_mask = 4'd0;
  reg [4*ENTRY_W-1:0] gram_data = {4 * ENTRY_W{1'b0}};
  reg gram_last = 1'b0;

  wire busy;
  wire diag_valid;
  wire [`VMD_MAX_LAYERS*`VMD_ITER_DIAG_W-1:0] diag;
  wire [`VMD_ITER_DIAG_W-1:0] dmax;
  wire [6:0] shift;
  wire dmax_zero;
  wire aq_valid;
  wire [1:0] aq_wslot;
  wire [3:0] aq_col;
  wire [`VMD_MAX_LAYERS*`VMD_CPLX_W-1:0] aq_data;
  wire aq_done;

  vmd_iter_gram dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (start),
      .start_sigma2(`VMD_SIGMA2_W'd100),
      .start_layers(`VMD_LAYER_W'(LAYERS)),
      .start_wslot (2'd1),
      .busy        (busy),
      .gram_valid  (gram_valid),
      .gram_index  (gram_index),
      .gram_mask   (gram_mask),
      .gram_data   (gram_data),
      .gram_last   (gram_last),
      .diag_valid  (diag_valid),
      .diag        (diag),
      .dmax        (dmax),
      .shift       (shift),
      .dmax_zero   (dmax_zero),
      .aq_valid    (aq_valid),
      .aq_wslot    (aq_wslot),
      .aq_col      (aq_col),
      .aq_data     (aq_data),
      .aq_done     (aq_done)
  );

  integer errors = 0;
  integer diags;
  integer columns;

  task automatic watch(input integer cycles);
    diags   = 0;
    columns = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (diag_valid) diags = diags + 1;
      if (aq_valid) columns = columns + 1;
    end
  endtask

  // Start an item and send the ten entries of its lower triangle in three beats,
  // leaving the last beat as the most recent input
  task automatic send_item;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    for (int index = 0; index < 10; index = index + 4) begin
      gram_valid <= 1'b1;
      gram_index <= 8'(index);
      gram_mask  <= (index == 8) ? 4'b0011 : 4'b1111;
      gram_data  <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      gram_last  <= (index == 8);
      @(posedge clk);
    end
    gram_valid <= 1'b0;
    gram_last  <= 1'b0;
  endtask

  // Check that nothing of the cut item comes out
  task automatic expect_quiet(input string cause);
    watch(WAIT_CYCLES);
    $display("%s after the last beat: %0d diagonals, %0d Aq columns", cause, diags, columns);
    if (diags != 0 || columns != 0 || busy) begin
      $display("FAIL: %0d diagonals and %0d Aq columns after %s, busy %0d", diags, columns, cause,
               busy);
      errors = errors + 1;
    end
  endtask

  integer seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    watch(4);

    // Check that an item gives one diagonal and its 16 Aq columns
    send_item();
    watch(WAIT_CYCLES);
    $display("reference item: %0d diagonals, %0d Aq columns", diags, columns);
    if (diags != 1 || columns != 16) begin
      $display("FAIL: an item gave %0d diagonals and %0d Aq columns, expected 1 and 16", diags,
               columns);
      errors = errors + 1;
    end

    // Flush in the cycle after the last beat
    send_item();
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    expect_quiet("a flush");

    // Reset for one cycle after the last beat
    send_item();
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    expect_quiet("a one-cycle reset");

    if (errors == 0) $display("Gram buffer flush and reset: all checks passed");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
