// Direct solver checker

`include "vmd_defs.vh"

module vmd_ldl_solver_checker (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     flush,
    input logic                     solve_valid,
    input logic                     solve_ready,
    input logic                     solve_buf,
    input logic [  `VMD_SLOT_W-1:0] solve_slot,
    input logic [ `VMD_LAYER_W-1:0] solve_layers,
    input logic [`VMD_SIGMA2_W-1:0] solve_sigma2,
    input logic                     gram_valid,
    input logic                     gram_last,
    input logic                     solve_done_valid,
    input logic                     solve_done_buf,
    input logic                     solve_done_pivot,
    input logic                     ainv_rd_valid,
    input logic                     ainv_rd_buf,
    input logic                     ainv_release_valid,
    input logic                     ainv_release_buf,
    input logic                     item_valid,
    input logic                     item_ready,
    input logic [           1151:0] item_payload,
    input logic                     item_pivot,
    input logic                     input_reserved,
    input logic                     input_full,
    input logic                     core_start,
    input logic                     core_start_buf,
    input logic                     ainv_wr_valid,
    input logic                     ainv_wr_buf,
    input logic                     solver_quiet,
    input logic                     core_busy,
    input logic                     column_load_start,
    input logic                     diag_write
);

  localparam FREE = 2'd0;
  localparam SOLVER = 2'd1;
  localparam FILTER = 2'd2;

  logic [1:0] owner[0:1];
  logic [3:0] pivot_queue;
  logic [1:0] head;
  logic [1:0] tail;
  logic [2:0] pending;
  logic expected_pivot;

  wire item_take = item_valid && item_ready;

  // track buffer owners and the pivot flags of completed items
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owner[0] <= FREE;
      owner[1] <= FREE;
      head     <= 2'd0;
      tail     <= 2'd0;
      pending  <= 3'd0;
    end else begin
      if (core_start) owner[core_start_buf] <= SOLVER;
      if (solve_done_valid) owner[solve_done_buf] <= FILTER;
      if (ainv_release_valid) owner[ainv_release_buf] <= FREE;
      if (solve_done_valid) begin
        pivot_queue[tail] <= solve_done_pivot;
        tail <= tail + 2'd1;
      end
      if (item_take) head <= head + 2'd1;
      pending <= pending + solve_done_valid - item_take;
    end
  end

  // an item may leave in the cycle its completion is reported
  assign expected_pivot = (pending == 3'd0) ? solve_done_pivot : pivot_queue[head];

  // solve command handshake
  a_solve_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      solve_valid && !solve_ready |=> solve_valid &&
      $stable(
      {solve_buf, solve_slot, solve_layers, solve_sigma2}
  ))
  else $error("solve command changed before it was accepted");

  // Gram entries only into a reserved, unfilled input matrix
  a_gram_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      gram_valid |-> input_reserved && !input_full)
  else $error("Gram entry without a reserved input matrix");

  a_gram_last_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      gram_valid && gram_last |=> !gram_valid || !input_reserved || !input_full)
  else $error("Gram entry after the last one of its item");

  // A^-1 buffer ownership
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      core_start |-> owner[core_start_buf] == FREE)
  else $error("solve started on a buffer that was not released");

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ainv_wr_valid |-> owner[ainv_wr_buf] == SOLVER)
  else $error("A^-1 write into a buffer the solver does not own");

  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      solve_done_valid |-> owner[solve_done_buf] == SOLVER)
  else $error("completion of a buffer that was not being solved");

  a_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ainv_rd_valid |-> owner[ainv_rd_buf] == FILTER)
  else $error("A^-1 read of a buffer that is not complete");

  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ainv_release_valid |-> owner[ainv_release_buf] == FILTER)
  else $error("release of a buffer that is not complete");

  // items leave in solve order with their own pivot flag
  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      item_valid && !item_ready |=> item_valid && $stable(
      {item_payload, item_pivot}
  ))
  else $error("item changed before it was accepted");

  a_item_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      item_take |-> pending != 3'd0 || solve_done_valid)
  else $error("item without a completed solve");

  a_item_pivot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      item_take |-> item_pivot == expected_pivot)
  else $error("item pivot flag out of order");

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pending <= 3'd2)
  else $error("more than two items waiting");

  // quiet only with no solve in progress
  a_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || flush) solver_quiet |-> !core_busy)
  else $error("solver quiet while a solve runs");

  // The MSE multiplier reads sigma_n only with a diagonal write, and sigma_n settles two
  // cycles after a column load starts. The equivalence proof of a rounding-path mutant
  // (dv/mutants/prove.py) assumes this.
  logic column_loaded;
  logic [1:0] column_load_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) column_loaded <= 1'b0;
    else if (column_load_start) column_loaded <= 1'b1;
    column_load_recent <= {column_load_recent[0], column_load_start};
  end

  a_sigma_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_write |-> column_loaded && column_load_recent == 2'b00)
  else $error("diagonal write before sigma_n settled");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || flush) gram_valid && core_busy);

endmodule
