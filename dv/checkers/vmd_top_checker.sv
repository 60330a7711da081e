// Top-level wiring checker

`include "vmd_defs.vh"

module vmd_top_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      abort,
    input logic                      flush,
    input logic [`VMD_EST_PORTS-1:0] array_est_valid,
    input logic                      array_est_last,
    input logic [`VMD_EST_PORTS-1:0] iter_est_valid,
    input logic                      iter_est_last,
    input logic                      iter_busy,
    input logic                      pass_valid,
    input logic                      pass_ready,
    input logic [   `VMD_PASS_W-1:0] pass_type,
    input logic                      gram_valid,
    input logic                      gram_iter,
    input logic [`VMD_EST_PORTS-1:0] sum_valid,
    input logic                      solve_done_valid,
    input logic [               5:0] array_flight,
    input logic                      array_quiet,
    input logic                      solver_quiet,
    input logic                      iter_quiet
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

  // No pass starts once the flush has been asked for
  a_no_pass_under_abort :
  assert property (@(posedge clk) disable iff (!rst_n) (abort || flush) |-> !(pass_valid && pass_ready))
  else $error("pass accepted under abort or flush");

  // Flush only while no producer has a pass result still to come
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> array_quiet && solver_quiet && iter_quiet)
  else $error("flush while a pass result is still to come");

  // Every consumer takes results only of a pass still counted by its producer, so
  // nothing of a flushed pass reaches the next job
  a_solver_gram_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_valid && !gram_iter |-> !flush && array_flight != 6'd0)
  else $error("solver Gram entry outside a counted pass");
  a_iter_gram_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_valid && gram_iter |-> !flush && array_flight != 6'd0)
  else $error("iterative Gram entry outside a counted pass");
  a_iter_sum_counted :
  assert property (@(posedge clk) disable iff (!rst_n) |sum_valid |-> !flush && array_flight != 6'd0)
  else $error("MF or ITER sum outside a counted pass");
  a_array_est_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      |array_est_valid || array_est_last |-> !flush && array_flight != 6'd0)
  else $error("array estimate outside a counted pass");
  a_iter_est_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      |iter_est_valid || iter_est_last |-> !flush && !iter_quiet)
  else $error("iterative estimate while the iterative control is quiet");
  a_solve_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) solve_done_valid |-> !flush && !solver_quiet)
  else $error("solve completion while the solver is quiet");

endmodule
