// Adder tree netlist at its layout size

`timescale 1ns / 1ps

module vmd_adder_tree #(
    parameter COUNT = 64,
    parameter IN_W  = 33
) (
    input  wire                                                                        clk,
    input  wire                                                                        rst_n,
    input  wire [                                                                 2:0] span_log,
    input  wire                                                                        copy_high,
    input  wire [                                                      COUNT*IN_W-1:0] in_data,
    output wire [((COUNT >= 32) ? 4 : (COUNT >= 16) ? 2 : 1)*(IN_W+$clog2(COUNT))-1:0] sums
);

  // Stop at once on any other size, because the netlist holds only this one
  generate
    if (COUNT != 64 || IN_W != 33) begin : g_wrong_size
      initial begin
        $display("FAIL: adder tree netlist is 64 x 33, instance asks for %0d x %0d", COUNT, IN_W);
        $finish;
      end
    end
  endgenerate

  vmd_adder_tree_gate u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .span_log (span_log),
      .copy_high(copy_high),
      .in_data  (in_data),
      .sums     (sums)
  );

endmodule
