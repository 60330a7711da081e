// Reciprocal square root checker

module vmd_rsqrt_checker #(
    parameter LATENCY = 8
) (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        in_valid,
    input logic [31:0] in_value,
    input logic        out_valid
);

  // The argument must be positive
  a_in_positive :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_value != 32'd0);

  // Fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_valid |-> ##LATENCY out_valid);

endmodule
