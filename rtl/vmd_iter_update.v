// Iterative group update and state

`include "vmd_defs.vh"

module vmd_iter_update (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       flush,
    // Exact sums of MF and ITER passes
    input  wire [                 `VMD_EST_PORTS-1:0] sum_valid,
    input  wire                                       sum_iter,
    input  wire [                `VMD_ITER_CTX_W-1:0] sum_ctx,
    input  wire [       `VMD_EST_PORTS*`VMD_RE_W-1:0] sum_re,
    input  wire [               `VMD_EST_PORTS*4-1:0] sum_layer,
    input  wire [    `VMD_EST_PORTS*2*`VMD_SUM_W-1:0] sum_data,
    input  wire                                       sum_last,
    // Group contexts
    input  wire [                  `VMD_ITER_CTX-1:0] ctx_first,
    input  wire [                  `VMD_ITER_CTX-1:0] ctx_final,
    input  wire [                  `VMD_ITER_CTX-1:0] ctx_current,
    input  wire [                  `VMD_ITER_CTX-1:0] ctx_pivot,
    input  wire [     `VMD_ITER_CTX*`VMD_LAYER_W-1:0] ctx_layers,
    input  wire [                `VMD_ITER_CTX*7-1:0] ctx_shift,
    input  wire [`VMD_ITER_CTX*`VMD_ITER_GAMMA_W-1:0] ctx_gamma,
    input  wire [ `VMD_ITER_CTX*16*`VMD_ITER_A_W-1:0] ctx_a,
    input  wire [ `VMD_ITER_CTX*16*`VMD_ITER_N_W-1:0] ctx_n,
    // Operand reads of the ITER pass
    input  wire                                       x_rd_valid,
    input  wire [                `VMD_ITER_CTX_W-1:0] x_rd_ctx,
    input  wire [                      `VMD_RE_W-1:0] x_rd_re,
    output reg  [                              511:0] x_rd_data,
    // Operand of the next pass complete for any pass accepted from the next cycle
    output wire                                       next_valid,
    output wire [                `VMD_ITER_CTX_W-1:0] next_ctx,
    output wire                                       next_iter,
    // Last result of a pass, in the cycle it is written
    output wire                                       done_valid,
    output wire [                `VMD_ITER_CTX_W-1:0] done_ctx,
    output wire                                       done_final,
    // Final estimates
    output reg  [                 `VMD_EST_PORTS-1:0] est_valid,
    output reg  [       `VMD_EST_PORTS*`VMD_RE_W-1:0] est_re,
    output reg  [               `VMD_EST_PORTS*4-1:0] est_layer,
    output reg  [     `VMD_EST_PORTS*`VMD_CPLX_W-1:0] est_data,
    output reg                                        est_last
);

  localparam PORTS = `VMD_EST_PORTS;
  localparam X_W = `VMD_CPLX_W;
  localparam Y_W = 2 * `VMD_ITER_Y_W;
  localparam SUM_W = 2 * `VMD_SUM_W;
  localparam Y_STAGE = 3;
  localparam X_STAGE = 11;
  localparam NEXT_STAGE = X_STAGE + 2 - `VMD_X_RD_MIN;
  localparam ROW_W = `VMD_ITER_CTX_W + `VMD_RE_W;

  // Read Y, X_k and X_(k-1) of the beat's RE. Every store row is addressed
  // by context and RE, with the RE in the low bits.
  wire [`VMD_RE_W-1:0] beat_re = sum_re[`VMD_RE_W-1:0];
  wire beat_current = ctx_current[sum_ctx];
  wire [ROW_W-1:0] beat_row = {sum_ctx, beat_re};
  wire beat_read = (|sum_valid) && sum_iter;

  wire [16*X_W-1:0] even_row;
  wire [16*X_W-1:0] odd_row;
  wire [16*Y_W-1:0] y_row;
  wire [16*X_W-1:0] operand_row;
  reg current_odd_reg;
  reg [PORTS*SUM_W-1:0] sum_reg;

  always @(posedge clk) begin
    current_odd_reg <= beat_current;
    sum_reg         <= sum_data;
  end

  wire [16*X_W-1:0] current_row = current_odd_reg ? odd_row : even_row;
  wire [16*X_W-1:0] previous_row = current_odd_reg ? even_row : odd_row;

  // Register the beat and its context's values
  reg [PORTS-1:0] beat_valid_reg;
  reg beat_iter_reg;
  reg beat_first_reg;
  reg beat_final_reg;
  reg beat_last_reg;
  reg beat_write_buf_reg;
  reg beat_pivot_reg;
  reg [`VMD_ITER_CTX_W-1:0] beat_ctx_reg;
  reg [`VMD_LAYER_W-1:0] beat_layers_reg;
  reg [PORTS*`VMD_RE_W-1:0] beat_re_reg;
  reg [PORTS*4-1:0] beat_layer_reg;
  reg [6:0] beat_shift_reg;
  reg [`VMD_ITER_GAMMA_W-1:0] beat_gamma_reg;
  reg [PORTS*`VMD_ITER_A_W-1:0] beat_a_reg;
  reg [PORTS*`VMD_ITER_N_W-1:0] beat_n_reg;
  integer port;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= {PORTS{1'b0}};
    end else begin
      beat_valid_reg <= sum_valid;
    end
  end

  // Select the context's step sizes first, then each port's layer, so every
  // select is aligned to its own width
  localparam A_ROW_W = 16 * `VMD_ITER_A_W;
  localparam N_ROW_W = 16 * `VMD_ITER_N_W;
  wire [A_ROW_W-1:0] sum_a_row = ctx_a[sum_ctx*A_ROW_W+:A_ROW_W];
  wire [N_ROW_W-1:0] sum_n_row = ctx_n[sum_ctx*N_ROW_W+:N_ROW_W];

  always @(posedge clk) begin
    beat_iter_reg      <= sum_iter;
    beat_first_reg     <= ctx_first[sum_ctx];
    beat_final_reg     <= sum_iter && ctx_final[sum_ctx];
    beat_last_reg      <= sum_last;
    beat_write_buf_reg <= sum_iter ? !beat_current : beat_current;
    beat_pivot_reg     <= ctx_pivot[sum_ctx];
    beat_ctx_reg       <= sum_ctx;
    beat_layers_reg    <= ctx_layers[sum_ctx*`VMD_LAYER_W+:`VMD_LAYER_W];
    beat_re_reg        <= sum_re;
    beat_layer_reg     <= sum_layer;
    beat_shift_reg     <= ctx_shift[sum_ctx*7+:7];
    beat_gamma_reg     <= ctx_gamma[sum_ctx*`VMD_ITER_GAMMA_W+:`VMD_ITER_GAMMA_W];
    for (port = 0; port < PORTS; port = port + 1) begin
      beat_a_reg[port*`VMD_ITER_A_W+:`VMD_ITER_A_W] <=
          sum_a_row[sum_layer[port*4+:4]*`VMD_ITER_A_W+:`VMD_ITER_A_W];
      beat_n_reg[port*`VMD_ITER_N_W+:`VMD_ITER_N_W] <=
          sum_n_row[sum_layer[port*4+:4]*`VMD_ITER_N_W+:`VMD_ITER_N_W];
    end
  end

  // Lanes
  wire [PORTS*Y_W-1:0] lane_y;
  wire [PORTS*X_W-1:0] lane_x;

  genvar lane;
  generate
    for (lane = 0; lane < PORTS; lane = lane + 1) begin : g_lane
      vmd_iter_lane u_lane (
          .clk        (clk),
          .in_sum     (sum_reg[lane*SUM_W+:SUM_W]),
          .in_y       (y_row[lane*Y_W+:Y_W]),
          .in_current (current_row[lane*X_W+:X_W]),
          .in_previous(previous_row[lane*X_W+:X_W]),
          .in_iter    (beat_iter_reg),
          .in_first   (beat_first_reg),
          .in_shift   (beat_shift_reg),
          .in_a       (beat_a_reg[lane*`VMD_ITER_A_W+:`VMD_ITER_A_W]),
          .in_n       (beat_n_reg[lane*`VMD_ITER_N_W+:`VMD_ITER_N_W]),
          .in_gamma   (beat_gamma_reg),
          .y_value    (lane_y[lane*Y_W+:Y_W]),
          .x_value    (lane_x[lane*X_W+:X_W])
      );
    end
  endgenerate

  // Carry the beat's controls to the writes
  localparam CTL_W = PORTS + 4 + 1 + `VMD_ITER_CTX_W + `VMD_LAYER_W + PORTS * (`VMD_RE_W + 4);
  wire [CTL_W-1:0] beat_ctl = {
    beat_valid_reg,
    beat_iter_reg,
    beat_final_reg,
    beat_last_reg,
    beat_write_buf_reg,
    beat_pivot_reg,
    beat_ctx_reg,
    beat_layers_reg,
    beat_re_reg,
    beat_layer_reg
  };
  wire [CTL_W-1:0] y_ctl;
  wire [CTL_W-1:0] x_ctl;

  vmd_array_pipe #(
      .WIDTH(CTL_W),
      .DEPTH(Y_STAGE)
  ) u_y_ctl (
      .clk     (clk),
      .rst_n   (rst_n && !flush),
      .in_data (beat_ctl),
      .out_data(y_ctl)
  );

  vmd_array_pipe #(
      .WIDTH(CTL_W),
      .DEPTH(X_STAGE - Y_STAGE)
  ) u_x_ctl (
      .clk     (clk),
      .rst_n   (rst_n && !flush),
      .in_data (y_ctl),
      .out_data(x_ctl)
  );

  wire [PORTS-1:0] y_valid = y_ctl[CTL_W-1-:PORTS] & {PORTS{!y_ctl[CTL_W-PORTS-1]}};
  wire [`VMD_ITER_CTX_W-1:0] y_ctx = y_ctl[CTL_W-PORTS-6-:`VMD_ITER_CTX_W];
  wire [PORTS*`VMD_RE_W-1:0] y_re = y_ctl[PORTS*4+:PORTS*`VMD_RE_W];
  wire [PORTS*4-1:0] y_layer = y_ctl[PORTS*4-1:0];

  wire [PORTS-1:0] x_valid = x_ctl[CTL_W-1-:PORTS];
  wire x_final = x_ctl[CTL_W-PORTS-2];
  wire x_last = x_ctl[CTL_W-PORTS-3];
  wire x_buf = x_ctl[CTL_W-PORTS-4];
  wire x_pivot = x_ctl[CTL_W-PORTS-5];
  wire [`VMD_ITER_CTX_W-1:0] x_ctx = x_ctl[CTL_W-PORTS-6-:`VMD_ITER_CTX_W];
  wire [`VMD_LAYER_W-1:0] x_layers = x_ctl[PORTS*(`VMD_RE_W+4)+:`VMD_LAYER_W];
  wire [PORTS*`VMD_RE_W-1:0] x_re = x_ctl[PORTS*4+:PORTS*`VMD_RE_W];
  wire [PORTS*4-1:0] x_layer = x_ctl[PORTS*4-1:0];

  // Y, written by MF sums
  wire [3:0] y_column_valid;
  wire [4*`VMD_RE_W-1:0] y_column_re;
  wire [4*4*Y_W-1:0] y_column_data;
  wire [4*ROW_W-1:0] y_column_row;

  vmd_iter_route #(
      .ENTRY_W(Y_W)
  ) u_y_route (
      .in_valid    (y_valid),
      .in_re       (y_re),
      .in_layer    (y_layer),
      .in_data     (lane_y),
      .column_valid(y_column_valid),
      .column_re   (y_column_re),
      .column_data (y_column_data)
  );

  vmd_iter_rows #(
      .ENTRY_W(Y_W),
      .ADDR_W (ROW_W)
  ) u_y (
      .clk    (clk),
      .wr_en  (y_column_valid),
      .wr_addr(y_column_row),
      .wr_data(y_column_data),
      .rd_en  (beat_read),
      .rd_addr(beat_row),
      .rd_data(y_row)
  );

  // X, written by MF sums and every ITER sum but the final pass's. The update
  // reads both buffers of an RE in one cycle and the array reads a third row,
  // so each buffer has its own store for the update and the array has a copy
  // of both.
  wire [3:0] x_column_valid;
  wire [4*`VMD_RE_W-1:0] x_column_re;
  wire [4*4*X_W-1:0] x_column_data;
  wire [4*ROW_W-1:0] x_column_row;
  wire [4*(ROW_W+1)-1:0] x_column_operand_row;
  wire [3:0] x_column_write = x_column_valid & {4{!x_final}};

  vmd_iter_route #(
      .ENTRY_W(X_W)
  ) u_x_route (
      .in_valid    (x_valid),
      .in_re       (x_re),
      .in_layer    (x_layer),
      .in_data     (lane_x),
      .column_valid(x_column_valid),
      .column_re   (x_column_re),
      .column_data (x_column_data)
  );

  genvar column;
  generate
    for (column = 0; column < 4; column = column + 1) begin : g_column
      assign y_column_row[column*ROW_W+:ROW_W] = {y_ctx, y_column_re[column*`VMD_RE_W+:`VMD_RE_W]};
      assign x_column_row[column*ROW_W+:ROW_W] = {x_ctx, x_column_re[column*`VMD_RE_W+:`VMD_RE_W]};
      assign x_column_operand_row[column*(ROW_W+1)+:ROW_W+1] = {
        x_buf, x_column_row[column*ROW_W+:ROW_W]
      };
    end
  endgenerate

  vmd_iter_rows #(
      .ENTRY_W(X_W),
      .ADDR_W (ROW_W)
  ) u_x_even (
      .clk    (clk),
      .wr_en  (x_column_write & {4{!x_buf}}),
      .wr_addr(x_column_row),
      .wr_data(x_column_data),
      .rd_en  (beat_read),
      .rd_addr(beat_row),
      .rd_data(even_row)
  );

  vmd_iter_rows #(
      .ENTRY_W(X_W),
      .ADDR_W (ROW_W)
  ) u_x_odd (
      .clk    (clk),
      .wr_en  (x_column_write & {4{x_buf}}),
      .wr_addr(x_column_row),
      .wr_data(x_column_data),
      .rd_en  (beat_read),
      .rd_addr(beat_row),
      .rd_data(odd_row)
  );

  vmd_iter_rows #(
      .ENTRY_W(X_W),
      .ADDR_W (ROW_W + 1)
  ) u_x_operand (
      .clk    (clk),
      .wr_en  (x_column_write),
      .wr_addr(x_column_operand_row),
      .wr_data(x_column_data),
      .rd_en  (x_rd_valid),
      .rd_addr({ctx_current[x_rd_ctx], x_rd_ctx, x_rd_re}),
      .rd_data(operand_row)
  );

  // Final estimates, zero for a pivot-flagged item
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      est_valid <= {PORTS{1'b0}};
      est_last  <= 1'b0;
    end else begin
      for (port = 0; port < PORTS; port = port + 1) begin
        est_valid[port] <= x_valid[port] && x_final && ({1'b0, x_layer[port*4+:4]} < x_layers);
      end
      est_last <= x_valid[0] && x_final && x_last;
    end
  end

  assign done_valid = x_valid[0] && x_last;
  assign done_ctx   = x_ctx;
  assign done_final = x_final;

  // Announce the next operand before its last row is written. The array reads
  // an operand row VMD_X_RD_MIN cycles after accepting the pass at the
  // earliest, so a pass accepted after next_valid reads every row at least
  // two cycles after its write, and with the buffers already swapped.
  localparam NEXT_W = 3 + `VMD_ITER_CTX_W;
  wire [NEXT_W-1:0] next_ctl;

  vmd_array_pipe #(
      .WIDTH(NEXT_W),
      .DEPTH(NEXT_STAGE - 1)
  ) u_next_ctl (
      .clk     (clk),
      .rst_n   (rst_n && !flush),
      .in_data ({beat_valid_reg[0] && beat_last_reg, beat_iter_reg, beat_final_reg, beat_ctx_reg}),
      .out_data(next_ctl)
  );

  assign next_valid = next_ctl[NEXT_W-1] && !next_ctl[NEXT_W-3];
  assign next_iter  = next_ctl[NEXT_W-2];
  assign next_ctx   = next_ctl[`VMD_ITER_CTX_W-1:0];

  always @(posedge clk) begin
    est_re    <= x_re;
    est_layer <= x_layer;
    est_data  <= x_pivot ? {PORTS * X_W{1'b0}} : lane_x;
  end

  // Serve the array's operand reads, zero past the layer count
  reg x_rd_valid_reg;
  reg [`VMD_LAYER_W-1:0] x_rd_layers_reg;
  integer layer;

  always @(posedge clk) begin
    x_rd_valid_reg  <= x_rd_valid;
    x_rd_layers_reg <= ctx_layers[x_rd_ctx*`VMD_LAYER_W+:`VMD_LAYER_W];
    for (layer = 0; layer < 16; layer = layer + 1) begin
      if (x_rd_valid_reg) begin
        x_rd_data[layer*X_W+:X_W] <= (layer < x_rd_layers_reg) ?
            operand_row[layer*X_W+:X_W] : {X_W{1'b0}};
      end
    end
  end

endmodule
