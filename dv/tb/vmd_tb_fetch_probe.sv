// Scheduler fetch probe

package vmd_tb_probe_pkg;
  logic       fetch_alloc;
  logic [7:0] alloc_ctx;
endpackage

// Copy the scheduler's fetch request into the package, so that the testbench can
// sample it in the same edge as the bus without naming the scheduler's instance
module vmd_tb_fetch_probe #(
    parameter int CTX_W = 1
) (
    input logic             fetch_alloc,
    input logic [CTX_W-1:0] alloc_ctx
);
  always @* begin
    vmd_tb_probe_pkg::fetch_alloc = fetch_alloc;
    vmd_tb_probe_pkg::alloc_ctx   = 8'(alloc_ctx);
  end
endmodule

bind vmd_job_sched vmd_tb_fetch_probe #(
    .CTX_W(CTX_W)
) u_tb_fetch_probe (
    .fetch_alloc(fetch_alloc),
    .alloc_ctx  (u_fetch.alloc_ctx)
);
