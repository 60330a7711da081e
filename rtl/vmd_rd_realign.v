// Read beat realigner for one stream

`include "vmd_defs.vh"

module vmd_rd_realign (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Rotated AXI beat of this stream
    input wire                       in_valid,
    input wire [`VMD_AXI_DATA_W-1:0] in_rotated,
    input wire [`VMD_BEAT_BYTES-1:0] in_low_mask,
    input wire [`VMD_BEAT_BYTES-1:0] in_len_mask,
    input wire                       in_err,
    input wire                       in_first,
    input wire                       in_last,
    input wire                       in_shifted,
    input wire                       in_extra,
    input wire [    `VMD_SLOT_W-1:0] in_slot,

    // Delivered beat
    output wire                       out_valid,
    output wire [`VMD_AXI_DATA_W-1:0] out_data,
    output wire                       out_last,
    output wire                       out_err,
    output wire [    `VMD_SLOT_W-1:0] out_slot,

    output wire idle
);

  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam ENTRY_W = DATA_W + 2 + `VMD_SLOT_W;

  // Expand the byte masks to bits
  wire [DATA_W-1:0] low_bits;
  wire [DATA_W-1:0] len_bits;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < `VMD_BEAT_BYTES; byte_index = byte_index + 1) begin : g_mask
      assign low_bits[8*byte_index+:8] = {8{in_low_mask[byte_index]}};
      assign len_bits[8*byte_index+:8] = {8{in_len_mask[byte_index]}};
    end
  endgenerate

  // Previous AXI beat, already moved down
  reg [DATA_W-1:0] hold_reg;
  reg hold_err_reg;

  wire [DATA_W-1:0] single = in_rotated & low_bits;
  wire [DATA_W-1:0] joined = hold_reg | (in_rotated & ~low_bits);

  // Choose the beats this AXI beat completes
  wire joins = in_shifted && !in_first;
  wire holds = in_shifted && !in_last;
  wire tail_split = joins && in_last && !in_extra;
  wire push_first = !(in_shifted && in_first && !in_last);
  wire push_count_one = in_valid && push_first && !tail_split;
  wire push_count_two = in_valid && tail_split;

  wire [DATA_W-1:0] first_data = joins ? (joined & (tail_split || !in_last ? {DATA_W{1'b1}} : len_bits)) :
      (single & (in_last ? len_bits : {DATA_W{1'b1}}));
  wire first_last = in_last && !tail_split;
  wire first_err = in_err || (joins && hold_err_reg);
  wire [ENTRY_W-1:0] first_entry = {first_data, first_last, first_err, in_slot};
  wire [ENTRY_W-1:0] second_entry = {single & len_bits, 1'b1, in_err, in_slot};

  always @(posedge clk) begin
    if (in_valid && holds) begin
      hold_reg <= single;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_err_reg <= 1'b0;
    end else if (in_valid && holds) begin
      hold_err_reg <= in_err;
    end
  end

  // Queue of two beats, the head drives the port. The last AXI beat of an unaligned request
  // can complete two beats at once, which needs at most one entry held. The first AXI beat of
  // that request pushes nothing and leaves room, so the queue never overflows.
  reg               head_valid_reg;
  reg [ENTRY_W-1:0] head_reg;
  reg               next_valid_reg;
  reg [ENTRY_W-1:0] next_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_valid_reg <= 1'b0;
      next_valid_reg <= 1'b0;
    end else if (next_valid_reg) begin
      head_valid_reg <= 1'b1;
      next_valid_reg <= push_count_one || push_count_two;
    end else begin
      head_valid_reg <= push_count_one || push_count_two;
      next_valid_reg <= push_count_two;
    end
  end

  always @(posedge clk) begin
    if (next_valid_reg) begin
      head_reg <= next_reg;
      next_reg <= first_entry;
    end else begin
      head_reg <= first_entry;
      next_reg <= second_entry;
    end
  end

  assign out_valid = head_valid_reg;
  assign {out_data, out_last, out_err, out_slot} = head_reg;
  assign idle = !head_valid_reg && !next_valid_reg;

endmodule
