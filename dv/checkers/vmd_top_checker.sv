// Top-level wiring checker

`include "vmd_defs.vh"

module vmd_top_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`VMD_EST_PORTS-1:0] array_est_valid,
    input logic                      array_est_last,
    input logic [`VMD_EST_PORTS-1:0] iter_est_valid,
    input logic                      iter_est_last,
    input logic                      iter_busy,
    input logic                      pass_valid,
    input logic                      pass_ready,
    input logic [   `VMD_PASS_W-1:0] pass_type
);

  // The two estimate sources share the demapper's port
  a_est_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((|array_est_valid || array_est_last) && (|iter_est_valid || iter_est_last)))
  else $error("array and iterative estimates in one cycle");

  // Direct estimates never overtake iterative ones
  a_re_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && pass_ready && (pass_type == `VMD_PASS_RE) |-> !iter_busy)
  else $error("RE pass accepted while a group context is busy");

endmodule
