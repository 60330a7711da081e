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
  localparam LANES = 4;
  localparam COPIES = `VMD_EST_PORTS / LANES;

  // Two groups of 12 REs by 16 layers, written as registers
  reg     [2*GROUP_BITS-1:0] store_reg;
  reg                        fill_buf_reg;
  reg                        drain_buf_reg;
  reg     [             1:0] full_reg;

  wire    [  GROUP_BITS-1:0] drain_group;

  // Write every valid estimate into the group being filled. Port 4c + l always carries a layer
  // equal to l mod 4, so each entry decodes only the four ports of its layer lane and no entry
  // needs a shifter across the whole store.
  genvar buffer;
  genvar re;
  genvar layer;
  genvar copy;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      for (re = 0; re < `VMD_RE_PER_PRB; re = re + 1) begin : g_re
        for (layer = 0; layer < `VMD_MAX_LAYERS; layer = layer + 1) begin : g_layer
          localparam ENTRY = (buffer * `VMD_RE_PER_PRB + re) * `VMD_MAX_LAYERS + layer;
          localparam [`VMD_RE_W-1:0] RE_INDEX = re;
          localparam [LAYER_INDEX_W-1:0] LAYER_INDEX = layer;

          wire [      COPIES-1:0] hit;
          wire [`VMD_CPLX_W-1:0] hit_data[0:COPIES];

          assign hit_data[0] = {`VMD_CPLX_W{1'b0}};
          for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
            localparam PORT = LANES * copy + layer % LANES;
            assign hit[copy] = est_valid[PORT] &&
                (est_re[PORT*`VMD_RE_W+:`VMD_RE_W] == RE_INDEX) &&
                (est_layer[PORT*LAYER_INDEX_W+:LAYER_INDEX_W] == LAYER_INDEX);
            assign hit_data[copy+1] = hit_data[copy] |
                ({`VMD_CPLX_W{hit[copy]}} & est_data[PORT*`VMD_CPLX_W+:`VMD_CPLX_W]);
          end

          always @(posedge clk) begin
            if ((fill_buf_reg == buffer) && (|hit)) begin
              store_reg[ENTRY*`VMD_CPLX_W+:`VMD_CPLX_W] <= hit_data[COPIES];
            end
          end
        end
      end
    end
  endgenerate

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
