// Solver input scaling and Gram column load

`include "vmd_defs.vh"

module vmd_ldl_prep (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Item at the solver input
    input  wire [    `VMD_LAYER_W-1:0] layers,
    input  wire [   `VMD_SIGMA2_W-1:0] sigma2,
    input  wire [  16*`VMD_GRAM_W-1:0] diag,
    output wire [                 3:0] column,
    input  wire [16*2*`VMD_GRAM_W-1:0] column_data,
    output reg                         matrix_release,

    // Item in work, captured by the sequencer
    input wire                     load_start,
    input wire [              4:0] item_layers,
    input wire [`VMD_SIGMA2_W-1:0] item_sigma2,

    // Scale of the item
    output wire              dmax_zero,
    output reg signed [ 6:0] norm_shift,
    output reg        [32:0] sigma_n,

    // Gram columns to the lanes
    output reg              load_valid,
    output reg  [      3:0] load_k,
    output wire [16*41-1:0] load_re_flat,
    output wire [16*41-1:0] load_im_flat
);

  localparam N = 16;
  localparam GW = `VMD_GRAM_W;
  localparam LOAD_W = GW + 1;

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

  // Largest diagonal entry of A = G + sigma^2 I, in two rounds of four
  reg [GW:0] diag_sum_reg[0:N-1];
  reg [GW:0] diag_max4_reg[0:3];
  reg [GW:0] diag_max4[0:3];
  reg [GW:0] dmax;
  reg [GW:0] dmax_reg;
  reg signed [6:0] prep_shift_reg;
  reg [GW:0] sigma_half_reg;
  integer diag_lane;
  integer max_lane;
  integer max_group;
  integer load_lane;
  integer load_reg_lane;

  always @(posedge clk) begin
    for (diag_lane = 0; diag_lane < N; diag_lane = diag_lane + 1) begin
      if (diag_lane < layers) begin
        diag_sum_reg[diag_lane] <= {1'b0, diag[GW*diag_lane+:GW]} + {1'b0, sigma2};
      end else begin
        diag_sum_reg[diag_lane] <= {(GW + 1) {1'b0}};
      end
    end
    for (max_group = 0; max_group < 4; max_group = max_group + 1) begin
      diag_max4_reg[max_group] <= diag_max4[max_group];
    end
    dmax_reg <= dmax;
  end

  always @(*) begin
    for (max_group = 0; max_group < 4; max_group = max_group + 1) begin
      diag_max4[max_group] = diag_sum_reg[4*max_group];
      for (max_lane = 1; max_lane < 4; max_lane = max_lane + 1) begin
        if (diag_sum_reg[4*max_group+max_lane] > diag_max4[max_group]) begin
          diag_max4[max_group] = diag_sum_reg[4*max_group+max_lane];
        end
      end
    end
    dmax = diag_max4_reg[0];
    for (max_group = 1; max_group < 4; max_group = max_group + 1) begin
      if (diag_max4_reg[max_group] > dmax) begin
        dmax = diag_max4_reg[max_group];
      end
    end
  end

  assign dmax_zero = dmax_reg == {(GW + 1) {1'b0}};

  // Normalize the largest entry to 30 bits
  always @(posedge clk) begin
    prep_shift_reg <= $signed({1'b0, bit_length({1'b0, dmax_reg})}) - 7'sd30;
  end

  // Round sigma^2 into the normalized scale
  wire [71:0] sigma_wide = {32'd0, item_sigma2};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [71:0] sigma_rounded = (sigma_wide + {31'd0, sigma_half_reg}) >> norm_shift;
  wire [71:0] sigma_scaled = sigma_wide << -norm_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    sigma_half_reg <= (norm_shift > 0) ? ({{GW{1'b0}}, 1'b1} << (norm_shift - 7'sd1)) : 0;
    if (load_start) begin
      norm_shift <= prep_shift_reg;
    end
    if (norm_shift > 0) begin
      sigma_n <= sigma_rounded[32:0];
    end else begin
      sigma_n <= sigma_scaled[32:0];
    end
  end

  // Load the Gram columns in order while the factorization starts
  reg loader_active_reg;
  reg [4:0] loader_k_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      loader_active_reg <= 1'b0;
      load_valid    <= 1'b0;
      matrix_release    <= 1'b0;
    end else begin
      load_valid <= loader_active_reg;
      matrix_release <= loader_active_reg && loader_k_reg + 5'd1 == item_layers;
      if (load_start) begin
        loader_active_reg <= 1'b1;
        loader_k_reg      <= 5'd0;
      end else if (loader_active_reg) begin
        loader_k_reg <= loader_k_reg + 5'd1;
        if (loader_k_reg + 5'd1 == item_layers) begin
          loader_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    load_k <= loader_k_reg[3:0];
  end

  // Gram column k for every lane, with sigma^2 on the diagonal
  reg [2*GW-1:0] load_entry;
  reg signed [LOAD_W-1:0] load_re[0:N-1];
  reg signed [LOAD_W-1:0] load_im[0:N-1];

  assign column = loader_k_reg[3:0];

  always @(*) begin
    for (load_lane = 0; load_lane < N; load_lane = load_lane + 1) begin
      load_entry = column_data[2*GW*load_lane+:2*GW];
      load_re[load_lane] = {load_entry[GW-1], load_entry[GW-1:0]};
      load_im[load_lane] = {load_entry[2*GW-1], load_entry[2*GW-1:GW]};
      if (load_lane[4:0] == loader_k_reg) begin
        load_re[load_lane] = load_re[load_lane] + $signed({1'b0, sigma2});
        load_im[load_lane] = {LOAD_W{1'b0}};
      end
    end
  end

  reg signed [LOAD_W-1:0] load_re_reg[0:N-1];
  reg signed [LOAD_W-1:0] load_im_reg[0:N-1];

  always @(posedge clk) begin
    for (load_reg_lane = 0; load_reg_lane < N; load_reg_lane = load_reg_lane + 1) begin
      load_re_reg[load_reg_lane] <= load_re[load_reg_lane];
      load_im_reg[load_reg_lane] <= load_im[load_reg_lane];
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_load_flat
      assign load_re_flat[LOAD_W*lane+:LOAD_W] = load_re_reg[lane];
      assign load_im_flat[LOAD_W*lane+:LOAD_W] = load_im_reg[lane];
    end
  endgenerate

endmodule
