// Job scheduler

`include "vmd_defs.vh"

module vmd_job_sched #(
    // Implemented features, see vmd_desc_check
    parameter [4:0] FEATURES     = 5'b00000,
    parameter       MAX_ANTENNAS = 64
) (
    input wire clk,
    input wire rst_n,

    // Register file
    input  wire                        ctrl_enable,
    input  wire                        ctrl_abort,
    input  wire [ `VMD_AXI_ADDR_W-1:0] desc_base,
    input  wire [`VMD_RING_LOG2_W-1:0] desc_size,
    input  wire [ `VMD_RING_IDX_W-1:0] desc_prod,
    input  wire [ `VMD_RING_IDX_W-1:0] desc_cons,
    input  wire [ `VMD_AXI_ADDR_W-1:0] cpl_base,
    input  wire [`VMD_RING_LOG2_W-1:0] cpl_size,
    input  wire [ `VMD_RING_IDX_W-1:0] cpl_prod,
    input  wire [ `VMD_RING_IDX_W-1:0] cpl_cons,
    output wire                        sched_idle,
    output wire                        sched_busy,
    output wire                        desc_cons_inc,
    output wire                        cpl_event_valid,
    output wire [                31:0] cpl_event_tag,
    output wire [   `VMD_STATUS_W-1:0] cpl_event_status,
    output wire [    `VMD_FIELD_W-1:0] cpl_event_detail,
    output wire [                31:0] cpl_event_pivot_blocks,
    output wire                        abort_done,
    output wire                        fatal_valid,
    output wire [    `VMD_FATAL_W-1:0] fatal_cause,
    output wire [ `VMD_RING_IDX_W-1:0] fatal_index,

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
    output wire [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    output wire                              job_start_valid,
    input  wire                              job_start_ready,
    output wire [           `VMD_SLOT_W-1:0] job_start_slot,
    output wire [            `VMD_SLOTS-1:0] job_fail,
    input  wire                              fetch_hint,
    input  wire                              pivot_valid,
    input  wire [           `VMD_SLOT_W-1:0] pivot_slot,

    // Write engine
    input  wire                       wr_job_done_valid,
    input  wire [    `VMD_SLOT_W-1:0] wr_job_done_slot,
    input  wire                       wr_job_done_err,
    input  wire [                1:0] wr_job_err_resp,
    input  wire [`VMD_AXI_ADDR_W-1:0] wr_job_err_addr,
    input  wire [               31:0] wr_job_llr_bytes,
    input  wire                       wr_resp_valid,
    input  wire [    `VMD_SLOT_W-1:0] wr_resp_slot,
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
    input  wire dem_quiet,
    input  wire wr_quiet,
    output wire flush
);

  localparam SLOTS = `VMD_SLOTS;
  localparam SLOT_W = `VMD_SLOT_W;
  localparam DESC_W = `VMD_DESC_W;
  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;

  // Abort states
  localparam [2:0] ABORT_IDLE = 3'd0;
  localparam [2:0] ABORT_WAIT = 3'd1;
  localparam [2:0] ABORT_FLUSH = 3'd2;
  localparam [2:0] ABORT_DRAIN = 3'd3;
  localparam [2:0] ABORT_DONE = 3'd4;
  localparam [2:0] ABORT_ARM = 3'd5;

  reg [2:0] abort_state_reg;
  reg [SLOT_W-1:0] dispatch_ptr_reg;

  // Per-slot state from the slots below
  wire [2:0] slot_state[0:SLOTS-1];
  wire [SLOTS-1:0] slot_ready_vec;
  wire [SLOTS-1:0] slot_rejected_vec;
  wire [SLOTS-1:0] slot_done_vec;
  wire slot_passed[0:SLOTS-1];
  wire slot_invalid[0:SLOTS-1];
  wire [`VMD_FIELD_W-1:0] slot_field[0:SLOTS-1];
  wire slot_aborted[0:SLOTS-1];
  wire slot_rd_err[0:SLOTS-1];
  wire [3:0] slot_rd_detail[0:SLOTS-1];
  wire [ADDR_W-1:0] slot_rd_addr[0:SLOTS-1];
  wire slot_wr_err[0:SLOTS-1];
  wire [1:0] slot_wr_resp[0:SLOTS-1];
  wire [ADDR_W-1:0] slot_wr_addr[0:SLOTS-1];
  wire [31:0] slot_llr_bytes[0:SLOTS-1];
  wire [31:0] slot_pivots[0:SLOTS-1];
  wire [31:0] slot_cycles[0:SLOTS-1];
  wire [IDX_W-1:0] slot_index[0:SLOTS-1];
  wire [SLOTS-1:0] slot_free_vec;
  wire [SLOTS-1:0] slot_live_vec;
  // Slot state and index for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*SLOTS-1:0] slot_state_flat;
  wire [IDX_W*SLOTS-1:0] slot_index_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  wire table_empty = slot_free_vec == {SLOTS{1'b1}};

  // Abort level and flush pulse
  reg abort_reg;
  reg flush_reg;
  reg quiet_reg;
  reg abort_done_reg;
  reg abort_flush_next_reg;
  reg kill_reg;
  reg fatal_valid_reg;
  wire purge;
  // Count quiet only under abort, so both samples that release the flush fall inside it
  wire all_quiet = abort_reg & rd_quiet & seq_quiet & dem_quiet & wr_quiet;

  // Descriptor fetch
  wire fetch_alloc;
  wire [SLOT_W-1:0] alloc_ptr;
  wire [SLOT_W-1:0] fetch_slot;
  wire fetch_requesting;
  wire fetch_cancel;
  wire beat_failed;
  wire fetch_drop;
  wire check_finish;
  wire [`VMD_FIELD_W-1:0] check_field;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] fetch_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fetch_idle;
  wire fetch_settled;
  wire stop_pending;
  wire [IDX_W-1:0] stop_index;
  wire fatal_desc_fire;
  wire cpl_failed;

  vmd_job_fetch #(
      .FEATURES    (FEATURES),
      .MAX_ANTENNAS(MAX_ANTENNAS)
  ) u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl_enable     (ctrl_enable),
      .ctrl_abort      (ctrl_abort),
      .desc_base       (desc_base),
      .desc_prod       (desc_prod),
      .desc_cons       (desc_cons),
      .abort_level     (abort_reg),
      .abort_idle      (abort_state_reg == ABORT_IDLE),
      .flush           (flush_reg),
      .fatal_valid     (fatal_valid_reg),
      .fatal_desc_fire (fatal_desc_fire),
      .cpl_failed      (cpl_failed),
      .fetch_hint      (fetch_hint),
      .slot_free       (slot_free_vec),
      .slot_live       (slot_live_vec),
      .desc_req_valid  (desc_req_valid),
      .desc_req_ready  (desc_req_ready),
      .desc_req_addr   (desc_req_addr),
      .desc_req_len    (desc_req_len),
      .desc_req_slot   (desc_req_slot),
      .desc_beat_valid (desc_beat_valid),
      .desc_beat_data  (desc_beat_data),
      .desc_beat_err   (desc_beat_err),
      .desc_cons_inc   (desc_cons_inc),
      .job_desc        (job_desc),
      .fetch_alloc     (fetch_alloc),
      .alloc_ptr       (alloc_ptr),
      .fetch_slot      (fetch_slot),
      .fetch_requesting(fetch_requesting),
      .fetch_cancel    (fetch_cancel),
      .beat_failed     (beat_failed),
      .fetch_drop      (fetch_drop),
      .check_finish    (check_finish),
      .check_field     (check_field),
      .fetch_state     (fetch_state),
      .fetch_idle      (fetch_idle),
      .fetch_settled   (fetch_settled),
      .stop_pending    (stop_pending),
      .stop_index      (stop_index)
  );

  // Dispatch in descriptor order
  reg job_start_valid_reg;
  wire dispatch_fire = job_start_valid_reg && job_start_ready && !flush_reg;
  wire [SLOT_W-1:0] dispatch_next = (dispatch_ptr_reg == SLOTS - 1) ? {SLOT_W{1'b0}} :
      dispatch_ptr_reg + 1'b1;
  wire dispatch_skip = !job_start_valid_reg && slot_rejected_vec[dispatch_ptr_reg] &&
                       !slot_passed[dispatch_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_start_valid_reg <= 1'b0;
      dispatch_ptr_reg    <= {SLOT_W{1'b0}};
    end else if (flush_reg) begin
      // Flush resolves every undispatched job, so dispatch restarts at the next allocation
      job_start_valid_reg <= 1'b0;
      dispatch_ptr_reg    <= alloc_ptr;
    end else if (job_start_valid_reg) begin
      if (job_start_ready) begin
        job_start_valid_reg <= 1'b0;
        dispatch_ptr_reg    <= dispatch_next;
      end
    end else if (dispatch_skip) begin
      dispatch_ptr_reg <= dispatch_next;
    end else if (slot_ready_vec[dispatch_ptr_reg] && !abort_reg) begin
      job_start_valid_reg <= 1'b1;
    end
  end

  assign job_start_valid = job_start_valid_reg;
  assign job_start_slot  = dispatch_ptr_reg;

  // Completion in descriptor order
  wire [SLOT_W-1:0] head_ptr;
  wire head_ready = slot_done_vec[head_ptr] ||
      (slot_rejected_vec[head_ptr] && slot_passed[head_ptr]);
  wire cpl_retire;
  wire [IDX_W-1:0] cpl_failed_index;
  wire cpl_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] cpl_state;
  /* verilator lint_on UNUSEDSIGNAL */
  wire event_valid;

  vmd_job_cpl u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_base          (cpl_base),
      .cpl_size          (cpl_size),
      .cpl_prod          (cpl_prod),
      .cpl_cons          (cpl_cons),
      .head_ptr          (head_ptr),
      .head_ready        (head_ready),
      .head_tag          (job_desc[DESC_W*head_ptr+:32]),
      .head_invalid      (slot_invalid[head_ptr]),
      .head_field        (slot_field[head_ptr]),
      .head_read_failed  (slot_rd_err[head_ptr]),
      .head_read_detail  (slot_rd_detail[head_ptr]),
      .head_read_addr    (slot_rd_addr[head_ptr]),
      .head_write_failed (slot_wr_err[head_ptr]),
      .head_write_resp   (slot_wr_resp[head_ptr]),
      .head_write_addr   (slot_wr_addr[head_ptr]),
      .head_aborted      (slot_aborted[head_ptr]),
      .head_llr_bytes    (slot_llr_bytes[head_ptr]),
      .head_pivots       (slot_pivots[head_ptr]),
      .head_cycles       (slot_cycles[head_ptr]),
      .head_index        (slot_index[head_ptr]),
      .kill              (kill_reg),
      .purge             (purge),
      .alloc_ptr         (alloc_ptr),
      .cpl_valid         (cpl_valid),
      .cpl_ready         (cpl_ready),
      .cpl_addr          (cpl_addr),
      .cpl_data          (cpl_data),
      .cpl_done_valid    (cpl_done_valid),
      .cpl_done_err      (cpl_done_err),
      .cpl_retire        (cpl_retire),
      .cpl_failed        (cpl_failed),
      .cpl_failed_index  (cpl_failed_index),
      .cpl_idle          (cpl_idle),
      .cpl_state         (cpl_state),
      .event_valid       (event_valid),
      .event_tag         (cpl_event_tag),
      .event_status      (cpl_event_status),
      .event_detail      (cpl_event_detail),
      .event_pivot_blocks(cpl_event_pivot_blocks)
  );

  assign cpl_event_valid = event_valid;

  // Fatal halts
  reg [`VMD_FATAL_W-1:0] fatal_cause_reg;
  reg [IDX_W-1:0] fatal_index_reg;

  assign fatal_desc_fire = stop_pending && table_empty && fetch_idle && cpl_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_valid_reg <= 1'b0;
      fatal_cause_reg <= `VMD_FATAL_NONE;
      fatal_index_reg <= {IDX_W{1'b0}};
    end else begin
      fatal_valid_reg <= cpl_failed || fatal_desc_fire;
      if (cpl_failed) begin
        fatal_cause_reg <= `VMD_FATAL_CPL_WRITE;
        fatal_index_reg <= cpl_failed_index;
      end else if (fatal_desc_fire) begin
        fatal_cause_reg <= `VMD_FATAL_DESC_READ;
        fatal_index_reg <= stop_index;
      end
    end
  end

  assign fatal_valid = fatal_valid_reg;
  assign fatal_cause = fatal_cause_reg;
  assign fatal_index = fatal_index_reg;

  // Abort
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_state_reg <= ABORT_IDLE;
      abort_reg       <= 1'b0;
      flush_reg       <= 1'b0;
      quiet_reg       <= 1'b0;
      abort_done_reg  <= 1'b0;
      kill_reg        <= 1'b0;
      abort_flush_next_reg <= 1'b0;
    end else begin
      flush_reg      <= 1'b0;
      abort_done_reg <= 1'b0;
      quiet_reg      <= all_quiet && fetch_settled;
      abort_flush_next_reg <= 1'b0;
      if (cpl_failed) begin
        kill_reg <= 1'b1;
      end
      case (abort_state_reg)
        ABORT_IDLE: begin
          // A failed record write stops the jobs in flight the way an abort does
          if (ctrl_abort || cpl_failed) begin
            abort_state_reg      <= ABORT_ARM;
            abort_flush_next_reg <= 1'b1;
          end
        end
        ABORT_ARM: begin
          // Raise abort a cycle after the announcement, so the announcement leaves a flop
          abort_state_reg      <= ABORT_WAIT;
          abort_reg            <= 1'b1;
          abort_flush_next_reg <= 1'b1;
        end
        ABORT_WAIT: begin
          // Quiet must hold for two cycles so a last beat in flight is seen first
          if (quiet_reg && all_quiet && fetch_settled) begin
            abort_state_reg <= ABORT_FLUSH;
            abort_reg       <= 1'b0;
            flush_reg       <= 1'b1;
          end else begin
            abort_flush_next_reg <= 1'b1;
          end
        end
        ABORT_FLUSH: begin
          abort_state_reg <= ABORT_DRAIN;
        end
        ABORT_DRAIN: begin
          // Only a software abort reports done; a later one starts again from idle
          if (table_empty && cpl_idle) begin
            abort_state_reg <= ABORT_DONE;
            abort_done_reg  <= ctrl_abort;
          end
        end
        ABORT_DONE: begin
          abort_state_reg <= ABORT_IDLE;
          kill_reg        <= 1'b0;
        end
        default: abort_state_reg <= ABORT_IDLE;
      endcase
    end
  end

  // Abort or flush in the next cycle, for the read engine's registered request readies
  assign abort_flush_next = abort_flush_next_reg;

  assign purge      = kill_reg && abort_state_reg == ABORT_DRAIN;
  assign abort      = abort_reg;
  assign flush      = flush_reg;
  assign abort_done = abort_done_reg;

  // Job table slots
  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : gen_slot
      wire is_fetch = fetch_slot == slot_g;

      vmd_job_slot u_slot (
          .clk              (clk),
          .rst_n            (rst_n),
          .alloc            (fetch_alloc && alloc_ptr == slot_g),
          .alloc_index      (desc_cons),
          .fetch_requesting (fetch_requesting && is_fetch),
          .cancel           ((fetch_cancel || beat_failed || fetch_drop) && is_fetch),
          .checked          (check_finish && is_fetch),
          .check_field      (check_field),
          .started          (dispatch_fire && dispatch_ptr_reg == slot_g),
          .skipped          (dispatch_skip && dispatch_ptr_reg == slot_g && !flush_reg),
          .flush            (flush_reg),
          .read_error       (rd_err_valid && rd_err_slot == slot_g),
          .read_error_stream(rd_err_stream),
          .read_error_resp  (rd_err_resp),
          .read_error_beat  (rd_err_addr[ADDR_W-1:`VMD_BEAT_SHIFT]),
          .write_done       (wr_job_done_valid && wr_job_done_slot == slot_g),
          .write_done_err   (wr_job_done_err),
          .write_err_resp   (wr_job_err_resp),
          .write_err_addr   (wr_job_err_addr),
          .write_llr_bytes  (wr_job_llr_bytes),
          .write_resp       (wr_resp_valid && wr_resp_slot == slot_g),
          .written_llr_bytes(wr_llr_bytes[32*slot_g+:32]),
          .pivot            (pivot_valid && pivot_slot == slot_g),
          .retired          (cpl_retire && head_ptr == slot_g),
          .purge            (purge),
          .state            (slot_state[slot_g]),
          .free             (slot_free_vec[slot_g]),
          .live             (slot_live_vec[slot_g]),
          .ready            (slot_ready_vec[slot_g]),
          .rejected         (slot_rejected_vec[slot_g]),
          .done             (slot_done_vec[slot_g]),
          .passed           (slot_passed[slot_g]),
          .desc_invalid     (slot_invalid[slot_g]),
          .field            (slot_field[slot_g]),
          .aborted          (slot_aborted[slot_g]),
          .read_failed      (slot_rd_err[slot_g]),
          .read_detail      (slot_rd_detail[slot_g]),
          .read_addr        (slot_rd_addr[slot_g]),
          .write_failed     (slot_wr_err[slot_g]),
          .write_resp_code  (slot_wr_resp[slot_g]),
          .write_addr       (slot_wr_addr[slot_g]),
          .llr_bytes        (slot_llr_bytes[slot_g]),
          .pivots           (slot_pivots[slot_g]),
          .cycles           (slot_cycles[slot_g]),
          .index            (slot_index[slot_g])
      );

      assign slot_state_flat[3*slot_g+:3] = slot_state[slot_g];
      assign slot_index_flat[IDX_W*slot_g+:IDX_W] = slot_index[slot_g];
      assign job_fail[slot_g] = slot_rd_err[slot_g];
    end
  endgenerate

  // Status to the register file

  // Inputs that carry no state here; delivery order already names the beat and slot
  wire unused_inputs = &{1'b0, desc_size, desc_beat_last, desc_beat_slot,
                         rd_err_addr[`VMD_BEAT_SHIFT-1:0]};

  // Busy until CPL_PROD has taken the last record, so a ring write never meets the advance
  assign sched_busy = !table_empty || !fetch_idle || event_valid;
  assign sched_idle = !sched_busy && abort_state_reg == ABORT_IDLE && cpl_idle;

endmodule
