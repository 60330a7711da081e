// Iterative SINR, LLR weight and unbiasing gain of one layer

`include "vmd_defs.vh"

module vmd_iter_report_lane (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       in_valid,
    input  wire [               31:0] in_sig,
    input  wire [      `VMD_QM_W-1:0] in_mod,
    // 1/sf of the item
    input  wire [               31:0] recip_y,
    input  wire [                5:0] recip_n,
    input  wire                       sf_zero,
    // SINR and LLR weight, SINR_LATENCY cycles after in_valid
    output wire                       sinr_valid,
    output wire [               31:0] sinr,
    output reg  [`VMD_LLRSCALE_W-1:0] llr_scale,
    // Unbiasing gain, UNBIAS_LATENCY cycles after in_valid
    output reg                        unbias_valid,
    output reg  [  `VMD_UNBIAS_W-1:0] unbias
);

  localparam SINR_LATENCY = 9;
  localparam UNBIAS_LATENCY = 21;
  localparam MANT_W = 13;

  // Carry the layer's modulation and zero flags
  reg [3:0] mod_pipe[0:UNBIAS_LATENCY-1];
  reg [UNBIAS_LATENCY-1:0] valid_pipe;
  reg [3:0] sf_zero_pipe;
  reg [3:0] sig_zero_pipe;
  reg [5:0] shift_pipe[0:2];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= {UNBIAS_LATENCY{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[UNBIAS_LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    mod_pipe[0]   <= in_mod;
    sf_zero_pipe  <= {sf_zero_pipe[2:0], sf_zero};
    sig_zero_pipe <= {sig_zero_pipe[2:0], in_sig == 32'd0};
    shift_pipe[0] <= recip_n;
    for (stage = 1; stage < UNBIAS_LATENCY; stage = stage + 1) begin
      mod_pipe[stage] <= mod_pipe[stage-1];
    end
    for (stage = 1; stage < 3; stage = stage + 1) begin
      shift_pipe[stage] <= shift_pipe[stage-1];
    end
  end

  // Multiply sig by 1/sf
  wire signed [65:0] sinr_product;

  vmd_ldl_mul u_mul_sinr (
      .clk    (clk),
      .a      ({1'b0, in_sig}),
      .b      ({1'b0, recip_y}),
      .product(sinr_product)
  );

  // Round by n + 18 and saturate
  reg  [65:0] sinr_biased_reg;
  reg  [65:0] sinr_shifted_reg;
  reg  [31:0] sinr_reg;
  wire [ 6:0] sinr_shift = {1'b0, shift_pipe[1]} + 7'd18;

  always @(posedge clk) begin
    sinr_biased_reg  <= sinr_product + (66'd1 << (sinr_shift - 7'd1));
    sinr_shifted_reg <= sinr_biased_reg >> ({1'b0, shift_pipe[2]} + 7'd18);
    if (sf_zero_pipe[3]) begin
      sinr_reg <= sig_zero_pipe[3] ? 32'd0 : 32'hFFFF_FFFF;
    end else if (sinr_shifted_reg[65:32] != 34'd0) begin
      sinr_reg <= 32'hFFFF_FFFF;
    end else begin
      sinr_reg <= sinr_shifted_reg[31:0];
    end
  end

  // LLR weight 16 d^2 SINR as exponent and mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [65:0] llr_product;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [52:0] llr_product_reg;
  reg [5:0] llr_bits_reg;
  reg [31:0] sinr_hold_reg[0:3];

  vmd_ldl_mul u_mul_llr (
      .clk    (clk),
      .a      ({1'b0, sinr_reg}),
      .b      ({13'd0, llr_weight(mod_pipe[4])}),
      .product(llr_product)
  );

  always @(posedge clk) begin
    llr_product_reg <= llr_product[52:0];
    llr_bits_reg    <= bit_length53(llr_product[52:0]);
    sinr_hold_reg[0] <= sinr_reg;
    for (stage = 1; stage < 4; stage = stage + 1) begin
      sinr_hold_reg[stage] <= sinr_hold_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (llr_bits_reg <= 6'd17) begin
      llr_scale <= llr_product_reg[`VMD_LLRSCALE_W+3:4];
    end else if (llr_bits_reg > 6'd48) begin
      llr_scale <= {`VMD_LLRSCALE_W{1'b1}};
    end else begin
      llr_scale <= {llr_bits_reg[4:0] - 5'd17, llr_product_reg[llr_bits_reg-6'd13+:MANT_W]};
    end
  end

  assign sinr_valid = valid_pipe[SINR_LATENCY-1];
  assign sinr = sinr_hold_reg[3];

  // 1/SINR for 1/mu
  /* verilator lint_off UNUSEDSIGNAL */
  wire recip_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] inverse_y;
  wire [5:0] inverse_n;
  wire inverse_zero;
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_early_valid;
  wire unused_early_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_recip #(
      .IN_W (32),
      .N_W  (6),
      .TAG_W(1)
  ) u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (valid_pipe[4]),
      .in_value   (sinr_reg | {31'd0, sinr_reg == 32'd0}),
      .in_tag     (sinr_reg == 32'd0),
      .out_valid  (recip_valid),
      .out_y      (inverse_y),
      .out_n      (inverse_n),
      .out_tag    (inverse_zero),
      .early_valid(unused_early_valid),
      .early_tag  (unused_early_tag)
  );

  // I = min(2^36, 2^30 + rnd(y, n - 12))
  wire [6:0] inverse_shift = {1'b0, inverse_n} - 7'd12;
  wire inverse_right = !inverse_shift[6] && (inverse_shift != 7'd0);
  reg [43:0] inverse_biased_reg;
  reg [6:0] inverse_shift_reg;
  reg inverse_right_reg;
  reg [43:0] inverse_shifted_reg;
  reg [36:0] inverse_reg;
  reg [2:0] inverse_zero_pipe;

  always @(posedge clk) begin
    inverse_biased_reg  <= {12'd0, inverse_y} +
        (inverse_right ? (44'd1 << (inverse_shift - 7'd1)) : 44'd0);
    inverse_shift_reg <= inverse_shift;
    inverse_right_reg <= inverse_right;
    inverse_shifted_reg <= inverse_right_reg ? (inverse_biased_reg >> inverse_shift_reg) :
        (inverse_biased_reg << (7'd0 - inverse_shift_reg));
    inverse_reg         <= (inverse_shifted_reg >= 44'h0F_C000_0000) ? 37'h10_0000_0000 :
        (37'h00_4000_0000 + inverse_shifted_reg[36:0]);
    inverse_zero_pipe <= {inverse_zero_pipe[1:0], inverse_zero};
  end

  // Scale by 1/d and round by 34
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [58:0] unbias_product;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  reg [58:0] unbias_biased_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [2:0] unbias_zero_pipe;

  vmd_ldl_mul #(
      .A_W(38),
      .B_W(21)
  ) u_mul_unbias (
      .clk    (clk),
      .a      ({1'b0, inverse_reg}),
      .b      ({1'b0, inverse_distance(mod_pipe[UNBIAS_LATENCY-5])}),
      .product(unbias_product)
  );

  always @(posedge clk) begin
    unbias_biased_reg <= unbias_product + 59'h2_0000_0000;
    unbias_zero_pipe  <= {unbias_zero_pipe[1:0], inverse_zero_pipe[2]};
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      unbias_valid <= 1'b0;
    end else begin
      unbias_valid <= valid_pipe[UNBIAS_LATENCY-2];
    end
    if (unbias_zero_pipe[2] || (unbias_biased_reg[58:34+`VMD_UNBIAS_W] != 0)) begin
      unbias <= {`VMD_UNBIAS_W{1'b1}};
    end else begin
      unbias <= unbias_biased_reg[34+:`VMD_UNBIAS_W];
    end
  end

  // Modulation constants and the 53-bit leading-one position
  `include "vmd_report_consts.vh"

endmodule
