// FIFO checker

module vmd_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         in_valid,
    input logic                         in_ready,
    input logic [            WIDTH-1:0] in_data,
    input logic                         out_valid,
    input logic                         out_ready,
    input logic [            WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH + 1)-1:0] count
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Track the expected contents
  logic [WIDTH-1:0] shadow[$];
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow.delete();
    end else begin
      if (pop && shadow.size() > 0) begin
        void'(shadow.pop_front());
      end
      if (push) begin
        shadow.push_back(in_data);
      end
    end
  end

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) |-> !in_ready);
  a_ready_when_space :
  assert property (@(posedge clk) disable iff (!rst_n) (count < DEPTH) |-> in_ready);
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == 0) |-> !out_valid);
  a_valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) (count != 0) |-> out_valid);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ));
  a_count_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == 0);
  a_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) count == shadow.size());

  // Contents and order
  a_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && shadow.size() > 0) |-> out_data == shadow[0]);
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready && !flush) |=> out_valid && $stable(
      out_data
  ));

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == DEPTH);
  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) (count == DEPTH) && pop);

endmodule
