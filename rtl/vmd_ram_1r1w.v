// Register-file wrapper with one read and one write port

module vmd_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;

  // Macro shapes, largest first so that ties take fewer instances
  localparam SHAPE_FLOPS = 0;
  localparam SHAPE_128X64 = 1;
  localparam SHAPE_64X64 = 2;
  localparam SHAPE_32X46 = 3;
  localparam SHAPE_LAST = 3;

  function integer shape_depth(input integer shape);
    case (shape)
      SHAPE_128X64: shape_depth = 128;
      SHAPE_64X64:  shape_depth = 64;
      default:      shape_depth = 32;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      SHAPE_128X64: shape_width = 64;
      SHAPE_64X64:  shape_width = 64;
      default:      shape_width = 46;
    endcase
  endfunction

  function integer tiled_bits(input integer shape);
    tiled_bits = ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) * shape_depth(shape) *
        ((WIDTH + shape_width(shape) - 1) / shape_width(shape)) * shape_width(shape);
  endfunction

  // Pick the shape that wastes the fewest bits
  function integer best_shape(input integer unused);
    integer shape;
    begin
      best_shape = SHAPE_128X64;
      for (shape = SHAPE_128X64 + 1; shape <= SHAPE_LAST; shape = shape + 1) begin
        if (tiled_bits(shape) < tiled_bits(best_shape)) begin
          best_shape = shape;
        end
      end
    end
  endfunction

  localparam SHAPE = (DEPTH * WIDTH <= FLOP_LIMIT) ? SHAPE_FLOPS : best_shape(0);

  generate
    if (SHAPE == SHAPE_FLOPS) begin : g_flops
      reg [DEPTH*WIDTH-1:0] storage_reg;
      reg [      WIDTH-1:0] rd_data_reg;

      // Read sees the word as it was before a write in the same cycle
      always @(posedge clk) begin
        if (wr_en) begin
          storage_reg[wr_addr*WIDTH+:WIDTH] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= storage_reg[rd_addr*WIDTH+:WIDTH];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macro
      localparam MACRO_DEPTH = shape_depth(SHAPE);
      localparam MACRO_WIDTH = shape_width(SHAPE);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [ROW_W+MACRO_ADDR_W-1:0] wr_addr_wide = {
        {(ROW_W + MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr
      };
      wire [ROW_W+MACRO_ADDR_W-1:0] rd_addr_wide = {
        {(ROW_W + MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr
      };
      wire [ROW_W-1:0] wr_row = (ROWS > 1) ? wr_addr_wide[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
      wire [ROW_W-1:0] rd_row = (ROWS > 1) ? rd_addr_wide[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
      wire [COLUMNS*MACRO_WIDTH-1:0] wr_data_wide = {
        {(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data
      };
      wire [ROWS*COLUMNS*MACRO_WIDTH-1:0] rd_data_rows;
      reg [ROW_W-1:0] read_row_reg;

      // Remember which row was read
      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      assign rd_data = rd_data_rows[read_row_reg*COLUMNS*MACRO_WIDTH+:WIDTH];

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == r);
        wire row_rd_en = rd_en && (rd_row == r);
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_wdata = wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rdata;

          assign rd_data_rows[(r*COLUMNS+c)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

          if (SHAPE == SHAPE_128X64) begin : g_128x64
            vmd_fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_wide[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_wide[MACRO_ADDR_W-1:0]),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (SHAPE == SHAPE_64X64) begin : g_64x64
            vmd_fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_wide[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_wide[MACRO_ADDR_W-1:0]),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (SHAPE == SHAPE_32X46) begin : g_32x46
            vmd_fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_rd_en),
                .raddr_in (rd_addr_wide[MACRO_ADDR_W-1:0]),
                .rdata_out(macro_rdata),
                .wclk     (clk),
                .wen_in   (row_wr_en),
                .waddr_in (wr_addr_wide[MACRO_ADDR_W-1:0]),
                .wdata_in (macro_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end
    end
  endgenerate

endmodule
