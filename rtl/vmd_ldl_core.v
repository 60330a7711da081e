// Solver factor and inverse sequencer

`include "vmd_defs.vh"

module vmd_ldl_core (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // item from the input matrix
    input  wire                        start,
    input  wire [    `VMD_LAYER_W-1:0] layers,
    input  wire [   `VMD_SIGMA2_W-1:0] sigma2,
    input  wire [  16*`VMD_GRAM_W-1:0] diag,
    output wire [                 3:0] column,
    input  wire [16*2*`VMD_GRAM_W-1:0] column_data,
    input  wire [    16*`VMD_QM_W-1:0] mods,
    output wire                        matrix_release,
    output wire                        busy,

    // A^-1 column writes
    output wire             ainv_wr_valid,
    output wire [      3:0] ainv_wr_col,
    output wire [     15:0] ainv_wr_en,
    output wire [16*32-1:0] ainv_wr_lower,
    output wire [16*32-1:0] ainv_wr_upper,

    // item results
    output reg                           done,
    output reg                           done_pivot,
    output reg  [   `VMD_AINV_EXP_W-1:0] done_shift,
    output wire [  16*`VMD_UNBIAS_W-1:0] done_unbias,
    output wire [16*`VMD_LLRSCALE_W-1:0] done_llr_scale,
    output wire [             16*32-1:0] done_sinr
);

  localparam N = 16;
  localparam LANE_LATENCY = 4;
  localparam WORD_W = `VMD_SOLVER_W;
  localparam ENTRY_W = 2 * WORD_W;
  localparam ROW_W = 16 * ENTRY_W;
  localparam PRODUCT_W = 2 * WORD_W + 2;
  localparam [5:0] SHIFT_MAX = 6'd63;

  // pivot threshold 2^-20 of the normalized scale
  localparam [WORD_W-1:0] PIVOT_MIN = {{(WORD_W - 1) {1'b0}}, 1'b1} << (WORD_W - 22);

  // The prep unit scales to Q1.30, which keeps sigma_n there for the MSE, and
  // the lanes load the matrix at Q1.(WORD_W-2).
  localparam signed [6:0] LOAD_SHIFT_EXTRA = 7'sd32 - WORD_W;
  localparam [5:0] L_SHIFT = WORD_W - 1;
  localparam signed [WORD_W-1:0] PEAK_ONE = {{(WORD_W - 1) {1'b0}}, 1'b1};

  // lane command codes
  localparam OP_ACC = 2'd0;
  localparam OP_LM = 2'd1;
  localparam OP_TREE = 2'd2;
  localparam A_ROW = 2'd0;
  localparam A_XAT = 2'd1;

  // sequencer states
  localparam ST_IDLE = 4'd0;
  localparam ST_PREP = 4'd1;
  localparam ST_LOAD = 4'd2;
  localparam ST_F_INIT = 4'd3;
  localparam ST_F_TERM = 4'd4;
  localparam ST_F_DRAIN = 4'd5;
  localparam ST_I_TERM = 4'd6;
  localparam ST_I_WAIT = 4'd7;
  localparam ST_I_DRAIN = 4'd8;
  localparam ST_OUT = 4'd9;
  localparam ST_FINISH = 4'd10;

  function [5:0] bit_length;
    input [41:0] value;
    integer b;
    begin
      bit_length = 0;
      for (b = 0; b < 42; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[5:0] + 6'd1;
        end
      end
    end
  endfunction

  reg [3:0] state_reg;
  reg [4:0] n_reg;
  reg [4:0] j_reg;
  reg [4:0] k_reg;
  reg [3:0] wait_reg;
  reg pivot_reg;
  reg diag_ready_reg;

  // lane command registers
  reg cmd_valid_reg;
  reg [1:0] cmd_op_reg;
  reg [4:0] cmd_lo_reg;
  reg [4:0] cmd_hi_reg;
  reg [3:0] cmd_k_reg;
  reg [1:0] cmd_a_src_reg;
  reg cmd_b_local_reg;
  reg cmd_b_recip_reg;
  reg signed [WORD_W:0] cmd_b_re_reg;
  reg signed [WORD_W:0] cmd_b_im_reg;
  reg cmd_conj_reg;
  reg [5:0] cmd_shift_reg;
  reg cmd_first_reg;
  reg cmd_last_reg;
  reg [3:0] cmd_dst_reg;

  wire load_valid;
  wire [3:0] load_k;
  reg out_valid_reg;
  reg [3:0] out_k_reg;
  reg out_zero_reg;

  // per-pivot reciprocals and the scale state
  reg [WORD_W-1:0] pivot_y_reg[0:N-1];
  reg [5:0] pivot_n_reg[0:N-1];
  reg [WORD_W-1:0] dmin_reg;
  reg [5:0] q_reg;
  wire signed [WORD_W-1:0] peak_reg;
  reg signed [5:0] u_reg;
  reg [16*`VMD_QM_W-1:0] mods_reg;

  reg report_done_seen;
  wire out_busy;
  reg [1:0] out_valid_pipe;

  assign busy = state_reg != ST_IDLE;

  // lane outputs
  wire [ROW_W-1:0] lane_row[0:N-1];
  wire [ROW_W-1:0] lane_lm[0:N-1];
  wire [N-1:0] lane_wb_valid;
  wire [ENTRY_W-1:0] lane_wb_value[0:N-1];
  wire [N-1:0] lane_lm_valid;
  wire [N-1:0] lane_lm_now;
  wire [ENTRY_W-1:0] lane_lm_now_value[0:N-1];
  wire [N-1:0] lane_tree_valid;
  wire signed [PRODUCT_W-1:0] lane_tree_value[0:N-1];
  wire [N-1:0] lane_out_en;
  wire [31:0] lane_out_lower[0:N-1];
  wire [31:0] lane_out_upper[0:N-1];
  wire [N-1:0] diag_wr_valid;

  // the diagonal term of column j goes out once its off-diagonal entries are back
  wire diag_now = state_reg == ST_I_WAIT && lane_wb_valid[j_reg[3:0]+4'd1];
  wire [WORD_W-1:0] diag_wr_value;

  // input scaling and Gram column load
  wire dmax_zero;
  wire signed [6:0] norm_shift;
  reg signed [6:0] load_shift_reg;
  wire [32:0] sigma_n;
  wire [16*41-1:0] load_re_flat;
  wire [16*41-1:0] load_im_flat;
  reg [`VMD_SIGMA2_W-1:0] sigma2_reg;

  vmd_ldl_prep u_prep (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .layers        (layers),
      .sigma2        (sigma2),
      .diag          (diag),
      .column        (column),
      .column_data   (column_data),
      .matrix_release(matrix_release),
      .load_start    (state_reg == ST_PREP && wait_reg == 4'd0),
      .item_layers   (n_reg),
      .item_sigma2   (sigma2_reg),
      .dmax_zero     (dmax_zero),
      .norm_shift    (norm_shift),
      .sigma_n       (sigma_n),
      .load_valid    (load_valid),
      .load_k        (load_k),
      .load_re_flat  (load_re_flat),
      .load_im_flat  (load_im_flat)
  );

  // lane load shift, settled before the first column arrives
  always @(posedge clk) begin
    load_shift_reg <= norm_shift + LOAD_SHIFT_EXTRA;
  end

  // broadcast operands
  wire [ENTRY_W-1:0] lm_row_jk = lane_lm[j_reg[3:0]][ENTRY_W*k_reg[3:0]+:ENTRY_W];
  wire [ENTRY_W-1:0] lm_col_kj = lane_lm[k_reg[3:0]][ENTRY_W*j_reg[3:0]+:ENTRY_W];
  wire [  ROW_W-1:0] bcast_row = lane_row[cmd_k_reg];

  // scale of the inverse, final one cycle after the last pivot is seen
  always @(posedge clk) begin
    q_reg <= bit_length({{(42 - WORD_W) {1'b0}}, dmin_reg}) - 6'd7;
  end

  // watch for each pivot D_j as it is written back, then take its reciprocal
  reg pend_valid_reg;
  reg [3:0] pend_j_reg;
  wire [WORD_W-1:0] pend_value = lane_wb_value[pend_j_reg][WORD_W-1:0];
  wire pend_seen = pend_valid_reg && lane_wb_valid[pend_j_reg];
  wire pivot_low = pend_seen && $signed(pend_value) < $signed(PIVOT_MIN);
  wire recip_in_valid = pend_seen && !pivot_low;
  wire recip_out_valid;
  wire [WORD_W-1:0] recip_y;
  wire [5:0] recip_n;
  wire [3:0] recip_j;
  wire recip_early_valid;
  wire [3:0] recip_early_j;

  vmd_recip #(
      .IN_W (WORD_W),
      .N_W  (6),
      .TAG_W(4),
      .Y_W  (WORD_W)
  ) u_recip (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (recip_in_valid),
      .in_value   (pend_value),
      .in_tag     (pend_j_reg),
      .out_valid  (recip_out_valid),
      .out_y      (recip_y),
      .out_n      (recip_n),
      .out_tag    (recip_j),
      .early_valid(recip_early_valid),
      .early_tag  (recip_early_j)
  );

  // the L column of a pivot goes out as soon as its reciprocal is back
  wire lm_issue = recip_early_valid && {1'b0, recip_early_j} + 5'd1 < n_reg;
  wire factor_last = recip_out_valid && {1'b0, recip_j} + 5'd1 == n_reg;
  reg [4:0] lm_cols_reg;
  wire lm_forward = lm_cols_reg + 5'd1 == j_reg && lane_lm_now[j_reg[3:0]];
  wire lm_ready = lm_cols_reg >= j_reg || lm_forward;
  wire [ENTRY_W-1:0] lm_term = lm_forward ? lane_lm_now_value[j_reg[3:0]] : lm_row_jk;

  // sequencer
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg      <= ST_IDLE;
      cmd_valid_reg  <= 1'b0;
      out_valid_reg  <= 1'b0;
      pivot_reg      <= 1'b0;
      pend_valid_reg <= 1'b0;
      diag_ready_reg <= 1'b0;
    end else begin
      cmd_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      if (|diag_wr_valid) begin
        diag_ready_reg <= 1'b1;
      end
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg  <= ST_PREP;
            n_reg      <= layers;
            mods_reg   <= mods;
            sigma2_reg <= sigma2;
            wait_reg   <= 4'd3;
            pivot_reg  <= 1'b0;
          end
        end

        ST_PREP: begin
          wait_reg <= wait_reg - 4'd1;
          if (wait_reg == 4'd0) begin
            state_reg <= ST_LOAD;
            k_reg     <= 5'd0;
            if (dmax_zero) begin
              pivot_reg <= 1'b1;
            end
          end
        end

        ST_LOAD: begin
          k_reg <= k_reg + 5'd1;
          if (k_reg == 5'd1) begin
            j_reg     <= 5'd0;
            dmin_reg  <= {WORD_W{1'b1}};
            state_reg <= pivot_reg ? ST_OUT : ST_F_INIT;
            k_reg     <= 5'd0;
          end
        end

        // Column j+1 is issued while pivot j is still in the reciprocal. Only its
        // last term waits, for L(j+1, j), which comes straight from the multiplier.
        ST_F_INIT: begin
          if (!lm_issue) begin
            cmd_valid_reg   <= 1'b1;
            cmd_op_reg      <= OP_ACC;
            cmd_lo_reg      <= j_reg;
            cmd_hi_reg      <= n_reg - 5'd1;
            cmd_k_reg       <= j_reg[3:0];
            cmd_a_src_reg   <= A_ROW;
            cmd_b_local_reg <= 1'b0;
            cmd_b_re_reg    <= {(WORD_W + 1) {1'b1}};
            cmd_b_im_reg    <= {(WORD_W + 1) {1'b0}};
            cmd_conj_reg    <= 1'b1;
            cmd_shift_reg   <= 6'd0;
            cmd_first_reg   <= 1'b1;
            cmd_last_reg    <= j_reg == 5'd0;
            cmd_dst_reg     <= j_reg[3:0];
            k_reg           <= 5'd0;
            if (j_reg != 5'd0) begin
              state_reg <= ST_F_TERM;
            end else if (n_reg == 5'd1) begin
              state_reg <= ST_F_DRAIN;
            end else begin
              j_reg <= 5'd1;
            end
          end
        end

        ST_F_TERM: begin
          if (!lm_issue && (k_reg + 5'd1 != j_reg || lm_ready)) begin
            cmd_valid_reg   <= 1'b1;
            cmd_op_reg      <= OP_ACC;
            cmd_lo_reg      <= j_reg;
            cmd_hi_reg      <= n_reg - 5'd1;
            cmd_k_reg       <= k_reg[3:0];
            cmd_a_src_reg   <= A_ROW;
            cmd_b_local_reg <= 1'b0;
            cmd_b_re_reg    <= {lm_term[WORD_W-1], lm_term[WORD_W-1:0]};
            cmd_b_im_reg    <= {lm_term[ENTRY_W-1], lm_term[ENTRY_W-1:WORD_W]};
            cmd_conj_reg    <= 1'b1;
            cmd_shift_reg   <= pivot_n_reg[k_reg[3:0]] - 6'd1;
            cmd_first_reg   <= 1'b0;
            cmd_last_reg    <= k_reg + 5'd1 == j_reg;
            cmd_dst_reg     <= j_reg[3:0];
            k_reg           <= k_reg + 5'd1;
            if (k_reg + 5'd1 == j_reg) begin
              if (j_reg + 5'd1 == n_reg) begin
                state_reg <= ST_F_DRAIN;
              end else begin
                j_reg     <= j_reg + 5'd1;
                state_reg <= ST_F_INIT;
              end
            end
          end
        end

        ST_F_DRAIN: begin
          if (factor_last) begin
            diag_ready_reg <= 1'b0;
            if (n_reg == 5'd1) begin
              state_reg <= ST_I_DRAIN;
            end else begin
              j_reg     <= n_reg - 5'd2;
              k_reg     <= n_reg - 5'd1;
              state_reg <= ST_I_TERM;
            end
          end
        end

        // Every term of lane j+1 needs column j+1 of the inverse, so a column of
        // the inverse starts only after the previous one is written back.
        ST_I_TERM: begin
          if (k_reg != j_reg + 5'd1 || diag_ready_reg || (|diag_wr_valid)) begin
            cmd_valid_reg   <= 1'b1;
            cmd_op_reg      <= OP_ACC;
            cmd_lo_reg      <= j_reg + 5'd1;
            cmd_hi_reg      <= n_reg - 5'd1;
            cmd_k_reg       <= k_reg[3:0];
            cmd_a_src_reg   <= A_XAT;
            cmd_b_local_reg <= 1'b0;
            cmd_b_re_reg    <= {lm_col_kj[WORD_W-1], lm_col_kj[WORD_W-1:0]};
            cmd_b_im_reg    <= {lm_col_kj[ENTRY_W-1], lm_col_kj[ENTRY_W-1:WORD_W]};
            cmd_conj_reg    <= 1'b0;
            cmd_shift_reg   <= pivot_n_reg[j_reg[3:0]] - 6'd1;
            cmd_first_reg   <= k_reg == n_reg - 5'd1;
            cmd_last_reg    <= k_reg == j_reg + 5'd1;
            cmd_dst_reg     <= j_reg[3:0];
            k_reg           <= k_reg - 5'd1;
            if (k_reg == j_reg + 5'd1) begin
              state_reg <= ST_I_WAIT;
            end
          end
        end

        ST_I_WAIT: begin
          if (diag_now) begin
            cmd_valid_reg   <= 1'b1;
            cmd_op_reg      <= OP_TREE;
            cmd_lo_reg      <= j_reg + 5'd1;
            cmd_hi_reg      <= n_reg - 5'd1;
            cmd_k_reg       <= j_reg[3:0];
            cmd_a_src_reg   <= A_ROW;
            cmd_b_local_reg <= 1'b1;
            cmd_conj_reg    <= 1'b1;
            cmd_shift_reg   <= pivot_n_reg[j_reg[3:0]] - 6'd1;
            cmd_first_reg   <= 1'b0;
            cmd_last_reg    <= 1'b0;
            cmd_dst_reg     <= j_reg[3:0];
            diag_ready_reg  <= 1'b0;
            if (j_reg == 5'd0) begin
              state_reg <= ST_I_DRAIN;
            end else begin
              j_reg     <= j_reg - 5'd1;
              k_reg     <= n_reg - 5'd1;
              state_reg <= ST_I_TERM;
            end
          end
        end

        ST_I_DRAIN: begin
          if (diag_ready_reg) begin
            u_reg <= $signed(
                bit_length({{(42 - WORD_W) {1'b0}}, (peak_reg > 0) ? peak_reg : PEAK_ONE})
            ) - 6'sd15;
            k_reg <= 5'd0;
            state_reg <= ST_OUT;
          end
        end

        ST_OUT: begin
          out_valid_reg <= 1'b1;
          out_k_reg     <= k_reg[3:0];
          out_zero_reg  <= pivot_reg;
          k_reg         <= k_reg + 5'd1;
          if (k_reg + 5'd1 == n_reg) begin
            state_reg <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if ((report_done_seen || pivot_reg) && !out_busy) begin
            state_reg <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase

      // pivots arrive while the next column is already being issued
      if (state_reg == ST_LOAD) begin
        pend_valid_reg <= 1'b0;
        lm_cols_reg    <= 5'd0;
      end else if ((state_reg == ST_F_INIT && j_reg == 5'd0 && !lm_issue) ||
                   (state_reg == ST_F_TERM && !lm_issue && k_reg + 5'd1 == j_reg && lm_ready)) begin
        pend_valid_reg <= 1'b1;
        pend_j_reg     <= j_reg[3:0];
      end else if (pend_seen) begin
        pend_valid_reg <= 1'b0;
      end
      if (pend_seen) begin
        if (pend_value < dmin_reg) begin
          dmin_reg <= pend_value;
        end
      end
      if (|lane_lm_valid) begin
        lm_cols_reg <= lm_cols_reg + 5'd1;
      end
      if (recip_out_valid) begin
        pivot_y_reg[recip_j] <= recip_y;
        pivot_n_reg[recip_j] <= recip_n;
      end
      cmd_b_recip_reg <= lm_issue;
      if (lm_issue) begin
        cmd_valid_reg   <= 1'b1;
        cmd_op_reg      <= OP_LM;
        cmd_lo_reg      <= {1'b0, recip_early_j} + 5'd1;
        cmd_hi_reg      <= n_reg - 5'd1;
        cmd_k_reg       <= recip_early_j;
        cmd_a_src_reg   <= A_ROW;
        cmd_b_local_reg <= 1'b0;
        cmd_conj_reg    <= 1'b1;
        cmd_shift_reg   <= L_SHIFT;
        cmd_first_reg   <= 1'b0;
        cmd_last_reg    <= 1'b0;
        cmd_dst_reg     <= recip_early_j;
      end
      if (pivot_low) begin
        pivot_reg      <= 1'b1;
        pend_valid_reg <= 1'b0;
        state_reg      <= ST_OUT;
        k_reg          <= 5'd0;
      end
    end
  end

  // lanes
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_lane
      vmd_ldl_lane #(
          .LANE(g)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .cmd_valid    (cmd_valid_reg),
          .cmd_op       (cmd_op_reg),
          .cmd_lo       (cmd_lo_reg),
          .cmd_hi       (cmd_hi_reg),
          .cmd_k        (cmd_k_reg),
          .cmd_a_src    (cmd_a_src_reg),
          .cmd_b_local  (cmd_b_local_reg),
          .cmd_b_recip  (cmd_b_recip_reg),
          .recip_y      (recip_y),
          .cmd_b_re     (cmd_b_re_reg),
          .cmd_b_im     (cmd_b_im_reg),
          .cmd_conj     (cmd_conj_reg),
          .cmd_shift    (cmd_shift_reg),
          .cmd_first    (cmd_first_reg),
          .cmd_last     (cmd_last_reg),
          .cmd_dst      (cmd_dst_reg),
          .bcast_row    (bcast_row),
          .load_valid   (load_valid),
          .load_k       (load_k),
          .load_re      (load_re_flat[41*g+:41]),
          .load_im      (load_im_flat[41*g+:41]),
          .load_shift   (load_shift_reg),
          .diag_wr_valid(diag_wr_valid[g]),
          .diag_wr_value(diag_wr_value),
          .out_valid    (out_valid_reg),
          .out_k        (out_k_reg),
          .out_u        (u_reg),
          .out_zero     (out_zero_reg),
          .out_en       (lane_out_en[g]),
          .out_lower    (lane_out_lower[g]),
          .out_upper    (lane_out_upper[g]),
          .row_out      (lane_row[g]),
          .lm_out       (lane_lm[g]),
          .wb_valid     (lane_wb_valid[g]),
          .wb_value     (lane_wb_value[g]),
          .lm_valid     (lane_lm_valid[g]),
          .lm_now       (lane_lm_now[g]),
          .lm_now_value (lane_lm_now_value[g]),
          .tree_valid   (lane_tree_valid[g]),
          .tree_value   (lane_tree_value[g])
      );
    end
  endgenerate

  // diagonal of the inverse and the MSE of each layer
  wire [16*PRODUCT_W-1:0] lane_tree_flat;
  wire mse_valid_reg;
  wire [3:0] mse_layer_reg;
  wire [30:0] mse_value_reg;
  wire [30:0] rest_value_reg;
  reg report_start;

  for (g = 0; g < N; g = g + 1) begin : g_tree_flat
    assign lane_tree_flat[PRODUCT_W*g+:PRODUCT_W] = lane_tree_value[g];
  end

  vmd_ldl_diag #(
      .LANE_LATENCY(LANE_LATENCY),
      .WORD_W      (WORD_W)
  ) u_diag (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .diag_issue     (diag_now),
      .issue_j        (j_reg[3:0]),
      .issue_y        (pivot_y_reg[j_reg[3:0]]),
      .issue_n        (pivot_n_reg[j_reg[3:0]]),
      .q              (q_reg),
      .last_valid     (factor_last),
      .last_j         (recip_j),
      .last_y         (recip_y),
      .last_n         (recip_n),
      .lane_tree_valid(lane_tree_valid),
      .lane_tree_value(lane_tree_flat),
      .diag_wr_valid  (diag_wr_valid),
      .diag_wr_value  (diag_wr_value),
      .peak_clear     (state_reg == ST_PREP),
      .peak_reg       (peak_reg),
      .sigma_n        (sigma_n),
      .mse_valid_reg  (mse_valid_reg),
      .mse_layer_reg  (mse_layer_reg),
      .mse_value_reg  (mse_value_reg),
      .rest_value_reg (rest_value_reg)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      report_start <= 1'b0;
    end else begin
      report_start <= state_reg == ST_IDLE && start;
    end
  end

  wire report_done;
  wire [16*`VMD_UNBIAS_W-1:0] report_unbias;
  wire [16*`VMD_LLRSCALE_W-1:0] report_llr_scale;
  wire [16*32-1:0] report_sinr;

  vmd_ldl_report u_report (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .start     (report_start),
      .layers    (n_reg),
      .mse_valid (mse_valid_reg),
      .mse_layer (mse_layer_reg),
      .mse_value (mse_value_reg),
      .rest_value(rest_value_reg),
      .mods      (mods_reg),
      .done      (report_done),
      .sinr      (report_sinr),
      .unbias    (report_unbias),
      .llr_scale (report_llr_scale)
  );

  always @(posedge clk) begin
    if (!rst_n || flush || state_reg == ST_IDLE) begin
      report_done_seen <= 1'b0;
    end else if (report_done) begin
      report_done_seen <= 1'b1;
    end
  end

  assign done_sinr = pivot_reg ? {16 * 32{1'b0}} : report_sinr;
  assign done_unbias = pivot_reg ? {16 * `VMD_UNBIAS_W{1'b0}} : report_unbias;
  assign done_llr_scale = pivot_reg ? {16 * `VMD_LLRSCALE_W{1'b0}} : report_llr_scale;

  // completion
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [8:0] exponent = $signed(
      {3'd0, q_reg}
  ) + {{2{norm_shift[6]}}, norm_shift} + 9'sd30 - {{3{u_reg[5]}}, u_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done <= 1'b0;
    end else begin
      done <= state_reg == ST_FINISH && (report_done_seen || pivot_reg) && !out_busy;
    end
  end

  always @(posedge clk) begin
    done_pivot <= pivot_reg;
    done_shift <= pivot_reg ? SHIFT_MAX : exponent[5:0];
  end

  // A^-1 writes two cycles after each output command
  reg [3:0] out_col_pipe[0:1];
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_pipe <= 2'b00;
    end else begin
      out_valid_pipe <= {out_valid_pipe[0], out_valid_reg};
    end
    out_col_pipe[0] <= out_k_reg;
    out_col_pipe[1] <= out_col_pipe[0];
  end
  assign out_busy = out_valid_reg || (|out_valid_pipe);

  assign ainv_wr_valid = out_valid_pipe[1];
  assign ainv_wr_col = out_col_pipe[1];
  for (g = 0; g < N; g = g + 1) begin : g_out
    assign ainv_wr_en[g] = lane_out_en[g];
    assign ainv_wr_lower[32*g+:32] = lane_out_lower[g];
    assign ainv_wr_upper[32*g+:32] = lane_out_upper[g];
  end

endmodule
