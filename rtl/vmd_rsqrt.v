// Pipelined Newton-Raphson reciprocal square root

module vmd_rsqrt #(
    parameter N_W   = 6,
    parameter TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             in_valid,
    input  wire [     31:0] in_value,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [     31:0] out_y,
    output wire [  N_W-1:0] out_n,
    output wire [TAG_W-1:0] out_tag
);

  `include "vmd_rsqrt_seed.vh"

  localparam LATENCY = 8;
  localparam [31:0] THREE_HALVES = 32'hC000_0000;

  // Leading one position rounded up to even
  function [N_W-1:0] even_length;
    input [31:0] value;
    integer b;
    begin
      even_length = 0;
      for (b = 0; b < 32; b = b + 1) begin
        if (value[b]) begin
          even_length = b[N_W-1:0] + 1'b1;
        end
      end
      even_length = even_length + {{(N_W - 1) {1'b0}}, even_length[0]};
    end
  endfunction

  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];
  reg [N_W-1:0] n_reg[0:LATENCY-1];

  reg [31:0] mant_reg;
  reg [31:0] mant_pipe[0:1];
  reg [15:0] seed_reg;
  reg [15:0] seed_pipe[0:3];
  reg [31:0] square_reg;
  reg [31:0] prod_hh_reg;
  reg [31:0] prod_hl_reg;
  reg [31:0] prod_lh_reg;
  reg [15:0] prod_ll_reg;
  reg [17:0] prod_mid_reg;
  reg [31:0] prod_high_reg;
  reg [31:0] error_reg;
  reg [31:0] corr_high_reg;
  reg [15:0] corr_low_reg;
  reg [31:0] y_reg;

  integer stage;

  wire [N_W-1:0] in_bits = even_length(in_value);

  // Delay valid, tag and bit length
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

  // Normalize to a mantissa in [2^30, 2^32)
  wire [5:0] align_shift = 6'd32 - in_bits[5:0];
  always @(posedge clk) begin
    mant_reg <= in_value << align_shift;
  end

  // Look up the seed of the upper or lower half-octave
  wire [7:0] seed_index = mant_reg[31] ? {1'b1, mant_reg[30:24]} : {1'b0, mant_reg[29:23]};
  always @(posedge clk) begin
    seed_reg     <= rsqrt_seed(seed_index);
    mant_pipe[0] <= mant_reg;
    mant_pipe[1] <= mant_pipe[0];
  end

  // Square the seed: (y0 * y0) >> 30 with y0 = seed 2^15
  always @(posedge clk) begin
    square_reg   <= seed_reg * seed_reg;
    seed_pipe[0] <= seed_reg;
    for (stage = 1; stage < 4; stage = stage + 1) begin
      seed_pipe[stage] <= seed_pipe[stage-1];
    end
  end

  // Partial products of m times the square; the low 16 bits of the low
  // product never carry past bit 32, so they are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] prod_ll = mant_pipe[1][15:0] * square_reg[15:0];
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    prod_hh_reg <= mant_pipe[1][31:16] * square_reg[31:16];
    prod_hl_reg <= mant_pipe[1][31:16] * square_reg[15:0];
    prod_lh_reg <= mant_pipe[1][15:0] * square_reg[31:16];
    prod_ll_reg <= prod_ll[31:16];
  end

  // Add the middle terms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] prod_mid = {2'b00, prod_hl_reg} + {2'b00, prod_lh_reg} + {18'd0, prod_ll_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    prod_mid_reg  <= prod_mid[33:16];
    prod_high_reg <= prod_hh_reg;
  end

  // Error term 3 2^30 - ((m * square) >> 32)
  always @(posedge clk) begin
    error_reg <= THREE_HALVES - prod_high_reg - {14'd0, prod_mid_reg};
  end

  // Correction: y = (y0 * error) >> 31 = (seed * error) >> 16
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] corr_low = seed_pipe[3] * error_reg[15:0];
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    corr_high_reg <= seed_pipe[3] * error_reg[31:16];
    corr_low_reg  <= corr_low[31:16];
  end

  always @(posedge clk) begin
    y_reg <= corr_high_reg + {16'd0, corr_low_reg};
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_y = y_reg;
  assign out_n = n_reg[LATENCY-1];
  assign out_tag = tag_reg[LATENCY-1];

endmodule
