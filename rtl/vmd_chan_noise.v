// Normalized noise variance of an item

`include "vmd_defs.vh"

module vmd_chan_noise (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    // Per-antenna variances, one per cycle
    input  wire                     noise_valid,
    input  wire                     noise_first,
    input  wire                     noise_last,
    input  wire [ `VMD_NOISE_W-1:0] noise_value,
    input  wire [   `VMD_ANT_W-1:0] antennas,
    input  wire [   `VMD_EXP_W-1:0] exponent,
    // sigma^2 in Gram units
    output wire                     sigma2_valid,
    output reg  [`VMD_SIGMA2_W-1:0] sigma2
);

  localparam SUM_W = `VMD_NOISE_W + 6;
  localparam K_W = 23;
  localparam HALF_W = SUM_W / 2;
  localparam SIGMA2_MAX = 38'h3F_FFFF_FFFF;

  // round(2^24 / antennas)
  function [K_W-1:0] mean_recip;
    input [`VMD_ANT_W-1:0] count;
    begin
      case (count)
        7'd8: mean_recip = 23'd2097152;
        7'd16: mean_recip = 23'd1048576;
        7'd24: mean_recip = 23'd699051;
        7'd32: mean_recip = 23'd524288;
        7'd40: mean_recip = 23'd419430;
        7'd48: mean_recip = 23'd349525;
        7'd56: mean_recip = 23'd299593;
        7'd64: mean_recip = 23'd262144;
        default: mean_recip = 23'd4194304;
      endcase
    end
  endfunction

  // Sum the variances of the job's antennas
  reg [ SUM_W-1:0] sum_reg;
  reg [   K_W-1:0] recip_reg;
  reg [`VMD_EXP_W-1:0] exp_reg;

  always @(posedge clk) begin
    if (noise_valid) begin
      sum_reg <= (noise_first ? {SUM_W{1'b0}} : sum_reg) + {6'd0, noise_value};
    end
    if (noise_valid && noise_last) begin
      recip_reg <= mean_recip(antennas);
      exp_reg   <= exponent;
    end
  end

  // Stage valid bits
  reg [6:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= 7'd0;
    end else begin
      valid_reg <= {valid_reg[5:0], noise_valid && noise_last};
    end
  end

  // Multiply by 1/antennas in four partial products
  reg [ HALF_W+12-1:0] part_ll_reg;
  reg [ HALF_W+12-1:0] part_lh_reg;
  reg [ HALF_W+12-1:0] part_hl_reg;
  reg [ HALF_W+12-1:0] part_hh_reg;
  reg [`VMD_EXP_W-1:0] exp1_reg;

  always @(posedge clk) begin
    part_ll_reg <= sum_reg[HALF_W-1:0] * recip_reg[10:0];
    part_lh_reg <= sum_reg[HALF_W-1:0] * recip_reg[K_W-1:11];
    part_hl_reg <= sum_reg[SUM_W-1:HALF_W] * recip_reg[10:0];
    part_hh_reg <= sum_reg[SUM_W-1:HALF_W] * recip_reg[K_W-1:11];
    exp1_reg <= exp_reg;
  end

  // Add the partial products
  reg [ HALF_W+24-1:0] low_reg;
  reg [ HALF_W+24-1:0] high_reg;
  reg [`VMD_EXP_W-1:0] exp2_reg;

  always @(posedge clk) begin
    low_reg  <= {12'd0, part_ll_reg} + {part_lh_reg, 11'd0};
    high_reg <= {12'd0, part_hl_reg} + {part_hh_reg, 11'd0};
    exp2_reg <= exp1_reg;
  end

  reg [SUM_W+K_W-1:0] product_reg;
  reg [`VMD_EXP_W-1:0] exp3_reg;
  wire [SUM_W+K_W:0] product_sum = {{(SUM_W + K_W - HALF_W - 23) {1'b0}}, low_reg} +
      {high_reg, {HALF_W{1'b0}}};

  always @(posedge clk) begin
    product_reg <= product_sum[SUM_W+K_W-1:0];
    exp3_reg <= exp2_reg;
  end

  // Round the mean to UQ24.8 and saturate to 32 bits
  wire [SUM_W+K_W:0] mean_sum = {1'b0, product_reg} + {{(SUM_W + K_W - 23) {1'b0}}, 24'h80_0000};
  wire [SUM_W+K_W-24:0] mean_wide = mean_sum[SUM_W+K_W:24];
  reg [`VMD_NOISE_W-1:0] mean_reg;
  reg [`VMD_EXP_W-1:0] exp4_reg;

  always @(posedge clk) begin
    mean_reg <= (mean_wide[SUM_W+K_W-24:`VMD_NOISE_W] != 0) ? {`VMD_NOISE_W{1'b1}} :
        mean_wide[`VMD_NOISE_W-1:0];
    exp4_reg <= exp3_reg;
  end

  // Scale by 2^(2e)
  reg [`VMD_NOISE_W+29:0] scaled_reg;

  always @(posedge clk) begin
    scaled_reg <= {30'd0, mean_reg} << {exp4_reg, 1'b0};
  end

  // Round off the 8 fraction bits and saturate to 38 bits
  wire [`VMD_NOISE_W+29:0] rounded_sum = scaled_reg + {{(`VMD_NOISE_W + 22) {1'b0}}, 8'd128};
  wire [`VMD_NOISE_W+21:0] rounded = rounded_sum[`VMD_NOISE_W+29:8];

  always @(posedge clk) begin
    sigma2 <= (rounded[`VMD_NOISE_W+21:38] != 0) ? {2'b00, SIGMA2_MAX} : {2'b00, rounded[37:0]};
  end

  assign sigma2_valid = valid_reg[6];

endmodule
