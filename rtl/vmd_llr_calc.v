// Unbiasing and max-log LLRs of one layer estimate

`include "vmd_defs.vh"

module vmd_llr_calc (
    input  wire                       clk,
    input  wire                       in_valid,
    input  wire [     `VMD_EST_W-1:0] in_re,
    input  wire [     `VMD_EST_W-1:0] in_im,
    input  wire [  `VMD_UNBIAS_W-1:0] in_unbias,
    input  wire [`VMD_LLRSCALE_W-1:0] in_scale,
    input  wire [                2:0] in_bits_per_dim,
    input  wire                       in_zero,
    output wire [               63:0] out_llr
);

  localparam R_W = 18;
  localparam LAM_W = 20;
  localparam PROD_W = `VMD_EST_W + `VMD_UNBIAS_W + 1;
  localparam MANT_W = 13;
  localparam SCALED_W = MANT_W + LAM_W;
  localparam ROUND_W = SCALED_W + 4;

  // Side information travels with the data
  reg         [         12:0] mant_reg     [0:5];
  reg         [          4:0] exp_reg      [0:8];
  reg         [          2:0] bits_reg     [0:9];
  reg                         zero_reg     [0:9];

  // Unbias
  reg signed  [   PROD_W-1:0] prod_re_reg;
  reg signed  [   PROD_W-1:0] prod_im_reg;
  reg signed  [      R_W-1:0] r_re_reg;
  reg signed  [      R_W-1:0] r_im_reg;

  // Metrics, I and Q, one new metric per stage
  reg signed  [    LAM_W-1:0] lam_re_reg   [0:3] [0:3];
  reg signed  [    LAM_W-1:0] lam_im_reg   [0:3] [0:3];

  // Weighting and rounding of the eight bit metrics
  reg signed  [ SCALED_W-1:0] scaled_reg   [0:7];
  reg         [ SCALED_W-1:0] magnitude_reg[0:7];
  reg                         negative_reg [0:7] [0:2];
  reg         [  ROUND_W-1:0] rounded_reg  [0:7];
  reg         [  ROUND_W-1:0] shifted_reg  [0:7];
  reg         [         63:0] llr_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   PROD_W-1:0] prod_re_rnd;
  wire signed [   PROD_W-1:0] prod_im_rnd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PROD_W-12-1:0] r_re_full;
  wire signed [PROD_W-12-1:0] r_im_full;

  integer                     stage;
  integer                     bit_index;

  // Stage 1: multiply by the unbiasing gain
  always @(posedge clk) begin
    prod_re_reg <= $signed(in_re) * $signed({1'b0, in_unbias});
    prod_im_reg <= $signed(in_im) * $signed({1'b0, in_unbias});
    mant_reg[0] <= in_scale[MANT_W-1:0];
    exp_reg[0]  <= in_scale[`VMD_LLRSCALE_W-1:MANT_W];
    bits_reg[0] <= in_bits_per_dim;
    zero_reg[0] <= in_zero || !in_valid;
  end

  // Stage 2: round by 12 bits and saturate to 18
  assign prod_re_rnd = prod_re_reg + {{(PROD_W - 12) {1'b0}}, 12'h800};
  assign prod_im_rnd = prod_im_reg + {{(PROD_W - 12) {1'b0}}, 12'h800};
  assign r_re_full   = prod_re_rnd[PROD_W-1:12];
  assign r_im_full   = prod_im_rnd[PROD_W-1:12];

  function automatic signed [R_W-1:0] sat_r;
    input signed [PROD_W-12-1:0] value;
    begin
      if (value > $signed({{(PROD_W - 12 - R_W + 1) {1'b0}}, {(R_W - 1) {1'b1}}})) begin
        sat_r = {1'b0, {(R_W - 1) {1'b1}}};
      end else if (value < -$signed(
              {{(PROD_W - 12 - R_W + 1) {1'b0}}, {(R_W - 1) {1'b1}}}
          ) - 1) begin
        sat_r = {1'b1, {(R_W - 1) {1'b0}}};
      end else begin
        sat_r = value[R_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    r_re_reg    <= sat_r(r_re_full);
    r_im_reg    <= sat_r(r_im_full);
    mant_reg[1] <= mant_reg[0];
    exp_reg[1]  <= exp_reg[0];
    bits_reg[1] <= bits_reg[0];
    zero_reg[1] <= zero_reg[0];
  end

  // Threshold 2^(m-k) in Q.12 for metric k
  function automatic signed [LAM_W-1:0] threshold;
    input [2:0] bits_per_dim;
    input integer k;
    begin
      threshold = $signed({{(LAM_W - 1) {1'b0}}, 1'b1}) <<< (12 + {29'd0, bits_per_dim} - k);
    end
  endfunction

  function automatic signed [LAM_W-1:0] magnitude_of;
    input signed [LAM_W-1:0] value;
    begin
      magnitude_of = value[LAM_W-1] ? -value : value;
    end
  endfunction

  // Stages 3 to 6: metrics lam_0 to lam_3
  always @(posedge clk) begin
    lam_re_reg[0][0] <= {{(LAM_W - R_W) {r_re_reg[R_W-1]}}, r_re_reg};
    lam_im_reg[0][0] <= {{(LAM_W - R_W) {r_im_reg[R_W-1]}}, r_im_reg};
    for (stage = 1; stage < 4; stage = stage + 1) begin
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        if (bit_index == stage) begin
          lam_re_reg[stage][bit_index] <= threshold(
              bits_reg[stage+1], bit_index
          ) - magnitude_of(
              lam_re_reg[stage-1][bit_index-1]
          );
          lam_im_reg[stage][bit_index] <= threshold(
              bits_reg[stage+1], bit_index
          ) - magnitude_of(
              lam_im_reg[stage-1][bit_index-1]
          );
        end else begin
          lam_re_reg[stage][bit_index] <= lam_re_reg[stage-1][bit_index];
          lam_im_reg[stage][bit_index] <= lam_im_reg[stage-1][bit_index];
        end
      end
    end
    for (stage = 2; stage < 6; stage = stage + 1) begin
      mant_reg[stage] <= mant_reg[stage-1];
    end
    for (stage = 2; stage < 9; stage = stage + 1) begin
      exp_reg[stage] <= exp_reg[stage-1];
    end
    for (stage = 2; stage < 10; stage = stage + 1) begin
      bits_reg[stage] <= bits_reg[stage-1];
      zero_reg[stage] <= zero_reg[stage-1];
    end
  end

  function automatic signed [SCALED_W-1:0] metric;
    input integer index;
    begin
      metric = index[0] ? {{(SCALED_W - LAM_W) {lam_im_reg[3][index/2][LAM_W-1]}}, lam_im_reg[3][index/2]} :
                          {{(SCALED_W - LAM_W) {lam_re_reg[3][index/2][LAM_W-1]}}, lam_re_reg[3][index/2]};
    end
  endfunction

  // Stage 7: weight each metric, bit 2k from I and bit 2k+1 from Q
  // Stage 8: magnitude
  // Stage 9: add half an LSB of the output
  // Stage 10: shift by 36 - exponent
  always @(posedge clk) begin
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      scaled_reg[bit_index] <= $signed({1'b0, mant_reg[5]}) * metric(bit_index);
      magnitude_reg[bit_index] <= scaled_reg[bit_index][SCALED_W-1] ? -scaled_reg[bit_index] :
                                                                       scaled_reg[bit_index];
      negative_reg[bit_index][0] <= scaled_reg[bit_index][SCALED_W-1];
      negative_reg[bit_index][1] <= negative_reg[bit_index][0];
      negative_reg[bit_index][2] <= negative_reg[bit_index][1];
      rounded_reg[bit_index] <= {4'd0, magnitude_reg[bit_index]} +
                                ({{(ROUND_W - 1) {1'b0}}, 1'b1} << (6'd35 - {1'b0, exp_reg[7]}));
      shifted_reg[bit_index] <= rounded_reg[bit_index] >> (6'd36 - {1'b0, exp_reg[8]});
    end
  end

  // Stage 11: clamp, sign, and zero the unused bits
  always @(posedge clk) begin
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      if (zero_reg[9] || (bit_index >= 2 * bits_reg[9])) begin
        llr_reg[8*bit_index+:8] <= 8'd0;
      end else if (shifted_reg[bit_index] >= 127) begin
        llr_reg[8*bit_index+:8] <= negative_reg[bit_index][2] ? -8'sd127 : 8'sd127;
      end else begin
        llr_reg[8*bit_index+:8] <= negative_reg[bit_index][2] ? -shifted_reg[bit_index][7:0] :
                                                                 shifted_reg[bit_index][7:0];
      end
    end
  end

  assign out_llr = llr_reg;

endmodule
