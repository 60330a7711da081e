// MAC array

`include "vmd_defs.vh"

module vmd_mac_array #(
    parameter PE_COUNT = 64,
    parameter LAYER_INDEX_W = 4
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // Pass command
    input  wire                                    pass_valid,
    output wire                                    pass_ready,
    input  wire [                 `VMD_PASS_W-1:0] pass_type,
    input  wire [                 `VMD_SLOT_W-1:0] pass_slot,
    input  wire                                    pass_hreg,
    input  wire [                `VMD_LAYER_W-1:0] pass_layers,
    input  wire [                  `VMD_ANT_W-1:0] pass_antennas,
    input  wire                                    pass_ainv_buf,
    input  wire [                `VMD_SHIFT_W-1:0] pass_shift,
    output wire                                    pass_done_valid,
    output wire [                 `VMD_PASS_W-1:0] pass_done_type,
    output wire                                    pass_done_hreg,
    output wire [                             1:0] hreg_busy,
    // H rows from the conditioner
    input  wire                                    h_row_valid,
    input  wire                                    h_row_hreg,
    input  wire [                             5:0] h_row_index,
    input  wire [                           511:0] h_row_data,
    // A^-1 read port of the solver
    output wire                                    ainv_rd_valid,
    output wire                                    ainv_rd_buf,
    output wire [                             5:0] ainv_rd_index,
    input  wire [                           127:0] ainv_rd_data,
    // Data lane
    output wire                                    lane_pop,
    output wire [         `VMD_LANE_POP_TAG_W-1:0] lane_pop_tag,
    input  wire                                    lane_valid,
    input  wire [             `VMD_LANE_TAG_W-1:0] lane_tag,
    input  wire [                           511:0] lane_data,
    // Gram entries
    output reg                                     gram_valid,
    output reg  [                             7:0] gram_index,
    output reg  [                             3:0] gram_mask,
    output wire [             4*2*`VMD_GRAM_W-1:0] gram_data,
    output reg                                     gram_last,
    // Estimates
    output reg  [              `VMD_EST_PORTS-1:0] est_valid,
    output wire [    `VMD_EST_PORTS*`VMD_RE_W-1:0] est_re,
    output wire [`VMD_EST_PORTS*LAYER_INDEX_W-1:0] est_layer,
    output wire [  `VMD_EST_PORTS*`VMD_CPLX_W-1:0] est_data,
    output reg                                     est_last
);

  localparam BCAST_STAGES = 2;
  localparam GROUPS = (PE_COUNT + 15) / 16;
  localparam OCTETS = (PE_COUNT + 7) / 8;
  localparam LEVELS = $clog2(PE_COUNT);
  localparam COPIES = (PE_COUNT >= 16) ? PE_COUNT / 8 : 1;
  localparam PORT_COPIES = (COPIES > 4) ? 4 : COPIES;
  localparam PROD_W = 2 * `VMD_IQ_W + 1;
  localparam TREE_W = PROD_W + LEVELS;
  localparam ROUND_W = TREE_W + 1;
  localparam OP_READ_DELAY = `VMD_AINV_RD_LATENCY + BCAST_STAGES;
  localparam PE_DELAY = 3;
  localparam TAG_DELAY = OP_READ_DELAY + PE_DELAY + LEVELS;
  localparam OP_W = 1 + `VMD_PASS_W + 1 + 16 + 16 + 2 + 1 + 1 + `VMD_SHIFT_W + `VMD_ANT_W + 3;
  localparam TAG_W = 1 + `VMD_PASS_W + 4 + 8 + 1 + `VMD_RE_W + 2 + `VMD_SHIFT_W + 2 + 1;

  // Pass control
  wire                    op_valid;
  wire [ `VMD_PASS_W-1:0] op_type;
  wire                    op_hreg;
  wire [            15:0] op_row;
  wire [            15:0] op_col;
  wire [             1:0] op_wslot;
  wire                    op_first;
  wire                    op_write;
  wire [             3:0] op_lane_mask;
  wire [`VMD_SHIFT_W-1:0] op_shift;
  wire [  `VMD_ANT_W-1:0] op_antennas;
  wire [             2:0] op_span_log;
  wire [             1:0] op_copies_log;
  wire                    op_copy_high;
  wire                    op_group_last;
  wire [             7:0] op_gram_index;
  wire [   `VMD_RE_W-1:0] op_re;

  vmd_array_ctrl #(
      .PE_COUNT(PE_COUNT),
      .BCAST_STAGES(BCAST_STAGES),
      .FILTER_SHIFT_MAX(PROD_W + 4),
      .EST_SHIFT_MAX(TREE_W)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_type(pass_type),
      .pass_slot(pass_slot),
      .pass_hreg(pass_hreg),
      .pass_layers(pass_layers),
      .pass_antennas(pass_antennas),
      .pass_ainv_buf(pass_ainv_buf),
      .pass_shift(pass_shift),
      .pass_done_valid(pass_done_valid),
      .pass_done_type(pass_done_type),
      .pass_done_hreg(pass_done_hreg),
      .hreg_busy(hreg_busy),
      .ainv_rd_valid(ainv_rd_valid),
      .ainv_rd_buf(ainv_rd_buf),
      .ainv_rd_index(ainv_rd_index),
      .lane_pop(lane_pop),
      .lane_pop_tag(lane_pop_tag),
      .op_valid(op_valid),
      .op_type(op_type),
      .op_hreg(op_hreg),
      .op_row(op_row),
      .op_col(op_col),
      .op_wslot(op_wslot),
      .op_first(op_first),
      .op_write(op_write),
      .op_lane_mask(op_lane_mask),
      .op_shift(op_shift),
      .op_antennas(op_antennas),
      .op_span_log(op_span_log),
      .op_copies_log(op_copies_log),
      .op_copy_high(op_copy_high),
      .op_group_last(op_group_last),
      .op_gram_index(op_gram_index),
      .op_re(op_re)
  );

  // Align ops with the A^-1 entries they read
  wire [OP_W-1:0] op_aligned;

  vmd_array_pipe #(
      .WIDTH(OP_W),
      .DEPTH(`VMD_AINV_RD_LATENCY)
  ) u_op_align (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({
        op_valid,
        op_type,
        op_hreg,
        op_row,
        op_col,
        op_wslot,
        op_first,
        op_write,
        op_shift,
        op_antennas,
        op_span_log
      }),
      .out_data(op_aligned)
  );

  // Decode the lane tag into a load enable per PE octet and half beat
  wire [OCTETS-1:0] load_lo;
  wire [OCTETS-1:0] load_hi;
  wire lane_commit = lane_valid && lane_tag[`VMD_LT_COMMIT];

  genvar octet;
  generate
    for (octet = 0; octet < OCTETS; octet = octet + 1) begin : g_octet
      assign load_lo[octet] = lane_valid && lane_tag[`VMD_LT_LO_VALID] &&
          (lane_tag[`VMD_LT_LO_DEST] == octet);
      assign load_hi[octet] = lane_valid && lane_tag[`VMD_LT_HI_VALID] &&
          (lane_tag[`VMD_LT_HI_DEST] == octet);
    end
  endgenerate

  // Broadcast to the PE groups through two register stages
  localparam BUS_W = OP_W + 128 + 512 + 1 + 6 + 512;
  localparam BUS_ROW_INDEX = 512;
  localparam BUS_ROW_HREG = BUS_ROW_INDEX + 6;
  localparam BUS_LANE_DATA = BUS_ROW_HREG + 1;
  localparam BUS_AINV = BUS_LANE_DATA + 512;
  localparam VALID_W = 3 + 2 * OCTETS;

  reg [BUS_W-1:0] bus_root_reg;
  reg [GROUPS*BUS_W-1:0] bus_group_reg;

  wire [BUS_W-1:0] bus_in = {
    op_aligned, ainv_rd_data, lane_data, h_row_hreg, h_row_index, h_row_data
  };

  always @(posedge clk) begin
    bus_root_reg  <= bus_in;
    bus_group_reg <= {GROUPS{bus_root_reg}};
  end

  // Valid bits of the bus are reset
  reg [VALID_W-1:0] root_valid_reg;
  reg [GROUPS*VALID_W-1:0] group_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      root_valid_reg  <= {VALID_W{1'b0}};
      group_valid_reg <= {GROUPS * VALID_W{1'b0}};
    end else begin
      root_valid_reg  <= {op_aligned[OP_W-1], lane_commit, load_hi, load_lo, h_row_valid};
      group_valid_reg <= {GROUPS{root_valid_reg}};
    end
  end

  // PEs
  wire [PE_COUNT*`VMD_LANES*2*PROD_W-1:0] pe_sum;

  genvar pe;
  generate
    for (pe = 0; pe < PE_COUNT; pe = pe + 1) begin : g_pe
      localparam G = pe / 16;
      localparam W = pe % 8;
      wire [BUS_W-1:0] bus = bus_group_reg[G*BUS_W+:BUS_W];
      wire [VALID_W-1:0] valid = group_valid_reg[G*VALID_W+:VALID_W];
      wire [OP_W-1:0] op = bus[BUS_W-1-:OP_W];

      vmd_mac_pe #(
          .PE_INDEX(pe)
      ) u_pe (
          .clk(clk),
          .rst_n(rst_n),
          .op_valid(valid[VALID_W-1]),
          .op_type(op[OP_W-2-:`VMD_PASS_W]),
          .op_hreg(op[OP_W-2-`VMD_PASS_W]),
          .op_row(op[OP_W-3-`VMD_PASS_W-:16]),
          .op_col(op[OP_W-19-`VMD_PASS_W-:16]),
          .op_wslot(op[3+`VMD_SHIFT_W+`VMD_ANT_W+2+:2]),
          .op_first(op[3+`VMD_SHIFT_W+`VMD_ANT_W+1]),
          .op_write(op[3+`VMD_SHIFT_W+`VMD_ANT_W]),
          .op_shift(op[3+`VMD_ANT_W+:`VMD_SHIFT_W]),
          .op_antennas(op[3+:`VMD_ANT_W]),
          .op_span_log(op[2:0]),
          .op_ainv(bus[BUS_AINV+:128]),
          .y_load_lo(valid[1+pe/8]),
          .y_load_hi(valid[1+OCTETS+pe/8]),
          .y_commit(valid[VALID_W-2]),
          .y_lo(bus[BUS_LANE_DATA+32*W+:32]),
          .y_hi(bus[BUS_LANE_DATA+256+32*W+:32]),
          .row_valid(valid[0]),
          .row_hreg(bus[BUS_ROW_HREG]),
          .row_index(bus[BUS_ROW_INDEX+:6]),
          .row_data(bus[511:0]),
          .lane_sum(pe_sum[pe*`VMD_LANES*2*PROD_W+:`VMD_LANES*2*PROD_W])
      );
    end
  endgenerate

  // Copy split of the trees, aligned with the PE sums
  wire [2:0] tree_span_log;

  vmd_array_pipe #(
      .WIDTH(3),
      .DEPTH(OP_READ_DELAY + PE_DELAY)
  ) u_span_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(op_span_log),
      .out_data(tree_span_log)
  );

  // Adder trees, one per lane and component, each with a sum per copy
  wire [`VMD_LANES*2*COPIES*TREE_W-1:0] tree_sum;

  genvar tree, leaf;
  generate
    for (tree = 0; tree < 2 * `VMD_LANES; tree = tree + 1) begin : g_tree
      wire [PE_COUNT*PROD_W-1:0] leaves;

      for (leaf = 0; leaf < PE_COUNT; leaf = leaf + 1) begin : g_leaf
        assign leaves[leaf*PROD_W+:PROD_W] = pe_sum[(leaf*2*`VMD_LANES+tree)*PROD_W+:PROD_W];
      end

      vmd_adder_tree #(
          .COUNT(PE_COUNT),
          .IN_W (PROD_W)
      ) u_tree (
          .clk(clk),
          .rst_n(rst_n),
          .span_log(tree_span_log),
          .in_data(leaves),
          .sums(tree_sum[tree*COPIES*TREE_W+:COPIES*TREE_W])
      );
    end
  endgenerate

  // Output tags, aligned with the tree sums
  wire [TAG_W-1:0] tag;

  vmd_array_pipe #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DELAY)
  ) u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({
        op_valid,
        op_type,
        op_lane_mask,
        op_gram_index,
        op_group_last,
        op_re,
        op_wslot,
        op_shift,
        op_copies_log,
        op_copy_high
      }),
      .out_data(tag)
  );

  wire                    tag_valid = tag[TAG_W-1];
  wire [ `VMD_PASS_W-1:0] tag_type = tag[TAG_W-2-:`VMD_PASS_W];
  wire [             3:0] tag_mask = tag[TAG_W-2-`VMD_PASS_W-:4];
  wire [             7:0] tag_index = tag[TAG_W-6-`VMD_PASS_W-:8];
  wire                    tag_last = tag[TAG_W-14-`VMD_PASS_W];
  wire [   `VMD_RE_W-1:0] tag_re = tag[5+`VMD_SHIFT_W+:`VMD_RE_W];
  wire [             1:0] tag_wslot = tag[3+`VMD_SHIFT_W+:2];
  wire [`VMD_SHIFT_W-1:0] tag_shift = tag[3+:`VMD_SHIFT_W];
  wire [             1:0] tag_copies_log = tag[2:1];
  wire                    tag_copy_high = tag[0];

  // Gram entries leave as exact 40-bit integers
  always @(posedge clk) begin
    if (!rst_n) begin
      gram_valid <= 1'b0;
    end else begin
      gram_valid <= tag_valid && (tag_type == `VMD_PASS_GRAM);
    end
  end

  always @(posedge clk) begin
    gram_index <= tag_index;
    gram_mask  <= tag_mask;
    gram_last  <= tag_last;
  end

  // Mark the ports that carry an estimate: a layer of the pass and an RE of the group
  wire [`VMD_EST_PORTS-1:0] port_mask;
  wire [`VMD_EST_PORTS*`VMD_RE_W-1:0] port_re;

  genvar port;
  generate
    for (port = 0; port < `VMD_EST_PORTS; port = port + 1) begin : g_port_mask
      localparam LANE = port % `VMD_LANES;
      localparam COPY = port / `VMD_LANES;
      wire [3:0] copy = tag_copy_high ? COPY + 4 : COPY;
      wire [4:0] re = {1'b0, tag_re} + {1'b0, copy};

      assign port_re[port*`VMD_RE_W+:`VMD_RE_W] = re[`VMD_RE_W-1:0];
      assign port_mask[port] = (COPY < PORT_COPIES) && tag_mask[LANE] &&
          (copy < (4'd1 << tag_copies_log)) && (re < `VMD_RE_PER_PRB);
    end
  endgenerate

  // Round the estimates: add the bias, then shift and saturate
  reg round_valid_reg;
  reg [`VMD_EST_PORTS-1:0] round_mask_reg;
  reg round_last_reg;
  reg [`VMD_EST_PORTS*`VMD_RE_W-1:0] round_re_reg;
  reg [1:0] round_wslot_reg;
  reg [`VMD_SHIFT_W-1:0] round_shift_reg;

  wire [ROUND_W-1:0] est_bias = (tag_shift == {`VMD_SHIFT_W{1'b0}}) ? {ROUND_W{1'b0}} :
      ({{(ROUND_W - 1) {1'b0}}, 1'b1} << (tag_shift - 1'b1));

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      est_valid <= {`VMD_EST_PORTS{1'b0}};
      est_last <= 1'b0;
    end else begin
      round_valid_reg <= tag_valid && (tag_type == `VMD_PASS_RE);
      est_valid <= round_valid_reg ? round_mask_reg : {`VMD_EST_PORTS{1'b0}};
      est_last <= round_valid_reg && round_last_reg;
    end
  end

  always @(posedge clk) begin
    round_mask_reg <= port_mask;
    round_last_reg <= tag_last;
    round_re_reg <= port_re;
    round_wslot_reg <= tag_wslot;
    round_shift_reg <= tag_shift;
  end

  reg [`VMD_EST_PORTS*`VMD_RE_W-1:0] est_re_reg;
  reg [1:0] est_wslot_reg;

  always @(posedge clk) begin
    est_re_reg <= round_re_reg;
    est_wslot_reg <= round_wslot_reg;
  end

  assign est_re = est_re_reg;

  genvar part;
  generate
    // Gram entries come from the whole tree
    for (part = 0; part < 2 * `VMD_LANES; part = part + 1) begin : g_gram
      wire [TREE_W-1:0] sum = tree_sum[part*COPIES*TREE_W+:TREE_W];
      reg [`VMD_GRAM_W-1:0] gram_reg;

      always @(posedge clk) begin
        gram_reg <= {{(`VMD_GRAM_W - TREE_W) {sum[TREE_W-1]}}, sum};
      end

      assign gram_data[part*`VMD_GRAM_W+:`VMD_GRAM_W] = gram_reg;
    end

    // Port 4c + l carries lane l of copy c, or of copy c + 4 in the second cycle of eight copies
    for (port = 0; port < `VMD_EST_PORTS; port = port + 1) begin : g_port
      localparam LANE = port % `VMD_LANES;
      localparam COPY = port / `VMD_LANES;

      assign est_layer[port*LAYER_INDEX_W+:LAYER_INDEX_W] = {est_wslot_reg, LANE[1:0]};

      if (COPY < PORT_COPIES) begin : g_copy_port
        for (part = 0; part < 2; part = part + 1) begin : g_part
          localparam TREE = 2 * LANE + part;
          localparam HIGH = (COPIES > 4) ? COPY + 4 : COPY;
          wire [TREE_W-1:0] sum_low = tree_sum[(TREE*COPIES+COPY)*TREE_W+:TREE_W];
          wire [TREE_W-1:0] sum_high = tree_sum[(TREE*COPIES+HIGH)*TREE_W+:TREE_W];
          wire [TREE_W-1:0] sum = tag_copy_high ? sum_high : sum_low;
          reg [ROUND_W-1:0] round_reg;
          reg [`VMD_EST_W-1:0] est_reg;
          wire [ROUND_W-1:0] shifted = $signed(round_reg) >>> round_shift_reg;

          always @(posedge clk) begin
            round_reg <= {sum[TREE_W-1], sum} + est_bias;
            est_reg   <= saturate(shifted);
          end

          assign est_data[port*`VMD_CPLX_W+part*`VMD_EST_W+:`VMD_EST_W] = est_reg;
        end
      end else begin : g_idle_port
        assign est_data[port*`VMD_CPLX_W+:`VMD_CPLX_W] = {`VMD_CPLX_W{1'b0}};
      end
    end
  endgenerate


  // Saturate to a 16-bit component
  function [`VMD_EST_W-1:0] saturate;
    input [ROUND_W-1:0] value;
    begin
      if (!value[ROUND_W-1] && (value[ROUND_W-2:`VMD_EST_W-1] != {(ROUND_W - `VMD_EST_W) {1'b0}})) begin
        saturate = {1'b0, {(`VMD_EST_W - 1) {1'b1}}};
      end else if (value[ROUND_W-1] &&
                   (value[ROUND_W-2:`VMD_EST_W-1] != {(ROUND_W - `VMD_EST_W) {1'b1}})) begin
        saturate = {1'b1, {(`VMD_EST_W - 1) {1'b0}}};
      end else begin
        saturate = value[`VMD_EST_W-1:0];
      end
    end
  endfunction

endmodule
