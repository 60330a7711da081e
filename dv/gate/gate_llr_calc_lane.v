// LLR lane netlist in demapper lane 0 only

`timescale 1ns / 1ps

module gate_llr_calc_lane;

  // Keep lanes 1 to 7 behavioral, because every netlist lane costs simulation time
  defparam tb_gate_demapper.dut.g_lane[1].calc.GATE = 0;
  defparam tb_gate_demapper.dut.g_lane[2].calc.GATE = 0;
  defparam tb_gate_demapper.dut.g_lane[3].calc.GATE = 0;
  defparam tb_gate_demapper.dut.g_lane[4].calc.GATE = 0;
  defparam tb_gate_demapper.dut.g_lane[5].calc.GATE = 0;
  defparam tb_gate_demapper.dut.g_lane[6].calc.GATE = 0;
  defparam tb_gate_demapper.dut.g_lane[7].calc.GATE = 0;

endmodule
