// Iterative item parameters

`include "vmd_defs.vh"

module vmd_iter_param (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        flush,
    // Item start, once the Gram pass's shift is known; dmax follows a cycle later
    input  wire                                        start,
    input  wire [                                 1:0] start_tag,
    input  wire [`VMD_MAX_LAYERS*`VMD_ITER_DIAG_W-1:0] start_diag,
    input  wire [                `VMD_ITER_DIAG_W-1:0] start_dmax,
    input  wire [                                 6:0] start_shift,
    input  wire [                   `VMD_SIGMA2_W-1:0] start_sigma2,
    input  wire [                    `VMD_LAYER_W-1:0] start_layers,
    input  wire [                                71:0] start_constants,
    input  wire [       `VMD_MAX_LAYERS*`VMD_QM_W-1:0] start_mods,
    // Step sizes, four layers a cycle
    output wire                                        step_valid,
    output wire [                                 1:0] step_tag,
    output wire [                                 1:0] step_quad,
    output wire [                 4*`VMD_ITER_A_W-1:0] step_a,
    output wire [                 4*`VMD_ITER_N_W-1:0] step_n,
    // Dead layers, four a cycle
    output wire                                        dead_valid,
    output wire [                                 1:0] dead_tag,
    output wire [                                 3:0] dead,
    // Zero noise at the Ad scale, which flags the item
    output reg                                         noise_zero_valid,
    output reg  [                                 1:0] noise_zero_tag,
    // gamma, UQ1.15
    output wire                                        gamma_valid,
    output wire [                                 1:0] gamma_tag,
    output wire [               `VMD_ITER_GAMMA_W-1:0] gamma,
    // SINR and LLR weight, four layers a cycle
    output wire                                        sinr_valid,
    output wire [                                 1:0] sinr_tag,
    output wire [                                 1:0] sinr_quad,
    output wire [                            4*32-1:0] sinr,
    output wire [               4*`VMD_LLRSCALE_W-1:0] llr_scale,
    // Unbiasing gain, four layers a cycle
    output wire                                        unbias_valid,
    output wire [                                 1:0] unbias_tag,
    output wire [                                 1:0] unbias_quad,
    output wire [                 4*`VMD_UNBIAS_W-1:0] unbias
);

  localparam DIAG_W = `VMD_ITER_DIAG_W;
  localparam K_W = 18;
  localparam STEP_LATENCY = 15;
  localparam DEAD_LATENCY = 3;
  localparam SIG_LATENCY = 7;
  localparam SINR_LATENCY = 9;
  localparam UNBIAS_LATENCY = 21;

  // Per-item constants, by tag
  reg [K_W-1:0] beta_reg[0:3];
  reg [K_W-1:0] one_beta_reg[0:3];
  reg [K_W-1:0] root_beta_reg[0:3];
  reg [K_W-1:0] count_reg[0:3];
  reg [`VMD_MAX_LAYERS*`VMD_QM_W-1:0] mods_reg[0:3];
  reg [31:0] sf_tag_reg[0:3];

  always @(posedge clk) begin
    if (start) begin
      {beta_reg[start_tag], one_beta_reg[start_tag], root_beta_reg[start_tag], count_reg[start_tag]}
          <= start_constants;
      mods_reg[start_tag] <= start_mods;
    end
  end

  // Hold the item's diagonal, because the Gram buffer takes the next item
  reg [`VMD_MAX_LAYERS*DIAG_W-1:0] diag_reg;
  reg [DIAG_W-1:0] dmax_reg;
  reg [6:0] item_shift_reg;
  reg [`VMD_SIGMA2_W-1:0] item_sigma2_reg;
  reg [`VMD_LAYER_W-1:0] item_layers_reg;
  reg [1:0] beat_tag_reg;

  // dmax arrives the cycle after start
  reg start_late_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      start_late_reg <= 1'b0;
    end else begin
      start_late_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (start_late_reg) begin
      dmax_reg <= start_dmax;
    end
    if (start) begin
      diag_reg        <= start_diag;
      item_shift_reg  <= start_shift;
      item_sigma2_reg <= start_sigma2;
      item_layers_reg <= start_layers;
      beat_tag_reg    <= start_tag;
    end
  end

  // Walk four layers a cycle
  reg beat_active_reg;
  reg [1:0] beat_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_active_reg <= 1'b0;
      beat_reg        <= 2'd0;
    end else if (start) begin
      beat_active_reg <= 1'b1;
      beat_reg        <= 2'd0;
    end else if (beat_active_reg) begin
      beat_active_reg <= beat_reg != 2'd3;
      beat_reg        <= beat_reg + 2'd1;
    end
  end

  // Shift to the Ad scale, s = sA - 16
  wire [6:0] ad_shift = item_shift_reg - 7'd16;
  wire ad_right = !ad_shift[6] && (ad_shift != 7'd0);
  wire [5:0] ad_amount = ad_right ? ad_shift[5:0] : (6'd0 - ad_shift[5:0]);
  wire [DIAG_W:0] ad_bias = ad_right ? ({{DIAG_W{1'b0}}, 1'b1} << (ad_shift[5:0] - 6'd1)) :
      {(DIAG_W + 1) {1'b0}};

  // Scale sigma^2 and the largest diagonal entry
  reg [DIAG_W:0] sf_biased_reg;
  reg [DIAG_W:0] top_biased_reg;
  reg [31:0] sf_reg;
  reg [31:0] top_reg;
  reg scale_valid_reg;
  reg scaled_valid_reg;
  reg [1:0] scaled_tag_reg;

  always @(posedge clk) begin
    sf_biased_reg  <= {2'b00, item_sigma2_reg} + ad_bias;
    top_biased_reg <= {1'b0, dmax_reg} + ad_bias;
    sf_reg         <= scale(sf_biased_reg);
    top_reg        <= scale(top_biased_reg);
    scaled_tag_reg <= beat_tag_reg;
    if (scale_valid_reg) begin
      sf_tag_reg[beat_tag_reg] <= scale(sf_biased_reg);
    end
  end

  reg top_valid_reg;
  reg [1:0] top_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      scale_valid_reg  <= 1'b0;
      scaled_valid_reg <= 1'b0;
      top_valid_reg    <= 1'b0;
      noise_zero_valid <= 1'b0;
    end else begin
      scale_valid_reg  <= beat_active_reg && (beat_reg == 2'd0);
      scaled_valid_reg <= scale_valid_reg;
      top_valid_reg    <= scaled_valid_reg;
      noise_zero_valid <= scaled_valid_reg && (sf_reg == 32'd0);
    end
  end

  always @(posedge clk) begin
    top_tag_reg <= scaled_tag_reg;
  end

  always @(posedge clk) begin
    noise_zero_tag <= scaled_tag_reg;
  end

  // Step lanes, layer 4 beat + lane; every lane runs in step with lane 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] lane_step_valid;
  wire [3:0] lane_sig_valid;
  wire [3:0] lane_sinr_valid;
  wire [3:0] lane_unbias_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4*32-1:0] lane_sig;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_step
      wire [4:0] layer = {1'b0, beat_reg, 2'b00} + lane;

      vmd_iter_step_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .flush     (flush),
          .in_valid  (beat_active_reg),
          .in_value  (diag_reg[layer[3:0]*DIAG_W+:DIAG_W]),
          .in_bias   (ad_bias),
          .in_right  (ad_right),
          .in_amount (ad_amount),
          .in_live   (layer < item_layers_reg),
          .sf        (sf_reg),
          .one_beta  (one_beta_reg[beat_tag_reg]),
          .beta      (beta_reg[beat_tag_reg]),
          .count     (count_reg[beat_tag_reg]),
          .step_valid(lane_step_valid[lane]),
          .step_a    (step_a[lane*`VMD_ITER_A_W+:`VMD_ITER_A_W]),
          .step_n    (step_n[lane*`VMD_ITER_N_W+:`VMD_ITER_N_W]),
          .dead      (dead[lane]),
          .sig_valid (lane_sig_valid[lane]),
          .sig       (lane_sig[lane*32+:32])
      );
    end
  endgenerate

  // Tags alongside the lanes
  wire [1:0] step_ctl;
  wire [2:0] dead_ctl;
  wire [1:0] sig_ctl;
  wire [4:0] beat_ctl = {beat_active_reg, beat_tag_reg, beat_reg};

  vmd_array_pipe #(
      .WIDTH(4),
      .DEPTH(STEP_LATENCY)
  ) u_step_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (beat_ctl[3:0]),
      .out_data({step_ctl[1:0], step_quad})
  );

  vmd_array_pipe #(
      .WIDTH(3),
      .DEPTH(DEAD_LATENCY)
  ) u_dead_ctl (
      .clk     (clk),
      .rst_n   (rst_n && !flush),
      .in_data (beat_ctl[4:2]),
      .out_data(dead_ctl)
  );

  vmd_array_pipe #(
      .WIDTH(2),
      .DEPTH(SIG_LATENCY)
  ) u_sig_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (beat_ctl[1:0]),
      .out_data(sig_ctl)
  );

  assign step_valid = lane_step_valid[0];
  assign step_tag   = step_ctl[1:0];
  assign dead_valid = dead_ctl[2];
  assign dead_tag   = dead_ctl[1:0];

  // Keep the signal terms until 1/sf is known
  reg [31:0] sig_store_reg[0:15];
  integer part;

  always @(posedge clk) begin
    if (lane_sig_valid[0]) begin
      for (part = 0; part < 4; part = part + 1) begin
        sig_store_reg[{sig_ctl[1:0], 2'b00}+part[3:0]] <= lane_sig[32*part+:32];
      end
    end
  end

  // Reciprocals of sf and of the largest Ad
  wire sf_recip_valid;
  wire [31:0] sf_recip_y;
  wire [5:0] sf_recip_n;
  wire [1:0] sf_recip_tag;
  wire top_recip_valid;
  wire [31:0] top_recip_y;
  wire [5:0] top_recip_n;
  wire [1:0] top_recip_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] unused_early_valid;
  wire [3:0] unused_early_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  vmd_recip #(
      .IN_W (32),
      .N_W  (6),
      .TAG_W(2)
  ) u_recip_sf (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (scaled_valid_reg),
      .in_value   (sf_reg | {31'd0, sf_reg == 32'd0}),
      .in_tag     (scaled_tag_reg),
      .out_valid  (sf_recip_valid),
      .out_y      (sf_recip_y),
      .out_n      (sf_recip_n),
      .out_tag    (sf_recip_tag),
      .early_valid(unused_early_valid[0]),
      .early_tag  (unused_early_tag[1:0])
  );

  vmd_recip #(
      .IN_W (32),
      .N_W  (6),
      .TAG_W(2)
  ) u_recip_top (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (top_valid_reg),
      .in_value   (top_reg | {31'd0, top_reg == 32'd0}),
      .in_tag     (top_tag_reg),
      .out_valid  (top_recip_valid),
      .out_y      (top_recip_y),
      .out_n      (top_recip_n),
      .out_tag    (top_recip_tag),
      .early_valid(unused_early_valid[1]),
      .early_tag  (unused_early_tag[3:2])
  );

  // Derive gamma
  vmd_iter_gamma u_gamma (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (top_recip_valid),
      .in_tag     (top_recip_tag),
      .in_y       (top_recip_y),
      .in_n       (top_recip_n),
      .sf         (sf_tag_reg[top_recip_tag]),
      .beta       (beta_reg[top_recip_tag]),
      .one_beta   (one_beta_reg[top_recip_tag]),
      .root_beta  (root_beta_reg[top_recip_tag]),
      .gamma_valid(gamma_valid),
      .gamma_tag  (gamma_tag),
      .gamma      (gamma)
  );

  // Walk the SINR four layers a cycle once 1/sf is known
  reg report_active_reg;
  reg [1:0] report_beat_reg;
  reg [1:0] report_tag_reg;
  reg [31:0] report_y_reg;
  reg [5:0] report_n_reg;
  reg report_zero_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      report_active_reg <= 1'b0;
      report_beat_reg   <= 2'd0;
    end else if (sf_recip_valid) begin
      report_active_reg <= 1'b1;
      report_beat_reg   <= 2'd0;
    end else if (report_active_reg) begin
      report_active_reg <= report_beat_reg != 2'd3;
      report_beat_reg   <= report_beat_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (sf_recip_valid) begin
      report_tag_reg  <= sf_recip_tag;
      report_y_reg    <= sf_recip_y;
      report_n_reg    <= sf_recip_n;
      report_zero_reg <= sf_tag_reg[sf_recip_tag] == 32'd0;
    end
  end

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_report
      wire [3:0] layer = {report_beat_reg, 2'b00} + lane;

      vmd_iter_report_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .in_valid    (report_active_reg),
          .in_sig      (sig_store_reg[layer]),
          .in_mod      (mods_reg[report_tag_reg][layer*`VMD_QM_W+:`VMD_QM_W]),
          .recip_y     (report_y_reg),
          .recip_n     (report_n_reg),
          .sf_zero     (report_zero_reg),
          .sinr_valid  (lane_sinr_valid[lane]),
          .sinr        (sinr[32*lane+:32]),
          .llr_scale   (llr_scale[`VMD_LLRSCALE_W*lane+:`VMD_LLRSCALE_W]),
          .unbias_valid(lane_unbias_valid[lane]),
          .unbias      (unbias[`VMD_UNBIAS_W*lane+:`VMD_UNBIAS_W])
      );
    end
  endgenerate

  vmd_array_pipe #(
      .WIDTH(4),
      .DEPTH(SINR_LATENCY)
  ) u_sinr_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({report_tag_reg, report_beat_reg}),
      .out_data({sinr_tag, sinr_quad})
  );

  vmd_array_pipe #(
      .WIDTH(4),
      .DEPTH(UNBIAS_LATENCY)
  ) u_unbias_ctl (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({report_tag_reg, report_beat_reg}),
      .out_data({unbias_tag, unbias_quad})
  );

  assign sinr_valid   = lane_sinr_valid[0];
  assign unbias_valid = lane_unbias_valid[0];

  // Value at the Ad scale
  function [31:0] scale;
    input [DIAG_W:0] biased;
    reg [DIAG_W+31:0] wide;
    begin
      wide  = {31'd0, biased};
      wide  = ad_right ? (wide >> ad_amount) : (wide << ad_amount);
      scale = wide[31:0];
    end
  endfunction

endmodule
