// SINR report checker

`include "vmd_defs.vh"

module vmd_sinr_report_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   grp_fire,
    input logic                   grp_job_end,
    input logic                   item_fire,
    input logic                   sinr_valid,
    input logic                   sinr_ready,
    input logic [`VMD_SLOT_W-1:0] sinr_slot,
    input logic [ `VMD_PRB_W-1:0] sinr_block_index,
    input logic [          255:0] sinr_data,
    input logic                   sinr_job_done,
    input logic                   item_in_ready,
    input logic                   item_valid,
    input logic                   item_pop,
    input logic                   tally_push,
    input logic                   tally_in_ready,
    input logic                   tally_valid,
    input logic                   tally_pop,
    input logic                   tally_has_item,
    input logic [            3:0] tally_count,
    input logic                   grp_valid_reg,
    input logic                   grp_first_reg,
    input logic                   grp_end_reg,
    input logic                   grp_drop_reg,
    input logic                   open_drop_reg,
    input logic                   open_valid_reg,
    input logic                   out_push,
    input logic                   out_in_ready,
    input logic                   hold_write,
    input logic                   hold_busy,
    input logic                   hold_full,
    input logic                   conv_fire
);

  // Records hold valid and payload until taken
  a_sinr_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      sinr_valid && !sinr_ready |=> sinr_valid &&
      $stable(
      {sinr_slot, sinr_block_index, sinr_data}
  ));
  a_sinr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sinr_valid, sinr_job_done}));
  a_sinr_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) sinr_valid |-> !$isunknown(
      {sinr_slot, sinr_block_index, sinr_data}
  ));

  // Queues never overflow or underflow
  a_item_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) item_fire |-> item_in_ready);
  a_item_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) item_pop |-> item_valid);
  a_tally_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tally_push |-> tally_in_ready);
  a_tally_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tally_pop |-> tally_valid);
  a_record_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_push |-> out_in_ready);

  // Every kept group belongs to an item, and a kept item spans at most the
  // slot's symbols. After a read error the sequencer drops the rest of the
  // job's groups without opening their items, so dropped groups may arrive
  // with no open item or add to an item that is dropped already.
  a_group_in_item :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      grp_valid_reg && !grp_end_reg && !grp_first_reg && !grp_drop_reg |-> open_valid_reg);
  a_item_symbols :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      tally_push && tally_has_item && !open_drop_reg |-> tally_count <= 4'd14);

  // The hold bank is written only while claimed and read only when complete
  a_hold_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) hold_write |-> hold_busy);
  a_hold_read :
  assert property (@(posedge clk) disable iff (!rst_n || flush) conv_fire |-> hold_full && hold_busy);

  // One job-done pulse per job-end marker, never ahead of it
  int pending_ends;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pending_ends <= 0;
    end else begin
      pending_ends <= pending_ends + ((grp_fire && grp_job_end) ? 1 : 0) - (sinr_job_done ? 1 : 0);
    end
  end
  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sinr_job_done |-> pending_ends > 0);

endmodule
