// AXI4-Lite master tasks for the unit testbenches
//
// The including module declares clk and the s_axil_* master-side signals.
// Inputs change only at the falling edge, and handshakes are judged a
// little after it, so nothing races the rising edge.

task automatic axil_idle();
  s_axil_awvalid = 1'b0;
  s_axil_wvalid  = 1'b0;
  s_axil_bready  = 1'b0;
  s_axil_arvalid = 1'b0;
  s_axil_rready  = 1'b0;
  s_axil_awprot  = 3'd0;
  s_axil_arprot  = 3'd0;
endtask

// Write one register; returns the response
task automatic axil_write(input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [1:0] resp);
  bit aw_done;
  bit w_done;
  bit aw_hs;
  bit w_hs;
  bit b_hs;
  aw_done = 0;
  w_done  = 0;
  @(negedge clk);
  s_axil_awaddr  = address;
  s_axil_awvalid = 1'b1;
  s_axil_wdata   = data;
  s_axil_wstrb   = strobe;
  s_axil_wvalid  = 1'b1;
  s_axil_bready  = 1'b1;
  do begin
    #0.1;
    aw_hs = s_axil_awvalid && s_axil_awready;
    w_hs  = s_axil_wvalid && s_axil_wready;
    @(negedge clk);
    if (aw_hs) begin
      aw_done = 1;
      s_axil_awvalid = 1'b0;
    end
    if (w_hs) begin
      w_done = 1;
      s_axil_wvalid = 1'b0;
    end
  end while (!(aw_done && w_done));
  do begin
    #0.1;
    b_hs = s_axil_bvalid;
    resp = s_axil_bresp;
    @(negedge clk);
  end while (!b_hs);
  s_axil_bready = 1'b0;
endtask

// Read one register; returns data and response
task automatic axil_read(input logic [11:0] address, output logic [31:0] data,
                         output logic [1:0] resp);
  bit ar_hs;
  bit r_hs;
  @(negedge clk);
  s_axil_araddr  = address;
  s_axil_arvalid = 1'b1;
  s_axil_rready  = 1'b1;
  do begin
    #0.1;
    ar_hs = s_axil_arready;
    @(negedge clk);
  end while (!ar_hs);
  s_axil_arvalid = 1'b0;
  do begin
    #0.1;
    r_hs = s_axil_rvalid;
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
  end while (!r_hs);
  s_axil_rready = 1'b0;
endtask
