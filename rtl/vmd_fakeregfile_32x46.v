// fakeregfile_32x46 macro cell

module vmd_fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

`ifdef VMD_SYNTH
  fakeregfile_32x46 u_macro (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );
`else
  reg [45:0] mem[0:31];
  reg [45:0] rdata_out_reg;

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the word as it was before this edge
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out_reg <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_out_reg;
`endif

endmodule
