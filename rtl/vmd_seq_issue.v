// Sequencer pass issue

`include "vmd_defs.vh"

module vmd_seq_issue #(
    parameter SB_DEPTH = 1024,
    parameter GROUP_W  = 12,
    parameter ITEM_W   = 67
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              flush,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                              abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    input  wire [                       1:0] queue_fail,
    input  wire [          2*`VMD_PRB_W-1:0] requested_blocks,
    input  wire [             2*GROUP_W-1:0] requested_groups,
    output wire [                       1:0] job_retire,

    // Items
    input  wire              item_valid,
    output wire              item_ready,
    input  wire [ITEM_W-1:0] item_data,

    // Sample buffer
    input wire [$clog2(SB_DEPTH+1)-1:0] sb_count,
    input wire                          sb_rd_en,

    // H loads
    output reg                      hload_valid,
    input  wire                     hload_ready,
    output reg  [  `VMD_SLOT_W-1:0] hload_slot,
    output reg                      hload_block_slot,
    output reg  [              1:0] hload_est0,
    output reg  [              1:0] hload_est1,
    output reg  [             15:0] hload_weight,
    output reg                      hload_hreg,
    output reg                      hload_release,
    input  wire                     hload_done_valid,
    input  wire                     hload_done_hreg,
    input  wire [   `VMD_EXP_W-1:0] hload_done_exp,
    input  wire [`VMD_SIGMA2_W-1:0] hload_done_sigma2,

    // Array passes
    output reg                       pass_valid,
    input  wire                      pass_ready,
    output reg  [   `VMD_PASS_W-1:0] pass_type,
    output reg  [   `VMD_SLOT_W-1:0] pass_slot,
    output reg                       pass_hreg,
    output reg  [  `VMD_LAYER_W-1:0] pass_layers,
    output reg  [    `VMD_ANT_W-1:0] pass_antennas,
    output reg                       pass_ainv_buf,
    output reg  [  `VMD_SHIFT_W-1:0] pass_shift,
    input  wire                      pass_done_valid,
    input  wire [`VMD_EST_PORTS-1:0] est_valid,
    input  wire                      est_last,

    // Solver
    output reg                        solve_valid,
    input  wire                       solve_ready,
    output reg                        solve_buf,
    output reg  [    `VMD_SLOT_W-1:0] solve_slot,
    output reg  [   `VMD_LAYER_W-1:0] solve_layers,
    output reg  [  `VMD_SIGMA2_W-1:0] solve_sigma2,
    input  wire                       solve_done_valid,
    input  wire                       solve_done_buf,
    /* verilator lint_off UNUSEDSIGNAL */
    // The demapper takes the pivot flag with the item parameters
    input  wire                       solve_done_pivot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`VMD_AINV_EXP_W-1:0] solve_done_shift,
    output reg                        ainv_release_valid,
    output reg                        ainv_release_buf,

    // Estimate FIFO reservation
    output reg                    grp_valid,
    input  wire                   grp_ready,
    output reg  [`VMD_SLOT_W-1:0] grp_slot,
    output reg  [ `VMD_PRB_W-1:0] grp_prb_index,
    output reg  [ `VMD_SYM_W-1:0] grp_symbol_index,
    output reg                    grp_item_first,
    output reg                    grp_drop,
    output reg                    grp_job_end,
    output reg                    grp_pivot,

    output wire                 quiet,
    output wire [2*GROUP_W-1:0] issued_groups,
    output wire [2*GROUP_W-1:0] retired_groups
);

  localparam SYM_W = `VMD_SYM_W;
  localparam PRB_W = `VMD_PRB_W;
  localparam COUNT_W = $clog2(SB_DEPTH + 1);
  localparam CREDIT_W = COUNT_W + 7;
  localparam RELEASE_W = 4 + `VMD_W_SLOTS;
  localparam FLIGHT_DEPTH = 16;
  localparam FLIGHT_PTR_W = 4;

  // Item record fields
  localparam F_QUEUE = 0;
  localparam F_SLOT = 1;
  localparam F_BLOCK = 3;
  localparam F_BLOCK_PRB = 12;
  localparam F_PRBS = 21;
  localparam F_SYMBOL = 24;
  localparam F_DATA_SYMBOL = 28;
  localparam F_GROUP = 32;
  localparam F_EST0 = 44;
  localparam F_EST1 = 46;
  localparam F_WEIGHT = 48;
  localparam F_RELEASE = 64;
  localparam F_JOB_LAST = 65;
  localparam F_END = 66;

  // Gram stage states
  localparam G_IDLE = 2'd0;
  localparam G_SOLVE = 2'd1;
  localparam G_PASS = 2'd2;

  // Equalization stage states
  localparam R_IDLE = 3'd0;
  localparam R_FILTER = 3'd1;
  localparam R_GROUP = 3'd2;
  localparam R_GRP = 3'd3;
  localparam R_PASS = 3'd4;
  localparam R_END = 3'd5;

  // Item ring
  reg  [                        4*ITEM_W-1:0] ring_reg;
  reg  [                                 2:0] write_ptr_reg;
  reg  [                                 2:0] load_ptr_reg;
  reg  [                                 2:0] gram_ptr_reg;
  reg  [                                 2:0] re_ptr_reg;
  reg  [                                 3:0] loaded_item_reg;
  reg  [                                 3:0] item_hreg_reg;
  reg  [                                 3:0] solved_item_reg;
  reg  [                                 3:0] item_buf_reg;

  // Shared resources
  reg                                         next_hreg_reg;
  reg                                         next_block_slot_reg;
  reg                                         next_buf_reg;
  reg  [                                 1:0] hreg_busy_reg;
  reg  [                                 1:0] hreg_loaded_reg;
  reg  [                    2*`VMD_EXP_W-1:0] hreg_exp_reg;
  reg  [                 2*`VMD_SIGMA2_W-1:0] hreg_sigma2_reg;
  reg  [                                 1:0] buf_busy_reg;
  reg  [                                 1:0] ainv_ready_reg;
  reg  [               2*`VMD_AINV_EXP_W-1:0] ainv_shift_reg;
  reg  [                    `VMD_W_SLOTS-1:0] w_busy_reg;

  // Releases that wait for the end of the pass reading them
  reg  [                       RELEASE_W-1:0] pass_release_reg;
  reg  [          FLIGHT_DEPTH*RELEASE_W-1:0] flight_release_reg;
  reg  [                    FLIGHT_PTR_W-1:0] flight_head_reg;
  reg  [                      FLIGHT_PTR_W:0] flight_fill_reg;
  reg  [                    `VMD_W_SLOTS-1:0] w_wait_reg;
  reg  [                    `VMD_W_SLOTS-1:0] w_hold_reg;

  // Stage state
  reg  [                                 1:0] gram_state_reg;
  reg  [                                 2:0] re_state_reg;
  reg  [                           SYM_W-1:0] re_symbol_reg;
  reg  [                           SYM_W-1:0] re_data_symbol_reg;
  reg  [                                 1:0] re_prb_reg;
  reg  [                         GROUP_W-1:0] re_group_reg;
  reg                                         re_first_reg;
  reg  [                    `VMD_SHIFT_W-1:0] re_shift_reg;
  reg                                         re_pivot_reg;
  reg  [                        CREDIT_W-1:0] committed_reg;
  reg  [                       2*GROUP_W-1:0] issued_reg;
  reg  [                       2*GROUP_W-1:0] retired_reg;
  reg  [                                 7:0] flight_queue_reg;
  reg  [                                 3:0] flight_count_reg;

  // Item views
  wire [                          ITEM_W-1:0] load_item;
  wire [                          ITEM_W-1:0] gram_item;
  wire [                          ITEM_W-1:0] re_item;
  wire                                        load_has;
  wire                                        gram_has;
  wire                                        re_has;
  wire                                        ring_full;

  wire                                        load_queue;
  wire                                        load_failed;
  wire                                        load_block_requested;
  wire                                        load_skip;
  wire                                        load_start;
  wire                                        load_fire;

  wire                                        gram_queue;
  wire                                        gram_failed;
  wire                                        gram_hreg;
  wire                                        gram_gate;
  wire                                        gram_skip;
  wire                                        gram_start;
  wire                                        gram_offer;
  wire [                     `VMD_SLOT_W-1:0] gram_slot;
  wire [                    `VMD_LAYER_W-1:0] gram_layers;
  wire [                      `VMD_ANT_W-1:0] gram_antennas;

  wire                                        re_queue;
  wire                                        re_failed;
  wire                                        re_solved;
  wire                                        re_hreg;
  wire                                        re_buf;
  wire [                     `VMD_SLOT_W-1:0] re_slot;
  wire [                    `VMD_LAYER_W-1:0] re_layers;
  wire [                      `VMD_ANT_W-1:0] re_antennas;
  wire [                    `VMD_SYMBOLS-1:0] re_mask;
  wire                                        re_time_mode;
  wire [`VMD_SYMBOLS*`VMD_D_SYMBOL_CFG_W-1:0] re_cfg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                                15:0] re_cfg_next;
  wire [                                 7:0] filter_pulled;
  wire [                       RELEASE_W-1:0] done_release;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                           SYM_W-1:0] re_next_symbol;
  wire                                        re_next_valid;
  wire                                        re_run_more;
  wire                                        re_last_prb;
  wire                                        re_last_group;
  wire [                    `VMD_W_SLOTS-1:0] re_w_need;
  wire [                                 6:0] re_beats;
  wire                                        re_requested;
  wire [                          CREDIT_W:0] re_need;
  wire                                        re_present;
  wire                                        filter_offer;
  wire                                        group_offer;
  wire                                        re_offer;

  wire                                        pass_fire;
  wire                                        pass_load;
  wire                                        take_gram;
  wire                                        take_re;
  wire [                      `VMD_EXP_W-1:0] item_exp;
  wire [                 `VMD_AINV_EXP_W-1:0] item_ainv_shift;
  wire [                    `VMD_SHIFT_W-1:0] filter_shift;
  wire [                    `VMD_SHIFT_W-1:0] filter_base;
  wire [                                 7:0] est_base;
  wire                                        shift_pivot;
  wire [                    `VMD_SHIFT_W-1:0] est_shift;

  wire [                       RELEASE_W-1:0] attach_release;
  wire [                    `VMD_W_SLOTS-1:0] loose_w;
  wire                                        w_needs_fire;
  wire [                    FLIGHT_PTR_W-1:0] flight_tail;
  wire [                      FLIGHT_PTR_W:0] flight_left;
  wire [                                 1:0] free_hreg;
  wire [                                 1:0] free_buf;
  wire [                    `VMD_W_SLOTS-1:0] free_w;
  wire                                        gram_free_hreg;
  wire                                        re_item_done;
  wire                                        est_done;
  wire                                        grp_fire;
  wire                                        retire_fire;
  wire                                        re_all_retired;

  // Unused job fields
  wire [31:0] unused_tag_a, unused_tag_b, unused_stride_a, unused_stride_b;
  wire [63:0] unused_sbase_a, unused_sbase_b, unused_cbase_a, unused_cbase_b;
  wire [`VMD_PRB_W-1:0] unused_start_a, unused_start_b, unused_count_a, unused_count_b;
  wire [`VMD_SYMBOLS-1:0] unused_mask_a;
  wire [2:0] unused_bp_a, unused_bp_b, unused_ec_a, unused_ec_b;
  wire unused_tm_a;
  wire [`VMD_SYMBOLS*`VMD_D_SYMBOL_CFG_W-1:0] unused_cfg_a;

  // Ring access
  assign load_item = ring_reg[load_ptr_reg[1:0]*ITEM_W+:ITEM_W];
  assign gram_item = ring_reg[gram_ptr_reg[1:0]*ITEM_W+:ITEM_W];
  assign re_item = ring_reg[re_ptr_reg[1:0]*ITEM_W+:ITEM_W];
  assign load_has = load_ptr_reg != write_ptr_reg;
  assign gram_has = gram_ptr_reg != load_ptr_reg;
  assign re_has = re_ptr_reg != gram_ptr_reg;
  assign ring_full = (write_ptr_reg[1:0] == re_ptr_reg[1:0]) && (write_ptr_reg[2] != re_ptr_reg[2]);
  assign item_ready = !ring_full;

  // H load stage
  assign load_queue = load_item[F_QUEUE];
  assign load_failed = queue_fail[load_queue];
  assign load_block_requested = load_item[F_BLOCK+:PRB_W] < requested_blocks[load_queue*PRB_W+:PRB_W];
  assign load_skip            = load_has && !hload_valid &&
                                (load_item[F_END] || (load_failed && !load_block_requested));
  assign load_start           = load_has && !hload_valid && !load_skip && load_block_requested &&
                                !hreg_busy_reg[next_hreg_reg] && !abort;
  assign load_fire = hload_valid && hload_ready;

  // Gram stage
  assign gram_queue = gram_item[F_QUEUE];
  assign gram_failed = queue_fail[gram_queue];
  assign gram_hreg = item_hreg_reg[gram_ptr_reg[1:0]];
  assign gram_slot = gram_item[F_SLOT+:`VMD_SLOT_W];
  assign gram_gate = gram_item[F_GROUP+:GROUP_W] < requested_groups[gram_queue*GROUP_W+:GROUP_W];
  assign gram_skip            = gram_has && (gram_state_reg == G_IDLE) &&
                                (gram_item[F_END] || !loaded_item_reg[gram_ptr_reg[1:0]] ||
                                 (gram_failed && hreg_loaded_reg[gram_hreg]));
  assign gram_free_hreg       = gram_has && (gram_state_reg == G_IDLE) && !gram_item[F_END] &&
                                loaded_item_reg[gram_ptr_reg[1:0]] && gram_failed &&
                                hreg_loaded_reg[gram_hreg];
  assign gram_start           = gram_has && (gram_state_reg == G_IDLE) && !gram_skip &&
                                !gram_failed && hreg_loaded_reg[gram_hreg] &&
                                !buf_busy_reg[next_buf_reg] && gram_gate && !abort;
  assign gram_offer = gram_state_reg == G_PASS;

  vmd_seq_job_fields gram_fields (
      .job_desc     (job_desc),
      .slot         (gram_slot),
      .tag          (unused_tag_a),
      .antennas     (gram_antennas),
      .layers       (gram_layers),
      .prb_start    (unused_start_a),
      .prb_count    (unused_count_a),
      .symbol_mask  (unused_mask_a),
      .block_prbs   (unused_bp_a),
      .time_mode    (unused_tm_a),
      .est_count    (unused_ec_a),
      .symbol_stride(unused_stride_a),
      .sample_base  (unused_sbase_a),
      .channel_base (unused_cbase_a),
      .symbol_cfg   (unused_cfg_a)
  );

  // Equalization stage
  assign re_queue  = re_item[F_QUEUE];
  assign re_failed = queue_fail[re_queue];
  assign re_solved = solved_item_reg[re_ptr_reg[1:0]];
  assign re_hreg   = item_hreg_reg[re_ptr_reg[1:0]];
  assign re_buf    = item_buf_reg[re_ptr_reg[1:0]];
  assign re_slot   = re_item[F_SLOT+:`VMD_SLOT_W];

  vmd_seq_job_fields re_fields (
      .job_desc     (job_desc),
      .slot         (re_slot),
      .tag          (unused_tag_b),
      .antennas     (re_antennas),
      .layers       (re_layers),
      .prb_start    (unused_start_b),
      .prb_count    (unused_count_b),
      .symbol_mask  (re_mask),
      .block_prbs   (unused_bp_b),
      .time_mode    (re_time_mode),
      .est_count    (unused_ec_b),
      .symbol_stride(unused_stride_b),
      .sample_base  (unused_sbase_b),
      .channel_base (unused_cbase_b),
      .symbol_cfg   (re_cfg)
  );

  vmd_seq_next_symbol re_next_finder (
      .mask      (re_mask),
      .symbol    (re_symbol_reg),
      .from_start(1'b0),
      .next      (re_next_symbol),
      .found     (re_next_valid)
  );

  // Group position within the item
  assign re_cfg_next = re_cfg[re_next_symbol*`VMD_D_SYMBOL_CFG_W+:`VMD_D_SYMBOL_CFG_W];
  assign re_run_more   = re_next_valid && (re_time_mode == `VMD_TIME_HOLD) &&
                         (re_cfg_next[1:0] == re_item[F_EST0+:2]);
  assign re_last_prb = ({1'b0, re_prb_reg} + 3'd1) >= re_item[F_PRBS+:3];
  assign re_last_group = re_last_prb && !re_run_more;

  // Direct filters fill the low W slots, four layers per slot
  assign re_w_need     = (re_layers > 5'd12) ? 4'b1111 :
                         (re_layers > 5'd8) ? 4'b0111 :
                         (re_layers > 5'd4) ? 4'b0011 : 4'b0001;
  assign re_beats = {2'd0, re_antennas[6:2]} + {1'd0, re_antennas[6:2], 1'b0};
  assign re_requested = re_group_reg < requested_groups[re_queue*GROUP_W+:GROUP_W];
  assign re_need = {1'b0, committed_reg} + {{(CREDIT_W - 6) {1'b0}}, re_beats};
  assign re_present = re_need <= {{(CREDIT_W - COUNT_W + 1) {1'b0}}, sb_count};
  assign filter_offer  = (re_state_reg == R_FILTER) && ainv_ready_reg[re_buf] &&
                         ((w_busy_reg & re_w_need) == {`VMD_W_SLOTS{1'b0}});
  assign group_offer = re_state_reg == R_PASS;
  assign re_offer = filter_offer || group_offer;
  assign re_item_done  = ((re_state_reg == R_PASS) && take_re && re_last_group) ||
                         ((re_state_reg == R_GROUP) && !re_requested && re_failed);

  // Shifts from the A^-1 exponent and the block exponent
  assign item_exp = hreg_exp_reg[re_hreg*`VMD_EXP_W+:`VMD_EXP_W];
  assign item_ainv_shift = ainv_shift_reg[re_buf*`VMD_AINV_EXP_W+:`VMD_AINV_EXP_W];
  assign filter_base = (item_ainv_shift >= 6'd14) ? {1'b0, item_ainv_shift[5:1]} - 6'd7 : 6'd0;
  assign est_base = {2'b00, item_ainv_shift} - {4'd0, item_exp} - 8'd12 - {2'b00, filter_base};
  assign filter_pulled = {2'b00, filter_base} + est_base;

  // A negative estimate shift moves into the filter shift; when that goes negative
  // too, the item is flagged like a pivot underflow
  assign filter_shift    = !est_base[7] ? filter_base :
                           !filter_pulled[7] ? filter_pulled[`VMD_SHIFT_W-1:0] : {`VMD_SHIFT_W{1'b0}};
  assign est_shift = !est_base[7] ? est_base[`VMD_SHIFT_W-1:0] : {`VMD_SHIFT_W{1'b0}};
  assign shift_pivot = est_base[7] && filter_pulled[7];

  // Pass arbitration, Gram first
  assign pass_fire = pass_valid && pass_ready;
  assign pass_load = (!pass_valid || pass_ready) && !abort;
  assign take_gram = pass_load && gram_offer;
  assign take_re = pass_load && !gram_offer && re_offer;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pass_valid <= 1'b0;
    end else if (take_gram || take_re) begin
      pass_valid <= 1'b1;
    end else if (pass_fire) begin
      pass_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_gram) begin
      pass_type     <= `VMD_PASS_GRAM;
      pass_slot     <= gram_slot;
      pass_hreg     <= gram_hreg;
      pass_layers   <= gram_layers;
      pass_antennas <= gram_antennas;
      pass_ainv_buf <= item_buf_reg[gram_ptr_reg[1:0]];
      pass_shift    <= {`VMD_SHIFT_W{1'b0}};
    end else if (take_re) begin
      pass_type     <= filter_offer ? `VMD_PASS_FILTER : `VMD_PASS_RE;
      pass_slot     <= re_slot;
      pass_hreg     <= re_hreg;
      pass_layers   <= re_layers;
      pass_antennas <= re_antennas;
      pass_ainv_buf <= re_buf;
      pass_shift    <= filter_offer ? filter_shift : re_shift_reg;
    end
  end

  // Tie the H register and A^-1 buffer of a filter to its pass and free them when
  // the array reports that pass done; the array reports passes in order. W slots are
  // free once the last RE pass reading them is accepted, because a later filter
  // writes W only after its own issue cycles in the same pipeline.
  assign attach_release = (take_re && filter_offer) ?
                              {(2'b01 << re_hreg), (2'b01 << re_buf), {`VMD_W_SLOTS{1'b0}}} :
                              {RELEASE_W{1'b0}};
  assign loose_w        = ((take_re && group_offer && re_last_group && re_solved) ||
                           (re_item_done && re_solved && !take_re)) ? re_w_need :
                                                                      {`VMD_W_SLOTS{1'b0}};
  assign w_needs_fire = take_gram || take_re || (pass_valid && !pass_fire);
  assign flight_tail = flight_head_reg + flight_fill_reg[FLIGHT_PTR_W-1:0];
  assign flight_left = flight_fill_reg - {{FLIGHT_PTR_W{1'b0}}, pass_done_valid};
  assign done_release   = pass_done_valid ? flight_release_reg[flight_head_reg*RELEASE_W+:RELEASE_W] :
                                            {RELEASE_W{1'b0}};
  assign free_hreg = done_release[RELEASE_W-1-:2];
  assign free_buf = done_release[RELEASE_W-3-:2];
  assign free_w = w_hold_reg;

  always @(posedge clk) begin
    if (take_gram || take_re) pass_release_reg <= attach_release;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_release_reg <= {FLIGHT_DEPTH * RELEASE_W{1'b0}};
      flight_head_reg    <= {FLIGHT_PTR_W{1'b0}};
      flight_fill_reg    <= {(FLIGHT_PTR_W + 1) {1'b0}};
      w_hold_reg         <= {`VMD_W_SLOTS{1'b0}};
    end else begin
      if (pass_done_valid) flight_head_reg <= flight_head_reg + 1'b1;
      flight_fill_reg <= flight_left + {{FLIGHT_PTR_W{1'b0}}, pass_fire};
      if (pass_fire) flight_release_reg[flight_tail*RELEASE_W+:RELEASE_W] <= pass_release_reg;

      // Hold W slots of the last RE pass until it is accepted
      w_hold_reg <= (pass_fire ? w_wait_reg : {`VMD_W_SLOTS{1'b0}}) |
                    (w_needs_fire ? {`VMD_W_SLOTS{1'b0}} : loose_w);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w_wait_reg <= {`VMD_W_SLOTS{1'b0}};
    end else begin
      w_wait_reg <= (pass_fire ? {`VMD_W_SLOTS{1'b0}} : w_wait_reg) |
                    (w_needs_fire ? loose_w : {`VMD_W_SLOTS{1'b0}});
    end
  end

  // Fill the item ring
  always @(posedge clk) begin
    if (item_valid && item_ready) begin
      ring_reg[write_ptr_reg[1:0]*ITEM_W+:ITEM_W] <= item_data;
    end
  end

  // Resource state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg       <= 3'd0;
      load_ptr_reg        <= 3'd0;
      loaded_item_reg     <= 4'd0;
      item_hreg_reg       <= 4'd0;
      next_hreg_reg       <= 1'b0;
      next_block_slot_reg <= 1'b0;
      next_buf_reg        <= 1'b0;
      hreg_busy_reg       <= 2'b00;
      hreg_loaded_reg     <= 2'b00;
      hreg_exp_reg        <= {2 * `VMD_EXP_W{1'b0}};
      hreg_sigma2_reg     <= {2 * `VMD_SIGMA2_W{1'b0}};
      buf_busy_reg        <= 2'b00;
      ainv_ready_reg      <= 2'b00;
      ainv_shift_reg      <= {2 * `VMD_AINV_EXP_W{1'b0}};
      w_busy_reg          <= {`VMD_W_SLOTS{1'b0}};
      hload_valid         <= 1'b0;
      ainv_release_valid  <= 1'b0;
      ainv_release_buf    <= 1'b0;
    end else begin
      if (item_valid && item_ready) write_ptr_reg <= write_ptr_reg + 3'd1;

      // Issue H loads in item order
      if (load_skip) begin
        loaded_item_reg[load_ptr_reg[1:0]] <= 1'b0;
        load_ptr_reg                       <= load_ptr_reg + 3'd1;
      end
      if (load_start) begin
        hload_valid                    <= 1'b1;
        hreg_busy_reg[next_hreg_reg]   <= 1'b1;
        hreg_loaded_reg[next_hreg_reg] <= 1'b0;
      end
      if (load_fire) begin
        hload_valid                        <= 1'b0;
        loaded_item_reg[load_ptr_reg[1:0]] <= 1'b1;
        item_hreg_reg[load_ptr_reg[1:0]]   <= hload_hreg;
        load_ptr_reg                       <= load_ptr_reg + 3'd1;
        next_hreg_reg                      <= !next_hreg_reg;
        if (hload_release) next_block_slot_reg <= !next_block_slot_reg;
      end
      if (hload_done_valid) begin
        hreg_loaded_reg[hload_done_hreg]                              <= 1'b1;
        hreg_exp_reg[hload_done_hreg*`VMD_EXP_W+:`VMD_EXP_W]          <= hload_done_exp;
        hreg_sigma2_reg[hload_done_hreg*`VMD_SIGMA2_W+:`VMD_SIGMA2_W] <= hload_done_sigma2;
      end

      // A failed item that was never solved frees its H register once loaded
      if (gram_free_hreg) begin
        hreg_busy_reg[gram_hreg]   <= 1'b0;
        hreg_loaded_reg[gram_hreg] <= 1'b0;
      end

      // Reserve the A^-1 buffer with the solve
      if (gram_start) begin
        buf_busy_reg[next_buf_reg] <= 1'b1;
        next_buf_reg               <= !next_buf_reg;
      end
      if (solve_done_valid) begin
        ainv_ready_reg[solve_done_buf]                                  <= 1'b1;
        ainv_shift_reg[solve_done_buf*`VMD_AINV_EXP_W+:`VMD_AINV_EXP_W] <= solve_done_shift;
      end

      // Releases at the end of a pass, W slots taken by a filter
      if (free_hreg[0]) begin
        hreg_busy_reg[0]   <= 1'b0;
        hreg_loaded_reg[0] <= 1'b0;
      end
      if (free_hreg[1]) begin
        hreg_busy_reg[1]   <= 1'b0;
        hreg_loaded_reg[1] <= 1'b0;
      end
      if (free_buf[0]) begin
        buf_busy_reg[0]   <= 1'b0;
        ainv_ready_reg[0] <= 1'b0;
      end
      if (free_buf[1]) begin
        buf_busy_reg[1]   <= 1'b0;
        ainv_ready_reg[1] <= 1'b0;
      end
      w_busy_reg         <= (w_busy_reg | ((take_re && filter_offer) ? re_w_need : 4'd0)) & ~free_w;
      ainv_release_valid <= |free_buf;
      ainv_release_buf   <= free_buf[1];
    end
  end

  // H load command
  always @(posedge clk) begin
    if (load_start) begin
      hload_slot       <= load_item[F_SLOT+:`VMD_SLOT_W];
      hload_block_slot <= next_block_slot_reg;
      hload_est0       <= load_item[F_EST0+:2];
      hload_est1       <= load_item[F_EST1+:2];
      hload_weight     <= load_item[F_WEIGHT+:16];
      hload_hreg       <= next_hreg_reg;
      hload_release    <= load_item[F_RELEASE];
    end
  end

  // Solve command and Gram pass
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gram_state_reg  <= G_IDLE;
      gram_ptr_reg    <= 3'd0;
      solved_item_reg <= 4'd0;
      item_buf_reg    <= 4'd0;
      solve_valid     <= 1'b0;
    end else begin
      case (gram_state_reg)
        G_IDLE: begin
          if (gram_skip) begin
            solved_item_reg[gram_ptr_reg[1:0]] <= 1'b0;
            gram_ptr_reg                       <= gram_ptr_reg + 3'd1;
          end else if (gram_start) begin
            solved_item_reg[gram_ptr_reg[1:0]] <= 1'b1;
            item_buf_reg[gram_ptr_reg[1:0]]    <= next_buf_reg;
            solve_valid                        <= 1'b1;
            gram_state_reg                     <= G_SOLVE;
          end
        end
        G_SOLVE: begin
          if (solve_ready) begin
            solve_valid    <= 1'b0;
            gram_state_reg <= G_PASS;
          end
        end
        G_PASS: begin
          if (take_gram) begin
            gram_ptr_reg   <= gram_ptr_reg + 3'd1;
            gram_state_reg <= G_IDLE;
          end
        end
        default: gram_state_reg <= G_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (gram_start) begin
      solve_buf    <= next_buf_reg;
      solve_slot   <= gram_slot;
      solve_layers <= gram_layers;
      solve_sigma2 <= hreg_sigma2_reg[gram_hreg*`VMD_SIGMA2_W+:`VMD_SIGMA2_W];
    end
  end

  // Filter, then the groups of the item, then the job end marker
  assign grp_fire    = grp_valid && grp_ready;
  assign retire_fire = grp_fire && grp_job_end;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      re_state_reg       <= R_IDLE;
      re_ptr_reg         <= 3'd0;
      re_symbol_reg      <= {SYM_W{1'b0}};
      re_data_symbol_reg <= {SYM_W{1'b0}};
      re_prb_reg         <= 2'd0;
      re_group_reg       <= {GROUP_W{1'b0}};
      re_first_reg       <= 1'b0;
      re_shift_reg       <= {`VMD_SHIFT_W{1'b0}};
      re_pivot_reg       <= 1'b0;
      grp_valid          <= 1'b0;
      grp_pivot          <= 1'b0;
      grp_slot           <= {`VMD_SLOT_W{1'b0}};
      grp_prb_index      <= {PRB_W{1'b0}};
      grp_symbol_index   <= {SYM_W{1'b0}};
      grp_item_first     <= 1'b0;
      grp_drop           <= 1'b0;
      grp_job_end        <= 1'b0;
    end else begin
      case (re_state_reg)
        R_IDLE: begin
          if (re_has) begin
            re_pivot_reg       <= 1'b0;
            re_symbol_reg      <= re_item[F_SYMBOL+:SYM_W];
            re_data_symbol_reg <= re_item[F_DATA_SYMBOL+:SYM_W];
            re_prb_reg         <= 2'd0;
            re_group_reg       <= re_item[F_GROUP+:GROUP_W];
            re_first_reg       <= 1'b1;
            if (re_item[F_END]) begin
              re_state_reg <= R_END;
            end else if (re_solved) begin
              re_state_reg <= R_FILTER;
            end else begin
              re_state_reg <= R_GROUP;
            end
          end
        end
        R_FILTER: begin
          if (take_re) begin
            re_shift_reg <= est_shift;
            re_pivot_reg <= shift_pivot;
            re_state_reg <= R_GROUP;
          end
        end
        R_GROUP: begin
          if (re_requested && re_present && !abort) begin
            grp_valid        <= 1'b1;
            grp_slot         <= re_slot;
            grp_prb_index    <= re_item[F_BLOCK_PRB+:PRB_W] + {7'd0, re_prb_reg};
            grp_symbol_index <= re_data_symbol_reg;
            grp_item_first   <= re_first_reg && re_solved;
            grp_drop         <= re_failed || !re_solved;
            grp_job_end      <= 1'b0;
            grp_pivot        <= re_pivot_reg;
            re_state_reg     <= R_GRP;
          end else if (re_item_done) begin
            re_state_reg <= re_item[F_JOB_LAST] ? R_END : R_IDLE;
            if (!re_item[F_JOB_LAST]) re_ptr_reg <= re_ptr_reg + 3'd1;
          end
        end
        R_GRP: begin
          if (grp_ready) begin
            grp_valid    <= 1'b0;
            re_state_reg <= R_PASS;
          end
        end
        R_PASS: begin
          if (take_re) begin
            re_first_reg <= 1'b0;
            re_group_reg <= re_group_reg + 1'b1;
            if (!re_last_prb) begin
              re_prb_reg <= re_prb_reg + 2'd1;
            end else begin
              re_prb_reg         <= 2'd0;
              re_symbol_reg      <= re_next_symbol;
              re_data_symbol_reg <= re_data_symbol_reg + 1'b1;
            end
            if (re_last_group) begin
              re_state_reg <= re_item[F_JOB_LAST] ? R_END : R_IDLE;
              if (!re_item[F_JOB_LAST]) re_ptr_reg <= re_ptr_reg + 3'd1;
            end else begin
              re_state_reg <= R_GROUP;
            end
          end
        end
        R_END: begin
          if (!grp_valid && re_all_retired) begin
            grp_valid   <= 1'b1;
            grp_slot    <= re_slot;
            grp_drop    <= 1'b0;
            grp_pivot   <= 1'b0;
            grp_job_end <= 1'b1;
            grp_item_first <= 1'b0;
          end else if (grp_fire) begin
            grp_valid    <= 1'b0;
            grp_job_end  <= 1'b0;
            re_ptr_reg   <= re_ptr_reg + 3'd1;
            re_state_reg <= R_IDLE;
          end
        end
        default: re_state_reg <= R_IDLE;
      endcase
    end
  end

  // The end marker follows the estimates of every group of the job
  assign re_all_retired = issued_reg[re_queue*GROUP_W+:GROUP_W] ==
                          retired_reg[re_queue*GROUP_W+:GROUP_W];
  assign job_retire = retire_fire ? (2'b01 << re_queue) : 2'b00;

  // Count reserved samples not yet popped, and groups issued and retired per job
  assign est_done = est_last && |est_valid;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      committed_reg    <= {CREDIT_W{1'b0}};
      issued_reg       <= {2 * GROUP_W{1'b0}};
      retired_reg      <= {2 * GROUP_W{1'b0}};
      flight_queue_reg <= 8'd0;
      flight_count_reg <= 4'd0;
    end else begin
      committed_reg <= committed_reg +
                       ((take_re && group_offer) ? {{(CREDIT_W - 7) {1'b0}}, re_beats} : {CREDIT_W{1'b0}}) -
                       {{(CREDIT_W - 1) {1'b0}}, sb_rd_en};
      if (retire_fire) begin
        issued_reg[re_queue*GROUP_W+:GROUP_W]  <= {GROUP_W{1'b0}};
        retired_reg[re_queue*GROUP_W+:GROUP_W] <= {GROUP_W{1'b0}};
      end
      if (take_re && group_offer) begin
        issued_reg[re_queue*GROUP_W+:GROUP_W] <= issued_reg[re_queue*GROUP_W+:GROUP_W] + 1'b1;
      end
      if (est_done) begin
        retired_reg[flight_queue_reg[0]*GROUP_W+:GROUP_W] <=
            retired_reg[flight_queue_reg[0]*GROUP_W+:GROUP_W] + 1'b1;
      end
      case ({
        take_re && group_offer, est_done
      })
        2'b10: begin
          flight_queue_reg[flight_count_reg[2:0]] <= re_queue;
          flight_count_reg                        <= flight_count_reg + 4'd1;
        end
        2'b01: begin
          flight_queue_reg <= {1'b0, flight_queue_reg[7:1]};
          flight_count_reg <= flight_count_reg - 4'd1;
        end
        2'b11: begin
          flight_queue_reg <= {1'b0, flight_queue_reg[7:1]};
          flight_queue_reg[flight_count_reg[2:0]-3'd1] <= re_queue;
        end
        default: ;
      endcase
    end
  end

  assign quiet          = abort && !pass_valid;
  assign issued_groups  = issued_reg;
  assign retired_groups = retired_reg;

endmodule
