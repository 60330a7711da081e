// Write response records

`include "vmd_defs.vh"

module vmd_wr_resp #(
    parameter DEPTH = 128,
    parameter UE_BYTES_W = 11
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    // Record of a burst loaded into the AW register
    input  wire                       push,
    input  wire [                1:0] push_kind,
    input  wire [    `VMD_SLOT_W-1:0] push_slot,
    input  wire [`VMD_AXI_ADDR_W-1:0] push_addr,
    input  wire [     UE_BYTES_W-1:0] push_bytes,
    // Oldest record, taken by its response
    input  wire                       pop,
    output wire [                1:0] head_kind,
    output wire [    `VMD_SLOT_W-1:0] head_slot,
    output wire [     UE_BYTES_W-1:0] head_bytes,
    // Address of the record taken in the previous cycle
    output wire [`VMD_AXI_ADDR_W-1:0] pop_addr
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam TAG_W = 2 + `VMD_SLOT_W + UE_BYTES_W;
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_ENTRY = LAST[PTR_W-1:0];

  // Fill and ready of the tag queue, which the caller's burst count already bounds
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         unused_in_ready;
  wire [$clog2(DEPTH + 1)-1:0] unused_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                         head_valid;
  wire [            TAG_W-1:0] head_tag;

  // Keep kind, slot and bytes in flops, because the response uses them in its own cycle
  vmd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      .in_ready (unused_in_ready),
      .in_data  ({push_kind, push_slot, push_bytes}),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_tag),
      .count    (unused_count)
  );

  assign head_kind  = head_tag[TAG_W-1-:2];
  assign head_slot  = head_tag[UE_BYTES_W+:`VMD_SLOT_W];
  assign head_bytes = head_tag[UE_BYTES_W-1:0];

  // Address ring pointers, in step with the tag queue
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
  end

  // Read the head's address in every cycle that holds a record, so the response port does not
  // reach the RAM. A push never lands on the head, because the queue is then empty or full.
  vmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(`VMD_AXI_ADDR_W)
  ) u_addr_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_addr),
      .rd_en  (head_valid),
      .rd_addr(rd_ptr_reg),
      .rd_data(pop_addr)
  );

endmodule
