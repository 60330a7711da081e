// Sample buffer checker

module vmd_sample_buf_checker #(
    parameter DEPTH = 1024
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         data_beat_valid,
    input logic                         sb_rd_en,
    input logic [$clog2(DEPTH + 1)-1:0] sb_count,
    input logic [                  1:0] deferred_valid,
    input logic [                  1:0] defer,
    input logic [                  1:0] read_here,
    input logic [                  1:0] read_matches_deferred
);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sb_rd_en |-> sb_count != 0);
  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_beat_valid && !sb_rd_en |-> sb_count < DEPTH);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sb_count <= DEPTH);

  generate
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      // No write is lost: a waiting write is never overwritten before it reaches the RAM
      a_no_lost_write :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
          defer[bank] && deferred_valid[bank] |-> !read_here[bank]);
      a_deferred_drains :
      assert property (@(posedge clk) disable iff (!rst_n || flush)
          deferred_valid[bank] |-> !read_here[bank]);
      a_no_stale_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_here[bank] && deferred_valid[bank] |-> !read_matches_deferred[bank]);
      c_defer :
      cover property (@(posedge clk) disable iff (!rst_n) defer[bank]);
    end
  endgenerate

endmodule
