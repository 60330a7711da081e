// Channel block peak and exponent

`include "vmd_defs.vh"

module vmd_chan_peak (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    // Rows of the arriving block
    input  wire                  row_valid,
    input  wire                  row_last,
    input  wire                  row_block,
    input  wire [          15:0] row_layer_mask,
    input  wire [         511:0] row_data,
    // Exponent of each completed block
    output reg                   exp_valid,
    output reg                   exp_block,
    output reg  [`VMD_EXP_W-1:0] exp_value,
    output reg                   exp_zero
);

  localparam IQ = `VMD_IQ_W;

  // Take magnitudes of the job's layers
  reg [32*IQ-1:0] mag_reg;
  reg             mag_valid_reg;
  reg             mag_last_reg;
  reg             mag_block_reg;

  genvar part;
  generate
    for (part = 0; part < 32; part = part + 1) begin : g_part
      wire [IQ-1:0] component = row_data[IQ*part+:IQ];

      always @(posedge clk) begin
        if (!row_layer_mask[part/2]) begin
          mag_reg[IQ*part+:IQ] <= {IQ{1'b0}};
        end else if (component[IQ-1]) begin
          mag_reg[IQ*part+:IQ] <= ~component + 1'b1;
        end else begin
          mag_reg[IQ*part+:IQ] <= component;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    mag_last_reg  <= row_last;
    mag_block_reg <= row_block;
  end

  // Reduce 32 magnitudes to 4
  reg [4*IQ-1:0] quad_reg;
  reg            quad_valid_reg;
  reg            quad_last_reg;
  reg            quad_block_reg;

  function [IQ-1:0] max2;
    input [IQ-1:0] left;
    input [IQ-1:0] right;
    begin
      max2 = (left > right) ? left : right;
    end
  endfunction

  // Three levels of pairwise maxima
  function [IQ-1:0] max8;
    input [8*IQ-1:0] values;
    reg [4*IQ-1:0] level1;
    reg [2*IQ-1:0] level2;
    integer index;
    begin
      for (index = 0; index < 4; index = index + 1) begin
        level1[IQ*index+:IQ] = max2(values[2*IQ*index+:IQ], values[2*IQ*index+IQ+:IQ]);
      end
      for (index = 0; index < 2; index = index + 1) begin
        level2[IQ*index+:IQ] = max2(level1[2*IQ*index+:IQ], level1[2*IQ*index+IQ+:IQ]);
      end
      max8 = max2(level2[IQ-1:0], level2[2*IQ-1:IQ]);
    end
  endfunction

  integer quad;
  always @(posedge clk) begin
    for (quad = 0; quad < 4; quad = quad + 1) begin
      quad_reg[IQ*quad+:IQ] <= max8(mag_reg[8*IQ*quad+:8*IQ]);
    end
    quad_last_reg  <= mag_last_reg;
    quad_block_reg <= mag_block_reg;
  end

  // Keep the running peak of the block
  reg  [IQ-1:0] peak_reg;
  reg  [IQ-1:0] final_reg;
  reg           final_valid_reg;
  reg           final_block_reg;
  wire [IQ-1:0] quad_peak = max8({{4 * IQ{1'b0}}, quad_reg});
  wire [IQ-1:0] peak_next = (quad_peak > peak_reg) ? quad_peak : peak_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mag_valid_reg <= 1'b0;
      quad_valid_reg <= 1'b0;
      final_valid_reg <= 1'b0;
      peak_reg <= {IQ{1'b0}};
    end else begin
      mag_valid_reg   <= row_valid;
      quad_valid_reg  <= mag_valid_reg;
      final_valid_reg <= quad_valid_reg && quad_last_reg;
      if (quad_valid_reg) begin
        peak_reg <= quad_last_reg ? {IQ{1'b0}} : peak_next;
      end
    end
  end

  always @(posedge clk) begin
    if (quad_valid_reg && quad_last_reg) begin
      final_reg <= peak_next;
      final_block_reg <= quad_block_reg;
    end
  end

  // Shift the peak into [2^14, 2^15): e = 15 - bitlen(peak) below 2^14
  integer bit_index;
  reg [`VMD_EXP_W-1:0] lead;

  always @(*) begin
    lead = `VMD_EXP_W'd0;
    for (bit_index = 0; bit_index < IQ - 2; bit_index = bit_index + 1) begin
      if (final_reg[bit_index]) begin
        lead = 4'd14 - bit_index[3:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      exp_valid <= 1'b0;
    end else begin
      exp_valid <= final_valid_reg;
    end
  end

  always @(posedge clk) begin
    exp_block <= final_block_reg;
    exp_zero  <= (final_reg == {IQ{1'b0}});
    exp_value <= (final_reg[IQ-1:IQ-2] != 2'b00) ? `VMD_EXP_W'd0 : lead;
  end

endmodule
