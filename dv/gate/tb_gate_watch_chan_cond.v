// Unknown-value watch of the conditioner testbench

`timescale 1ns / 1ps

module tb_gate_watch_chan_cond;

  integer checked = 0;
  integer unknown = 0;

  // Check the conditioner's control outputs on every cycle out of reset
  wire [5:0] control = {
    tb_chan_cond.hload_ready,
    tb_chan_cond.hload_done_valid,
    tb_chan_cond.block_free_valid,
    tb_chan_cond.h_row_valid,
    tb_chan_cond.sb_rd_en,
    tb_chan_cond.lane_valid
  };

  always @(posedge tb_chan_cond.clk) begin
    if (tb_chan_cond.rst_n === 1'b1) begin
      checked = checked + 1;
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 10) begin
          $display("FAIL: unknown control output at %0t: %b", $time, control);
        end
      end
    end
  end

  final begin
    $display("gate: control outputs checked on %0d cycles out of reset, %0d unknown", checked,
             unknown);
  end

endmodule
