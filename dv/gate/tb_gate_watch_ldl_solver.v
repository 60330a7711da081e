// Unknown-value watch of the solver testbench

`timescale 1ns / 1ps

module tb_gate_watch_ldl_solver;

  wire [31:0] checked;
  wire [31:0] unknown;

  // Watch the solver's handshake, valid and status outputs
  tb_gate_watch #(
      .WIDTH(4)
  ) u_watch (
      .clk(tb_ldl_solver.clk),
      .rst_n(tb_ldl_solver.rst_n),
      .watched({
        tb_ldl_solver.solve_ready,
        tb_ldl_solver.solve_done_valid,
        tb_ldl_solver.item_valid,
        tb_ldl_solver.solver_quiet
      }),
      .checked(checked),
      .unknown(unknown)
  );

  final begin
    $display("gate: control outputs checked on %0d cycles out of reset, %0d unknown", checked,
             unknown);
  end

endmodule
