// Estimate FIFO of two groups

`include "vmd_defs.vh"

module vmd_est_fifo #(
    parameter LAYER_INDEX_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Array estimate port
    input wire [              `VMD_EST_PORTS-1:0] est_valid,
    input wire [    `VMD_EST_PORTS*`VMD_RE_W-1:0] est_re,
    input wire [`VMD_EST_PORTS*LAYER_INDEX_W-1:0] est_layer,
    input wire [  `VMD_EST_PORTS*`VMD_CPLX_W-1:0] est_data,
    input wire                                    est_last,

    // Group state
    output wire [1:0] group_full,
    input  wire       release_valid,
    output wire       drain_buf,

    // Read port, eight layers of one RE, one cycle later
    input  wire                     rd_en,
    input  wire [    `VMD_RE_W-1:0] rd_re,
    input  wire                     rd_half,
    output reg  [8*`VMD_CPLX_W-1:0] rd_data
);

  localparam ENTRIES = `VMD_RE_PER_PRB * `VMD_MAX_LAYERS;
  localparam GROUP_BITS = ENTRIES * `VMD_CPLX_W;

  // Two groups of 12 REs by 16 layers, written as registers
  reg     [2*GROUP_BITS-1:0] store_reg;
  reg                        fill_buf_reg;
  reg                        drain_buf_reg;
  reg     [             1:0] full_reg;

  wire    [  GROUP_BITS-1:0] drain_group;

  integer                    port;

  // Write every valid estimate into the group being filled
  always @(posedge clk) begin
    for (port = 0; port < `VMD_EST_PORTS; port = port + 1) begin
      if (est_valid[port]) begin
        store_reg[(fill_buf_reg*ENTRIES + est_re[port*`VMD_RE_W+:`VMD_RE_W]*`VMD_MAX_LAYERS +
                   {28'd0, est_layer[port*LAYER_INDEX_W+:LAYER_INDEX_W]})*`VMD_CPLX_W+:`VMD_CPLX_W] <=
            est_data[port*`VMD_CPLX_W+:`VMD_CPLX_W];
      end
    end
  end

  // Mark a group full on its last beat, and empty after its drain
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_buf_reg  <= 1'b0;
      drain_buf_reg <= 1'b0;
      full_reg      <= 2'b00;
    end else begin
      if (est_last) begin
        fill_buf_reg           <= !fill_buf_reg;
        full_reg[fill_buf_reg] <= 1'b1;
      end
      if (release_valid) begin
        drain_buf_reg           <= !drain_buf_reg;
        full_reg[drain_buf_reg] <= 1'b0;
      end
    end
  end

  // Read half a row of the group being drained
  assign drain_group = store_reg[drain_buf_reg*GROUP_BITS+:GROUP_BITS];

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= drain_group[{rd_re, rd_half, 3'd0}*`VMD_CPLX_W+:8*`VMD_CPLX_W];
    end
  end

  assign group_full = full_reg;
  assign drain_buf  = drain_buf_reg;

endmodule
