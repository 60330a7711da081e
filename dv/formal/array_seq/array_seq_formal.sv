// Sequencer proof harness

`include "vmd_defs.vh"

module array_seq_formal #(
    parameter SB_DEPTH = 64,
    parameter BOUND = 0,
    parameter EAGER = 0
) (
    input logic clk,

    // Free environment inputs
    input logic        chan_ready_in,
    input logic        data_ready_in,
    input logic        hload_ready_in,
    input logic        pass_ready_in,
    input logic        solve_ready_in,
    input logic        grp_ready_in,
    input logic        deliver_in,
    input logic        pop_in,
    input logic        load_done_in,
    input logic        pass_done_in,
    input logic        solve_done_in,
    input logic        drain_in,
    input logic        item_ready_in,
    input logic        group_ready_in,
    input logic        fail_in,
    input logic [ 5:0] shift_in,
    input logic [ 3:0] exp_in,
    input logic [12:0] job_in,

    // Quiet levels of the result producers, free because abort is never raised here
    input logic array_quiet_in,
    input logic solver_quiet_in,
    input logic iter_quiet_in
);

  // Reset in the first cycle only
  logic initial_step = 1'b1;
  always @(posedge clk) initial_step <= 1'b0;
  wire rst_n = !initial_step;

  // Job fields taken from a free input in the reset cycle and held after it. Registers
  // that only keep their first value would stand in for anyconst, but the optimizer
  // folds such registers to constants.
  logic       prbs_two;
  logic [2:0] mask_low;
  logic       est_two;
  logic [2:0] cfg_bits;
  logic       layers_two;
  logic       block_two;
  logic       iterative;
  logic       iters_two;
  logic       interp;

  // Keep the completion bound to one PRB and two data symbols, which keeps its run
  // inside the CI time limit
  always @(posedge clk) begin
    if (initial_step) begin
      {interp, iters_two, iterative, block_two, prbs_two, mask_low, est_two, cfg_bits,
       layers_two} <= job_in;
      if (BOUND != 0) begin
        block_two   <= 1'b0;
        prbs_two    <= 1'b0;
        mask_low[2] <= 1'b0;
      end
    end
  end

  // Environment timing: free, or immediate for the completion bound and the covers
  localparam NOW = (BOUND != 0) || (EAGER != 0);
  wire chan_go = NOW || chan_ready_in;
  wire data_go = NOW || data_ready_in;
  wire hload_go = NOW || hload_ready_in;
  wire pass_go = NOW || pass_ready_in;
  wire solve_go = NOW || solve_ready_in;
  wire grp_go = NOW || grp_ready_in;
  wire deliver_go = NOW || deliver_in;
  wire pop_go = NOW || pop_in;
  wire load_go = NOW || load_done_in;
  wire pass_done_go = NOW || pass_done_in;
  wire solve_go_done = NOW || solve_done_in;
  wire drain_go = NOW || drain_in;
  wire item_go = NOW || item_ready_in;
  wire group_go = NOW || group_ready_in;

  // One job in slot 0: direct or iterative (ITERS 1 or 2), 8 antennas, 1 or 2 layers,
  // 1 or 2 PRBs in blocks of 1 or 2 PRBs, up to three data symbols, held on one or two
  // estimates or interpolated between two
  wire [2:0] mask = (mask_low == 3'd0) ? 3'd1 : mask_low;
  wire [1:0] est_count = (est_two || interp) ? 2'd2 : 2'd1;
  wire [1:0] prb_count = prbs_two ? 2'd2 : 2'd1;
  wire [1:0] data_symbols = {1'b0, mask[0]} + {1'b0, mask[1]} + {1'b0, mask[2]};
  wire [3:0] group_count = prbs_two ? {1'b0, data_symbols, 1'b0} : {2'd0, data_symbols};
  wire [2:0] iters = iters_two ? 3'd2 : 3'd1;
  logic [15:0] symbol_cfg[0:2];
  logic [`VMD_DESC_W-1:0] desc;
  always @(*) begin
    for (int s = 0; s < 3; s++) begin
      if (interp) symbol_cfg[s] = cfg_bits[s] ? `VMD_INTERP_ONE : (est_two ? 16'd16384 : 16'd0);
      else symbol_cfg[s] = {15'd0, est_two & cfg_bits[s]};
    end
    desc = '0;
    desc[`VMD_D_TAG] = 32'h5;
    desc[`VMD_D_MODE] = iterative ? `VMD_MODE_ITERATIVE : `VMD_MODE_DIRECT;
    desc[`VMD_D_ITERS] = iters;
    desc[`VMD_D_BLOCK] = block_two ? `VMD_BLOCK_2PRB : `VMD_BLOCK_1PRB;
    desc[`VMD_D_TIME_MODE] = interp ? `VMD_TIME_INTERP : `VMD_TIME_HOLD;
    desc[`VMD_D_EST_COUNT] = {1'b0, est_count};
    desc[`VMD_D_ANTENNAS] = 8'd8;
    desc[`VMD_D_LAYERS] = layers_two ? 8'd2 : 8'd1;
    desc[`VMD_D_PRB_COUNT] = {7'd0, prb_count};
    desc[`VMD_D_SYMBOL_MASK] = {11'd0, mask};
    desc[`VMD_D_SYMBOL_STRIDE] = 32'd4096;
    desc[`VMD_D_SYMBOL_CFG_LSB+:16] = symbol_cfg[0];
    desc[`VMD_D_SYMBOL_CFG_LSB+16+:16] = symbol_cfg[1];
    desc[`VMD_D_SYMBOL_CFG_LSB+32+:16] = symbol_cfg[2];
  end

  // DUT
  logic job_start_valid, job_start_ready, fetch_hint, seq_quiet;
  logic [`VMD_SLOTS-1:0] job_fail;
  logic chan_req_valid, data_req_valid;
  logic [63:0] chan_req_addr, data_req_addr;
  logic [15:0] chan_req_len, data_req_len;
  logic [1:0] chan_req_slot, data_req_slot;
  logic [$clog2(SB_DEPTH+1)-1:0] sb_count;
  logic sb_rd_en;
  logic hload_valid, hload_ready, hload_block_slot, hload_hreg, hload_release;
  logic [1:0] hload_slot, hload_est0, hload_est1;
  logic [15:0] hload_weight;
  logic hload_done_valid, hload_done_hreg, block_free_valid;
  logic pass_valid, pass_ready, pass_hreg, pass_ainv_buf, pass_iter, pass_done_valid;
  logic [2:0] pass_type;
  logic [1:0] pass_slot, pass_ctx, pass_wslot;
  logic [4:0] pass_layers;
  logic [6:0] pass_antennas;
  logic [5:0] pass_shift;
  logic est_last;
  logic solve_valid, solve_ready, solve_buf, solve_done_valid, solve_done_buf;
  logic [1:0] solve_slot;
  logic [4:0] solve_layers;
  logic [39:0] solve_sigma2;
  logic ainv_release_valid, ainv_release_buf;
  logic it_item_valid, it_item_ready, it_group_valid, it_group_ready, it_group_item_first;
  logic [1:0] it_item_slot, it_item_wslot, it_group_ctx;
  logic [39:0] it_item_sigma2;
  logic [3:0] it_item_exp;
  logic [`VMD_ITER_CTX-1:0] iter_x_ready;
  logic iter_busy;
  logic grp_valid, grp_ready, grp_item_first, grp_drop, grp_job_end, grp_pivot;
  logic [1:0] grp_slot;
  logic [8:0] grp_prb_index;
  logic [3:0] grp_symbol_index;

  vmd_array_seq #(
      .SB_DEPTH(SB_DEPTH)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           ({2 * `VMD_DESC_W'(0), desc}),
      .job_start_valid    (job_start_valid),
      .job_start_ready    (job_start_ready),
      .job_start_slot     (2'd0),
      .job_fail           (job_fail),
      .fetch_hint         (fetch_hint),
      .abort              (1'b0),
      .flush              (1'b0),
      .seq_quiet          (seq_quiet),
      .array_quiet        (array_quiet_in),
      .solver_quiet       (solver_quiet_in),
      .iter_quiet         (iter_quiet_in),
      .chan_req_valid     (chan_req_valid),
      .chan_req_ready     (chan_go),
      .chan_req_addr      (chan_req_addr),
      .chan_req_len       (chan_req_len),
      .chan_req_slot      (chan_req_slot),
      .data_req_valid     (data_req_valid),
      .data_req_ready     (data_go),
      .data_req_addr      (data_req_addr),
      .data_req_len       (data_req_len),
      .data_req_slot      (data_req_slot),
      .sb_count           (sb_count),
      .sb_rd_en           (sb_rd_en),
      .hload_valid        (hload_valid),
      .hload_ready        (hload_ready),
      .hload_slot         (hload_slot),
      .hload_block_slot   (hload_block_slot),
      .hload_est0         (hload_est0),
      .hload_est1         (hload_est1),
      .hload_weight       (hload_weight),
      .hload_hreg         (hload_hreg),
      .hload_release      (hload_release),
      .hload_done_valid   (hload_done_valid),
      .hload_done_hreg    (hload_done_hreg),
      .hload_done_exp     (exp_in),
      .hload_done_sigma2  (40'd0),
      .block_free_valid   (block_free_valid),
      .pass_valid         (pass_valid),
      .pass_ready         (pass_ready),
      .pass_type          (pass_type),
      .pass_slot          (pass_slot),
      .pass_hreg          (pass_hreg),
      .pass_layers        (pass_layers),
      .pass_antennas      (pass_antennas),
      .pass_ainv_buf      (pass_ainv_buf),
      .pass_shift         (pass_shift),
      .pass_iter          (pass_iter),
      .pass_ctx           (pass_ctx),
      .pass_wslot         (pass_wslot),
      .pass_done_valid    (pass_done_valid),
      .solve_valid        (solve_valid),
      .solve_ready        (solve_ready),
      .solve_buf          (solve_buf),
      .solve_slot         (solve_slot),
      .solve_layers       (solve_layers),
      .solve_sigma2       (solve_sigma2),
      .solve_done_valid   (solve_done_valid),
      .solve_done_buf     (solve_done_buf),
      .solve_done_pivot   (1'b0),
      .solve_done_shift   (shift_in),
      .ainv_release_valid (ainv_release_valid),
      .ainv_release_buf   (ainv_release_buf),
      .it_item_valid      (it_item_valid),
      .it_item_ready      (it_item_ready),
      .it_item_slot       (it_item_slot),
      .it_item_sigma2     (it_item_sigma2),
      .it_item_exp        (it_item_exp),
      .it_item_wslot      (it_item_wslot),
      .it_group_valid     (it_group_valid),
      .it_group_ready     (it_group_ready),
      .it_group_item_first(it_group_item_first),
      .it_group_ctx       (it_group_ctx),
      .iter_x_ready       (iter_x_ready),
      .iter_busy          (iter_busy),
      .grp_valid          (grp_valid),
      .grp_ready          (grp_ready),
      .grp_slot           (grp_slot),
      .grp_prb_index      (grp_prb_index),
      .grp_symbol_index   (grp_symbol_index),
      .grp_item_first     (grp_item_first),
      .grp_drop           (grp_drop),
      .grp_job_end        (grp_job_end),
      .grp_pivot          (grp_pivot)
  );

  // Scheduler: one job, failed at any time after its start by a read error
  logic job_taken;
  logic failed;
  always @(posedge clk) begin
    if (!rst_n) begin
      job_taken <= 1'b0;
      failed <= 1'b0;
    end else begin
      if (job_start_valid && job_start_ready) job_taken <= 1'b1;
      if (job_taken && fail_in) failed <= 1'b1;
    end
  end
  assign job_start_valid = rst_n && !job_taken;
  assign job_fail = {2'b00, failed};

  // Read engine and sample buffer: six beats per group, delivered in order
  wire        pass_fire = pass_valid && pass_ready;
  wire        sample_pass = pass_type == `VMD_PASS_RE || pass_type == `VMD_PASS_MF;
  logic [5:0] beats_owed;
  logic [5:0] beats_held;
  logic [5:0] pops_owed;
  logic [1:0] blocks_owed;
  wire deliver = deliver_go && beats_owed != 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      beats_owed <= 6'd0;
      beats_held <= 6'd0;
      pops_owed <= 6'd0;
    end else begin
      beats_owed <= beats_owed + ((data_req_valid && data_go) ? 6'd6 : 6'd0) - (deliver ? 6'd1 : 6'd0);
      beats_held <= beats_held + (deliver ? 6'd1 : 6'd0) - (sb_rd_en ? 6'd1 : 6'd0);
      pops_owed <= pops_owed + ((pass_fire && sample_pass) ? 6'd6 : 6'd0) - (sb_rd_en ? 6'd1 : 6'd0);
    end
  end
  assign sb_count = {1'b0, beats_held};
  assign sb_rd_en = rst_n && pops_owed != 0 && pop_go;

  // Conditioner: blocks arrive in request order into alternating slots
  logic [1:0] block_arrived;
  logic       arrive_slot;
  logic       loading;
  logic       load_hreg;
  logic       load_release;
  logic       load_slot;
  wire        arrive = blocks_owed != 0 && deliver_go;
  always @(posedge clk) begin
    if (!rst_n) begin
      blocks_owed <= 2'd0;
      block_arrived <= 2'b00;
      arrive_slot <= 1'b0;
      loading <= 1'b0;
    end else begin
      blocks_owed <= blocks_owed + ((chan_req_valid && chan_go) ? 2'd1 : 2'd0) - (arrive ? 2'd1 : 2'd0);
      if (arrive) begin
        block_arrived[arrive_slot] <= 1'b1;
        arrive_slot <= !arrive_slot;
      end
      if (hload_valid && hload_ready) begin
        loading <= 1'b1;
        load_hreg <= hload_hreg;
        load_release <= hload_release;
        load_slot <= hload_block_slot;
      end else if (hload_done_valid) begin
        loading <= 1'b0;
        if (load_release) block_arrived[load_slot] <= 1'b0;
      end
    end
  end
  assign hload_ready = hload_go && !loading && block_arrived[hload_block_slot];
  assign hload_done_valid = rst_n && loading && load_go;
  assign hload_done_hreg = load_hreg;
  assign block_free_valid = hload_done_valid && load_release;

  // Iterative control: four group contexts taken in turn, each busy from its group
  // command to the pass_done of its final ITER pass
  logic [1:0] ctx_next;
  logic [`VMD_ITER_CTX-1:0] ctx_busy;
  logic [`VMD_ITER_CTX-1:0] x_ready;
  logic [2:0] ctx_iters[0:`VMD_ITER_CTX-1];
  wire        group_fire = it_group_valid && it_group_ready;
  wire        iter_fire = pass_fire && pass_type == `VMD_PASS_ITER;
  wire        final_fire = iter_fire && ctx_iters[pass_ctx] == iters;

  // Array: passes finish in order, each with its type, context and final flag
  logic [2:0] flight_type[0:3];
  logic [1:0] flight_ctx[0:3];
  logic       flight_final[0:3];
  logic [2:0] flight_count;
  wire        done_iter = pass_done_valid && flight_type[0] == `VMD_PASS_ITER;
  wire        done_final = done_iter && flight_final[0];
  wire        done_x = pass_done_valid && (flight_type[0] == `VMD_PASS_MF || (done_iter && !flight_final[0]));
  wire [1:0]  push_at = flight_count[1:0] - (pass_done_valid ? 2'd1 : 2'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_count <= 3'd0;
    end else begin
      if (pass_done_valid) begin
        for (int i = 0; i < 3; i++) begin
          flight_type[i] <= flight_type[i+1];
          flight_ctx[i] <= flight_ctx[i+1];
          flight_final[i] <= flight_final[i+1];
        end
      end
      if (pass_fire) begin
        flight_type[push_at] <= pass_type;
        flight_ctx[push_at] <= pass_ctx;
        flight_final[push_at] <= final_fire;
      end
      flight_count <= flight_count + (pass_fire ? 3'd1 : 3'd0) - (pass_done_valid ? 3'd1 : 3'd0);
    end
  end
  assign pass_ready = pass_go && flight_count != 3'd4;
  assign pass_done_valid = rst_n && flight_count != 3'd0 && pass_done_go;
  assign est_last = pass_done_valid && (flight_type[0] == `VMD_PASS_RE || done_final);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_next <= 2'd0;
      ctx_busy <= '0;
      x_ready <= '0;
    end else begin
      if (group_fire) begin
        ctx_next <= ctx_next + 2'd1;
        ctx_busy[ctx_next] <= 1'b1;
        ctx_iters[ctx_next] <= 3'd0;
        x_ready[ctx_next] <= 1'b0;
      end
      if (iter_fire) begin
        ctx_iters[pass_ctx] <= ctx_iters[pass_ctx] + 3'd1;
        x_ready[pass_ctx] <= 1'b0;
      end
      if (done_x) x_ready[flight_ctx[0]] <= 1'b1;
      if (done_final) ctx_busy[flight_ctx[0]] <= 1'b0;
    end
  end
  assign it_item_ready = item_go;
  assign it_group_ready = group_go && !ctx_busy[ctx_next];
  assign it_group_ctx = ctx_next;
  assign iter_x_ready = x_ready;
  assign iter_busy = |ctx_busy;

  // Solver: one input matrix, filled by the Gram pass after the solve command
  logic reserved, filled, solved_buf;
  always @(posedge clk) begin
    if (!rst_n) begin
      reserved <= 1'b0;
      filled <= 1'b0;
    end else begin
      if (solve_valid && solve_ready) begin
        reserved <= 1'b1;
        solved_buf <= solve_buf;
      end
      if (pass_fire && pass_type == `VMD_PASS_GRAM && !pass_iter) filled <= 1'b1;
      if (solve_done_valid) begin
        reserved <= 1'b0;
        filled <= 1'b0;
      end
    end
  end
  assign solve_ready = solve_go && !reserved;
  assign solve_done_valid = rst_n && filled && solve_go_done;
  assign solve_done_buf = solved_buf;

  // Demapper: two groups, each freed some time after its estimates
  logic [1:0] held_groups;
  logic [1:0] returned_groups;
  wire        drain = drain_go && returned_groups != 2'd0;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_groups <= 2'd0;
      returned_groups <= 2'd0;
    end else begin
      held_groups <= held_groups + ((grp_valid && grp_ready && !grp_job_end) ? 2'd1 : 2'd0) -
                     (drain ? 2'd1 : 2'd0);
      returned_groups <= returned_groups + (est_last ? 2'd1 : 2'd0) - (drain ? 2'd1 : 2'd0);
    end
  end
  assign grp_ready = grp_go && held_groups != 2'd2;

  // Expected walk: block-major, then data symbols in order, then the PRBs of the block
  logic [1:0] expect_prb;
  logic [1:0] expect_symbol;
  logic [3:0] groups_seen;
  logic [3:0] sample_passes;
  logic [3:0] final_passes;
  logic [3:0] groups_estimated;
  logic       job_ended;
  logic [9:0] cycle;
  wire        grp_fire = grp_valid && grp_ready;
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_prb <= 2'd0;
      expect_symbol <= 2'd0;
      groups_seen <= 4'd0;
      sample_passes <= 4'd0;
      final_passes <= 4'd0;
      groups_estimated <= 4'd0;
      job_ended <= 1'b0;
      cycle <= 10'd0;
    end else begin
      if (cycle != 10'h3FF) cycle <= cycle + 10'd1;
      if (grp_fire && !grp_job_end) begin
        groups_seen <= groups_seen + 4'd1;
        if (block_two) begin
          if (expect_prb + 2'd1 == prb_count) begin
            expect_prb <= 2'd0;
            expect_symbol <= expect_symbol + 2'd1;
          end else begin
            expect_prb <= expect_prb + 2'd1;
          end
        end else if (expect_symbol + 2'd1 == data_symbols) begin
          expect_symbol <= 2'd0;
          expect_prb <= expect_prb + 2'd1;
        end else begin
          expect_symbol <= expect_symbol + 2'd1;
        end
      end
      if (pass_fire && sample_pass) sample_passes <= sample_passes + 4'd1;
      if (final_fire) final_passes <= final_passes + 4'd1;
      if (est_last) groups_estimated <= groups_estimated + 4'd1;
      if (grp_fire && grp_job_end) job_ended <= 1'b1;
    end
  end

  // No RE is lost or duplicated: every group is the next one of the walk, once, and
  // takes one RE pass, or one MF pass and ITERS + 1 ITER passes
  always @(posedge clk) begin
    if (rst_n && grp_fire && !grp_job_end) begin
      a_group_order : assert (grp_prb_index == {7'd0, expect_prb} &&
                              grp_symbol_index == {2'd0, expect_symbol});
      a_group_in_job : assert (groups_seen < group_count && !job_ended);
      a_group_slot : assert (grp_slot == 2'd0);
      a_group_kept : assert (failed || !grp_drop);
    end
    if (rst_n && grp_fire && grp_job_end) begin
      a_job_complete : assert (failed || (groups_seen == group_count && !job_ended));
      a_job_once : assert (!job_ended);
      a_estimates_complete : assert (failed || groups_estimated == groups_seen);
    end
    if (rst_n && pass_fire) begin
      // A failed iterative job drains the samples of its dropped groups with RE passes
      a_pass_kind : assert (iterative ? (failed || (pass_type != `VMD_PASS_RE && pass_type != `VMD_PASS_FILTER)) :
                            (pass_type != `VMD_PASS_MF && pass_type != `VMD_PASS_ITER && !pass_iter));
    end
    if (rst_n && pass_fire && pass_type == `VMD_PASS_RE) begin
      a_pass_reserved : assert (sample_passes < groups_seen);
    end
    if (rst_n && pass_fire && pass_type == `VMD_PASS_MF) begin
      a_mf_context : assert (ctx_busy[pass_ctx] && ctx_iters[pass_ctx] == 3'd0 &&
                             sample_passes < group_count);
    end
    if (rst_n && iter_fire) begin
      a_iter_ready : assert (ctx_busy[pass_ctx] && x_ready[pass_ctx] && ctx_iters[pass_ctx] <= iters);
    end
    if (rst_n && final_fire) begin
      a_final_reserved : assert (final_passes < groups_seen);
    end
    if (rst_n && sb_rd_en) begin
      a_pop_held : assert (beats_held != 6'd0);
    end
    if (rst_n && BOUND != 0 && cycle == BOUND[9:0]) begin
      a_job_bound : assert (job_ended && flight_count == 3'd0 && !iter_busy);
      a_passes_bound : assert (failed || (iterative ? final_passes : sample_passes) == group_count);
    end
  end

  // Reachability of each job kind's end
  always @(posedge clk) begin
    if (rst_n && grp_fire && grp_job_end) begin
      c_direct_end : cover (!iterative && !interp && !failed);
      c_iterative_end : cover (iterative && !failed && groups_seen == 4'd2);
      c_iters_two_end : cover (iterative && iters_two && !failed);
      c_interp_end : cover (interp && !failed && groups_seen == 4'd2);
      c_iterative_interp_end : cover (iterative && interp && !failed);
      c_failed_end : cover (failed && groups_seen != group_count);
      c_iterative_failed_end : cover (iterative && failed);
    end
  end

endmodule
