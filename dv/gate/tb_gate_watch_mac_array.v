// Unknown-value watch of the MAC array testbench

`timescale 1ns / 1ps

module tb_gate_watch_mac_array;

  integer checked = 0;
  integer unknown = 0;

  // Check the array's control outputs on every cycle out of reset
  wire [11:0] control = {
    tb_mac_array.pass_ready,
    tb_mac_array.pass_done_valid,
    tb_mac_array.hreg_busy,
    tb_mac_array.ainv_rd_valid,
    tb_mac_array.x_rd_valid,
    tb_mac_array.lane_pop,
    tb_mac_array.gram_valid,
    tb_mac_array.est_last,
    tb_mac_array.sum_last,
    tb_mac_array.sb_rd_en,
    tb_mac_array.array_quiet
  };

  always @(posedge tb_mac_array.clk) begin
    if (tb_mac_array.rst_n === 1'b1) begin
      checked = checked + 1;
      if ((^control === 1'bx) || (^tb_mac_array.est_valid === 1'bx) ||
          (^tb_mac_array.sum_valid === 1'bx)) begin
        unknown = unknown + 1;
        if (unknown <= 10) begin
          $display("FAIL: unknown control output at %0t: %b %b %b", $time, control,
                   tb_mac_array.est_valid, tb_mac_array.sum_valid);
        end
      end
    end
  end

  final begin
    $display("gate: control outputs checked on %0d cycles out of reset, %0d unknown", checked,
             unknown);
  end

endmodule
