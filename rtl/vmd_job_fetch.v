// Descriptor fetch and context store state

`include "vmd_defs.vh"

module vmd_job_fetch #(
    parameter [4:0] FEATURES     = 5'b00000,
    parameter       MAX_ANTENNAS = 64,
    parameter       CONTEXTS     = 1,
    parameter       CTX_W        = (CONTEXTS > 2) ? 2 : 1,
    parameter       SEQ_W        = 2
) (
    input wire clk,
    input wire rst_n,

    // Register file
    input wire [                CONTEXTS-1:0] ctrl_enable,
    input wire [CONTEXTS*`VMD_AXI_ADDR_W-1:0] desc_base,
    input wire [CONTEXTS*`VMD_RING_IDX_W-1:0] desc_prod,
    input wire [CONTEXTS*`VMD_RING_IDX_W-1:0] desc_cons,
    input wire [              CONTEXTS*9-1:0] slice_prbs,

    // Scheduler state
    input wire [CONTEXTS-1:0] ctx_stop,
    input wire [CONTEXTS-1:0] ctx_halt,
    input wire [CONTEXTS-1:0] cpl_failed,
    input wire [CONTEXTS-1:0] fatal_desc_fire,
    input wire                drain_idle,
    input wire                drain_level,
    input wire                flush,
    input wire [CONTEXTS-1:0] record_free,
    input wire [CONTEXTS-1:0] cpl_space,
    input wire [CONTEXTS-1:0] gate_open,
    input wire [CONTEXTS-1:0] copy_ctx,
    input wire [CONTEXTS-1:0] store_clear,

    // Slices taken from the store
    input wire             pick_commit,
    input wire [CTX_W-1:0] pick_ctx,
    input wire [      8:0] pick_prbs,
    input wire             pick_last,

    // Descriptor read port
    output wire                       desc_req_valid,
    input  wire                       desc_req_ready,
    output wire [`VMD_AXI_ADDR_W-1:0] desc_req_addr,
    output wire [ `VMD_REQ_LEN_W-1:0] desc_req_len,
    output wire [    `VMD_SLOT_W-1:0] desc_req_slot,
    input  wire                       desc_beat_valid,
    input  wire [`VMD_AXI_DATA_W-1:0] desc_beat_data,
    input  wire                       desc_beat_err,
    output wire [       CONTEXTS-1:0] desc_cons_inc,

    // Store writes
    output wire       beat_write,
    output wire [2:0] beat_index,

    // Store state per context
    output wire [CONTEXTS*2-1:0] store_state,
    output wire [CONTEXTS*SEQ_W-1:0] store_seq,
    output wire [CONTEXTS*9-1:0] store_next_first,
    output wire [CONTEXTS*9-1:0] store_left,
    output wire [CONTEXTS*10-1:0] store_slice_len,
    output wire [CONTEXTS*SEQ_W-1:0] fetch_seq,

    // Fetch events, all of the fetch context
    output wire                    fetch_alloc,
    output wire [       CTX_W-1:0] fetch_ctx,
    output wire [       SEQ_W-1:0] fetch_rec_seq,
    output wire                    fetch_requesting,
    output wire                    fetch_release,
    output wire                    fetch_tag_valid,
    output wire                    check_finish,
    output wire [`VMD_FIELD_W-1:0] check_field,
    output wire                    fetch_idle,
    output wire                    fetch_settled,

    // Descriptor read halt
    output wire [                CONTEXTS-1:0] stop_pending,
    output wire [CONTEXTS*`VMD_RING_IDX_W-1:0] stop_index
);

  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;
  localparam BEATS = `VMD_DESC_BEATS;
  localparam integer LAST_BEAT_INDEX = BEATS - 1;
  localparam [2:0] LAST_BEAT = LAST_BEAT_INDEX[2:0];
  localparam [CTX_W:0] CTX_COUNT = CONTEXTS[CTX_W:0];
  localparam [CTX_W-1:0] LAST_CTX = CTX_COUNT[CTX_W-1:0] - 1'b1;
  localparam integer LAST_SEQ_INDEX = 2;
  localparam [SEQ_W-1:0] LAST_SEQ = LAST_SEQ_INDEX[SEQ_W-1:0];

  // Fetch states
  localparam [2:0] FETCH_IDLE = 3'd0;
  localparam [2:0] FETCH_ADDR_LO = 3'd1;
  localparam [2:0] FETCH_ADDR_HI = 3'd2;
  localparam [2:0] FETCH_REQ = 3'd3;
  localparam [2:0] FETCH_BEATS = 3'd4;
  localparam [2:0] FETCH_CHECK = 3'd5;

  // Store states
  localparam [1:0] STORE_EMPTY = 2'd0;
  localparam [1:0] STORE_FETCH = 2'd1;
  localparam [1:0] STORE_CHECK = 2'd2;
  localparam [1:0] STORE_HOLD = 2'd3;

  reg [2:0] fetch_state_reg;
  reg [CTX_W-1:0] fetch_ctx_reg;
  reg [CTX_W-1:0] last_ctx_reg;
  reg [SEQ_W-1:0] fetch_rec_seq_reg;
  reg [IDX_W-1:0] fetch_index_reg;
  reg [32:0] fetch_addr_lo_reg;
  reg [ADDR_W-1:0] fetch_addr_reg;
  reg desc_req_valid_reg;
  reg [2:0] beat_count_reg;
  reg beat_err_reg;
  reg cons_inc_reg;
  reg [8:0] slice_prbs_reg;
  reg [CONTEXTS-1:0] may_fetch_reg;
  reg [CONTEXTS-1:0] gate_reg;
  reg [CONTEXTS-1:0] stop_reg;
  reg [CONTEXTS-1:0] stop_reported_reg;
  reg [CONTEXTS*SEQ_W-1:0] fetch_seq_reg;

  wire check_done;
  wire fetch_stopped = ctx_stop[fetch_ctx_reg] || drain_level;
  wire beat_take = fetch_state_reg == FETCH_BEATS && desc_beat_valid && !flush;
  wire beat_final = beat_take && beat_count_reg == LAST_BEAT;
  wire beat_passed = beat_final && !(beat_err_reg || desc_beat_err);
  wire beat_failed = beat_final && (beat_err_reg || desc_beat_err);
  wire fetch_cancel = (fetch_state_reg == FETCH_ADDR_LO || fetch_state_reg == FETCH_ADDR_HI) &&
                      fetch_stopped;
  // The read engine refuses requests under abort, so flush withdraws a pending one
  wire fetch_drop = (fetch_state_reg == FETCH_REQ || fetch_state_reg == FETCH_BEATS) && flush;

  // Pick the first context after the one that fetched last
  wire [CONTEXTS-1:0] fetch_candidates = may_fetch_reg & ctrl_enable & ~ctx_stop & ~ctx_halt &
                                         ~stop_reg;
  reg [CTX_W-1:0] alloc_ctx;
  reg alloc_found;
  integer step;
  reg [CTX_W:0] probe;

  always @(*) begin
    alloc_ctx   = last_ctx_reg;
    alloc_found = 1'b0;
    for (step = 1; step <= CONTEXTS; step = step + 1) begin
      probe = {1'b0, last_ctx_reg} + step[CTX_W:0];
      if (probe >= CTX_COUNT) begin
        probe = probe - CTX_COUNT;
      end
      if (!alloc_found && fetch_candidates[probe[CTX_W-1:0]]) begin
        alloc_found = 1'b1;
        alloc_ctx   = probe[CTX_W-1:0];
      end
    end
  end

  // No fetch starts while a copy runs, so the beats of at most one fetch slow a copy down
  assign fetch_alloc  = fetch_state_reg == FETCH_IDLE && alloc_found && drain_idle && !flush &&
                        copy_ctx == {CONTEXTS{1'b0}};
  assign check_finish = fetch_state_reg == FETCH_CHECK && check_done;

  // Register the fetch terms of every context
  genvar ctx_g;
  generate
    for (ctx_g = 0; ctx_g < CONTEXTS; ctx_g = ctx_g + 1) begin : gen_may
      wire [IDX_W-1:0] prod = desc_prod[IDX_W*ctx_g+:IDX_W];
      wire [IDX_W-1:0] cons = desc_cons[IDX_W*ctx_g+:IDX_W];

      always @(posedge clk) begin
        if (!rst_n) begin
          may_fetch_reg[ctx_g] <= 1'b0;
        end else begin
          may_fetch_reg[ctx_g] <= ctrl_enable[ctx_g] && !ctx_stop[ctx_g] && !stop_reg[ctx_g] &&
              !ctx_halt[ctx_g] && prod != cons && store_state[2*ctx_g+:2] == STORE_EMPTY &&
              record_free[ctx_g] && cpl_space[ctx_g] && gate_reg[ctx_g] && !copy_ctx[ctx_g];
        end
      end
    end
  endgenerate

  // Fetch state machine, one fetch at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg    <= FETCH_IDLE;
      desc_req_valid_reg <= 1'b0;
      beat_count_reg     <= 3'd0;
      beat_err_reg       <= 1'b0;
      cons_inc_reg       <= 1'b0;
      fetch_ctx_reg      <= {CTX_W{1'b0}};
      last_ctx_reg       <= LAST_CTX;
    end else begin
      cons_inc_reg <= beat_passed;
      case (fetch_state_reg)
        FETCH_IDLE: begin
          if (fetch_alloc) begin
            fetch_state_reg <= FETCH_ADDR_LO;
            fetch_ctx_reg   <= alloc_ctx;
            last_ctx_reg    <= alloc_ctx;
          end
        end
        FETCH_ADDR_LO: begin
          fetch_state_reg <= fetch_stopped ? FETCH_IDLE : FETCH_ADDR_HI;
        end
        FETCH_ADDR_HI: begin
          if (fetch_stopped) begin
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
            end else if (beat_passed) begin
              fetch_state_reg <= FETCH_CHECK;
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
    end
  end

  // Latch the fetch's ring index, record and slice length
  always @(posedge clk) begin
    if (fetch_alloc) begin
      fetch_index_reg   <= desc_cons[IDX_W*alloc_ctx+:IDX_W];
      fetch_rec_seq_reg <= fetch_seq_reg[SEQ_W*alloc_ctx+:SEQ_W];
      slice_prbs_reg    <= slice_prbs[9*alloc_ctx+:9];
    end
    if (fetch_state_reg == FETCH_ADDR_LO) begin
      fetch_addr_lo_reg <= {1'b0, desc_base[ADDR_W*fetch_ctx_reg+:32]} +
          {8'd0, fetch_index_reg, 9'd0};
    end
    if (fetch_state_reg == FETCH_ADDR_HI) begin
      fetch_addr_reg <= {
        desc_base[ADDR_W*fetch_ctx_reg+32+:32] + fetch_addr_lo_reg[32], fetch_addr_lo_reg[31:0]
      };
    end
  end

  // Store state and halts per context
  generate
    for (ctx_g = 0; ctx_g < CONTEXTS; ctx_g = ctx_g + 1) begin : gen_store
      wire is_fetch = fetch_ctx_reg == ctx_g;
      wire is_pick = pick_commit && pick_ctx == ctx_g;
      wire [1:0] block_shift = desc_beat_data[`VMD_D_BLOCK];
      wire [9:0] block_round = ({1'b0, slice_prbs_reg} + ~({10{1'b1}} << block_shift)) >>
          block_shift;
      reg [1:0] state_reg;
      reg [SEQ_W-1:0] seq_reg;
      wire [SEQ_W-1:0] count = fetch_seq_reg[SEQ_W*ctx_g+:SEQ_W];
      reg [8:0] next_first_reg;
      reg [8:0] left_reg;
      reg [9:0] slice_len_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg                         <= STORE_EMPTY;
          fetch_seq_reg[SEQ_W*ctx_g+:SEQ_W] <= {SEQ_W{1'b0}};
          gate_reg[ctx_g]                   <= 1'b1;
          stop_reg[ctx_g]                   <= 1'b0;
          stop_reported_reg[ctx_g]          <= 1'b0;
        end else begin
          // Advance the store
          if (fetch_alloc && alloc_ctx == ctx_g) begin
            state_reg <= STORE_FETCH;
            seq_reg   <= count;
          end
          if (is_fetch && (fetch_cancel || fetch_drop || beat_failed)) begin
            state_reg <= STORE_EMPTY;
          end
          // Step the record count, wrapping at three
          if (is_fetch && beat_passed) begin
            state_reg <= STORE_CHECK;
            fetch_seq_reg[SEQ_W*ctx_g+:SEQ_W] <= (count == LAST_SEQ) ? {SEQ_W{1'b0}} : count + 1'b1;
          end
          if (is_fetch && check_finish) begin
            state_reg <= (check_field == `VMD_FIELD_NONE && !ctx_stop[ctx_g]) ? STORE_HOLD :
                STORE_EMPTY;
          end
          if (state_reg == STORE_HOLD && (store_clear[ctx_g] || (is_pick && pick_last))) begin
            state_reg <= STORE_EMPTY;
          end

          // Close the gate at a fetch, open it at the context's fetch point
          if (fetch_alloc && alloc_ctx == ctx_g) begin
            gate_reg[ctx_g] <= 1'b0;
          end else if (gate_open[ctx_g]) begin
            gate_reg[ctx_g] <= 1'b1;
          end

          // Hold a descriptor read halt until the halt has cleared ENABLE
          if (is_fetch && beat_failed) begin
            stop_reg[ctx_g] <= 1'b1;
          end
          if (fatal_desc_fire[ctx_g]) begin
            stop_reported_reg[ctx_g] <= 1'b1;
          end
          if (stop_reported_reg[ctx_g] && !ctrl_enable[ctx_g]) begin
            stop_reg[ctx_g]          <= 1'b0;
            stop_reported_reg[ctx_g] <= 1'b0;
          end
          if (cpl_failed[ctx_g]) begin
            stop_reg[ctx_g]          <= 1'b0;
            stop_reported_reg[ctx_g] <= 1'b0;
          end
        end
      end

      // Take the slicing fields from beat 0 and advance them at each pick
      always @(posedge clk) begin
        if (is_fetch && beat_take && beat_count_reg == 3'd0) begin
          next_first_reg <= 9'd0;
          left_reg       <= desc_beat_data[`VMD_D_PRB_COUNT];
          slice_len_reg  <= (slice_prbs_reg == 9'd0) ? 10'd0 : block_round << block_shift;
        end
        if (is_pick) begin
          next_first_reg <= next_first_reg + pick_prbs;
          left_reg       <= left_reg - pick_prbs;
        end
      end

      reg [IDX_W-1:0] stop_index_reg;
      always @(posedge clk) begin
        if (is_fetch && beat_failed) begin
          stop_index_reg <= fetch_index_reg;
        end
      end

      assign store_state[2*ctx_g+:2] = state_reg;
      assign store_seq[SEQ_W*ctx_g+:SEQ_W] = seq_reg;
      assign store_next_first[9*ctx_g+:9] = next_first_reg;
      assign store_left[9*ctx_g+:9] = left_reg;
      assign store_slice_len[10*ctx_g+:10] = slice_len_reg;
      assign desc_cons_inc[ctx_g] = cons_inc_reg && is_fetch;
      assign stop_pending[ctx_g] = stop_reg[ctx_g] && !stop_reported_reg[ctx_g];
      assign stop_index[IDX_W*ctx_g+:IDX_W] = stop_index_reg;
    end
  endgenerate

  vmd_desc_check #(
      .FEATURES    (FEATURES),
      .MAX_ANTENNAS(MAX_ANTENNAS)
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

  assign desc_req_valid = desc_req_valid_reg;
  assign desc_req_addr  = fetch_addr_reg;
  assign desc_req_len   = `VMD_DESC_BYTES;
  generate
    if (CTX_W < `VMD_SLOT_W) begin : gen_slot_pad
      assign desc_req_slot = {{(`VMD_SLOT_W - CTX_W) {1'b0}}, fetch_ctx_reg};
    end else begin : gen_slot_full
      assign desc_req_slot = fetch_ctx_reg;
    end
  endgenerate

  assign beat_write = beat_take;
  assign beat_index = beat_count_reg;
  assign fetch_seq = fetch_seq_reg;

  assign fetch_ctx = (fetch_state_reg == FETCH_IDLE) ? alloc_ctx : fetch_ctx_reg;
  assign fetch_rec_seq = (fetch_state_reg == FETCH_IDLE) ?
      fetch_seq_reg[SEQ_W*alloc_ctx+:SEQ_W] : fetch_rec_seq_reg;
  assign fetch_requesting = fetch_state_reg == FETCH_ADDR_HI && !fetch_stopped;
  assign fetch_release = fetch_cancel || fetch_drop || beat_failed;
  assign fetch_tag_valid = beat_take && beat_count_reg == 3'd0;
  assign fetch_idle = fetch_state_reg == FETCH_IDLE;
  assign fetch_settled = fetch_state_reg == FETCH_IDLE || fetch_state_reg == FETCH_REQ ||
                         fetch_state_reg == FETCH_BEATS;

endmodule
