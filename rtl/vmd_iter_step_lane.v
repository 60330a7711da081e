// Iterative step size of one layer

`include "vmd_defs.vh"

module vmd_iter_step_lane (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        in_valid,
    input  wire [`VMD_ITER_DIAG_W-1:0] in_value,
    input  wire [  `VMD_ITER_DIAG_W:0] in_bias,
    input  wire                        in_right,
    input  wire [                 5:0] in_amount,
    input  wire                        in_live,
    // Per-item values, stable from two cycles after in_valid
    input  wire [                31:0] sf,
    input  wire [                17:0] one_beta,
    input  wire [                17:0] beta,
    input  wire [                17:0] count,
    // a_l and n_l, 15 cycles after in_valid
    output reg                         step_valid,
    output reg  [   `VMD_ITER_A_W-1:0] step_a,
    output reg  [   `VMD_ITER_N_W-1:0] step_n,
    // Dead layer, 3 cycles after in_valid
    output reg                         dead,
    // Signal term of the SINR, 7 cycles after in_valid
    output reg                         sig_valid,
    output reg  [                31:0] sig
);

  localparam DIAG_W = `VMD_ITER_DIAG_W;
  localparam PROD_W = 33 + 19;

  // Round A_ll to the Ad scale
  reg [DIAG_W:0] biased_reg;
  reg [31:0] ad_reg;
  reg [DIAG_W+31:0] wide;

  always @(*) begin
    wide = {31'd0, biased_reg};
    wide = in_right ? (wide >> in_amount) : (wide << in_amount);
  end

  always @(posedge clk) begin
    biased_reg <= {1'b0, in_value} + in_bias;
    ad_reg     <= wide[31:0];
  end

  // Multiply Ad (1 + beta) and sf beta
  wire signed [PROD_W-1:0] ad_product;
  wire signed [PROD_W-1:0] sf_product;

  vmd_ldl_mul #(
      .A_W(33),
      .B_W(19)
  ) u_mul_ad (
      .clk    (clk),
      .a      ({1'b0, ad_reg}),
      .b      ({1'b0, one_beta}),
      .product(ad_product)
  );

  vmd_ldl_mul #(
      .A_W(33),
      .B_W(19)
  ) u_mul_sf (
      .clk    (clk),
      .a      ({1'b0, sf}),
      .b      ({1'b0, beta}),
      .product(sf_product)
  );

  // Flag a dead layer and form Ad - sf
  reg [31:0] excess_reg;
  reg live_reg;
  reg live_next_reg;

  always @(posedge clk) begin
    excess_reg    <= (ad_reg > sf) ? (ad_reg - sf) : 32'd0;
    live_next_reg <= in_live;
    live_reg      <= live_next_reg;
    dead          <= live_reg && (ad_reg < `VMD_ITER_PIVOT_MIN);
  end

  // Round the denominator to 16 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] denominator_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    denominator_reg <= ad_product - sf_product + 52'h8000;
  end

  // The denominator reaches 2^32 only with sf = 0, which flags the item, so
  // 32 bits carry every value that matters.
  wire [31:0] denominator = denominator_reg[47:16];

  // Step size from the reciprocal
  wire recip_valid;
  wire [31:0] recip_y;
  wire [5:0] recip_n;
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_tag;
  wire unused_early_valid;
  wire unused_early_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [5:0] valid_pipe;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= 6'd0;
    end else begin
      valid_pipe <= {valid_pipe[4:0], in_valid};
    end
  end

  vmd_recip #(
      .IN_W (32),
      .N_W  (6),
      .TAG_W(1)
  ) u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (valid_pipe[4]),
      .in_value   (denominator | {31'd0, denominator == 32'd0}),
      .in_tag     (1'b0),
      .out_valid  (recip_valid),
      .out_y      (recip_y),
      .out_n      (recip_n),
      .out_tag    (unused_tag),
      .early_valid(unused_early_valid),
      .early_tag  (unused_early_tag)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] step_rounded = {1'b0, recip_y} + 33'h4000;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      step_valid <= 1'b0;
    end else begin
      step_valid <= recip_valid;
    end
    step_a <= step_rounded[31:15];
    step_n <= recip_n;
  end

  // Signal term rnd((Ad - sf) KC, 16)
  wire signed [PROD_W-1:0] sig_product;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PROD_W-1:0] sig_rounded_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_ldl_mul #(
      .A_W(33),
      .B_W(19)
  ) u_mul_sig (
      .clk    (clk),
      .a      ({1'b0, excess_reg}),
      .b      ({1'b0, count}),
      .product(sig_product)
  );

  always @(posedge clk) begin
    sig_rounded_reg <= sig_product + 52'h8000;
    sig             <= sig_rounded_reg[47:16];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sig_valid <= 1'b0;
    end else begin
      sig_valid <= valid_pipe[5];
    end
  end

endmodule
