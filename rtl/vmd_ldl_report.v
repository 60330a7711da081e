// Solver per-layer SINR, unbiasing gain and LLR weight

`include "vmd_defs.vh"

module vmd_ldl_report (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          flush,
    input  wire                          start,
    input  wire [      `VMD_LAYER_W-1:0] layers,
    input  wire                          mse_valid,
    input  wire [                   3:0] mse_layer,
    input  wire [                  30:0] mse_value,
    input  wire [                  30:0] rest_value,
    input  wire [      16*`VMD_QM_W-1:0] mods,
    output reg                           done,
    output reg  [             16*32-1:0] sinr,
    output reg  [  16*`VMD_UNBIAS_W-1:0] unbias,
    output reg  [16*`VMD_LLRSCALE_W-1:0] llr_scale
);

  localparam MUL_LATENCY = 2;
  localparam MANT_W = 13;

  // Modulation constants and the 53-bit leading-one position
  `include "vmd_report_consts.vh"

  // one layer's g and 1 - g per cycle, straight into the reciprocals
  wire [3:0] mse_mod = mods[`VMD_QM_W*mse_layer+:`VMD_QM_W];

  // reciprocals of g and 1 - g
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_early_valid;
  wire [71:0] unused_early_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sinr_recip_valid;
  wire [31:0] sinr_recip_y;
  wire [5:0] sinr_recip_n;
  wire [69:0] sinr_recip_tag;
  wire [31:0] unbias_recip_y;
  wire [5:0] unbias_recip_n;

  vmd_recip #(
      .IN_W (31),
      .N_W  (6),
      .TAG_W(70)
  ) u_recip_mse (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (mse_valid),
      .in_value   (mse_value),
      .in_tag     ({mse_layer, mse_mod, rest_value, mse_value}),
      .out_valid  (sinr_recip_valid),
      .out_y      (sinr_recip_y),
      .out_n      (sinr_recip_n),
      .out_tag    (sinr_recip_tag),
      .early_valid(unused_early_valid[0]),
      .early_tag  (unused_early_tag[69:0])
  );

  vmd_recip #(
      .IN_W (31),
      .N_W  (6),
      .TAG_W(1)
  ) u_recip_rest (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (mse_valid),
      .in_value   (rest_value),
      .in_tag     (1'b0),
      .out_valid  (unused_early_valid[1]),
      .out_y      (unbias_recip_y),
      .out_n      (unbias_recip_n),
      .out_tag    (unused_early_tag[70]),
      .early_valid(unused_early_valid[2]),
      .early_tag  (unused_early_tag[71])
  );

  wire [30:0] tag_mse = sinr_recip_tag[30:0];
  wire [30:0] tag_rest = sinr_recip_tag[61:31];
  wire [3:0] tag_mod = sinr_recip_tag[65:62];
  wire [3:0] tag_layer = sinr_recip_tag[69:66];

  // products (1 - g) y and y / d
  wire signed [65:0] sinr_product;
  wire signed [65:0] unbias_product;

  vmd_ldl_mul u_mul_sinr (
      .clk    (clk),
      .a      ({2'b00, tag_rest}),
      .b      ({1'b0, sinr_recip_y}),
      .product(sinr_product)
  );

  vmd_ldl_mul u_mul_unbias (
      .clk    (clk),
      .a      ({1'b0, unbias_recip_y}),
      .b      ({13'd0, inverse_distance(tag_mod)}),
      .product(unbias_product)
  );

  // carry the layer state past the multipliers
  reg [MUL_LATENCY+1:0] mul_valid_pipe;
  reg [3:0] mul_layer_pipe[0:MUL_LATENCY+1];
  reg [3:0] mul_mod_pipe[0:MUL_LATENCY+1];
  reg [MUL_LATENCY+1:0] mse_zero_pipe;
  reg [MUL_LATENCY+1:0] rest_zero_pipe;
  reg [5:0] sinr_n_pipe[0:MUL_LATENCY];
  reg [5:0] unbias_n_pipe[0:MUL_LATENCY];
  integer stage;
  integer llr_stage;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mul_valid_pipe <= 0;
    end else begin
      mul_valid_pipe <= {mul_valid_pipe[MUL_LATENCY:0], sinr_recip_valid};
    end
  end

  always @(posedge clk) begin
    mul_layer_pipe[0] <= tag_layer;
    mul_mod_pipe[0]   <= tag_mod;
    mse_zero_pipe[0]  <= tag_mse == 31'd0;
    rest_zero_pipe[0] <= tag_rest == 31'd0;
    sinr_n_pipe[0]    <= sinr_recip_n;
    unbias_n_pipe[0]  <= unbias_recip_n;
    for (stage = 1; stage <= MUL_LATENCY + 1; stage = stage + 1) begin
      mul_layer_pipe[stage] <= mul_layer_pipe[stage-1];
      mul_mod_pipe[stage]   <= mul_mod_pipe[stage-1];
      mse_zero_pipe[stage]  <= mse_zero_pipe[stage-1];
      rest_zero_pipe[stage] <= rest_zero_pipe[stage-1];
    end
    for (stage = 1; stage <= MUL_LATENCY; stage = stage + 1) begin
      sinr_n_pipe[stage]   <= sinr_n_pipe[stage-1];
      unbias_n_pipe[stage] <= unbias_n_pipe[stage-1];
    end
  end

  // add the rounding halves
  reg signed [65:0] sinr_sum_reg;
  reg signed [65:0] unbias_sum_reg;
  reg [6:0] sinr_shift_reg;
  reg [6:0] unbias_shift_reg;
  wire [5:0] sinr_n = sinr_n_pipe[MUL_LATENCY-1];
  wire [5:0] unbias_n = unbias_n_pipe[MUL_LATENCY-1];

  always @(posedge clk) begin
    sinr_sum_reg     <= sinr_product + (66'sd1 <<< (sinr_n + 7'd17));
    unbias_sum_reg   <= unbias_product + (66'sd1 <<< (unbias_n + 7'd3));
    sinr_shift_reg   <= sinr_n + 7'd18;
    unbias_shift_reg <= unbias_n + 7'd4;
  end

  // shift and saturate
  wire [65:0] sinr_shifted = sinr_sum_reg >>> sinr_shift_reg;
  wire [65:0] unbias_shifted = unbias_sum_reg >>> unbias_shift_reg;
  reg [31:0] sinr_value_reg;
  reg [`VMD_UNBIAS_W-1:0] unbias_value_reg;

  always @(posedge clk) begin
    if (mse_zero_pipe[MUL_LATENCY]) begin
      sinr_value_reg <= 32'hffff_ffff;
    end else if (sinr_shifted[65:32] != 34'd0) begin
      sinr_value_reg <= 32'hffff_ffff;
    end else begin
      sinr_value_reg <= sinr_shifted[31:0];
    end
    if (rest_zero_pipe[MUL_LATENCY]) begin
      unbias_value_reg <= {`VMD_UNBIAS_W{1'b1}};
    end else if (unbias_shifted[65:`VMD_UNBIAS_W] != 0) begin
      unbias_value_reg <= {`VMD_UNBIAS_W{1'b1}};
    end else begin
      unbias_value_reg <= unbias_shifted[`VMD_UNBIAS_W-1:0];
    end
  end

  // LLR weight 16 d^2 SINR as exponent and mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [65:0] llr_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] sinr_mod = mul_mod_pipe[MUL_LATENCY+1];

  vmd_ldl_mul u_mul_llr (
      .clk    (clk),
      .a      ({1'b0, sinr_value_reg}),
      .b      ({13'd0, llr_weight(sinr_mod)}),
      .product(llr_product)
  );

  reg [MUL_LATENCY+2:0] llr_valid_pipe;
  reg [3:0] llr_layer_pipe[0:MUL_LATENCY+2];
  reg [31:0] llr_sinr_pipe[0:MUL_LATENCY+2];
  reg [`VMD_UNBIAS_W-1:0] llr_unbias_pipe[0:MUL_LATENCY+2];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      llr_valid_pipe <= 0;
    end else begin
      llr_valid_pipe <= {llr_valid_pipe[MUL_LATENCY+1:0], mul_valid_pipe[MUL_LATENCY+1]};
    end
  end

  always @(posedge clk) begin
    llr_layer_pipe[0]  <= mul_layer_pipe[MUL_LATENCY+1];
    llr_sinr_pipe[0]   <= sinr_value_reg;
    llr_unbias_pipe[0] <= unbias_value_reg;
    for (llr_stage = 1; llr_stage <= MUL_LATENCY + 2; llr_stage = llr_stage + 1) begin
      llr_layer_pipe[llr_stage]  <= llr_layer_pipe[llr_stage-1];
      llr_sinr_pipe[llr_stage]   <= llr_sinr_pipe[llr_stage-1];
      llr_unbias_pipe[llr_stage] <= llr_unbias_pipe[llr_stage-1];
    end
  end

  reg [52:0] llr_product_reg;
  reg [5:0] llr_bits_reg;
  reg [`VMD_LLRSCALE_W-1:0] llr_code;

  always @(posedge clk) begin
    llr_product_reg <= llr_product[52:0];
    llr_bits_reg    <= bit_length53(llr_product[52:0]);
  end

  always @(*) begin
    if (llr_bits_reg <= 6'd17) begin
      llr_code = llr_product_reg[`VMD_LLRSCALE_W+3:4];
    end else if (llr_bits_reg > 6'd48) begin
      llr_code = {`VMD_LLRSCALE_W{1'b1}};
    end else begin
      llr_code = {llr_bits_reg[4:0] - 5'd17, llr_product_reg[llr_bits_reg-6'd13+:MANT_W]};
    end
  end

  // collect the results of every layer
  wire result_valid = llr_valid_pipe[MUL_LATENCY];
  wire [3:0] result_layer = llr_layer_pipe[MUL_LATENCY];

  always @(posedge clk) begin
    if (start) begin
      sinr      <= 0;
      unbias    <= 0;
      llr_scale <= 0;
    end else if (result_valid) begin
      sinr[32*result_layer+:32]                                <= llr_sinr_pipe[MUL_LATENCY];
      unbias[`VMD_UNBIAS_W*result_layer+:`VMD_UNBIAS_W]        <= llr_unbias_pipe[MUL_LATENCY];
      llr_scale[`VMD_LLRSCALE_W*result_layer+:`VMD_LLRSCALE_W] <= llr_code;
    end
  end

  // finish after the last layer leaves the pipeline
  reg [4:0] remaining_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      remaining_reg <= 5'd0;
      done          <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        remaining_reg <= layers;
      end else if (result_valid) begin
        remaining_reg <= remaining_reg - 5'd1;
        done          <= remaining_reg == 5'd1;
      end
    end
  end

endmodule
