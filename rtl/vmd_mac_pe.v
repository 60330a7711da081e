// MAC array antenna PE

`include "vmd_defs.vh"

module vmd_mac_pe #(
    parameter LANES = `VMD_LANES
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Antenna index, tied to a constant per instance
    input  wire [                        5:0] pe_index,
    // Op bus
    input  wire [            `VMD_PASS_W-1:0] op_type,
    input  wire                               op_hreg,
    input  wire [                4*LANES-1:0] op_row,
    input  wire [                4*LANES-1:0] op_col,
    input  wire [                        1:0] op_wslot,
    input  wire [             `VMD_ANT_W-1:0] op_antennas,
    input  wire [                        2:0] op_span_log,
    input  wire [               32*LANES-1:0] op_ainv,
    input  wire [                       31:0] op_x,
    // Combine control of the PE group, in the multiply cycle
    input  wire                               mul_conj,
    input  wire                               mul_filter,
    input  wire                               mul_first,
    input  wire [           `VMD_SHIFT_W-1:0] mul_shift,
    // W write of the PE group, in the cycle after the sum
    input  wire                               w_write,
    input  wire [                        1:0] w_write_slot,
    // Aq column writes
    input  wire                               aq_valid,
    input  wire [                        1:0] aq_wslot,
    input  wire [                        3:0] aq_col,
    input  wire [               32*LANES-1:0] aq_data,
    // Sample bus, one word from each half beat
    input  wire                               y_load_lo,
    input  wire                               y_load_hi,
    input  wire                               y_commit,
    input  wire [                       31:0] y_lo,
    input  wire [                       31:0] y_hi,
    // H row bus
    input  wire                               row_valid,
    input  wire                               row_hreg,
    input  wire [                        5:0] row_index,
    input  wire [                      511:0] row_data,
    // Lane products, {imag, real} per lane
    output wire [LANES*2*(2*`VMD_IQ_W+1)-1:0] lane_sum
);

  localparam PROD_W = 2 * `VMD_IQ_W + 1;
  localparam ACC_W = PROD_W + 5;
  localparam IQ = `VMD_IQ_W;

  // H registers, loaded one row per cycle. Row r also fills every PE whose
  // index matches r in the bits up to r's leading one, so each copy of S
  // PEs ends up with its own rows as long as rows arrive in ascending order.
  reg [511:0] h0_reg;
  reg [511:0] h1_reg;

  wire [5:0] row_span = row_index | (row_index >> 1) | (row_index >> 2) | (row_index >> 3) |
      (row_index >> 4) | (row_index >> 5);

  always @(posedge clk) begin
    if (row_valid && ((pe_index & row_span) == row_index)) begin
      if (row_hreg) begin
        h1_reg <= row_data;
      end else begin
        h0_reg <= row_data;
      end
    end
  end

  // Double-buffered sample
  reg [31:0] y_load_reg;
  reg [31:0] y_use_reg;

  always @(posedge clk) begin
    if (y_load_lo) begin
      y_load_reg <= y_lo;
    end else if (y_load_hi) begin
      y_load_reg <= y_hi;
    end
    if (y_commit) begin
      y_use_reg <= y_load_reg;
    end
  end

  // Op decode at the read cycle; Gram passes use the first copy only
  wire [511:0] h_sel = op_hreg ? h1_reg : h0_reg;
  wire [5:0] copy_mask = ~(6'h3F << op_span_log);
  wire [6:0] copy_antenna = {1'b0, pe_index & copy_mask};
  wire is_re = (op_type == `VMD_PASS_RE);
  wire is_filter = (op_type == `VMD_PASS_FILTER);
  wire is_mf = (op_type == `VMD_PASS_MF);
  wire is_iter = (op_type == `VMD_PASS_ITER);
  wire w_operand = is_re || is_iter;
  wire aq_write = aq_valid && (aq_col == pe_index[3:0]);
  wire active = (copy_antenna < op_antennas);

  // Register the combine control next to its adders. The filter shift is
  // kept until the next filter op, so it also serves the W write: the
  // booked gap behind a filter keeps another filter out of its write cycle.
  reg sum_conj_reg;
  reg sum_start_reg;
  reg sum_continue_reg;
  reg [`VMD_SHIFT_W-1:0] filter_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_start_reg <= 1'b0;
      sum_continue_reg <= 1'b0;
    end else begin
      sum_start_reg <= mul_filter && mul_first;
      sum_continue_reg <= mul_filter && !mul_first;
    end
  end

  always @(posedge clk) begin
    sum_conj_reg <= mul_conj;
    if (mul_filter) begin
      filter_shift_reg <= mul_shift;
    end
  end

  wire [ACC_W-1:0] round_bias = (filter_shift_reg == {`VMD_SHIFT_W{1'b0}}) ? {ACC_W{1'b0}} :
      ({{(ACC_W - 1) {1'b0}}, 1'b1} << (filter_shift_reg - 1'b1));

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg  [    127:0] w_reg;
      reg  [     31:0] a_reg;
      reg  [     31:0] b_reg;
      reg  [ 2*IQ-1:0] rr_reg;
      reg  [ 2*IQ-1:0] ii_reg;
      reg  [ 2*IQ-1:0] ri_reg;
      reg  [ 2*IQ-1:0] ir_reg;
      reg  [ACC_W-1:0] sum_re_reg;
      reg  [ACC_W-1:0] sum_im_reg;

      wire [      3:0] row = op_row[4*lane+:4];
      wire [      3:0] col = op_col[4*lane+:4];
      wire [     31:0] h_row_entry = h_sel[32*row+:32];
      wire [     31:0] h_col_entry = h_sel[32*col+:32];
      wire [     31:0] w_entry = w_reg[32*op_wslot+:32];

      // Select operands
      always @(posedge clk) begin
        if (!active) begin
          a_reg <= 32'd0;
        end else if (w_operand) begin
          a_reg <= w_entry;
        end else begin
          a_reg <= h_row_entry;
        end
        if (is_re || is_mf) begin
          b_reg <= y_use_reg;
        end else if (is_filter) begin
          b_reg <= op_ainv[32*lane+:32];
        end else if (is_iter) begin
          b_reg <= op_x;
        end else begin
          b_reg <= h_col_entry;
        end
      end

      // Multiply
      always @(posedge clk) begin
        rr_reg <= $signed(a_reg[IQ-1:0]) * $signed(b_reg[IQ-1:0]);
        ii_reg <= $signed(a_reg[2*IQ-1:IQ]) * $signed(b_reg[2*IQ-1:IQ]);
        ri_reg <= $signed(a_reg[IQ-1:0]) * $signed(b_reg[2*IQ-1:IQ]);
        ir_reg <= $signed(a_reg[2*IQ-1:IQ]) * $signed(b_reg[IQ-1:0]);
      end

      // Combine into a complex product, conjugating a for Gram, FILTER and MF.
      // A filter adds the product to its running sum in the same stage, one
      // carry-save level ahead of the adder; its first term carries the bias.
      wire [ACC_W-1:0] rr = {{(ACC_W - 2 * IQ) {rr_reg[2*IQ-1]}}, rr_reg};
      wire [ACC_W-1:0] ii = {{(ACC_W - 2 * IQ) {ii_reg[2*IQ-1]}}, ii_reg};
      wire [ACC_W-1:0] ri = {{(ACC_W - 2 * IQ) {ri_reg[2*IQ-1]}}, ri_reg};
      wire [ACC_W-1:0] ir = {{(ACC_W - 2 * IQ) {ir_reg[2*IQ-1]}}, ir_reg};
      wire [ACC_W-1:0] ii_term = ii ^ {ACC_W{!sum_conj_reg}};
      wire [ACC_W-1:0] ir_term = ir ^ {ACC_W{sum_conj_reg}};
      wire [ACC_W-1:0] base_re = sum_continue_reg ? sum_re_reg :
          (sum_start_reg ? round_bias : {ACC_W{1'b0}});
      wire [ACC_W-1:0] base_im = sum_continue_reg ? sum_im_reg :
          (sum_start_reg ? round_bias : {ACC_W{1'b0}});

      always @(posedge clk) begin
        sum_re_reg <= base_re + rr + ii_term + {{(ACC_W - 1) {1'b0}}, !sum_conj_reg};
        sum_im_reg <= base_im + ri + ir_term + {{(ACC_W - 1) {1'b0}}, sum_conj_reg};
      end

      assign lane_sum[2*PROD_W*lane+:PROD_W] = sum_re_reg[PROD_W-1:0];
      assign lane_sum[2*PROD_W*lane+PROD_W+:PROD_W] = sum_im_reg[PROD_W-1:0];

      // Requantize into the W slot
      wire [ACC_W-1:0] shift_re = $signed(sum_re_reg) >>> filter_shift_reg;
      wire [ACC_W-1:0] shift_im = $signed(sum_im_reg) >>> filter_shift_reg;
      wire [   IQ-1:0] w_re = saturate(shift_re);
      wire [   IQ-1:0] w_im = saturate(shift_im);

      // A filter and an Aq write never meet on one slot
      always @(posedge clk) begin
        if (w_write) begin
          w_reg[32*w_write_slot+:32] <= {w_im, w_re};
        end
        if (aq_write) begin
          w_reg[32*aq_wslot+:32] <= aq_data[32*lane+:32];
        end
      end
    end
  endgenerate

  // Saturate to a 16-bit component
  function [IQ-1:0] saturate;
    input [ACC_W-1:0] value;
    begin
      if (!value[ACC_W-1] && (value[ACC_W-2:IQ-1] != {(ACC_W - IQ) {1'b0}})) begin
        saturate = {1'b0, {(IQ - 1) {1'b1}}};
      end else if (value[ACC_W-1] && (value[ACC_W-2:IQ-1] != {(ACC_W - IQ) {1'b1}})) begin
        saturate = {1'b1, {(IQ - 1) {1'b0}}};
      end else begin
        saturate = value[IQ-1:0];
      end
    end
  endfunction

endmodule
