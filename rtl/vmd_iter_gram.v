// Iterative Gram buffer and Aq writer

`include "vmd_defs.vh"

module vmd_iter_gram (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        flush,
    // Item start
    input  wire                                        start,
    input  wire [                   `VMD_SIGMA2_W-1:0] start_sigma2,
    input  wire [                    `VMD_LAYER_W-1:0] start_layers,
    input  wire [                                 1:0] start_wslot,
    output wire                                        busy,
    // Gram entries of iterative items
    input  wire                                        gram_valid,
    input  wire [                                 7:0] gram_index,
    input  wire [                                 3:0] gram_mask,
    input  wire [                 4*2*`VMD_GRAM_W-1:0] gram_data,
    input  wire                                        gram_last,
    // Diagonal and shift in the cycle of diag_valid, dmax one cycle later
    output reg                                         diag_valid,
    output wire [`VMD_MAX_LAYERS*`VMD_ITER_DIAG_W-1:0] diag,
    output reg  [                `VMD_ITER_DIAG_W-1:0] dmax,
    output reg  [                                 6:0] shift,
    output reg                                         dmax_zero,
    // Aq columns into a W slot
    output reg                                         aq_valid,
    output reg  [                                 1:0] aq_wslot,
    output reg  [                                 3:0] aq_col,
    output reg  [     `VMD_MAX_LAYERS*`VMD_CPLX_W-1:0] aq_data,
    output reg                                         aq_done
);

  localparam DIAG_W = `VMD_ITER_DIAG_W;
  localparam ENTRIES = `VMD_MAX_LAYERS * (`VMD_MAX_LAYERS + 1) / 2;
  localparam ENTRY_W = 2 * `VMD_GRAM_W;
  localparam ROUND_W = DIAG_W + 1;
  localparam SHIFTED_W = ROUND_W + 15;
  localparam N = `VMD_MAX_LAYERS;

  // Item state
  reg busy_reg;
  reg [`VMD_SIGMA2_W-1:0] sigma2_reg;
  reg [`VMD_LAYER_W-1:0] layers_reg;
  reg [1:0] wslot_reg;

  // Lower triangle, exact
  wire [ENTRIES*ENTRY_W-1:0] entry_flat;
  reg [DIAG_W-1:0] diag_reg[0:N-1];

  // Register the beat
  reg beat_valid_reg;
  reg beat_last_reg;
  reg [7:0] beat_index_reg;
  reg [3:0] beat_mask_reg;
  reg [4*ENTRY_W-1:0] beat_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= 1'b0;
      beat_last_reg  <= 1'b0;
    end else begin
      beat_valid_reg <= gram_valid;
      beat_last_reg  <= gram_valid && gram_last;
    end
  end

  always @(posedge clk) begin
    beat_index_reg <= gram_index;
    beat_mask_reg  <= gram_mask;
    beat_data_reg  <= gram_data;
  end

  // Store the entries of the beat
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam [7:0] INDEX = e;
      reg [ENTRY_W-1:0] entry_reg;

      always @(posedge clk) begin
        if (beat_valid_reg && beat_mask_reg[0] && (beat_index_reg == INDEX)) begin
          entry_reg <= beat_data_reg[0+:ENTRY_W];
        end else if (beat_valid_reg && beat_mask_reg[1] && (beat_index_reg + 8'd1 == INDEX)) begin
          entry_reg <= beat_data_reg[ENTRY_W+:ENTRY_W];
        end else if (beat_valid_reg && beat_mask_reg[2] && (beat_index_reg + 8'd2 == INDEX)) begin
          entry_reg <= beat_data_reg[2*ENTRY_W+:ENTRY_W];
        end else if (beat_valid_reg && beat_mask_reg[3] && (beat_index_reg + 8'd3 == INDEX)) begin
          entry_reg <= beat_data_reg[3*ENTRY_W+:ENTRY_W];
        end
      end

      assign entry_flat[e*ENTRY_W+:ENTRY_W] = entry_reg;
    end
  endgenerate

  // Add sigma^2 to the diagonal entries of the beat
  reg [3:0] lane_diag_reg;
  reg [4*DIAG_W-1:0] lane_value_reg;
  reg lanes_valid_reg;
  reg lanes_last_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      wire [7:0] index = beat_index_reg + lane;
      wire [`VMD_GRAM_W-1:0] real_part = beat_data_reg[lane*ENTRY_W+:`VMD_GRAM_W];
      wire is_diag = beat_valid_reg && beat_mask_reg[lane] && (layer_of(index) != 5'd31);

      always @(posedge clk) begin
        lane_diag_reg[lane] <= is_diag;
        lane_value_reg[lane*DIAG_W+:DIAG_W] <= {real_part[`VMD_GRAM_W-1], real_part} +
            {1'b0, sigma2_reg};
        if (is_diag) begin
          diag_reg[layer_of(index) [3:0]] <= {real_part[`VMD_GRAM_W-1], real_part} +
              {1'b0, sigma2_reg};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lanes_valid_reg <= 1'b0;
      lanes_last_reg  <= 1'b0;
    end else begin
      lanes_valid_reg <= beat_valid_reg;
      lanes_last_reg  <= beat_last_reg;
    end
  end

  // Track the largest diagonal entry and its bit length. The shift depends
  // only on the bit length, which settles a cycle before dmax; every stage
  // holds at most one 41-bit compare.
  reg [2*DIAG_W-1:0] pair_reg;
  reg [11:0] pair_length_reg;
  reg pair_valid_reg;
  reg pair_last_reg;
  reg pair_first_reg;
  reg [2*DIAG_W-1:0] running_reg;
  reg [5:0] running_length_reg;
  reg running_done_reg;

  wire [DIAG_W-1:0] lane0 = lane_diag_reg[0] ? lane_value_reg[0+:DIAG_W] : {DIAG_W{1'b0}};
  wire [DIAG_W-1:0] lane1 = lane_diag_reg[1] ? lane_value_reg[DIAG_W+:DIAG_W] : {DIAG_W{1'b0}};
  wire [DIAG_W-1:0] lane2 = lane_diag_reg[2] ? lane_value_reg[2*DIAG_W+:DIAG_W] : {DIAG_W{1'b0}};
  wire [DIAG_W-1:0] lane3 = lane_diag_reg[3] ? lane_value_reg[3*DIAG_W+:DIAG_W] : {DIAG_W{1'b0}};
  wire [DIAG_W-1:0] pair0 = pair_reg[0+:DIAG_W];
  wire [DIAG_W-1:0] pair1 = pair_reg[DIAG_W+:DIAG_W];
  wire [DIAG_W-1:0] running0 = running_reg[0+:DIAG_W];
  wire [DIAG_W-1:0] running1 = running_reg[DIAG_W+:DIAG_W];
  wire [5:0] pair_length = longer(pair_length_reg[5:0], pair_length_reg[11:6]);
  wire [5:0] item_length = pair_first_reg ? pair_length : longer(running_length_reg, pair_length);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_valid_reg   <= 1'b0;
      pair_last_reg    <= 1'b0;
      pair_first_reg   <= 1'b1;
      running_done_reg <= 1'b0;
      diag_valid       <= 1'b0;
    end else begin
      pair_valid_reg <= lanes_valid_reg;
      pair_last_reg  <= lanes_valid_reg && lanes_last_reg;
      if (pair_valid_reg) begin
        pair_first_reg <= pair_last_reg;
      end
      running_done_reg <= pair_last_reg;
      diag_valid       <= pair_last_reg;
    end
  end

  always @(posedge clk) begin
    pair_reg <= {larger(lane2, lane3), larger(lane0, lane1)};
    pair_length_reg <= {
      longer(bit_length(lane2), bit_length(lane3)), longer(bit_length(lane0), bit_length(lane1))
    };
    if (pair_valid_reg) begin
      running_reg <= pair_first_reg ? pair_reg : {larger(running1, pair1), larger(running0, pair0)};
      running_length_reg <= item_length;
    end
    if (pair_last_reg) begin
      shift <= {1'b0, item_length} - 7'd15;
      dmax_zero <= item_length == 6'd0;
    end
    if (running_done_reg) begin
      dmax <= larger(running0, running1);
    end
  end

  genvar layer;
  generate
    for (layer = 0; layer < N; layer = layer + 1) begin : g_diag
      assign diag[layer*DIAG_W+:DIAG_W] = diag_reg[layer];
    end
  endgenerate

  // Walk the 16 columns once the shift is known
  reg column_active_reg;
  reg [3:0] column_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      column_active_reg <= 1'b0;
      column_reg        <= 4'd0;
    end else if (diag_valid) begin
      column_active_reg <= 1'b1;
      column_reg        <= 4'd0;
    end else if (column_active_reg) begin
      column_active_reg <= column_reg != 4'd15;
      column_reg        <= column_reg + 4'd1;
    end
  end

  // Select column k, mirroring the upper triangle
  reg select_valid_reg;
  reg [3:0] select_col_reg;
  reg [N*2*ROUND_W-1:0] select_reg;
  reg [N-1:0] select_conj_reg;

  genvar row;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_select
      reg [ENTRY_W-1:0] pick;
      integer k;

      always @(*) begin
        pick = {ENTRY_W{1'b0}};
        for (k = 0; k < N; k = k + 1) begin
          if (column_reg == k[3:0]) begin
            if (row > k) begin
              pick = entry_flat[(row*(row+1)/2+k)*ENTRY_W+:ENTRY_W];
            end else if (row < k) begin
              pick = {
                ~entry_flat[(k*(k+1)/2+row)*ENTRY_W+`VMD_GRAM_W+:`VMD_GRAM_W],
                entry_flat[(k*(k+1)/2+row)*ENTRY_W+:`VMD_GRAM_W]
              };
            end
          end
        end
      end

      wire in_range = (row < layers_reg) && ({1'b0, column_reg} < layers_reg);
      wire [`VMD_GRAM_W-1:0] pick_re = pick[`VMD_GRAM_W-1:0];
      wire [`VMD_GRAM_W-1:0] pick_im = pick[ENTRY_W-1:`VMD_GRAM_W];

      // The upper triangle takes ~im here and adds the 1 of -im with the bias
      /* verilator lint_off CMPCONST */
      wire upper = row < column_reg;
      /* verilator lint_on CMPCONST */

      always @(posedge clk) begin
        select_conj_reg[row] <= in_range && upper;
        if (!in_range) begin
          select_reg[row*2*ROUND_W+:2*ROUND_W] <= {2 * ROUND_W{1'b0}};
        end else if (column_reg == row) begin
          select_reg[row*2*ROUND_W+:2*ROUND_W] <= {{ROUND_W{1'b0}}, 1'b0, diag_reg[row]};
        end else begin
          select_reg[row*2*ROUND_W+:2*ROUND_W] <= {
            {2{pick_im[`VMD_GRAM_W-1]}}, pick_im, {2{pick_re[`VMD_GRAM_W-1]}}, pick_re
          };
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      select_valid_reg <= 1'b0;
    end else begin
      select_valid_reg <= column_active_reg;
    end
    select_col_reg <= column_reg;
  end

  // Round to 16 bits: bias, shift, saturate
  wire shift_right = !shift[6] && (shift != 7'd0);
  wire [5:0] right_amount = shift[5:0];
  wire [5:0] left_amount = 6'd0 - shift[5:0];
  wire [ROUND_W-1:0] bias = shift_right ? ({{(ROUND_W - 1) {1'b0}}, 1'b1} << (right_amount - 1)) :
      {ROUND_W{1'b0}};

  reg bias_valid_reg;
  reg [3:0] bias_col_reg;
  reg [N*2*ROUND_W-1:0] biased_reg;
  reg shifted_valid_reg;
  reg [3:0] shifted_col_reg;
  reg [N*2*SHIFTED_W-1:0] shifted_reg;

  genvar part;
  generate
    for (part = 0; part < 2 * N; part = part + 1) begin : g_round
      wire [ROUND_W-1:0] value = select_reg[part*ROUND_W+:ROUND_W];
      wire [ROUND_W-1:0] biased = biased_reg[part*ROUND_W+:ROUND_W];
      wire [SHIFTED_W-1:0] widened = {{15{biased[ROUND_W-1]}}, biased};
      wire carry = (part % 2 == 1) && select_conj_reg[part/2];

      always @(posedge clk) begin
        biased_reg[part*ROUND_W+:ROUND_W] <= value + bias + {{(ROUND_W - 1) {1'b0}}, carry};
        shifted_reg[part*SHIFTED_W+:SHIFTED_W] <= shift_right ? ($signed(
            widened
        ) >>> right_amount) : ($signed(
            widened
        ) <<< left_amount);
      end

      always @(posedge clk) begin
        aq_data[part*`VMD_IQ_W+:`VMD_IQ_W] <= saturate(shifted_reg[part*SHIFTED_W+:SHIFTED_W]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      bias_valid_reg    <= 1'b0;
      shifted_valid_reg <= 1'b0;
      aq_valid          <= 1'b0;
      aq_done           <= 1'b0;
    end else begin
      bias_valid_reg    <= select_valid_reg;
      shifted_valid_reg <= bias_valid_reg;
      aq_valid          <= shifted_valid_reg;
      aq_done           <= shifted_valid_reg && (shifted_col_reg == 4'd15);
    end
  end

  always @(posedge clk) begin
    bias_col_reg    <= select_col_reg;
    shifted_col_reg <= bias_col_reg;
    aq_col          <= shifted_col_reg;
    aq_wslot        <= wslot_reg;
  end

  // Hold the item until its last column has left
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
    end else if (aq_done) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      sigma2_reg <= start_sigma2;
      layers_reg <= start_layers;
      wslot_reg  <= start_wslot;
    end
  end

  assign busy = busy_reg;

  // Larger of two nonnegative values
  function [DIAG_W-1:0] larger;
    input [DIAG_W-1:0] a;
    input [DIAG_W-1:0] b;
    begin
      larger = (a > b) ? a : b;
    end
  endfunction

  // Layer of a diagonal lower-triangle index, 31 elsewhere
  function [4:0] layer_of;
    input [7:0] index;
    integer l;
    integer position;
    begin
      layer_of = 5'd31;
      for (l = 0; l < N; l = l + 1) begin
        position = l * (l + 3) / 2;
        if ({24'd0, index} == position) begin
          layer_of = l[4:0];
        end
      end
    end
  endfunction

  // Longer of two bit lengths
  function [5:0] longer;
    input [5:0] a;
    input [5:0] b;
    begin
      longer = (a > b) ? a : b;
    end
  endfunction

  function [5:0] bit_length;
    input [DIAG_W-1:0] value;
    integer b;
    begin
      bit_length = 6'd0;
      for (b = 0; b < DIAG_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[5:0] + 6'd1;
        end
      end
    end
  endfunction

  // Saturate to a 16-bit component
  function [`VMD_IQ_W-1:0] saturate;
    input [SHIFTED_W-1:0] value;
    begin
      if (!value[SHIFTED_W-1] && (value[SHIFTED_W-2:`VMD_IQ_W-1] != 0)) begin
        saturate = {1'b0, {(`VMD_IQ_W - 1) {1'b1}}};
      end else if (value[SHIFTED_W-1] && (value[SHIFTED_W-2:`VMD_IQ_W-1] != {(SHIFTED_W - `VMD_IQ_W) {1'b1}})) begin
        saturate = {1'b1, {(`VMD_IQ_W - 1) {1'b0}}};
      end else begin
        saturate = value[`VMD_IQ_W-1:0];
      end
    end
  endfunction

endmodule
