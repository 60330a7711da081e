// Job scheduler checker

`include "vmd_defs.vh"

module vmd_job_sched_checker (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ctrl_enable,
    input logic [                  3:0] desc_size,
    input logic [                  3:0] cpl_size,
    input logic [                 15:0] cpl_prod,
    input logic [                 15:0] cpl_cons,
    input logic                         sched_idle,
    input logic                         desc_cons_inc,
    input logic                         desc_req_valid,
    input logic                         desc_req_ready,
    input logic [                 63:0] desc_req_addr,
    input logic [                 15:0] desc_req_len,
    input logic [                  1:0] desc_req_slot,
    input logic                         desc_beat_valid,
    input logic                         job_start_valid,
    input logic                         job_start_ready,
    input logic [                  1:0] job_start_slot,
    input logic [                  2:0] job_fail,
    input logic                         pivot_valid,
    input logic [                  1:0] pivot_slot,
    input logic                         wr_job_done_valid,
    input logic [                  1:0] wr_job_done_slot,
    input logic                         cpl_valid,
    input logic                         cpl_ready,
    input logic [                 63:0] cpl_addr,
    input logic [                511:0] cpl_data,
    input logic                         cpl_done_valid,
    input logic                         abort,
    input logic                         abort_flush_next,
    input logic                         flush,
    input logic                         purge,
    input logic                         rd_quiet,
    input logic                         seq_quiet,
    input logic                         dem_quiet,
    input logic                         wr_quiet,
    input logic [                  8:0] slot_state_flat,
    input logic [                 47:0] slot_index_flat,
    input logic [                  1:0] alloc_ptr,
    input logic [                  1:0] head_ptr,
    input logic [                  2:0] fetch_state,
    input logic [                  1:0] fetch_slot,
    input logic [                  4:0] check_stages,
    input logic [                  1:0] dispatch_ptr,
    input logic [                  2:0] slot_passed,
    input logic [                  2:0] cpl_state,
    input logic [                 15:0] record_index,
    input logic                         cpl_event_valid,
    input logic [                  2:0] abort_state,
    input logic                         kill
);

  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_FETCH = 3'd1;
  localparam logic [2:0] SLOT_READY = 3'd2;
  localparam logic [2:0] SLOT_RUN = 3'd3;
  localparam logic [2:0] SLOT_INVALID = 3'd4;
  localparam logic [2:0] SLOT_DONE = 3'd5;
  localparam logic [2:0] FETCH_IDLE = 3'd0;
  localparam logic [2:0] FETCH_REQ = 3'd3;
  localparam logic [2:0] FETCH_BEATS = 3'd4;
  localparam logic [2:0] FETCH_CHECK = 3'd5;
  localparam logic [2:0] CPL_IDLE = 3'd0;
  localparam logic [2:0] CPL_BUILD = 3'd1;
  localparam logic [2:0] CPL_REQ = 3'd4;
  localparam logic [2:0] CPL_RESP = 3'd5;
  localparam logic [2:0] ABORT_IDLE = 3'd0;
  localparam logic [2:0] ABORT_WAIT = 3'd1;
  localparam logic [2:0] ABORT_FLUSH = 3'd2;
  localparam logic [2:0] ABORT_DRAIN = 3'd3;
  localparam logic [2:0] ABORT_DONE = 3'd4;

  function automatic logic [2:0] state_of(input logic [1:0] slot);
    return slot_state_flat[3*slot+:3];
  endfunction

  function automatic logic [1:0] slot_after(input logic [1:0] slot, input int steps);
    return 2'((int'(slot) + steps) % 3);
  endfunction

  function automatic logic [15:0] index_of(input logic [1:0] slot);
    return slot_index_flat[16*slot+:16];
  endfunction

  wire [15:0] cpl_mask = 16'((32'd1 << cpl_size) - 1);
  wire [15:0] desc_mask = 16'((32'd1 << desc_size) - 1);

  // Occupied entries run from head to alloc in ring order
  logic [2:0] occupied;
  logic [2:0] occupied_now;
  logic [1:0] alloc_prev;
  logic [1:0] head_prev;
  logic       record_pending;
  logic       purge_prev;
  int         consumed;
  int         completed;
  logic       chain_valid;
  logic [15:0] last_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_prev     <= 2'd0;
      head_prev      <= 2'd0;
      record_pending <= 1'b0;
      purge_prev     <= 1'b0;
      chain_valid    <= 1'b0;
      consumed       <= 0;
      completed      <= 0;
    end else begin
      consumed  <= consumed + int'(desc_cons_inc);
      // Jobs purged after a failed record write are resolved without a record
      completed <= purge ? consumed : completed + int'(cpl_valid && cpl_ready);
      purge_prev <= purge;
      alloc_prev <= alloc_ptr;
      head_prev  <= head_ptr;
      if (cpl_valid && cpl_ready) record_pending <= 1'b1;
      else if (cpl_done_valid) record_pending <= 1'b0;
      if (cpl_valid && cpl_ready) begin
        chain_valid <= 1'b1;
        last_index  <= cpl_data[`VMD_C_DESC_INDEX];
      end else if ((!ctrl_enable && sched_idle) || purge) begin
        chain_valid <= 1'b0;
      end
    end
  end

  // Entries counted from the pointer moves seen so far
  always_comb begin
    if (purge_prev) occupied_now = 3'd0;
    else
      occupied_now = occupied + ((alloc_ptr != alloc_prev) ? 3'd1 : 3'd0) -
                     ((head_ptr != head_prev) ? 3'd1 : 3'd0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) occupied <= 3'd0;
    else occupied <= occupied_now;
  end

  // Dispatched entries run from head to dispatch; a flush dispatches every entry
  logic [2:0] dispatched;
  logic [2:0] dispatched_now;
  logic [1:0] dispatch_prev;
  logic       flush_prev;
  wire        fetching = fetch_state != FETCH_IDLE && fetch_state != FETCH_CHECK;

  always_comb begin
    if (purge_prev) dispatched_now = 3'd0;
    else if (flush_prev) dispatched_now = occupied_now;
    else
      dispatched_now = dispatched + ((dispatch_ptr != dispatch_prev) ? 3'd1 : 3'd0) -
                       ((head_ptr != head_prev) ? 3'd1 : 3'd0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatched    <= 3'd0;
      dispatch_prev <= 2'd0;
      flush_prev    <= 1'b0;
    end else begin
      dispatched    <= dispatched_now;
      dispatch_prev <= dispatch_ptr;
      flush_prev    <= flush;
    end
  end

  // Handshakes hold their payload until accepted
  a_desc_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid && !desc_req_ready && !flush |=> desc_req_valid && $stable(desc_req_addr) &&
    $stable(desc_req_len) && $stable(desc_req_slot));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl_addr) && $stable(cpl_data));
  a_job_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start_valid && !job_start_ready && !flush |=> job_start_valid && $stable(job_start_slot));
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({desc_req_valid, job_start_valid, cpl_valid, abort, flush, job_fail}));

  // One completion record in flight, never into a full ring
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpl_valid && record_pending));
  a_ring_space :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> ((cpl_prod + 16'd1) & cpl_mask) != cpl_cons);

  // Records only for finished jobs, at the head, freed once answered
  a_record_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> state_of(head_ptr) == SLOT_DONE || state_of(head_ptr) == SLOT_INVALID);
  a_record_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> cpl_data[`VMD_C_DESC_INDEX] == slot_index_flat[16*head_ptr+:16]);
  a_record_freed :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_pending && cpl_done_valid |=> state_of($past(head_ptr)) == SLOT_FREE &&
    head_ptr == slot_after($past(head_ptr), 1));

  // No record without a consumed descriptor, and at most three jobs held
  a_completed_le_consumed :
  assert property (@(posedge clk) disable iff (!rst_n)
    completed <= consumed && consumed - completed <= 3);

  // Successive records carry successive ring indices
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && cpl_ready && chain_valid |->
    cpl_data[`VMD_C_DESC_INDEX] == ((last_index + 16'd1) & desc_mask));

  // Occupancy matches the pointers; the fetch slot sits at alloc
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupied_now <= 3'd3);
  for (genvar k = 0; k < 3; k++) begin : gen_occupancy
    a_occupied :
    assert property (@(posedge clk) disable iff (!rst_n)
      (k < occupied_now) |-> state_of(slot_after(head_ptr, k)) inside
        {SLOT_READY, SLOT_RUN, SLOT_INVALID, SLOT_DONE} ||
        (state_of(slot_after(head_ptr, k)) == SLOT_FETCH && fetch_state == FETCH_CHECK));
    a_vacant :
    assert property (@(posedge clk) disable iff (!rst_n)
      (k >= occupied_now) |-> state_of(slot_after(head_ptr, k)) inside {SLOT_FREE, SLOT_FETCH});
    a_fetch_at_alloc :
    assert property (@(posedge clk) disable iff (!rst_n)
      state_of(2'(k)) == SLOT_FETCH |-> fetch_state != FETCH_IDLE &&
        (fetch_state == FETCH_CHECK ? slot_after(2'(k), 1) == alloc_ptr : alloc_ptr == 2'(k)));
    a_fail_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_fail[k] |-> state_of(2'(k)) == SLOT_RUN || state_of(2'(k)) == SLOT_DONE);
  end

  // Invariants of the unbounded proof (dv/formal/job_sched): encodings, the fetch
  // slot, dispatched and waiting entries, consecutive indices, the record and abort
  a_state_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_state <= FETCH_CHECK && cpl_state <= CPL_RESP && abort_state <= 3'd5 &&
    alloc_ptr != 2'd3 && head_ptr != 2'd3 && dispatch_ptr != 2'd3 &&
    (fetch_state == FETCH_IDLE || fetch_slot != 2'd3));
  a_fetch_slot_at_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetching |-> fetch_slot == alloc_ptr && state_of(fetch_slot) == SLOT_FETCH &&
      !slot_passed[fetch_slot]);
  a_check_slot_behind_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_state == FETCH_CHECK |-> slot_after(fetch_slot, 1) == alloc_ptr &&
      state_of(fetch_slot) == SLOT_FETCH && !slot_passed[fetch_slot]);
  a_check_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fetch_state == FETCH_CHECK) == (check_stages != 5'd0) && $onehot0(check_stages) &&
    desc_cons_inc == check_stages[0]);
  a_request_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid == (fetch_state == FETCH_REQ));
  a_dispatched_held :
  assert property (@(posedge clk) disable iff (!rst_n) dispatched_now <= occupied_now);
  for (genvar k = 0; k < 3; k++) begin : gen_dispatch
    a_dispatched :
    assert property (@(posedge clk) disable iff (!rst_n)
      (k < dispatched_now) |-> slot_passed[slot_after(head_ptr, k)] &&
        state_of(slot_after(head_ptr, k)) inside {SLOT_RUN, SLOT_DONE, SLOT_INVALID});
    a_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
      (k >= dispatched_now && k < occupied_now) |-> !slot_passed[slot_after(head_ptr, k)] &&
        state_of(slot_after(head_ptr, k)) inside {SLOT_READY, SLOT_INVALID, SLOT_FETCH});
  end
  for (genvar k = 0; k < 2; k++) begin : gen_index
    a_index_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      (k + 1 < occupied_now) |-> index_of(slot_after(head_ptr, k + 1)) ==
        ((index_of(slot_after(head_ptr, k)) + 16'd1) & desc_mask));
  end
  a_fetch_index_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetching && occupied_now != 3'd0 |-> index_of(fetch_slot) ==
      ((index_of(slot_after(head_ptr, int'(occupied_now) - 1)) + 16'd1) & desc_mask));
  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(occupied_now) == consumed - completed + int'(desc_cons_inc) + int'(record_pending));
  a_record_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_state != CPL_IDLE |-> !kill && dispatched_now != 3'd0 &&
      state_of(head_ptr) inside {SLOT_DONE, SLOT_INVALID});
  a_record_index_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_state != CPL_IDLE && cpl_state != CPL_BUILD |-> record_index == index_of(head_ptr));
  a_record_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid == (cpl_state == CPL_REQ) && record_pending == (cpl_state == CPL_RESP));
  a_abort_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort == (abort_state == ABORT_WAIT) && flush == (abort_state == ABORT_FLUSH));
  a_abort_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_state inside {ABORT_DRAIN, ABORT_DONE} |-> fetch_state == FETCH_IDLE &&
      dispatch_ptr == alloc_ptr && !job_start_valid);
  a_abort_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_state == ABORT_DONE |-> occupied_now == 3'd0 && cpl_state == CPL_IDLE);
  a_flush_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_state == ABORT_FLUSH |-> fetch_state inside {FETCH_IDLE, FETCH_REQ, FETCH_BEATS});
  a_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
    kill |-> abort_state != ABORT_IDLE && cpl_state == CPL_IDLE && !cpl_event_valid);

  // Dispatch and requests name slots in the right state
  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start_valid |-> state_of(job_start_slot) == SLOT_READY);
  a_fetch_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid |-> state_of(desc_req_slot) == SLOT_FETCH);

  // Contract of the neighbours: events name a running job, beats only while expected
  a_wr_done_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_job_done_valid |-> state_of(wr_job_done_slot) == SLOT_RUN);
  a_pivot_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    pivot_valid |-> state_of(pivot_slot) == SLOT_RUN);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_beat_valid |-> fetch_state == FETCH_BEATS);

  // Abort holds until a flush, and a flush follows quiet units
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush |-> $past(rd_quiet && seq_quiet && dem_quiet && wr_quiet));
  a_abort_until_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(abort) |-> flush);
  a_abort_flush_announced :
  assert property (@(posedge clk) disable iff (!rst_n) abort_flush_next |=> abort || flush);
  a_abort_flush_unannounced :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_flush_next |=> !abort && !flush);
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);

endmodule
