// LLR lane testbench against the model's vectors

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_gate_llr_calc;

  localparam RE_AT = 5;
  localparam IM_AT = RE_AT + `VMD_EST_W;
  localparam UNBIAS_AT = IM_AT + `VMD_EST_W;
  localparam SCALE_AT = UNBIAS_AT + `VMD_UNBIAS_W;
  localparam IN_W = SCALE_AT + `VMD_LLRSCALE_W;
  localparam OUT_W = 64;

  wire             clk;
  wire             rst_n;
  wire [ IN_W-1:0] stimulus;
  wire [OUT_W-1:0] response;

  // Inputs, low to high: valid, zero, bits per dimension, I, Q,
  // unbiasing gain, LLR weight
  tb_gate_vectors #(
      .IN_W   (IN_W),
      .OUT_W  (OUT_W),
      .LATENCY(11)
  ) u_harness (
      .clk     (clk),
      .rst_n   (rst_n),
      .stimulus(stimulus),
      .response(response)
  );

  vmd_llr_calc dut (
      .clk            (clk),
      .in_valid       (stimulus[0]),
      .in_re          (stimulus[RE_AT+:`VMD_EST_W]),
      .in_im          (stimulus[IM_AT+:`VMD_EST_W]),
      .in_unbias      (stimulus[UNBIAS_AT+:`VMD_UNBIAS_W]),
      .in_scale       (stimulus[SCALE_AT+:`VMD_LLRSCALE_W]),
      .in_bits_per_dim(stimulus[4:2]),
      .in_zero        (stimulus[1]),
      .out_llr        (response)
  );

endmodule
