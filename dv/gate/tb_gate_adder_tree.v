// Adder tree testbench against copy sums

`timescale 1ns / 1ps

module tb_gate_adder_tree;

  localparam COUNT = 64;
  localparam LANE_W = 33;
  localparam SUM_W = LANE_W + 6;
  localparam DATA_AT = 4;
  localparam IN_W = DATA_AT + COUNT * LANE_W;
  localparam OUT_W = 4 * SUM_W;

  wire             clk;
  wire             rst_n;
  wire [ IN_W-1:0] stimulus;
  wire [OUT_W-1:0] response;

  // Inputs, low to high: span_log, copy_high, lane sums
  tb_gate_vectors #(
      .IN_W        (IN_W),
      .OUT_W       (OUT_W),
      .LATENCY     (6),
      .RESET_CYCLES(4)
  ) u_harness (
      .clk     (clk),
      .rst_n   (rst_n),
      .stimulus(stimulus),
      .response(response)
  );

  vmd_adder_tree #(
      .COUNT(COUNT),
      .IN_W (LANE_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .span_log (stimulus[2:0]),
      .copy_high(stimulus[3]),
      .in_data  (stimulus[DATA_AT+:COUNT*LANE_W]),
      .sums     (response)
  );

endmodule
