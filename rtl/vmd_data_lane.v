// Sample data lane

`include "vmd_defs.vh"

module vmd_data_lane (
    input  wire                                             clk,
    input  wire                                             rst_n,
    // Pops from the array
    input  wire                                             lane_pop,
    input  wire [                  `VMD_LANE_POP_TAG_W-1:0] lane_pop_tag,
    // Whitening weights, slot s and antenna a at [(64*s + a)*17 +: 17]
    input  wire [`VMD_SLOTS*`VMD_MAX_ANT*`VMD_WEIGHT_W-1:0] lane_weights,
    // Sample buffer read port
    output wire                                             sb_rd_en,
    input  wire [                                    511:0] sb_rd_data,
    input  wire                                             sb_rd_err,
    // Samples to the array
    output reg                                              lane_valid,
    output reg  [                      `VMD_LANE_TAG_W-1:0] lane_tag,
    output reg  [                                    511:0] lane_data
);

  localparam IQ = `VMD_IQ_W;
  localparam HALF_W = 256;
  localparam OCTET_WEIGHTS_W = 8 * `VMD_WEIGHT_W;
  localparam PROD_W = IQ + `VMD_WEIGHT_W;
  localparam FACTOR_W = `VMD_WEIGHT_W + 1;

  // Pop the sample buffer from a register for every array request
  reg pop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_reg <= 1'b0;
    end else begin
      pop_reg <= lane_pop;
    end
  end

  assign sb_rd_en = pop_reg;

  // Carry the tag across the pop register and the buffer's read latency
  wire                           read_pop;
  wire [`VMD_LANE_POP_TAG_W-1:0] read_tag;

  vmd_array_pipe #(
      .WIDTH(1 + `VMD_LANE_POP_TAG_W),
      .DEPTH(1 + `VMD_SB_RD_LATENCY)
  ) u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({lane_pop, lane_pop_tag}),
      .out_data({read_pop, read_tag})
  );

  // Realign halves: a shifted beat starts with the half carried from the last pop
  reg  [         HALF_W-1:0] carry_reg;
  reg  [              511:0] aligned_reg;
  reg                        aligned_valid_reg;
  reg  [`VMD_LANE_TAG_W-1:0] aligned_tag_reg;

  wire                       shifted = read_tag[`VMD_LPT_SHIFTED];
  wire [         HALF_W-1:0] read_lo = sb_rd_data[HALF_W-1:0];
  wire [         HALF_W-1:0] read_hi = sb_rd_data[511:HALF_W];

  always @(posedge clk) begin
    if (read_pop) begin
      carry_reg <= read_hi;
    end
    aligned_reg <= shifted ? {read_lo, carry_reg} : {read_hi, read_lo};
    aligned_tag_reg <= {
      read_tag[`VMD_LPT_COMMIT],
      read_tag[`VMD_LPT_LO_VALID],
      read_tag[`VMD_LPT_LO_DEST],
      read_tag[`VMD_LPT_HI_VALID],
      read_tag[`VMD_LPT_HI_DEST]
    };
  end

  // Select the weights of each half's antennas
  wire [OCTET_WEIGHTS_W-1:0] octet_weights[0:4*8-1];

  genvar octet;
  generate
    for (octet = 0; octet < 4 * 8; octet = octet + 1) begin : g_octet
      if (octet < `VMD_SLOTS * 8) begin : g_slot
        assign octet_weights[octet] = lane_weights[octet*OCTET_WEIGHTS_W+:OCTET_WEIGHTS_W];
      end else begin : g_no_slot
        assign octet_weights[octet] = {8{`VMD_WEIGHT_ONE}};
      end
    end
  endgenerate

  reg [2*OCTET_WEIGHTS_W-1:0] weight_reg;

  always @(posedge clk) begin
    weight_reg <= {
      octet_weights[{read_tag[`VMD_LPT_SLOT], read_tag[`VMD_LPT_HI_ANT]}],
      octet_weights[{read_tag[`VMD_LPT_SLOT], read_tag[`VMD_LPT_LO_ANT]}]
    };
  end

  // Valid bits of the whitening pipeline are reset
  reg product_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_valid_reg <= 1'b0;
      product_valid_reg <= 1'b0;
      lane_valid <= 1'b0;
    end else begin
      aligned_valid_reg <= read_tag[`VMD_LPT_EMIT];
      product_valid_reg <= aligned_valid_reg;
      lane_valid <= product_valid_reg;
    end
  end

  reg [`VMD_LANE_TAG_W-1:0] product_tag_reg;

  always @(posedge clk) begin
    product_tag_reg <= aligned_tag_reg;
    lane_tag <= product_tag_reg;
  end

  // Whiten each component: yw = sat16(rnd(y * w, 16))
  genvar part;
  generate
    for (part = 0; part < 32; part = part + 1) begin : g_part
      wire [`VMD_WEIGHT_W-1:0] weight = weight_reg[(part/2)*`VMD_WEIGHT_W+:`VMD_WEIGHT_W];
      wire signed [IQ-1:0] sample = aligned_reg[IQ*part+:IQ];
      wire signed [FACTOR_W-1:0] factor = {1'b0, weight};
      reg [PROD_W-1:0] product_reg;

      // Multiply by the unsigned weight; the product fits PROD_W bits because w is below 2^17
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [IQ+FACTOR_W-1:0] product = sample * factor;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        product_reg <= product[PROD_W-1:0];
      end

      // Round, then saturate to 16 bits
      wire [`VMD_WEIGHT_W-1:0] rounded = product_reg[PROD_W-1:IQ] + product_reg[IQ-1];
      wire high_clear = (rounded[`VMD_WEIGHT_W-1:IQ-1] == 2'b00);
      wire high_set = (rounded[`VMD_WEIGHT_W-1:IQ-1] == 2'b11);
      wire [IQ-1:0] whitened = (high_clear || high_set) ? rounded[IQ-1:0] :
          (rounded[`VMD_WEIGHT_W-1] ? {1'b1, {(IQ - 1) {1'b0}}} : {1'b0, {(IQ - 1) {1'b1}}});

      always @(posedge clk) begin
        lane_data[IQ*part+:IQ] <= whitened;
      end
    end
  endgenerate

endmodule
