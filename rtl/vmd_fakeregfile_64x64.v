// fakeregfile_64x64 macro cell

module vmd_fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

`ifdef VMD_SYNTH
  fakeregfile_64x64 u_macro (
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
  reg [63:0] mem[0:63];
  reg [63:0] rdata_out_reg;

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
