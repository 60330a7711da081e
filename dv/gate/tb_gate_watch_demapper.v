// Unknown-value watch of the demapper testbench

`timescale 1ns / 1ps

module tb_gate_watch_demapper;

  wire [31:0] checked;
  wire [31:0] unknown;

  // Watch the demapper's handshake, valid and status outputs
  tb_gate_watch #(
      .WIDTH(7)
  ) u_watch (
      .clk(tb_gate_demapper.clk),
      .rst_n(tb_gate_demapper.rst_n),
      .watched({
        tb_gate_demapper.grp_ready,
        tb_gate_demapper.item_ready,
        tb_gate_demapper.iter_item_ready,
        tb_gate_demapper.llr_valid,
        tb_gate_demapper.sinr_valid,
        tb_gate_demapper.pivot_valid,
        tb_gate_demapper.dem_quiet
      }),
      .checked(checked),
      .unknown(unknown)
  );

  final begin
    $display("gate: control outputs checked on %0d cycles out of reset, %0d unknown", checked,
             unknown);
  end

endmodule
