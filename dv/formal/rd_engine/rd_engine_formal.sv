// Read engine proof harness

`include "vmd_defs.vh"

module rd_engine_formal #(
    parameter BURST_BEATS = 4,
    parameter MAX_OUTSTANDING = 1
) (
    input logic clk,

    // Free environment inputs
    input logic         rst_n_in,
    input logic         flush,
    input logic         abort,
    input logic         abort_flush_next,
    input logic [  2:0] req_valid,
    input logic [ 47:0] req_addr_low,
    input logic [ 47:0] req_len,
    input logic [  5:0] req_slot,
    input logic         arready,
    input logic         rvalid_in,
    input logic [511:0] rdata,
    input logic [  1:0] rresp
);

  localparam BURST_SLOTS = 2 * MAX_OUTSTANDING;
  localparam READ_BEATS = MAX_OUTSTANDING * BURST_BEATS;
  localparam OUT_W = $clog2(BURST_SLOTS + 1);
  localparam BEATS_W = $clog2(READ_BEATS + BURST_BEATS + 1);
  localparam ADDR_LOW_W = 16;
  localparam COUNT_W = 8;
  localparam MAX_PROOF_LEN = 16'd320;

  // Tracked byte: its address, value and response, and the request that reads it.
  // Registers without an initial value that keep their value stand in for anyconst,
  // which read_slang does not honour.
  logic [63:0] tracked_addr;
  logic [ 7:0] tracked_value;
  logic [ 1:0] tracked_resp;
  logic [ 1:0] tracked_stream;
  logic [ 3:0] tracked_number;
  logic [ 5:0] zero_byte;

  always @(posedge clk) begin
    tracked_addr   <= tracked_addr;
    tracked_value  <= tracked_value;
    tracked_resp   <= tracked_resp;
    tracked_stream <= tracked_stream;
    tracked_number <= tracked_number;
    zero_byte      <= zero_byte;
  end

  // Reset in the first cycle only
  logic initial_step = 1'b1;
  always @(posedge clk) initial_step <= 1'b0;
  wire rst_n = !initial_step;

  // Requests sit below 64 KB so that the solver reaches a useful depth; 4 KB crossings and
  // every byte offset stay reachable.
  wire [191:0] req_addr = {
    48'd0,
    req_addr_low[32+:ADDR_LOW_W],
    48'd0,
    req_addr_low[16+:ADDR_LOW_W],
    48'd0,
    req_addr_low[0+:ADDR_LOW_W]
  };
  logic [2:0] req_ready;
  logic arvalid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic rready;
  logic rvalid;
  logic rlast;
  logic [2:0] beat_valid;
  logic [1535:0] beat_data;
  logic [2:0] beat_last;
  logic [2:0] beat_err;
  logic [5:0] beat_slot;
  logic rd_err_valid;
  logic [1:0] rd_err_slot;
  logic [1:0] rd_err_stream;
  logic [1:0] rd_err_resp;
  logic [63:0] rd_err_addr;
  logic rd_quiet;

  vmd_rd_engine #(
      .BURST_BEATS    (BURST_BEATS),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .abort          (abort),
      .abort_flush_next(abort_flush_next),
      .arcache        (4'h3),
      .arprot         (3'h0),
      .desc_req_valid (req_valid[0]),
      .desc_req_ready (req_ready[0]),
      .desc_req_addr  (req_addr[63:0]),
      .desc_req_len   (req_len[15:0]),
      .desc_req_slot  (req_slot[1:0]),
      .chan_req_valid (req_valid[1]),
      .chan_req_ready (req_ready[1]),
      .chan_req_addr  (req_addr[127:64]),
      .chan_req_len   (req_len[31:16]),
      .chan_req_slot  (req_slot[3:2]),
      .data_req_valid (req_valid[2]),
      .data_req_ready (req_ready[2]),
      .data_req_addr  (req_addr[191:128]),
      .data_req_len   (req_len[47:32]),
      .data_req_slot  (req_slot[5:4]),
      .m_axi_arid     (),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (4'd0),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .desc_beat_valid(beat_valid[0]),
      .desc_beat_data (beat_data[511:0]),
      .desc_beat_last (beat_last[0]),
      .desc_beat_err  (beat_err[0]),
      .desc_beat_slot (beat_slot[1:0]),
      .chan_beat_valid(beat_valid[1]),
      .chan_beat_data (beat_data[1023:512]),
      .chan_beat_last (beat_last[1]),
      .chan_beat_err  (beat_err[1]),
      .chan_beat_slot (beat_slot[3:2]),
      .data_beat_valid(beat_valid[2]),
      .data_beat_data (beat_data[1535:1024]),
      .data_beat_last (beat_last[2]),
      .data_beat_err  (beat_err[2]),
      .data_beat_slot (beat_slot[5:4]),
      .rd_err_valid   (rd_err_valid),
      .rd_err_slot    (rd_err_slot),
      .rd_err_stream  (rd_err_stream),
      .rd_err_resp    (rd_err_resp),
      .rd_err_addr    (rd_err_addr),
      .rd_quiet       (rd_quiet)
  );

  logic                          aborted = 1'b0;

  // Memory side: in-order bursts, free data except at the tracked byte
  logic [BURST_SLOTS*58-1:0] slave_addr;
  logic [ BURST_SLOTS*8-1:0] slave_len;
  logic [             OUT_W-1:0] slave_count = '0;
  logic [                   7:0] slave_beat = '0;

  wire                           ar_take = rst_n && arvalid && arready;
  assign rvalid = rvalid_in && (slave_count != 0);
  wire r_take = rst_n && rvalid && rready;
  assign rlast = (slave_beat == slave_len[7:0]);
  wire [57:0] r_beat_addr = slave_addr[57:0] + {50'd0, slave_beat};
  wire r_tracked = (r_beat_addr == tracked_addr[63:6]);
  wire retire = r_take && rlast;
  wire [OUT_W-1:0] append_at = slave_count - {{(OUT_W - 1) {1'b0}}, retire};

  always @(posedge clk) begin
    if (r_take) begin
      slave_beat <= rlast ? 8'd0 : slave_beat + 1'b1;
    end
    for (int i = 0; i < BURST_SLOTS; i++) begin
      if (ar_take && append_at == i) begin
        slave_addr[58*i+:58] <= araddr[63:6];
        slave_len[8*i+:8]    <= arlen;
      end else if (retire && i < BURST_SLOTS - 1) begin
        slave_addr[58*i+:58] <= slave_addr[58*(i+1)+:58];
        slave_len[8*i+:8]    <= slave_len[8*(i+1)+:8];
      end
    end
    slave_count <= slave_count + {{(OUT_W - 1) {1'b0}}, ar_take} - {{(OUT_W - 1) {1'b0}}, retire};
  end

`ifdef DATA_CHECKS
  always @* begin
    if (rvalid && r_tracked) begin
      assume (rdata[8*tracked_addr[5:0]+:8] == tracked_value);
      assume (rresp == tracked_resp);
    end
  end
`endif

  // Abort or flush as announced a cycle ahead
  logic announced = 1'b0;
  always @(posedge clk) announced <= abort_flush_next;

  // Environment rules
  always @* begin
    if (rst_n) assume ((abort || flush) == announced);
    if (!rd_quiet) assume (!flush);
    if (aborted && !flush) assume (abort);
    assume (tracked_stream != 2'd3);
    for (int s = 0; s < 3; s++) begin
      if (req_valid[s]) assume (req_len[16*s+:16] != 16'd0);

      // Keep requests short for the same reason
      if (req_valid[s]) assume (req_len[16*s+:16] <= MAX_PROOF_LEN);
    end
  end

  // Requests and beats counted per stream since the last flush
  logic [3*COUNT_W-1:0] accepted = '0;
  logic [3*COUNT_W-1:0] owed = '0;
  logic [3*COUNT_W-1:0] delivered = '0;
  logic [      OUT_W:0] outstanding = '0;
  logic [    BEATS_W-1:0] beats_in_flight = '0;

  logic                 tracked_valid = 1'b0;
  logic [  COUNT_W-1:0] tracked_start;
  logic [  COUNT_W-1:0] tracked_beats;
  logic [         15:0] tracked_offset;
  logic [          5:0] tracked_tail;
  logic [          1:0] tracked_slot;

  wire  [          2:0] take = req_valid & req_ready & {3{rst_n}};
  wire  [3*COUNT_W-1:0] req_beats;
  wire  [          2:0] take_tracked;

  generate
    for (genvar s = 0; s < 3; s++) begin : g_stream
      wire [16:0] rounded = {1'b0, req_len[16*s+:16]} + 17'd63;
      assign req_beats[COUNT_W*s+:COUNT_W] = rounded[6+:COUNT_W];
      assign take_tracked[s] = take[s] && (tracked_stream == s) && !tracked_valid &&
          (accepted[COUNT_W*s+:COUNT_W] == {4'd0, tracked_number});

      always @(posedge clk) begin
        if (flush) begin
          accepted[COUNT_W*s+:COUNT_W]  <= '0;
          owed[COUNT_W*s+:COUNT_W]      <= '0;
          delivered[COUNT_W*s+:COUNT_W] <= '0;
        end else if (rst_n) begin
          if (take[s]) begin
            accepted[COUNT_W*s+:COUNT_W] <= accepted[COUNT_W*s+:COUNT_W] + 1'b1;
            owed[COUNT_W*s+:COUNT_W] <= owed[COUNT_W*s+:COUNT_W] + req_beats[COUNT_W*s+:COUNT_W];
          end
          if (beat_valid[s]) delivered[COUNT_W*s+:COUNT_W] <= delivered[COUNT_W*s+:COUNT_W] + 1'b1;
        end
      end

`ifdef DATA_CHECKS
      // The tracked byte lies inside the tracked request
      always @* begin
        if (take_tracked[s])
          assume (tracked_addr - req_addr[64*s+:64] < {48'd0, req_len[16*s+:16]});
      end
`endif
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      outstanding <= outstanding + {{OUT_W{1'b0}}, ar_take} - {{OUT_W{1'b0}}, retire};
      beats_in_flight <= beats_in_flight + (ar_take ? BEATS_W'(arlen) + 1'b1 : '0) -
          {{(BEATS_W - 1) {1'b0}}, r_take};
    end
    if (flush) begin
      aborted <= 1'b0;
      tracked_valid <= 1'b0;
    end else if (rst_n) begin
      if (abort) aborted <= 1'b1;
      if (|take_tracked) begin
        tracked_valid  <= 1'b1;
        tracked_start  <= owed[COUNT_W*tracked_stream+:COUNT_W];
        tracked_beats  <= req_beats[COUNT_W*tracked_stream+:COUNT_W];
        tracked_offset <= 16'(tracked_addr - req_addr[64*tracked_stream+:64]);
        tracked_tail   <= req_len[16*tracked_stream+:6];
        tracked_slot   <= req_slot[2*tracked_stream+:2];
      end
    end
  end

  // Properties
  wire [COUNT_W-1:0] position = delivered[COUNT_W*tracked_stream+:COUNT_W];
  wire [COUNT_W-1:0] tracked_end = tracked_start + tracked_beats - 1'b1;
  wire in_tracked = tracked_valid && position >= tracked_start && position <= tracked_end;
  wire [511:0] tracked_data = beat_data[512*tracked_stream+:512];

  always @(posedge clk) begin
    if (rst_n && !initial_step) begin
      // Outstanding beats and bursts stay within their limits
      assert (beats_in_flight <= READ_BEATS);
      assert (outstanding <= BURST_SLOTS);
      assert (slave_count == outstanding);

`ifndef BOUND_ONLY
      for (int s = 0; s < 3; s++) begin
        // No beat without a request behind it
        if (beat_valid[s]) assert (delivered[COUNT_W*s+:COUNT_W] < owed[COUNT_W*s+:COUNT_W]);

        // Quiet without an abort means every requested beat was delivered
        if (rd_quiet && !aborted && !abort)
          assert (delivered[COUNT_W*s+:COUNT_W] == owed[COUNT_W*s+:COUNT_W]);
      end

      if (beat_valid[tracked_stream] && in_tracked) begin
        // Each beat of the tracked request in its place, with its slot and last flag
        assert (beat_slot[2*tracked_stream+:2] == tracked_slot);
        assert (beat_last[tracked_stream] == (position == tracked_end));

`ifdef DATA_CHECKS

        // The error flag of the beat holding the tracked byte
        if (position == tracked_start + tracked_offset[15:6] && tracked_resp[1])
          assert (beat_err[tracked_stream]);

        // The tracked byte in its place
        if (position == tracked_start + tracked_offset[15:6])
          assert (tracked_data[8*tracked_offset[5:0]+:8] == tracked_value);

        // Bytes past the end of the request are zero
        if (position == tracked_end && tracked_tail != 6'd0 && zero_byte >= tracked_tail)
          assert (tracked_data[8*zero_byte+:8] == 8'd0);
`endif
      end

`endif
    end
  end

  // Reachability of the checked situations within the proof depth
  always @(posedge clk) begin
    if (rst_n && !initial_step) begin
      cover (outstanding == BURST_SLOTS);
      cover (beats_in_flight == READ_BEATS);
      cover (beat_valid[tracked_stream] && in_tracked && position == tracked_end &&
             tracked_beats >= 2);
      cover (rd_quiet && aborted);
`ifdef DATA_CHECKS
      cover (beat_valid[tracked_stream] && in_tracked &&
             position == tracked_start + tracked_offset[15:6]);
`endif
    end
  end

  wire unused = &{1'b0, rst_n_in, rd_err_valid, rd_err_slot, rd_err_stream, rd_err_resp,
                  rd_err_addr};

endmodule
