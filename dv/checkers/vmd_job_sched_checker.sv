// Job scheduler checker

`include "vmd_defs.vh"

module vmd_job_sched_checker #(
    parameter int CONTEXTS = 1,
    parameter int CTX_W    = 1,
    parameter int RECORDS  = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [     CONTEXTS-1:0] ctrl_enable,
    input logic [   CONTEXTS*4-1:0] desc_size,
    input logic [   CONTEXTS*4-1:0] cpl_size,
    input logic [  CONTEXTS*16-1:0] cpl_prod,
    input logic [  CONTEXTS*16-1:0] cpl_cons,
    input logic [     CONTEXTS-1:0] sched_idle,
    input logic [     CONTEXTS-1:0] desc_cons_inc,
    input logic                     desc_req_valid,
    input logic                     desc_req_ready,
    input logic [             63:0] desc_req_addr,
    input logic [             15:0] desc_req_len,
    input logic [              1:0] desc_req_slot,
    input logic                     desc_beat_valid,
    input logic                     job_start_valid,
    input logic                     job_start_ready,
    input logic [              1:0] job_start_slot,
    input logic [              2:0] job_fail,
    input logic [              2:0] job_cancel,
    input logic                     seq_lookahead,
    input logic                     pivot_valid,
    input logic [              1:0] pivot_slot,
    input logic                     rd_err_valid,
    input logic [              1:0] rd_err_slot,
    input logic [              1:0] rd_err_stream,
    input logic                     wr_resp_valid,
    input logic [              1:0] wr_resp_slot,
    input logic                     wr_resp_err,
    input logic                     wr_job_done_valid,
    input logic [              1:0] wr_job_done_slot,
    input logic                     wr_job_done_err,
    input logic                     cpl_valid,
    input logic                     cpl_ready,
    input logic [             63:0] cpl_addr,
    input logic [            511:0] cpl_data,
    input logic                     cpl_done_valid,
    input logic                     abort,
    input logic                     abort_flush_next,
    input logic                     flush,
    input logic                     rd_quiet,
    input logic                     seq_quiet,
    input logic                     array_quiet,
    input logic                     solver_quiet,
    input logic                     iter_quiet,
    input logic                     dem_quiet,
    input logic                     wr_quiet,
    input logic [              8:0] slot_state_flat,
    input logic [      3*CTX_W-1:0] slot_ctx_flat,
    input logic [              5:0] slot_seq_flat,
    input logic [             26:0] slot_first_flat,
    input logic [      RECORDS-1:0] rec_busy,
    input logic [      RECORDS-1:0] rec_ready,
    input logic [      RECORDS-1:0] rec_failed,
    input logic [      RECORDS-1:0] rec_open_nonzero,
    input logic [        CTX_W-1:0] head_ctx,
    input logic [              1:0] head_seq,
    input logic [   CONTEXTS*2-1:0] store_state,
    input logic [   CONTEXTS*9-1:0] store_left,
    input logic                     pick_commit,
    input logic [        CTX_W-1:0] pick_ctx,
    input logic [              8:0] pick_first,
    input logic [              8:0] pick_prbs,
    input logic                     pick_last,
    input logic                     beat_write,
    input logic [        CTX_W-1:0] fetch_ctx,
    input logic                     copy_busy,
    input logic                     fetch_beats,
    input logic [     CONTEXTS-1:0] kill,
    input logic [              2:0] fetch_state,
    input logic [              4:0] check_stages,
    input logic [              2:0] cpl_state,
    input logic [     CONTEXTS-1:0] cpl_event_valid,
    input logic [             15:0] record_index,
    input logic [   RECORDS*16-1:0] rec_index_flat,
    input logic [    RECORDS*2-1:0] rec_open_flat,
    input logic [        CTX_W+1:0] retire_key,
    input logic [   CONTEXTS*2-1:0] write_seq,
    input logic [              1:0] drain_state,
    input logic                     pick_busy,
    input logic                     retire_valid,
    input logic [  CONTEXTS*64-1:0] cpl_base,
    input logic [      RECORDS-1:0] rec_invalid,
    input logic [      RECORDS-1:0] rec_aborted,
    input logic [   CONTEXTS*2-1:0] store_seq,
    input logic [   CONTEXTS*2-1:0] fetch_seq,
    input logic [              1:0] fetch_rec_seq,
    input logic [        CTX_W-1:0] turn_ctx,
    input logic [        CTX_W-1:0] fetch_last_ctx,
    input logic [        CTX_W-1:0] cpl_last_ctx,
    input logic [     CONTEXTS-1:0] copy_ctx,
    input logic [              1:0] copy_slot,
    input logic [              3:0] copy_read_beat,
    input logic                     copy_land_valid,
    input logic [              2:0] copy_land_beat,
    input logic [              2:0] fetch_beat,
    input logic                     fetch_alloc,
    input logic [        CTX_W-1:0] alloc_ctx,
    input logic [     CONTEXTS-1:0] pick_skip,
    input logic [     CONTEXTS-1:0] slice_ready,
    input logic [              1:0] newest_slot,
    input logic                     newest_hinted,
    input logic                     fetch_hint,
    input logic [              1:0] fetch_hint_slot
);

  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_LOAD = 3'd1;
  localparam logic [2:0] SLOT_READY = 3'd2;
  localparam logic [2:0] SLOT_RUN = 3'd3;
  localparam logic [2:0] SLOT_END = 3'd4;
  localparam logic [1:0] STORE_EMPTY = 2'd0;
  localparam logic [1:0] STORE_FETCH = 2'd1;
  localparam logic [1:0] STORE_CHECK = 2'd2;
  localparam logic [1:0] STORE_HOLD = 2'd3;
  localparam logic [2:0] FETCH_IDLE = 3'd0;
  localparam logic [2:0] FETCH_REQ = 3'd3;
  localparam logic [2:0] FETCH_BEATS = 3'd4;
  localparam logic [2:0] FETCH_CHECK = 3'd5;
  localparam logic [2:0] CPL_IDLE = 3'd0;
  localparam logic [2:0] CPL_BUILD = 3'd1;
  localparam logic [2:0] CPL_ADDR_HI = 3'd2;
  localparam logic [2:0] CPL_REQ = 3'd4;
  localparam logic [2:0] CPL_RESP = 3'd5;
  localparam logic [1:0] DRAIN_WAIT = 2'd2;
  localparam logic [1:0] DRAIN_POST = 2'd3;
  localparam int COPY_CYCLES_MAX = 17;
  localparam int IDLE_CYCLES_MAX = 2;

  // A fetch between its allocation and its last beat
  wire fetching = fetch_state != FETCH_IDLE && fetch_state != FETCH_CHECK;
  // Work in hand: a fetch, pick, copy, taken entry, retire, record or drain
  wire working = fetch_state != FETCH_IDLE || pick_busy || copy_busy || slot_state_flat != 9'd0 ||
      retire_valid || cpl_state != CPL_IDLE || drain_state != 2'd0;

  function automatic logic [2:0] state_of(input logic [1:0] slot);
    return slot_state_flat[3*slot+:3];
  endfunction

  function automatic int ctx_of(input logic [1:0] slot);
    return int'(slot_ctx_flat[CTX_W*slot+:CTX_W]);
  endfunction

  function automatic int record_of(input logic [1:0] slot);
    return 3 * ctx_of(slot) + int'(slot_seq_flat[2*slot+:2]);
  endfunction

  // Record counts step 0, 1, 2 and wrap
  function automatic logic [1:0] count_after(input logic [1:0] count, input int steps);
    return 2'((int'(count) + steps) % 3);
  endfunction

  function automatic logic [1:0] count_of(input logic [CONTEXTS*2-1:0] counts, input int c);
    return counts[2*c+:2];
  endfunction

  function automatic logic [8:0] first_of(input logic [1:0] slot);
    return slot_first_flat[9*slot+:9];
  endfunction

  function automatic logic [15:0] mask_of(input int c);
    return 16'((32'd1 << cpl_size[4*c+:4]) - 1);
  endfunction

  function automatic logic [15:0] free_of(input int c);
    return (cpl_cons[16*c+:16] - cpl_prod[16*c+:16] - 16'd1) & mask_of(c);
  endfunction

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
    !$isunknown({desc_req_valid, job_start_valid, cpl_valid, abort, flush, job_fail, job_cancel,
                 desc_cons_inc, sched_idle}));

  // One completion record in flight, only for a ready record, never into a full ring
  logic record_pending;
  always_ff @(posedge clk) begin
    if (!rst_n) record_pending <= 1'b0;
    else if (cpl_valid && cpl_ready) record_pending <= 1'b1;
    else if (cpl_done_valid) record_pending <= 1'b0;
  end

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpl_valid && record_pending));
  a_record_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> rec_ready[3*int'(head_ctx)+int'(head_seq)]);
  a_cpl_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> ((cpl_prod[16*head_ctx+:16] + 16'd1) & mask_of(int'(head_ctx))) !=
      cpl_cons[16*head_ctx+:16]);

  for (genvar c = 0; c < CONTEXTS; c++) begin : gen_ctx
    wire [2:0] busy_here = rec_busy[3*c+:3];
    wire [1:0] reserved = 2'(busy_here[0]) + 2'(busy_here[1]) + 2'(busy_here[2]);
    wire [1:0] write_count = count_of(write_seq, c);
    wire [1:0] fetch_count = count_of(fetch_seq, c);
    wire [1:0] store_count = count_of(store_seq, c);
    wire [15:0] desc_mask = 16'((32'd1 << desc_size[4*c+:4]) - 1);
    wire record_fire = cpl_valid && cpl_ready && int'(head_ctx) == c;
    int consumed;
    int completed;
    logic chain_valid;
    logic [15:0] last_index;
    logic [8:0] next_first;

    wire [15:0] index_at[3];
    for (genvar n = 0; n < 3; n++) begin : gen_index
      assign index_at[n] = rec_index_flat[16*(3*c+n)+:16];
    end
    wire [1:0] pending = 2'(cpl_state == CPL_RESP && int'(head_ctx) == c) + 2'(cpl_event_valid[c]);
    wire [1:0] fetch_here = 2'(fetching && int'(fetch_ctx) == c);
    int idle_cycles;

    // Reservations never exceed the free entries of the ring
    a_reserve_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 16'(reserved) <= free_of(c));

    // Records in order and once per counted descriptor; a killed context drops its records
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        consumed    <= 0;
        completed   <= 0;
        chain_valid <= 1'b0;
      end else begin
        consumed <= consumed + int'(desc_cons_inc[c]);
        if (kill[c]) completed <= consumed + int'(desc_cons_inc[c]);
        else completed <= completed + int'(record_fire);
        if (record_fire) begin
          chain_valid <= 1'b1;
          last_index  <= cpl_data[`VMD_C_DESC_INDEX];
        end else if (kill[c] || (!ctrl_enable[c] && sched_idle[c])) begin
          chain_valid <= 1'b0;
        end
      end
    end

    a_completed_le_consumed :
    assert property (@(posedge clk) disable iff (!rst_n)
      completed <= consumed && consumed - completed <= 3);
    a_record_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      record_fire && chain_valid |->
      cpl_data[`VMD_C_DESC_INDEX] == ((last_index + 16'd1) & desc_mask));

    // Invariants of the release proof carried over per context: busy records are the
    // counted jobs without a record, the fetch in progress and the record being answered,
    // and each busy record after the one at the write count names the ring entry after the
    // record before it. The write count moves on at the record's response, a cycle before
    // the written record is freed.
    a_busy_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kill[c] |-> int'(reserved) == consumed + int'(desc_cons_inc[c]) - completed +
        int'(fetch_here) + int'(pending));
    for (genvar k = 1; k < 3; k++) begin : gen_index_next
      wire [1:0] older = count_after(write_count, k - 1);
      wire [1:0] newer = count_after(write_count, k);

      a_index_next :
      assert property (@(posedge clk) disable iff (!rst_n)
        busy_here[older] && busy_here[newer] && !kill[c] && !cpl_event_valid[c] |->
          index_at[newer] == ((index_at[older] + 16'd1) & desc_mask));
    end
    a_fetch_store :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetching && int'(fetch_ctx) == c |-> store_state[2*c+:2] == STORE_FETCH);
    a_check_store :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_state == FETCH_CHECK && int'(fetch_ctx) == c |-> store_state[2*c+:2] == STORE_CHECK);
    a_kill :
    assert property (@(posedge clk) disable iff (!rst_n)
      kill[c] |-> !(cpl_state != CPL_IDLE && int'(head_ctx) == c) && !cpl_event_valid[c]);

    // A counted job never waits on a scheduler without work, outside an abort
    always_ff @(posedge clk) begin
      if (!rst_n) idle_cycles <= 0;
      else if (consumed == completed || kill[c] || working || abort || flush) idle_cycles <= 0;
      else idle_cycles <= idle_cycles + 1;
    end

    a_record_idle :
    assert property (@(posedge clk) disable iff (!rst_n) idle_cycles <= IDLE_CYCLES_MAX);

    // Slices of a job are picked in PRB order and cover it once
    always_ff @(posedge clk) begin
      if (!rst_n) next_first <= 9'd0;
      else if (store_state[2*c+:2] == STORE_FETCH) next_first <= 9'd0;
      else if (pick_commit && int'(pick_ctx) == c) next_first <= pick_first + pick_prbs;
    end

    a_slice_cover :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_commit && int'(pick_ctx) == c |-> pick_first == next_first && pick_prbs != 9'd0 &&
        pick_prbs <= store_left[9*c+:9] && pick_last == (pick_prbs == store_left[9*c+:9]));

    // The store is written only while its descriptor arrives
    a_store_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      beat_write && int'(fetch_ctx) == c |-> store_state[2*c+:2] == STORE_FETCH);
    a_fetch_into_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(desc_req_valid) && int'(desc_req_slot) == c |-> store_state[2*c+:2] == STORE_FETCH);

    // The store follows the fetch, and the fetch and held store own their records
    wire fetch_ctx_here = fetch_state != FETCH_IDLE && int'(fetch_ctx) == c;
    wire check_here = fetch_state == FETCH_CHECK && int'(fetch_ctx) == c;
    wire [2:0] settled_busy = 3'(reserved) - 3'(fetch_here) - 3'(cpl_event_valid[c]);

    a_store_fetch_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      store_state[2*c+:2] == STORE_FETCH |-> fetching && int'(fetch_ctx) == c);
    a_store_check_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      store_state[2*c+:2] == STORE_CHECK |-> check_here);
    a_fetch_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_ctx_here |-> busy_here[fetch_rec_seq] && fetch_rec_seq == store_count &&
        fetch_count == count_after(fetch_rec_seq, int'(check_here)));
    a_hold_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      store_state[2*c+:2] == STORE_HOLD |-> fetch_count == count_after(store_count, 1) &&
        busy_here[store_count] && !rec_invalid[3*c+int'(store_count)] &&
        !rec_failed[3*c+int'(store_count)]);

    // Both record counts, and the count of a held job, stay below three
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_count < 2'd3 && write_count < 2'd3 &&
        (store_state[2*c+:2] == STORE_EMPTY || store_count < 2'd3));

    // The write count names the oldest busy record, and the busy records follow it in count
    // order up to the fetch count
    a_write_seq :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kill[c] && !cpl_event_valid[c] && reserved != 2'd0 |-> busy_here[write_count]);
    a_busy_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kill[c] && !cpl_event_valid[c] |->
        busy_here[count_after(write_count, 1)] == (reserved >= 2'd2) &&
        busy_here[count_after(write_count, 2)] == (reserved == 2'd3));
    a_seq_chain :
    assert property (@(posedge clk) disable iff (!rst_n)
      !kill[c] |-> fetch_count == count_after(write_count, int'(settled_busy)));
    a_head_seq :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(head_ctx) == c && cpl_state != CPL_IDLE |-> head_seq == write_count);
    a_written_seq :
    assert property (@(posedge clk) disable iff (!rst_n)
      cpl_event_valid[c] |-> write_count == count_after(head_seq, 1));
  end

  // Context fields name a context
  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(head_ctx) < CONTEXTS && int'(fetch_ctx) < CONTEXTS && int'(turn_ctx) < CONTEXTS &&
    int'(fetch_last_ctx) < CONTEXTS && int'(cpl_last_ctx) < CONTEXTS &&
    (!pick_busy || int'(pick_ctx) < CONTEXTS) && (!copy_busy || copy_ctx != '0) &&
    (!retire_valid || (int'(retire_key[CTX_W+1:2]) < CONTEXTS && retire_key[1:0] != 2'd3)));

  // Records are written at the producer index of the head context's ring
  a_cpl_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid |-> cpl_addr == cpl_base[64*int'(head_ctx)+:64] +
      {42'd0, cpl_prod[16*int'(head_ctx)+:16], 6'd0});

  // Records: the fetch's is new, a free one has no open slices, an invalid one never had any,
  // and a busy one outside the fetch and the store is ready once its slices are retired
  for (genvar r = 0; r < RECORDS; r++) begin : gen_phase
    localparam int C = r / 3;
    wire fetch_record = fetch_state != FETCH_IDLE && int'(fetch_ctx) == C &&
        int'(fetch_rec_seq) == r % 3;
    wire held_record = store_state[2*C+:2] == STORE_HOLD && int'(store_seq[2*C+:2]) == r % 3;
    wire [1:0] open = rec_open_flat[2*r+:2];

    a_record_free :
    assert property (@(posedge clk) disable iff (!rst_n) !rec_busy[r] |-> open == 2'd0);
    a_record_invalid :
    assert property (@(posedge clk) disable iff (!rst_n) rec_invalid[r] |-> open == 2'd0);
    a_record_fetch :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_record |-> !rec_invalid[r] && open == 2'd0 && !rec_failed[r] && !rec_aborted[r]);
    a_record_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_busy[r] && !fetch_record && !held_record && open == 2'd0 |-> rec_ready[r]);
  end

  // Fetch, check, record and drain states agree with their outputs
  a_state_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_state <= FETCH_CHECK && cpl_state <= CPL_RESP);
  a_check_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fetch_state == FETCH_CHECK) == (check_stages != 5'd0) && $onehot0(check_stages) &&
    (desc_cons_inc != '0) == check_stages[0]);
  a_request_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid == (fetch_state == FETCH_REQ));
  a_record_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid == (cpl_state == CPL_REQ) && record_pending == (cpl_state == CPL_RESP));
  a_record_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_state != CPL_IDLE |-> rec_ready[3*int'(head_ctx)+int'(head_seq)] && !kill[head_ctx]);
  a_record_index_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_state != CPL_IDLE && cpl_state != CPL_BUILD |->
      record_index == rec_index_flat[16*(3*int'(head_ctx)+int'(head_seq))+:16]);
  a_drain_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort == (drain_state == DRAIN_WAIT) && flush == (drain_state == DRAIN_POST));
  a_flush_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush |-> fetch_state inside {FETCH_IDLE, 3'd3, 3'd4});

  // Each record counts its taken entries, and the entry retired in the cycle before
  for (genvar r = 0; r < RECORDS; r++) begin : gen_open
    logic [1:0] taken;
    always_comb begin
      taken = 2'(retire_valid && 3 * int'(retire_key[CTX_W+1:2]) + int'(retire_key[1:0]) == r);
      for (int e = 0; e < 3; e++)
        if (state_of(2'(e)) != SLOT_FREE && record_of(2'(e)) == r) taken = taken + 2'd1;
    end

    a_open_count :
    assert property (@(posedge clk) disable iff (!rst_n) rec_open_flat[2*r+:2] == taken);
  end

  // A copy from the store ends within 17 cycles, beat writes included
  wire [4:0] stall_bound = (fetch_state == FETCH_BEATS) ? 5'(fetch_beat) :
      (fetch_state == FETCH_IDLE || fetch_state == FETCH_CHECK) ? 5'd8 : 5'd0;

  for (genvar e = 0; e < 3; e++) begin : gen_copy
    int load_cycles;
    always_ff @(posedge clk) begin
      if (!rst_n || state_of(2'(e)) != SLOT_LOAD) load_cycles <= 0;
      else load_cycles <= load_cycles + 1;
    end

    a_copy_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      state_of(2'(e)) == SLOT_LOAD |-> load_cycles < COPY_CYCLES_MAX);

    // A loading entry is the copy's, which has lost at most the overlapping fetch's beats
    a_entry_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
      (state_of(2'(e)) == SLOT_LOAD) == (copy_busy && copy_slot == 2'(e)));
    a_copy_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
      state_of(2'(e)) == SLOT_LOAD |-> copy_read_beat <= 4'd8 &&
        load_cycles <= int'(copy_read_beat) + int'(stall_bound) &&
        (copy_read_beat != 4'd8 || (copy_land_valid && copy_land_beat == 3'd7)));
  end

  // Entry states and contexts in range
  a_entry_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_of(2'd0) <= SLOT_END && state_of(2'd1) <= SLOT_END && state_of(2'd2) <= SLOT_END &&
    (state_of(2'd0) == SLOT_FREE || ctx_of(2'd0) < CONTEXTS) &&
    (state_of(2'd1) == SLOT_FREE || ctx_of(2'd1) < CONTEXTS) &&
    (state_of(2'd2) == SLOT_FREE || ctx_of(2'd2) < CONTEXTS));

  // Picks only at the look-ahead point, with nothing waiting to start
  a_pick_point :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_commit |-> seq_lookahead && !copy_busy && state_of(2'd0) != SLOT_LOAD &&
      state_of(2'd0) != SLOT_READY && state_of(2'd1) != SLOT_LOAD &&
      state_of(2'd1) != SLOT_READY && state_of(2'd2) != SLOT_LOAD &&
      state_of(2'd2) != SLOT_READY);

  // Dispatch and the neighbours' events name entries in the right state
  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start_valid |-> state_of(job_start_slot) == SLOT_READY);
  a_wr_done_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_job_done_valid |-> state_of(wr_job_done_slot) == SLOT_RUN);
  // A data response after its entry ended would be credited to no job, or to the entry's next one
  a_wr_resp_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_resp_valid |-> state_of(wr_resp_slot) == SLOT_RUN);
  a_pivot_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    pivot_valid |-> state_of(pivot_slot) == SLOT_RUN);

  // Errors of a slice cancel the later slices of its job within two cycles
  logic [2:0] error_hit;
  always_comb begin
    for (int e = 0; e < 3; e++) begin
      logic [1:0] slot;
      slot = 2'(e);
      error_hit[e] = state_of(slot) inside {SLOT_LOAD, SLOT_READY, SLOT_RUN} && (
          (rd_err_valid && rd_err_stream != `VMD_STREAM_DESC && state_of(rd_err_slot) == SLOT_RUN &&
           record_of(rd_err_slot) == record_of(slot) && first_of(slot) > first_of(rd_err_slot)) ||
          (wr_resp_valid && wr_resp_err && state_of(wr_resp_slot) == SLOT_RUN &&
           record_of(wr_resp_slot) == record_of(slot) && first_of(slot) > first_of(wr_resp_slot)) ||
          (wr_job_done_valid && wr_job_done_err && state_of(wr_job_done_slot) == SLOT_RUN &&
           record_of(wr_job_done_slot) == record_of(slot) &&
           first_of(slot) > first_of(wr_job_done_slot)));
    end
  end

  for (genvar e = 0; e < 3; e++) begin : gen_entry
    localparam logic [1:0] SLOT = 2'(e);

    a_cancel_time :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
      error_hit[e] && !flush |-> ##2 job_cancel[e] || state_of(SLOT) inside {SLOT_END, SLOT_FREE});
    a_cancel_no_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(job_start_valid) && job_start_slot == SLOT |-> !job_cancel[e]);
    a_fail_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_fail[e] || job_cancel[e] |-> state_of(SLOT) != SLOT_FREE);
    a_no_failed_replay :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush && !(wr_job_done_valid && wr_job_done_slot == SLOT) &&
      state_of(SLOT) inside {SLOT_READY, SLOT_RUN} && rec_failed[record_of(SLOT)] |=>
      state_of(SLOT) == SLOT_END);
    a_done_not_replayed :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_job_done_valid && wr_job_done_slot == SLOT |=> state_of(SLOT) == SLOT_END);
    a_entry_has_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      state_of(SLOT) != SLOT_FREE |-> rec_busy[record_of(SLOT)] &&
        rec_open_nonzero[record_of(SLOT)]);
  end

  // Abort holds until a flush, and a flush follows quiet units
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush |-> $past(rd_quiet && seq_quiet && array_quiet && solver_quiet && iter_quiet &&
                    dem_quiet && wr_quiet));
  a_abort_until_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(abort) |-> flush);
  a_abort_flush_announced :
  assert property (@(posedge clk) disable iff (!rst_n) abort_flush_next |=> abort || flush);
  a_abort_flush_unannounced :
  assert property (@(posedge clk) disable iff (!rst_n) !abort_flush_next |=> !abort && !flush);
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) desc_beat_valid |-> fetch_beats);

  // The newest entry counts as hinted once it has failed, ended or been freed
  wire [2:0] newest_state = state_of(newest_slot);
  wire newest_done = newest_state == SLOT_FREE || newest_state == SLOT_END || job_fail[newest_slot];

  a_newest_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_commit |=> !newest_hinted);
  a_newest_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pick_commit && !flush && (newest_done || (fetch_hint && fetch_hint_slot == newest_slot))
      |=> newest_hinted);
  a_newest_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush && (newest_state == SLOT_READY || newest_state == SLOT_RUN) |=> !newest_hinted);

  // A context fetches only after it has been at its fetch point since reset or its last request
  wire table_idle = (state_of(2'd0) == SLOT_FREE || state_of(2'd0) == SLOT_END) &&
      (state_of(2'd1) == SLOT_FREE || state_of(2'd1) == SLOT_END) &&
      (state_of(2'd2) == SLOT_FREE || state_of(2'd2) == SLOT_END);
  wire work_ending = slice_ready == '0 && (newest_hinted || table_idle);

  for (genvar c = 0; c < CONTEXTS; c++) begin : gen_point
    wire at_point = store_state[2*c+:2] == STORE_EMPTY && (pick_skip[c] || work_ending);
    logic point_seen;

    always_ff @(posedge clk) begin
      if (!rst_n) point_seen <= 1'b1;
      else if (fetch_alloc && int'(alloc_ctx) == c) point_seen <= 1'b0;
      else if (at_point) point_seen <= 1'b1;
    end

    a_fetch_point :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_alloc && int'(alloc_ctx) == c |-> point_seen);
    a_fetch_point_store :
    assert property (@(posedge clk) disable iff (!rst_n)
      fetch_alloc && int'(alloc_ctx) == c |=> store_state[2*c+:2] == STORE_FETCH);
  end

endmodule
