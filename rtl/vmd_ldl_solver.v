// Direct solver

`include "vmd_defs.vh"

module vmd_ldl_solver (
    input wire                              clk,
    input wire                              rst_n,
    input wire                              flush,
    input wire [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,

    // solve command
    input  wire                     solve_valid,
    output wire                     solve_ready,
    input  wire                     solve_buf,
    input  wire [  `VMD_SLOT_W-1:0] solve_slot,
    input  wire [ `VMD_LAYER_W-1:0] solve_layers,
    input  wire [`VMD_SIGMA2_W-1:0] solve_sigma2,

    // Gram entries from the array
    input wire                                gram_valid,
    input wire [                         7:0] gram_index,
    input wire [              `VMD_LANES-1:0] gram_mask,
    input wire [`VMD_LANES*2*`VMD_GRAM_W-1:0] gram_data,
    input wire                                gram_last,

    // completion to the sequencer
    output reg                       solve_done_valid,
    output reg                       solve_done_buf,
    output reg                       solve_done_pivot,
    output reg [    `VMD_SLOT_W-1:0] solve_done_slot,
    output reg [`VMD_AINV_EXP_W-1:0] solve_done_shift,

    // A^-1 read by the filter pass
    input  wire                                ainv_rd_valid,
    input  wire                                ainv_rd_buf,
    input  wire [                         5:0] ainv_rd_index,
    output wire [`VMD_LANES*2*`VMD_AINV_W-1:0] ainv_rd_data,
    input  wire                                ainv_release_valid,
    input  wire                                ainv_release_buf,

    // item parameters to the demapper
    output wire                                       item_valid,
    input  wire                                       item_ready,
    output wire [  `VMD_MAX_LAYERS*`VMD_UNBIAS_W-1:0] item_unbias,
    output wire [`VMD_MAX_LAYERS*`VMD_LLRSCALE_W-1:0] item_llr_scale,
    output wire [             `VMD_MAX_LAYERS*32-1:0] item_sinr,
    output wire                                       item_pivot,

    output wire solver_quiet
);

  localparam SINR_W = 32;
  localparam ITEM_W = `VMD_MAX_LAYERS * (`VMD_UNBIAS_W + `VMD_LLRSCALE_W + SINR_W) + 1;

  // input matrix
  wire input_full;
  wire input_take;
  /* verilator lint_off UNUSEDSIGNAL */
  wire input_reserved;
  /* verilator lint_on UNUSEDSIGNAL */
  wire held_buf;
  wire [`VMD_SLOT_W-1:0] held_slot;
  wire [`VMD_LAYER_W-1:0] held_layers;
  wire [`VMD_SIGMA2_W-1:0] held_sigma2;
  wire [`VMD_MAX_LAYERS*`VMD_GRAM_W-1:0] held_diag;
  wire [3:0] held_column;
  wire [`VMD_MAX_LAYERS*2*`VMD_GRAM_W-1:0] held_column_data;

  vmd_ldl_input u_input (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .solve_valid (solve_valid),
      .solve_ready (solve_ready),
      .solve_buf   (solve_buf),
      .solve_slot  (solve_slot),
      .solve_layers(solve_layers),
      .solve_sigma2(solve_sigma2),
      .gram_valid  (gram_valid),
      .gram_index  (gram_index),
      .gram_mask   (gram_mask),
      .gram_data   (gram_data),
      .gram_last   (gram_last),
      .full        (input_full),
      .take        (input_take),
      .held_buf    (held_buf),
      .held_slot   (held_slot),
      .held_layers (held_layers),
      .held_sigma2 (held_sigma2),
      .held_diag   (held_diag),
      .column      (held_column),
      .column_data (held_column_data),
      .reserved    (input_reserved)
  );

  // buffer ownership and solve start
  reg [1:0] buf_busy_reg;
  reg active_reg;
  reg active_buf_reg;
  wire [1:0] item_count;
  wire item_push;
  wire core_done;
  wire core_pivot;
  wire [`VMD_AINV_EXP_W-1:0] core_shift;

  wire core_start = input_full && !active_reg && !buf_busy_reg[held_buf] && item_count < 2;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      buf_busy_reg <= 2'b00;
      active_reg   <= 1'b0;
    end else begin
      if (core_start) begin
        active_reg <= 1'b1;
      end else if (core_done) begin
        active_reg <= 1'b0;
      end
      if (core_start) begin
        buf_busy_reg[held_buf] <= 1'b1;
      end
      if (ainv_release_valid) begin
        buf_busy_reg[ainv_release_buf] <= 1'b0;
      end
    end
  end

  reg start_delay_reg;
  reg [`VMD_LAYER_W-1:0] active_layers_reg;
  reg [`VMD_SLOT_W-1:0] active_slot_reg;
  always @(posedge clk) begin
    if (core_start) begin
      active_buf_reg    <= held_buf;
      active_layers_reg <= held_layers;
      active_slot_reg   <= held_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      start_delay_reg <= 1'b0;
    end else begin
      start_delay_reg <= core_start;
    end
  end

  // completion pulse
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      solve_done_valid <= 1'b0;
    end else begin
      solve_done_valid <= core_done;
    end
  end

  always @(posedge clk) begin
    if (core_done) begin
      solve_done_buf   <= active_buf_reg;
      solve_done_slot  <= active_slot_reg;
      solve_done_pivot <= core_pivot;
      solve_done_shift <= core_shift;
    end
  end

  // modulation of each layer from the job descriptor
  reg [16*`VMD_QM_W-1:0] held_mods;
  integer slot;
  always @(*) begin
    held_mods = {16 * `VMD_QM_W{1'b0}};
    for (slot = 0; slot < `VMD_SLOTS; slot = slot + 1) begin
      if (held_slot == slot[`VMD_SLOT_W-1:0]) begin
        held_mods = job_desc[slot*`VMD_DESC_W+`VMD_D_LAYER_MOD_LSB+:16*`VMD_QM_W];
      end
    end
  end

  // compute core
  wire ainv_wr_valid;
  wire [3:0] ainv_wr_col;
  wire [15:0] ainv_wr_en;
  wire [16*32-1:0] ainv_wr_lower;
  wire [16*32-1:0] ainv_wr_upper;
  wire [`VMD_MAX_LAYERS*`VMD_UNBIAS_W-1:0] core_unbias;
  wire [`VMD_MAX_LAYERS*`VMD_LLRSCALE_W-1:0] core_llr_scale;
  wire [`VMD_MAX_LAYERS*SINR_W-1:0] core_sinr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire core_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_ldl_core u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (core_start),
      .layers        (held_layers),
      .sigma2        (held_sigma2),
      .diag          (held_diag),
      .column        (held_column),
      .column_data   (held_column_data),
      .mods          (held_mods),
      .matrix_release(input_take),
      .busy          (core_busy),
      .ainv_wr_valid (ainv_wr_valid),
      .ainv_wr_col   (ainv_wr_col),
      .ainv_wr_en    (ainv_wr_en),
      .ainv_wr_lower (ainv_wr_lower),
      .ainv_wr_upper (ainv_wr_upper),
      .done          (core_done),
      .done_pivot    (core_pivot),
      .done_shift    (core_shift),
      .done_unbias   (core_unbias),
      .done_llr_scale(core_llr_scale),
      .done_sinr     (core_sinr)
  );

  vmd_ldl_ainv_buf u_ainv (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_buf      (active_buf_reg),
      .wr_valid    (ainv_wr_valid),
      .wr_col      (ainv_wr_col),
      .wr_en       (ainv_wr_en),
      .wr_lower    (ainv_wr_lower),
      .wr_upper    (ainv_wr_upper),
      .wr_layers_en(start_delay_reg),
      .wr_layers   (active_layers_reg),
      .rd_valid    (ainv_rd_valid),
      .rd_buf      (ainv_rd_buf),
      .rd_index    (ainv_rd_index),
      .rd_data     (ainv_rd_data)
  );

  // item queue to the demapper
  wire [ITEM_W-1:0] item_in;
  wire [ITEM_W-1:0] item_out;
  // the start condition keeps a free entry, so the push never meets a full queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire item_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign item_push = core_done;
  assign item_in   = {core_pivot, core_sinr, core_llr_scale, core_unbias};

  vmd_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(2)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (item_push),
      .in_ready (item_in_ready),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_ready),
      .out_data (item_out),
      .count    (item_count)
  );

  assign item_unbias = item_out[0+:`VMD_MAX_LAYERS*`VMD_UNBIAS_W];
  assign item_llr_scale = item_out[`VMD_MAX_LAYERS*`VMD_UNBIAS_W+:`VMD_MAX_LAYERS*`VMD_LLRSCALE_W];
  assign item_sinr = item_out[`VMD_MAX_LAYERS*(`VMD_UNBIAS_W+`VMD_LLRSCALE_W)+:`VMD_MAX_LAYERS*SINR_W];
  assign item_pivot = item_out[ITEM_W-1];

  // Quiet while no solve runs or reports. A complete matrix that waits for its A^-1
  // buffer or for item space has no output to come until one of them frees.
  assign solver_quiet = !core_start && !active_reg && !solve_done_valid;

endmodule
