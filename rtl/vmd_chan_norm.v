// Channel row whitening, normalization and interpolation

`include "vmd_defs.vh"

module vmd_chan_norm #(
    parameter TAG_W  = 1,
    parameter LAYERS = `VMD_MAX_LAYERS
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    // Raw rows of the two estimates
    input  wire                  in_valid,
    input  wire [     TAG_W-1:0] in_tag,
    input  wire [    LAYERS-1:0] in_layer_mask,
    input  wire [`VMD_EXP_W-1:0] in_exp,
    input  wire [          16:0] in_weight,
    input  wire                  in_pair,
    input  wire [          15:0] in_interp,
    input  wire [ 32*LAYERS-1:0] in_data0,
    input  wire [ 32*LAYERS-1:0] in_data1,
    // Normalized, interpolated row
    output wire                  out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output reg  [ 32*LAYERS-1:0] out_data
);

  localparam IQ = `VMD_IQ_W;
  localparam PROD_W = IQ + 17;
  localparam FACTOR_W = 18;
  localparam FULL_W = IQ + FACTOR_W;
  localparam INTERP_W = 17;
  localparam LATENCY = 7;

  // Carry valid and tag along the stages
  reg [LATENCY-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LATENCY-1];

  integer stage;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_reg[0] <= in_tag;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_tag   = tag_reg[LATENCY-1];

  // Row-wide controls per stage
  reg [          16:0] weight_reg;
  reg [`VMD_EXP_W-1:0] exp_reg    [0:1];
  reg [          15:0] interp_reg [0:4];

  always @(posedge clk) begin
    weight_reg    <= in_weight;
    exp_reg[0]    <= in_exp;
    exp_reg[1]    <= exp_reg[0];
    interp_reg[0] <= in_pair ? in_interp : 16'd0;
    for (stage = 1; stage < 5; stage = stage + 1) begin
      interp_reg[stage] <= interp_reg[stage-1];
    end
  end

  // Rounding shift 15 - e leaves one bit below the rounding point
  wire [3:0] round_shift = 4'd15 - exp_reg[1];

  // Unsigned factors as signed multiplier operands
  wire signed [FACTOR_W-1:0] weight_factor = {1'b0, weight_reg};
  wire signed [INTERP_W-1:0] interp_factor = {1'b0, interp_reg[4]};

  genvar part;
  generate
    for (part = 0; part < 2 * LAYERS; part = part + 1) begin : g_part
      reg signed [    IQ-1:0] raw0_reg;
      reg signed [    IQ-1:0] raw1_reg;
      reg signed [PROD_W-1:0] prod0_reg;
      reg signed [PROD_W-1:0] prod1_reg;
      reg signed [PROD_W-1:0] half0_reg;
      reg signed [PROD_W-1:0] half1_reg;
      reg signed [    IQ-1:0] norm0_reg;
      reg signed [    IQ-1:0] norm1_reg;
      reg signed [      IQ:0] diff_reg;
      reg signed [    IQ-1:0] base_reg  [0:1];
      reg signed [PROD_W-1:0] step_reg;

      // Register the rows, zero above the job's layers
      always @(posedge clk) begin
        raw0_reg <= in_layer_mask[part/2] ? in_data0[IQ*part+:IQ] : {IQ{1'b0}};
        raw1_reg <= (in_layer_mask[part/2] && in_pair) ? in_data1[IQ*part+:IQ] : {IQ{1'b0}};
      end

      // Whiten: P = H w, which fits PROD_W bits because w is below 2^17
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [FULL_W-1:0] whiten0 = raw0_reg * weight_factor;
      wire signed [FULL_W-1:0] whiten1 = raw1_reg * weight_factor;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        prod0_reg <= whiten0[PROD_W-1:0];
        prod1_reg <= whiten1[PROD_W-1:0];
      end

      // Shift by 15 - e
      always @(posedge clk) begin
        half0_reg <= prod0_reg >>> round_shift;
        half1_reg <= prod1_reg >>> round_shift;
      end

      // Round and saturate: Hn = sat16(rnd(P, 16 - e))
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  PROD_W:0] sum0 = {half0_reg[PROD_W-1], half0_reg} + {{PROD_W{1'b0}}, 1'b1};
      wire [  PROD_W:0] sum1 = {half1_reg[PROD_W-1], half1_reg} + {{PROD_W{1'b0}}, 1'b1};
      wire [PROD_W-1:0] rounded0 = sum0[PROD_W:1];
      wire [PROD_W-1:0] rounded1 = sum1[PROD_W:1];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        norm0_reg <= saturate(rounded0);
        norm1_reg <= saturate(rounded1);
      end

      // Difference of the estimates
      always @(posedge clk) begin
        diff_reg    <= {norm1_reg[IQ-1], norm1_reg} - {norm0_reg[IQ-1], norm0_reg};
        base_reg[0] <= norm0_reg;
      end

      // Weight the difference
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [IQ+1+INTERP_W-1:0] step = diff_reg * interp_factor;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        step_reg    <= step[PROD_W-1:0];
        base_reg[1] <= base_reg[0];
      end

      // Hi = Hn0 + rnd(v (Hn1 - Hn0), 15), which always fits 16 bits
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PROD_W-14:0] step_sum = {step_reg[PROD_W-1], step_reg[PROD_W-1:14]} +
          {{(PROD_W - 14) {1'b0}}, 1'b1};
      wire [PROD_W-15:0] step_rounded = step_sum[PROD_W-14:1];
      wire [IQ-1:0] interp_sum = base_reg[1] + step_rounded[IQ-1:0];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        out_data[IQ*part+:IQ] <= interp_sum[IQ-1:0];
      end
    end
  endgenerate

  // Clamp to the signed 16-bit range
  function [IQ-1:0] saturate;
    input [PROD_W-1:0] value;
    begin
      if (!value[PROD_W-1] && value[PROD_W-2:IQ-1] != {(PROD_W - IQ) {1'b0}}) begin
        saturate = {1'b0, {(IQ - 1) {1'b1}}};
      end else if (value[PROD_W-1] && value[PROD_W-2:IQ-1] != {(PROD_W - IQ) {1'b1}}) begin
        saturate = {1'b1, {(IQ - 1) {1'b0}}};
      end else begin
        saturate = value[IQ-1:0];
      end
    end
  endfunction

endmodule
