// Read request splitter for one stream

`include "vmd_defs.vh"

module vmd_rd_splitter #(
    parameter BURST_BEATS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire drop,
    input wire drop_next,

    // Request port
    input  wire                       req_valid,
    output wire                       req_ready,
    input  wire [`VMD_AXI_ADDR_W-1:0] req_addr,
    input  wire [ `VMD_REQ_LEN_W-1:0] req_len,
    input  wire [    `VMD_SLOT_W-1:0] req_slot,

    // Next burst of the request in hand
    output wire                                       burst_valid,
    input  wire                                       burst_take,
    output wire [`VMD_AXI_ADDR_W-`VMD_BEAT_SHIFT-1:0] burst_beat_addr,
    output wire [        $clog2(BURST_BEATS + 1)-1:0] burst_beats,
    output wire                                       burst_first,
    output wire                                       burst_last,
    output wire [                `VMD_BEAT_SHIFT-1:0] burst_offset,
    output wire                                       burst_extra,
    output wire [                `VMD_BEAT_SHIFT-1:0] burst_tail_bytes,
    output wire [                    `VMD_SLOT_W-1:0] burst_slot,

    output wire busy
);

  localparam BURST_W = $clog2(BURST_BEATS + 1);
  localparam BURST_SHIFT = $clog2(BURST_BEATS);
  localparam OFFSET_W = `VMD_BEAT_SHIFT;
  localparam PAGE_BEAT_W = `VMD_AXI_BOUNDARY_SHIFT - `VMD_BEAT_SHIFT;
  localparam PAGE_W = `VMD_AXI_ADDR_W - `VMD_AXI_BOUNDARY_SHIFT;
  localparam BEATS_W = `VMD_REQ_LEN_W - `VMD_BEAT_SHIFT + 1;
  localparam ENTRY_W = `VMD_SLOT_W + `VMD_AXI_ADDR_W + PAGE_W + BEATS_W + 1 + OFFSET_W;
  localparam [BEATS_W-1:0] MAX_BURST = BURST_BEATS[BEATS_W-1:0];

  // Count the AXI beats a request touches
  wire [`VMD_REQ_LEN_W-1:0] len_minus_one = req_len - 1'b1;
  wire [OFFSET_W:0] offset_sum = {1'b0, req_addr[OFFSET_W-1:0]} + {1'b0, len_minus_one[OFFSET_W-1:0]};
  wire req_extra = offset_sum[OFFSET_W];
  wire [BEATS_W-1:0] req_axi_beats = {1'b0, len_minus_one[`VMD_REQ_LEN_W-1:OFFSET_W]} + 1'b1 + req_extra;

  // Form the following page number before the queue to keep the wide increment off the load path
  wire [PAGE_W-1:0] req_page_next = req_addr[`VMD_AXI_ADDR_W-1:`VMD_AXI_BOUNDARY_SHIFT] + 1'b1;

  // Queue accepted requests
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fifo_out_valid;
  wire fifo_out_ready;
  wire [ENTRY_W-1:0] fifo_out_data;
  wire [1:0] fifo_count;
  reg ready_reg;

  // Register the ready from the queue fill and drop of the next cycle, so that neither the
  // abort level nor the flush pulse reaches the requester through logic
  wire push = req_valid && ready_reg;
  wire [1:0] count_next = drop ? 2'd0 : fifo_count + {1'b0, push} - {1'b0, fifo_out_ready};

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= !drop_next && (count_next != 2'd2);
    end
  end

  assign req_ready = ready_reg;

  vmd_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2)
  ) u_request_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(drop),
      .in_valid(push && !drop),
      .in_ready(fifo_in_ready),
      .in_data({
        req_slot, req_addr, req_page_next, req_axi_beats, req_extra, req_len[OFFSET_W-1:0]
      }),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data),
      .count(fifo_count)
  );

  wire [    `VMD_SLOT_W-1:0] next_slot;
  wire [`VMD_AXI_ADDR_W-1:0] next_addr;
  wire [         PAGE_W-1:0] next_page_next;
  wire [        BEATS_W-1:0] next_axi_beats;
  wire                       next_extra;
  wire [       OFFSET_W-1:0] next_tail_bytes;

  assign {next_slot, next_addr, next_page_next, next_axi_beats, next_extra, next_tail_bytes} = fifo_out_data;

  // Request in hand
  reg active_reg;
  reg [PAGE_W-1:0] page_reg;
  reg [PAGE_W-1:0] page_next_reg;
  reg [PAGE_BEAT_W-1:0] beat_reg;
  reg [BEATS_W-1:0] beats_left_reg;
  reg [BURST_W-1:0] burst_beats_reg;
  reg first_burst_reg;
  reg last_burst_reg;
  reg [OFFSET_W-1:0] offset_reg;
  reg extra_reg;
  reg [OFFSET_W-1:0] tail_bytes_reg;
  reg [`VMD_SLOT_W-1:0] slot_reg;

  wire load = fifo_out_valid && !drop && (!active_reg || (burst_take && last_burst_reg));
  assign fifo_out_ready = load;

  // Send a short request as one burst where it stays inside its 4 KB page. Otherwise size the
  // first burst so that every later one starts on a burst boundary.
  wire [PAGE_BEAT_W-1:0] next_beat = next_addr[`VMD_AXI_BOUNDARY_SHIFT-1:`VMD_BEAT_SHIFT];
  wire [    BEATS_W-1:0] first_room = MAX_BURST - {{(BEATS_W - BURST_SHIFT) {1'b0}}, next_beat[BURST_SHIFT-1:0]};
  wire [PAGE_BEAT_W:0] short_beats = {
    {(PAGE_BEAT_W + 1 - BURST_W) {1'b0}}, next_axi_beats[BURST_W-1:0]
  };
  wire [PAGE_BEAT_W:0] short_end = {1'b0, next_beat} + short_beats;
  wire short_fits = (next_axi_beats <= MAX_BURST) &&
      (!short_end[PAGE_BEAT_W] || (short_end[PAGE_BEAT_W-1:0] == {PAGE_BEAT_W{1'b0}}));
  wire first_is_last = (next_axi_beats <= first_room) || short_fits;
  wire [    BURST_W-1:0] first_beats = first_is_last ? next_axi_beats[BURST_W-1:0] : first_room[BURST_W-1:0];

  // Step past the burst taken
  wire [BEATS_W-1:0] left_after = beats_left_reg - {{(BEATS_W - BURST_W) {1'b0}}, burst_beats_reg};
  wire [  PAGE_BEAT_W:0] beat_sum = {1'b0, beat_reg} + {{(PAGE_BEAT_W + 1 - BURST_W) {1'b0}}, burst_beats_reg};
  wire page_cross = beat_sum[PAGE_BEAT_W];

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
    end else if (burst_take && last_burst_reg) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      page_reg        <= next_addr[`VMD_AXI_ADDR_W-1:`VMD_AXI_BOUNDARY_SHIFT];
      page_next_reg   <= next_page_next;
      beat_reg        <= next_beat;
      beats_left_reg  <= next_axi_beats;
      burst_beats_reg <= first_beats;
      first_burst_reg <= 1'b1;
      last_burst_reg  <= first_is_last;
      offset_reg      <= next_addr[OFFSET_W-1:0];
      extra_reg       <= next_extra;
      tail_bytes_reg  <= next_tail_bytes;
      slot_reg        <= next_slot;
    end else if (burst_take) begin
      beat_reg <= beat_sum[PAGE_BEAT_W-1:0];
      beats_left_reg <= left_after;
      burst_beats_reg <= (left_after > MAX_BURST) ? MAX_BURST[BURST_W-1:0] : left_after[BURST_W-1:0];
      first_burst_reg <= 1'b0;
      last_burst_reg <= (left_after <= MAX_BURST);
      if (page_cross) begin
        page_reg      <= page_next_reg;
        page_next_reg <= page_next_reg + 1'b1;
      end
    end
  end

  assign burst_valid = active_reg;
  assign burst_beat_addr = {page_reg, beat_reg};
  assign burst_beats = burst_beats_reg;
  assign burst_first = first_burst_reg;
  assign burst_last = last_burst_reg;
  assign burst_offset = offset_reg;
  assign burst_extra = extra_reg;
  assign burst_tail_bytes = tail_bytes_reg;
  assign burst_slot = slot_reg;
  assign busy = active_reg || (fifo_count != 2'd0);

endmodule
