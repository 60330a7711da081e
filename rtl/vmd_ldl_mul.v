// Two-stage split signed multiplier

module vmd_ldl_mul #(
    parameter A_W = 33,
    parameter B_W = 33
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output reg signed  [A_W+B_W-1:0] product
);

  wire [A_W+B_W-1:0] outer;
  wire [A_W+B_W-1:0] middle;

  vmd_ldl_partial #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_partial (
      .clk   (clk),
      .a     (a),
      .b     (b),
      .outer (outer),
      .middle(middle)
  );

  // sum of partial products
  always @(posedge clk) begin
    product <= outer + middle;
  end

endmodule
