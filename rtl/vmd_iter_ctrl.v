// Iterative-mode control

`include "vmd_defs.vh"

module vmd_iter_ctrl (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       flush,
    input  wire [         `VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    // Item and group commands
    input  wire                                       it_item_valid,
    output wire                                       it_item_ready,
    input  wire [                    `VMD_SLOT_W-1:0] it_item_slot,
    input  wire [                  `VMD_SIGMA2_W-1:0] it_item_sigma2,
    input  wire [                     `VMD_EXP_W-1:0] it_item_exp,
    input  wire [                                1:0] it_item_wslot,
    input  wire                                       it_group_valid,
    output wire                                       it_group_ready,
    output wire                                       it_group_open_ready,
    input  wire                                       it_group_item_first,
    output wire [                `VMD_ITER_CTX_W-1:0] it_group_ctx,
    output wire [                  `VMD_ITER_CTX-1:0] iter_x_ready,
    output wire                                       iter_busy,
    // Pass handshake, observed
    input  wire                                       pass_valid,
    input  wire                                       pass_ready,
    input  wire [                    `VMD_PASS_W-1:0] pass_type,
    input  wire [                `VMD_ITER_CTX_W-1:0] pass_ctx,
    // Gram entries
    input  wire                                       gram_valid,
    input  wire                                       gram_iter,
    input  wire [                                7:0] gram_index,
    input  wire [                                3:0] gram_mask,
    input  wire [                4*2*`VMD_GRAM_W-1:0] gram_data,
    input  wire                                       gram_last,
    // Exact sums of MF and ITER passes
    input  wire [                 `VMD_EST_PORTS-1:0] sum_valid,
    input  wire                                       sum_iter,
    input  wire [                `VMD_ITER_CTX_W-1:0] sum_ctx,
    input  wire [       `VMD_EST_PORTS*`VMD_RE_W-1:0] sum_re,
    input  wire [               `VMD_EST_PORTS*4-1:0] sum_layer,
    input  wire [    `VMD_EST_PORTS*2*`VMD_SUM_W-1:0] sum_data,
    input  wire                                       sum_last,
    // Operand reads
    input  wire                                       x_rd_valid,
    input  wire [                `VMD_ITER_CTX_W-1:0] x_rd_ctx,
    input  wire [                      `VMD_RE_W-1:0] x_rd_re,
    output wire [                              511:0] x_rd_data,
    // Aq writes
    output wire                                       aq_valid,
    output wire [                                1:0] aq_wslot,
    output wire [                                3:0] aq_col,
    output wire [    `VMD_MAX_LAYERS*`VMD_CPLX_W-1:0] aq_data,
    // Estimates
    output wire [                 `VMD_EST_PORTS-1:0] iter_est_valid,
    output wire [       `VMD_EST_PORTS*`VMD_RE_W-1:0] iter_est_re,
    output wire [               `VMD_EST_PORTS*4-1:0] iter_est_layer,
    output wire [     `VMD_EST_PORTS*`VMD_CPLX_W-1:0] iter_est_data,
    output wire                                       iter_est_last,
    // Item parameters, in item order
    output wire                                       iter_item_valid,
    input  wire                                       iter_item_ready,
    output wire [  `VMD_MAX_LAYERS*`VMD_UNBIAS_W-1:0] iter_item_unbias,
    output wire [`VMD_MAX_LAYERS*`VMD_LLRSCALE_W-1:0] iter_item_llr_scale,
    output wire [             `VMD_MAX_LAYERS*32-1:0] iter_item_sinr,
    output wire                                       iter_item_pivot,
    // No pass result, estimate or item report still to come
    output wire                                       iter_quiet
);

  localparam ITEMS = `VMD_ITER_ITEMS;
  localparam CTX = `VMD_ITER_CTX;
  localparam N = `VMD_MAX_LAYERS;
  localparam DIAG_W = `VMD_ITER_DIAG_W;
  localparam A_W = `VMD_ITER_A_W;
  localparam NB_W = `VMD_ITER_N_W;

  `include "vmd_iter_tables.vh"

  // Item table
  reg [ITEMS-1:0] item_live_reg;
  reg [`VMD_LAYER_W-1:0] item_layers_reg[0:ITEMS-1];
  reg [`VMD_ITERS_W-1:0] item_iters_reg[0:ITEMS-1];
  reg [`VMD_EXP_W-1:0] item_exp_reg[0:ITEMS-1];
  reg [71:0] item_constants_reg[0:ITEMS-1];
  reg [N*`VMD_QM_W-1:0] item_mods_reg[0:ITEMS-1];
  reg [6:0] item_y_shift_reg[0:ITEMS-1];
  reg [N*A_W-1:0] item_a_reg[0:ITEMS-1];
  reg [N*NB_W-1:0] item_n_reg[0:ITEMS-1];
  reg [`VMD_ITER_GAMMA_W-1:0] item_gamma_reg[0:ITEMS-1];
  reg [N*32-1:0] item_sinr_reg[0:ITEMS-1];
  reg [N*`VMD_LLRSCALE_W-1:0] item_llr_reg[0:ITEMS-1];
  reg [N*`VMD_UNBIAS_W-1:0] item_unbias_reg[0:ITEMS-1];
  reg [ITEMS-1:0] item_pivot_reg;
  reg [ITEMS-1:0] item_early_reg;
  reg [ITEMS-1:0] item_aq_reg;
  reg [ITEMS-1:0] item_gamma_done_reg;
  reg [ITEMS-1:0] item_reported_reg;
  reg [ITEMS-1:0] item_opened_reg;
  reg [2:0] item_sinr_count_reg[0:ITEMS-1];
  reg [2:0] item_step_count_reg[0:ITEMS-1];
  reg [2:0] item_unbias_count_reg[0:ITEMS-1];

  reg [1:0] alloc_tag_reg;
  reg [1:0] gram_tag_reg;
  reg [1:0] next_group_tag_reg;
  reg [1:0] group_tag_reg;
  reg [1:0] report_tag_reg;
  reg [1:0] free_tag_reg;

  // Count the array's passes in flight, whose Gram entries or sums are still
  // to come. iter_quiet holds the flush off until there are none, and the
  // entries and sums of passes accepted before a flush are dropped anyway,
  // because the array is not flushed.
  wire pass_take = pass_valid && pass_ready && ((pass_type == `VMD_PASS_GRAM) ||
      (pass_type == `VMD_PASS_MF) || (pass_type == `VMD_PASS_ITER));
  wire pass_end = (gram_valid && gram_last) || ((|sum_valid) && sum_last);
  reg [5:0] flight_reg;
  reg [5:0] stale_reg;
  wire stale = stale_reg != 6'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= 6'd0;
      stale_reg  <= 6'd0;
    end else begin
      flight_reg <= flight_reg + {5'd0, pass_take} - {5'd0, pass_end};
      if (flush) begin
        stale_reg <= flight_reg + {5'd0, pass_take} - {5'd0, pass_end};
      end else if (stale && pass_end) begin
        stale_reg <= stale_reg - 6'd1;
      end
    end
  end

  wire gram_keep = gram_valid && gram_iter && !stale;
  wire [`VMD_EST_PORTS-1:0] sum_keep = sum_valid & {`VMD_EST_PORTS{!stale}};

  wire gram_busy;
  wire item_take = it_item_valid && it_item_ready;
  assign it_item_ready = !gram_busy && !item_live_reg[alloc_tag_reg];

  // Read the job's fields for a new item
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`VMD_DESC_W-1:0] desc = job_desc[it_item_slot*`VMD_DESC_W+:`VMD_DESC_W];
  wire [7:0] desc_antennas = desc[`VMD_D_ANTENNAS];
  wire [7:0] desc_layers = desc[`VMD_D_LAYERS];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] desc_iters = desc[`VMD_D_ITERS];
  wire [N*`VMD_QM_W-1:0] desc_mods = desc[`VMD_D_LAYER_MOD_LSB+:N*`VMD_QM_W];

  // Gram buffer and Aq writer
  wire diag_valid;
  wire [N*DIAG_W-1:0] diag;
  wire [DIAG_W-1:0] dmax;
  wire [6:0] gram_shift;
  wire dmax_zero;
  wire aq_done;

  vmd_iter_gram u_gram (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .start       (item_take),
      .start_sigma2(it_item_sigma2),
      .start_layers(desc_layers[`VMD_LAYER_W-1:0]),
      .start_wslot (it_item_wslot),
      .busy        (gram_busy),
      .gram_valid  (gram_keep),
      .gram_index  (gram_index),
      .gram_mask   (gram_mask),
      .gram_data   (gram_data),
      .gram_last   (gram_last),
      .diag_valid  (diag_valid),
      .diag        (diag),
      .dmax        (dmax),
      .shift       (gram_shift),
      .dmax_zero   (dmax_zero),
      .aq_valid    (aq_valid),
      .aq_wslot    (aq_wslot),
      .aq_col      (aq_col),
      .aq_data     (aq_data),
      .aq_done     (aq_done)
  );

  // Item parameters
  reg [`VMD_SIGMA2_W-1:0] gram_sigma2_reg;
  wire step_valid;
  wire [1:0] step_tag;
  wire [1:0] step_quad;
  wire [4*A_W-1:0] step_a;
  wire [4*NB_W-1:0] step_n;
  wire dead_valid;
  wire [1:0] dead_tag;
  wire [3:0] dead;
  wire noise_zero_valid;
  wire [1:0] noise_zero_tag;
  wire gamma_valid;
  wire [1:0] gamma_tag;
  wire [`VMD_ITER_GAMMA_W-1:0] gamma;
  wire sinr_valid;
  wire [1:0] sinr_tag;
  wire [1:0] sinr_quad;
  wire [4*32-1:0] sinr;
  wire [4*`VMD_LLRSCALE_W-1:0] llr_scale;
  wire unbias_valid;
  wire [1:0] unbias_tag;
  wire [1:0] unbias_quad;
  wire [4*`VMD_UNBIAS_W-1:0] unbias;

  vmd_iter_param u_param (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .start           (diag_valid),
      .start_tag       (gram_tag_reg),
      .start_diag      (diag),
      .start_dmax      (dmax),
      .start_shift     (gram_shift),
      .start_sigma2    (gram_sigma2_reg),
      .start_layers    (item_layers_reg[gram_tag_reg]),
      .start_constants (item_constants_reg[gram_tag_reg]),
      .start_mods      (item_mods_reg[gram_tag_reg]),
      .step_valid      (step_valid),
      .step_tag        (step_tag),
      .step_quad       (step_quad),
      .step_a          (step_a),
      .step_n          (step_n),
      .dead_valid      (dead_valid),
      .dead_tag        (dead_tag),
      .dead            (dead),
      .noise_zero_valid(noise_zero_valid),
      .noise_zero_tag  (noise_zero_tag),
      .gamma_valid     (gamma_valid),
      .gamma_tag       (gamma_tag),
      .gamma           (gamma),
      .sinr_valid      (sinr_valid),
      .sinr_tag        (sinr_tag),
      .sinr_quad       (sinr_quad),
      .sinr            (sinr),
      .llr_scale       (llr_scale),
      .unbias_valid    (unbias_valid),
      .unbias_tag      (unbias_tag),
      .unbias_quad     (unbias_quad),
      .unbias          (unbias)
  );

  // Raise the early flag with the item's last Gram entry. Quad q of the step
  // sizes is complete 21 + q cycles later, and the first sum of quad q comes
  // VMD_MF_SUM_MIN + q cycles after the MF pass, which is accepted in the
  // cycle of the group command at the earliest, so the step sizes are in
  // place three cycles before they are needed.
  wire early_set = gram_keep && gram_last;

  // Fill the item table
  integer t;

  always @(posedge clk) begin
    if (item_take) begin
      item_layers_reg[alloc_tag_reg] <= desc_layers[`VMD_LAYER_W-1:0];
      item_iters_reg[alloc_tag_reg] <= desc_iters;
      item_exp_reg[alloc_tag_reg] <= it_item_exp;
      item_mods_reg[alloc_tag_reg] <= desc_mods;
      item_constants_reg[alloc_tag_reg] <= iter_constants(
          desc_antennas[5:3] - 3'd1, desc_layers[3:0] - 4'd1
      );
      gram_sigma2_reg <= it_item_sigma2;
    end
    if (diag_valid) begin
      item_y_shift_reg[gram_tag_reg] <= gram_shift - 7'd12 - {3'd0, item_exp_reg[gram_tag_reg]};
    end
    if (step_valid) begin
      item_a_reg[step_tag][step_quad*4*A_W+:4*A_W]   <= step_a;
      item_n_reg[step_tag][step_quad*4*NB_W+:4*NB_W] <= step_n;
    end
    if (gamma_valid) begin
      item_gamma_reg[gamma_tag] <= gamma;
    end
    if (sinr_valid) begin
      item_sinr_reg[sinr_tag][sinr_quad*4*32+:4*32] <= sinr;
      item_llr_reg[sinr_tag][sinr_quad*4*`VMD_LLRSCALE_W+:4*`VMD_LLRSCALE_W] <= llr_scale;
    end
    if (unbias_valid) begin
      item_unbias_reg[unbias_tag][unbias_quad*4*`VMD_UNBIAS_W+:4*`VMD_UNBIAS_W] <= unbias;
    end
  end

  // Item flags and pointers. An item is freed once its report is taken and the first group
  // of a later item has been taken, which the opened flag and the group tag show together.
  // The report may be taken before the item's own first group.
  wire report_take = iter_item_valid && iter_item_ready;
  wire free_item = item_live_reg[free_tag_reg] && item_reported_reg[free_tag_reg] &&
      item_opened_reg[free_tag_reg] && (free_tag_reg != group_tag_reg) && !ctx_uses(
      free_tag_reg
  );
  wire group_take = it_group_valid && (it_group_item_first ? it_group_open_ready : it_group_ready);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      item_live_reg       <= {ITEMS{1'b0}};
      item_pivot_reg      <= {ITEMS{1'b0}};
      item_early_reg      <= {ITEMS{1'b0}};
      item_aq_reg         <= {ITEMS{1'b0}};
      item_gamma_done_reg <= {ITEMS{1'b0}};
      item_reported_reg   <= {ITEMS{1'b0}};
      item_opened_reg     <= {ITEMS{1'b0}};
      alloc_tag_reg       <= 2'd0;
      gram_tag_reg        <= 2'd0;
      next_group_tag_reg  <= 2'd0;
      group_tag_reg       <= 2'd3;
      report_tag_reg      <= 2'd0;
      free_tag_reg        <= 2'd0;
      for (t = 0; t < ITEMS; t = t + 1) begin
        item_sinr_count_reg[t]   <= 3'd0;
        item_unbias_count_reg[t] <= 3'd0;
        item_step_count_reg[t]   <= 3'd0;
      end
    end else begin
      if (item_take) begin
        item_live_reg[alloc_tag_reg]         <= 1'b1;
        item_pivot_reg[alloc_tag_reg]        <= 1'b0;
        item_early_reg[alloc_tag_reg]        <= 1'b0;
        item_aq_reg[alloc_tag_reg]           <= 1'b0;
        item_gamma_done_reg[alloc_tag_reg]   <= 1'b0;
        item_reported_reg[alloc_tag_reg]     <= 1'b0;
        item_opened_reg[alloc_tag_reg]       <= 1'b0;
        item_sinr_count_reg[alloc_tag_reg]   <= 3'd0;
        item_unbias_count_reg[alloc_tag_reg] <= 3'd0;
        item_step_count_reg[alloc_tag_reg]   <= 3'd0;
        gram_tag_reg                         <= alloc_tag_reg;
        alloc_tag_reg                        <= alloc_tag_reg + 2'd1;
      end
      if (diag_valid && dmax_zero) begin
        item_pivot_reg[gram_tag_reg] <= 1'b1;
      end
      if (dead_valid && (dead != 4'd0)) begin
        item_pivot_reg[dead_tag] <= 1'b1;
      end
      if (noise_zero_valid) begin
        item_pivot_reg[noise_zero_tag] <= 1'b1;
      end
      if (early_set) begin
        item_early_reg[gram_tag_reg] <= 1'b1;
      end
      if (aq_done) begin
        item_aq_reg[gram_tag_reg] <= 1'b1;
      end
      if (gamma_valid) begin
        item_gamma_done_reg[gamma_tag] <= 1'b1;
      end
      if (sinr_valid) begin
        item_sinr_count_reg[sinr_tag] <= item_sinr_count_reg[sinr_tag] + 3'd1;
      end
      if (step_valid) begin
        item_step_count_reg[step_tag] <= item_step_count_reg[step_tag] + 3'd1;
      end
      if (unbias_valid) begin
        item_unbias_count_reg[unbias_tag] <= item_unbias_count_reg[unbias_tag] + 3'd1;
      end
      if (report_take) begin
        item_reported_reg[report_tag_reg] <= 1'b1;
        report_tag_reg                    <= report_tag_reg + 2'd1;
      end
      if (group_take && it_group_item_first) begin
        item_opened_reg[next_group_tag_reg] <= 1'b1;
        group_tag_reg                       <= next_group_tag_reg;
        next_group_tag_reg                  <= next_group_tag_reg + 2'd1;
      end
      if (free_item) begin
        item_live_reg[free_tag_reg] <= 1'b0;
        free_tag_reg                <= free_tag_reg + 2'd1;
      end
    end
  end

  // Group contexts
  reg [CTX-1:0] ctx_busy_reg;
  reg [CTX-1:0] ctx_complete_reg;
  reg [CTX-1:0] ctx_current_reg;
  reg [1:0] ctx_tag_reg[0:CTX-1];
  reg [2:0] ctx_accepted_reg[0:CTX-1];
  reg [2:0] ctx_results_reg[0:CTX-1];
  reg [`VMD_ITER_CTX_W-1:0] group_ctx_reg;

  // Answer a group of the open item and a group that opens the next item apart, so
  // that neither ready depends on it_group_item_first
  wire [1:0] group_tag = it_group_item_first ? next_group_tag_reg : group_tag_reg;
  assign it_group_ready = !ctx_busy_reg[group_ctx_reg] && item_live_reg[group_tag_reg] &&
      item_early_reg[group_tag_reg];
  assign it_group_open_ready = !ctx_busy_reg[group_ctx_reg] && item_live_reg[next_group_tag_reg] &&
      item_early_reg[next_group_tag_reg];
  assign it_group_ctx = group_ctx_reg;
  assign iter_busy = |ctx_busy_reg;

  wire pass_iter_fire = pass_valid && pass_ready && (pass_type == `VMD_PASS_ITER);
  wire sum_iter_last = sum_keep[0] && sum_iter && sum_last;
  wire next_valid;
  wire [`VMD_ITER_CTX_W-1:0] next_ctx;
  wire next_iter;
  wire done_valid;
  wire [`VMD_ITER_CTX_W-1:0] done_ctx;
  wire done_final;
  integer c;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ctx_busy_reg     <= {CTX{1'b0}};
      ctx_complete_reg <= {CTX{1'b0}};
      ctx_current_reg  <= {CTX{1'b0}};
      group_ctx_reg    <= {`VMD_ITER_CTX_W{1'b0}};
      for (c = 0; c < CTX; c = c + 1) begin
        ctx_tag_reg[c]      <= 2'd0;
        ctx_accepted_reg[c] <= 3'd0;
        ctx_results_reg[c]  <= 3'd0;
      end
    end else begin
      if (group_take) begin
        ctx_busy_reg[group_ctx_reg]     <= 1'b1;
        ctx_complete_reg[group_ctx_reg] <= 1'b0;
        ctx_current_reg[group_ctx_reg]  <= 1'b0;
        ctx_tag_reg[group_ctx_reg]      <= group_tag;
        ctx_accepted_reg[group_ctx_reg] <= 3'd0;
        ctx_results_reg[group_ctx_reg]  <= 3'd0;
        group_ctx_reg                   <= group_ctx_reg + 1'b1;
      end
      if (pass_iter_fire) begin
        ctx_complete_reg[pass_ctx] <= 1'b0;
        ctx_accepted_reg[pass_ctx] <= ctx_accepted_reg[pass_ctx] + 3'd1;
      end
      if (sum_iter_last) begin
        ctx_results_reg[sum_ctx] <= ctx_results_reg[sum_ctx] + 3'd1;
      end
      if (next_valid) begin
        ctx_complete_reg[next_ctx] <= 1'b1;
      end
      if (next_valid && next_iter) begin
        ctx_current_reg[next_ctx] <= !ctx_current_reg[next_ctx];
      end
      if (done_valid && done_final) begin
        ctx_busy_reg[done_ctx] <= 1'b0;
      end
    end
  end

  // Context views for the update, and for the checker the step quads done
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX*3-1:0] ctx_steps;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX-1:0] ctx_first;
  wire [CTX-1:0] ctx_final;
  wire [CTX-1:0] ctx_draining;
  wire [CTX-1:0] ctx_pivot;
  wire [CTX*`VMD_LAYER_W-1:0] ctx_layers;
  wire [CTX*7-1:0] ctx_shift;
  wire [CTX*`VMD_ITER_GAMMA_W-1:0] ctx_gamma;
  wire [CTX*N*A_W-1:0] ctx_a;
  wire [CTX*N*NB_W-1:0] ctx_n;

  genvar g;
  generate
    for (g = 0; g < CTX; g = g + 1) begin : g_ctx
      wire [1:0] tag = ctx_tag_reg[g];

      assign ctx_steps[g*3+:3] = item_step_count_reg[tag];
      assign ctx_first[g] = ctx_results_reg[g] == 3'd0;
      assign ctx_final[g] = ctx_results_reg[g] == item_iters_reg[tag];
      assign ctx_pivot[g] = item_pivot_reg[tag];
      assign ctx_layers[g*`VMD_LAYER_W+:`VMD_LAYER_W] = item_layers_reg[tag];
      assign ctx_shift[g*7+:7] = item_y_shift_reg[tag];
      assign ctx_gamma[g*`VMD_ITER_GAMMA_W+:`VMD_ITER_GAMMA_W] = item_gamma_reg[tag];
      assign ctx_a[g*N*A_W+:N*A_W] = item_a_reg[tag];
      assign ctx_n[g*N*NB_W+:N*NB_W] = item_n_reg[tag];
      assign ctx_draining[g] = ctx_busy_reg[g] && ({1'b0, ctx_results_reg[g]} > {1'b0, item_iters_reg[tag]});
      assign iter_x_ready[g] = ctx_busy_reg[g] && ctx_complete_reg[g] && item_aq_reg[tag] &&
          ((ctx_accepted_reg[g] == 3'd0) || item_gamma_done_reg[tag]);
    end
  endgenerate

  // Group update and state
  vmd_iter_update u_update (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .sum_valid  (sum_keep),
      .sum_iter   (sum_iter),
      .sum_ctx    (sum_ctx),
      .sum_re     (sum_re),
      .sum_layer  (sum_layer),
      .sum_data   (sum_data),
      .sum_last   (sum_last),
      .ctx_first  (ctx_first),
      .ctx_final  (ctx_final),
      .ctx_current(ctx_current_reg),
      .ctx_pivot  (ctx_pivot),
      .ctx_layers (ctx_layers),
      .ctx_shift  (ctx_shift),
      .ctx_gamma  (ctx_gamma),
      .ctx_a      (ctx_a),
      .ctx_n      (ctx_n),
      .x_rd_valid (x_rd_valid),
      .x_rd_ctx   (x_rd_ctx),
      .x_rd_re    (x_rd_re),
      .x_rd_data  (x_rd_data),
      .next_valid (next_valid),
      .next_ctx   (next_ctx),
      .next_iter  (next_iter),
      .done_valid (done_valid),
      .done_ctx   (done_ctx),
      .done_final (done_final),
      .est_valid  (iter_est_valid),
      .est_re     (iter_est_re),
      .est_layer  (iter_est_layer),
      .est_data   (iter_est_data),
      .est_last   (iter_est_last)
  );

  // Item parameters for the demapper, zero past the layer count or when flagged
  wire [1:0] rt = report_tag_reg;
  wire report_pivot = item_pivot_reg[rt];
  reg [N*32-1:0] report_sinr;
  reg [N*`VMD_LLRSCALE_W-1:0] report_llr;
  reg [N*`VMD_UNBIAS_W-1:0] report_unbias;
  integer l;

  always @(*) begin
    for (l = 0; l < N; l = l + 1) begin
      if (report_pivot || (l >= item_layers_reg[rt])) begin
        report_sinr[l*32+:32] = 32'd0;
        report_llr[l*`VMD_LLRSCALE_W+:`VMD_LLRSCALE_W] = {`VMD_LLRSCALE_W{1'b0}};
        report_unbias[l*`VMD_UNBIAS_W+:`VMD_UNBIAS_W] = {`VMD_UNBIAS_W{1'b0}};
      end else begin
        report_sinr[l*32+:32] = item_sinr_reg[rt][l*32+:32];
        report_llr[l*`VMD_LLRSCALE_W+:`VMD_LLRSCALE_W] =
            item_llr_reg[rt][l*`VMD_LLRSCALE_W+:`VMD_LLRSCALE_W];
        report_unbias[l*`VMD_UNBIAS_W+:`VMD_UNBIAS_W] =
            item_unbias_reg[rt][l*`VMD_UNBIAS_W+:`VMD_UNBIAS_W];
      end
    end
  end

  assign iter_item_valid = item_live_reg[rt] && !item_reported_reg[rt] &&
      (item_sinr_count_reg[rt] == 3'd4) && (item_unbias_count_reg[rt] == 3'd4);
  assign iter_item_sinr = report_sinr;
  assign iter_item_llr_scale = report_llr;
  assign iter_item_unbias = report_unbias;
  assign iter_item_pivot = report_pivot;

  // Quiet once no pass result, final estimate or item report is still to come. An item
  // whose Gram pass never ran has no report to come.
  wire [ITEMS-1:0] item_computing;

  genvar r;
  generate
    for (r = 0; r < ITEMS; r = r + 1) begin : g_item_quiet
      assign item_computing[r] = item_live_reg[r] && item_early_reg[r] &&
          ((item_sinr_count_reg[r] != 3'd4) || (item_unbias_count_reg[r] != 3'd4));
    end
  endgenerate

  // A context is freed as its last estimates enter the output register, so the register
  // itself counts as well. A pass counts from the cycle after its acceptance, because the
  // level is read only under abort, when the array accepts none.
  assign iter_quiet = (flight_reg == 6'd0) && (ctx_draining == {CTX{1'b0}}) &&
      (item_computing == {ITEMS{1'b0}}) && (iter_est_valid == {`VMD_EST_PORTS{1'b0}}) && !iter_est_last;

  // True when a busy context still belongs to the item
  function ctx_uses;
    input [1:0] tag;
    integer k;
    begin
      ctx_uses = 1'b0;
      for (k = 0; k < CTX; k = k + 1) begin
        if (ctx_busy_reg[k] && (ctx_tag_reg[k] == tag)) ctx_uses = 1'b1;
      end
    end
  endfunction

endmodule
