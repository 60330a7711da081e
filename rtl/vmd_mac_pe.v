// MAC array antenna PE

`include "vmd_defs.vh"

module vmd_mac_pe #(
    parameter PE_INDEX = 0
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // Op bus
    input  wire                                    op_valid,
    input  wire [                 `VMD_PASS_W-1:0] op_type,
    input  wire                                    op_hreg,
    input  wire [                            15:0] op_row,
    input  wire [                            15:0] op_col,
    input  wire [                             1:0] op_wslot,
    input  wire                                    op_first,
    input  wire                                    op_write,
    input  wire [                `VMD_SHIFT_W-1:0] op_shift,
    input  wire [                  `VMD_ANT_W-1:0] op_antennas,
    input  wire [                             2:0] op_span_log,
    input  wire [                           127:0] op_ainv,
    input  wire [                            31:0] op_x,
    // Aq column writes
    input  wire                                    aq_valid,
    input  wire [                             1:0] aq_wslot,
    input  wire [                             3:0] aq_col,
    input  wire [                           127:0] aq_data,
    // Sample bus, one word from each half beat
    input  wire                                    y_load_lo,
    input  wire                                    y_load_hi,
    input  wire                                    y_commit,
    input  wire [                            31:0] y_lo,
    input  wire [                            31:0] y_hi,
    // H row bus
    input  wire                                    row_valid,
    input  wire                                    row_hreg,
    input  wire [                             5:0] row_index,
    input  wire [                           511:0] row_data,
    // Lane products, {imag, real} per lane
    output wire [`VMD_LANES*2*(2*`VMD_IQ_W+1)-1:0] lane_sum
);

  localparam PROD_W = 2 * `VMD_IQ_W + 1;
  localparam ACC_W = PROD_W + 5;
  localparam IQ = `VMD_IQ_W;
  localparam [5:0] INDEX = PE_INDEX;

  // H registers, loaded one row per cycle. Row r also fills every PE whose
  // index matches r in the bits up to r's leading one, so each copy of S
  // PEs ends up with its own rows as long as rows arrive in ascending order.
  reg [511:0] h0_reg;
  reg [511:0] h1_reg;

  wire [5:0] row_span = row_index | (row_index >> 1) | (row_index >> 2) | (row_index >> 3) |
      (row_index >> 4) | (row_index >> 5);

  always @(posedge clk) begin
    if (row_valid && ((INDEX & row_span) == row_index)) begin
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
  reg        commit_reg;

  always @(posedge clk) begin
    if (y_load_lo) begin
      y_load_reg <= y_lo;
    end else if (y_load_hi) begin
      y_load_reg <= y_hi;
    end
    if (commit_reg) begin
      y_use_reg <= y_load_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_reg <= 1'b0;
    end else begin
      commit_reg <= y_commit;
    end
  end

  // Op decode at the read cycle; Gram passes use the first copy only
  wire [511:0] h_sel = op_hreg ? h1_reg : h0_reg;
  wire [5:0] copy_mask = ~(6'h3F << op_span_log);
  wire [6:0] copy_antenna = {1'b0, INDEX & copy_mask};
  wire is_re = (op_type == `VMD_PASS_RE);
  wire is_filter = (op_type == `VMD_PASS_FILTER);
  wire is_mf = (op_type == `VMD_PASS_MF);
  wire is_iter = (op_type == `VMD_PASS_ITER);
  wire w_operand = is_re || is_iter;
  wire aq_write = aq_valid && (aq_col == INDEX[3:0]);
  wire active = (copy_antenna < op_antennas);

  // Filter control, one entry per stage after the read cycle
  reg [2:0] fvalid_reg;
  reg [2:0] ffirst_reg;
  reg [3:0] fwrite_reg;
  reg [7:0] fslot_reg;
  reg [4*`VMD_SHIFT_W-1:0] fshift_reg;
  reg [1:0] conj_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fvalid_reg <= 3'd0;
      fwrite_reg <= 4'd0;
    end else begin
      fvalid_reg <= {fvalid_reg[1:0], op_valid && is_filter};
      fwrite_reg <= {fwrite_reg[2:0], op_valid && is_filter && op_write};
    end
  end

  always @(posedge clk) begin
    ffirst_reg <= {ffirst_reg[1:0], op_first};
    fslot_reg  <= {fslot_reg[5:0], op_wslot};
    fshift_reg <= {fshift_reg[3*`VMD_SHIFT_W-1:0], op_shift};
    conj_reg   <= {conj_reg[0], !w_operand};
  end

  wire [`VMD_SHIFT_W-1:0] acc_shift = fshift_reg[2*`VMD_SHIFT_W+:`VMD_SHIFT_W];
  wire [`VMD_SHIFT_W-1:0] w_shift = fshift_reg[3*`VMD_SHIFT_W+:`VMD_SHIFT_W];
  wire [ACC_W-1:0] round_bias = (acc_shift == {`VMD_SHIFT_W{1'b0}}) ? {ACC_W{1'b0}} :
      ({{(ACC_W - 1) {1'b0}}, 1'b1} << (acc_shift - 1'b1));

  genvar lane;
  generate
    for (lane = 0; lane < `VMD_LANES; lane = lane + 1) begin : g_lane
      reg  [  127:0] w_reg;
      reg  [   31:0] a_reg;
      reg  [   31:0] b_reg;
      reg  [ 2*IQ-1:0] rr_reg;
      reg  [ 2*IQ-1:0] ii_reg;
      reg  [ 2*IQ-1:0] ri_reg;
      reg  [ 2*IQ-1:0] ir_reg;
      reg  [PROD_W-1:0] sum_re_reg;
      reg  [PROD_W-1:0] sum_im_reg;
      reg  [ ACC_W-1:0] acc_re_reg;
      reg  [ ACC_W-1:0] acc_im_reg;

      wire [3:0] row = op_row[4*lane+:4];
      wire [3:0] col = op_col[4*lane+:4];
      wire [31:0] h_row_entry = h_sel[32*row+:32];
      wire [31:0] h_col_entry = h_sel[32*col+:32];
      wire [31:0] w_entry = w_reg[32*op_wslot+:32];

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

      // Combine into a complex product, conjugating a for Gram, FILTER and MF
      wire [PROD_W-1:0] rr = {rr_reg[2*IQ-1], rr_reg};
      wire [PROD_W-1:0] ii = {ii_reg[2*IQ-1], ii_reg};
      wire [PROD_W-1:0] ri = {ri_reg[2*IQ-1], ri_reg};
      wire [PROD_W-1:0] ir = {ir_reg[2*IQ-1], ir_reg};

      always @(posedge clk) begin
        if (conj_reg[1]) begin
          sum_re_reg <= rr + ii;
          sum_im_reg <= ri - ir;
        end else begin
          sum_re_reg <= rr - ii;
          sum_im_reg <= ri + ir;
        end
      end

      assign lane_sum[2*PROD_W*lane+:PROD_W] = sum_re_reg;
      assign lane_sum[2*PROD_W*lane+PROD_W+:PROD_W] = sum_im_reg;

      // Accumulate filter products; the first term carries the rounding bias
      wire [ACC_W-1:0] ext_re = {{(ACC_W - PROD_W) {sum_re_reg[PROD_W-1]}}, sum_re_reg};
      wire [ACC_W-1:0] ext_im = {{(ACC_W - PROD_W) {sum_im_reg[PROD_W-1]}}, sum_im_reg};

      always @(posedge clk) begin
        if (fvalid_reg[2]) begin
          acc_re_reg <= (ffirst_reg[2] ? round_bias : acc_re_reg) + ext_re;
          acc_im_reg <= (ffirst_reg[2] ? round_bias : acc_im_reg) + ext_im;
        end
      end

      // Requantize into the W slot
      wire [ACC_W-1:0] shift_re = $signed(acc_re_reg) >>> w_shift;
      wire [ACC_W-1:0] shift_im = $signed(acc_im_reg) >>> w_shift;
      wire [IQ-1:0] w_re = saturate(shift_re);
      wire [IQ-1:0] w_im = saturate(shift_im);
      wire [1:0] w_slot = fslot_reg[6+:2];

      // A filter and an Aq write never meet on one slot
      always @(posedge clk) begin
        if (fwrite_reg[3]) begin
          w_reg[32*w_slot+:32] <= {w_im, w_re};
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
