// Write engine gather and staging checker

module vmd_wr_engine_checker #(
    parameter int UE_BYTES_W = 11,
    parameter int STAGE_AW = 7,
    parameter int QUEUE_DEPTH = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           llr_valid,
    input logic                           llr_ready,
    input logic                           llr_job_end,
    input logic                           d2_take,
    input logic                           d2_valid,
    input logic                           accept,
    input logic                           group_start,
    input logic [16*UE_BYTES_W-1:0]       fill_flat,
    input logic [15:0]                    lane_need,
    input logic [8*$clog2(QUEUE_DEPTH+1)-1:0] credit_flat,
    input logic [8*($clog2(QUEUE_DEPTH)+1)-1:0] queue_count,
    input logic [7:0]                     head_valid,
    input logic [7:0]                     pop,
    input logic [7:0]                     double_push,
    input logic                           alloc,
    input logic [2:0]                     table_count,
    input logic                           write_any,
    input logic [1:0]                     pick_tag,
    input logic [23:0]                    remaining,
    input logic                           group_valid,
    input logic                           group_ready,
    input logic [2+STAGE_AW+4+9+1-1:0]    group_fields
);

  localparam int CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  // Handshakes of the input port and the group output
  a_ready_known: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(llr_ready));
  a_take_valid: assert property (@(posedge clk) disable iff (!rst_n) d2_take |-> d2_valid);
  a_accept_take: assert property (@(posedge clk) disable iff (!rst_n) accept |-> d2_take);
  a_group_hold: assert property (@(posedge clk) disable iff (!rst_n || flush)
      group_valid && !group_ready |=> group_valid && $stable(group_fields));

  // Every chunk ends inside its group, so a group starts with every fill at zero
  a_fill_zero: assert property (@(posedge clk) disable iff (!rst_n)
      accept && group_start |-> fill_flat == '0);

  // Lane queues stay inside their credits, and a write pops exactly one valid head
  generate
    for (genvar m = 0; m < 8; m++) begin : g_lane
      wire [CREDIT_W-1:0] credit = credit_flat[CREDIT_W*m+:CREDIT_W];
      wire [COUNT_W-1:0] count = queue_count[COUNT_W*m+:COUNT_W];
      a_credit_bound: assert property (@(posedge clk) disable iff (!rst_n)
          credit <= QUEUE_DEPTH);
      a_queue_credit: assert property (@(posedge clk) disable iff (!rst_n) count <= credit);
      a_pop_head: assert property (@(posedge clk) disable iff (!rst_n) pop[m] |-> head_valid[m]);
      a_need: assert property (@(posedge clk) disable iff (!rst_n)
          accept |-> lane_need[2*m+:2] <= 2'd2);
    end
  endgenerate

  a_pop_one: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));
  a_write_pop: assert property (@(posedge clk) disable iff (!rst_n)
      write_any == (head_valid != 8'd0) && write_any == (pop != 8'd0));

  // Group table: no overflow, and no write beyond a group's beat count
  a_table_room: assert property (@(posedge clk) disable iff (!rst_n) alloc |-> table_count < 3'd4);
  a_table_bound: assert property (@(posedge clk) disable iff (!rst_n) table_count <= 3'd4);
  a_remaining: assert property (@(posedge clk) disable iff (!rst_n)
      write_any |-> remaining[6*pick_tag+:6] != 6'd0);

  // Coverage of the two-beat chunk end
  c_double_push: cover property (@(posedge clk) disable iff (!rst_n) double_push != 8'd0);

endmodule

// Write response record checker

module vmd_wr_resp_checker #(
    parameter int DEPTH = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic                         push,
    input logic [63:0]                  push_addr,
    input logic                         pop,
    input logic [63:0]                  pop_addr,
    input logic [$clog2(DEPTH)-1:0]     wr_ptr,
    input logic [$clog2(DEPTH)-1:0]     rd_ptr,
    input logic [$clog2(DEPTH+1)-1:0]   total,
    input logic [$clog2(DEPTH+1)-1:0]   tag_count,
    input logic [4*$clog2(DEPTH+1)-1:0] slot_count
);

  localparam int OUT_W = $clog2(DEPTH + 1);

  // Addresses in flight, and the one the RAM should return after each pop
  logic [63:0] shadow[$];
  logic [63:0] expected;
  logic        expected_known = 0;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow.delete();
      expected_known <= 0;
    end else begin
      if (pop) begin
        expected_known <= shadow.size() != 0;
        if (shadow.size() != 0) expected <= shadow.pop_front();
      end
      if (push) shadow.push_back(push_addr);
    end
  end

  int ring_fill;
  int slot_sum;

  always_comb begin
    ring_fill = (int'(wr_ptr) + DEPTH - int'(rd_ptr)) % DEPTH;
    slot_sum = 0;
    for (int s = 0; s < 4; s++) slot_sum += int'(slot_count[OUT_W*s+:OUT_W]);
  end

  // A push needs a free entry and a response needs a record
  a_resp_bound: assert property (@(posedge clk) disable iff (!rst_n) total <= DEPTH);
  a_resp_room: assert property (@(posedge clk) disable iff (!rst_n) push |-> total < DEPTH);
  a_resp_pop: assert property (@(posedge clk) disable iff (!rst_n) pop |-> total != 0);

  // Tag queue, address pointers and burst count move together
  a_resp_tags: assert property (@(posedge clk) disable iff (!rst_n) tag_count == total);
  a_resp_ptrs: assert property (@(posedge clk) disable iff (!rst_n)
      ring_fill == int'(total) % DEPTH);
  a_resp_shadow: assert property (@(posedge clk) disable iff (!rst_n) int'(total) == shadow.size());

  // The RAM returns the popped burst's address in the next cycle
  a_resp_addr: assert property (@(posedge clk) disable iff (!rst_n || flush)
      pop |=> expected_known && pop_addr == expected);

  // Data bursts counted per slot are a subset of the records
  a_resp_slots: assert property (@(posedge clk) disable iff (!rst_n) slot_sum <= int'(total));

  c_resp_full: cover property (@(posedge clk) disable iff (!rst_n) total == DEPTH);
  c_resp_full_pop: cover property (@(posedge clk) disable iff (!rst_n) total == DEPTH && pop);

endmodule

// Write master cancel and response report checker

module vmd_wr_cancel_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [2:0] job_cancel,
    input logic       burst_go,
    input logic       data_kind,
    input logic [1:0] cur_slot,
    input logic       b_data,
    input logic [1:0] bresp,
    input logic       wr_resp_valid,
    input logic       wr_resp_err,
    input logic [1:0] wr_resp_code
);

  // No data burst of a cancelled entry is loaded into AW
  a_cancel_no_burst: assert property (@(posedge clk) disable iff (!rst_n || flush)
      burst_go && data_kind |-> cur_slot > 2'd2 || !job_cancel[cur_slot]);

  // Every data response is reported in the next cycle with its code
  a_resp_report: assert property (@(posedge clk) disable iff (!rst_n || flush)
      b_data |=> wr_resp_valid && wr_resp_code == $past(bresp) && wr_resp_err == $past(bresp[1]));
  a_resp_reported: assert property (@(posedge clk) disable iff (!rst_n || flush)
      wr_resp_valid |-> $past(b_data));

  c_cancel_drop: cover property (@(posedge clk) disable iff (!rst_n || flush)
      data_kind && cur_slot <= 2'd2 && job_cancel[cur_slot] && !burst_go);

endmodule
