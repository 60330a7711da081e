// Sequencer proof harness

`include "vmd_defs.vh"

module array_seq_formal #(
    parameter SB_DEPTH = 64,
    parameter BOUND = 0
) (
    input logic clk,

    // Free environment inputs
    input logic       chan_ready_in,
    input logic       data_ready_in,
    input logic       hload_ready_in,
    input logic       pass_ready_in,
    input logic       solve_ready_in,
    input logic       grp_ready_in,
    input logic       deliver_in,
    input logic       pop_in,
    input logic       load_done_in,
    input logic       pass_done_in,
    input logic       solve_done_in,
    input logic       drain_in,
    input logic [5:0] shift_in,
    input logic [3:0] exp_in,
    input logic [9:0] job_in,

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

  // Keep the completion bound to 1-PRB blocks, which keeps its run inside the CI time-out
  always @(posedge clk) begin
    if (initial_step) begin
      {block_two, prbs_two, mask_low, est_two, cfg_bits, layers_two} <= job_in;
      if (BOUND != 0) block_two <= 1'b0;
    end
  end

  // Environment timing: free, or immediate for the completion bound
  wire chan_go = (BOUND != 0) || chan_ready_in;
  wire data_go = (BOUND != 0) || data_ready_in;
  wire hload_go = (BOUND != 0) || hload_ready_in;
  wire pass_go = (BOUND != 0) || pass_ready_in;
  wire solve_go = (BOUND != 0) || solve_ready_in;
  wire grp_go = (BOUND != 0) || grp_ready_in;
  wire deliver_go = (BOUND != 0) || deliver_in;
  wire pop_go = (BOUND != 0) || pop_in;
  wire load_go = (BOUND != 0) || load_done_in;
  wire pass_done_go = (BOUND != 0) || pass_done_in;
  wire solve_go_done = (BOUND != 0) || solve_done_in;
  wire drain_go = (BOUND != 0) || drain_in;

  // One job in slot 0: 8 antennas, 1 or 2 layers, 1 or 2 PRBs in blocks of 1 or 2 PRBs,
  // up to three data symbols held on one or two estimates
  wire [2:0] mask = (mask_low == 3'd0) ? 3'd1 : mask_low;
  wire [1:0] est_count = est_two ? 2'd2 : 2'd1;
  wire [1:0] prb_count = prbs_two ? 2'd2 : 2'd1;
  wire [1:0] data_symbols = {1'b0, mask[0]} + {1'b0, mask[1]} + {1'b0, mask[2]};
  wire [3:0] group_count = prbs_two ? {1'b0, data_symbols, 1'b0} : {2'd0, data_symbols};
  logic [`VMD_DESC_W-1:0] desc;
  always @(*) begin
    desc = '0;
    desc[`VMD_D_TAG] = 32'h5;
    desc[`VMD_D_BLOCK] = block_two ? `VMD_BLOCK_2PRB : `VMD_BLOCK_1PRB;
    desc[`VMD_D_TIME_MODE] = `VMD_TIME_HOLD;
    desc[`VMD_D_EST_COUNT] = {1'b0, est_count};
    desc[`VMD_D_ANTENNAS] = 8'd8;
    desc[`VMD_D_LAYERS] = layers_two ? 8'd2 : 8'd1;
    desc[`VMD_D_PRB_COUNT] = {7'd0, prb_count};
    desc[`VMD_D_SYMBOL_MASK] = {11'd0, mask};
    desc[`VMD_D_SYMBOL_STRIDE] = 32'd4096;
    desc[`VMD_D_SYMBOL_CFG_LSB+:16] = {15'd0, est_two & cfg_bits[0]};
    desc[`VMD_D_SYMBOL_CFG_LSB+16+:16] = {15'd0, est_two & cfg_bits[1]};
    desc[`VMD_D_SYMBOL_CFG_LSB+32+:16] = {15'd0, est_two & cfg_bits[2]};
  end

  // DUT
  logic job_start_valid, job_start_ready, fetch_hint, seq_quiet;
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
  logic pass_valid, pass_ready, pass_hreg, pass_ainv_buf, pass_done_valid;
  logic [2:0] pass_type;
  logic [1:0] pass_slot;
  logic [4:0] pass_layers;
  logic [6:0] pass_antennas;
  logic [5:0] pass_shift;
  logic est_last;
  logic solve_valid, solve_ready, solve_buf, solve_done_valid, solve_done_buf;
  logic [1:0] solve_slot;
  logic [4:0] solve_layers;
  logic [39:0] solve_sigma2;
  logic ainv_release_valid, ainv_release_buf;
  logic grp_valid, grp_ready, grp_item_first, grp_drop, grp_job_end, grp_pivot;
  logic [1:0] grp_slot;
  logic [8:0] grp_prb_index;
  logic [3:0] grp_symbol_index;

  vmd_array_seq #(
      .SB_DEPTH(SB_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_desc          ({2 * `VMD_DESC_W'(0), desc}),
      .job_start_valid   (job_start_valid),
      .job_start_ready   (job_start_ready),
      .job_start_slot    (2'd0),
      .job_fail          (3'b000),
      .fetch_hint        (fetch_hint),
      .abort             (1'b0),
      .flush             (1'b0),
      .seq_quiet         (seq_quiet),
      .array_quiet       (array_quiet_in),
      .solver_quiet      (solver_quiet_in),
      .iter_quiet        (iter_quiet_in),
      .chan_req_valid    (chan_req_valid),
      .chan_req_ready    (chan_go),
      .chan_req_addr     (chan_req_addr),
      .chan_req_len      (chan_req_len),
      .chan_req_slot     (chan_req_slot),
      .data_req_valid    (data_req_valid),
      .data_req_ready    (data_go),
      .data_req_addr     (data_req_addr),
      .data_req_len      (data_req_len),
      .data_req_slot     (data_req_slot),
      .sb_count          (sb_count),
      .sb_rd_en          (sb_rd_en),
      .hload_valid       (hload_valid),
      .hload_ready       (hload_ready),
      .hload_slot        (hload_slot),
      .hload_block_slot  (hload_block_slot),
      .hload_est0        (hload_est0),
      .hload_est1        (hload_est1),
      .hload_weight      (hload_weight),
      .hload_hreg        (hload_hreg),
      .hload_release     (hload_release),
      .hload_done_valid  (hload_done_valid),
      .hload_done_hreg   (hload_done_hreg),
      .hload_done_exp    (exp_in),
      .hload_done_sigma2 (40'd0),
      .block_free_valid  (block_free_valid),
      .pass_valid        (pass_valid),
      .pass_ready        (pass_ready),
      .pass_type         (pass_type),
      .pass_slot         (pass_slot),
      .pass_hreg         (pass_hreg),
      .pass_layers       (pass_layers),
      .pass_antennas     (pass_antennas),
      .pass_ainv_buf     (pass_ainv_buf),
      .pass_shift        (pass_shift),
      .pass_iter         (),
      .pass_ctx          (),
      .pass_wslot        (),
      .pass_done_valid   (pass_done_valid),
      .solve_valid       (solve_valid),
      .solve_ready       (solve_ready),
      .solve_buf         (solve_buf),
      .solve_slot        (solve_slot),
      .solve_layers      (solve_layers),
      .solve_sigma2      (solve_sigma2),
      .solve_done_valid  (solve_done_valid),
      .solve_done_buf    (solve_done_buf),
      .solve_done_pivot  (1'b0),
      .solve_done_shift  (shift_in),
      .ainv_release_valid(ainv_release_valid),
      .ainv_release_buf  (ainv_release_buf),
      .it_item_valid     (),
      .it_item_ready     (1'b0),
      .it_item_slot      (),
      .it_item_sigma2    (),
      .it_item_exp       (),
      .it_item_wslot     (),
      .it_group_valid    (),
      .it_group_ready    (1'b0),
      .it_group_item_first(),
      .it_group_ctx      (2'd0),
      .iter_x_ready      (4'd0),
      .iter_busy         (1'b0),
      .grp_valid         (grp_valid),
      .grp_ready         (grp_ready),
      .grp_slot          (grp_slot),
      .grp_prb_index     (grp_prb_index),
      .grp_symbol_index  (grp_symbol_index),
      .grp_item_first    (grp_item_first),
      .grp_drop          (grp_drop),
      .grp_job_end       (grp_job_end),
      .grp_pivot         (grp_pivot)
  );

  // Scheduler: one job
  logic job_taken;
  always @(posedge clk) begin
    if (!rst_n) job_taken <= 1'b0;
    else if (job_start_valid && job_start_ready) job_taken <= 1'b1;
  end
  assign job_start_valid = rst_n && !job_taken;

  // Read engine and sample buffer: six beats per group, delivered in order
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
      pops_owed <= pops_owed + ((pass_valid && pass_ready && pass_type == `VMD_PASS_RE) ? 6'd6 : 6'd0) -
                   (sb_rd_en ? 6'd1 : 6'd0);
    end
  end
  assign sb_count = {1'b0, beats_held};
  assign sb_rd_en = rst_n && pops_owed != 0 && pop_go;

  // Conditioner: blocks arrive in request order into alternating slots
  logic [1:0] block_arrived;
  logic       fill_slot;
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
      fill_slot <= 1'b0;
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

  // Array: passes finish in order; an RE pass returns its estimates as it finishes
  logic [3:0] flight_re;
  logic [2:0] flight_count;
  always @(posedge clk) begin
    if (!rst_n) begin
      flight_count <= 3'd0;
      flight_re <= 4'd0;
    end else begin
      case ({pass_valid && pass_ready, pass_done_valid})
        2'b10: begin
          flight_re[flight_count[1:0]] <= pass_type == `VMD_PASS_RE;
          flight_count <= flight_count + 3'd1;
        end
        2'b01: begin
          flight_re <= {1'b0, flight_re[3:1]};
          flight_count <= flight_count - 3'd1;
        end
        2'b11: begin
          flight_re <= {1'b0, flight_re[3:1]};
          flight_re[flight_count[1:0]-2'd1] <= pass_type == `VMD_PASS_RE;
        end
        default: ;
      endcase
    end
  end
  assign pass_ready = pass_go && flight_count != 3'd4;
  assign pass_done_valid = rst_n && flight_count != 3'd0 && pass_done_go;
  assign est_last = pass_done_valid && flight_re[0];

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
      if (pass_valid && pass_ready && pass_type == `VMD_PASS_GRAM) filled <= 1'b1;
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
  logic [3:0] re_passes;
  logic       job_ended;
  logic [9:0] cycle;
  wire        grp_fire = grp_valid && grp_ready;
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_prb <= 2'd0;
      expect_symbol <= 2'd0;
      groups_seen <= 4'd0;
      re_passes <= 4'd0;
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
      if (pass_valid && pass_ready && pass_type == `VMD_PASS_RE) re_passes <= re_passes + 4'd1;
      if (grp_fire && grp_job_end) job_ended <= 1'b1;
    end
  end

  // No RE is lost or duplicated: every group is the next one of the walk, once
  always @(posedge clk) begin
    if (rst_n && grp_fire && !grp_job_end) begin
      a_group_order : assert (grp_prb_index == {7'd0, expect_prb} &&
                              grp_symbol_index == {2'd0, expect_symbol});
      a_group_in_job : assert (groups_seen < group_count && !job_ended);
      a_group_kept : assert (!grp_drop && grp_slot == 2'd0);
    end
    if (rst_n && grp_fire && grp_job_end) begin
      a_job_complete : assert (groups_seen == group_count && !job_ended);
      a_passes_complete : assert (re_passes == groups_seen);
    end
    if (rst_n && pass_valid && pass_ready && pass_type == `VMD_PASS_RE) begin
      a_pass_reserved : assert (re_passes < groups_seen);
    end
    if (rst_n && sb_rd_en) begin
      a_pop_held : assert (beats_held != 6'd0);
    end
    if (rst_n && BOUND != 0 && cycle == BOUND[9:0]) begin
      a_job_bound : assert (job_ended);
    end
  end

endmodule
