// AXI4 write master checker

module vmd_axi_wr_checker #(
    parameter int BURST_BEATS = 16,
    parameter int MAX_OUTSTANDING = 32,
    parameter int RING_BEATS = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic [3:0]   awid,
    input logic [63:0]  awaddr,
    input logic [7:0]   awlen,
    input logic [2:0]   awsize,
    input logic [1:0]   awburst,
    input logic         awvalid,
    input logic         awready,
    input logic [511:0] wdata,
    input logic [63:0]  wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,
    input logic [1:0]   bresp,
    input logic         bvalid,
    input logic         bready,
    // Input ports of the engine, closed in reset
    input logic         llr_valid,
    input logic         llr_ready,
    input logic [1:0]   llr_slot,
    input logic         llr_job_end,
    input logic         sinr_valid,
    input logic         sinr_ready,
    input logic [1:0]   sinr_slot,
    input logic         cpl_ready,
    input logic         flush,
    input logic         job_done_valid,
    input logic [1:0]   job_done_slot,
    // Internal queues that must never overflow
    input logic         w_rec_push,
    input logic         w_rec_full,
    input logic         b_rec_push,
    input logic         b_rec_full,
    input logic         cmd_push,
    input logic         cmd_full,
    input logic         group_push,
    input logic         group_full,
    input logic         end_push,
    input logic         end_full,
    input logic         beat_push,
    input logic         beat_full,
    // Staging ring
    input logic         ring_claim,
    input logic [7:0]   ring_used,
    input logic         ring_release,
    input logic [4:0]   release_beats
);

  typedef struct {
    logic [63:0] address;
    int          beats;
  } burst_t;

  burst_t aw_queue[$];
  burst_t w_queue[$];
  int     w_beat = 0;
  logic [63:0] w_first_strobe = '0;
  int     outstanding = 0;
  int     bursts_written = 0;
  int     responses = 0;
  logic   started = 0;

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;

  // Handshake rules
  a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}));
  a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}));
  a_valid_known: assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({awvalid, wvalid, bready}));
  a_aw_known: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> !$isunknown({awid, awaddr, awlen, awsize, awburst}));
  a_w_known: assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> !$isunknown({wdata, wstrb, wlast}));

  // Burst shape
  a_aw_shape: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == 4'd0 && awsize == 3'd6 && awburst == 2'b01 && awlen < BURST_BEATS);
  a_aw_page: assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> ({1'b0, awaddr[11:6]} + awlen[6:0] + 7'd1) <= 7'd64);

  // Closed in reset, from its first edge on, and in the cycle it is released
  logic reset_seen = 0;

  always @(posedge clk) reset_seen <= !rst_n;

  a_reset_valid: assert property (@(posedge clk)
      reset_seen && !rst_n |-> !awvalid && !wvalid);
  a_reset_ready: assert property (@(posedge clk)
      reset_seen |-> !llr_ready && !sinr_ready && !cpl_ready);

  // Queues inside the engine
  a_w_rec: assert property (@(posedge clk) disable iff (!rst_n) w_rec_push |-> !w_rec_full);
  a_b_rec: assert property (@(posedge clk) disable iff (!rst_n) b_rec_push |-> !b_rec_full);
  a_cmd: assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> !cmd_full);
  a_group: assert property (@(posedge clk) disable iff (!rst_n) group_push |-> !group_full);
  a_end: assert property (@(posedge clk) disable iff (!rst_n) end_push |-> !end_full);
  a_beat: assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> !beat_full);
  a_ring_bound: assert property (@(posedge clk) disable iff (!rst_n) ring_used <= RING_BEATS);
  a_ring_release: assert property (@(posedge clk) disable iff (!rst_n)
      ring_release |-> release_beats != 0 && {3'b000, release_beats} <= ring_used);

  // A job's SINR records precede its end marker, which closes the job's data writes
  logic [3:0] ended = '0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ended <= '0;
    end else begin
      if (llr_valid && llr_ready && llr_job_end) ended[llr_slot] <= 1'b1;
      if (job_done_valid) ended[job_done_slot] <= 1'b0;
    end
  end

  a_sinr_before_end: assert property (@(posedge clk) disable iff (!rst_n)
      sinr_valid && sinr_ready |-> !ended[sinr_slot]);

  // Pair W bursts with their addresses in order; W may run ahead of AW
  always @(posedge clk) begin : pair_bursts
    burst_t address;
    burst_t data;
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      w_beat = 0;
      outstanding = 0;
      bursts_written = 0;
      responses = 0;
    end else begin
      if (w_fire) begin
        if (w_beat == 0) w_first_strobe = wstrb;
        if (wlast) begin
          w_queue.push_back('{address: {w_first_strobe}, beats: w_beat + 1});
          w_beat = 0;
        end else begin
          w_beat++;
          if (w_beat > BURST_BEATS) $error("W burst of more than %0d beats", BURST_BEATS);
        end
      end
      if (aw_fire) aw_queue.push_back('{address: awaddr, beats: awlen + 1});
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        address = aw_queue.pop_front();
        data = w_queue.pop_front();
        if (data.beats != address.beats)
          $error("W burst of %0d beats for a %0d-beat AW at %h", data.beats, address.beats,
                 address.address);
        if ((data.address & ~({64{1'b1}} << address.address[5:0])) != 0)
          $error("WSTRB %h below the start address %h", data.address, address.address);
        bursts_written++;
      end
      if (b_fire) begin
        responses++;
        if (responses > bursts_written) $error("B response before its burst's AW and last W beat");
      end
      outstanding += aw_fire - b_fire;
      if (outstanding > MAX_OUTSTANDING)
        $error("%0d bursts outstanding, limit %0d", outstanding, MAX_OUTSTANDING);
    end
  end

endmodule
