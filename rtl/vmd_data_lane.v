// Sample data lane

`include "vmd_defs.vh"

module vmd_data_lane (
    input  wire          clk,
    input  wire          rst_n,
    // Whitening weights, UQ1.16, job slot s and antenna a at [(64 s + a) 17 +: 17]
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [3263:0] lane_weights,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pops from the array
    input  wire          lane_pop,
    input  wire [   2:0] lane_pop_tag,
    // Sample buffer read port
    output wire          sb_rd_en,
    input  wire [ 511:0] sb_rd_data,
    input  wire          sb_rd_err,
    // Samples to the array
    output reg           lane_valid,
    output reg  [   2:0] lane_tag,
    output reg  [ 511:0] lane_data
);

  // Pop the sample buffer for every array request
  assign sb_rd_en = lane_pop;

  // Carry the tag across the buffer's read latency
  wire       read_valid;
  wire [2:0] read_tag;

  vmd_array_pipe #(
      .WIDTH(4),
      .DEPTH(`VMD_SB_RD_LATENCY)
  ) u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({lane_pop, lane_pop_tag}),
      .out_data({read_valid, read_tag})
  );

  // Register the beat; per-antenna whitening will sit in this stage
  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else begin
      lane_valid <= read_valid;
    end
  end

  always @(posedge clk) begin
    lane_tag  <= read_tag;
    lane_data <= sb_rd_data;
  end

endmodule
