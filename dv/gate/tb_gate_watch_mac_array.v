// Unknown-value watch of the MAC array testbench

`timescale 1ns / 1ps

module tb_gate_watch_mac_array;

  wire [31:0] checked;
  wire [31:0] unknown;

  // Watch the array's handshake, valid and status outputs
  tb_gate_watch #(
      .WIDTH(44)
  ) u_watch (
      .clk(tb_mac_array.clk),
      .rst_n(tb_mac_array.rst_n),
      .watched({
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
        tb_mac_array.array_quiet,
        tb_mac_array.est_valid,
        tb_mac_array.sum_valid
      }),
      .checked(checked),
      .unknown(unknown)
  );

  final begin
    $display("gate: control outputs checked on %0d cycles out of reset, %0d unknown", checked,
             unknown);
  end

endmodule
