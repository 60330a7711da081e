// LLR lane from its netlist or its RTL

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module vmd_llr_calc #(
    parameter GATE = 1
) (
    input  wire                       clk,
    input  wire                       in_valid,
    input  wire [     `VMD_EST_W-1:0] in_re,
    input  wire [     `VMD_EST_W-1:0] in_im,
    input  wire [  `VMD_UNBIAS_W-1:0] in_unbias,
    input  wire [`VMD_LLRSCALE_W-1:0] in_scale,
    input  wire [                2:0] in_bits_per_dim,
    input  wire                       in_zero,
    output wire [               63:0] out_llr
);

  // Pick the netlist, or the renamed RTL for a lane that a run keeps behavioral
  generate
    if (GATE) begin : g_gate
      vmd_llr_calc_gate u_gate (
          .clk            (clk),
          .in_valid       (in_valid),
          .in_re          (in_re),
          .in_im          (in_im),
          .in_unbias      (in_unbias),
          .in_scale       (in_scale),
          .in_bits_per_dim(in_bits_per_dim),
          .in_zero        (in_zero),
          .out_llr        (out_llr)
      );
    end else begin : g_rtl
      vmd_llr_calc_rtl u_rtl (
          .clk            (clk),
          .in_valid       (in_valid),
          .in_re          (in_re),
          .in_im          (in_im),
          .in_unbias      (in_unbias),
          .in_scale       (in_scale),
          .in_bits_per_dim(in_bits_per_dim),
          .in_zero        (in_zero),
          .out_llr        (out_llr)
      );
    end
  endgenerate

endmodule
