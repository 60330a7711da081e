// Realigner queue checker

module vmd_rd_realign_checker (
    input logic clk,
    input logic rst_n,
    input logic queue_full,
    input logic push_two,
    input logic push_one
);

  // The two-beat queue never has to take a third beat
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_full |-> !push_two);

  c_two_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) push_two);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full && push_one);

endmodule
