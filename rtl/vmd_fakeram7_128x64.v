// fakeram7_128x64 macro cell

module vmd_fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

`ifdef VMD_SYNTH
  fakeram7_128x64 u_macro (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`else
  reg [63:0] mem[0:127];
  reg [63:0] rd_out_reg;

  // Write, or read with one cycle of latency
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out_reg <= mem[addr_in];
    end
  end

  assign rd_out = rd_out_reg;
`endif

endmodule
