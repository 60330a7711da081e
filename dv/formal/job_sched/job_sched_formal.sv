// Job scheduler proof harness

`include "vmd_defs.vh"

`ifdef TWO_CONTEXTS
`define HARNESS_CONTEXTS 2
`else
`define HARNESS_CONTEXTS 1
`endif

module job_sched_formal (
    input wire         clk,
    input wire         rst_n,
    // Free environment choices
    input wire [  1:0] env_abort,
    input wire         env_enable,
    input wire         env_desc_ready,
    input wire         env_beat,
    input wire         env_beat_err,
    input wire         env_drop,
    input wire [511:0] env_beat_data,
    input wire         env_lookahead,
    input wire         env_start_ready,
    input wire         env_hint,
    input wire [  1:0] env_hint_slot,
    input wire         env_rd_err,
    input wire [  1:0] env_rd_stream,
    input wire         env_done,
    input wire         env_done_err,
    input wire         env_resp,
    input wire         env_resp_err,
    input wire         env_cpl_ready,
    input wire         env_cpl_done,
    input wire         env_cpl_err,
    input wire         env_consume,
    input wire [  7:0] env_weight,
    input wire [  3:0] env_quiet
);

  localparam integer C = `HARNESS_CONTEXTS;
  // Environment timers force progress within this many cycles; the bound
  // tasks have every unit answer at once, and only aborts, errors and the
  // software of context 0 stay free
`ifdef PROMPT
  localparam integer PATIENCE = 0;
`else
  localparam integer PATIENCE = 3;
`endif
  // A slice stays with the write engine at most this many cycles; the replay
  // cover needs one context's slice to run while the other's is copied
`ifdef LONG_RUNS
  localparam integer DONE_PATIENCE = 15;
`else
  localparam integer DONE_PATIENCE = PATIENCE;
`endif
  // Cycles a consumed job may wait for its record, with and without an abort
  // under way, with one context
  localparam integer BOUND = 40;
  localparam integer CALM_BOUND = 32;
  // With two contexts a job also waits for the other context's slices and
  // records, and each copy from the store takes 9 to 17 cycles, so a wait in
  // cycles outgrows any depth that can be run. The bound task holds instead
  // that a copy ends within 17 cycles and that the scheduler never sits idle
  // for IDLE_BOUND cycles while a consumed job waits for its record.
  localparam integer COPY_BOUND = 17;
  localparam integer IDLE_BOUND = 3;
  // Three jobs fill one context's records; two contexts keep two jobs each
  localparam integer JOBS = (C > 1) ? 2 : 3;
  // Context 1 consumes its records at once; with two contexts, context 0's
  // ring holds one record and is read only when the environment chooses
  localparam [3:0] CPL_LOG2_0 = (C > 1) ? 4'd1 : 4'd2;

  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;

  // Reset in the first cycle only
  always @(*) begin
    assume (init_reg ? !rst_n : rst_n);
  end

  // Descriptors: one to two PRBs per job with two contexts, any valid count with one
  always @(*) begin
    assume (env_beat_data[`VMD_D_BLOCK] <= 2'd2);
    assume (env_beat_data[`VMD_D_PRB_COUNT] >= 9'd1);
    if (C > 1) assume (env_beat_data[`VMD_D_PRB_COUNT] <= 9'd2);
    else assume (env_beat_data[`VMD_D_PRB_COUNT] <= 9'd273);
  end

`ifdef NO_ERRORS
  // Narrow the environment to no read, write or record error and no drop
  always @(*) begin
    assume (!env_beat_err && !env_drop && !env_rd_err && !env_done_err);
    assume (!env_resp_err && !env_cpl_err);
  end
`endif
`ifdef CALM
  // Narrow it further to valid descriptors and no abort
  always @(*) begin
    assume (env_abort == 2'b00);
    assume (u_sched.check_field == `VMD_FIELD_NONE);
  end
`endif

  // ---------------------------------------------------------------------------
  // Register file: JOBS descriptors posted per context in four-entry rings
  // ---------------------------------------------------------------------------

  wire [C-1:0] desc_cons_inc;
  wire [C-1:0] cpl_event_valid;
  wire [C-1:0] abort_done;
  wire [C-1:0] fatal_valid;
  wire [C-1:0] sched_idle;

  reg [C-1:0] ctrl_enable_reg;
  reg [C-1:0] ctrl_abort_reg;
  reg [C*16-1:0] desc_cons_reg;
  reg [C*16-1:0] cpl_prod_reg;
  reg [C*16-1:0] cpl_cons_reg;
  reg [C*4-1:0] weight_reg;

  // Fixed ring geometry and slicing; one context keeps the single-context values
  wire [C*64-1:0] desc_base;
  wire [C*4-1:0] desc_size;
  wire [C*16-1:0] desc_prod;
  wire [C*64-1:0] cpl_base;
  wire [C*4-1:0] cpl_size;
  wire [C*9-1:0] slice_prbs;

  genvar ctx_g;
  generate
    for (ctx_g = 0; ctx_g < C; ctx_g = ctx_g + 1) begin : gen_regs
      wire [15:0] cpl_mask = (ctx_g == 0) ? {12'd0, ~(4'hF << CPL_LOG2_0)} : 16'd3;

      assign desc_base[64*ctx_g+:64] = 64'h1000 * ctx_g;
      assign desc_size[4*ctx_g+:4] = 4'd2;
      assign desc_prod[16*ctx_g+:16] = JOBS;
      assign cpl_base[64*ctx_g+:64] = 64'h1000 * ctx_g;
      assign cpl_size[4*ctx_g+:4] = (ctx_g == 0) ? CPL_LOG2_0 : 4'd2;
      assign slice_prbs[9*ctx_g+:9] = (C > 1) ? 9'd1 : 9'd0;

      always @(posedge clk) begin
        if (!rst_n) begin
          ctrl_enable_reg[ctx_g]       <= 1'b1;
          ctrl_abort_reg[ctx_g]        <= 1'b0;
          desc_cons_reg[16*ctx_g+:16]  <= 16'd0;
          cpl_prod_reg[16*ctx_g+:16]   <= 16'd0;
          cpl_cons_reg[16*ctx_g+:16]   <= 16'd0;
          // WEIGHT 1 with one context, as the register file gives it
          weight_reg[4*ctx_g+:4]       <= (C > 1) ? env_weight[4*ctx_g+:4] : 4'd1;
        end else begin
          if (env_enable) ctrl_enable_reg[ctx_g] <= 1'b1;
          if (env_abort[ctx_g]) ctrl_abort_reg[ctx_g] <= 1'b1;
          if (abort_done[ctx_g]) begin
            ctrl_enable_reg[ctx_g] <= 1'b0;
            ctrl_abort_reg[ctx_g]  <= 1'b0;
          end
          if (fatal_valid[ctx_g]) ctrl_enable_reg[ctx_g] <= 1'b0;
          if (desc_cons_inc[ctx_g])
            desc_cons_reg[16*ctx_g+:16] <= (desc_cons_reg[16*ctx_g+:16] + 16'd1) & 16'd3;
          if (cpl_event_valid[ctx_g])
            cpl_prod_reg[16*ctx_g+:16] <= (cpl_prod_reg[16*ctx_g+:16] + 16'd1) & cpl_mask;
          // Software of context 0 reads its ring when it chooses, the others at once
          if (ctx_g != 0 || C == 1 || env_consume)
            cpl_cons_reg[16*ctx_g+:16] <= cpl_event_valid[ctx_g] ?
                (cpl_prod_reg[16*ctx_g+:16] + 16'd1) & cpl_mask : cpl_prod_reg[16*ctx_g+:16];
        end
      end

      always @(*) begin
        assume (env_weight[4*ctx_g+:4] >= `VMD_CTX_WEIGHT_MIN);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read engine: eight beats per request, dropped remainder under abort
  // ---------------------------------------------------------------------------

  wire abort;
  wire flush;
  wire desc_req_valid;
  reg desc_pending_reg;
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
  // Sequencer and write engine: slices leave in dispatch order
  // ---------------------------------------------------------------------------

  wire job_start_valid;
  wire [1:0] job_start_slot;
  reg [1:0] run_slot_reg[0:2];
  reg [1:0] run_count_reg;
  reg [3:0] start_wait_reg;
  reg [3:0] done_wait_reg;
  reg [3:0] quiet_wait_reg;
  reg [3:0] look_wait_reg;
  wire quiet_forced = abort && quiet_wait_reg >= PATIENCE;
  wire [3:0] quiet = env_quiet | {4{quiet_forced}};
  wire seq_lookahead = env_lookahead || look_wait_reg >= PATIENCE;
  wire job_start_ready = run_count_reg < 2'd2 && (env_start_ready || start_wait_reg >= PATIENCE);
  wire start_fire = job_start_valid && job_start_ready;
  wire wr_job_done_valid = run_count_reg != 2'd0 && !(abort && quiet[3]) &&
                           (env_done || done_wait_reg >= DONE_PATIENCE) && !flush;
  wire rd_err_valid = run_count_reg != 2'd0 && env_rd_err && !flush;
  wire wr_resp_valid = env_resp && run_count_reg != 2'd0 && !flush;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_count_reg  <= 2'd0;
      start_wait_reg <= 4'd0;
      done_wait_reg  <= 4'd0;
      quiet_wait_reg <= 4'd0;
      look_wait_reg  <= 4'd0;
    end else begin
      start_wait_reg <= job_start_valid && !job_start_ready ? start_wait_reg + 4'd1 : 4'd0;
      done_wait_reg  <= run_count_reg != 2'd0 && !wr_job_done_valid && !abort ?
                        done_wait_reg + 4'd1 : 4'd0;
      quiet_wait_reg <= abort ? (quiet_forced ? quiet_wait_reg : quiet_wait_reg + 4'd1) : 4'd0;
      look_wait_reg  <= seq_lookahead ? 4'd0 : look_wait_reg + 4'd1;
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
  wire [63:0] cpl_addr;
  wire [511:0] cpl_data;
  reg cpl_pending_reg;
  reg cpl_ctx_reg;
  reg [3:0] cpl_wait_reg;
  wire cpl_ready = env_cpl_ready || cpl_wait_reg >= PATIENCE;
  wire cpl_done_valid = cpl_pending_reg && (env_cpl_done || cpl_wait_reg >= PATIENCE);
  // Contexts write to rings 4 KB apart
  wire record_ctx = (C > 1) ? cpl_addr[12] : 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_pending_reg <= 1'b0;
      cpl_ctx_reg     <= 1'b0;
      cpl_wait_reg    <= 4'd0;
    end else begin
      cpl_wait_reg <= (cpl_valid && !cpl_ready) || (cpl_pending_reg && !cpl_done_valid) ?
                      cpl_wait_reg + 4'd1 : 4'd0;
      if (cpl_valid && cpl_ready) begin
        cpl_pending_reg <= 1'b1;
        cpl_ctx_reg     <= record_ctx;
      end else if (cpl_done_valid) begin
        cpl_pending_reg <= 1'b0;
      end
    end
  end

  vmd_job_sched #(
      .FEATURES(5'b11111),
      .CONTEXTS(C)
  ) u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_enable           (ctrl_enable_reg),
      .ctrl_abort            (ctrl_abort_reg),
      .desc_base             (desc_base),
      .desc_size             (desc_size),
      .desc_prod             (desc_prod),
      .desc_cons             (desc_cons_reg),
      .cpl_base              (cpl_base),
      .cpl_size              (cpl_size),
      .cpl_prod              (cpl_prod_reg),
      .cpl_cons              (cpl_cons_reg),
      .slice_prbs            (slice_prbs),
      .weight                (weight_reg),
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
      .desc_req_slot         (),
      .desc_beat_valid       (desc_beat_valid),
      .desc_beat_data        (env_beat_data),
      .desc_beat_last        (desc_beat_reg == 3'd7),
      .desc_beat_err         (env_beat_err),
      .desc_beat_slot        (2'd0),
      .rd_err_valid          (rd_err_valid),
      .rd_err_slot           (run_slot_reg[0]),
      .rd_err_stream         (env_rd_stream),
      .rd_err_resp           (2'b10),
      .rd_err_addr           (64'd0),
      .job_desc              (),
      .job_slice             (),
      .job_start_valid       (job_start_valid),
      .job_start_ready       (job_start_ready),
      .job_start_slot        (job_start_slot),
      .job_fail              (),
      .job_cancel            (),
      .seq_lookahead         (seq_lookahead),
      .fetch_hint            (env_hint),
      .fetch_hint_slot       (env_hint_slot),
      .pivot_valid           (1'b0),
      .pivot_slot            (2'd0),
      .wr_job_done_valid     (wr_job_done_valid),
      .wr_job_done_slot      (run_slot_reg[0]),
      .wr_job_done_err       (env_done_err),
      .wr_job_err_resp       (2'b10),
      .wr_job_err_addr       (64'd0),
      .wr_job_llr_bytes      (32'd0),
      .wr_resp_valid         (wr_resp_valid),
      .wr_resp_slot          (run_slot_reg[0]),
      .wr_resp_err           (env_resp_err),
      .wr_resp_code          (2'b10),
      .wr_resp_addr          (64'd0),
      .wr_llr_bytes          (96'd0),
      .cpl_valid             (cpl_valid),
      .cpl_ready             (cpl_ready),
      .cpl_addr              (cpl_addr),
      .cpl_data              (cpl_data),
      .cpl_done_valid        (cpl_done_valid),
      .cpl_done_err          (env_cpl_err),
      .abort                 (abort),
      .abort_flush_next      (),
      .rd_quiet              (quiet[0] && !desc_pending_reg),
      .seq_quiet             (quiet[1]),
      .array_quiet           (quiet[1]),
      .solver_quiet          (quiet[1]),
      .iter_quiet            (quiet[1]),
      .dem_quiet             (quiet[2]),
      .wr_quiet              (quiet[3]),
      .flush                 (flush)
  );

  // ---------------------------------------------------------------------------
  // Proof: per context, every consumed descriptor gets exactly one record, in
  // ring order, within BOUND cycles of the last record or of its consumption
  // ---------------------------------------------------------------------------

  wire record_fire = cpl_valid && cpl_ready;
  wire record_failed = cpl_done_valid && env_cpl_err;
  genvar slot_g;

  // Work in hand: a fetch, pick, copy, taken entry, retire, record or drain
  wire sched_working = !u_sched.fetch_idle || u_sched.pick_busy || u_sched.copy_busy ||
      u_sched.slot_state_flat != 9'd0 || u_sched.retire_valid_reg ||
      u_sched.cpl_state != 3'd0 || cpl_pending_reg || u_sched.drain_state_reg != 2'd0;

  generate
    for (ctx_g = 0; ctx_g < C; ctx_g = ctx_g + 1) begin : gen_count
      reg [2:0] consumed_reg;
      reg [2:0] completed_reg;
      reg [2:0] ok_reg;
      reg [7:0] waiting_reg;
      reg [7:0] calm_wait_reg;
      reg [3:0] idle_reg;
      reg killed_reg;
      wire fire_here = record_fire && record_ctx == ctx_g;
      wire failed_here = record_failed && cpl_ctx_reg == ctx_g;
      wire [2:0] consumed_next = consumed_reg + (desc_cons_inc[ctx_g] ? 3'd1 : 3'd0);
      wire settled = consumed_reg == completed_reg;

      // A failed record write resolves the context's jobs without records until it is idle
      always @(posedge clk) begin
        if (!rst_n) begin
          consumed_reg  <= 3'd0;
          completed_reg <= 3'd0;
          ok_reg        <= 3'd0;
          waiting_reg   <= 8'd0;
          calm_wait_reg <= 8'd0;
          idle_reg      <= 4'd0;
          killed_reg    <= 1'b0;
        end else begin
          consumed_reg <= consumed_next;
          if (fire_here && cpl_data[`VMD_C_STATUS] == `VMD_ST_OK) ok_reg <= ok_reg + 3'd1;
          if (failed_here) killed_reg <= 1'b1;
          else if (sched_idle[ctx_g]) killed_reg <= 1'b0;
          if (killed_reg || failed_here) completed_reg <= consumed_next;
          else completed_reg <= completed_reg + (fire_here ? 3'd1 : 3'd0);
          waiting_reg <= fire_here || settled ? 8'd0 :
              (waiting_reg == 8'hFF ? waiting_reg : waiting_reg + 8'd1);
          calm_wait_reg <= fire_here || settled || abort || ctrl_abort_reg != {C{1'b0}} ?
              8'd0 : (calm_wait_reg == 8'hFF ? calm_wait_reg :
                      calm_wait_reg + 8'd1);
          idle_reg <= settled || killed_reg || sched_working || ctrl_abort_reg != {C{1'b0}} ?
              4'd0 : (idle_reg == 4'hF ? idle_reg : idle_reg + 4'd1);
        end
      end

      // In order and once: the n-th record of a context names its ring entry n
      a_record_order : assert property (@(posedge clk)
          init_reg || !fire_here || cpl_data[`VMD_C_DESC_INDEX] == {13'd0, completed_reg});
      // Nothing completes that was not consumed
      a_completed_le_consumed : assert property (@(posedge clk)
          init_reg || completed_reg <= consumed_reg);
      a_consumed_le_jobs : assert property (@(posedge clk)
          init_reg || consumed_reg <= JOBS);
`ifdef PROMPT
      if (C == 1) begin : gen_bound
        // Every consumed job completes in bounded time, and sooner outside an abort,
        // whatever the software of a full ring does
        a_record_bound : assert property (@(posedge clk) init_reg || waiting_reg < BOUND);
        a_record_calm_bound : assert property (@(posedge clk)
            init_reg || calm_wait_reg < CALM_BOUND);
      end else begin : gen_idle
        // A consumed job never waits on a scheduler without work, whatever the
        // software of a full ring does
        a_record_idle_bound : assert property (@(posedge clk) init_reg || idle_reg < IDLE_BOUND);
      end
`endif
    end
  endgenerate

`ifdef SAFETY_ONLY
  // ---------------------------------------------------------------------------
  // Invariants for the unbounded tasks: the release proof's that still apply,
  // per context where they concern records, and those of the structures of
  // contexts; vmd_job_sched_checker holds the ones that concern the scheduler
  // alone as concurrent assertions
  // ---------------------------------------------------------------------------

  wire [2:0] fetch_state = u_sched.u_fetch.fetch_state_reg;
  wire [4:0] check_stages = u_sched.u_fetch.u_desc_check.stage_valid_reg;
  wire [2:0] cpl_state = u_sched.cpl_state;
  wire [1:0] drain_state = u_sched.drain_state_reg;
  wire fetching = fetch_state != 3'd0 && fetch_state != 3'd5;
  wire [3:0] head_record = 4'd3 * u_sched.head_ctx + u_sched.head_seq;

  // Fetch, check, record and drain states agree with their outputs
  a_state_range : assert property (@(posedge clk)
      init_reg || (fetch_state <= 3'd5 && cpl_state <= 3'd5));
  a_check_stages : assert property (@(posedge clk)
      init_reg || ((fetch_state == 3'd5) == (check_stages != 5'd0) &&
                   (check_stages & (check_stages - 5'd1)) == 5'd0 &&
                   (desc_cons_inc != {C{1'b0}}) == check_stages[0]));
  a_request_state : assert property (@(posedge clk)
      init_reg || desc_req_valid == (fetch_state == 3'd3));
  a_record_state : assert property (@(posedge clk)
      init_reg || (cpl_valid == (cpl_state == 3'd4) && cpl_pending_reg == (cpl_state == 3'd5)));
  a_record_head : assert property (@(posedge clk)
      init_reg || cpl_state == 3'd0 ||
      (u_sched.rec_ready[head_record] && !u_sched.kill_reg[u_sched.head_ctx]));
  a_record_index_held : assert property (@(posedge clk)
      init_reg || cpl_state == 3'd0 || cpl_state == 3'd1 ||
      u_sched.u_cpl.rec_index_reg == u_sched.rec_index_flat[16*head_record+:16]);
  a_drain_state : assert property (@(posedge clk)
      init_reg || (abort == (drain_state == 2'd2) && flush == (drain_state == 2'd3)));
  a_flush_fetch : assert property (@(posedge clk)
      init_reg || !flush || fetch_state == 3'd0 || fetch_state == 3'd3 || fetch_state == 3'd4);
  a_beats_follow : assert property (@(posedge clk)
      init_reg || !desc_pending_reg ||
      (fetch_state == 3'd4 && desc_beat_reg == u_sched.u_fetch.beat_count_reg));

  // Running entries are the harness's runs, oldest first
  wire [1:0] run_first = run_slot_reg[0];
  wire [1:0] run_second = run_slot_reg[1];
  generate
    for (slot_g = 0; slot_g < 3; slot_g = slot_g + 1) begin : gen_running
      wire listed = (run_count_reg >= 2'd1 && run_first == slot_g) ||
                    (run_count_reg >= 2'd2 && run_second == slot_g);
      a_running : assert property (@(posedge clk)
          init_reg || (u_sched.slot_state_flat[3*slot_g+:3] == 3'd3) == listed);
    end
  endgenerate
  a_run_count : assert property (@(posedge clk)
      init_reg || (run_count_reg <= 2'd2 &&
                   (run_count_reg < 2'd2 || run_first != run_second)));

  // Each record counts its taken entries, and an entry retired last cycle
  genvar rec_g;
  generate
    for (rec_g = 0; rec_g < 3 * C; rec_g = rec_g + 1) begin : gen_open
      function automatic [1:0] taken(input integer i);
        taken = (u_sched.slot_state_flat[3*i+:3] != 3'd0 &&
                 3 * u_sched.slot_ctx_flat[i] + u_sched.slot_seq_flat[2*i+:2] == rec_g) ?
                2'd1 : 2'd0;
      endfunction
      wire [1:0] retiring = (u_sched.retire_valid_reg &&
                             3 * u_sched.retire_key_reg[2] + u_sched.retire_key_reg[1:0] == rec_g) ?
                            2'd1 : 2'd0;
      a_open_count : assert property (@(posedge clk)
          init_reg || u_sched.gen_rec[rec_g].open == taken(0) + taken(1) + taken(2) + retiring);
    end
  endgenerate

  // Per context: busy records are the counted jobs without a record, the fetch
  // in progress and the record being answered, in ring order
  generate
    for (ctx_g = 0; ctx_g < C; ctx_g = ctx_g + 1) begin : gen_inv
      wire [2:0] consumed = gen_count[ctx_g].consumed_reg;
      wire [2:0] completed = gen_count[ctx_g].completed_reg;
      wire killed = gen_count[ctx_g].killed_reg || u_sched.kill_reg[ctx_g];
      wire pending = (cpl_pending_reg && cpl_ctx_reg == ctx_g) || cpl_event_valid[ctx_g];
      wire fetch_here = fetching && u_sched.u_fetch.fetch_ctx_reg == ctx_g;
      wire [2:0] busy_here = u_sched.rec_busy[3*ctx_g+:3];
      wire [2:0] busy = {2'd0, busy_here[0]} + {2'd0, busy_here[1]} + {2'd0, busy_here[2]};
      // Record counts after the oldest busy record, wrapping at three
      wire [1:0] older_seq = u_sched.write_seq[2*ctx_g+:2];
      wire [1:0] second_seq = (older_seq == 2'd2) ? 2'd0 : older_seq + 2'd1;
      wire [1:0] third_seq = (second_seq == 2'd2) ? 2'd0 : second_seq + 2'd1;
      wire [15:0] older_index = u_sched.rec_index_flat[16*(3*ctx_g+older_seq)+:16];
      wire [15:0] second_index = u_sched.rec_index_flat[16*(3*ctx_g+second_seq)+:16];
      wire [15:0] third_index = u_sched.rec_index_flat[16*(3*ctx_g+third_seq)+:16];

      a_ring_range : assert property (@(posedge clk)
          init_reg || ((cpl_prod_reg[16*ctx_g+:16] & ~gen_regs[ctx_g].cpl_mask) == 16'd0 &&
                       (cpl_cons_reg[16*ctx_g+:16] & ~gen_regs[ctx_g].cpl_mask) == 16'd0));
      a_cons_count : assert property (@(posedge clk)
          init_reg || desc_cons_reg[16*ctx_g+:16] == {13'd0, consumed});
      a_cons_left : assert property (@(posedge clk)
          init_reg || consumed + {2'd0, desc_cons_inc[ctx_g]} + {2'd0, fetch_here} <= JOBS);
      a_busy_count : assert property (@(posedge clk)
          init_reg || killed ||
          busy == consumed + {2'd0, desc_cons_inc[ctx_g]} - completed + {2'd0, fetch_here} +
                  {2'd0, pending});
      a_fetch_store : assert property (@(posedge clk)
          init_reg || !fetch_here || u_sched.store_state[2*ctx_g+:2] == 2'd1);
      a_check_store : assert property (@(posedge clk)
          init_reg || !(fetch_state == 3'd5 && u_sched.u_fetch.fetch_ctx_reg == ctx_g) ||
          u_sched.store_state[2*ctx_g+:2] == 2'd2);
      a_older_index : assert property (@(posedge clk)
          init_reg || killed || pending || !busy_here[older_seq] ||
          older_index == {13'd0, completed});
      a_index_next : assert property (@(posedge clk)
          init_reg || killed || cpl_event_valid[ctx_g] || busy < 3'd2 ||
          second_index == ((older_index + 16'd1) & 16'd3));
      a_index_third : assert property (@(posedge clk)
          init_reg || killed || cpl_event_valid[ctx_g] || busy != 3'd3 ||
          third_index == ((second_index + 16'd1) & 16'd3));
      a_busy_run : assert property (@(posedge clk)
          init_reg || killed || cpl_event_valid[ctx_g] ||
          (busy_here[second_seq] == (busy >= 3'd2) && busy_here[third_seq] == (busy == 3'd3)));
      a_count_range : assert property (@(posedge clk)
          init_reg || (older_seq != 2'd3 && u_sched.fetch_seq[2*ctx_g+:2] != 2'd3 &&
                       (u_sched.store_state[2*ctx_g+:2] == 2'd0 ||
                        u_sched.store_seq[2*ctx_g+:2] != 2'd3)));
      a_killed : assert property (@(posedge clk)
          init_reg || !gen_count[ctx_g].killed_reg ||
          (completed == consumed && (u_sched.kill_reg[ctx_g] ||
           (busy == 3'd0 && !fetch_here && !desc_cons_inc[ctx_g] &&
            !(cpl_state != 3'd0 && u_sched.head_ctx == ctx_g) && !pending))));
      // The record being answered, or written last cycle, holds the last counted index, and
      // the fetch's record the next one to be consumed
      wire [15:0] head_index = u_sched.rec_index_flat[16*(3*ctx_g+u_sched.head_seq)+:16];
      wire [15:0] fetch_index =
          u_sched.rec_index_flat[16*(3*ctx_g+u_sched.u_fetch.fetch_rec_seq_reg)+:16];
      wire check_counted = fetch_state == 3'd5 && !desc_cons_inc[ctx_g];
      a_head_index : assert property (@(posedge clk)
          init_reg || killed || u_sched.head_ctx != ctx_g || cpl_state == 3'd0 ||
          head_index == {13'd0, completed - {2'd0, pending}});
      a_written_index : assert property (@(posedge clk)
          init_reg || killed || !cpl_event_valid[ctx_g] ||
          head_index == {13'd0, completed - 3'd1});
      a_fetch_index : assert property (@(posedge clk)
          init_reg || !(fetch_here || (fetch_state == 3'd5 &&
                                      u_sched.u_fetch.fetch_ctx_reg == ctx_g)) ||
          fetch_index + {15'd0, check_counted} == {13'd0, consumed});
      // The write count names the oldest busy record, and the fetch count the next free
      wire [2:0] settled_busy = busy - {2'd0, fetch_here} - {2'd0, cpl_event_valid[ctx_g]};
      wire [1:0] chain_seq = (settled_busy == 3'd1) ? second_seq :
          (settled_busy == 3'd2) ? third_seq : older_seq;
      wire [1:0] head_next = (u_sched.head_seq == 2'd2) ? 2'd0 : u_sched.head_seq + 2'd1;
      a_write_seq : assert property (@(posedge clk)
          init_reg || killed || cpl_event_valid[ctx_g] || busy == 3'd0 ||
          busy_here[older_seq]);
      a_seq_chain : assert property (@(posedge clk)
          init_reg || killed || (settled_busy <= 3'd3 &&
                                 u_sched.fetch_seq[2*ctx_g+:2] == chain_seq));
      a_head_seq : assert property (@(posedge clk)
          init_reg || u_sched.head_ctx != ctx_g ||
          (cpl_state == 3'd0 || u_sched.head_seq == older_seq) &&
          (!cpl_event_valid[ctx_g] || head_next == older_seq));
      a_kill_counted : assert property (@(posedge clk)
          init_reg || !u_sched.kill_reg[ctx_g] || gen_count[ctx_g].killed_reg);
      a_kill : assert property (@(posedge clk)
          init_reg || !u_sched.kill_reg[ctx_g] ||
          (!(cpl_state != 3'd0 && u_sched.head_ctx == ctx_g) && !cpl_event_valid[ctx_g]));
    end
  endgenerate

  // Context fields name a context of the harness, which matters for one context only
  a_ctx_range : assert property (@(posedge clk)
      init_reg || (u_sched.head_ctx < C && u_sched.u_fetch.fetch_ctx_reg < C &&
                   u_sched.u_fetch.last_ctx_reg < C && u_sched.u_cpl.last_ctx_reg < C &&
                   u_sched.u_pick.turn_ctx_reg < C &&
                   (!u_sched.u_pick.pending_reg || u_sched.u_pick.pending_ctx_reg < C) &&
                   (!u_sched.u_store.copy_busy_reg || u_sched.u_store.copy_ctx_reg < C) &&
                   (!u_sched.retire_valid_reg || (u_sched.retire_key_reg[2] < C &&
                                                  u_sched.retire_key_reg[1:0] != 2'd3)) &&
                   (u_sched.slot_state_flat[2:0] == 3'd0 || u_sched.slot_ctx_flat[0] < C) &&
                   (u_sched.slot_state_flat[5:3] == 3'd0 || u_sched.slot_ctx_flat[1] < C) &&
                   (u_sched.slot_state_flat[8:6] == 3'd0 || u_sched.slot_ctx_flat[2] < C)));

  // Record writes go to the ring of the head context
  a_record_ring : assert property (@(posedge clk)
      init_reg || ((cpl_state < 3'd2 || C == 1 || u_sched.u_cpl.cpl_addr_lo_reg[12] ==
                    u_sched.head_ctx) &&
                   (cpl_state < 3'd3 || record_ctx == u_sched.head_ctx) &&
                   (!cpl_pending_reg || cpl_ctx_reg == u_sched.head_ctx)));

  // Entries: states in range, each owned by a busy record, one copy at a time
  wire copy_busy = u_sched.u_store.copy_busy_reg;
  wire [1:0] copy_slot = u_sched.u_store.copy_slot_reg;
  wire [1:0] start_slot = u_sched.job_start_slot_reg;
  generate
    for (slot_g = 0; slot_g < 3; slot_g = slot_g + 1) begin : gen_entry
      wire [2:0] state = u_sched.slot_state_flat[3*slot_g+:3];
      wire [1:0] seq = u_sched.slot_seq_flat[2*slot_g+:2];
      wire [3:0] record = 4'd3 * u_sched.slot_ctx_flat[slot_g] + seq;

      a_entry_range : assert property (@(posedge clk)
          init_reg || (state <= 3'd4 && (state == 3'd0 || seq != 2'd3)));
      a_entry_record : assert property (@(posedge clk)
          init_reg || state == 3'd0 ||
          (u_sched.rec_busy[record] && u_sched.rec_open_flat[2*record+:2] != 2'd0));
      a_entry_copy : assert property (@(posedge clk)
          init_reg || (state == 3'd1) == (copy_busy && copy_slot == slot_g));
    end
  endgenerate
  a_copy_slot : assert property (@(posedge clk) init_reg || copy_slot != 2'd3 || !copy_busy);
  a_start_entry : assert property (@(posedge clk)
      init_reg || !u_sched.job_start_valid_reg ||
      (start_slot != 2'd3 && u_sched.slot_state_flat[3*start_slot+:3] == 3'd2));
  a_run_range : assert property (@(posedge clk)
      init_reg || ((run_count_reg == 2'd0 || run_first != 2'd3) &&
                   (run_count_reg <= 2'd1 || run_second != 2'd3)));

  // Records: the fetch's is new, the held one open, the others invalid or closed
  generate
    for (rec_g = 0; rec_g < 3 * C; rec_g = rec_g + 1) begin : gen_phase
      wire [1:0] store = u_sched.store_state[2*(rec_g/3)+:2];
      wire fetch_record = (fetching || fetch_state == 3'd5) &&
          u_sched.u_fetch.fetch_ctx_reg == rec_g / 3 &&
          u_sched.u_fetch.fetch_rec_seq_reg == rec_g % 3;
      wire held_record = store == 2'd3 && u_sched.store_seq[2*(rec_g/3)+:2] == rec_g % 3;
      wire busy = u_sched.gen_rec[rec_g].u_record.busy_reg;
      wire closed = u_sched.gen_rec[rec_g].u_record.closed_reg;
      wire [1:0] open = u_sched.gen_rec[rec_g].u_record.open_reg;
      wire invalid = u_sched.rec_invalid[rec_g];

      a_record_free : assert property (@(posedge clk) init_reg || busy || open == 2'd0);
      a_record_invalid : assert property (@(posedge clk) init_reg || !invalid || open == 2'd0);
      a_record_fetch : assert property (@(posedge clk)
          init_reg || !fetch_record ||
          (!invalid && !closed && open == 2'd0 && !u_sched.rec_failed[rec_g] &&
           !u_sched.rec_aborted[rec_g]));
      a_record_held : assert property (@(posedge clk)
          init_reg || !held_record || (!invalid && !u_sched.rec_failed[rec_g]));
      a_record_failed : assert property (@(posedge clk)
          init_reg || !u_sched.rec_failed[rec_g] || closed);
      a_record_closed : assert property (@(posedge clk)
          init_reg || !busy || fetch_record || held_record || invalid || closed);
    end
  endgenerate

  // Store of each context follows the fetch
  generate
    for (ctx_g = 0; ctx_g < C; ctx_g = ctx_g + 1) begin : gen_store
      wire [1:0] store = u_sched.store_state[2*ctx_g+:2];
      wire here = u_sched.u_fetch.fetch_ctx_reg == ctx_g;
      wire [1:0] fetch_record_seq = u_sched.u_fetch.fetch_rec_seq_reg;
      wire [1:0] fetch_next = (fetch_record_seq == 2'd2) ? 2'd0 : fetch_record_seq + 2'd1;
      wire [1:0] store_seq = u_sched.store_seq[2*ctx_g+:2];
      wire [1:0] store_next = (store_seq == 2'd2) ? 2'd0 : store_seq + 2'd1;
      wire [1:0] fetch_seq = u_sched.fetch_seq[2*ctx_g+:2];

      a_store_fetch : assert property (@(posedge clk)
          init_reg || (store == 2'd1) == (fetching && here));
      a_store_check : assert property (@(posedge clk)
          init_reg || (store == 2'd2) == (fetch_state == 3'd5 && here));
      a_fetch_record : assert property (@(posedge clk)
          init_reg || !(fetching || fetch_state == 3'd5) || !here ||
          (u_sched.rec_busy[3*ctx_g+fetch_record_seq] && fetch_record_seq == store_seq));
      a_fetch_seq : assert property (@(posedge clk)
          init_reg || !(fetching || fetch_state == 3'd5) || !here ||
          fetch_seq == ((fetch_state == 3'd5) ? fetch_next : fetch_record_seq));
      a_hold_record : assert property (@(posedge clk)
          init_reg || store != 2'd3 ||
          (fetch_seq == store_next && u_sched.rec_busy[3*ctx_g+store_seq] &&
           !((store_seq == 2'd0) ? u_sched.gen_rec[3*ctx_g].u_record.closed_reg :
             (store_seq == 2'd1) ? u_sched.gen_rec[3*ctx_g+1].u_record.closed_reg :
             u_sched.gen_rec[3*ctx_g+2].u_record.closed_reg)));
    end
  endgenerate
`endif

  // Copies from the store end within 17 cycles, beat writes included
  generate
    for (slot_g = 0; slot_g < 3; slot_g = slot_g + 1) begin : gen_copy
      reg [4:0] load_reg;
      always @(posedge clk) begin
        if (!rst_n) load_reg <= 5'd0;
        else if (u_sched.slot_state_flat[3*slot_g+:3] == 3'd1)
          load_reg <= (load_reg == 5'h1F) ? load_reg : load_reg + 5'd1;
        else load_reg <= 5'd0;
      end
`ifdef PROMPT
      if (C > 1) begin : gen_copy_bound
        a_copy_bound : assert property (@(posedge clk) init_reg || load_reg <= COPY_BOUND);
      end
`endif
`ifdef SAFETY_ONLY
      // A copy has lost at most the beats of the one fetch that may overlap it
      wire [3:0] read_beat = u_sched.u_store.read_beat_reg;
      wire [2:0] fetch_beat = u_sched.u_fetch.beat_count_reg;
      wire [4:0] stall_bound = (fetch_state == 3'd4) ? {2'd0, fetch_beat} :
          (fetch_state == 3'd0 || fetch_state == 3'd5) ? 5'd8 : 5'd0;
      a_copy_progress : assert property (@(posedge clk)
          init_reg || u_sched.slot_state_flat[3*slot_g+:3] != 3'd1 ||
          (read_beat <= 4'd8 && load_reg <= {1'b0, read_beat} + stall_bound &&
           (read_beat != 4'd8 || (u_sched.u_store.land_valid_reg &&
                                  u_sched.u_store.land_beat_reg == 3'd7))));
`endif
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reachability of the paths the proof is about
  // ---------------------------------------------------------------------------

  wire ring0_full = ((cpl_cons_reg[15:0] - cpl_prod_reg[15:0] - 16'd1) &
                     {12'd0, ~(4'hF << CPL_LOG2_0)}) == 16'd0;

  // A running slice of a context that is not stopping, which a flush replays
  wire [2:0] state_0 = u_sched.slot_state_flat[2:0];
  wire [2:0] state_1 = u_sched.slot_state_flat[5:3];
  wire [2:0] state_2 = u_sched.slot_state_flat[8:6];
  wire replay_due = (state_0 == 3'd3 && !u_sched.ctx_stop[u_sched.slot_ctx_flat[0]]) ||
                    (state_1 == 3'd3 && !u_sched.ctx_stop[u_sched.slot_ctx_flat[1]]) ||
                    (state_2 == 3'd3 && !u_sched.ctx_stop[u_sched.slot_ctx_flat[2]]);

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
`ifdef COVER_PAIR
      // Second jobs of both contexts end OK
      cover (gen_count[0].ok_reg == 3'd2 && gen_count[C-1].ok_reg == 3'd2);
`elsif COVER_FAULT
      // Descriptor read halt, drain after a failed record write
      cover (fatal_valid[0] && gen_count[0].consumed_reg == 3'd1);
      cover (gen_count[0].killed_reg && gen_count[0].consumed_reg == 3'd2 && sched_idle[0]);
`elsif COVER_CONTEXTS
      // Completions, abort, full ring of context 0, replay
      cover (gen_count[0].completed_reg == 3'd2);
      cover (gen_count[0].completed_reg == 3'd2 && abort_done[0]);
      cover (ring0_full && record_fire && record_ctx == C - 1);
      cover (flush && replay_due);
`else
      cover (gen_count[0].completed_reg == 3'd2);
      cover (u_sched.rec_busy[2:0] == 3'b111);
      cover (gen_count[0].completed_reg == 3'd2 && abort_done[0]);
      cover (fatal_valid[0] && gen_count[0].consumed_reg == 3'd1);
      cover (gen_count[0].killed_reg && gen_count[0].consumed_reg == 3'd2 && sched_idle[0]);
`endif
    end
  end

endmodule
