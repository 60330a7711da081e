// Soft demapper checker

`include "vmd_defs.vh"

module vmd_demapper_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        grp_valid,
    input logic        grp_ready,
    input logic        grp_job_end,
    input logic [19:0] grp_payload,
    input logic        item_valid,
    input logic        item_ready,
    input logic [1152:0] item_payload,
    input logic        iter_item_valid,
    input logic        iter_item_ready,
    input logic [1152:0] iter_item_payload,
    input logic        direct_full,
    input logic        iter_full,
    input logic        item_offered,
    input logic [15:0] est_valid,
    input logic [63:0] est_layer,
    input logic        est_last,
    input logic        llr_valid,
    input logic        llr_ready,
    input logic [31:0] llr_meta,
    input logic [511:0] llr_data,
    input logic [1:0]  group_full,
    input logic        fill_buf,
    input logic        drain_buf,
    input logic        rd_en,
    input logic        take_item,
    input logic        head_item_first,
    input logic        pipe_valid,
    input logic        out_in_ready,
    input logic [1:0]  reserved
);

  // Handshakes hold valid and payload until ready
  a_grp_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      grp_valid && !grp_ready |=> grp_valid && $stable(grp_payload));
  a_item_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      item_valid && !item_ready |=> item_valid && $stable(item_payload));
  a_iter_item_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      iter_item_valid && !iter_item_ready |=> iter_item_valid && $stable(iter_item_payload));
  a_llr_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      llr_valid && !llr_ready |=> llr_valid && $stable({llr_meta, llr_data}));

  // Each item stage takes an item only while empty
  a_direct_stage :
  assert property (@(posedge clk) disable iff (!rst_n || flush) direct_full |-> !item_ready);
  a_iter_stage :
  assert property (@(posedge clk) disable iff (!rst_n || flush) iter_full |-> !iter_item_ready);

  // Estimates land only in a reserved group that is still filling
  int est_groups;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      est_groups <= 0;
    end else begin
      est_groups <= est_groups + ((grp_valid && grp_ready && !grp_job_end) ? 1 : 0) -
                    (est_last ? 1 : 0);
    end
  end
  a_est_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (est_valid != '0 || est_last) |-> est_groups > 0 && !group_full[fill_buf]);
  // Port 4c + l carries layers equal to l mod 4, the lanes the estimate FIFO decodes
  for (genvar port = 0; port < 16; port++) begin : g_est_lane
    a_est_lane :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        est_valid[port] |-> est_layer[4*port+:2] == port % 4);
  end
  a_est_last_data :
  assert property (@(posedge clk) disable iff (!rst_n || flush) est_last |-> est_valid != '0);
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush) reserved <= 2'd2);

  // Reads only from a complete group
  a_read_full :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rd_en |-> group_full[drain_buf]);

  // Item parameters are taken by a group that starts an item, and only from a full stage
  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      take_item |-> item_offered && head_item_first);

  // The output FIFO always has room for the pipeline
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pipe_valid |-> out_in_ready);

endmodule
