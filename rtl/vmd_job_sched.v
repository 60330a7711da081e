// Job scheduler

`include "vmd_defs.vh"

module vmd_job_sched #(
    // Implemented features, see vmd_desc_check
    parameter [4:0] FEATURES = 5'b00000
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
    input  wire rd_quiet,
    input  wire seq_quiet,
    input  wire dem_quiet,
    input  wire wr_quiet,
    output wire flush
);

  localparam SLOTS = `VMD_SLOTS;
  localparam SLOT_W = `VMD_SLOT_W;
  localparam DESC_W = `VMD_DESC_W;
  localparam BEAT_W = `VMD_AXI_DATA_W;
  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;
  localparam BEATS = `VMD_DESC_BEATS;
  localparam integer LAST_BEAT_INDEX = BEATS - 1;
  localparam [2:0] LAST_BEAT = LAST_BEAT_INDEX[2:0];

  // Slot states
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_FETCH = 3'd1;
  localparam [2:0] SLOT_READY = 3'd2;
  localparam [2:0] SLOT_RUN = 3'd3;
  localparam [2:0] SLOT_INVALID = 3'd4;
  localparam [2:0] SLOT_DONE = 3'd5;

  // Fetch states
  localparam [2:0] FETCH_IDLE = 3'd0;
  localparam [2:0] FETCH_ADDR_LO = 3'd1;
  localparam [2:0] FETCH_ADDR_HI = 3'd2;
  localparam [2:0] FETCH_REQ = 3'd3;
  localparam [2:0] FETCH_BEATS = 3'd4;
  localparam [2:0] FETCH_CHECK = 3'd5;

  // Completion states
  localparam [2:0] CPL_IDLE = 3'd0;
  localparam [2:0] CPL_BUILD = 3'd1;
  localparam [2:0] CPL_ADDR_HI = 3'd2;
  localparam [2:0] CPL_SPACE = 3'd3;
  localparam [2:0] CPL_REQ = 3'd4;
  localparam [2:0] CPL_RESP = 3'd5;

  // Abort states
  localparam [2:0] ABORT_IDLE = 3'd0;
  localparam [2:0] ABORT_WAIT = 3'd1;
  localparam [2:0] ABORT_FLUSH = 3'd2;
  localparam [2:0] ABORT_DRAIN = 3'd3;
  localparam [2:0] ABORT_DONE = 3'd4;

  function [SLOT_W-1:0] next_slot;
    input [SLOT_W-1:0] slot;
    begin
      next_slot = (slot == SLOTS - 1) ? {SLOT_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  reg [2:0] fetch_state_reg;
  reg [2:0] cpl_state_reg;
  reg [2:0] abort_state_reg;

  reg [SLOT_W-1:0] alloc_ptr_reg;
  reg [SLOT_W-1:0] dispatch_ptr_reg;
  reg [SLOT_W-1:0] head_ptr_reg;

  // Per-slot state, written in gen_slot below
  wire [2:0] slot_state[0:SLOTS-1];
  wire slot_invalid_code[0:SLOTS-1];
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

  wire [31:0] slot_tag[0:SLOTS-1];
  wire slot_passed[0:SLOTS-1];
  wire table_empty;
  wire fatal_desc_fire;

  // Abort level and flush pulse
  reg abort_reg;
  reg flush_reg;
  reg quiet_reg;
  reg abort_done_reg;
  reg kill_reg;
  wire purge;
  wire cpl_failed;
  wire all_quiet = rd_quiet & seq_quiet & dem_quiet & wr_quiet;

  // ---------------------------------------------------------------------------
  // Descriptor fetch
  // ---------------------------------------------------------------------------

  reg hint_ok_reg;
  reg fatal_valid_reg;
  reg stop_reg;
  reg stop_reported_reg;
  reg [IDX_W-1:0] stop_index_reg;
  reg [SLOT_W-1:0] fetch_slot_reg;
  reg [IDX_W-1:0] fetch_index_reg;
  reg [32:0] fetch_addr_lo_reg;
  reg [ADDR_W-1:0] fetch_addr_reg;
  reg desc_req_valid_reg;
  reg [2:0] beat_count_reg;
  reg beat_err_reg;
  reg cons_inc_reg;

  // A halt reported this cycle clears ENABLE only at its end
  wire fetch_allowed = ctrl_enable && !ctrl_abort && abort_state_reg == ABORT_IDLE && !stop_reg &&
                       !fatal_valid_reg &&
                       hint_ok_reg && desc_prod != desc_cons &&
                       slot_state[alloc_ptr_reg] == SLOT_FREE;
  wire fetch_alloc = fetch_state_reg == FETCH_IDLE && fetch_allowed;
  wire fetch_cancel = (fetch_state_reg == FETCH_ADDR_LO || fetch_state_reg == FETCH_ADDR_HI) &&
                      abort_reg;
  wire beat_take = fetch_state_reg == FETCH_BEATS && desc_beat_valid && !flush_reg;
  wire beat_final = beat_take && beat_count_reg == LAST_BEAT;
  wire beat_failed = beat_final && (beat_err_reg || desc_beat_err);
  wire beat_passed = beat_final && !(beat_err_reg || desc_beat_err);
  // The read engine refuses requests under abort, so flush withdraws a pending one
  wire fetch_drop = (fetch_state_reg == FETCH_REQ || fetch_state_reg == FETCH_BEATS) && flush_reg;
  wire check_done;
  wire [`VMD_FIELD_W-1:0] check_field;
  wire check_finish = fetch_state_reg == FETCH_CHECK && check_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg    <= FETCH_IDLE;
      desc_req_valid_reg <= 1'b0;
      beat_count_reg     <= 3'd0;
      beat_err_reg       <= 1'b0;
      cons_inc_reg       <= 1'b0;
      alloc_ptr_reg      <= {SLOT_W{1'b0}};
      stop_reg           <= 1'b0;
      stop_reported_reg  <= 1'b0;
      stop_index_reg     <= {IDX_W{1'b0}};
    end else begin
      cons_inc_reg <= beat_passed;
      case (fetch_state_reg)
        FETCH_IDLE: begin
          if (fetch_alloc) begin
            fetch_state_reg <= FETCH_ADDR_LO;
          end
        end
        FETCH_ADDR_LO: begin
          fetch_state_reg <= abort_reg ? FETCH_IDLE : FETCH_ADDR_HI;
        end
        FETCH_ADDR_HI: begin
          if (abort_reg) begin
            fetch_state_reg <= FETCH_IDLE;
          end else begin
            fetch_state_reg    <= FETCH_REQ;
            desc_req_valid_reg <= 1'b1;
          end
        end
        FETCH_REQ: begin
          if (fetch_drop) begin
            fetch_state_reg    <= FETCH_IDLE;
            desc_req_valid_reg <= 1'b0;
          end else if (desc_req_ready) begin
            fetch_state_reg    <= FETCH_BEATS;
            desc_req_valid_reg <= 1'b0;
            beat_count_reg     <= 3'd0;
            beat_err_reg       <= 1'b0;
          end
        end
        FETCH_BEATS: begin
          if (fetch_drop) begin
            fetch_state_reg <= FETCH_IDLE;
          end else if (beat_take) begin
            beat_count_reg <= beat_count_reg + 1'b1;
            beat_err_reg   <= beat_err_reg | desc_beat_err;
            if (beat_failed) begin
              fetch_state_reg <= FETCH_IDLE;
              stop_reg        <= 1'b1;
              stop_index_reg  <= fetch_index_reg;
            end else if (beat_passed) begin
              fetch_state_reg <= FETCH_CHECK;
              alloc_ptr_reg   <= next_slot(alloc_ptr_reg);
            end
          end
        end
        FETCH_CHECK: begin
          if (check_done) begin
            fetch_state_reg <= FETCH_IDLE;
          end
        end
        default: fetch_state_reg <= FETCH_IDLE;
      endcase

      // Release the stop once the halt has cleared ENABLE
      if (fatal_desc_fire) begin
        stop_reported_reg <= 1'b1;
      end
      if (stop_reported_reg && !ctrl_enable) begin
        stop_reg          <= 1'b0;
        stop_reported_reg <= 1'b0;
      end

      // Drop a pending fetch halt under a record write halt; the failed descriptor was not counted
      if (cpl_failed) begin
        stop_reg          <= 1'b0;
        stop_reported_reg <= 1'b0;
      end
    end
  end

  // Compute the fetch address over two cycles
  always @(posedge clk) begin
    if (fetch_alloc) begin
      fetch_slot_reg  <= alloc_ptr_reg;
      fetch_index_reg <= desc_cons;
    end
    if (fetch_state_reg == FETCH_ADDR_LO) begin
      fetch_addr_lo_reg <= {1'b0, desc_base[31:0]} + {8'd0, fetch_index_reg, 9'd0};
    end
    if (fetch_state_reg == FETCH_ADDR_HI) begin
      fetch_addr_reg <= {desc_base[ADDR_W-1:32] + fetch_addr_lo_reg[32], fetch_addr_lo_reg[31:0]};
    end
  end

  // Gate fetches on the sequencer's hint for the job fetched last. The gate
  // closes at the fetch itself, not at dispatch, so that a second descriptor
  // is not fetched while the first is still being validated; that would put
  // the whole first job into the second job's span. A job that never reaches
  // compute (invalid, failed fetch) reopens it once nothing is live.
  always @(posedge clk) begin
    if (!rst_n) begin
      hint_ok_reg <= 1'b1;
    end else if (fetch_alloc) begin
      hint_ok_reg <= 1'b0;
    end else if (fetch_hint || slot_live_vec == {SLOTS{1'b0}}) begin
      hint_ok_reg <= 1'b1;
    end
  end

  vmd_desc_check #(
      .FEATURES(FEATURES)
  ) u_desc_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_take),
      .beat_index (beat_count_reg),
      .beat_data  (desc_beat_data),
      .check_start(beat_passed),
      .check_done (check_done),
      .check_field(check_field)
  );

  // Store descriptor beats in the fetch slot
  genvar desc_slot_g;
  generate
    for (desc_slot_g = 0; desc_slot_g < SLOTS; desc_slot_g = desc_slot_g + 1) begin : gen_desc
      reg     [DESC_W-1:0] data_reg;
      integer              beat;

      always @(posedge clk) begin
        for (beat = 0; beat < BEATS; beat = beat + 1) begin
          if (beat_take && fetch_slot_reg == desc_slot_g && beat_count_reg == beat[2:0]) begin
            data_reg[BEAT_W*beat+:BEAT_W] <= desc_beat_data;
          end
        end
      end

      assign job_desc[DESC_W*desc_slot_g+:DESC_W] = data_reg;
      assign slot_tag[desc_slot_g] = data_reg[`VMD_D_TAG];
    end
  endgenerate

  assign desc_req_valid = desc_req_valid_reg;
  assign desc_req_addr  = fetch_addr_reg;
  assign desc_req_len   = `VMD_DESC_BYTES;
  assign desc_req_slot  = fetch_slot_reg;
  assign desc_cons_inc  = cons_inc_reg;

  // ---------------------------------------------------------------------------
  // Dispatch in descriptor order
  // ---------------------------------------------------------------------------

  reg job_start_valid_reg;
  wire dispatch_fire = job_start_valid_reg && job_start_ready && !flush_reg;
  wire dispatch_skip = !job_start_valid_reg && slot_state[dispatch_ptr_reg] == SLOT_INVALID &&
                       !slot_passed[dispatch_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      job_start_valid_reg <= 1'b0;
      dispatch_ptr_reg    <= {SLOT_W{1'b0}};
    end else if (flush_reg) begin
      // Flush resolves every undispatched job, so dispatch restarts at the next allocation
      job_start_valid_reg <= 1'b0;
      dispatch_ptr_reg    <= alloc_ptr_reg;
    end else if (job_start_valid_reg) begin
      if (job_start_ready) begin
        job_start_valid_reg <= 1'b0;
        dispatch_ptr_reg    <= next_slot(dispatch_ptr_reg);
      end
    end else if (dispatch_skip) begin
      dispatch_ptr_reg <= next_slot(dispatch_ptr_reg);
    end else if (slot_state[dispatch_ptr_reg] == SLOT_READY && !abort_reg) begin
      job_start_valid_reg <= 1'b1;
    end
  end

  assign job_start_valid = job_start_valid_reg;
  assign job_start_slot  = dispatch_ptr_reg;

  // ---------------------------------------------------------------------------
  // Completion in descriptor order
  // ---------------------------------------------------------------------------

  reg [32:0] cpl_addr_lo_reg;
  reg [ADDR_W-1:0] cpl_addr_reg;
  reg cpl_valid_reg;
  reg cpl_full_reg;
  reg [31:0] rec_tag_reg;
  reg [`VMD_STATUS_W-1:0] rec_status_reg;
  reg [`VMD_FIELD_W-1:0] rec_detail_reg;
  reg [ADDR_W-1:0] rec_addr_reg;
  reg [31:0] rec_pivots_reg;
  reg [31:0] rec_llr_bytes_reg;
  reg [31:0] rec_cycles_reg;
  reg [IDX_W-1:0] rec_index_reg;
  reg [IDX_W-1:0] rec_cpl_index_reg;
  reg event_valid_reg;
  reg [`VMD_FATAL_W-1:0] fatal_cause_reg;
  reg [IDX_W-1:0] fatal_index_reg;

  wire [IDX_W-1:0] cpl_mask = ~({IDX_W{1'b1}} << cpl_size);
  wire [2:0] head_state = slot_state[head_ptr_reg];
  wire cpl_start = cpl_state_reg == CPL_IDLE && !kill_reg &&
                   (head_state == SLOT_DONE ||
                    (head_state == SLOT_INVALID && slot_passed[head_ptr_reg]));
  wire cpl_retire = cpl_state_reg == CPL_RESP && cpl_done_valid;
  assign cpl_failed = cpl_retire && cpl_done_err;

  // Track a full completion ring one cycle behind the indices
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_full_reg <= 1'b1;
    end else begin
      cpl_full_reg <= ((cpl_prod + 1'b1) & cpl_mask) == cpl_cons;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_state_reg   <= CPL_IDLE;
      cpl_valid_reg   <= 1'b0;
      head_ptr_reg    <= {SLOT_W{1'b0}};
      event_valid_reg <= 1'b0;
    end else begin
      event_valid_reg <= cpl_retire && !cpl_done_err;
      case (cpl_state_reg)
        CPL_IDLE: begin
          if (cpl_start) begin
            cpl_state_reg <= CPL_BUILD;
          end
        end
        CPL_BUILD: begin
          cpl_state_reg <= CPL_ADDR_HI;
        end
        CPL_ADDR_HI: begin
          cpl_state_reg <= CPL_SPACE;
        end
        CPL_SPACE: begin
          if (!cpl_full_reg) begin
            cpl_state_reg <= CPL_REQ;
            cpl_valid_reg <= 1'b1;
          end
        end
        CPL_REQ: begin
          if (cpl_ready) begin
            cpl_state_reg <= CPL_RESP;
            cpl_valid_reg <= 1'b0;
          end
        end
        CPL_RESP: begin
          if (cpl_done_valid) begin
            cpl_state_reg <= CPL_IDLE;
            head_ptr_reg  <= next_slot(head_ptr_reg);
          end
        end
        default: cpl_state_reg <= CPL_IDLE;
      endcase

      // Purge empties the whole table, so the head restarts at the next allocation
      if (purge) begin
        head_ptr_reg <= alloc_ptr_reg;
      end
    end
  end

  // Resolve the head job's status and build its record
  always @(posedge clk) begin
    if (cpl_state_reg == CPL_BUILD) begin
      cpl_addr_lo_reg   <= {1'b0, cpl_base[31:0]} + {11'd0, cpl_prod, 6'd0};
      rec_cpl_index_reg <= cpl_prod;
      rec_tag_reg       <= slot_tag[head_ptr_reg];
      rec_pivots_reg    <= slot_pivots[head_ptr_reg];
      rec_index_reg     <= slot_index[head_ptr_reg];
      rec_llr_bytes_reg <= slot_llr_bytes[head_ptr_reg];
      if (slot_invalid_code[head_ptr_reg]) begin
        rec_status_reg <= `VMD_ST_DESC_INVALID;
        rec_detail_reg <= slot_field[head_ptr_reg];
        rec_addr_reg   <= {ADDR_W{1'b0}};
      end else if (slot_rd_err[head_ptr_reg]) begin
        rec_status_reg <= `VMD_ST_READ_ERROR;
        rec_detail_reg <= {4'd0, slot_rd_detail[head_ptr_reg]};
        rec_addr_reg   <= slot_rd_addr[head_ptr_reg];
      end else if (slot_wr_err[head_ptr_reg]) begin
        rec_status_reg <= `VMD_ST_WRITE_ERROR;
        rec_detail_reg <= {4'd0, `VMD_STREAM_WRITE, slot_wr_resp[head_ptr_reg]};
        rec_addr_reg   <= slot_wr_addr[head_ptr_reg];
      end else if (slot_aborted[head_ptr_reg]) begin
        rec_status_reg <= `VMD_ST_ABORTED;
        rec_detail_reg <= {`VMD_FIELD_W{1'b0}};
        rec_addr_reg   <= {ADDR_W{1'b0}};
      end else begin
        rec_status_reg <= `VMD_ST_OK;
        rec_detail_reg <= {`VMD_FIELD_W{1'b0}};
        rec_addr_reg   <= {ADDR_W{1'b0}};
      end
    end
    if (cpl_state_reg == CPL_ADDR_HI) begin
      cpl_addr_reg <= {cpl_base[ADDR_W-1:32] + cpl_addr_lo_reg[32], cpl_addr_lo_reg[31:0]};
    end

    // Take the cycle count as the record issues; a job that wrote no data counts until here
    if (cpl_state_reg == CPL_SPACE && !cpl_full_reg) begin
      rec_cycles_reg <= slot_cycles[head_ptr_reg];
    end
  end

  reg [BEAT_W-1:0] record;

  always @(*) begin
    record                      = {BEAT_W{1'b0}};
    record[`VMD_C_TAG]          = rec_tag_reg;
    record[`VMD_C_STATUS]       = rec_status_reg;
    record[`VMD_C_DETAIL]       = rec_detail_reg;
    record[`VMD_C_FLAGS]        = {7'd0, rec_pivots_reg != 32'd0};
    record[`VMD_C_DESC_INDEX]   = rec_index_reg;
    record[`VMD_C_PIVOT_BLOCKS] = rec_pivots_reg;
    record[`VMD_C_ERROR_ADDR]   = rec_addr_reg;
    record[`VMD_C_LLR_BYTES]    = rec_llr_bytes_reg;
    record[`VMD_C_CYCLES]       = rec_cycles_reg;
  end

  assign cpl_valid = cpl_valid_reg;
  assign cpl_addr = cpl_addr_reg;
  assign cpl_data = record;

  assign cpl_event_valid = event_valid_reg;
  assign cpl_event_tag = rec_tag_reg;
  assign cpl_event_status = rec_status_reg;
  assign cpl_event_detail = rec_detail_reg;
  assign cpl_event_pivot_blocks = rec_pivots_reg;

  // ---------------------------------------------------------------------------
  // Fatal halts
  // ---------------------------------------------------------------------------

  assign table_empty = slot_free_vec == {SLOTS{1'b1}};
  assign fatal_desc_fire = stop_reg && !stop_reported_reg && table_empty &&
                         fetch_state_reg == FETCH_IDLE && cpl_state_reg == CPL_IDLE;

  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_valid_reg <= 1'b0;
      fatal_cause_reg <= `VMD_FATAL_NONE;
      fatal_index_reg <= {IDX_W{1'b0}};
    end else begin
      fatal_valid_reg <= cpl_failed || fatal_desc_fire;
      if (cpl_failed) begin
        fatal_cause_reg <= `VMD_FATAL_CPL_WRITE;
        fatal_index_reg <= rec_cpl_index_reg;
      end else if (fatal_desc_fire) begin
        fatal_cause_reg <= `VMD_FATAL_DESC_READ;
        fatal_index_reg <= stop_index_reg;
      end
    end
  end

  assign fatal_valid = fatal_valid_reg;
  assign fatal_cause = fatal_cause_reg;
  assign fatal_index = fatal_index_reg;

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------

  wire fetch_settled = fetch_state_reg == FETCH_IDLE || fetch_state_reg == FETCH_REQ ||
                       fetch_state_reg == FETCH_BEATS;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_state_reg <= ABORT_IDLE;
      abort_reg       <= 1'b0;
      flush_reg       <= 1'b0;
      quiet_reg       <= 1'b0;
      abort_done_reg  <= 1'b0;
      kill_reg        <= 1'b0;
    end else begin
      flush_reg      <= 1'b0;
      abort_done_reg <= 1'b0;
      quiet_reg      <= all_quiet && fetch_settled;
      if (cpl_failed) begin
        kill_reg <= 1'b1;
      end
      case (abort_state_reg)
        ABORT_IDLE: begin
          // A failed record write stops the jobs in flight the way an abort does
          if (ctrl_abort || cpl_failed) begin
            abort_state_reg <= ABORT_WAIT;
            abort_reg       <= 1'b1;
          end
        end
        ABORT_WAIT: begin
          // Quiet must hold for two cycles so a last beat in flight is seen first
          if (quiet_reg && all_quiet && fetch_settled) begin
            abort_state_reg <= ABORT_FLUSH;
            abort_reg       <= 1'b0;
            flush_reg       <= 1'b1;
          end
        end
        ABORT_FLUSH: begin
          abort_state_reg <= ABORT_DRAIN;
        end
        ABORT_DRAIN: begin
          // Only a software abort reports done; a later one starts again from idle
          if (table_empty && cpl_state_reg == CPL_IDLE) begin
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

  assign purge      = kill_reg && abort_state_reg == ABORT_DRAIN;
  assign abort      = abort_reg;
  assign flush      = flush_reg;
  assign abort_done = abort_done_reg;

  // ---------------------------------------------------------------------------
  // Job table slots
  // ---------------------------------------------------------------------------

  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : gen_slot
      reg [2:0] state_reg;
      reg [`VMD_FIELD_W-1:0] field_reg;
      reg aborted_reg;
      reg rd_err_reg;
      reg [3:0] rd_detail_reg;
      reg [ADDR_W-1:0] rd_addr_reg;
      reg wr_err_reg;
      reg [1:0] wr_resp_reg;
      reg [ADDR_W-1:0] wr_addr_reg;
      reg [31:0] llr_bytes_reg;
      reg [31:0] pivots_reg;
      reg [31:0] cycles_reg;
      reg counting_reg;
      reg [IDX_W-1:0] index_reg;
      reg passed_reg;

      wire is_fetch = fetch_slot_reg == slot_g;
      wire alloc = fetch_alloc && alloc_ptr_reg == slot_g;
      wire cancel = (fetch_cancel || beat_failed || fetch_drop) && is_fetch;
      wire checked = check_finish && is_fetch;
      wire started = dispatch_fire && dispatch_ptr_reg == slot_g;
      wire skipped = dispatch_skip && dispatch_ptr_reg == slot_g && !flush_reg;
      wire wr_done = wr_job_done_valid && wr_job_done_slot == slot_g && state_reg == SLOT_RUN;
      wire retired = cpl_retire && head_ptr_reg == slot_g;
      wire purged = purge && state_reg != SLOT_FREE;
      wire read_failed = rd_err_valid && rd_err_slot == slot_g &&
                         rd_err_stream != `VMD_STREAM_DESC && state_reg == SLOT_RUN;
      wire flushed = flush_reg && !wr_done && (state_reg == SLOT_READY || state_reg == SLOT_RUN);

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg    <= SLOT_FREE;
          counting_reg <= 1'b0;
          rd_err_reg   <= 1'b0;
          wr_err_reg   <= 1'b0;
          aborted_reg  <= 1'b0;
          passed_reg   <= 1'b0;
          field_reg    <= `VMD_FIELD_NONE;
        end else begin
          if (alloc) begin
            state_reg    <= SLOT_FETCH;
            counting_reg <= 1'b0;
            rd_err_reg   <= 1'b0;
            wr_err_reg   <= 1'b0;
            aborted_reg  <= 1'b0;
            passed_reg   <= 1'b0;
            field_reg    <= `VMD_FIELD_NONE;
          end
          if (fetch_state_reg == FETCH_ADDR_HI && is_fetch && !abort_reg) begin
            counting_reg <= 1'b1;
          end
          if (cancel) begin
            state_reg    <= SLOT_FREE;
            counting_reg <= 1'b0;
          end
          if (checked) begin
            field_reg <= check_field;
            if (check_field != `VMD_FIELD_NONE) begin
              state_reg <= SLOT_INVALID;
            end else begin
              state_reg <= SLOT_READY;
            end
          end
          if (started) begin
            state_reg  <= SLOT_RUN;
            passed_reg <= 1'b1;
          end
          if (skipped || flush_reg) begin
            passed_reg <= 1'b1;
          end
          if (read_failed && !rd_err_reg) begin
            rd_err_reg <= 1'b1;
          end
          if (wr_done) begin
            state_reg    <= SLOT_DONE;
            counting_reg <= 1'b0;
            wr_err_reg   <= wr_job_done_err;
          end
          if (flushed) begin
            state_reg   <= SLOT_DONE;
            aborted_reg <= 1'b1;
          end
          if (retired || purged) begin
            state_reg    <= SLOT_FREE;
            counting_reg <= 1'b0;
            rd_err_reg   <= 1'b0;
          end
        end
      end

      // Status payload
      always @(posedge clk) begin
        if (alloc) begin
          index_reg <= desc_cons;
          cycles_reg <= 32'd0;
          pivots_reg <= 32'd0;
          llr_bytes_reg <= 32'd0;
        end else begin
          if (counting_reg) begin
            cycles_reg <= cycles_reg + 1'b1;
          end
          if (pivot_valid && pivot_slot == slot_g && state_reg == SLOT_RUN) begin
            pivots_reg <= pivots_reg + 1'b1;
          end
        end
        if (read_failed && !rd_err_reg) begin
          rd_detail_reg <= {rd_err_stream, rd_err_resp};
          rd_addr_reg   <= {rd_err_addr[ADDR_W-1:`VMD_BEAT_SHIFT], {`VMD_BEAT_SHIFT{1'b0}}};
        end
        if (wr_done) begin
          wr_resp_reg   <= wr_job_err_resp;
          wr_addr_reg   <= wr_job_err_addr;
          llr_bytes_reg <= wr_job_llr_bytes;
        end
      end

      assign slot_state[slot_g] = state_reg;
      assign slot_passed[slot_g] = passed_reg;
      assign slot_invalid_code[slot_g] = state_reg == SLOT_INVALID || field_reg != `VMD_FIELD_NONE;
      assign slot_field[slot_g] = field_reg;
      assign slot_aborted[slot_g] = aborted_reg;
      assign slot_rd_err[slot_g] = rd_err_reg;
      assign slot_rd_detail[slot_g] = rd_detail_reg;
      assign slot_rd_addr[slot_g] = rd_addr_reg;
      assign slot_wr_err[slot_g] = wr_err_reg;
      assign slot_wr_resp[slot_g] = wr_resp_reg;
      assign slot_wr_addr[slot_g] = wr_addr_reg;
      assign slot_llr_bytes[slot_g] = llr_bytes_reg;
      assign slot_pivots[slot_g] = pivots_reg;
      assign slot_cycles[slot_g] = cycles_reg;
      assign slot_index[slot_g] = index_reg;
      assign slot_free_vec[slot_g] = state_reg == SLOT_FREE;
      assign slot_live_vec[slot_g] = state_reg == SLOT_FETCH || state_reg == SLOT_READY ||
                                     state_reg == SLOT_RUN;
      assign slot_state_flat[3*slot_g+:3] = state_reg;
      assign slot_index_flat[IDX_W*slot_g+:IDX_W] = index_reg;
      assign job_fail[slot_g] = rd_err_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Status to the register file
  // ---------------------------------------------------------------------------

  // Inputs that carry no state here; delivery order already names the beat and slot
  wire unused_inputs = &{1'b0, desc_size, desc_beat_last, desc_beat_slot};

  // Busy until CPL_PROD has taken the last record, so a ring write never meets the advance
  assign sched_busy = !table_empty || fetch_state_reg != FETCH_IDLE || event_valid_reg;
  assign sched_idle = !sched_busy && abort_state_reg == ABORT_IDLE && cpl_state_reg == CPL_IDLE;

endmodule
