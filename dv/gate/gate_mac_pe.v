// PE from one-lane netlists

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module vmd_mac_pe #(
    parameter LANES = `VMD_LANES
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [                        5:0] pe_index,
    input  wire [            `VMD_PASS_W-1:0] op_type,
    input  wire                               op_hreg,
    input  wire [                4*LANES-1:0] op_row,
    input  wire [                4*LANES-1:0] op_col,
    input  wire [                        1:0] op_wslot,
    input  wire [             `VMD_ANT_W-1:0] op_antennas,
    input  wire [                        2:0] op_span_log,
    input  wire [               32*LANES-1:0] op_ainv,
    input  wire [                       31:0] op_x,
    input  wire                               mul_conj,
    input  wire                               mul_filter,
    input  wire                               mul_first,
    input  wire [           `VMD_SHIFT_W-1:0] mul_shift,
    input  wire                               w_write,
    input  wire [                        1:0] w_write_slot,
    input  wire                               aq_valid,
    input  wire [                        1:0] aq_wslot,
    input  wire [                        3:0] aq_col,
    input  wire [               32*LANES-1:0] aq_data,
    input  wire                               y_load_lo,
    input  wire                               y_load_hi,
    input  wire                               y_commit,
    input  wire [                       31:0] y_lo,
    input  wire [                       31:0] y_hi,
    input  wire                               row_valid,
    input  wire                               row_hreg,
    input  wire [                        5:0] row_index,
    input  wire [                      511:0] row_data,
    output wire [LANES*2*(2*`VMD_IQ_W+1)-1:0] lane_sum
);

  localparam SUM_W = 2 * (2 * `VMD_IQ_W + 1);

  // Build each lane from the LANES 1 netlist. The lanes share nothing but
  // the H, sample and combine registers, which every copy holds alike.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      vmd_mac_pe_lane1_gate u_gate (
          .clk         (clk),
          .rst_n       (rst_n),
          .pe_index    (pe_index),
          .op_type     (op_type),
          .op_hreg     (op_hreg),
          .op_row      (op_row[4*lane+:4]),
          .op_col      (op_col[4*lane+:4]),
          .op_wslot    (op_wslot),
          .op_antennas (op_antennas),
          .op_span_log (op_span_log),
          .op_ainv     (op_ainv[32*lane+:32]),
          .op_x        (op_x),
          .mul_conj    (mul_conj),
          .mul_filter  (mul_filter),
          .mul_first   (mul_first),
          .mul_shift   (mul_shift),
          .w_write     (w_write),
          .w_write_slot(w_write_slot),
          .aq_valid    (aq_valid),
          .aq_wslot    (aq_wslot),
          .aq_col      (aq_col),
          .aq_data     (aq_data[32*lane+:32]),
          .y_load_lo   (y_load_lo),
          .y_load_hi   (y_load_hi),
          .y_commit    (y_commit),
          .y_lo        (y_lo),
          .y_hi        (y_hi),
          .row_valid   (row_valid),
          .row_hreg    (row_hreg),
          .row_index   (row_index),
          .row_data    (row_data),
          .lane_sum    (lane_sum[SUM_W*lane+:SUM_W])
      );
    end
  endgenerate

endmodule
