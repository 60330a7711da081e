// Row unit testbench against the model's conditioning

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_gate_chan_norm;

  localparam TAG_W = 10;
  localparam TAG_AT = 2;
  localparam MASK_AT = TAG_AT + TAG_W;
  localparam EXP_AT = MASK_AT + 1;
  localparam WEIGHT_AT = EXP_AT + `VMD_EXP_W;
  localparam PAIR_AT = WEIGHT_AT + 17;
  localparam INTERP_AT = PAIR_AT + 1;
  localparam DATA_AT = INTERP_AT + 16;
  localparam IN_W = DATA_AT + 2 * 32;
  localparam OUT_W = 1 + TAG_W + 32;

  wire             clk;
  wire             rst_n;
  wire [ IN_W-1:0] stimulus;
  wire [OUT_W-1:0] response;

  // Inputs, low to high: flush, valid, tag, layer mask, exponent, weight,
  // pair, interpolation weight, rows of the two estimates.
  // Outputs, low to high: valid, tag, row.
  tb_gate_vectors #(
      .IN_W        (IN_W),
      .OUT_W       (OUT_W),
      .LATENCY     (7),
      .RESET_CYCLES(4),
      .CONTROL_W   (1)
  ) u_harness (
      .clk     (clk),
      .rst_n   (rst_n),
      .stimulus(stimulus),
      .response(response)
  );

  vmd_chan_norm #(
      .TAG_W (TAG_W),
      .LAYERS(1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (stimulus[0]),
      .in_valid     (stimulus[1]),
      .in_tag       (stimulus[TAG_AT+:TAG_W]),
      .in_layer_mask(stimulus[MASK_AT]),
      .in_exp       (stimulus[EXP_AT+:`VMD_EXP_W]),
      .in_weight    (stimulus[WEIGHT_AT+:17]),
      .in_pair      (stimulus[PAIR_AT]),
      .in_interp    (stimulus[INTERP_AT+:16]),
      .in_data0     (stimulus[DATA_AT+:32]),
      .in_data1     (stimulus[DATA_AT+32+:32]),
      .out_valid    (response[0]),
      .out_tag      (response[1+:TAG_W]),
      .out_data     (response[1+TAG_W+:32])
  );

endmodule
