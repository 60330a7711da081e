// MAC array checker

`include "vmd_defs.vh"

module vmd_mac_array_checker #(
    parameter LANE_LATENCY = `VMD_LANE_LATENCY,
    parameter W_WRITE_LATENCY = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pass_valid,
    input logic                           pass_ready,
    input logic [        `VMD_PASS_W-1:0] pass_type,
    input logic [        `VMD_SLOT_W-1:0] pass_slot,
    input logic                           pass_hreg,
    input logic [       `VMD_LAYER_W-1:0] pass_layers,
    input logic [         `VMD_ANT_W-1:0] pass_antennas,
    input logic                           pass_ainv_buf,
    input logic [       `VMD_SHIFT_W-1:0] pass_shift,
    input logic                           pass_done_valid,
    input logic [        `VMD_PASS_W-1:0] pass_done_type,
    input logic [                    1:0] hreg_busy,
    input logic                           h_row_valid,
    input logic                           h_row_hreg,
    input logic                           lane_pop,
    input logic [`VMD_LANE_POP_TAG_W-1:0] lane_pop_tag,
    input logic                           lane_valid,
    input logic                           gram_valid,
    input logic [                    7:0] gram_index,
    input logic                           gram_last,
    input logic [                   15:0] est_valid,
    input logic [                   63:0] est_re,
    input logic [                   63:0] est_layer,
    input logic                           est_last,
    input logic [                   15:0] sum_valid,
    input logic                           sum_iter,
    input logic [                   63:0] sum_re,
    input logic                           sum_last,
    input logic                           op_valid,
    input logic [        `VMD_PASS_W-1:0] op_type,
    input logic [                    1:0] op_wslot,
    input logic                           op_write,
    input logic                           op_pass_last,
    input logic                           abort_flush_next,
    input logic                           array_quiet,
    input logic [                    5:0] flight,
    input logic                           pass_end
);

  // A pass books at least one cycle and is counted for its cycles plus 24, so at most
  // 25 passes can be in flight
  localparam int FLIGHT_MAX = 25;

  wire [`VMD_PASS_W+`VMD_SLOT_W+1+`VMD_LAYER_W+`VMD_ANT_W+1+`VMD_SHIFT_W-1:0] payload = {
    pass_type, pass_slot, pass_hreg, pass_layers, pass_antennas, pass_ainv_buf, pass_shift
  };
  wire accept = pass_valid && pass_ready;

  // Mark the cycles of abort and flush, which abort_flush_next announces
  logic abort_flush;
  always @(posedge clk) abort_flush <= rst_n && abort_flush_next;

  // Pass command handshake. A pass refused under abort may be withdrawn after the flush.
  a_pass_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && !pass_ready && !abort_flush |=> pass_valid);
  a_pass_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && !pass_ready && !abort_flush |=> !pass_valid || $stable(payload));

  // Refuse every pass in the cycles of abort and flush, with a ready loaded a cycle ahead
  a_pass_abort_refused :
  assert property (@(posedge clk) disable iff (!rst_n) abort_flush_next |=> !pass_ready);

  // Passes in flight, from acceptance to their last output
  a_flight_max :
  assert property (@(posedge clk) disable iff (!rst_n) flight <= FLIGHT_MAX);
  a_flight_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pass_end |-> flight != 6'd0);
  a_quiet_no_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_quiet |-> !gram_valid && est_valid == 16'd0 && sum_valid == 16'd0);
  a_quiet_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) array_quiet |-> !op_valid);
  a_pass_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pass_valid));
  a_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid |-> pass_layers >= 1 && pass_layers <= `VMD_MAX_LAYERS &&
                     pass_layers <= pass_antennas && pass_type <= `VMD_PASS_ITER);

  // H rows go only into a register that no accepted pass still has to read
  a_hload_register_free :
  assert property (@(posedge clk) disable iff (!rst_n) h_row_valid |-> !hreg_busy[h_row_hreg]);

  // Beats leave the lane a fixed latency after each emit; every pop emits
  a_pop_emits :
  assert property (@(posedge clk) disable iff (!rst_n) lane_pop |-> lane_pop_tag[`VMD_LPT_EMIT]);
  a_lane_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_pop_tag[`VMD_LPT_EMIT] |-> ##LANE_LATENCY lane_valid);
  a_lane_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> $past(
      lane_pop_tag[`VMD_LPT_EMIT], LANE_LATENCY
  ));

  // An RE op reads a W slot only after the filter's write to it has landed
  logic [3:0][3:0] since_write;
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 4; slot++) begin
      if (!rst_n) begin
        since_write[slot] <= 4'hF;
      end else if (op_valid && op_write && op_wslot == slot) begin
        since_write[slot] <= 4'd0;
      end else if (since_write[slot] != 4'hF) begin
        since_write[slot] <= since_write[slot] + 1'b1;
      end
    end
  end
  a_w_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_type == `VMD_PASS_RE |-> since_write[op_wslot] >= W_WRITE_LATENCY - 1);

  // The PEs keep a filter's shift for its W writes until the next filter op
  a_filter_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_type == `VMD_PASS_FILTER && op_pass_last |=>
      !(op_valid && op_type == `VMD_PASS_FILTER));

  // Results and completions never outrun accepted passes
  int accepted_gram, accepted_re, accepted_all, gram_done, re_done, passes_done;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_gram <= 0;
      accepted_re <= 0;
      accepted_all <= 0;
      gram_done <= 0;
      re_done <= 0;
      passes_done <= 0;
    end else begin
      accepted_gram <= accepted_gram + (accept && pass_type == `VMD_PASS_GRAM);
      accepted_re <= accepted_re + (accept && pass_type == `VMD_PASS_RE);
      accepted_all <= accepted_all + accept;
      gram_done <= gram_done + (gram_valid && gram_last);
      re_done <= re_done + est_last;
      passes_done <= passes_done + pass_done_valid;
    end
  end
  a_gram_results_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) gram_done <= accepted_gram);
  a_estimates_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) re_done <= accepted_re);
  a_done_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) passes_done <= accepted_all);

  // MF and ITER passes end with a beat of sums, and an ITER beat holds one RE
  int accepted_exact, exact_done;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_exact <= 0;
      exact_done <= 0;
    end else begin
      accepted_exact <= accepted_exact +
          (accept && (pass_type == `VMD_PASS_MF || pass_type == `VMD_PASS_ITER));
      exact_done <= exact_done + sum_last;
    end
  end
  a_sums_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) exact_done <= accepted_exact);
  a_sum_last :
  assert property (@(posedge clk) disable iff (!rst_n) sum_last |-> sum_valid != 16'd0);
  a_iter_one_re :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid != 16'd0 && sum_iter |-> sum_re == {16{sum_re[3:0]}});

  // Gram entries leave in index order, four per beat
  logic [7:0] next_gram;
  always_ff @(posedge clk) begin
    if (!rst_n) next_gram <= 8'd0;
    else if (gram_valid) next_gram <= gram_last ? 8'd0 : gram_index + 8'd4;
  end
  a_gram_order :
  assert property (@(posedge clk) disable iff (!rst_n) gram_valid |-> gram_index == next_gram);

  // Every estimate of a group leaves exactly once, 12 REs by the pass's layers
  logic [`VMD_RE_PER_PRB*`VMD_MAX_LAYERS-1:0] seen;
  logic [`VMD_RE_PER_PRB*`VMD_MAX_LAYERS-1:0] beat_entries;
  logic beat_repeat;
  int re_layers[$];
  int seen_count;

  always_comb begin
    int entry;
    beat_entries = '0;
    beat_repeat  = 1'b0;
    for (int port = 0; port < `VMD_EST_PORTS; port++) begin
      entry = est_re[4*port+:4] * `VMD_MAX_LAYERS + est_layer[4*port+:4];
      if (est_valid[port]) begin
        if (est_re[4*port+:4] >= `VMD_RE_PER_PRB || seen[entry] || beat_entries[entry]) begin
          beat_repeat = 1'b1;
        end else begin
          beat_entries[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
      re_layers.delete();
    end else begin
      if (accept && pass_type == `VMD_PASS_RE) re_layers.push_back(int'(pass_layers));
      seen <= est_last ? '0 : (seen | beat_entries);
      if (est_last && re_layers.size() != 0) void'(re_layers.pop_front());
    end
  end

  assign seen_count = $countones(seen | beat_entries);

  a_estimate_once :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_repeat);
  a_estimate_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_valid != 16'd0 |-> re_layers.size() != 0);
  a_estimate_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_last |-> est_valid != 16'd0 && seen_count == `VMD_RE_PER_PRB * re_layers[0]);

endmodule
