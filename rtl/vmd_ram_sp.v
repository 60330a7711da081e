// One-port RAM wrapper

module vmd_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;

  // Macro shapes, largest first so that ties take fewer instances
  localparam SHAPE_FLOPS = 0;
  localparam SHAPE_256X256 = 1;
  localparam SHAPE_64X256 = 2;
  localparam SHAPE_128X64 = 3;
  localparam SHAPE_256X32 = 4;
  localparam SHAPE_LAST = 4;

  function integer shape_depth(input integer shape);
    case (shape)
      SHAPE_256X256: shape_depth = 256;
      SHAPE_64X256:  shape_depth = 64;
      SHAPE_128X64:  shape_depth = 128;
      default:       shape_depth = 256;
    endcase
  endfunction

  function integer shape_width(input integer shape);
    case (shape)
      SHAPE_256X256: shape_width = 256;
      SHAPE_64X256:  shape_width = 256;
      SHAPE_128X64:  shape_width = 64;
      default:       shape_width = 32;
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
      best_shape = SHAPE_256X256;
      for (shape = SHAPE_256X256 + 1; shape <= SHAPE_LAST; shape = shape + 1) begin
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
      reg [      WIDTH-1:0] rdata_reg;

      // Write or read one word
      always @(posedge clk) begin
        if (en && we) begin
          storage_reg[addr*WIDTH+:WIDTH] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= storage_reg[addr*WIDTH+:WIDTH];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      localparam MACRO_DEPTH = shape_depth(SHAPE);
      localparam MACRO_WIDTH = shape_width(SHAPE);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [ROW_W+MACRO_ADDR_W-1:0] addr_wide = {{(ROW_W + MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      wire [ROW_W-1:0]                  row = (ROWS > 1) ? addr_wide[ROW_W+MACRO_ADDR_W-1:MACRO_ADDR_W] : {ROW_W{1'b0}};
      wire [MACRO_ADDR_W-1:0] macro_addr = addr_wide[MACRO_ADDR_W-1:0];
      wire [COLUMNS*MACRO_WIDTH-1:0] wdata_wide = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
      wire [ROWS*COLUMNS*MACRO_WIDTH-1:0] rdata_rows;
      reg [ROW_W-1:0] read_row_reg;

      // Remember which row was read
      always @(posedge clk) begin
        if (en && !we) begin
          read_row_reg <= row;
        end
      end

      assign rdata = rdata_rows[read_row_reg*COLUMNS*MACRO_WIDTH+:WIDTH];

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_en = en && (row == r);
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_wdata = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] macro_rdata;

          assign rdata_rows[(r*COLUMNS+c)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

          if (SHAPE == SHAPE_256X256) begin : g_256x256
            vmd_fakeram7_256x256 u_macro (
                .clk   (clk),
                .ce_in (row_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (SHAPE == SHAPE_64X256) begin : g_64x256
            vmd_fakeram7_64x256 u_macro (
                .clk   (clk),
                .ce_in (row_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (SHAPE == SHAPE_128X64) begin : g_128x64
            vmd_fakeram7_128x64 u_macro (
                .clk   (clk),
                .ce_in (row_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (macro_wdata),
                .rd_out(macro_rdata)
            );
          end else if (SHAPE == SHAPE_256X32) begin : g_256x32
            vmd_fakeram7_256x32 u_macro (
                .clk   (clk),
                .ce_in (row_en),
                .we_in (we),
                .addr_in(macro_addr),
                .wd_in (macro_wdata),
                .rd_out(macro_rdata)
            );
          end
        end
      end
    end
  endgenerate

endmodule
