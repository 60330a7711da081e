// Channel conditioner checker

`include "vmd_defs.vh"

module vmd_chan_cond_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          flush,
    input logic          hload_valid,
    input logic          hload_ready,
    input logic [   1:0] hload_slot,
    input logic          hload_block_slot,
    input logic [   1:0] hload_est0,
    input logic [   1:0] hload_est1,
    input logic [  15:0] hload_weight,
    input logic          hload_hreg,
    input logic          hload_release,
    input logic          hload_done_valid,
    input logic          block_free_valid,
    input logic          buf_wr_valid,
    input logic          buf_wr_block,
    input logic          buf_rd_valid,
    input logic          buf_rd_block,
    input logic [   1:0] block_ready,
    input logic          load_block,
    input logic          lane_pop,
    input logic          lane_emit,
    input logic          lane_valid,
    input logic          scan_start,
    input logic [   1:0] scan_job,
    input logic [   2:0] job_ready,
    input logic [3263:0] job_weights,
    input logic          norm_valid,
    input logic [  15:0] norm_layer_mask,
    input logic [   3:0] norm_exp,
    input logic [  16:0] norm_weight,
    input logic          norm_pair,
    input logic [ 511:0] norm_data0,
    input logic [ 511:0] norm_data1
);

  wire [9:0] payload = {
    hload_slot, hload_block_slot, hload_est0, hload_est1, hload_hreg, hload_release
  };

  // H load handshake. A load still waiting in the flush cycle may be withdrawn, because
  // the read engine drops the unissued rest of its block under abort.
  a_hload_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hload_valid && !hload_ready && !flush |=> hload_valid);
  a_hload_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hload_valid && !hload_ready && !flush |=> $stable(
      payload
  ) && $stable(
      hload_weight
  ));
  // Count flushes that withdraw a waiting load, for tests that must reach one
  int flush_waiting = 0;
  always_ff @(posedge clk) begin
    if (rst_n && flush && hload_valid && !hload_ready) flush_waiting <= flush_waiting + 1;
  end
  final begin
    if ($test$plusargs("require_flush_waiting")) begin
      if (flush_waiting == 0) $display("FAIL: no flush came with an H load waiting");
      else $display("chan_cond: %0d flushes came with an H load waiting", flush_waiting);
    end
  end

  a_hload_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(hload_valid));

  // Interpolation weights are at most 1.0 and pair estimates of both parities
  a_weight_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      hload_valid |-> hload_weight <= `VMD_INTERP_ONE);
  a_pair_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      hload_valid && hload_weight != 16'd0 |-> hload_est0[0] != hload_est1[0]);

  // A block's exponent waits for its job's weights
  a_scan_job_ready :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> job_ready[scan_job]);

  // Weights of a ready job are at most 1.0 and hold still
  function automatic bit weights_bounded(input logic [64*17-1:0] weights);
    weights_bounded = 1'b1;
    for (int antenna = 0; antenna < `VMD_MAX_ANT; antenna++) begin
      if (weights[17*antenna+:17] > 17'h1_0000) weights_bounded = 1'b0;
    end
  endfunction

  for (genvar slot = 0; slot < `VMD_SLOTS; slot++) begin : g_slot
    a_weights_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) job_ready[slot] |-> weights_bounded(
        job_weights[64*17*slot+:64*17]
    ));
    a_weights_stable :
    assert property (@(posedge clk) disable iff (!rst_n) job_ready[slot] && $past(
        job_ready[slot]
    ) |-> $stable(
        job_weights[64*17*slot+:64*17]
    ));
  end

  // Whitened entries of a row stay within the block exponent's range
  function automatic bit peak_bounded(input logic [511:0] data, input logic [15:0] mask,
                                      input logic [16:0] weight, input logic [3:0] exponent);
    longint limit = 64'sd1 <<< (31 - exponent);
    longint product;
    peak_bounded = 1'b1;
    for (int part = 0; part < 32; part++) begin
      product = longint'($signed(data[16*part+:16])) * longint'({1'b0, weight});
      if (mask[part/2] && (product > limit || product < -limit)) peak_bounded = 1'b0;
    end
  endfunction

  // The normalizer's negative clamp is unreachable while this holds, because
  // rnd(P, 16 - e) is then never below -2^15
  a_norm_peak_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_valid |-> norm_weight <= 17'h1_0000
      && peak_bounded(norm_data0, norm_layer_mask, norm_weight, norm_exp)
      && (!norm_pair || peak_bounded(norm_data1, norm_layer_mask, norm_weight, norm_exp)));

  // The writer and the reader never share a block slot, so no bank sees two accesses
  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_wr_valid && buf_rd_valid |-> buf_wr_block != buf_rd_block);

  // Channel rows never land in a block slot that still holds a loadable block
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_valid |-> !block_ready[buf_wr_block]);

  // Loads name the block slots in turn, as the conditioner expects
  a_load_block_order :
  assert property (@(posedge clk) disable iff (!rst_n) hload_valid |-> hload_block_slot == load_block);

  // Loads read only complete blocks
  a_read_ready_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      hload_valid && hload_ready |-> block_ready[hload_block_slot]);

  // Completions never outrun loads, and releases never outrun releasing loads
  int accepted, done, releasing, freed;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 0;
      done <= 0;
      releasing <= 0;
      freed <= 0;
    end else begin
      accepted <= accepted + (hload_valid && hload_ready);
      releasing <= releasing + (hload_valid && hload_ready && hload_release);
      done <= done + hload_done_valid;
      freed <= freed + block_free_valid;
    end
  end
  a_done_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) done <= accepted);
  a_free_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) freed <= releasing);

  // No load is taken from a block slot after its releasing load; releases
  // complete in load order
  bit [1:0] closing;
  bit closing_order[$];
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      closing <= 2'b00;
      closing_order.delete();
    end else begin
      if (block_free_valid && closing_order.size() != 0) begin
        closing[closing_order[0]] <= 1'b0;
        void'(closing_order.pop_front());
      end
      if (hload_valid && hload_ready && hload_release) begin
        closing[hload_block_slot] <= 1'b1;
        closing_order.push_back(hload_block_slot);
      end
    end
  end
  a_no_load_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      hload_valid && hload_ready |-> !closing[hload_block_slot]);

  // Data lane latency; every pop emits a beat
  a_lane_pop_emits :
  assert property (@(posedge clk) disable iff (!rst_n) lane_pop |-> lane_emit);
  a_lane_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_emit |-> ##(`VMD_LANE_LATENCY) lane_valid);
  a_lane_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> $past(
      lane_emit, `VMD_LANE_LATENCY
  ));

endmodule
