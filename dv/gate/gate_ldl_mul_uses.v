// Split product netlist in the solver's 33 x 33 uses

`timescale 1ns / 1ps

module gate_ldl_mul_uses;

  // Keep the 30 x 33 MSE product behavioral, because the netlist is 33 x 33
  defparam tb_ldl_solver.dut.u_core.u_diag.u_mul_mse.GATE = 0;

endmodule
