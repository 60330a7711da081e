// Reciprocal testbench

`include "vmd_defs.vh"

module tb_recip;

  localparam COUNT = 4096;
  localparam SOLVER_W = `VMD_SOLVER_W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg in_valid = 1'b0;
  reg [31:0] in_value = 32'd0;
  wire out_valid;
  wire [31:0] out_y;
  wire [5:0] out_n;
  wire [31:0] out_tag;
  wire narrow_valid;
  wire [31:0] narrow_y;
  wire [5:0] narrow_n;
  wire [30:0] narrow_tag;
  wire solver_valid;
  wire [SOLVER_W-1:0] solver_y;
  wire [5:0] solver_n;
  wire [SOLVER_W-1:0] solver_tag;

  vmd_recip #(
      .IN_W (32),
      .N_W  (6),
      .TAG_W(32)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_value (in_value),
      .in_tag   (in_value),
      .out_valid(out_valid),
      .out_y    (out_y),
      .out_n    (out_n),
      .out_tag  (out_tag)
  );

  vmd_recip #(
      .IN_W (31),
      .N_W  (6),
      .TAG_W(31)
  ) dut_narrow (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_value (in_value[30:0]),
      .in_tag   (in_value[30:0]),
      .out_valid(narrow_valid),
      .out_y    (narrow_y),
      .out_n    (narrow_n),
      .out_tag  (narrow_tag)
  );

  vmd_recip #(
      .IN_W (SOLVER_W),
      .N_W  (6),
      .TAG_W(SOLVER_W),
      .Y_W  (SOLVER_W)
  ) dut_solver (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_valid),
      .in_value (in_value[SOLVER_W-1:0]),
      .in_tag   (in_value[SOLVER_W-1:0]),
      .out_valid(solver_valid),
      .out_y    (solver_y),
      .out_n    (solver_n),
      .out_tag  (solver_tag)
  );

  integer out_file;
  integer issued = 0;
  integer received = 0;
  integer seed = 1;

  // one value per cycle: powers of two, table edges at both widths, then random magnitudes
  initial begin
    string out;
    if (!$value$plusargs("out=%s", out)) out = "recip_out.txt";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    out_file = $fopen(out, "w");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (issued < COUNT) begin
      in_valid <= 1'b1;
      if (issued < 32) begin
        in_value <= 32'd1 << issued;
      end else if (issued < 544) begin
        in_value <= {1'b1, 8'(issued - 32), 23'd0} | ((issued % 2) ? 32'h007f_ffff : 32'd0);
      end else if (issued < 1056) begin
        in_value <= 32'({1'b1, 8'(issued - 544), {(SOLVER_W - 9) {issued[0]}}});
      end else begin
        in_value <= ($urandom >> $urandom_range(0, 31)) | 32'd1;
      end
      issued = issued + 1;
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (20) @(posedge clk);
    $fclose(out_file);
    $display("tb_recip: %0d values issued, %0d results", issued, received);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      $fdisplay(out_file, "%0d %0d %0d 32", out_tag, out_y, out_n);
      received = received + 1;
    end
    if (rst_n && narrow_valid && narrow_tag != 31'd0) begin
      $fdisplay(out_file, "%0d %0d %0d 32", narrow_tag, narrow_y, narrow_n);
    end
    if (rst_n && solver_valid && solver_tag != 0) begin
      $fdisplay(out_file, "%0d %0d %0d %0d", solver_tag, solver_y, solver_n, SOLVER_W);
    end
  end

endmodule
