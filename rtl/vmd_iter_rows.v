// Row store of 16 entries in four quad columns

module vmd_iter_rows #(
    parameter ENTRY_W = 32,
    parameter ADDR_W  = 6
) (
    input  wire                   clk,
    // Column writes, one quad each
    input  wire [            3:0] wr_en,
    input  wire [   4*ADDR_W-1:0] wr_addr,
    input  wire [4*4*ENTRY_W-1:0] wr_data,
    // Row read, data in the next cycle in layer order
    input  wire                   rd_en,
    input  wire [     ADDR_W-1:0] rd_addr,
    output reg  [ 16*ENTRY_W-1:0] rd_data
);

  localparam QUAD_W = 4 * ENTRY_W;

  // Quad q of a row sits in column (row + q) mod 4, so that a row and the same
  // quad of four consecutive rows each take one write per column
  wire [4*QUAD_W-1:0] column_data;
  reg [1:0] read_phase_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      read_phase_reg <= rd_addr[1:0];
    end
  end

  genvar column;
  generate
    for (column = 0; column < 4; column = column + 1) begin : g_column
      vmd_ram_1r1w #(
          .DEPTH(1 << ADDR_W),
          .WIDTH(QUAD_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en[column]),
          .wr_addr(wr_addr[column*ADDR_W+:ADDR_W]),
          .wr_data(wr_data[column*QUAD_W+:QUAD_W]),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(column_data[column*QUAD_W+:QUAD_W])
      );
    end
  endgenerate

  // Rotate the columns back into layer order
  integer quad;
  reg [1:0] source;

  always @(*) begin
    for (quad = 0; quad < 4; quad = quad + 1) begin
      source = read_phase_reg + quad[1:0];
      rd_data[quad*QUAD_W+:QUAD_W] = column_data[source*QUAD_W+:QUAD_W];
    end
  end

endmodule
