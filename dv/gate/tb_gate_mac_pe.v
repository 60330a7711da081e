// PE lane testbench against its products and filter sums

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_gate_mac_pe;

  // Input fields, low to high
  localparam PE_AT = 0;
  localparam TYPE_AT = PE_AT + 6;
  localparam HREG_AT = TYPE_AT + `VMD_PASS_W;
  localparam ROW_AT = HREG_AT + 1;
  localparam COL_AT = ROW_AT + 4;
  localparam WSLOT_AT = COL_AT + 4;
  localparam ANTENNAS_AT = WSLOT_AT + 2;
  localparam SPAN_AT = ANTENNAS_AT + `VMD_ANT_W;
  localparam AINV_AT = SPAN_AT + 3;
  localparam X_AT = AINV_AT + 32;
  localparam CONJ_AT = X_AT + 32;
  localparam FILTER_AT = CONJ_AT + 1;
  localparam FIRST_AT = FILTER_AT + 1;
  localparam SHIFT_AT = FIRST_AT + 1;
  localparam W_WRITE_AT = SHIFT_AT + `VMD_SHIFT_W;
  localparam W_SLOT_AT = W_WRITE_AT + 1;
  localparam AQ_VALID_AT = W_SLOT_AT + 2;
  localparam AQ_SLOT_AT = AQ_VALID_AT + 1;
  localparam AQ_COL_AT = AQ_SLOT_AT + 2;
  localparam AQ_DATA_AT = AQ_COL_AT + 4;
  localparam Y_LO_LOAD_AT = AQ_DATA_AT + 32;
  localparam Y_HI_LOAD_AT = Y_LO_LOAD_AT + 1;
  localparam Y_COMMIT_AT = Y_HI_LOAD_AT + 1;
  localparam Y_LO_AT = Y_COMMIT_AT + 1;
  localparam Y_HI_AT = Y_LO_AT + 32;
  localparam ROW_VALID_AT = Y_HI_AT + 32;
  localparam ROW_HREG_AT = ROW_VALID_AT + 1;
  localparam ROW_INDEX_AT = ROW_HREG_AT + 1;
  localparam ROW_DATA_AT = ROW_INDEX_AT + 6;
  localparam IN_W = ROW_DATA_AT + 512;
  localparam OUT_W = 2 * (2 * `VMD_IQ_W + 1);

  wire             clk;
  wire             rst_n;
  wire [ IN_W-1:0] stimulus;
  wire [OUT_W-1:0] response;

  tb_gate_vectors #(
      .IN_W        (IN_W),
      .OUT_W       (OUT_W),
      .LATENCY     (3),
      .RESET_CYCLES(4)
  ) u_harness (
      .clk     (clk),
      .rst_n   (rst_n),
      .stimulus(stimulus),
      .response(response)
  );

  vmd_mac_pe #(
      .LANES(1)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pe_index    (stimulus[PE_AT+:6]),
      .op_type     (stimulus[TYPE_AT+:`VMD_PASS_W]),
      .op_hreg     (stimulus[HREG_AT]),
      .op_row      (stimulus[ROW_AT+:4]),
      .op_col      (stimulus[COL_AT+:4]),
      .op_wslot    (stimulus[WSLOT_AT+:2]),
      .op_antennas (stimulus[ANTENNAS_AT+:`VMD_ANT_W]),
      .op_span_log (stimulus[SPAN_AT+:3]),
      .op_ainv     (stimulus[AINV_AT+:32]),
      .op_x        (stimulus[X_AT+:32]),
      .mul_conj    (stimulus[CONJ_AT]),
      .mul_filter  (stimulus[FILTER_AT]),
      .mul_first   (stimulus[FIRST_AT]),
      .mul_shift   (stimulus[SHIFT_AT+:`VMD_SHIFT_W]),
      .w_write     (stimulus[W_WRITE_AT]),
      .w_write_slot(stimulus[W_SLOT_AT+:2]),
      .aq_valid    (stimulus[AQ_VALID_AT]),
      .aq_wslot    (stimulus[AQ_SLOT_AT+:2]),
      .aq_col      (stimulus[AQ_COL_AT+:4]),
      .aq_data     (stimulus[AQ_DATA_AT+:32]),
      .y_load_lo   (stimulus[Y_LO_LOAD_AT]),
      .y_load_hi   (stimulus[Y_HI_LOAD_AT]),
      .y_commit    (stimulus[Y_COMMIT_AT]),
      .y_lo        (stimulus[Y_LO_AT+:32]),
      .y_hi        (stimulus[Y_HI_AT+:32]),
      .row_valid   (stimulus[ROW_VALID_AT]),
      .row_hreg    (stimulus[ROW_HREG_AT]),
      .row_index   (stimulus[ROW_INDEX_AT+:6]),
      .row_data    (stimulus[ROW_DATA_AT+:512]),
      .lane_sum    (response)
  );

endmodule
