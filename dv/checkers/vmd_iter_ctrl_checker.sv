// Iterative control checker

`include "vmd_defs.vh"

module vmd_iter_ctrl_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        flush,
    input logic                        it_item_valid,
    input logic                        it_item_ready,
    input logic [                47:0] it_item_payload,
    input logic                        it_group_valid,
    input logic                        it_group_ready,
    input logic                        it_group_open_ready,
    input logic                        it_group_item_first,
    input logic [                 3:0] iter_x_ready,
    input logic                        pass_iter_fire,
    input logic                        pass_mf_fire,
    input logic [                 1:0] pass_ctx,
    input logic [                 3:0] ctx_busy,
    input logic                        gram_take,
    input logic                        gram_busy,
    input logic                        aq_valid,
    input logic [                 3:0] aq_col,
    input logic                        iter_item_valid,
    input logic                        iter_item_ready,
    input logic [              1152:0] iter_item_payload,
    input logic [  `VMD_EST_PORTS-1:0] iter_est_valid,
    input logic                        iter_est_last,
    input logic                        sum_any,
    input logic                        sum_iter,
    input logic [                 1:0] sum_ctx,
    input logic                        sum_last,
    input logic                        x_rd_valid,
    input logic [                 1:0] x_rd_ctx,
    input logic [  `VMD_EST_PORTS-1:0] sum_valid,
    input logic [`VMD_EST_PORTS*4-1:0] sum_layer,
    input logic [`VMD_EST_PORTS*4-1:0] sum_re,
    input logic [                11:0] ctx_steps,
    input logic                        done_valid,
    input logic [                 1:0] done_ctx,
    input logic                        pass_end,
    input logic                        flight_zero,
    input logic [                 3:0] ctx_final_taken,
    input logic                        iter_quiet,
    input logic [                 5:0] flight,
    input logic                        item_free
);

  // A MF sum of layer quad q needs the first q + 1 step quads of its item
  logic steps_short;

  always_comb begin
    steps_short = 1'b0;
    for (int port = 0; port < `VMD_EST_PORTS; port++) begin
      if (sum_valid[port] && !sum_iter &&
          (ctx_steps[sum_ctx*3+:3] <= {1'b0, sum_layer[port*4+2+:2]})) begin
        steps_short = 1'b1;
      end
    end
  end

  a_mf_steps_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !steps_short)
  else $error("MF sum before the step sizes of its layers");

  // The stores write whole quads: the ports of a group carry one RE and one
  // quad, lane l on port 4g + l, and the groups of a beat use distinct columns
  // (RE + quad mod 4)
  logic group_split;
  logic column_shared;
  logic [3:0] column_used;

  always_comb begin
    group_split   = 1'b0;
    column_shared = 1'b0;
    column_used   = 4'd0;
    for (int port = 0; port < `VMD_EST_PORTS; port++) begin
      if (sum_valid[port] && (!sum_valid[port & ~3] ||
          (sum_re[port*4+:4] != sum_re[(port & ~3)*4+:4]) ||
          (sum_layer[port*4+2+:2] != sum_layer[(port & ~3)*4+2+:2]) ||
          (sum_layer[port*4+:2] != port[1:0]))) begin
        group_split = 1'b1;
      end
    end
    for (int group = 0; group < 4; group++) begin
      if (sum_valid[4*group]) begin
        logic [1:0] column;
        column = sum_re[16*group+:2] + sum_layer[16*group+2+:2];
        if (column_used[column]) column_shared = 1'b1;
        column_used[column] = 1'b1;
      end
    end
  end

  a_route_group :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !group_split)
  else $error("ports of a group carry different REs or quads");

  a_route_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !column_shared)
  else $error("two groups of a beat write one store column");

  // Track the pass whose sums are arriving
  logic in_pass;
  logic pass_iter;
  logic [1:0] pass_sum_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_pass <= 1'b0;
    end else if (sum_any) begin
      in_pass      <= !sum_last;
      pass_iter    <= sum_iter;
      pass_sum_ctx <= sum_ctx;
    end
  end

  // Sums of different passes never interleave
  a_sum_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      sum_any && in_pass |-> (sum_iter == pass_iter) && (sum_ctx == pass_sum_ctx))
  else $error("sums of two passes interleaved on the sum port");

  // Command handshakes
  a_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      it_item_valid && !it_item_ready |=> it_item_valid && $stable(
      it_item_payload
  ))
  else $error("item command changed before it was accepted");

  // A group that opens an item is taken on its own ready
  wire group_take = it_group_valid && (it_group_item_first ? it_group_open_ready : it_group_ready);

  a_group_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      it_group_valid && !group_take |=> it_group_valid && $stable(
      it_group_item_first
  ))
  else $error("group command changed before it was accepted");

  // ITER passes only on a complete operand of a busy context
  a_iter_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pass_iter_fire |-> iter_x_ready[pass_ctx])
  else $error("ITER pass accepted without its operand");

  a_ready_final :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (iter_x_ready & ctx_final_taken) == 4'd0)
  else $error("operand ready after the final pass of a context");

  a_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (iter_x_ready & ~ctx_busy) == 4'd0)
  else $error("operand ready on a free context");

  // Gram entries only for an item in the Gram buffer
  a_gram_owned :
  assert property (@(posedge clk) disable iff (!rst_n || flush) gram_take |-> gram_busy)
  else $error("Gram entry without an item");

  // Aq columns leave in order, one per cycle
  a_aq_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      aq_valid && (aq_col != 4'd15) |=> aq_valid && (aq_col == $past(
      aq_col
  ) + 4'd1))
  else $error("Aq columns out of order");

  // Item port holds until taken
  a_report_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      iter_item_valid && !iter_item_ready |=> iter_item_valid && $stable(
      iter_item_payload
  ))
  else $error("item parameters changed before they were taken");

  // Count first groups and freed entries since reset or flush. The demapper may take a report
  // at any time, so an entry must outlive every group of its item: item n is freed only after
  // the first group of item n + 1.
  int items_opened;
  int items_freed;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      items_opened <= 0;
      items_freed  <= 0;
    end else begin
      items_opened <= items_opened + ((group_take && it_group_item_first) ? 1 : 0);
      items_freed  <= items_freed + (item_free ? 1 : 0);
    end
  end

  a_free_after_groups :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      item_free |-> items_opened >= items_freed + 2)
  else $error("item entry freed before the next item's first group");

  // Operand reads and sums only for busy contexts
  a_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) x_rd_valid |-> ctx_busy[x_rd_ctx])
  else $error("operand read of a free context");

  a_sum_busy :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sum_any |-> ctx_busy[sum_ctx])
  else $error("sums for a free context");

  // Count the cycles since each context's last MF or ITER pass
  localparam AGE_MAX = 63;
  logic [5:0] age[4];

  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (!rst_n || flush) begin
        age[c] <= AGE_MAX;
      end else if ((pass_iter_fire || pass_mf_fire) && (pass_ctx == c)) begin
        age[c] <= 6'd1;
      end else if (age[c] != AGE_MAX) begin
        age[c] <= age[c] + 6'd1;
      end
    end
  end

  // The array keeps its latencies: early group commands and operand
  // announcements depend on them
  a_sum_min :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      sum_any |-> age[sum_ctx] >= `VMD_MF_SUM_MIN)
  else $error("sum sooner than VMD_MF_SUM_MIN after its pass");

  a_read_min :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      x_rd_valid |-> age[x_rd_ctx] >= `VMD_X_RD_MIN)
  else $error("operand read sooner than VMD_X_RD_MIN after its pass");

  // Rows of a context are written until the last result of its pass
  logic [3:0] writing;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (!rst_n || flush) begin
        writing[c] <= 1'b0;
      end else if (sum_any && (sum_ctx == c)) begin
        writing[c] <= 1'b1;
      end else if (done_valid && (done_ctx == c)) begin
        writing[c] <= 1'b0;
      end
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      x_rd_valid |-> !(sum_any && (sum_ctx == x_rd_ctx)) && !writing[x_rd_ctx])
  else $error("operand read before the last write of the previous pass");

  // Every pass that ends on the Gram or sum port was counted at its acceptance
  a_flight_counted :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end |-> !flight_zero)
  else $error("Gram entries or sums of a pass that was not counted");

  // Estimates: the last beat carries layer 0
  a_est_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush) iter_est_last |-> iter_est_valid[0])
  else $error("last estimate beat without layer 0");

  // The quiet level covers every estimate still to leave, and the pass count stays
  // within the passes the array can hold
  a_quiet_no_estimate :
  assert property (@(posedge clk) disable iff (!rst_n || flush) iter_quiet |-> iter_est_valid == '0 && !iter_est_last)
  else $error("estimate while the iterative control is quiet");
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight <= 6'd25)
  else $error("more passes in flight than the array can hold");

endmodule
