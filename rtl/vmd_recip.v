// Pipelined Newton-Raphson reciprocal

module vmd_recip #(
    parameter IN_W  = 32,
    parameter N_W   = 6,
    parameter TAG_W = 1,
    parameter Y_W   = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             in_valid,
    input  wire [ IN_W-1:0] in_value,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [  Y_W-1:0] out_y,
    output wire [  N_W-1:0] out_n,
    output wire [TAG_W-1:0] out_tag,
    output wire             early_valid,
    output wire [TAG_W-1:0] early_tag
);

  `include "vmd_recip_seed.vh"

  localparam LATENCY = 9;
  localparam ALIGN_W = (IN_W > Y_W) ? IN_W : Y_W;
  localparam HIGH_W = Y_W - 16;
  localparam [2*Y_W:0] ERROR2_BIAS = {2'b01, {Y_W{1'b0}}, {(Y_W - 1) {1'b1}}};

  // leading one position
  function [N_W-1:0] bit_length;
    input [IN_W-1:0] value;
    integer b;
    begin
      bit_length = 0;
      for (b = 0; b < IN_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[N_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];
  reg [N_W-1:0] n_reg[0:LATENCY-1];

  reg [Y_W-1:0] mant_reg;
  reg [Y_W-1:0] mant_pipe[0:3];
  reg [15:0] seed_reg;
  reg [15:0] seed_pipe[0:1];
  reg [Y_W-1:0] prod_high_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] prod_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [Y_W:0] error_reg;
  reg [Y_W:0] corr_high_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] corr_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [Y_W-1:0] y1_reg;
  reg [Y_W-1:0] y1_pipe[0:0];
  reg [2*HIGH_W:0] step_hh_reg;
  reg [Y_W-1:0] step_hl_reg;
  reg [Y_W:0] step_lh_reg;
  reg [31:0] step_ll_reg;
  reg [Y_W-1:0] step_ch_reg;
  reg [31:0] step_cl_reg;
  reg [Y_W:0] error2_reg;
  reg [2*HIGH_W:0] fine_hh_reg;
  reg [Y_W-1:0] fine_hl_reg;
  reg [Y_W:0] fine_lh_reg;
  reg [31:0] fine_ll_reg;
  reg [Y_W-1:0] y_reg;

  integer stage;
  integer mant_stage;

  wire [N_W-1:0] in_bits = bit_length(in_value);

  // delay valid, tag and bit length
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= in_tag;
    n_reg[0]   <= in_bits;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
      n_reg[stage]   <= n_reg[stage-1];
    end
  end

  // normalize to a Y_W-bit mantissa with its leading one on top
  wire [ALIGN_W-1:0] aligned = {{(ALIGN_W - IN_W) {1'b0}}, in_value} << (ALIGN_W - in_bits);
  always @(posedge clk) begin
    mant_reg <= aligned[ALIGN_W-1-:Y_W];
  end

  // look up the seed
  always @(posedge clk) begin
    seed_reg     <= recip_seed(mant_reg[Y_W-2-:8]);
    mant_pipe[0] <= mant_reg;
    for (mant_stage = 1; mant_stage < 4; mant_stage = mant_stage + 1) begin
      mant_pipe[mant_stage] <= mant_pipe[mant_stage-1];
    end
  end

  // first step: error 2 - m y0 with y0 = seed 2^(Y_W-17)
  always @(posedge clk) begin
    prod_high_reg <= mant_pipe[0][Y_W-1:16] * seed_reg;
    prod_low_reg  <= mant_pipe[0][15:0] * seed_reg;
    seed_pipe[0]  <= seed_reg;
    seed_pipe[1]  <= seed_pipe[0];
  end

  always @(posedge clk) begin
    error_reg <= {1'b1, {Y_W{1'b0}}} - {1'b0, prod_high_reg} - {{(Y_W - 15) {1'b0}}, prod_low_reg[31:16]};
  end

  // first step: y1 = y0 (2 - m y0)
  always @(posedge clk) begin
    corr_high_reg <= error_reg[Y_W:16] * seed_pipe[1];
    corr_low_reg  <= error_reg[15:0] * seed_pipe[1];
  end

  // second step: partial products of m y1, taken from the two halves of y1
  // before they are added, to keep the sum off the reciprocal's critical path
  wire [ 15:0] corr_carry = corr_low_reg[31:16];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Y_W:0] y1_sum = corr_high_reg + {{(Y_W - 15) {1'b0}}, corr_carry};
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    y1_reg      <= y1_sum[Y_W-1:0];
    step_hh_reg <= mant_pipe[3][Y_W-1:16] * corr_high_reg[Y_W:16];
    step_hl_reg <= mant_pipe[3][Y_W-1:16] * corr_high_reg[15:0];
    step_lh_reg <= mant_pipe[3][15:0] * corr_high_reg[Y_W:16];
    step_ll_reg <= mant_pipe[3][15:0] * corr_high_reg[15:0];
    step_ch_reg <= mant_pipe[3][Y_W-1:16] * corr_carry;
    step_cl_reg <= mant_pipe[3][15:0] * corr_carry;
  end

  // second step: 2^Y_W - floor(m y1 / 2^(Y_W-1)), taken as one sum
  wire [2*Y_W:0] step_sum = {step_hh_reg, step_ll_reg} +
      ({{(Y_W + 1) {1'b0}}, step_hl_reg} << 16) + ({{Y_W{1'b0}}, step_lh_reg} << 16) +
      ({{(Y_W + 1) {1'b0}}, step_ch_reg} << 16) + {{(2 * Y_W - 31) {1'b0}}, step_cl_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*Y_W:0] error2_wide = ERROR2_BIAS - step_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    error2_reg <= error2_wide[2*Y_W-1:Y_W-1];
    y1_pipe[0] <= y1_reg;
  end

  // second step: y = y1 (2 - m y1)
  always @(posedge clk) begin
    fine_hh_reg <= y1_pipe[0][Y_W-1:16] * error2_reg[Y_W:16];
    fine_hl_reg <= y1_pipe[0][Y_W-1:16] * error2_reg[15:0];
    fine_lh_reg <= y1_pipe[0][15:0] * error2_reg[Y_W:16];
    fine_ll_reg <= y1_pipe[0][15:0] * error2_reg[15:0];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*Y_W+1:0] fine_sum = {fine_hh_reg, fine_ll_reg} +
      ({{(Y_W + 2) {1'b0}}, fine_hl_reg} << 16) + ({{(Y_W + 1) {1'b0}}, fine_lh_reg} << 16);
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    y_reg <= fine_sum[2*Y_W-2:Y_W-1];
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_y = y_reg;
  assign out_n = n_reg[LATENCY-1];
  assign out_tag = tag_reg[LATENCY-1];

  // one cycle ahead of the result, for consumers that register a command first
  assign early_valid = valid_reg[LATENCY-2];
  assign early_tag = tag_reg[LATENCY-2];

endmodule
