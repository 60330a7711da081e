// Descriptor slot select for the proof

// Map a shift of the three-slot descriptor vector by a whole number of
// descriptors onto a word multiplexer. The solvers would otherwise expand
// each such shift into a barrel shifter of 12,288 bits at every step.
(* techmap_celltype = "$shiftx" *)
module desc_select_shiftx (
    A,
    B,
    Y
);
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  parameter _TECHMAP_CONSTMSK_B_ = 0;
  parameter _TECHMAP_CONSTVAL_B_ = 0;

  localparam WORD = 4096;
  localparam LOW = 12;

  input wire [A_WIDTH-1:0] A;
  input wire [B_WIDTH-1:0] B;
  output wire [Y_WIDTH-1:0] Y;

  // Only shifts by a slot times 4096 of the whole vector qualify. The high
  // bits of the amount are constant zero, so a signed amount is never negative.
  localparam [B_WIDTH-1:0] HIGH_MASK = {B_WIDTH{1'b1}} << (LOW + 2);
  localparam QUALIFIES = (A_WIDTH == 3 * WORD) && (B_WIDTH > LOW + 2) && (Y_WIDTH <= WORD) &&
                         ((_TECHMAP_CONSTMSK_B_ & ((1 << LOW) - 1)) == (1 << LOW) - 1) &&
                         ((_TECHMAP_CONSTVAL_B_ & ((1 << LOW) - 1)) == 0) &&
                         ((_TECHMAP_CONSTMSK_B_ & HIGH_MASK) == HIGH_MASK) &&
                         ((_TECHMAP_CONSTVAL_B_ & HIGH_MASK) == 0);

  generate
    if (QUALIFIES) begin : g_word
      wire [1:0] word = B[LOW+1:LOW];
      assign Y = (word == 2'd0) ? A[0+:Y_WIDTH] :
                 (word == 2'd1) ? A[WORD+:Y_WIDTH] :
                 (word == 2'd2) ? A[2*WORD+:Y_WIDTH] : {Y_WIDTH{1'bx}};
    end else begin : g_other
      wire _TECHMAP_FAIL_ = 1'b1;
    end
  endgenerate
endmodule
