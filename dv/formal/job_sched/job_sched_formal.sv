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
