// Split signed multiplier, partial products

module vmd_ldl_partial #(
    parameter A_W = 33,
    parameter B_W = 33,
    parameter HIGH_FULL = 0
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output wire        [A_W+B_W-1:0] outer,
    output wire        [A_W+B_W-1:0] middle
);

  localparam LOW_W = 16;
  localparam AH_W = A_W - LOW_W;
  localparam BH_W = B_W - LOW_W;

  wire signed [AH_W-1:0] a_high = a[A_W-1:LOW_W];
  wire signed [BH_W-1:0] b_high = b[B_W-1:LOW_W];
  wire signed [LOW_W:0] a_low = {1'b0, a[LOW_W-1:0]};

  reg [2*LOW_W-1:0] low_low_reg;
  reg signed [BH_W+LOW_W:0] low_high_reg;

  always @(posedge clk) begin
    low_low_reg  <= a[LOW_W-1:0] * b[LOW_W-1:0];
    low_high_reg <= a_low * b_high;
  end

  wire signed [A_W+B_W-1:0] low_high_wide = {
    {(A_W + B_W - BH_W - LOW_W - 1) {low_high_reg[BH_W+LOW_W]}}, low_high_reg
  };

  // The product is outer + middle, both sign-extended to the full width. A narrow
  // high part of a takes the whole of b in one product, which leaves three.
  generate
    if (HIGH_FULL) begin : g_three
      reg signed [AH_W+B_W-1:0] high_full_reg;

      always @(posedge clk) begin
        high_full_reg <= a_high * b;
      end

      wire [A_W+B_W-1:0] low_carry = {{(A_W + B_W - LOW_W) {1'b0}}, low_low_reg[2*LOW_W-1:LOW_W]};
      wire signed [A_W+B_W-1:0] middle_sum = (low_high_wide + low_carry) <<< LOW_W;
      assign outer  = {high_full_reg, low_low_reg[LOW_W-1:0]};
      assign middle = middle_sum;
    end else begin : g_four
      wire signed [LOW_W:0] b_low = {1'b0, b[LOW_W-1:0]};
      reg signed [AH_W+BH_W-1:0] high_high_reg;
      reg signed [AH_W+LOW_W:0] high_low_reg;

      always @(posedge clk) begin
        high_high_reg <= a_high * b_high;
        high_low_reg  <= a_high * b_low;
      end

      wire signed [A_W+B_W-1:0] high_low_wide = {
        {(A_W + B_W - AH_W - LOW_W - 1) {high_low_reg[AH_W+LOW_W]}}, high_low_reg
      };
      wire signed [A_W+B_W-1:0] middle_sum = (high_low_wide + low_high_wide) <<< LOW_W;
      assign outer  = {high_high_reg, low_low_reg};
      assign middle = middle_sum;
    end
  endgenerate

endmodule
