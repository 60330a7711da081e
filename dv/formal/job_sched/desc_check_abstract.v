// Descriptor validation, abstracted for the scheduler proof

`include "vmd_defs.vh"

module vmd_desc_check #(
    parameter [4:0] FEATURES     = 5'b00000,
    parameter       MAX_ANTENNAS = 64
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        beat_valid,
    input  wire [                 2:0] beat_index,
    input  wire [ `VMD_AXI_DATA_W-1:0] beat_data,
    input  wire                        check_start,
    output wire                        check_done,
    output wire [    `VMD_FIELD_W-1:0] check_field
);

  // Keep the latency of the real pipeline; the verdict is left undriven,
  // so setundef -anyseq makes it a free choice in the cycle it is taken
  reg [4:0] stage_valid_reg;
  wire [`VMD_FIELD_W-1:0] verdict;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 5'd0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[3:0], check_start};
    end
  end

  assign check_done  = stage_valid_reg[4];
  assign check_field = verdict;

endmodule
