// Split product testbench against exact products

`timescale 1ns / 1ps

module tb_gate_ldl_mul;

  localparam MAX_VECTORS = 65536;
  localparam LATENCY = 2;
  localparam A_W = 33;
  localparam B_W = 33;

  reg clk = 1'b0;
  always #5 clk = !clk;

  // Vector fields, low to high: a, b, exact product
  reg  [      131:0] vectors [0:MAX_VECTORS-1];
  reg  [    A_W-1:0] a;
  reg  [    B_W-1:0] b;
  wire [A_W+B_W-1:0] product;

  vmd_ldl_mul dut (
      .clk    (clk),
      .a      (a),
      .b      (b),
      .product(product)
  );

  integer count;
  integer step;
  integer index;
  integer errors = 0;
  integer unknown_at_start = 0;
  reg [1023:0] path;
  reg [131:0] vector;

  initial begin
    if (!$value$plusargs("vectors=%s", path) || !$value$plusargs("count=%d", count)) begin
      $display("FAIL: +vectors and +count are needed");
      $finish;
    end
    $readmemh(path, vectors, 0, count - 1);

    for (step = 0; step < count + LATENCY; step = step + 1) begin
      @(negedge clk);

      // Record that the pipeline starts unknown
      if (step == 1) begin
        unknown_at_start = (^product === 1'bx);
      end

      // Compare the product of the operands applied LATENCY cycles ago
      if (step >= LATENCY) begin
        index  = step - LATENCY;
        vector = vectors[index];
        if (product !== vector[131:66]) begin
          errors = errors + 1;
          if (errors <= 10) begin
            $display("FAIL: vector %0d (a %h b %h) expected %h, observed %h", index, vector[32:0],
                     vector[65:33], vector[131:66], product);
          end
        end
      end

      // Apply the next operands
      vector = (step < count) ? vectors[step] : 132'd0;
      a = vector[32:0];
      b = vector[65:33];
    end

    if (!unknown_at_start) begin
      $display("FAIL: the product was known before the first operands reached it");
      errors = errors + 1;
    end
    $display("gate: %0d vectors checked, %0d mismatches, output %0s before the first result",
             count, errors, unknown_at_start ? "unknown" : "known");
    if (errors == 0) $display("gate: finished");
    $finish;
  end

endmodule
