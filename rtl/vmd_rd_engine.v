// AXI4 read engine

`include "vmd_defs.vh"

module vmd_rd_engine #(
    parameter BURST_BEATS = 16,
    parameter MAX_OUTSTANDING = 32
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire abort,
    input wire abort_flush_next,

    input wire [3:0] arcache,
    input wire [2:0] arprot,

    // Descriptor requests
    input  wire                       desc_req_valid,
    output wire                       desc_req_ready,
    input  wire [`VMD_AXI_ADDR_W-1:0] desc_req_addr,
    input  wire [ `VMD_REQ_LEN_W-1:0] desc_req_len,
    input  wire [    `VMD_SLOT_W-1:0] desc_req_slot,

    // Channel requests
    input  wire                       chan_req_valid,
    output wire                       chan_req_ready,
    input  wire [`VMD_AXI_ADDR_W-1:0] chan_req_addr,
    input  wire [ `VMD_REQ_LEN_W-1:0] chan_req_len,
    input  wire [    `VMD_SLOT_W-1:0] chan_req_slot,

    // Data requests
    input  wire                       data_req_valid,
    output wire                       data_req_ready,
    input  wire [`VMD_AXI_ADDR_W-1:0] data_req_addr,
    input  wire [ `VMD_REQ_LEN_W-1:0] data_req_len,
    input  wire [    `VMD_SLOT_W-1:0] data_req_slot,

    // AXI4 read address
    output wire [  `VMD_AXI_ID_W-1:0] m_axi_arid,
    output wire [`VMD_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [ `VMD_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arlock,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,

    // AXI4 read data
    input  wire [  `VMD_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`VMD_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // Descriptor beats
    output wire                       desc_beat_valid,
    output wire [`VMD_AXI_DATA_W-1:0] desc_beat_data,
    output wire                       desc_beat_last,
    output wire                       desc_beat_err,
    output wire [    `VMD_SLOT_W-1:0] desc_beat_slot,

    // Channel beats
    output wire                       chan_beat_valid,
    output wire [`VMD_AXI_DATA_W-1:0] chan_beat_data,
    output wire                       chan_beat_last,
    output wire                       chan_beat_err,
    output wire [    `VMD_SLOT_W-1:0] chan_beat_slot,

    // Data beats
    output wire                       data_beat_valid,
    output wire [`VMD_AXI_DATA_W-1:0] data_beat_data,
    output wire                       data_beat_last,
    output wire                       data_beat_err,
    output wire [    `VMD_SLOT_W-1:0] data_beat_slot,

    // Read errors
    output wire                       rd_err_valid,
    output wire [    `VMD_SLOT_W-1:0] rd_err_slot,
    output wire [  `VMD_STREAM_W-1:0] rd_err_stream,
    output wire [                1:0] rd_err_resp,
    output wire [`VMD_AXI_ADDR_W-1:0] rd_err_addr,

    output wire rd_quiet
);

  localparam STREAMS = 3;
  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam BYTES = `VMD_BEAT_BYTES;
  localparam OFFSET_W = `VMD_BEAT_SHIFT;
  localparam BEAT_ADDR_W = `VMD_AXI_ADDR_W - `VMD_BEAT_SHIFT;
  localparam PAGE_BEAT_W = `VMD_AXI_BOUNDARY_SHIFT - `VMD_BEAT_SHIFT;
  localparam BURST_W = $clog2(BURST_BEATS + 1);
  localparam INDEX_W = (BURST_BEATS > 1) ? $clog2(BURST_BEATS) : 1;
  localparam AR_W = BEAT_ADDR_W + `VMD_AXI_LEN_W + 4 + 3;
  localparam BURST_ENTRY_W = `VMD_STREAM_W + `VMD_SLOT_W + INDEX_W + BEAT_ADDR_W + OFFSET_W + 1 + OFFSET_W + 2;
  localparam ENTRY_ADDR_LSB = 2 + OFFSET_W + 1 + OFFSET_W;
  localparam ENTRY_BEATS_LSB = ENTRY_ADDR_LSB + BEAT_ADDR_W;

  // Bound reads in flight by beats, the budget of MAX_OUTSTANDING full bursts. Twice as many
  // burst slots let short bursts fill that budget.
  localparam READ_BEATS = MAX_OUTSTANDING * BURST_BEATS;
  localparam BURST_SLOTS = 2 * MAX_OUTSTANDING;
  localparam READ_BEATS_W = $clog2(READ_BEATS + 1);
  localparam [READ_BEATS_W:0] READ_BEATS_LIMIT = READ_BEATS;

  // Hold off read data through reset
  reg rready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg <= 1'b0;
    end else begin
      rready_reg <= 1'b1;
    end
  end

  // Split each stream into bursts
  wire                               drop = flush || abort;

  wire [                STREAMS-1:0] burst_valid;
  wire [                STREAMS-1:0] burst_take;
  wire [    STREAMS*BEAT_ADDR_W-1:0] burst_beat_addr;
  wire [        STREAMS*BURST_W-1:0] burst_beats;
  wire [                STREAMS-1:0] burst_first;
  wire [                STREAMS-1:0] burst_last;
  wire [       STREAMS*OFFSET_W-1:0] burst_offset;
  wire [                STREAMS-1:0] burst_extra;
  wire [       STREAMS*OFFSET_W-1:0] burst_tail_bytes;
  wire [    STREAMS*`VMD_SLOT_W-1:0] burst_slot;
  wire [                STREAMS-1:0] splitter_busy;

  wire [                STREAMS-1:0] req_valid = {data_req_valid, chan_req_valid, desc_req_valid};
  wire [                STREAMS-1:0] req_ready;
  wire [STREAMS*`VMD_AXI_ADDR_W-1:0] req_addr = {data_req_addr, chan_req_addr, desc_req_addr};
  wire [ STREAMS*`VMD_REQ_LEN_W-1:0] req_len = {data_req_len, chan_req_len, desc_req_len};
  wire [    STREAMS*`VMD_SLOT_W-1:0] req_slot = {data_req_slot, chan_req_slot, desc_req_slot};

  assign desc_req_ready = req_ready[`VMD_STREAM_DESC];
  assign chan_req_ready = req_ready[`VMD_STREAM_CHAN];
  assign data_req_ready = req_ready[`VMD_STREAM_DATA];

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_splitter
      vmd_rd_splitter #(
          .BURST_BEATS(BURST_BEATS)
      ) u_splitter (
          .clk             (clk),
          .rst_n           (rst_n),
          .drop            (drop),
          .drop_next       (abort_flush_next),
          .req_valid       (req_valid[stream]),
          .req_ready       (req_ready[stream]),
          .req_addr        (req_addr[stream*`VMD_AXI_ADDR_W+:`VMD_AXI_ADDR_W]),
          .req_len         (req_len[stream*`VMD_REQ_LEN_W+:`VMD_REQ_LEN_W]),
          .req_slot        (req_slot[stream*`VMD_SLOT_W+:`VMD_SLOT_W]),
          .burst_valid     (burst_valid[stream]),
          .burst_take      (burst_take[stream]),
          .burst_beat_addr (burst_beat_addr[stream*BEAT_ADDR_W+:BEAT_ADDR_W]),
          .burst_beats     (burst_beats[stream*BURST_W+:BURST_W]),
          .burst_first     (burst_first[stream]),
          .burst_last      (burst_last[stream]),
          .burst_offset    (burst_offset[stream*OFFSET_W+:OFFSET_W]),
          .burst_extra     (burst_extra[stream]),
          .burst_tail_bytes(burst_tail_bytes[stream*OFFSET_W+:OFFSET_W]),
          .burst_slot      (burst_slot[stream*`VMD_SLOT_W+:`VMD_SLOT_W]),
          .busy            (splitter_busy[stream])
      );
    end
  endgenerate

  // Grant the descriptor stream, then channel, then data
  wire ar_fifo_in_ready;
  wire burst_fifo_in_ready;
  reg [READ_BEATS_W-1:0] beats_in_flight_reg;
  wire [STREAMS-1:0] stream_room;
  wire beat_room;
  wire issue = (|burst_valid) && ar_fifo_in_ready && burst_fifo_in_ready && beat_room && !drop;

  wire [STREAMS-1:0] grant;
  assign grant[`VMD_STREAM_DESC] = burst_valid[`VMD_STREAM_DESC];
  assign grant[`VMD_STREAM_CHAN] = burst_valid[`VMD_STREAM_CHAN] && !burst_valid[`VMD_STREAM_DESC];
  assign grant[`VMD_STREAM_DATA] = burst_valid[`VMD_STREAM_DATA] && !burst_valid[`VMD_STREAM_DESC] &&
      !burst_valid[`VMD_STREAM_CHAN];
  assign burst_take = grant & {STREAMS{issue}};

  // Check each stream's next burst against the beat budget, in parallel from registers
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_room
      wire [READ_BEATS_W:0] beats_after = {1'b0, beats_in_flight_reg} +
          {{(READ_BEATS_W + 1 - BURST_W) {1'b0}}, burst_beats[stream*BURST_W+:BURST_W]};
      assign stream_room[stream] = (beats_after <= READ_BEATS_LIMIT);
    end
  endgenerate

  assign beat_room = |(grant & stream_room);

  // Select the granted burst
  wire    [STREAMS*BURST_ENTRY_W-1:0] candidate;
  reg     [        BURST_ENTRY_W-1:0] issue_entry;
  integer                             select;

  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_candidate
      // A full burst wraps to zero in the low bits, so the low bits alone give the length
      wire [INDEX_W-1:0] beats_minus_one = burst_beats[stream*BURST_W+:INDEX_W] - 1'b1;
      wire [`VMD_STREAM_W-1:0] stream_code = stream;

      assign candidate[stream*BURST_ENTRY_W+:BURST_ENTRY_W] = {
        stream_code,
        burst_slot[stream*`VMD_SLOT_W+:`VMD_SLOT_W],
        beats_minus_one,
        burst_beat_addr[stream*BEAT_ADDR_W+:BEAT_ADDR_W],
        burst_offset[stream*OFFSET_W+:OFFSET_W],
        burst_extra[stream],
        burst_tail_bytes[stream*OFFSET_W+:OFFSET_W],
        burst_first[stream],
        burst_last[stream]
      };
    end
  endgenerate

  always @* begin
    issue_entry = {BURST_ENTRY_W{1'b0}};
    for (select = 0; select < STREAMS; select = select + 1) begin
      issue_entry = issue_entry |
          (candidate[select*BURST_ENTRY_W+:BURST_ENTRY_W] & {BURST_ENTRY_W{grant[select]}});
    end
  end

  wire [INDEX_W-1:0] issue_beats_minus_one = issue_entry[ENTRY_BEATS_LSB+:INDEX_W];
  wire [BEAT_ADDR_W-1:0] issue_beat_addr = issue_entry[ENTRY_ADDR_LSB+:BEAT_ADDR_W];
  wire [`VMD_AXI_LEN_W-1:0] issue_len = {
    {(`VMD_AXI_LEN_W - INDEX_W) {1'b0}}, issue_beats_minus_one
  };

  // Queue the AR channel
  wire [AR_W-1:0] ar_out_data;
  wire [1:0] ar_count;

  vmd_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (issue),
      .in_ready (ar_fifo_in_ready),
      .in_data  ({issue_beat_addr, issue_len, arcache, arprot}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out_data),
      .count    (ar_count)
  );

  wire [BEAT_ADDR_W-1:0] ar_beat_addr;
  assign {ar_beat_addr, m_axi_arlen, m_axi_arcache, m_axi_arprot} = ar_out_data;
  assign m_axi_araddr = {ar_beat_addr, {OFFSET_W{1'b0}}};
  assign m_axi_arid = {`VMD_AXI_ID_W{1'b0}};
  assign m_axi_arsize = `VMD_AXI_SIZE_BEAT;
  assign m_axi_arburst = `VMD_AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;

  // Track issued bursts until their last beat returns
  wire burst_head_valid;
  wire burst_head_ready;
  wire [BURST_ENTRY_W-1:0] burst_head;
  wire [$clog2(BURST_SLOTS+1)-1:0] outstanding;

  vmd_fifo #(
      .WIDTH(BURST_ENTRY_W),
      .DEPTH(BURST_SLOTS)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (issue),
      .in_ready (burst_fifo_in_ready),
      .in_data  (issue_entry),
      .out_valid(burst_head_valid),
      .out_ready(burst_head_ready),
      .out_data (burst_head),
      .count    (outstanding)
  );

  wire [`VMD_STREAM_W-1:0] head_stream;
  wire [  `VMD_SLOT_W-1:0] head_slot;
  wire [      INDEX_W-1:0] head_beats_minus_one;
  wire [  BEAT_ADDR_W-1:0] head_beat_addr;
  wire [     OFFSET_W-1:0] head_offset;
  wire                     head_extra;
  wire [     OFFSET_W-1:0] head_tail_bytes;
  wire                     head_first;
  wire                     head_last;

  assign {head_stream, head_slot, head_beats_minus_one, head_beat_addr, head_offset, head_extra,
          head_tail_bytes, head_first, head_last} = burst_head;

  // Count beats within the burst at the head
  reg  [INDEX_W-1:0] beat_index_reg;
  wire               r_take = m_axi_rvalid && rready_reg;
  wire               burst_end = (beat_index_reg == head_beats_minus_one);

  assign m_axi_rready = rready_reg;
  assign burst_head_ready = r_take && burst_end;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_index_reg <= {INDEX_W{1'b0}};
    end else if (r_take) begin
      beat_index_reg <= burst_end ? {INDEX_W{1'b0}} : beat_index_reg + 1'b1;
    end
  end

  // Count beats issued and not yet returned
  wire [READ_BEATS_W-1:0] issue_beats_less = {
    {(READ_BEATS_W - INDEX_W) {1'b0}}, issue_beats_minus_one
  };
  wire [READ_BEATS_W-1:0] issue_beats = issue_beats_less + 1'b1;
  wire [READ_BEATS_W-1:0] beats_added = issue ? issue_beats : {READ_BEATS_W{1'b0}};
  wire [READ_BEATS_W-1:0] beats_returned = {{(READ_BEATS_W - 1) {1'b0}}, r_take};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beats_in_flight_reg <= {READ_BEATS_W{1'b0}};
    end else begin
      beats_in_flight_reg <= beats_in_flight_reg + beats_added - beats_returned;
    end
  end

  // Stage 1: capture the beat and its request context
  reg r1_valid_reg;
  reg [DATA_W-1:0] r1_data_reg;
  reg [1:0] r1_resp_reg;
  reg [`VMD_STREAM_W-1:0] r1_stream_reg;
  reg [`VMD_SLOT_W-1:0] r1_slot_reg;
  reg [OFFSET_W-1:0] r1_offset_reg;
  reg r1_extra_reg;
  reg [OFFSET_W-1:0] r1_tail_bytes_reg;
  reg r1_first_reg;
  reg r1_last_reg;
  reg [BEAT_ADDR_W-1:0] r1_beat_addr_reg;

  wire [PAGE_BEAT_W-1:0] head_page_beat = head_beat_addr[PAGE_BEAT_W-1:0];
  wire [PAGE_BEAT_W-1:0] beat_in_page = head_page_beat + {{(PAGE_BEAT_W - INDEX_W) {1'b0}}, beat_index_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= r_take;
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r1_data_reg       <= m_axi_rdata;
      r1_resp_reg       <= m_axi_rresp;
      r1_stream_reg     <= head_stream;
      r1_slot_reg       <= head_slot;
      r1_offset_reg     <= head_offset;
      r1_extra_reg      <= head_extra;
      r1_tail_bytes_reg <= head_tail_bytes;
      r1_first_reg      <= head_first && (beat_index_reg == {INDEX_W{1'b0}});
      r1_last_reg       <= head_last && burst_end;
      r1_beat_addr_reg  <= {head_beat_addr[BEAT_ADDR_W-1:PAGE_BEAT_W], beat_in_page};
    end
  end

  // Stage 2: rotate the beat by the request offset and build byte masks
  reg r2_valid_reg;
  reg [DATA_W-1:0] r2_rotated_reg;
  reg [BYTES-1:0] r2_low_mask_reg;
  reg [BYTES-1:0] r2_len_mask_reg;
  reg r2_err_reg;
  reg [`VMD_STREAM_W-1:0] r2_stream_reg;
  reg [`VMD_SLOT_W-1:0] r2_slot_reg;
  reg r2_first_reg;
  reg r2_last_reg;
  reg r2_shifted_reg;
  reg r2_extra_reg;

  wire [2*DATA_W-1:0] doubled = {r1_data_reg, r1_data_reg};
  wire [2*DATA_W-1:0] rotated = doubled >> {r1_offset_reg, 3'b000};
  wire [BYTES-1:0] low_mask = {BYTES{1'b1}} >> r1_offset_reg;
  wire [   BYTES-1:0] len_mask = (r1_tail_bytes_reg == {OFFSET_W{1'b0}}) ? {BYTES{1'b1}} :
      ~({BYTES{1'b1}} << r1_tail_bytes_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_rotated_reg  <= rotated[DATA_W-1:0];
      r2_low_mask_reg <= low_mask;
      r2_len_mask_reg <= len_mask;
      r2_err_reg      <= r1_resp_reg[1];
      r2_stream_reg   <= r1_stream_reg;
      r2_slot_reg     <= r1_slot_reg;
      r2_first_reg    <= r1_first_reg;
      r2_last_reg     <= r1_last_reg;
      r2_shifted_reg  <= (r1_offset_reg != {OFFSET_W{1'b0}});
      r2_extra_reg    <= r1_extra_reg;
    end
  end

  // Report failing beats
  reg                       err_valid_reg;
  reg [    `VMD_SLOT_W-1:0] err_slot_reg;
  reg [  `VMD_STREAM_W-1:0] err_stream_reg;
  reg [                1:0] err_resp_reg;
  reg [`VMD_AXI_ADDR_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= r1_valid_reg && r1_resp_reg[1];
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg && r1_resp_reg[1]) begin
      err_slot_reg   <= r1_slot_reg;
      err_stream_reg <= r1_stream_reg;
      err_resp_reg   <= r1_resp_reg;
      err_addr_reg   <= {r1_beat_addr_reg, {OFFSET_W{1'b0}}};
    end
  end

  assign rd_err_valid  = err_valid_reg;
  assign rd_err_slot   = err_slot_reg;
  assign rd_err_stream = err_stream_reg;
  assign rd_err_resp   = err_resp_reg;
  assign rd_err_addr   = err_addr_reg;

  // Stage 3: realign into request beats, one realigner per stream
  wire [            STREAMS-1:0] out_valid;
  wire [     STREAMS*DATA_W-1:0] out_data;
  wire [            STREAMS-1:0] out_last;
  wire [            STREAMS-1:0] out_err;
  wire [STREAMS*`VMD_SLOT_W-1:0] out_slot;
  wire [            STREAMS-1:0] realign_idle;

  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_realign
      vmd_rd_realign u_realign (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (flush),
          .in_valid   (r2_valid_reg && (r2_stream_reg == stream)),
          .in_rotated (r2_rotated_reg),
          .in_low_mask(r2_low_mask_reg),
          .in_len_mask(r2_len_mask_reg),
          .in_err     (r2_err_reg),
          .in_first   (r2_first_reg),
          .in_last    (r2_last_reg),
          .in_shifted (r2_shifted_reg),
          .in_extra   (r2_extra_reg),
          .in_slot    (r2_slot_reg),
          .out_valid  (out_valid[stream]),
          .out_data   (out_data[stream*DATA_W+:DATA_W]),
          .out_last   (out_last[stream]),
          .out_err    (out_err[stream]),
          .out_slot   (out_slot[stream*`VMD_SLOT_W+:`VMD_SLOT_W]),
          .idle       (realign_idle[stream])
      );
    end
  endgenerate

  assign desc_beat_valid = out_valid[`VMD_STREAM_DESC];
  assign desc_beat_data = out_data[`VMD_STREAM_DESC*DATA_W+:DATA_W];
  assign desc_beat_last = out_last[`VMD_STREAM_DESC];
  assign desc_beat_err = out_err[`VMD_STREAM_DESC];
  assign desc_beat_slot = out_slot[`VMD_STREAM_DESC*`VMD_SLOT_W+:`VMD_SLOT_W];

  assign chan_beat_valid = out_valid[`VMD_STREAM_CHAN];
  assign chan_beat_data = out_data[`VMD_STREAM_CHAN*DATA_W+:DATA_W];
  assign chan_beat_last = out_last[`VMD_STREAM_CHAN];
  assign chan_beat_err = out_err[`VMD_STREAM_CHAN];
  assign chan_beat_slot = out_slot[`VMD_STREAM_CHAN*`VMD_SLOT_W+:`VMD_SLOT_W];

  assign data_beat_valid = out_valid[`VMD_STREAM_DATA];
  assign data_beat_data = out_data[`VMD_STREAM_DATA*DATA_W+:DATA_W];
  assign data_beat_last = out_last[`VMD_STREAM_DATA];
  assign data_beat_err = out_err[`VMD_STREAM_DATA];
  assign data_beat_slot = out_slot[`VMD_STREAM_DATA*`VMD_SLOT_W+:`VMD_SLOT_W];

  // Quiet once nothing is queued, outstanding or in the pipeline
  assign rd_quiet = !(|splitter_busy) && !burst_head_valid && !r1_valid_reg && !r2_valid_reg &&
      (&realign_idle);

  wire unused = &{
    1'b0, m_axi_rid, m_axi_rlast, m_axi_rresp[0], ar_count, outstanding, rotated[2*DATA_W-1:DATA_W]
  };

endmodule
