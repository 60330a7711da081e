// fakeram7_64x256 macro cell

module vmd_fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

`ifdef VMD_SYNTH
  fakeram7_64x256 u_macro (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
`else
  reg [255:0] mem[0:63];
  reg [255:0] rd_out_reg;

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
