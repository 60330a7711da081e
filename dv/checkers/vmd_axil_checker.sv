// AXI4-Lite slave checker

module vmd_axil_checker #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32,
    // Writes accepted ahead of their response
    parameter int MAX_WRITES = 2,
    // Reads accepted ahead of their response
    parameter int MAX_READS = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         2:0] awprot,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wvalid,
    input logic                wready,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         2:0] arprot,
    input logic                arvalid,
    input logic                arready,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rvalid,
    input logic                rready
);

  // Count transfers awaiting their response
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;
  // Known at time zero so that the first reset cycle, whose flops are still unknown, is skipped
  logic in_reset = 1'b0;

  always_ff @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(awvalid && awready);
      w_count  <= w_count + int'(wvalid && wready);
      b_count  <= b_count + int'(bvalid && bready);
      ar_count <= ar_count + int'(arvalid && arready);
      r_count  <= r_count + int'(rvalid && rready);
    end
  end

  // Ready and response valid stay low after a reset cycle, including the release cycle
  a_quiet_after_reset :
  assert property (@(posedge clk) in_reset |-> !awready && !wready && !arready && !bvalid &&
                   !rvalid);

  // Valid held until ready, payload stable meanwhile
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awprot));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arprot));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable(bresp));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp));

  // No unknown valid, ready or payload
  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awvalid, wvalid, bready, arvalid, rready, awready, wready, bvalid, arready, rvalid}));
  a_known_aw :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown({awaddr, awprot}));
  a_known_w :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wdata, wstrb}));
  a_known_ar :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown({araddr, arprot}));
  a_known_b : assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown(bresp));
  a_known_r :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rdata, rresp}));

  // A response follows its request, and the slave holds a bounded number
  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> b_count < aw_count && b_count < w_count);
  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> r_count < ar_count);
  a_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_count - b_count <= MAX_WRITES && w_count - b_count <= MAX_WRITES);
  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= MAX_READS);

endmodule
