// Read engine request and delivery checker

module vmd_rd_engine_checker #(
    parameter int READ_BEATS = 512
) (
    input logic         clk,
    input logic         rst_n,
    input logic         flush,
    input logic         abort,
    input logic [  2:0] req_valid,
    input logic [  2:0] req_ready,
    input logic [191:0] req_addr,
    input logic [ 47:0] req_len,
    input logic [  5:0] req_slot,
    input logic [  2:0] beat_valid,
    input logic [  2:0] beat_last,
    input logic [  5:0] beat_slot,
    input logic         arvalid,
    input logic         arready,
    input logic [  7:0] arlen,
    input logic         rvalid,
    input logic         rready,
    input logic         rd_err_valid,
    input logic [  1:0] rd_err_stream,
    input logic         rd_quiet
);

  // Requests owed per stream: beats and slot
  int owed_beats[3][$];
  logic [1:0] owed_slot[3][$];
  int delivered[3];
  logic aborted;
  logic past_rst_n;
  logic primed = 1'b0;
  int beats_in_flight;

  always @(posedge clk) begin
    past_rst_n <= rst_n;
    primed <= 1'b1;
    if (!rst_n) begin
      beats_in_flight = 0;
    end else begin
      if (arvalid && arready) beats_in_flight += int'(arlen) + 1;
      if (rvalid && rready) beats_in_flight--;
    end
    if (!rst_n || flush) begin
      for (int s = 0; s < 3; s++) begin
        owed_beats[s].delete();
        owed_slot[s].delete();
        delivered[s] = 0;
      end
      aborted = 0;
    end else begin
      if (abort) aborted = 1;
      for (int s = 0; s < 3; s++) begin
        if (beat_valid[s] && owed_beats[s].size() > 0) begin
          if (delivered[s] == owed_beats[s][0] - 1) begin
            void'(owed_beats[s].pop_front());
            void'(owed_slot[s].pop_front());
            delivered[s] = 0;
          end else begin
            delivered[s]++;
          end
        end
        if (req_valid[s] && req_ready[s]) begin
          owed_beats[s].push_back((int'(req_len[16*s+:16]) + 63) / 64);
          owed_slot[s].push_back(req_slot[2*s+:2]);
        end
      end
    end
  end

  generate
    for (genvar s = 0; s < 3; s++) begin : g_stream
      // Requester side of each handshake
      a_req_held :
      assert property (@(posedge clk) disable iff (!rst_n || flush || abort)
          req_valid[s] && !req_ready[s] |=> req_valid[s] || $past(
          abort
      ) || $past(
          flush
      ));
      a_req_stable :
      assert property (@(posedge clk) disable iff (!rst_n || flush || abort)
          req_valid[s] && !req_ready[s] && $past(
          !abort
      ) |=> $stable(
          req_addr[64*s+:64]
      ) && $stable(
          req_len[16*s+:16]
      ) && $stable(
          req_slot[2*s+:2]
      ));
      a_req_len :
      assert property (@(posedge clk) disable iff (!rst_n) req_valid[s] |-> req_len[16*s+:16] != 16'd0);
      a_req_closed_in_abort :
      assert property (@(posedge clk) disable iff (!rst_n) abort || flush |-> !req_ready[s]);
      a_req_closed_in_reset :
      assert property (@(posedge clk) primed && !past_rst_n |-> !req_ready[s]);

      // Every beat belongs to an accepted request, in order, with its slot
      a_beat_owed :
      assert property (@(posedge clk) disable iff (!rst_n)
          beat_valid[s] |-> owed_beats[s].size() > 0);
      a_beat_last :
      assert property (@(posedge clk) disable iff (!rst_n)
          beat_valid[s] && owed_beats[s].size() > 0 |->
          beat_last[s] == (delivered[s] == owed_beats[s][0] - 1));
      a_beat_slot :
      assert property (@(posedge clk) disable iff (!rst_n)
          beat_valid[s] && owed_slot[s].size() > 0 |-> beat_slot[2*s+:2] == owed_slot[s][0]);

      // Quiet without an abort means every request was delivered in full
      a_quiet_complete :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_quiet && !aborted && !abort |-> owed_beats[s].size() == 0);
    end
  endgenerate

  // Read beats in flight stay within the budget
  a_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beats_in_flight <= READ_BEATS);
  a_beats_returned :
  assert property (@(posedge clk) disable iff (!rst_n) beats_in_flight >= 0);

  a_flush_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> rd_quiet);
  a_err_stream :
  assert property (@(posedge clk) disable iff (!rst_n) rd_err_valid |-> rd_err_stream != 2'd3);

  c_beats_full :
  cover property (@(posedge clk) disable iff (!rst_n) beats_in_flight > READ_BEATS - 16);

  c_abort_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) aborted && rd_quiet);

endmodule
