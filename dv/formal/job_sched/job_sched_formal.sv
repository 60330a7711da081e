// Job scheduler proof harness

`include "vmd_defs.vh"

module job_sched_formal (
    input wire         clk,
    input wire         rst_n,
    // Free environment choices
    input wire         env_abort,
    input wire         env_enable,
    input wire         env_desc_ready,
    input wire         env_beat,
    input wire         env_beat_err,
    input wire         env_drop,
    input wire [511:0] env_beat_data,
    input wire         env_start_ready,
    input wire         env_hint,
    input wire         env_rd_err,
    input wire [  1:0] env_rd_stream,
    input wire         env_done,
    input wire         env_done_err,
    input wire         env_resp,
    input wire         env_cpl_ready,
    input wire         env_cpl_done,
    input wire         env_cpl_err,
    input wire [  3:0] env_quiet
);

  // Environment timers force progress within this many cycles
  localparam integer PATIENCE = 3;
  // Cycles a consumed job may wait for its record. The longest wait is an abort
  // that must first see the eight beats of a fetch in flight, each up to
  // PATIENCE + 1 cycles apart, before it can flush.
  localparam integer BOUND = 64;
  // Cycles between records while no abort or halt is under way
  localparam integer CALM_BOUND = 40;
  localparam integer JOBS = 2;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;

  // Reset in the first cycle only
  always @(*) begin
    assume (init_reg ? !rst_n : rst_n);
  end

  // ---------------------------------------------------------------------------
  // Register file: two descriptors posted in a four-entry ring
  // ---------------------------------------------------------------------------

  reg ctrl_enable_reg;
  reg ctrl_abort_reg;
  reg [15:0] desc_cons_reg;
  reg [15:0] cpl_prod_reg;

  wire desc_cons_inc;
  wire cpl_event_valid;
  wire abort_done;
  wire fatal_valid;
  wire sched_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg <= 1'b1;
      ctrl_abort_reg  <= 1'b0;
      desc_cons_reg   <= 16'd0;
      cpl_prod_reg    <= 16'd0;
    end else begin
      if (env_enable) ctrl_enable_reg <= 1'b1;
      if (env_abort) ctrl_abort_reg <= 1'b1;
      if (abort_done) begin
        ctrl_enable_reg <= 1'b0;
        ctrl_abort_reg  <= 1'b0;
      end
      if (fatal_valid) ctrl_enable_reg <= 1'b0;
      if (desc_cons_inc) desc_cons_reg <= (desc_cons_reg + 16'd1) & 16'd3;
      if (cpl_event_valid) cpl_prod_reg <= (cpl_prod_reg + 16'd1) & 16'd3;
    end
  end

  // ---------------------------------------------------------------------------
  // Read engine: eight beats per request, dropped remainder under abort
  // ---------------------------------------------------------------------------

  wire abort;
  wire flush;
  wire desc_req_valid;
  wire [1:0] desc_req_slot;
  reg desc_pending_reg;
  reg [1:0] desc_slot_reg;
  reg [2:0] desc_beat_reg;
  reg [3:0] desc_wait_reg;
  // Under abort the engine may refuse requests until the flush withdraws them
  wire desc_req_ready = (env_desc_ready || desc_wait_reg >= PATIENCE) && !(abort && env_drop);
  wire desc_beat_valid = desc_pending_reg && (env_beat || desc_wait_reg >= PATIENCE) &&
                         !(abort && env_drop);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_pending_reg <= 1'b0;
      desc_beat_reg    <= 3'd0;
      desc_wait_reg    <= 4'd0;
    end else begin
      desc_wait_reg <= (desc_req_valid && !desc_req_ready) ||
                       (desc_pending_reg && !desc_beat_valid) ? desc_wait_reg + 4'd1 : 4'd0;
      if (desc_req_valid && desc_req_ready && !flush) begin
        desc_pending_reg <= 1'b1;
        desc_slot_reg    <= desc_req_slot;
        desc_beat_reg    <= 3'd0;
      end
      if (desc_beat_valid) begin
        desc_beat_reg <= desc_beat_reg + 3'd1;
        if (desc_beat_reg == 3'd7) desc_pending_reg <= 1'b0;
      end else if (desc_pending_reg && abort && env_drop) begin
        desc_pending_reg <= 1'b0;
      end
      if (flush) desc_pending_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer and write engine: jobs leave in dispatch order
  // ---------------------------------------------------------------------------

  wire job_start_valid;
  wire [1:0] job_start_slot;
  reg [1:0] run_slot_reg[0:2];
  reg [1:0] run_count_reg;
  reg [3:0] start_wait_reg;
  reg [3:0] done_wait_reg;
  reg [3:0] quiet_wait_reg;
  wire quiet_forced = abort && quiet_wait_reg >= PATIENCE;
  wire [3:0] quiet = env_quiet | {4{quiet_forced}};
  wire job_start_ready = run_count_reg < 2'd2 && (env_start_ready || start_wait_reg >= PATIENCE);
  wire start_fire = job_start_valid && job_start_ready;
  wire wr_job_done_valid = run_count_reg != 2'd0 && !(abort && quiet[3]) &&
                           (env_done || done_wait_reg >= PATIENCE) && !flush;
  wire rd_err_valid = run_count_reg != 2'd0 && env_rd_err && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_count_reg  <= 2'd0;
      start_wait_reg <= 4'd0;
      done_wait_reg  <= 4'd0;
      quiet_wait_reg <= 4'd0;
    end else begin
      start_wait_reg <= job_start_valid && !job_start_ready ? start_wait_reg + 4'd1 : 4'd0;
      done_wait_reg  <= run_count_reg != 2'd0 && !wr_job_done_valid && !abort ?
                        done_wait_reg + 4'd1 : 4'd0;
      quiet_wait_reg <= abort ? (quiet_forced ? quiet_wait_reg : quiet_wait_reg + 4'd1) : 4'd0;
      if (flush) begin
        run_count_reg <= 2'd0;
      end else begin
        if (wr_job_done_valid) begin
          run_slot_reg[0] <= run_slot_reg[1];
          run_slot_reg[1] <= run_slot_reg[2];
        end
        if (start_fire) begin
          run_slot_reg[run_count_reg-(wr_job_done_valid ? 2'd1 : 2'd0)] <= job_start_slot;
        end
        run_count_reg <= run_count_reg + (start_fire ? 2'd1 : 2'd0) -
                         (wr_job_done_valid ? 2'd1 : 2'd0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion port
  // ---------------------------------------------------------------------------

  wire cpl_valid;
  wire [511:0] cpl_data;
  reg cpl_pending_reg;
  reg [3:0] cpl_wait_reg;
  wire cpl_ready = env_cpl_ready || cpl_wait_reg >= PATIENCE;
  wire cpl_done_valid = cpl_pending_reg && (env_cpl_done || cpl_wait_reg >= PATIENCE);

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_pending_reg <= 1'b0;
      cpl_wait_reg    <= 4'd0;
    end else begin
      cpl_wait_reg <= (cpl_valid && !cpl_ready) || (cpl_pending_reg && !cpl_done_valid) ?
                      cpl_wait_reg + 4'd1 : 4'd0;
      if (cpl_valid && cpl_ready) cpl_pending_reg <= 1'b1;
      else if (cpl_done_valid) cpl_pending_reg <= 1'b0;
    end
  end

  vmd_job_sched u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_enable           (ctrl_enable_reg),
      .ctrl_abort            (ctrl_abort_reg),
      .desc_base             (64'd0),
      .desc_size             (4'd2),
      .desc_prod             (16'd2),
      .desc_cons             (desc_cons_reg),
      .cpl_base              (64'd0),
      .cpl_size              (4'd2),
      .cpl_prod              (cpl_prod_reg),
      .cpl_cons              (cpl_prod_reg),
      .sched_idle            (sched_idle),
      .sched_busy            (),
      .desc_cons_inc         (desc_cons_inc),
      .cpl_event_valid       (cpl_event_valid),
      .cpl_event_tag         (),
      .cpl_event_status      (),
      .cpl_event_detail      (),
      .cpl_event_pivot_blocks(),
      .abort_done            (abort_done),
      .fatal_valid           (fatal_valid),
      .fatal_cause           (),
      .fatal_index           (),
      .desc_req_valid        (desc_req_valid),
      .desc_req_ready        (desc_req_ready),
      .desc_req_addr         (),
      .desc_req_len          (),
      .desc_req_slot         (desc_req_slot),
      .desc_beat_valid       (desc_beat_valid),
      .desc_beat_data        (env_beat_data),
      .desc_beat_last        (desc_beat_reg == 3'd7),
      .desc_beat_err         (env_beat_err),
      .desc_beat_slot        (desc_slot_reg),
      .rd_err_valid          (rd_err_valid),
      .rd_err_slot           (run_slot_reg[0]),
      .rd_err_stream         (env_rd_stream),
      .rd_err_resp           (2'b10),
      .rd_err_addr           (64'd0),
      .job_desc              (),
      .job_start_valid       (job_start_valid),
      .job_start_ready       (job_start_ready),
      .job_start_slot        (job_start_slot),
      .job_fail              (),
      .fetch_hint            (env_hint),
      .pivot_valid           (1'b0),
      .pivot_slot            (2'd0),
      .wr_job_done_valid     (wr_job_done_valid),
      .wr_job_done_slot      (run_slot_reg[0]),
      .wr_job_done_err       (env_done_err),
      .wr_job_err_resp       (2'b10),
      .wr_job_err_addr       (64'd0),
      .wr_job_llr_bytes      (32'd0),
      .wr_resp_valid         (env_resp && run_count_reg != 2'd0),
      .wr_resp_slot          (run_slot_reg[0]),
      .wr_llr_bytes          (96'd0),
      .cpl_valid             (cpl_valid),
      .cpl_ready             (cpl_ready),
      .cpl_addr              (),
      .cpl_data              (cpl_data),
      .cpl_done_valid        (cpl_done_valid),
      .cpl_done_err          (env_cpl_err),
      .abort                 (abort),
      .rd_quiet              (quiet[0] && !desc_pending_reg),
      .seq_quiet             (quiet[1]),
      .dem_quiet             (quiet[2]),
      .wr_quiet              (quiet[3]),
      .flush                 (flush)
  );

  // ---------------------------------------------------------------------------
  // Proof: every consumed descriptor gets exactly one record, in ring order,
  // within BOUND cycles of the last record or of its consumption
  // ---------------------------------------------------------------------------

  reg [2:0] consumed_reg;
  reg [2:0] completed_reg;
  reg [7:0] waiting_reg;
  reg [7:0] calm_wait_reg;
  reg killed_reg;
  wire record_fire = cpl_valid && cpl_ready;
  wire record_failed = cpl_done_valid && env_cpl_err;

  // A failed record write resolves every job in flight without a record until the block is idle
  always @(posedge clk) begin
    if (!rst_n) begin
      consumed_reg  <= 3'd0;
      completed_reg <= 3'd0;
      waiting_reg   <= 8'd0;
      calm_wait_reg <= 8'd0;
      killed_reg    <= 1'b0;
    end else begin
      consumed_reg  <= consumed_reg + (desc_cons_inc ? 3'd1 : 3'd0);
      if (record_failed) killed_reg <= 1'b1;
      else if (sched_idle) killed_reg <= 1'b0;
      if (killed_reg || record_failed) completed_reg <= consumed_reg + (desc_cons_inc ? 3'd1 : 3'd0);
      else completed_reg <= completed_reg + (record_fire ? 3'd1 : 3'd0);
      waiting_reg   <= record_fire || consumed_reg == completed_reg ? 8'd0 :
                       (waiting_reg == 8'hFF ? waiting_reg : waiting_reg + 8'd1);
      calm_wait_reg <= record_fire || consumed_reg == completed_reg || abort || ctrl_abort_reg ?
                       8'd0 : (calm_wait_reg == 8'hFF ? calm_wait_reg : calm_wait_reg + 8'd1);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // In order and once: the n-th record names ring entry n
      if (record_fire) assert (cpl_data[`VMD_C_DESC_INDEX] == {13'd0, completed_reg});
      // Nothing completes that was not consumed
      assert (completed_reg <= consumed_reg);
      assert (consumed_reg <= JOBS);
`ifndef SAFETY_ONLY
      // Every consumed job completes in bounded time, and quickly outside an abort
      assert (waiting_reg < BOUND);
      assert (calm_wait_reg < CALM_BOUND);
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the unbounded proof. Each relates registered state of the
  // scheduler, its slots and this harness, so that k-induction closes. The
  // bounded tasks leave them out, because they only slow the solver there.
  // ---------------------------------------------------------------------------

`ifdef SAFETY_ONLY

  // Scheduler state
  wire [2:0] fetch_state = u_sched.u_fetch.fetch_state_reg;
  wire [1:0] alloc_ptr = u_sched.u_fetch.alloc_ptr_reg;
  wire [1:0] fetch_slot = u_sched.u_fetch.fetch_slot_reg;
  wire       cons_pending = u_sched.u_fetch.cons_inc_reg;
  wire [4:0] check_stages = u_sched.u_fetch.u_desc_check.stage_valid_reg;
  wire [2:0] fetch_beat = u_sched.u_fetch.beat_count_reg;
  wire [1:0] head_ptr = u_sched.u_cpl.head_ptr_reg;
  wire [2:0] cpl_state = u_sched.u_cpl.cpl_state_reg;
  wire [15:0] record_index = u_sched.u_cpl.rec_index_reg;
  wire [1:0] dispatch_ptr = u_sched.dispatch_ptr_reg;
  wire [2:0] abort_state = u_sched.abort_state_reg;
  wire       kill = u_sched.kill_reg;
  wire [2:0] slot_state[0:2];
  wire       slot_passed[0:2];
  wire [15:0] slot_index[0:2];
  assign slot_state[0]  = u_sched.gen_slot[0].u_slot.state_reg;
  assign slot_state[1]  = u_sched.gen_slot[1].u_slot.state_reg;
  assign slot_state[2]  = u_sched.gen_slot[2].u_slot.state_reg;
  assign slot_passed[0] = u_sched.gen_slot[0].u_slot.passed_reg;
  assign slot_passed[1] = u_sched.gen_slot[1].u_slot.passed_reg;
  assign slot_passed[2] = u_sched.gen_slot[2].u_slot.passed_reg;
  assign slot_index[0]  = u_sched.gen_slot[0].u_slot.index_reg;
  assign slot_index[1]  = u_sched.gen_slot[1].u_slot.index_reg;
  assign slot_index[2]  = u_sched.gen_slot[2].u_slot.index_reg;

  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_FETCH = 3'd1;
  localparam [2:0] SLOT_READY = 3'd2;
  localparam [2:0] SLOT_RUN = 3'd3;
  localparam [2:0] SLOT_INVALID = 3'd4;
  localparam [2:0] SLOT_DONE = 3'd5;
  localparam [2:0] FETCH_IDLE = 3'd0;
  localparam [2:0] FETCH_REQ = 3'd3;
  localparam [2:0] FETCH_BEATS = 3'd4;
  localparam [2:0] FETCH_CHECK = 3'd5;
  localparam [2:0] CPL_IDLE = 3'd0;
  localparam [2:0] CPL_BUILD = 3'd1;
  localparam [2:0] CPL_REQ = 3'd4;
  localparam [2:0] CPL_RESP = 3'd5;
  localparam [2:0] ABORT_IDLE = 3'd0;
  localparam [2:0] ABORT_WAIT = 3'd1;
  localparam [2:0] ABORT_FLUSH = 3'd2;
  localparam [2:0] ABORT_DRAIN = 3'd3;
  localparam [2:0] ABORT_DONE = 3'd4;

  // Ring distance from the head: held entries run from head_ptr up to alloc_ptr,
  // and dispatched ones up to dispatch_ptr
  function automatic [1:0] distance(input [1:0] from, input [1:0] to);
    distance = (to >= from) ? to - from : to + 2'd3 - from;
  endfunction
  wire [1:0] held = distance(head_ptr, alloc_ptr);
  wire [1:0] dispatched = distance(head_ptr, dispatch_ptr);
  wire fetching = fetch_state != FETCH_IDLE && fetch_state != FETCH_CHECK;
  // Number of the job at the head: a record in its response phase has been counted
  wire [2:0] head_job = completed_reg - {2'd0, cpl_pending_reg};

  // Slot i lies held and dispatched, held and waiting, or outside the held entries
  function automatic slot_ok(input [1:0] i);
    reg [1:0] position;
    begin
      position = distance(head_ptr, i);
      if (position < dispatched)
        slot_ok = slot_passed[i] &&
                  (slot_state[i] == SLOT_RUN || slot_state[i] == SLOT_DONE ||
                   slot_state[i] == SLOT_INVALID);
      else if (position < held)
        slot_ok = !slot_passed[i] &&
                  (slot_state[i] == SLOT_READY || slot_state[i] == SLOT_INVALID ||
                   (slot_state[i] == SLOT_FETCH && fetch_state == FETCH_CHECK &&
                    fetch_slot == i));
      else
        slot_ok = slot_state[i] == SLOT_FREE ||
                  (slot_state[i] == SLOT_FETCH && !slot_passed[i] && fetching && fetch_slot == i);
    end
  endfunction

  // Held jobs and the job being fetched carry consecutive ring indices up to the last consumed
  wire [2:0] first_held_job = consumed_reg + {2'd0, cons_pending} - {1'b0, held};
  function automatic index_ok(input [1:0] i);
    reg [1:0] position;
    begin
      position = distance(head_ptr, i);
      index_ok = position > held || (position == held && !fetching) ||
                 slot_index[i] == {13'd0, first_held_job + {1'd0, position}};
    end
  endfunction

  // Runs held by the environment are the running slots, oldest first
  wire [1:0] run_first = run_slot_reg[0];
  wire [1:0] run_second = run_slot_reg[1];
  function automatic running_ok(input [1:0] i);
    begin
      if (run_count_reg == 2'd0) running_ok = slot_state[i] != SLOT_RUN;
      else if (run_count_reg == 2'd1)
        running_ok = (slot_state[i] == SLOT_RUN) == (run_first == i);
      else running_ok = (slot_state[i] == SLOT_RUN) == (run_first == i || run_second == i);
    end
  endfunction

  wire run_order_ok = (run_count_reg == 2'd0 || run_first != 2'd3) &&
                      (run_count_reg <= 2'd1 ||
                       (run_second != 2'd3 &&
                        distance(head_ptr, run_first) < distance(head_ptr, run_second)));

  // Encodings in range
  a_fetch_state_range : assert property (@(posedge clk) init_reg || fetch_state <= FETCH_CHECK);
  a_cpl_state_range : assert property (@(posedge clk) init_reg || cpl_state <= CPL_RESP);
  a_abort_state_range : assert property (@(posedge clk) init_reg || abort_state <= 3'd5);
  a_pointer_range : assert property (@(posedge clk)
      init_reg || (alloc_ptr != 2'd3 && head_ptr != 2'd3 && dispatch_ptr != 2'd3 &&
                   (fetch_state == FETCH_IDLE || fetch_slot != 2'd3)));
  a_slot_range : assert property (@(posedge clk)
      init_reg || (slot_state[0] <= SLOT_DONE && slot_state[1] <= SLOT_DONE && slot_state[2] <= SLOT_DONE));

  // Fetch: the slot being fetched sits at alloc_ptr until its last beat, then just behind it
  a_fetch_slot_at_alloc : assert property (@(posedge clk)
      init_reg || !fetching || (fetch_slot == alloc_ptr && slot_state[fetch_slot] == SLOT_FETCH));
  a_check_slot_behind_alloc : assert property (@(posedge clk)
      init_reg || fetch_state != FETCH_CHECK ||
      (alloc_ptr == (fetch_slot == 2'd2 ? 2'd0 : fetch_slot + 2'd1) &&
       slot_state[fetch_slot] == SLOT_FETCH));
  a_check_stages : assert property (@(posedge clk)
      init_reg || ((fetch_state == FETCH_CHECK) == (check_stages != 5'd0) &&
                   (check_stages & (check_stages - 5'd1)) == 5'd0 &&
                   cons_pending == check_stages[0]));
  a_request_state : assert property (@(posedge clk)
      init_reg || u_sched.u_fetch.desc_req_valid_reg == (fetch_state == FETCH_REQ));

  // Held, dispatched and free slots
  a_held_at_most_two : assert property (@(posedge clk) init_reg || held != 2'd3);
  a_dispatched_held : assert property (@(posedge clk) init_reg || dispatched <= held);
  a_slot_0 : assert property (@(posedge clk) init_reg || slot_ok(2'd0));
  a_slot_1 : assert property (@(posedge clk) init_reg || slot_ok(2'd1));
  a_slot_2 : assert property (@(posedge clk) init_reg || slot_ok(2'd2));
  a_dispatch_ready : assert property (@(posedge clk)
      init_reg || !u_sched.job_start_valid_reg ||
      (dispatched < held && slot_state[dispatch_ptr] == SLOT_READY));

  // Ring indices: held jobs number consecutively from the head, which holds the next record
  a_cons_count : assert property (@(posedge clk) init_reg || desc_cons_reg == {13'd0, consumed_reg});
  a_cons_left : assert property (@(posedge clk)
      init_reg || (consumed_reg + {2'd0, cons_pending} + {2'd0, fetching} <= JOBS));
  a_held_consumed : assert property (@(posedge clk)
      init_reg || {1'b0, held} <= consumed_reg + {2'd0, cons_pending});
  a_held_count : assert property (@(posedge clk) init_reg || killed_reg || first_held_job == head_job);
  a_index_0 : assert property (@(posedge clk) init_reg || index_ok(2'd0));
  a_index_1 : assert property (@(posedge clk) init_reg || index_ok(2'd1));
  a_index_2 : assert property (@(posedge clk) init_reg || index_ok(2'd2));

  // Records: the head is finished and stays put while its record is built and written
  a_record_head : assert property (@(posedge clk)
      init_reg || cpl_state == CPL_IDLE ||
      (!kill && dispatched != 2'd0 &&
       (slot_state[head_ptr] == SLOT_DONE || slot_state[head_ptr] == SLOT_INVALID)));
  a_record_index_held : assert property (@(posedge clk)
      init_reg || cpl_state == CPL_IDLE || cpl_state == CPL_BUILD ||
      record_index == slot_index[head_ptr]);
  a_record_valid : assert property (@(posedge clk)
      init_reg || (u_sched.u_cpl.cpl_valid_reg == (cpl_state == CPL_REQ) &&
                   cpl_pending_reg == (cpl_state == CPL_RESP)));

  // Abort: the level and pulse follow the state, and a failed record write stops every record
  a_abort_level : assert property (@(posedge clk)
      init_reg || (u_sched.abort_reg == (abort_state == ABORT_WAIT) &&
                   u_sched.flush_reg == (abort_state == ABORT_FLUSH)));
  a_abort_fetch : assert property (@(posedge clk)
      init_reg || !(abort_state == ABORT_DRAIN || abort_state == ABORT_DONE) ||
      (fetch_state == FETCH_IDLE && dispatch_ptr == alloc_ptr && !u_sched.job_start_valid_reg &&
       run_count_reg == 2'd0));
  a_abort_done : assert property (@(posedge clk)
      init_reg || abort_state != ABORT_DONE || (held == 2'd0 && cpl_state == CPL_IDLE));
  a_flush_fetch : assert property (@(posedge clk)
      init_reg || abort_state != ABORT_FLUSH || fetch_state == FETCH_IDLE ||
      fetch_state == FETCH_REQ || fetch_state == FETCH_BEATS);
  a_kill : assert property (@(posedge clk)
      init_reg || !kill || (killed_reg && abort_state != ABORT_IDLE && cpl_state == CPL_IDLE &&
                            !u_sched.u_cpl.event_valid_reg));
  a_killed : assert property (@(posedge clk)
      init_reg || !killed_reg || (completed_reg == consumed_reg &&
      (kill || (abort_state == ABORT_IDLE && held == 2'd0 && fetch_state == FETCH_IDLE &&
                cpl_state == CPL_IDLE && !u_sched.u_cpl.event_valid_reg))));

  // Environment: beats follow the fetch, and runs are the running slots in order
  a_beats_follow : assert property (@(posedge clk)
      init_reg || !desc_pending_reg || (fetch_state == FETCH_BEATS && desc_beat_reg == fetch_beat));
  a_run_count : assert property (@(posedge clk) init_reg || run_count_reg <= 2'd2);
  a_running_0 : assert property (@(posedge clk) init_reg || running_ok(2'd0));
  a_running_1 : assert property (@(posedge clk) init_reg || running_ok(2'd1));
  a_running_2 : assert property (@(posedge clk) init_reg || running_ok(2'd2));
  a_run_order : assert property (@(posedge clk) init_reg || run_order_ok);
`endif

  // Reachability of the paths the proof is about
  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      cover (completed_reg == 3'd2);
      cover (completed_reg == 3'd2 && abort_done);
      cover (fatal_valid && consumed_reg == 3'd1);
      cover (killed_reg && consumed_reg == 3'd2 && sched_idle);
    end
  end

endmodule
