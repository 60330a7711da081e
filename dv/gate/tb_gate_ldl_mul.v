// Split product testbench against exact products

`timescale 1ns / 1ps

module tb_gate_ldl_mul;

  localparam A_W = 33;
  localparam B_W = 33;
  localparam IN_W = A_W + B_W;
  localparam OUT_W = A_W + B_W;

  wire             clk;
  wire             rst_n;
  wire [ IN_W-1:0] stimulus;
  wire [OUT_W-1:0] response;

  // Inputs, low to high: a, b
  tb_gate_vectors #(
      .IN_W   (IN_W),
      .OUT_W  (OUT_W),
      .LATENCY(2)
  ) u_harness (
      .clk     (clk),
      .rst_n   (rst_n),
      .stimulus(stimulus),
      .response(response)
  );

  vmd_ldl_mul dut (
      .clk    (clk),
      .a      (stimulus[0+:A_W]),
      .b      (stimulus[A_W+:B_W]),
      .product(response)
  );

endmodule
