// Row unit from one-layer netlists

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module vmd_chan_norm #(
    parameter TAG_W  = 1,
    parameter LAYERS = `VMD_MAX_LAYERS
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,
    input  wire                  in_valid,
    input  wire [     TAG_W-1:0] in_tag,
    input  wire [    LAYERS-1:0] in_layer_mask,
    input  wire [`VMD_EXP_W-1:0] in_exp,
    input  wire [          16:0] in_weight,
    input  wire                  in_pair,
    input  wire [          15:0] in_interp,
    input  wire [ 32*LAYERS-1:0] in_data0,
    input  wire [ 32*LAYERS-1:0] in_data1,
    output wire                  out_valid,
    output wire [     TAG_W-1:0] out_tag,
    output wire [ 32*LAYERS-1:0] out_data
);

  localparam GATE_TAG_W = 10;

  // Stop at once on another tag width, because the netlist holds only this one
  generate
    if (TAG_W != GATE_TAG_W) begin : g_wrong_tag
      initial begin
        $display("FAIL: row unit netlist has a %0d-bit tag, instance asks for %0d", GATE_TAG_W,
                 TAG_W);
        $finish;
      end
    end
  endgenerate

  // Build each layer from the LAYERS 1 netlist. Every copy carries the valid
  // and tag pipeline, and the first copy's drive the outputs.
  wire [LAYERS-1:0] layer_valid;
  wire [LAYERS*TAG_W-1:0] layer_tag;

  genvar layer;
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
      vmd_chan_norm_layer1_gate u_gate (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .in_valid     (in_valid),
          .in_tag       (in_tag),
          .in_layer_mask(in_layer_mask[layer]),
          .in_exp       (in_exp),
          .in_weight    (in_weight),
          .in_pair      (in_pair),
          .in_interp    (in_interp),
          .in_data0     (in_data0[32*layer+:32]),
          .in_data1     (in_data1[32*layer+:32]),
          .out_valid    (layer_valid[layer]),
          .out_tag      (layer_tag[TAG_W*layer+:TAG_W]),
          .out_data     (out_data[32*layer+:32])
      );
    end
  endgenerate

  assign out_valid = layer_valid[0];
  assign out_tag   = layer_tag[TAG_W-1:0];

  // Flag copies whose valid disagrees with the first
  always @(posedge clk) begin
    if (rst_n && (layer_valid !== {LAYERS{layer_valid[0]}})) begin
      $display("FAIL: row unit copies disagree on out_valid (%b) at %0t", layer_valid, $time);
    end
  end

endmodule
