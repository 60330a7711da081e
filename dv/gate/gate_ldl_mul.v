// Split product from its netlist or its RTL

`timescale 1ns / 1ps

module vmd_ldl_mul #(
    parameter A_W  = 33,
    parameter B_W  = 33,
    parameter GATE = 1
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output wire signed [A_W+B_W-1:0] product
);

  localparam GATE_A_W = 33;
  localparam GATE_B_W = 33;

  // Stop at once when a netlist use asks for another size, because the netlist holds only this one
  generate
    if (GATE && (A_W != GATE_A_W || B_W != GATE_B_W)) begin : g_wrong_size
      initial begin
        $display("FAIL: product netlist is %0d x %0d, instance asks for %0d x %0d", GATE_A_W,
                 GATE_B_W, A_W, B_W);
        $finish;
      end
    end else if (GATE) begin : g_gate
      vmd_ldl_mul_gate u_gate (
          .clk    (clk),
          .a      (a),
          .b      (b),
          .product(product)
      );
    end else begin : g_rtl
      vmd_ldl_mul_rtl #(
          .A_W(A_W),
          .B_W(B_W)
      ) u_rtl (
          .clk    (clk),
          .a      (a),
          .b      (b),
          .product(product)
      );
    end
  endgenerate

endmodule
