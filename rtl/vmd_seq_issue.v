// Sequencer pass issue

`include "vmd_defs.vh"
`include "vmd_seq_item.vh"

module vmd_seq_issue #(
    parameter SB_DEPTH = 1024,
    parameter GROUP_W  = 12,
    parameter ITEM_W   = `VMD_SEQ_ITEM_W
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
    input  wire                       solve_done_pivot,
    input  wire [`VMD_AINV_EXP_W-1:0] solve_done_shift,
    output reg                        ainv_release_valid,
    output reg                        ainv_release_buf,

    // Estimate FIFO reservation
    output wire                   grp_valid,
    input  wire                   grp_ready,
    output wire [`VMD_SLOT_W-1:0] grp_slot,
    output wire [ `VMD_PRB_W-1:0] grp_prb_index,
    output wire [ `VMD_SYM_W-1:0] grp_symbol_index,
    output wire                   grp_item_first,
    output wire                   grp_drop,
    output wire                   grp_job_end,
    output wire                   grp_pivot,

    output wire                          quiet,
    output wire [$clog2(SB_DEPTH+1)+6:0] committed_beats,
    output wire [         2*GROUP_W-1:0] issued_groups,
    output wire [         2*GROUP_W-1:0] retired_groups
);

  localparam PRB_W = `VMD_PRB_W;
  localparam RELEASE_W = 4 + `VMD_W_SLOTS;
  localparam FLIGHT_DEPTH = 16;
  localparam FLIGHT_PTR_W = 4;

  // Gram stage states
  localparam G_IDLE = 2'd0;
  localparam G_SOLVE = 2'd1;
  localparam G_PASS = 2'd2;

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
  reg  [                                 1:0] ainv_pivot_reg;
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

  // Item views, each stage reading its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                          ITEM_W-1:0] load_item;
  wire [                          ITEM_W-1:0] gram_item;
  /* verilator lint_on UNUSEDSIGNAL */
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

  wire                                        re_solved;
  wire                                        re_hreg;
  wire                                        re_buf;
  wire                                        re_advance;
  wire [                     `VMD_SLOT_W-1:0] re_slot;
  wire [                    `VMD_LAYER_W-1:0] re_layers;
  wire [                      `VMD_ANT_W-1:0] re_antennas;
  wire [                    `VMD_SHIFT_W-1:0] re_pass_shift;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                       RELEASE_W-1:0] done_release;
  wire                                        re_present;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                        re_last_group;
  wire [                    `VMD_W_SLOTS-1:0] re_w_need;
  wire                                        filter_offer;
  wire                                        group_offer;
  wire                                        re_offer;

  wire                                        pass_fire;
  wire                                        pass_load;
  wire                                        take_gram;
  wire                                        take_re;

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

  // Unused job fields
  wire [                                31:0] unused_tag;
  wire [                                31:0] unused_stride;
  wire [                                63:0] unused_sbase;
  wire [                                63:0] unused_cbase;
  wire [                      `VMD_PRB_W-1:0] unused_start;
  wire [                      `VMD_PRB_W-1:0] unused_count;
  wire [                    `VMD_SYMBOLS-1:0] unused_mask;
  wire [                                 2:0] unused_bp;
  wire [                                 2:0] unused_ec;
  wire                                        unused_tm;
  wire [`VMD_SYMBOLS*`VMD_D_SYMBOL_CFG_W-1:0] unused_cfg;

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
  assign load_queue = load_item[`VMD_SEQ_F_QUEUE];
  assign load_failed = queue_fail[load_queue];
  assign load_block_requested = load_item[`VMD_SEQ_F_BLOCK+:PRB_W] < requested_blocks[load_queue*PRB_W+:PRB_W];
  assign load_skip            = load_has && !hload_valid &&
                                (load_item[`VMD_SEQ_F_END] || (load_failed && !load_block_requested));
  assign load_start           = load_has && !hload_valid && !load_skip && load_block_requested &&
                                !hreg_busy_reg[next_hreg_reg] && !abort;
  assign load_fire = hload_valid && hload_ready;

  // Gram stage
  assign gram_queue = gram_item[`VMD_SEQ_F_QUEUE];
  assign gram_failed = queue_fail[gram_queue];
  assign gram_hreg = item_hreg_reg[gram_ptr_reg[1:0]];
  assign gram_slot = gram_item[`VMD_SEQ_F_SLOT+:`VMD_SLOT_W];
  assign gram_gate = gram_item[`VMD_SEQ_F_GROUP+:GROUP_W] < requested_groups[gram_queue*GROUP_W+:GROUP_W];
  assign gram_skip            = gram_has && (gram_state_reg == G_IDLE) &&
                                (gram_item[`VMD_SEQ_F_END] || !loaded_item_reg[gram_ptr_reg[1:0]] ||
                                 (gram_failed && hreg_loaded_reg[gram_hreg]));
  assign gram_free_hreg       = gram_has && (gram_state_reg == G_IDLE) && !gram_item[`VMD_SEQ_F_END] &&
                                loaded_item_reg[gram_ptr_reg[1:0]] && gram_failed &&
                                hreg_loaded_reg[gram_hreg];
  assign gram_start           = gram_has && (gram_state_reg == G_IDLE) && !gram_skip &&
                                !gram_failed && hreg_loaded_reg[gram_hreg] &&
                                !buf_busy_reg[next_buf_reg] && gram_gate && !abort;
  assign gram_offer = gram_state_reg == G_PASS;

  vmd_seq_job_fields gram_fields (
      .job_desc     (job_desc),
      .slot         (gram_slot),
      .tag          (unused_tag),
      .antennas     (gram_antennas),
      .layers       (gram_layers),
      .prb_start    (unused_start),
      .prb_count    (unused_count),
      .symbol_mask  (unused_mask),
      .block_prbs   (unused_bp),
      .time_mode    (unused_tm),
      .est_count    (unused_ec),
      .symbol_stride(unused_stride),
      .sample_base  (unused_sbase),
      .channel_base (unused_cbase),
      .symbol_cfg   (unused_cfg)
  );

  // Equalization stage
  assign re_solved = solved_item_reg[re_ptr_reg[1:0]];
  assign re_hreg   = item_hreg_reg[re_ptr_reg[1:0]];
  assign re_buf    = item_buf_reg[re_ptr_reg[1:0]];
  assign re_offer  = filter_offer || group_offer;

  vmd_seq_equalize #(
      .SB_DEPTH(SB_DEPTH),
      .GROUP_W (GROUP_W),
      .ITEM_W  (ITEM_W)
  ) equalize (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .abort           (abort),
      .job_desc        (job_desc),
      .queue_fail      (queue_fail),
      .requested_groups(requested_groups),
      .job_retire      (job_retire),
      .re_has          (re_has),
      .re_item         (re_item),
      .re_solved       (re_solved),
      .re_advance      (re_advance),
      .re_exp          (hreg_exp_reg[re_hreg*`VMD_EXP_W+:`VMD_EXP_W]),
      .re_ainv_ready   (ainv_ready_reg[re_buf]),
      .re_ainv_shift   (ainv_shift_reg[re_buf*`VMD_AINV_EXP_W+:`VMD_AINV_EXP_W]),
      .re_ainv_pivot   (ainv_pivot_reg[re_buf]),
      .w_busy          (w_busy_reg),
      .sb_count        (sb_count),
      .sb_rd_en        (sb_rd_en),
      .filter_offer    (filter_offer),
      .group_offer     (group_offer),
      .take_re         (take_re),
      .re_slot         (re_slot),
      .re_layers       (re_layers),
      .re_antennas     (re_antennas),
      .re_pass_shift   (re_pass_shift),
      .re_w_need       (re_w_need),
      .re_last_group   (re_last_group),
      .re_item_done    (re_item_done),
      .re_present      (re_present),
      .est_valid       (est_valid),
      .est_last        (est_last),
      .grp_valid       (grp_valid),
      .grp_ready       (grp_ready),
      .grp_slot        (grp_slot),
      .grp_prb_index   (grp_prb_index),
      .grp_symbol_index(grp_symbol_index),
      .grp_item_first  (grp_item_first),
      .grp_drop        (grp_drop),
      .grp_job_end     (grp_job_end),
      .grp_pivot       (grp_pivot),
      .committed_beats (committed_beats),
      .issued_groups   (issued_groups),
      .retired_groups  (retired_groups)
  );

  // Pass arbitration, Gram first
  assign pass_fire = pass_valid && pass_ready;
  assign pass_load = (!pass_valid || pass_ready) && !abort;
  assign take_gram = pass_load && gram_offer;
  assign take_re   = pass_load && !gram_offer && re_offer;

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
      pass_shift    <= re_pass_shift;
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
      re_ptr_reg          <= 3'd0;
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
      ainv_pivot_reg      <= 2'b00;
      w_busy_reg          <= {`VMD_W_SLOTS{1'b0}};
      hload_valid         <= 1'b0;
      ainv_release_valid  <= 1'b0;
      ainv_release_buf    <= 1'b0;
    end else begin
      if (item_valid && item_ready) write_ptr_reg <= write_ptr_reg + 3'd1;
      if (re_advance) re_ptr_reg <= re_ptr_reg + 3'd1;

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
        ainv_pivot_reg[solve_done_buf]                                  <= solve_done_pivot;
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
      hload_slot       <= load_item[`VMD_SEQ_F_SLOT+:`VMD_SLOT_W];
      hload_block_slot <= next_block_slot_reg;
      hload_est0       <= load_item[`VMD_SEQ_F_EST0+:2];
      hload_est1       <= load_item[`VMD_SEQ_F_EST1+:2];
      hload_weight     <= load_item[`VMD_SEQ_F_WEIGHT+:16];
      hload_hreg       <= next_hreg_reg;
      hload_release    <= load_item[`VMD_SEQ_F_RELEASE];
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

  assign quiet = abort && !pass_valid;

endmodule
