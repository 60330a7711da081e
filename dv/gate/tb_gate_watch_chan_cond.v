// Unknown-value watch of the conditioner testbench

`timescale 1ns / 1ps

module tb_gate_watch_chan_cond;

  wire [31:0] checked;
  wire [31:0] unknown;

  // Watch the conditioner's handshake and valid outputs
  tb_gate_watch #(
      .WIDTH(6)
  ) u_watch (
      .clk(tb_chan_cond.clk),
      .rst_n(tb_chan_cond.rst_n),
      .watched({
        tb_chan_cond.hload_ready,
        tb_chan_cond.hload_done_valid,
        tb_chan_cond.block_free_valid,
        tb_chan_cond.h_row_valid,
        tb_chan_cond.sb_rd_en,
        tb_chan_cond.lane_valid
      }),
      .checked(checked),
      .unknown(unknown)
  );

  final begin
    $display("gate: control outputs checked on %0d cycles out of reset, %0d unknown", checked,
             unknown);
  end

endmodule
