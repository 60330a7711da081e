// Iterative group update of one layer

`include "vmd_defs.vh"

module vmd_iter_lane (
    input  wire                         clk,
    // Sum and operands, in the cycle after the port beat
    input  wire [     2*`VMD_SUM_W-1:0] in_sum,
    input  wire [  2*`VMD_ITER_Y_W-1:0] in_y,
    input  wire [      2*`VMD_IQ_W-1:0] in_current,
    input  wire [      2*`VMD_IQ_W-1:0] in_previous,
    input  wire                         in_iter,
    input  wire                         in_first,
    input  wire [                  6:0] in_shift,
    input  wire [    `VMD_ITER_A_W-1:0] in_a,
    input  wire [    `VMD_ITER_N_W-1:0] in_n,
    input  wire [`VMD_ITER_GAMMA_W-1:0] in_gamma,
    // Y of a MF sum, 3 cycles after the inputs
    output wire [  2*`VMD_ITER_Y_W-1:0] y_value,
    // Next estimate, combinational in the 11th cycle after the inputs
    output wire [      2*`VMD_IQ_W-1:0] x_value
);

  localparam SUM_W = `VMD_SUM_W;
  localparam Y_W = `VMD_ITER_Y_W;
  localparam R_W = Y_W + 2;
  localparam WIDE_W = SUM_W + 1 + 41;
  localparam PROD_W = R_W + `VMD_ITER_A_W + 1;
  localparam STEP_W = `VMD_ITER_STEP_W;
  localparam IQ = `VMD_IQ_W;
  localparam GAMMA_PROD_W = STEP_W + 1 + `VMD_ITER_GAMMA_W + 1;

  // Carry the controls; stage k of a pipe is valid k + 1 cycles after the inputs
  reg [9:0] iter_pipe;
  reg [9:0] first_pipe;
  reg [6:0] shift_pipe;
  reg [`VMD_ITER_A_W-1:0] a_pipe[0:2];
  reg [`VMD_ITER_N_W-1:0] n_pipe[0:5];
  reg [`VMD_ITER_GAMMA_W-1:0] gamma_pipe[0:8];
  reg [2*IQ-1:0] current_pipe[0:7];
  reg [2*IQ-1:0] previous_pipe[0:9];
  reg [2*(IQ+1)-1:0] change_pipe[0:7];
  integer stage;

  wire [IQ:0] change_re = {in_current[IQ-1], in_current[IQ-1:0]} -
      {in_previous[IQ-1], in_previous[IQ-1:0]};
  wire [IQ:0] change_im = {in_current[2*IQ-1], in_current[2*IQ-1:IQ]} -
      {in_previous[2*IQ-1], in_previous[2*IQ-1:IQ]};

  always @(posedge clk) begin
    change_pipe[0]   <= {change_im, change_re};
    iter_pipe        <= {iter_pipe[8:0], in_iter};
    first_pipe       <= {first_pipe[8:0], in_first};
    shift_pipe       <= in_shift;
    a_pipe[0]        <= in_a;
    n_pipe[0]        <= in_n;
    gamma_pipe[0]    <= in_gamma;
    current_pipe[0]  <= in_current;
    previous_pipe[0] <= in_previous;
    for (stage = 1; stage < 3; stage = stage + 1) a_pipe[stage] <= a_pipe[stage-1];
    for (stage = 1; stage < 6; stage = stage + 1) n_pipe[stage] <= n_pipe[stage-1];
    for (stage = 1; stage < 9; stage = stage + 1) gamma_pipe[stage] <= gamma_pipe[stage-1];
    for (stage = 1; stage < 8; stage = stage + 1) current_pipe[stage] <= current_pipe[stage-1];
    for (stage = 1; stage < 10; stage = stage + 1) previous_pipe[stage] <= previous_pipe[stage-1];
    for (stage = 1; stage < 8; stage = stage + 1) change_pipe[stage] <= change_pipe[stage-1];
  end

  // Form the residual Y - P, or round a MF sum into Y
  wire right = !in_shift[6] && (in_shift != 7'd0);
  wire [SUM_W:0] y_bias = right ? ({{SUM_W{1'b0}}, 1'b1} << (in_shift[5:0] - 6'd1)) :
      {(SUM_W + 1) {1'b0}};
  wire shift_right = !shift_pipe[6] && (shift_pipe != 7'd0);
  wire [5:0] shift_amount = shift_right ? shift_pipe[5:0] : (6'd0 - shift_pipe[5:0]);

  reg [2*R_W-1:0] residual_reg;
  reg [2*(SUM_W+1)-1:0] biased_reg;
  reg [2*WIDE_W-1:0] shifted_reg;
  reg [2*R_W-1:0] residual_hold_reg;
  reg [2*R_W-1:0] step_in_reg;
  reg [2*Y_W-1:0] y_reg;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [SUM_W-1:0] sum = in_sum[part*SUM_W+:SUM_W];
      wire signed [Y_W-1:0] y = in_y[part*Y_W+:Y_W];
      wire signed [SUM_W:0] biased = biased_reg[part*(SUM_W+1)+:(SUM_W+1)];
      wire signed [WIDE_W-1:0] widened = {{(WIDE_W - SUM_W - 1) {biased[SUM_W]}}, biased};
      wire [Y_W-1:0] y_saturated = saturate_y(shifted_reg[part*WIDE_W+:WIDE_W]);

      always @(posedge clk) begin
        residual_reg[part*R_W+:R_W] <= {{(R_W - Y_W) {y[Y_W-1]}}, y} -
            {{(R_W - SUM_W) {sum[SUM_W-1]}}, sum};
        biased_reg[part*(SUM_W+1)+:(SUM_W+1)] <= {sum[SUM_W-1], sum} + y_bias;
      end

      always @(posedge clk) begin
        shifted_reg[part*WIDE_W+:WIDE_W] <= shift_right ? (widened >>> shift_amount) :
            (widened <<< shift_amount);
        residual_hold_reg[part*R_W+:R_W] <= residual_reg[part*R_W+:R_W];
      end

      always @(posedge clk) begin
        y_reg[part*Y_W+:Y_W] <= y_saturated;
        step_in_reg[part*R_W+:R_W] <= iter_pipe[1] ? residual_hold_reg[part*R_W+:R_W] :
            {{(R_W - Y_W) {y_saturated[Y_W-1]}}, y_saturated};
      end
    end
  endgenerate

  assign y_value = y_reg;

  // Multiply by a_l and round by n_l - 1
  wire [`VMD_ITER_N_W-1:0] bias_n = n_pipe[4];
  wire [PROD_W-1:0] step_bias = (bias_n > 1) ? ({{(PROD_W - 1) {1'b0}}, 1'b1} << (bias_n - 2)) :
      {PROD_W{1'b0}};
  wire [`VMD_ITER_N_W-1:0] shift_n = n_pipe[5];
  wire [`VMD_ITER_N_W-1:0] step_shift = (shift_n == 0) ? 0 : (shift_n - 1);
  wire mf_late = !iter_pipe[7];
  wire first_late = first_pipe[7];
  wire second_scale = iter_pipe[8] && !first_pipe[8];
  wire second_add = iter_pipe[9] && !first_pipe[9];

  reg [2*PROD_W-1:0] step_biased_reg;
  reg [2*PROD_W-1:0] step_shifted_reg;
  reg [2*STEP_W-1:0] step_reg;
  reg [2*(STEP_W+1)-1:0] total_reg;
  reg [2*GAMMA_PROD_W-1:0] scaled_reg;
  reg [2*(GAMMA_PROD_W+1)-1:0] final_reg;

  generate
    for (part = 0; part < 2; part = part + 1) begin : g_step
      wire signed [PROD_W-1:0] product;

      vmd_ldl_mul #(
          .A_W(R_W),
          .B_W(`VMD_ITER_A_W + 1)
      ) u_mul_step (
          .clk    (clk),
          .a      (step_in_reg[part*R_W+:R_W]),
          .b      ({1'b0, a_pipe[2]}),
          .product(product)
      );

      wire signed [PROD_W-1:0] biased = step_biased_reg[part*PROD_W+:PROD_W];
      wire signed [PROD_W-1:0] shifted = step_shifted_reg[part*PROD_W+:PROD_W];
      wire signed [STEP_W-1:0] step = step_reg[part*STEP_W+:STEP_W];
      wire signed [IQ-1:0] current = current_pipe[7][part*IQ+:IQ];
      wire signed [IQ:0] change = change_pipe[7][part*(IQ+1)+:(IQ+1)];
      wire signed [STEP_W:0] total = total_reg[part*(STEP_W+1)+:(STEP_W+1)];
      wire signed [GAMMA_PROD_W-1:0] scaled = scaled_reg[part*GAMMA_PROD_W+:GAMMA_PROD_W];
      wire signed [IQ-1:0] previous = previous_pipe[9][part*IQ+:IQ];
      wire signed [GAMMA_PROD_W:0] anchor = {
        {(GAMMA_PROD_W - IQ - 14) {previous[IQ-1]}}, previous, 15'h4000
      };

      always @(posedge clk) begin
        step_biased_reg[part*PROD_W+:PROD_W] <= product + step_bias;
        step_shifted_reg[part*PROD_W+:PROD_W] <= biased >>> step_shift;
        step_reg[part*STEP_W+:STEP_W] <= saturate_step(shifted);
      end

      // Add X_0, or X_k - X_(k-1), to the step
      always @(posedge clk) begin
        if (mf_late) begin
          total_reg[part*(STEP_W+1)+:(STEP_W+1)] <= {step[STEP_W-1], step};
        end else if (first_late) begin
          total_reg[part*(STEP_W+1)+:(STEP_W+1)] <= {step[STEP_W-1], step} +
              {{(STEP_W + 1 - IQ) {current[IQ-1]}}, current};
        end else begin
          total_reg[part*(STEP_W+1)+:(STEP_W+1)] <= {step[STEP_W-1], step} +
              {{(STEP_W - IQ) {change[IQ]}}, change};
        end
      end

      // Scale by gamma and add X_(k-1) with the rounding half
      always @(posedge clk) begin
        if (second_scale) begin
          scaled_reg[part*GAMMA_PROD_W+:GAMMA_PROD_W] <= total * $signed({1'b0, gamma_pipe[8]});
        end else begin
          scaled_reg[part*GAMMA_PROD_W+:GAMMA_PROD_W] <= {
            {(GAMMA_PROD_W - STEP_W - 16) {total[STEP_W]}}, total, 15'd0
          };
        end
      end

      always @(posedge clk) begin
        final_reg[part*(GAMMA_PROD_W+1)+:(GAMMA_PROD_W+1)] <= {scaled[GAMMA_PROD_W-1], scaled} +
            (second_add ? anchor : {(GAMMA_PROD_W + 1) {1'b0}});
      end

      /* verilator lint_off UNUSEDSIGNAL */
      wire [GAMMA_PROD_W:0] final_value = final_reg[part*(GAMMA_PROD_W+1)+:(GAMMA_PROD_W+1)];
      /* verilator lint_on UNUSEDSIGNAL */
      assign x_value[part*IQ+:IQ] = saturate_x(final_value[GAMMA_PROD_W:15]);
    end
  endgenerate

  // Saturations
  function [Y_W-1:0] saturate_y;
    input [WIDE_W-1:0] value;
    begin
      if (!value[WIDE_W-1] && (value[WIDE_W-2:Y_W-1] != 0)) begin
        saturate_y = {1'b0, {(Y_W - 1) {1'b1}}};
      end else if (value[WIDE_W-1] && (value[WIDE_W-2:Y_W-1] != {(WIDE_W - Y_W) {1'b1}})) begin
        saturate_y = {1'b1, {(Y_W - 1) {1'b0}}};
      end else begin
        saturate_y = value[Y_W-1:0];
      end
    end
  endfunction

  function [STEP_W-1:0] saturate_step;
    input [PROD_W-1:0] value;
    begin
      if (!value[PROD_W-1] && (value[PROD_W-2:STEP_W-1] != 0)) begin
        saturate_step = {1'b0, {(STEP_W - 1) {1'b1}}};
      end else if (value[PROD_W-1] && (value[PROD_W-2:STEP_W-1] != {(PROD_W - STEP_W) {1'b1}})) begin
        saturate_step = {1'b1, {(STEP_W - 1) {1'b0}}};
      end else begin
        saturate_step = value[STEP_W-1:0];
      end
    end
  endfunction

  function [IQ-1:0] saturate_x;
    input [GAMMA_PROD_W-15:0] value;
    begin
      if (!value[GAMMA_PROD_W-15] && (value[GAMMA_PROD_W-16:IQ-1] != 0)) begin
        saturate_x = {1'b0, {(IQ - 1) {1'b1}}};
      end else if (value[GAMMA_PROD_W-15] && (value[GAMMA_PROD_W-16:IQ-1] != {(GAMMA_PROD_W - 14 - IQ) {1'b1}})) begin
        saturate_x = {1'b1, {(IQ - 1) {1'b0}}};
      end else begin
        saturate_x = value[IQ-1:0];
      end
    end
  endfunction

endmodule
