// One-port RAM, abstracted for the scheduler proof

module vmd_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // Leave the read data undriven; the scheduler only copies it to job_desc,
  // which the proof does not read
  wire [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
