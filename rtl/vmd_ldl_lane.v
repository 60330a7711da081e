// Solver row lane

`include "vmd_defs.vh"

module vmd_ldl_lane #(
    parameter LANE   = 0,
    parameter WORD_W = `VMD_SOLVER_W
) (
    input wire clk,
    input wire rst_n,

    // broadcast command
    input wire                        cmd_valid,
    input wire        [          1:0] cmd_op,
    input wire        [          4:0] cmd_lo,
    input wire        [          4:0] cmd_hi,
    input wire        [          3:0] cmd_k,
    input wire        [          1:0] cmd_a_src,
    input wire                        cmd_b_local,
    input wire                        cmd_b_recip,
    input wire        [   WORD_W-1:0] recip_y,
    input wire signed [     WORD_W:0] cmd_b_re,
    input wire signed [     WORD_W:0] cmd_b_im,
    input wire                        cmd_conj,
    input wire        [          5:0] cmd_shift,
    input wire                        cmd_first,
    input wire                        cmd_last,
    input wire        [          3:0] cmd_dst,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [32*WORD_W-1:0] bcast_row,
    /* verilator lint_on UNUSEDSIGNAL */

    // normalized load of column load_k
    input wire               load_valid,
    input wire        [ 3:0] load_k,
    input wire signed [40:0] load_re,
    input wire signed [40:0] load_im,
    input wire signed [ 6:0] load_shift,

    // diagonal entry of the inverse
    input wire              diag_wr_valid,
    input wire [WORD_W-1:0] diag_wr_value,

    // A^-1 output of column out_k
    input  wire               out_valid,
    input  wire        [ 3:0] out_k,
    input  wire signed [ 5:0] out_u,
    input  wire               out_zero,
    output reg                out_en,
    output reg         [31:0] out_lower,
    output reg         [31:0] out_upper,

    // row stores and results
    output wire        [32*WORD_W-1:0] row_out,
    output wire        [32*WORD_W-1:0] lm_out,
    output reg                         wb_valid,
    output reg         [ 2*WORD_W-1:0] wb_value,
    output reg                         lm_valid,
    output wire                        lm_now,
    output wire        [ 2*WORD_W-1:0] lm_now_value,
    output wire                        tree_valid,
    output wire signed [ 2*WORD_W+1:0] tree_value
);

  localparam OP_ACC = 2'd0;
  localparam OP_LM = 2'd1;
  localparam OP_TREE = 2'd2;
  localparam A_XAT = 2'd1;
  localparam LATENCY = 4;
  localparam ENTRY_W = 2 * WORD_W;
  localparam ROW_W = 16 * ENTRY_W;
  localparam PRODUCT_W = 2 * WORD_W + 2;
  localparam [PRODUCT_W-1:0] POS_MAX = {{(PRODUCT_W - WORD_W + 1) {1'b0}}, {(WORD_W - 1) {1'b1}}};
  localparam [PRODUCT_W-1:0] NEG_MAX = ~POS_MAX;

  function [WORD_W-1:0] sat_word;
    input signed [PRODUCT_W-1:0] value;
    begin
      if (value > $signed(POS_MAX)) begin
        sat_word = POS_MAX[WORD_W-1:0];
      end else if (value < $signed(NEG_MAX)) begin
        sat_word = NEG_MAX[WORD_W-1:0];
      end else begin
        sat_word = value[WORD_W-1:0];
      end
    end
  endfunction

  function [15:0] sat16;
    input signed [47:0] value;
    begin
      if (value > 48'sd32767) begin
        sat16 = 16'h7fff;
      end else if (value < -48'sd32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

  wire [ROW_W-1:0] row_store;
  wire [ROW_W-1:0] lm_store;
  assign row_out = row_store;
  assign lm_out  = lm_store;

  // the lane bounds compare against a constant, so the first and last lanes fold them
  /* verilator lint_off CMPCONST */
  /* verilator lint_off UNSIGNED */
  wire active = cmd_valid && (cmd_lo <= LANE) && (LANE <= cmd_hi);
  wire mirror_k = cmd_k > LANE;
  wire load_here = LANE >= load_k;
  wire out_here = LANE >= out_k;
  /* verilator lint_on UNSIGNED */
  /* verilator lint_on CMPCONST */

  // select operands
  wire [ENTRY_W-1:0] row_k = row_store[ENTRY_W*cmd_k+:ENTRY_W];
  wire [ENTRY_W-1:0] mirror = bcast_row[ENTRY_W*LANE+:ENTRY_W];
  wire [ENTRY_W-1:0] lm_dst = lm_store[ENTRY_W*cmd_dst+:ENTRY_W];
  reg signed [WORD_W:0] a_re;
  reg signed [WORD_W:0] a_im;
  reg signed [WORD_W:0] b_re;
  reg signed [WORD_W:0] b_im;

  always @(*) begin
    a_re = {row_k[WORD_W-1], row_k[WORD_W-1:0]};
    a_im = {row_k[ENTRY_W-1], row_k[ENTRY_W-1:WORD_W]};
    if (cmd_a_src == A_XAT && mirror_k) begin
      a_re = {mirror[WORD_W-1], mirror[WORD_W-1:0]};
      a_im = -{mirror[ENTRY_W-1], mirror[ENTRY_W-1:WORD_W]};
    end
    if (cmd_b_recip) begin
      b_re = {1'b0, recip_y};
      b_im = {(WORD_W + 1) {1'b0}};
    end else if (cmd_b_local) begin
      b_re = {lm_dst[WORD_W-1], lm_dst[WORD_W-1:0]};
      b_im = {lm_dst[ENTRY_W-1], lm_dst[ENTRY_W-1:WORD_W]};
    end else begin
      b_re = cmd_b_re;
      b_im = cmd_b_im;
    end
  end

  // complex product
  wire term_valid;
  wire signed [PRODUCT_W-1:0] term_re;
  wire signed [PRODUCT_W-1:0] term_im;

  vmd_cmac #(
      .OPERAND_W(WORD_W + 1)
  ) u_cmac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (active),
      .a_re     (a_re),
      .a_im     (a_im),
      .b_re     (b_re),
      .b_im     (b_im),
      .conj     (cmd_conj),
      .shift    (cmd_shift),
      .out_valid(term_valid),
      .out_re   (term_re),
      .out_im   (term_im)
  );

  // carry command tags along the product
  reg [1:0] op_pipe[0:LATENCY-1];
  reg [LATENCY-1:0] first_pipe;
  reg [LATENCY-1:0] last_pipe;
  reg [3:0] dst_pipe[0:LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    op_pipe[0]    <= cmd_op;
    first_pipe[0] <= cmd_first;
    last_pipe[0]  <= cmd_last;
    dst_pipe[0]   <= cmd_dst;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      op_pipe[stage]    <= op_pipe[stage-1];
      first_pipe[stage] <= first_pipe[stage-1];
      last_pipe[stage]  <= last_pipe[stage-1];
      dst_pipe[stage]   <= dst_pipe[stage-1];
    end
  end

  wire [1:0] term_op = op_pipe[LATENCY-1];
  wire [3:0] term_dst = dst_pipe[LATENCY-1];

  // the diagonal tree and the next L consumer take the product straight from the multiplier
  assign tree_valid = term_valid && term_op == OP_TREE;
  assign tree_value = term_re;
  assign lm_now = term_valid && term_op == OP_LM;
  assign lm_now_value = {term_im[WORD_W-1:0], term_re[WORD_W-1:0]};

  // accumulate, then saturate into the row store
  // A new sum may start one cycle after the last term of the previous one lands,
  // because the write-back samples the accumulator before the first term replaces it.
  reg signed [PRODUCT_W-1:0] acc_re_reg;
  reg signed [PRODUCT_W-1:0] acc_im_reg;
  reg wb_pending_reg;
  reg [3:0] wb_dst_reg;
  reg [3:0] wb_dst_out_reg;

  always @(posedge clk) begin
    if (term_valid && term_op == OP_ACC) begin
      if (first_pipe[LATENCY-1]) begin
        acc_re_reg <= -term_re;
        acc_im_reg <= -term_im;
      end else begin
        acc_re_reg <= acc_re_reg - term_re;
        acc_im_reg <= acc_im_reg - term_im;
      end
    end
    wb_dst_reg <= term_dst;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_pending_reg <= 1'b0;
      wb_valid       <= 1'b0;
      lm_valid       <= 1'b0;
    end else begin
      wb_pending_reg <= term_valid && term_op == OP_ACC && last_pipe[LATENCY-1];
      wb_valid       <= wb_pending_reg;
      lm_valid       <= term_valid && term_op == OP_LM;
    end
  end

  always @(posedge clk) begin
    if (wb_pending_reg) begin
      wb_value <= {sat_word(acc_im_reg), sat_word(acc_re_reg)};
    end
  end

  // normalize the loaded Gram column
  reg load_pending_reg;
  reg [3:0] load_k_reg;
  reg signed [71:0] load_re_reg;
  reg signed [71:0] load_im_reg;
  reg signed [6:0] load_shift_reg;
  wire [71:0] load_half = (load_shift > 0) ? (72'd1 << (load_shift - 7'sd1)) : 72'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_pending_reg <= 1'b0;
    end else begin
      load_pending_reg <= load_valid && load_here;
    end
  end

  always @(posedge clk) begin
    load_k_reg     <= load_k;
    load_shift_reg <= load_shift;
    load_re_reg    <= {{31{load_re[40]}}, load_re} + $signed(load_half);
    load_im_reg    <= {{31{load_im[40]}}, load_im} + $signed(load_half);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [71:0] load_re_shifted = (load_shift_reg > 0) ? (load_re_reg >>> load_shift_reg) :
      (load_re_reg <<< -load_shift_reg);
  wire signed [71:0] load_im_shifted = (load_shift_reg > 0) ? (load_im_reg >>> load_shift_reg) :
      (load_im_reg <<< -load_shift_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    wb_dst_out_reg <= wb_dst_reg;
  end

  // Write the row and L stores entry by entry. In the row store the diagonal
  // of the inverse wins over a write-back, which wins over a load.
  genvar entry;
  generate
    for (entry = 0; entry < 16; entry = entry + 1) begin : g_entry
      reg [ENTRY_W-1:0] row_entry_reg;
      reg [ENTRY_W-1:0] lm_entry_reg;

      always @(posedge clk) begin
        if (diag_wr_valid && entry == LANE) begin
          row_entry_reg <= {{WORD_W{1'b0}}, diag_wr_value};
        end else if (wb_valid && wb_dst_out_reg == entry) begin
          row_entry_reg <= wb_value;
        end else if (load_pending_reg && load_k_reg == entry) begin
          row_entry_reg <= {load_im_shifted[WORD_W-1:0], load_re_shifted[WORD_W-1:0]};
        end
      end

      always @(posedge clk) begin
        if (term_valid && term_op == OP_LM && term_dst == entry) begin
          lm_entry_reg <= lm_now_value;
        end
      end

      assign row_store[ENTRY_W*entry+:ENTRY_W] = row_entry_reg;
      assign lm_store[ENTRY_W*entry+:ENTRY_W]  = lm_entry_reg;
    end
  endgenerate

  // round the A^-1 output and its mirror
  reg out_pending_reg;
  reg out_zero_reg;
  reg signed [5:0] out_u_reg;
  reg signed [47:0] out_re_reg;
  reg signed [47:0] out_im_reg;
  reg signed [47:0] out_mirror_reg;
  wire [ENTRY_W-1:0] out_entry = row_store[ENTRY_W*out_k+:ENTRY_W];
  wire signed [47:0] out_x_re = {{(48 - WORD_W) {out_entry[WORD_W-1]}}, out_entry[WORD_W-1:0]};
  wire signed [47:0] out_x_im = {
    {(48 - WORD_W) {out_entry[ENTRY_W-1]}}, out_entry[ENTRY_W-1:WORD_W]
  };
  wire signed [47:0] out_half = (out_u > 0) ? (48'sd1 <<< (out_u - 6'sd1)) : 48'sd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_pending_reg <= 1'b0;
      out_en          <= 1'b0;
    end else begin
      out_pending_reg <= out_valid && out_here;
      out_en          <= out_pending_reg;
    end
  end

  always @(posedge clk) begin
    out_zero_reg   <= out_zero;
    out_u_reg      <= out_u;
    out_re_reg     <= out_x_re + out_half;
    out_im_reg     <= out_x_im + out_half;
    out_mirror_reg <= out_half - out_x_im;
  end

  wire signed [47:0] out_re_shifted = (out_u_reg > 0) ? (out_re_reg >>> out_u_reg) :
      (out_re_reg <<< -out_u_reg);
  wire signed [47:0] out_im_shifted = (out_u_reg > 0) ? (out_im_reg >>> out_u_reg) :
      (out_im_reg <<< -out_u_reg);
  wire signed [47:0] out_mirror_shifted = (out_u_reg > 0) ? (out_mirror_reg >>> out_u_reg) :
      (out_mirror_reg <<< -out_u_reg);

  always @(posedge clk) begin
    if (out_zero_reg) begin
      out_lower <= 32'd0;
      out_upper <= 32'd0;
    end else begin
      out_lower <= {sat16(out_im_shifted), sat16(out_re_shifted)};
      out_upper <= {sat16(out_mirror_shifted), sat16(out_re_shifted)};
    end
  end

endmodule
