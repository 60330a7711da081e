// Next data symbol of a mask

`include "vmd_defs.vh"

module vmd_seq_next_symbol (
    input  wire [`VMD_SYMBOLS-1:0] mask,
    input  wire [   `VMD_SYM_W-1:0] symbol,
    input  wire                     from_start,
    output reg  [   `VMD_SYM_W-1:0] next,
    output reg                      found
);

  integer index;

  // Pick the lowest data symbol after the given one
  always @(*) begin
    next  = {`VMD_SYM_W{1'b0}};
    found = 1'b0;
    for (index = `VMD_SYMBOLS - 1; index >= 0; index = index - 1) begin
      if (mask[index] && (from_start || (index > symbol))) begin
        next  = index[`VMD_SYM_W-1:0];
        found = 1'b1;
      end
    end
  end

endmodule
