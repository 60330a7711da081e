// Iterative gamma from kappa and rho

`include "vmd_defs.vh"

module vmd_iter_gamma (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    // Reciprocal of the largest Ad, with the item's values
    input  wire                         in_valid,
    input  wire [                  1:0] in_tag,
    input  wire [                 31:0] in_y,
    input  wire [                  5:0] in_n,
    input  wire [                 31:0] sf,
    input  wire [                 17:0] beta,
    input  wire [                 17:0] one_beta,
    input  wire [                 17:0] root_beta,
    // gamma, UQ1.15
    output reg                          gamma_valid,
    output reg  [                  1:0] gamma_tag,
    output reg  [`VMD_ITER_GAMMA_W-1:0] gamma
);

  localparam KAPPA_DELAY = 5;
  localparam DEN_DELAY = 8;

  // Carry the item's values to the stages that use them
  wire [1:0] kappa_tag;
  wire kappa_live;
  wire [5:0] kappa_n;
  wire [35:0] kappa_constants;
  wire [17:0] den_one_beta;

  vmd_array_pipe #(
      .WIDTH(1 + 2 + 36),
      .DEPTH(KAPPA_DELAY)
  ) u_kappa_pipe (
      .clk     (clk),
      .rst_n   (rst_n && !flush),
      .in_data ({in_valid, in_tag, beta, root_beta}),
      .out_data({kappa_live, kappa_tag, kappa_constants})
  );

  vmd_array_pipe #(
      .WIDTH(6),
      .DEPTH(2)
  ) u_n_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_n),
      .out_data(kappa_n)
  );

  vmd_array_pipe #(
      .WIDTH(18),
      .DEPTH(DEN_DELAY)
  ) u_one_beta_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (one_beta),
      .out_data(den_one_beta)
  );

  // kappa = min(2^16, rnd(sf y, n + 14))
  wire signed [65:0] kappa_product;
  reg [65:0] kappa_biased_reg;
  reg [65:0] kappa_shifted_reg;
  reg [5:0] kappa_n_reg;
  reg [16:0] kappa_reg;

  vmd_ldl_mul u_mul_kappa (
      .clk    (clk),
      .a      ({1'b0, sf}),
      .b      ({1'b0, in_y}),
      .product(kappa_product)
  );

  always @(posedge clk) begin
    kappa_biased_reg  <= kappa_product + (66'd1 << ({1'b0, kappa_n} + 7'd13));
    kappa_n_reg       <= kappa_n;
    kappa_shifted_reg <= kappa_biased_reg >> ({1'b0, kappa_n_reg} + 7'd14);
    kappa_reg         <= (kappa_shifted_reg > 66'h1_0000) ? 17'h1_0000 : kappa_shifted_reg[16:0];
  end

  // kappa beta and 2 sqrt(beta) (1 - kappa)
  wire [17:0] kappa_beta = kappa_constants[35:18];
  wire [17:0] kappa_root_beta = kappa_constants[17:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [36:0] scaled_product;
  wire signed [36:0] numerator_product;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_ldl_mul #(
      .A_W(18),
      .B_W(19)
  ) u_mul_scaled (
      .clk    (clk),
      .a      ({1'b0, kappa_reg}),
      .b      ({1'b0, kappa_beta}),
      .product(scaled_product)
  );

  vmd_ldl_mul #(
      .A_W(19),
      .B_W(18)
  ) u_mul_numerator (
      .clk    (clk),
      .a      ({1'b0, kappa_root_beta}),
      .b      ({1'b0, 17'h1_0000 - kappa_reg}),
      .product(numerator_product)
  );

  reg [1:0] scaled_tag_reg[0:2];
  reg [2:0] scaled_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      scaled_valid_reg <= 3'd0;
    end else begin
      scaled_valid_reg <= {scaled_valid_reg[1:0], kappa_live};
    end
    scaled_tag_reg[0] <= kappa_tag;
    scaled_tag_reg[1] <= scaled_tag_reg[0];
    scaled_tag_reg[2] <= scaled_tag_reg[1];
  end

  // Denominator max(1, 1 + beta - rnd(kappa beta, 16))
  reg [20:0] kappa_term_reg;
  reg [35:0] numerator_reg;
  reg [35:0] numerator_hold_reg;
  reg [17:0] denominator_reg;
  reg [1:0] denominator_tag_reg;
  reg denominator_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [36:0] kappa_term_sum = scaled_product + 37'h8000;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    kappa_term_reg <= kappa_term_sum[36:16];
    numerator_reg <= numerator_product[35:0];
    numerator_hold_reg <= numerator_reg;
    denominator_reg    <= ({3'd0, den_one_beta} > kappa_term_reg) ?
        (den_one_beta - kappa_term_reg[17:0]) : 18'd1;
    denominator_tag_reg <= scaled_tag_reg[2];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      denominator_valid_reg <= 1'b0;
    end else begin
      denominator_valid_reg <= scaled_valid_reg[2];
    end
  end

  // rho = min(2^16 - 1, rnd(numerator y, n + 30))
  wire rho_recip_valid;
  wire [31:0] rho_recip_y;
  wire [5:0] rho_recip_n;
  wire [37:0] rho_recip_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] unused_early_valid;
  wire [39:0] unused_early_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_recip #(
      .IN_W (18),
      .N_W  (6),
      .TAG_W(38)
  ) u_recip_rho (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (denominator_valid_reg),
      .in_value   (denominator_reg),
      .in_tag     ({denominator_tag_reg, numerator_hold_reg}),
      .out_valid  (rho_recip_valid),
      .out_y      (rho_recip_y),
      .out_n      (rho_recip_n),
      .out_tag    (rho_recip_tag),
      .early_valid(unused_early_valid[0]),
      .early_tag  (unused_early_tag[37:0])
  );

  wire signed [69:0] rho_product;
  reg [69:0] rho_biased_reg;
  reg [69:0] rho_shifted_reg;
  reg [15:0] rho_reg;
  reg [5:0] rho_n_reg[0:2];
  reg [1:0] rho_tag_reg[0:4];
  reg [4:0] rho_valid_reg;
  integer stage;

  vmd_ldl_mul #(
      .A_W(37),
      .B_W(33)
  ) u_mul_rho (
      .clk    (clk),
      .a      ({1'b0, rho_recip_tag[35:0]}),
      .b      ({1'b0, rho_recip_y}),
      .product(rho_product)
  );

  always @(posedge clk) begin
    rho_n_reg[0]   <= rho_recip_n;
    rho_tag_reg[0] <= rho_recip_tag[37:36];
    for (stage = 1; stage < 3; stage = stage + 1) begin
      rho_n_reg[stage] <= rho_n_reg[stage-1];
    end
    for (stage = 1; stage < 5; stage = stage + 1) begin
      rho_tag_reg[stage] <= rho_tag_reg[stage-1];
    end
    rho_biased_reg  <= rho_product + (70'd1 << ({1'b0, rho_n_reg[1]} + 7'd29));
    rho_shifted_reg <= rho_biased_reg >> ({1'b0, rho_n_reg[2]} + 7'd30);
    rho_reg         <= (rho_shifted_reg > 70'hFFFF) ? 16'hFFFF : rho_shifted_reg[15:0];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rho_valid_reg <= 5'd0;
    end else begin
      rho_valid_reg <= {rho_valid_reg[3:0], rho_recip_valid};
    end
  end

  // w = min(2^32 - 1, 2^32 - rho^2)
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [33:0] square_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] rest_reg;
  reg [1:0] rest_tag_reg[0:2];
  reg [2:0] rest_valid_reg;

  vmd_ldl_mul #(
      .A_W(17),
      .B_W(17)
  ) u_mul_square (
      .clk    (clk),
      .a      ({1'b0, rho_reg}),
      .b      ({1'b0, rho_reg}),
      .product(square_product)
  );

  always @(posedge clk) begin
    rest_reg <= (square_product[31:0] == 32'd0) ? 32'hFFFF_FFFF : (32'd0 - square_product[31:0]);
    rest_tag_reg[0] <= rho_tag_reg[4];
    rest_tag_reg[1] <= rest_tag_reg[0];
    rest_tag_reg[2] <= rest_tag_reg[1];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rest_valid_reg <= 3'd0;
    end else begin
      rest_valid_reg <= {rest_valid_reg[1:0], rho_valid_reg[4]};
    end
  end

  // root = rnd(w rsqrt(w), 30 + n/2)
  wire root_valid;
  wire [31:0] root_y;
  wire [5:0] root_n;
  wire [33:0] root_tag;

  vmd_rsqrt #(
      .N_W  (6),
      .TAG_W(34)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (rest_valid_reg[2]),
      .in_value (rest_reg),
      .in_tag   ({rest_tag_reg[2], rest_reg}),
      .out_valid(root_valid),
      .out_y    (root_y),
      .out_n    (root_n),
      .out_tag  (root_tag)
  );

  wire signed [65:0] root_product;
  reg [65:0] root_biased_reg;
  reg [16:0] root_reg;
  reg [17:0] sum_reg;
  reg [5:0] root_n_reg[0:2];
  reg [1:0] root_tag_reg[0:4];
  reg [4:0] root_valid_reg;

  vmd_ldl_mul u_mul_root (
      .clk    (clk),
      .a      ({1'b0, root_tag[31:0]}),
      .b      ({1'b0, root_y}),
      .product(root_product)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [65:0] root_shifted = root_biased_reg >> ({1'b0, root_n_reg[2][5:1]} + 7'd30);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    root_n_reg[0]   <= root_n;
    root_tag_reg[0] <= root_tag[33:32];
    for (stage = 1; stage < 3; stage = stage + 1) begin
      root_n_reg[stage] <= root_n_reg[stage-1];
    end
    for (stage = 1; stage < 5; stage = stage + 1) begin
      root_tag_reg[stage] <= root_tag_reg[stage-1];
    end
    root_biased_reg <= root_product + (66'd1 << ({1'b0, root_n_reg[1][5:1]} + 7'd29));
    root_reg        <= root_shifted[16:0];
    sum_reg         <= 18'h1_0000 + {1'b0, root_reg};
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      root_valid_reg <= 5'd0;
    end else begin
      root_valid_reg <= {root_valid_reg[3:0], root_valid};
    end
  end

  // gamma = min(2^16 - 1, rnd(recip(2^16 + root), n - 2))
  wire gamma_recip_valid;
  wire [31:0] gamma_recip_y;
  wire [5:0] gamma_recip_n;
  wire [1:0] gamma_recip_tag;
  reg [32:0] gamma_biased_reg;
  reg [5:0] gamma_n_reg;
  reg [1:0] gamma_tag_reg;
  reg gamma_biased_valid_reg;

  vmd_recip #(
      .IN_W (18),
      .N_W  (6),
      .TAG_W(2)
  ) u_recip_gamma (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (root_valid_reg[4]),
      .in_value   (sum_reg),
      .in_tag     (root_tag_reg[4]),
      .out_valid  (gamma_recip_valid),
      .out_y      (gamma_recip_y),
      .out_n      (gamma_recip_n),
      .out_tag    (gamma_recip_tag),
      .early_valid(unused_early_valid[1]),
      .early_tag  (unused_early_tag[39:38])
  );

  wire [32:0] gamma_shifted = gamma_biased_reg >> (gamma_n_reg - 6'd2);

  always @(posedge clk) begin
    gamma_biased_reg <= {1'b0, gamma_recip_y} + (33'd1 << (gamma_recip_n - 6'd3));
    gamma_n_reg      <= gamma_recip_n;
    gamma_tag_reg    <= gamma_recip_tag;
    gamma            <= (gamma_shifted > 33'hFFFF) ? 16'hFFFF : gamma_shifted[15:0];
    gamma_tag        <= gamma_tag_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gamma_biased_valid_reg <= 1'b0;
      gamma_valid            <= 1'b0;
    end else begin
      gamma_biased_valid_reg <= gamma_recip_valid;
      gamma_valid            <= gamma_biased_valid_reg;
    end
  end

endmodule
