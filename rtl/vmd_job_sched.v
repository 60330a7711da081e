// Job scheduler

`include "vmd_defs.vh"

module vmd_job_sched #(
    // Implemented features, see vmd_desc_check
    parameter [4:0] FEATURES     = 5'b00000,
    parameter       MAX_ANTENNAS = 64,
    parameter       CONTEXTS     = 1
) (
    input wire clk,
    input wire rst_n,

    // Register file, context c at index c
    input  wire [                 CONTEXTS-1:0] ctrl_enable,
    input  wire [                 CONTEXTS-1:0] ctrl_abort,
    input  wire [ CONTEXTS*`VMD_AXI_ADDR_W-1:0] desc_base,
    input  wire [CONTEXTS*`VMD_RING_LOG2_W-1:0] desc_size,
    input  wire [ CONTEXTS*`VMD_RING_IDX_W-1:0] desc_prod,
    input  wire [ CONTEXTS*`VMD_RING_IDX_W-1:0] desc_cons,
    input  wire [ CONTEXTS*`VMD_AXI_ADDR_W-1:0] cpl_base,
    input  wire [CONTEXTS*`VMD_RING_LOG2_W-1:0] cpl_size,
    input  wire [ CONTEXTS*`VMD_RING_IDX_W-1:0] cpl_prod,
    input  wire [ CONTEXTS*`VMD_RING_IDX_W-1:0] cpl_cons,
    input  wire [               CONTEXTS*9-1:0] slice_prbs,
    input  wire [               CONTEXTS*4-1:0] weight,
    output wire [                 CONTEXTS-1:0] sched_idle,
    output wire [                 CONTEXTS-1:0] sched_busy,
    output wire [                 CONTEXTS-1:0] desc_cons_inc,
    output wire [                 CONTEXTS-1:0] cpl_event_valid,
    output wire [                         31:0] cpl_event_tag,
    output wire [            `VMD_STATUS_W-1:0] cpl_event_status,
    output wire [             `VMD_FIELD_W-1:0] cpl_event_detail,
    output wire [                         31:0] cpl_event_pivot_blocks,
    output wire [                 CONTEXTS-1:0] abort_done,
    output wire [                 CONTEXTS-1:0] fatal_valid,
    output wire [    CONTEXTS*`VMD_FATAL_W-1:0] fatal_cause,
    output wire [ CONTEXTS*`VMD_RING_IDX_W-1:0] fatal_index,

    // Descriptor read port
    output wire                       desc_req_valid,
    input  wire                       desc_req_ready,
    output wire [`VMD_AXI_ADDR_W-1:0] desc_req_addr,
    output wire [ `VMD_REQ_LEN_W-1:0] desc_req_len,
    output wire [    `VMD_SLOT_W-1:0] desc_req_slot,
    input  wire                       desc_beat_valid,
    input  wire [`VMD_AXI_DATA_W-1:0] desc_beat_data,
    input  wire                       desc_beat_last,
    input  wire                       desc_beat_err,
    input  wire [    `VMD_SLOT_W-1:0] desc_beat_slot,

    // Read errors
    input wire                       rd_err_valid,
    input wire [    `VMD_SLOT_W-1:0] rd_err_slot,
    input wire [  `VMD_STREAM_W-1:0] rd_err_stream,
    input wire [                1:0] rd_err_resp,
    input wire [`VMD_AXI_ADDR_W-1:0] rd_err_addr,

    // Job table and dispatch
    output wire [ `VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    output wire [`VMD_SLOTS*`VMD_SLICE_W-1:0] job_slice,
    output wire                               job_start_valid,
    input  wire                               job_start_ready,
    output wire [            `VMD_SLOT_W-1:0] job_start_slot,
    output wire [             `VMD_SLOTS-1:0] job_fail,
    output wire [             `VMD_SLOTS-1:0] job_cancel,
    input  wire                               seq_lookahead,
    input  wire                               fetch_hint,
    input  wire [            `VMD_SLOT_W-1:0] fetch_hint_slot,
    input  wire                               pivot_valid,
    input  wire [            `VMD_SLOT_W-1:0] pivot_slot,

    // Write engine
    input  wire                       wr_job_done_valid,
    input  wire [    `VMD_SLOT_W-1:0] wr_job_done_slot,
    input  wire                       wr_job_done_err,
    input  wire [                1:0] wr_job_err_resp,
    input  wire [`VMD_AXI_ADDR_W-1:0] wr_job_err_addr,
    input  wire [               31:0] wr_job_llr_bytes,
    input  wire                       wr_resp_valid,
    input  wire [    `VMD_SLOT_W-1:0] wr_resp_slot,
    input  wire                       wr_resp_err,
    input  wire [                1:0] wr_resp_code,
    input  wire [`VMD_AXI_ADDR_W-1:0] wr_resp_addr,
    input  wire [  `VMD_SLOTS*32-1:0] wr_llr_bytes,
    output wire                       cpl_valid,
    input  wire                       cpl_ready,
    output wire [`VMD_AXI_ADDR_W-1:0] cpl_addr,
    output wire [`VMD_AXI_DATA_W-1:0] cpl_data,
    input  wire                       cpl_done_valid,
    input  wire                       cpl_done_err,

    // Abort, named by the unit contracts
    /* verilator lint_off SYMRSVDWORD */
    output wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire abort_flush_next,
    input  wire rd_quiet,
    input  wire seq_quiet,
    input  wire array_quiet,
    input  wire solver_quiet,
    input  wire iter_quiet,
    input  wire dem_quiet,
    input  wire wr_quiet,
    output wire flush
);

  localparam SLOTS = `VMD_SLOTS;
  localparam SLOT_W = `VMD_SLOT_W;
  localparam CTX_W = (CONTEXTS > 2) ? 2 : 1;
  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;
  localparam SEQ_W = 2;
  localparam KEY_W = CTX_W + SEQ_W;
  localparam RECORDS = 3 * CONTEXTS;
  localparam REC_W = (CONTEXTS > 2) ? 4 : (CONTEXTS > 1) ? 3 : 2;

  // Record 3 c + n of context c and record count n
  function [REC_W-1:0] record_of(input [KEY_W-1:0] key);
    reg [REC_W-1:0] ctx_part;
    begin
      ctx_part  = {{(REC_W - CTX_W) {1'b0}}, key[KEY_W-1:SEQ_W]};
      record_of = (ctx_part << 1) + ctx_part + {{(REC_W - SEQ_W) {1'b0}}, key[SEQ_W-1:0]};
    end
  endfunction

  // Entry states, as in vmd_job_slot
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_LOAD = 3'd1;
  localparam [2:0] SLOT_READY = 3'd2;
  localparam [2:0] SLOT_RUN = 3'd3;
  localparam [2:0] SLOT_END = 3'd4;

  // Store states, as in vmd_job_fetch
  localparam [1:0] STORE_EMPTY = 2'd0;
  localparam [1:0] STORE_HOLD = 2'd3;

  // Drain states
  localparam [1:0] DRAIN_IDLE = 2'd0;
  localparam [1:0] DRAIN_ARM = 2'd1;
  localparam [1:0] DRAIN_WAIT = 2'd2;
  localparam [1:0] DRAIN_POST = 2'd3;

  // Entry fields
  wire [2:0] slot_state[0:SLOTS-1];
  wire [CTX_W-1:0] slot_ctx[0:SLOTS-1];
  wire [SEQ_W-1:0] slot_seq[0:SLOTS-1];
  wire [8:0] slot_first[0:SLOTS-1];
  wire [8:0] slot_prbs[0:SLOTS-1];
  wire [31:0] slot_end_llr[0:SLOTS-1];
  wire [15:0] slot_end_pivots[0:SLOTS-1];
  wire slot_end_aborted[0:SLOTS-1];
  wire [SLOTS-1:0] slot_cancelled;
  wire [SLOTS-1:0] slot_free_vec;
  wire [SLOTS-1:0] slot_waiting_vec;
  wire [SLOTS-1:0] slot_end_vec;
  wire [SLOTS-1:0] cancel_now;
  // Entry and record state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*SLOTS-1:0] slot_state_flat;
  wire [CTX_W*SLOTS-1:0] slot_ctx_flat;
  wire [SEQ_W*SLOTS-1:0] slot_seq_flat;
  wire [9*SLOTS-1:0] slot_first_flat;
  wire [RECORDS-1:0] rec_open_nonzero;
  wire [IDX_W*RECORDS-1:0] rec_index_flat;
  wire [2*RECORDS-1:0] rec_open_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Record fields
  wire [RECORDS-1:0] rec_busy;
  wire [RECORDS-1:0] rec_ready;
  wire [RECORDS-1:0] rec_failed;
  wire [RECORDS-1:0] rec_invalid;
  wire [RECORDS-1:0] rec_failed_write;
  wire [RECORDS-1:0] rec_aborted;
  wire [31:0] rec_tag[0:RECORDS-1];
  wire [IDX_W-1:0] rec_index[0:RECORDS-1];
  wire [`VMD_FIELD_W-1:0] rec_field[0:RECORDS-1];
  wire [3:0] rec_detail[0:RECORDS-1];
  wire [ADDR_W-1:0] rec_addr[0:RECORDS-1];
  wire [31:0] rec_llr_bytes[0:RECORDS-1];
  wire [31:0] rec_pivots[0:RECORDS-1];
  wire [31:0] rec_cycles[0:RECORDS-1];

  // Per-context state
  wire [CONTEXTS-1:0] ctx_busy;
  wire [CONTEXTS-1:0] ctx_stop;
  wire [CONTEXTS-1:0] ctx_has_run;
  wire [CONTEXTS-1:0] store_clear;
  wire [CONTEXTS-1:0] slice_ready;
  wire [CONTEXTS-1:0] gate_open;
  wire [CONTEXTS-1:0] cpl_failed;
  wire [CONTEXTS-1:0] fatal_desc_fire;
  wire [CONTEXTS*SEQ_W-1:0] write_seq;
  wire [CONTEXTS-1:0] head_ready_vec;
  reg [CONTEXTS-1:0] kill_reg;
  reg [CONTEXTS-1:0] abort_done_reg;
  reg [CONTEXTS-1:0] abort_seen_reg;
  reg [CONTEXTS-1:0] cpl_space_reg;
  reg [CONTEXTS-1:0] fatal_valid_reg;

  // Drain and flush
  reg [1:0] drain_state_reg;
  reg abort_reg;
  reg flush_reg;
  reg quiet_reg;
  reg abort_flush_next_reg;
  wire need_drain = |(ctx_stop & ctx_has_run);
  wire drain_idle = drain_state_reg == DRAIN_IDLE && !need_drain;
  // Count quiet only under abort, so both samples that release the flush fall inside it
  wire all_quiet = abort_reg & rd_quiet & seq_quiet & array_quiet & solver_quiet & iter_quiet &
      dem_quiet & wr_quiet;

  // Descriptor fetch
  wire fetch_alloc;
  wire [CTX_W-1:0] fetch_ctx;
  wire [SEQ_W-1:0] fetch_rec_seq;
  wire fetch_requesting;
  wire fetch_release;
  wire fetch_tag_valid;
  wire check_finish;
  wire [`VMD_FIELD_W-1:0] check_field;
  wire fetch_idle;
  wire fetch_settled;
  wire beat_write;
  wire [2:0] beat_index;
  wire [CONTEXTS*2-1:0] store_state;
  wire [CONTEXTS*SEQ_W-1:0] store_seq;
  wire [CONTEXTS*9-1:0] store_next_first;
  wire [CONTEXTS*9-1:0] store_left;
  wire [CONTEXTS*10-1:0] store_slice_len;
  wire [CONTEXTS*SEQ_W-1:0] fetch_seq;
  wire [CONTEXTS-1:0] stop_pending;
  wire [CONTEXTS*IDX_W-1:0] stop_index;
  wire [CONTEXTS-1:0] record_free;
  wire [CONTEXTS-1:0] copy_ctx;

  // Pick
  wire pick_commit;
  wire [CTX_W-1:0] pick_ctx;
  wire [SEQ_W-1:0] pick_seq;
  wire [8:0] pick_first;
  wire [8:0] pick_prbs;
  wire pick_last;
  wire [CONTEXTS-1:0] pick_skip;
  reg [SLOT_W-1:0] newest_slot_reg;
  reg newest_hinted_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire pick_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire copy_busy;
  wire copy_done;
  wire [SLOT_W-1:0] copy_done_slot;
  wire [SLOTS-1:0] copy_abort;

  vmd_job_fetch #(
      .FEATURES    (FEATURES),
      .MAX_ANTENNAS(MAX_ANTENNAS),
      .CONTEXTS    (CONTEXTS)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_enable     (ctrl_enable),
      .desc_base       (desc_base),
      .desc_prod       (desc_prod),
      .desc_cons       (desc_cons),
      .slice_prbs      (slice_prbs),
      .ctx_stop        (ctx_stop),
      .ctx_halt        (fatal_valid_reg),
      .cpl_failed      (cpl_failed),
      .fatal_desc_fire (fatal_desc_fire),
      .drain_idle      (drain_idle),
      .drain_level     (abort_reg),
      .flush           (flush_reg),
      .record_free     (record_free),
      .cpl_space       (cpl_space_reg),
      .gate_open       (gate_open),
      .copy_ctx        (copy_ctx),
      .store_clear     (store_clear),
      .pick_commit     (pick_commit),
      .pick_ctx        (pick_ctx),
      .pick_prbs       (pick_prbs),
      .pick_last       (pick_last),
      .desc_req_valid  (desc_req_valid),
      .desc_req_ready  (desc_req_ready),
      .desc_req_addr   (desc_req_addr),
      .desc_req_len    (desc_req_len),
      .desc_req_slot   (desc_req_slot),
      .desc_beat_valid (desc_beat_valid),
      .desc_beat_data  (desc_beat_data),
      .desc_beat_err   (desc_beat_err),
      .desc_cons_inc   (desc_cons_inc),
      .beat_write      (beat_write),
      .beat_index      (beat_index),
      .store_state     (store_state),
      .store_seq       (store_seq),
      .store_next_first(store_next_first),
      .store_left      (store_left),
      .store_slice_len (store_slice_len),
      .fetch_seq       (fetch_seq),
      .fetch_alloc     (fetch_alloc),
      .fetch_ctx       (fetch_ctx),
      .fetch_rec_seq   (fetch_rec_seq),
      .fetch_requesting(fetch_requesting),
      .fetch_release   (fetch_release),
      .fetch_tag_valid (fetch_tag_valid),
      .check_finish    (check_finish),
      .check_field     (check_field),
      .fetch_idle      (fetch_idle),
      .fetch_settled   (fetch_settled),
      .stop_pending    (stop_pending),
      .stop_index      (stop_index)
  );

  // Pick a slice at the channel look-ahead point into a free entry
  wire pick_point = seq_lookahead && slot_free_vec != {SLOTS{1'b0}} &&
      slot_waiting_vec == {SLOTS{1'b0}} && !copy_busy && drain_idle && !flush_reg;

  vmd_job_pick #(
      .CONTEXTS(CONTEXTS)
  ) u_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_ready     (slice_ready),
      .pick_point      (pick_point),
      .weight          (weight),
      .store_seq       (store_seq),
      .store_next_first(store_next_first),
      .store_left      (store_left),
      .store_slice_len (store_slice_len),
      .pick_busy       (pick_busy),
      .pick_commit     (pick_commit),
      .pick_ctx        (pick_ctx),
      .pick_seq        (pick_seq),
      .pick_first      (pick_first),
      .pick_prbs       (pick_prbs),
      .pick_last       (pick_last),
      .pick_skip       (pick_skip)
  );

  // Lowest free entry takes the pick
  wire [SLOT_W-1:0] free_slot = slot_free_vec[0] ? 2'd0 : slot_free_vec[1] ? 2'd1 : 2'd2;

  // Track whether the entry picked last has given its fetch hint
  wire [2:0] newest_state = slot_state[newest_slot_reg];
  wire newest_flushed = flush_reg && (newest_state == SLOT_READY || newest_state == SLOT_RUN);
  // A failed, ended or freed entry gives no hint, so it counts as hinted
  wire newest_done = newest_state == SLOT_FREE || newest_state == SLOT_END ||
      job_fail[newest_slot_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      newest_slot_reg   <= {SLOT_W{1'b0}};
      newest_hinted_reg <= 1'b1;
    end else if (pick_commit) begin
      newest_slot_reg   <= free_slot;
      newest_hinted_reg <= 1'b0;
    end else if (newest_flushed) begin
      // Clear at a flush; a replayed slice hints again, and an ended one sets it a cycle later
      newest_hinted_reg <= 1'b0;
    end else if ((fetch_hint && fetch_hint_slot == newest_slot_reg) || newest_done) begin
      newest_hinted_reg <= 1'b1;
    end
  end

  // With no slice ready, fetch once the work in hand nears its end or has ended
  wire table_idle = (slot_free_vec | slot_end_vec) == {SLOTS{1'b1}};
  wire work_ending = slice_ready == {CONTEXTS{1'b0}} && (newest_hinted_reg || table_idle);

  vmd_job_store #(
      .CONTEXTS(CONTEXTS)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_write    (beat_write),
      .beat_ctx      (fetch_ctx),
      .beat_index    (beat_index),
      .beat_data     (desc_beat_data),
      .copy_start    (pick_commit),
      .copy_slot     (free_slot),
      .copy_from     (pick_ctx),
      .copy_abort    (copy_abort),
      .copy_busy     (copy_busy),
      .copy_ctx      (copy_ctx),
      .copy_done     (copy_done),
      .copy_done_slot(copy_done_slot),
      .job_desc      (job_desc)
  );

  // Pick order of the entries: older_reg[i][j] is set when i was picked before j
  reg [SLOTS-1:0] older_reg[0:SLOTS-1];
  reg job_start_valid_reg;
  reg [SLOT_W-1:0] job_start_slot_reg;
  wire [SLOTS-1:0] offerable;
  wire [SLOTS-1:0] oldest;
  wire dispatch_fire = job_start_valid_reg && job_start_ready && !flush_reg;

  genvar slot_g;
  genvar other_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : gen_order
      wire [SLOTS-1:0] ahead;
      for (other_g = 0; other_g < SLOTS; other_g = other_g + 1) begin : gen_ahead
        assign ahead[other_g] = offerable[other_g] && older_reg[other_g][slot_g];
      end
      assign oldest[slot_g] = offerable[slot_g] && ahead == {SLOTS{1'b0}};

      always @(posedge clk) begin
        if (!rst_n) begin
          older_reg[slot_g] <= {SLOTS{1'b0}};
        end else if (pick_commit) begin
          if (free_slot == slot_g) begin
            older_reg[slot_g] <= {SLOTS{1'b0}};
          end else begin
            older_reg[slot_g][free_slot] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // Offer the oldest ready entry
  wire [SLOT_W-1:0] oldest_slot = oldest[0] ? 2'd0 : oldest[1] ? 2'd1 : 2'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_start_valid_reg <= 1'b0;
      job_start_slot_reg  <= {SLOT_W{1'b0}};
    end else if (flush_reg) begin
      job_start_valid_reg <= 1'b0;
    end else if (job_start_valid_reg) begin
      if (job_start_ready) begin
        job_start_valid_reg <= 1'b0;
      end
    end else if (oldest != {SLOTS{1'b0}} && !abort_reg) begin
      job_start_valid_reg <= 1'b1;
      job_start_slot_reg  <= oldest_slot;
    end
  end

  assign job_start_valid = job_start_valid_reg;
  assign job_start_slot  = job_start_slot_reg;

  // Register the slice errors: read data, write responses and ends with an error
  reg rd_e_valid_reg;
  reg [SLOT_W-1:0] rd_e_slot_reg;
  reg [3:0] rd_e_detail_reg;
  reg [ADDR_W-1:0] rd_e_addr_reg;
  reg wr_e_valid_reg;
  reg [SLOT_W-1:0] wr_e_slot_reg;
  reg [3:0] wr_e_detail_reg;
  reg [ADDR_W-1:0] wr_e_addr_reg;
  reg dn_e_valid_reg;
  reg [SLOT_W-1:0] dn_e_slot_reg;
  reg [3:0] dn_e_detail_reg;
  reg [ADDR_W-1:0] dn_e_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_e_valid_reg <= 1'b0;
      wr_e_valid_reg <= 1'b0;
      dn_e_valid_reg <= 1'b0;
    end else begin
      rd_e_valid_reg <= rd_err_valid && rd_err_stream != `VMD_STREAM_DESC &&
          slot_state[rd_err_slot] == SLOT_RUN && !flush_reg;
      wr_e_valid_reg <= wr_resp_valid && wr_resp_err && slot_state[wr_resp_slot] == SLOT_RUN &&
          !flush_reg;
      dn_e_valid_reg <= wr_job_done_valid && wr_job_done_err &&
          slot_state[wr_job_done_slot] == SLOT_RUN;
    end
  end

  always @(posedge clk) begin
    rd_e_slot_reg   <= rd_err_slot;
    rd_e_detail_reg <= {rd_err_stream, rd_err_resp};
    rd_e_addr_reg   <= {rd_err_addr[ADDR_W-1:`VMD_BEAT_SHIFT], {`VMD_BEAT_SHIFT{1'b0}}};
    wr_e_slot_reg   <= wr_resp_slot;
    wr_e_detail_reg <= {`VMD_STREAM_WRITE, wr_resp_code};
    wr_e_addr_reg   <= wr_resp_addr;
    dn_e_slot_reg   <= wr_job_done_slot;
    dn_e_detail_reg <= {`VMD_STREAM_WRITE, wr_job_err_resp};
    dn_e_addr_reg   <= wr_job_err_addr;
  end

  // Keys of the failing slices; of two in one job the lower first PRB wins
  wire [KEY_W-1:0] rd_key = {slot_ctx[rd_e_slot_reg], slot_seq[rd_e_slot_reg]};
  wire [KEY_W-1:0] wr_key = {slot_ctx[wr_e_slot_reg], slot_seq[wr_e_slot_reg]};
  wire [KEY_W-1:0] dn_key = {slot_ctx[dn_e_slot_reg], slot_seq[dn_e_slot_reg]};
  wire [8:0] rd_first = slot_first[rd_e_slot_reg];
  wire [8:0] wr_first = slot_first[wr_e_slot_reg];
  wire [8:0] dn_first = slot_first[dn_e_slot_reg];
  wire rd_win = rd_e_valid_reg &&
      !(wr_e_valid_reg && wr_key == rd_key && wr_first < rd_first) &&
      !(dn_e_valid_reg && dn_key == rd_key && dn_first < rd_first);
  wire wr_win = wr_e_valid_reg &&
      !(rd_e_valid_reg && rd_key == wr_key && rd_first <= wr_first) &&
      !(dn_e_valid_reg && dn_key == wr_key && dn_first < wr_first);
  wire dn_win = dn_e_valid_reg &&
      !(rd_e_valid_reg && rd_key == dn_key && rd_first <= dn_first) &&
      !(wr_e_valid_reg && wr_key == dn_key && wr_first <= dn_first);

  // Cancel the later slices of a failing job
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : gen_cancel
      wire [KEY_W-1:0] key = {slot_ctx[slot_g], slot_seq[slot_g]};
      wire taken = slot_state[slot_g] == SLOT_LOAD || slot_state[slot_g] == SLOT_READY ||
          slot_state[slot_g] == SLOT_RUN;
      assign cancel_now[slot_g] = taken &&
          ((rd_e_valid_reg && rd_key == key && slot_first[slot_g] > rd_first) ||
           (wr_e_valid_reg && wr_key == key && slot_first[slot_g] > wr_first) ||
           (dn_e_valid_reg && dn_key == key && slot_first[slot_g] > dn_first));
    end
  endgenerate

  // Retire one ended entry a cycle into its record
  reg retire_valid_reg;
  reg [KEY_W-1:0] retire_key_reg;
  reg [31:0] retire_llr_reg;
  reg [15:0] retire_pivots_reg;
  reg retire_aborted_reg;
  wire [SLOTS-1:0] retire_pick = slot_end_vec & ~(slot_end_vec << 1) & ~(slot_end_vec << 2);
  wire [SLOT_W-1:0] retire_slot = retire_pick[0] ? 2'd0 : retire_pick[1] ? 2'd1 : 2'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid_reg <= 1'b0;
    end else begin
      retire_valid_reg <= slot_end_vec != {SLOTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    retire_key_reg     <= {slot_ctx[retire_slot], slot_seq[retire_slot]};
    retire_llr_reg     <= slot_end_llr[retire_slot];
    retire_pivots_reg  <= slot_end_pivots[retire_slot];
    retire_aborted_reg <= slot_end_aborted[retire_slot];
  end

  // Job table entries
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : gen_slot
      wire offered = job_start_valid_reg && job_start_slot_reg == slot_g;
      wire [KEY_W-1:0] key = {slot_ctx[slot_g], slot_seq[slot_g]};
      wire stop = ctx_stop[slot_ctx[slot_g]];
      // An error still in its register stage fails the job for the flush as well
      wire error_here = (rd_e_valid_reg && rd_key == key) || (wr_e_valid_reg && wr_key == key) ||
          (dn_e_valid_reg && dn_key == key);

      vmd_job_slot #(
          .CTX_W(CTX_W)
      ) u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(pick_commit && free_slot == slot_g),
          .alloc_ctx(pick_ctx),
          .alloc_seq(pick_seq),
          .alloc_first(pick_first),
          .alloc_prbs(pick_prbs),
          .copy_done(copy_done && copy_done_slot == slot_g),
          .offered(offered),
          .started(dispatch_fire && job_start_slot_reg == slot_g),
          .stop(stop),
          .cancel_now(cancel_now[slot_g]),
          .read_error       (rd_err_valid && rd_err_slot == slot_g &&
                             rd_err_stream != `VMD_STREAM_DESC && !flush_reg),
          .pivot(pivot_valid && pivot_slot == slot_g),
          .write_done(wr_job_done_valid && wr_job_done_slot == slot_g),
          .write_llr_bytes(wr_job_llr_bytes),
          .flush(flush_reg),
          .flush_abort(stop),
          .record_failed(rec_failed[record_of(key)] || error_here),
          .written_llr_bytes(wr_llr_bytes[32*slot_g+:32]),
          .retire(retire_pick[slot_g]),
          .state(slot_state[slot_g]),
          .ctx(slot_ctx[slot_g]),
          .seq(slot_seq[slot_g]),
          .first(slot_first[slot_g]),
          .prbs(slot_prbs[slot_g]),
          .fail(job_fail[slot_g]),
          .cancelled(slot_cancelled[slot_g]),
          .end_llr_bytes(slot_end_llr[slot_g]),
          .end_pivots(slot_end_pivots[slot_g]),
          .end_aborted(slot_end_aborted[slot_g])
      );

      assign slot_free_vec[slot_g] = slot_state[slot_g] == SLOT_FREE;
      assign slot_waiting_vec[slot_g] = slot_state[slot_g] == SLOT_LOAD ||
          slot_state[slot_g] == SLOT_READY;
      assign slot_end_vec[slot_g] = slot_state[slot_g] == SLOT_END;
      assign offerable[slot_g] = slot_state[slot_g] == SLOT_READY && !stop &&
          !cancel_now[slot_g] && !slot_cancelled[slot_g];
      assign copy_abort[slot_g] = slot_state[slot_g] == SLOT_LOAD && (stop || cancel_now[slot_g]);
      assign job_cancel[slot_g] = slot_cancelled[slot_g];
      assign job_slice[`VMD_SLICE_W*slot_g+:`VMD_SLICE_W] = {slot_prbs[slot_g], slot_first[slot_g]};
      assign slot_state_flat[3*slot_g+:3] = slot_state[slot_g];
      assign slot_ctx_flat[CTX_W*slot_g+:CTX_W] = slot_ctx[slot_g];
      assign slot_seq_flat[SEQ_W*slot_g+:SEQ_W] = slot_seq[slot_g];
      assign slot_first_flat[9*slot_g+:9] = slot_first[slot_g];
    end
  endgenerate

  // Completion writer
  wire [CTX_W-1:0] head_ctx;
  wire [SEQ_W-1:0] head_seq;
  wire [KEY_W-1:0] head_key = {head_ctx, head_seq};
  wire cpl_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] cpl_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEQ_W-1:0] event_seq;
  wire [IDX_W-1:0] cpl_failed_index;

  vmd_job_cpl #(
      .CONTEXTS(CONTEXTS)
  ) u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_base          (cpl_base),
      .cpl_prod          (cpl_prod),
      .record_ready      (head_ready_vec),
      .kill              (kill_reg),
      .ctx_busy          (ctx_busy),
      .fetch_seq         (fetch_seq),
      .write_seq         (write_seq),
      .head_ctx          (head_ctx),
      .head_seq          (head_seq),
      .head_tag          (rec_tag[record_of(head_key)]),
      .head_invalid      (rec_invalid[record_of(head_key)]),
      .head_field        (rec_field[record_of(head_key)]),
      .head_failed       (rec_failed[record_of(head_key)]),
      .head_failed_write (rec_failed_write[record_of(head_key)]),
      .head_failed_detail(rec_detail[record_of(head_key)]),
      .head_failed_addr  (rec_addr[record_of(head_key)]),
      .head_aborted      (rec_aborted[record_of(head_key)]),
      .head_llr_bytes    (rec_llr_bytes[record_of(head_key)]),
      .head_pivots       (rec_pivots[record_of(head_key)]),
      .head_cycles       (rec_cycles[record_of(head_key)]),
      .head_index        (rec_index[record_of(head_key)]),
      .cpl_valid         (cpl_valid),
      .cpl_ready         (cpl_ready),
      .cpl_addr          (cpl_addr),
      .cpl_data          (cpl_data),
      .cpl_done_valid    (cpl_done_valid),
      .cpl_done_err      (cpl_done_err),
      .cpl_failed        (cpl_failed),
      .cpl_failed_index  (cpl_failed_index),
      .cpl_idle          (cpl_idle),
      .cpl_state         (cpl_state),
      .event_valid       (cpl_event_valid),
      .event_seq         (event_seq),
      .event_tag         (cpl_event_tag),
      .event_status      (cpl_event_status),
      .event_detail      (cpl_event_detail),
      .event_pivot_blocks(cpl_event_pivot_blocks)
  );

  // Job records, three per context by record count
  wire [KEY_W-1:0] fetch_key = {fetch_ctx, fetch_rec_seq};
  wire [KEY_W-1:0] pick_key = {pick_ctx, pick_seq};
  wire [KEY_W-1:0] resp_key = {slot_ctx[wr_resp_slot], slot_seq[wr_resp_slot]};
  wire resp_run = wr_resp_valid && slot_state[wr_resp_slot] == SLOT_RUN;

  genvar rec_g;
  generate
    for (rec_g = 0; rec_g < RECORDS; rec_g = rec_g + 1) begin : gen_rec
      localparam integer REC_CTX = rec_g / 3;
      localparam integer REC_INDEX = rec_g % 3;
      localparam [SEQ_W-1:0] REC_SEQ = REC_INDEX[SEQ_W-1:0];
      localparam [KEY_W-1:0] REC_KEY = {REC_CTX[CTX_W-1:0], REC_SEQ};
      wire is_fetch = fetch_key == REC_KEY;
      wire stop = ctx_stop[REC_CTX];
      wire store_held = store_state[2*REC_CTX+:2] == STORE_HOLD &&
          store_seq[SEQ_W*REC_CTX+:SEQ_W] == REC_SEQ;
      wire error_rd = rd_win && rd_key == REC_KEY;
      wire error_wr = wr_win && wr_key == REC_KEY;
      wire error_dn = dn_win && dn_key == REC_KEY;
      wire [1:0] open;

      vmd_job_record u_record (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(fetch_alloc && is_fetch),
          .alloc_index(desc_cons[IDX_W*REC_CTX+:IDX_W]),
          .requesting(fetch_requesting && is_fetch),
          .release_fetch((fetch_release && is_fetch) || (kill_reg[REC_CTX] && rec_ready[rec_g])),
          .tag_valid(fetch_tag_valid && is_fetch),
          .tag_data(desc_beat_data[`VMD_D_TAG]),
          .checked(check_finish && is_fetch),
          .check_field(check_field),
          .pick(pick_commit && pick_key == REC_KEY),
          .pick_last(pick_last),
          .retire(retire_valid_reg && retire_key_reg == REC_KEY),
          .retire_llr_bytes(retire_llr_reg),
          .retire_pivots(retire_pivots_reg),
          .retire_aborted(retire_aborted_reg),
          .slice_resp(resp_run && resp_key == REC_KEY),
          .error_valid(error_rd || error_wr || error_dn),
          .error_write(!error_rd),
          .error_detail(error_rd ? rd_e_detail_reg : error_wr ? wr_e_detail_reg : dn_e_detail_reg),
          .error_addr(error_rd ? rd_e_addr_reg : error_wr ? wr_e_addr_reg : dn_e_addr_reg),
          .abort_close     (stop && (store_held || (check_finish && is_fetch &&
                                                    check_field == `VMD_FIELD_NONE))),
          .written(cpl_event_valid[REC_CTX] && event_seq == REC_SEQ),
          .busy(rec_busy[rec_g]),
          .ready(rec_ready[rec_g]),
          .failed(rec_failed[rec_g]),
          .invalid(rec_invalid[rec_g]),
          .open(open),
          .tag(rec_tag[rec_g]),
          .index(rec_index[rec_g]),
          .field(rec_field[rec_g]),
          .failed_write(rec_failed_write[rec_g]),
          .failed_detail(rec_detail[rec_g]),
          .failed_addr(rec_addr[rec_g]),
          .aborted(rec_aborted[rec_g]),
          .llr_bytes(rec_llr_bytes[rec_g]),
          .pivots(rec_pivots[rec_g]),
          .cycles(rec_cycles[rec_g])
      );

      assign rec_open_nonzero[rec_g] = open != 2'd0;
      assign rec_index_flat[IDX_W*rec_g+:IDX_W] = rec_index[rec_g];
      assign rec_open_flat[2*rec_g+:2] = open;
    end
  endgenerate

  // Per-context terms
  genvar ctx_g;
  generate
    for (ctx_g = 0; ctx_g < CONTEXTS; ctx_g = ctx_g + 1) begin : gen_ctx
      localparam [7:0] CTX_ID = ctx_g;
      wire [IDX_W-1:0] prod = cpl_prod[IDX_W*ctx_g+:IDX_W];
      wire [IDX_W-1:0] cons = cpl_cons[IDX_W*ctx_g+:IDX_W];
      wire [IDX_W-1:0] mask = ~({IDX_W{1'b1}} << cpl_size[`VMD_RING_LOG2_W*ctx_g+:`VMD_RING_LOG2_W]);
      wire [IDX_W-1:0] free_entries = (cons - prod - 1'b1) & mask;
      wire [2:0] busy_here = rec_busy[3*ctx_g+:3];
      wire [2:0] ready_here = rec_ready[3*ctx_g+:3];
      wire [SEQ_W-1:0] fetch_count = fetch_seq[SEQ_W*ctx_g+:SEQ_W];
      wire [SEQ_W-1:0] write_count = write_seq[SEQ_W*ctx_g+:SEQ_W];
      wire [1:0] reserved = {1'b0, busy_here[0]} + {1'b0, busy_here[1]} + {1'b0, busy_here[2]};
      wire [SLOTS-1:0] run_here;
      wire held = store_state[2*ctx_g+:2] == STORE_HOLD;
      wire [KEY_W-1:0] held_key = {CTX_ID[CTX_W-1:0], store_seq[SEQ_W*ctx_g+:SEQ_W]};
      wire held_fails = (rd_e_valid_reg && rd_key == held_key) ||
          (wr_e_valid_reg && wr_key == held_key) || (dn_e_valid_reg && dn_key == held_key);

      for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : gen_run
        assign run_here[slot_g] = slot_ctx[slot_g] == ctx_g &&
            (slot_state[slot_g] == SLOT_RUN ||
             (job_start_valid_reg && job_start_slot_reg == slot_g));
      end

      assign ctx_busy[ctx_g] = busy_here != 3'd0;
      assign ctx_stop[ctx_g] = ctrl_abort[ctx_g] || kill_reg[ctx_g];
      assign ctx_has_run[ctx_g] = run_here != {SLOTS{1'b0}};
      assign store_clear[ctx_g] = held && (ctx_stop[ctx_g] || held_fails);
      assign slice_ready[ctx_g] = held && !store_clear[ctx_g];
      assign record_free[ctx_g] = !busy_here[fetch_count];
      assign head_ready_vec[ctx_g] = ready_here[write_count];
      assign gate_open[ctx_g] = store_state[2*ctx_g+:2] == STORE_EMPTY &&
          (pick_skip[ctx_g] || work_ending);
      assign fatal_desc_fire[ctx_g] = stop_pending[ctx_g] && !ctx_busy[ctx_g];

      always @(posedge clk) begin
        if (!rst_n) begin
          cpl_space_reg[ctx_g]   <= 1'b0;
          kill_reg[ctx_g]        <= 1'b0;
          abort_done_reg[ctx_g]  <= 1'b0;
          abort_seen_reg[ctx_g]  <= 1'b0;
          fatal_valid_reg[ctx_g] <= 1'b0;
        end else begin
          // Free entries beyond the ones reserved by jobs in flight
          cpl_space_reg[ctx_g] <= free_entries > {{(IDX_W - 2) {1'b0}}, reserved};

          // A failed record write stops the context and drops its records
          if (cpl_failed[ctx_g]) begin
            kill_reg[ctx_g] <= 1'b1;
          end else if (!ctx_busy[ctx_g]) begin
            kill_reg[ctx_g] <= 1'b0;
          end

          // An abort is done once the context has no job in flight
          abort_done_reg[ctx_g]  <= ctrl_abort[ctx_g] && !abort_done_reg[ctx_g] && !ctx_busy[ctx_g];
          abort_seen_reg[ctx_g]  <= ctrl_abort[ctx_g] && !abort_done_reg[ctx_g] && ctx_busy[ctx_g];
          fatal_valid_reg[ctx_g] <= cpl_failed[ctx_g] || fatal_desc_fire[ctx_g];
        end
      end

      // Fatal cause and index
      reg [`VMD_FATAL_W-1:0] fatal_cause_reg;
      reg [IDX_W-1:0] fatal_index_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          fatal_cause_reg <= `VMD_FATAL_NONE;
          fatal_index_reg <= {IDX_W{1'b0}};
        end else if (cpl_failed[ctx_g]) begin
          fatal_cause_reg <= `VMD_FATAL_CPL_WRITE;
          fatal_index_reg <= cpl_failed_index;
        end else if (fatal_desc_fire[ctx_g]) begin
          fatal_cause_reg <= `VMD_FATAL_DESC_READ;
          fatal_index_reg <= stop_index[IDX_W*ctx_g+:IDX_W];
        end
      end

      assign fatal_cause[`VMD_FATAL_W*ctx_g+:`VMD_FATAL_W] = fatal_cause_reg;
      assign fatal_index[IDX_W*ctx_g+:IDX_W] = fatal_index_reg;

      // Busy until CPL_PROD has taken the last record, so a ring write never meets the advance
      assign sched_busy[ctx_g] = ctx_busy[ctx_g];
      assign sched_idle[ctx_g] = !ctx_busy[ctx_g] && !abort_seen_reg[ctx_g] && !kill_reg[ctx_g];
    end
  endgenerate

  assign fatal_valid = fatal_valid_reg;
  assign abort_done  = abort_done_reg;

  // Drain the pipeline for contexts that stop with slices computing
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_state_reg      <= DRAIN_IDLE;
      abort_reg            <= 1'b0;
      flush_reg            <= 1'b0;
      quiet_reg            <= 1'b0;
      abort_flush_next_reg <= 1'b0;
    end else begin
      flush_reg            <= 1'b0;
      quiet_reg            <= all_quiet && fetch_settled;
      abort_flush_next_reg <= 1'b0;
      case (drain_state_reg)
        DRAIN_IDLE: begin
          if (need_drain) begin
            drain_state_reg      <= DRAIN_ARM;
            abort_flush_next_reg <= 1'b1;
          end
        end
        DRAIN_ARM: begin
          // Raise abort a cycle after the announcement, so the announcement leaves a flop
          drain_state_reg      <= DRAIN_WAIT;
          abort_reg            <= 1'b1;
          abort_flush_next_reg <= 1'b1;
        end
        DRAIN_WAIT: begin
          // Quiet must hold for two cycles so a last beat in flight is seen first
          if (quiet_reg && all_quiet && fetch_settled) begin
            drain_state_reg <= DRAIN_POST;
            abort_reg       <= 1'b0;
            flush_reg       <= 1'b1;
          end else begin
            abort_flush_next_reg <= 1'b1;
          end
        end
        default: begin
          drain_state_reg <= DRAIN_IDLE;
        end
      endcase
    end
  end

  // Abort or flush in the next cycle, for the read engine's registered request readies
  assign abort_flush_next = abort_flush_next_reg;
  assign abort = abort_reg;
  assign flush = flush_reg;

  // Inputs that carry no state here; delivery order already names the beat and context
  wire unused_inputs = &{1'b0, desc_size, desc_beat_last, desc_beat_slot, fetch_idle, cpl_idle,
                         rd_err_addr[`VMD_BEAT_SHIFT-1:0]};

endmodule
