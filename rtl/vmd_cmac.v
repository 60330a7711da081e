// Complex product with rounding shift

module vmd_cmac #(
    parameter OPERAND_W = 33
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          in_valid,
    input  wire signed [  OPERAND_W-1:0] a_re,
    input  wire signed [  OPERAND_W-1:0] a_im,
    input  wire signed [  OPERAND_W-1:0] b_re,
    input  wire signed [  OPERAND_W-1:0] b_im,
    input  wire                          conj,
    input  wire        [            5:0] shift,
    output wire                          out_valid,
    output reg signed  [2*OPERAND_W-1:0] out_re,
    output reg signed  [2*OPERAND_W-1:0] out_im
);

  localparam LATENCY = 4;
  localparam PRODUCT_W = 2 * OPERAND_W;

  // Up to 30 bits the high part of an operand is at most 14 bits, and its
  // product with the whole other operand fits one stage, so each real product
  // takes three partial products instead of four.
  localparam HIGH_FULL = OPERAND_W <= 30;

  reg [LATENCY-1:0] valid_reg;
  reg signed [OPERAND_W-1:0] a_re_reg;
  reg signed [OPERAND_W-1:0] a_im_reg;
  reg signed [OPERAND_W-1:0] b_re_reg;
  reg signed [OPERAND_W-1:0] b_im_reg;
  reg [1:0] conj_reg;
  reg [5:0] shift_reg[0:2];
  reg signed [PRODUCT_W-1:0] sum_re_reg;
  reg signed [PRODUCT_W-1:0] sum_im_reg;

  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  // register operands
  always @(posedge clk) begin
    a_re_reg     <= a_re;
    a_im_reg     <= a_im;
    b_re_reg     <= b_re;
    b_im_reg     <= b_im;
    conj_reg     <= {conj_reg[0], conj};
    shift_reg[0] <= shift;
    for (stage = 1; stage < 3; stage = stage + 1) begin
      shift_reg[stage] <= shift_reg[stage-1];
    end
  end

  // partial products of the four real products
  wire [PRODUCT_W-1:0] part_rr;
  wire [PRODUCT_W-1:0] mid_rr;
  wire [PRODUCT_W-1:0] part_ii;
  wire [PRODUCT_W-1:0] mid_ii;
  wire [PRODUCT_W-1:0] part_ri;
  wire [PRODUCT_W-1:0] mid_ri;
  wire [PRODUCT_W-1:0] part_ir;
  wire [PRODUCT_W-1:0] mid_ir;

  vmd_ldl_partial #(
      .A_W      (OPERAND_W),
      .B_W      (OPERAND_W),
      .HIGH_FULL(HIGH_FULL)
  ) u_part_rr (
      .clk   (clk),
      .a     (a_re_reg),
      .b     (b_re_reg),
      .outer (part_rr),
      .middle(mid_rr)
  );

  vmd_ldl_partial #(
      .A_W      (OPERAND_W),
      .B_W      (OPERAND_W),
      .HIGH_FULL(HIGH_FULL)
  ) u_part_ii (
      .clk   (clk),
      .a     (a_im_reg),
      .b     (b_im_reg),
      .outer (part_ii),
      .middle(mid_ii)
  );

  vmd_ldl_partial #(
      .A_W      (OPERAND_W),
      .B_W      (OPERAND_W),
      .HIGH_FULL(HIGH_FULL)
  ) u_part_ri (
      .clk   (clk),
      .a     (a_re_reg),
      .b     (b_im_reg),
      .outer (part_ri),
      .middle(mid_ri)
  );

  vmd_ldl_partial #(
      .A_W      (OPERAND_W),
      .B_W      (OPERAND_W),
      .HIGH_FULL(HIGH_FULL)
  ) u_part_ir (
      .clk   (clk),
      .a     (a_im_reg),
      .b     (b_re_reg),
      .outer (part_ir),
      .middle(mid_ir)
  );

  // sum the partial products with the rounding half in one carry-save stage
  wire [PRODUCT_W-1:0] half = (shift_reg[1] == 6'd0) ? {PRODUCT_W{1'b0}} :
      ({{(PRODUCT_W - 1) {1'b0}}, 1'b1} << (shift_reg[1] - 6'd1));
  always @(posedge clk) begin
    if (conj_reg[1]) begin
      sum_re_reg <= part_rr + mid_rr + part_ii + mid_ii + half;
      sum_im_reg <= part_ir + mid_ir - part_ri - mid_ri + half;
    end else begin
      sum_re_reg <= part_rr + mid_rr - part_ii - mid_ii + half;
      sum_im_reg <= part_ir + mid_ir + part_ri + mid_ri + half;
    end
  end

  // rounding shift
  always @(posedge clk) begin
    out_re <= sum_re_reg >>> shift_reg[2];
    out_im <= sum_im_reg >>> shift_reg[2];
  end

  assign out_valid = valid_reg[LATENCY-1];

endmodule
