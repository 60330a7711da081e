// Solver A^-1 double buffer

`include "vmd_defs.vh"

module vmd_ldl_ainv_buf (
    input wire clk,
    input wire rst_n,

    // column writes: entry (r, c) and its mirror (c, r) for r >= c
    input wire                    wr_buf,
    input wire                    wr_valid,
    input wire [             3:0] wr_col,
    input wire [            15:0] wr_en,
    input wire [       16*32-1:0] wr_lower,
    input wire [       16*32-1:0] wr_upper,
    input wire                    wr_layers_en,
    input wire [`VMD_LAYER_W-1:0] wr_layers,

    // filter read port
    input  wire                                rd_valid,
    input  wire                                rd_buf,
    input  wire [                         5:0] rd_index,
    output reg  [`VMD_LANES*2*`VMD_AINV_W-1:0] rd_data
);

  localparam N = `VMD_MAX_LAYERS;
  localparam CW = 2 * `VMD_AINV_W;

  // full matrices, row-major, kept as flat registers
  reg [2*N*N*CW-1:0] entry_reg;
  reg [`VMD_LAYER_W-1:0] layers_reg[0:1];

  genvar buffer;
  genvar row;
  genvar col;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      for (row = 0; row < N; row = row + 1) begin : g_row
        for (col = 0; col < N; col = col + 1) begin : g_col
          always @(posedge clk) begin
            if (wr_valid && wr_buf == buffer) begin
              if (row >= col && wr_col == col && wr_en[row]) begin
                entry_reg[CW*(N*N*buffer+N*row+col)+:CW] <= wr_lower[32*row+:32];
              end else if (row < col && wr_col == row && wr_en[col]) begin
                entry_reg[CW*(N*N*buffer+N*row+col)+:CW] <= wr_upper[32*col+:32];
              end
            end
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      layers_reg[0] <= 0;
      layers_reg[1] <= 0;
    end else if (wr_layers_en) begin
      layers_reg[wr_buf] <= wr_layers;
    end
  end

  // register the request
  reg rd_buf_reg;
  reg [5:0] rd_index_reg;
  reg [`VMD_LANES-1:0] rd_zero_reg;
  integer lane;

  always @(posedge clk) begin
    rd_buf_reg   <= rd_buf;
    rd_index_reg <= rd_index;
    for (lane = 0; lane < `VMD_LANES; lane = lane + 1) begin
      rd_zero_reg[lane] <= !rd_valid || 4 * rd_index[5:4] + lane >= layers_reg[rd_buf] ||
          {1'b0, rd_index[3:0]} >= layers_reg[rd_buf];
    end
  end

  // select row 4j+L, column k of each lane
  integer out_lane;
  always @(posedge clk) begin
    for (out_lane = 0; out_lane < `VMD_LANES; out_lane = out_lane + 1) begin
      if (rd_zero_reg[out_lane]) begin
        rd_data[CW*out_lane+:CW] <= {CW{1'b0}};
      end else begin
        rd_data[CW*out_lane+:CW] <=
            entry_reg[CW*(N*N*rd_buf_reg+N*(4*rd_index_reg[5:4]+out_lane)+{28'd0, rd_index_reg[3:0]})+:CW];
      end
    end
  end

endmodule
