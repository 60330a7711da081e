// MAC array

`include "vmd_defs.vh"

module vmd_mac_array #(
    parameter PE_COUNT = 64,
    parameter LAYER_INDEX_W = 4
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    abort_flush_next,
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
    input  wire                                    pass_iter,
    input  wire [             `VMD_ITER_CTX_W-1:0] pass_ctx,
    input  wire [                             1:0] pass_wslot,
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
    // Operand read port of the iterative control
    output wire                                    x_rd_valid,
    output wire [             `VMD_ITER_CTX_W-1:0] x_rd_ctx,
    output wire [                   `VMD_RE_W-1:0] x_rd_re,
    input  wire [                           511:0] x_rd_data,
    // Aq column writes into a W slot
    input  wire                                    aq_valid,
    input  wire [                             1:0] aq_wslot,
    input  wire [                             3:0] aq_col,
    input  wire [                           511:0] aq_data,
    // Data lane
    output wire                                    lane_pop,
    output wire [         `VMD_LANE_POP_TAG_W-1:0] lane_pop_tag,
    input  wire                                    lane_valid,
    input  wire [             `VMD_LANE_TAG_W-1:0] lane_tag,
    input  wire [                           511:0] lane_data,
    // Gram entries
    output reg                                     gram_valid,
    output reg                                     gram_iter,
    output reg  [                             7:0] gram_index,
    output reg  [                             3:0] gram_mask,
    output wire [             4*2*`VMD_GRAM_W-1:0] gram_data,
    output reg                                     gram_last,
    // Estimates
    output reg  [              `VMD_EST_PORTS-1:0] est_valid,
    output wire [    `VMD_EST_PORTS*`VMD_RE_W-1:0] est_re,
    output wire [`VMD_EST_PORTS*LAYER_INDEX_W-1:0] est_layer,
    output wire [  `VMD_EST_PORTS*`VMD_CPLX_W-1:0] est_data,
    output reg                                     est_last,
    // Exact sums of MF and ITER passes
    output reg  [              `VMD_EST_PORTS-1:0] sum_valid,
    output reg                                     sum_iter,
    output reg  [             `VMD_ITER_CTX_W-1:0] sum_ctx,
    output wire [    `VMD_EST_PORTS*`VMD_RE_W-1:0] sum_re,
    output wire [`VMD_EST_PORTS*LAYER_INDEX_W-1:0] sum_layer,
    output wire [ `VMD_EST_PORTS*2*`VMD_SUM_W-1:0] sum_data,
    output reg                                     sum_last,

    // No accepted pass has an output still to come
    output wire array_quiet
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
  localparam FLIGHT_W = 6;

  // Op bus fields, from the least significant bit
  localparam OP_SPAN = 0;
  localparam OP_ANTENNAS = OP_SPAN + 3;
  localparam OP_SHIFT = OP_ANTENNAS + `VMD_ANT_W;
  localparam OP_WRITE = OP_SHIFT + `VMD_SHIFT_W;
  localparam OP_FIRST = OP_WRITE + 1;
  localparam OP_WSLOT = OP_FIRST + 1;
  localparam OP_COL = OP_WSLOT + 2;
  localparam OP_ROW = OP_COL + 16;
  localparam OP_HREG = OP_ROW + 16;
  localparam OP_TYPE = OP_HREG + 1;
  localparam OP_VALID = OP_TYPE + `VMD_PASS_W;
  localparam OP_W = OP_VALID + 1;

  // Output tag fields, from the least significant bit
  localparam TAG_CTX = 0;
  localparam TAG_ITER = TAG_CTX + `VMD_ITER_CTX_W;
  localparam TAG_LAYERS = TAG_ITER + 1;
  localparam TAG_COPY_HIGH = TAG_LAYERS + `VMD_LAYER_W;
  localparam TAG_COPIES = TAG_COPY_HIGH + 1;
  localparam TAG_SHIFT = TAG_COPIES + 2;
  localparam TAG_WSLOT = TAG_SHIFT + `VMD_SHIFT_W;
  localparam TAG_RE = TAG_WSLOT + 2;
  localparam TAG_LAST = TAG_RE + `VMD_RE_W;
  localparam TAG_INDEX = TAG_LAST + 1;
  localparam TAG_MASK = TAG_INDEX + 8;
  localparam TAG_TYPE = TAG_MASK + 4;
  localparam TAG_VALID = TAG_TYPE + `VMD_PASS_W;
  localparam TAG_W = TAG_VALID + 1;

  // Pass control
  wire                       op_valid;
  wire [    `VMD_PASS_W-1:0] op_type;
  wire                       op_hreg;
  wire [               15:0] op_row;
  wire [               15:0] op_col;
  wire [                1:0] op_wslot;
  wire                       op_first;
  wire                       op_write;
  wire [                3:0] op_lane_mask;
  wire [   `VMD_SHIFT_W-1:0] op_shift;
  wire [     `VMD_ANT_W-1:0] op_antennas;
  wire [                2:0] op_span_log;
  wire [                1:0] op_copies_log;
  wire                       op_copy_high;
  wire                       op_group_last;
  wire [                7:0] op_gram_index;
  wire [      `VMD_RE_W-1:0] op_re;
  wire [   `VMD_LAYER_W-1:0] op_layers;
  wire                       op_iter;
  wire [`VMD_ITER_CTX_W-1:0] op_ctx;

  vmd_array_ctrl #(
      .PE_COUNT(PE_COUNT),
      .BCAST_STAGES(BCAST_STAGES),
      .FILTER_SHIFT_MAX(PROD_W + 4),
      .EST_SHIFT_MAX(TREE_W)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .abort_flush_next(abort_flush_next),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_type(pass_type),
      .pass_slot(pass_slot),
      .pass_hreg(pass_hreg),
      .pass_layers(pass_layers),
      .pass_antennas(pass_antennas),
      .pass_ainv_buf(pass_ainv_buf),
      .pass_shift(pass_shift),
      .pass_iter(pass_iter),
      .pass_ctx(pass_ctx),
      .pass_wslot(pass_wslot),
      .pass_done_valid(pass_done_valid),
      .pass_done_type(pass_done_type),
      .pass_done_hreg(pass_done_hreg),
      .hreg_busy(hreg_busy),
      .ainv_rd_valid(ainv_rd_valid),
      .ainv_rd_buf(ainv_rd_buf),
      .ainv_rd_index(ainv_rd_index),
      .x_rd_valid(x_rd_valid),
      .x_rd_ctx(x_rd_ctx),
      .x_rd_re(x_rd_re),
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
      .op_re(op_re),
      .op_layers(op_layers),
      .op_iter(op_iter),
      .op_ctx(op_ctx)
  );

  // Align ops with the A^-1 entries and operands they read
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

  // FILTER ops take A^-1 entries and ITER ops their operand from one field
  wire op_aligned_iter = (op_aligned[OP_TYPE+:`VMD_PASS_W] == `VMD_PASS_ITER);
  wire [511:0] operand = op_aligned_iter ? x_rd_data : {384'd0, ainv_rd_data};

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

  // Broadcast to the PE groups. Ops and operands cross a root and a group
  // stage. H rows and samples come from registers at the conditioner's and
  // the lane's outputs, which serve as their root stage.
  localparam BUS_ROW_INDEX = 512;
  localparam BUS_ROW_HREG = BUS_ROW_INDEX + 6;
  localparam BUS_LANE_DATA = BUS_ROW_HREG + 1;
  localparam BUS_OPERAND = BUS_LANE_DATA + 512;
  localparam BUS_OP = BUS_OPERAND + 512;
  localparam BUS_W = BUS_OP + OP_W;
  localparam VALID_W = 3 + 2 * OCTETS;

  reg [BUS_W-BUS_OPERAND-1:0] bus_root_reg;
  reg [GROUPS*BUS_W-1:0] bus_group_reg;

  always @(posedge clk) begin
    bus_root_reg  <= {op_aligned, operand};
    bus_group_reg <= {GROUPS{bus_root_reg, lane_data, h_row_hreg, h_row_index, h_row_data}};
  end

  // Valid bits of the bus are reset
  reg root_valid_reg;
  reg [GROUPS*VALID_W-1:0] group_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      root_valid_reg  <= 1'b0;
      group_valid_reg <= {GROUPS * VALID_W{1'b0}};
    end else begin
      root_valid_reg  <= op_aligned[OP_VALID];
      group_valid_reg <= {GROUPS{root_valid_reg, lane_commit, load_hi, load_lo, h_row_valid}};
    end
  end

  // Aq columns; each group takes the four rows of its lanes. The iterative
  // control's output register serves as the root stage.
  localparam AQ_W = 2 + 4 + 128;

  reg [GROUPS-1:0] aq_group_valid_reg;
  reg [GROUPS*AQ_W-1:0] aq_group_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aq_group_valid_reg <= {GROUPS{1'b0}};
    end else begin
      aq_group_valid_reg <= {GROUPS{aq_valid}};
    end
  end

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_aq_group
      always @(posedge clk) begin
        aq_group_reg[group*AQ_W+:AQ_W] <= {aq_wslot, aq_col, aq_data[128*group+:128]};
      end
    end
  endgenerate

  // PE group control: sample commit, combine control in the multiply cycle
  // and the W write in the cycle after the sum
  wire [GROUPS-1:0] group_commit;
  wire [GROUPS-1:0] group_mul_conj;
  wire [GROUPS-1:0] group_mul_filter;
  wire [GROUPS-1:0] group_mul_first;
  wire [GROUPS*`VMD_SHIFT_W-1:0] group_mul_shift;
  wire [GROUPS-1:0] group_w_write;
  wire [GROUPS*2-1:0] group_w_slot;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [VALID_W-1:0] valid = group_valid_reg[group*VALID_W+:VALID_W];
      wire [OP_W-1:0] op = bus_group_reg[group*BUS_W+BUS_OP+:OP_W];
      wire [`VMD_PASS_W-1:0] op_kind = op[OP_TYPE+:`VMD_PASS_W];
      wire filter = valid[VALID_W-1] && (op_kind == `VMD_PASS_FILTER);
      reg commit_reg;
      reg mul_filter_reg;
      reg [2:0] write_reg;
      reg mul_conj_reg;
      reg mul_first_reg;
      reg [`VMD_SHIFT_W-1:0] mul_shift_reg;
      reg [5:0] slot_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          commit_reg <= 1'b0;
          mul_filter_reg <= 1'b0;
          write_reg <= 3'd0;
        end else begin
          commit_reg <= valid[VALID_W-2];
          mul_filter_reg <= filter;
          write_reg <= {write_reg[1:0], filter && op[OP_WRITE]};
        end
      end

      always @(posedge clk) begin
        mul_conj_reg <= (op_kind != `VMD_PASS_RE) && (op_kind != `VMD_PASS_ITER);
        mul_first_reg <= op[OP_FIRST];
        mul_shift_reg <= op[OP_SHIFT+:`VMD_SHIFT_W];
        slot_reg <= {slot_reg[3:0], op[OP_WSLOT+:2]};
      end

      assign group_commit[group] = commit_reg;
      assign group_mul_conj[group] = mul_conj_reg;
      assign group_mul_filter[group] = mul_filter_reg;
      assign group_mul_first[group] = mul_first_reg;
      assign group_mul_shift[group*`VMD_SHIFT_W+:`VMD_SHIFT_W] = mul_shift_reg;
      assign group_w_write[group] = write_reg[2];
      assign group_w_slot[group*2+:2] = slot_reg[5:4];
    end
  endgenerate

  // PEs
  wire [PE_COUNT*`VMD_LANES*2*PROD_W-1:0] pe_sum;

  genvar pe;
  generate
    for (pe = 0; pe < PE_COUNT; pe = pe + 1) begin : g_pe
      localparam G = pe / 16;
      localparam W = pe % 8;
      localparam K = pe % 16;
      localparam [5:0] PE_INDEX = pe;
      wire [BUS_W-1:0] bus = bus_group_reg[G*BUS_W+:BUS_W];
      wire [VALID_W-1:0] valid = group_valid_reg[G*VALID_W+:VALID_W];
      wire [OP_W-1:0] op = bus[BUS_OP+:OP_W];
      wire [AQ_W-1:0] aq = aq_group_reg[G*AQ_W+:AQ_W];

      vmd_mac_pe #(
          .LANES(`VMD_LANES)
      ) u_pe (
          .clk(clk),
          .rst_n(rst_n),
          .pe_index(PE_INDEX),
          .op_type(op[OP_TYPE+:`VMD_PASS_W]),
          .op_hreg(op[OP_HREG]),
          .op_row(op[OP_ROW+:16]),
          .op_col(op[OP_COL+:16]),
          .op_wslot(op[OP_WSLOT+:2]),
          .op_antennas(op[OP_ANTENNAS+:`VMD_ANT_W]),
          .op_span_log(op[OP_SPAN+:3]),
          .op_ainv(bus[BUS_OPERAND+:128]),
          .op_x(bus[BUS_OPERAND+32*K+:32]),
          .mul_conj(group_mul_conj[G]),
          .mul_filter(group_mul_filter[G]),
          .mul_first(group_mul_first[G]),
          .mul_shift(group_mul_shift[G*`VMD_SHIFT_W+:`VMD_SHIFT_W]),
          .w_write(group_w_write[G]),
          .w_write_slot(group_w_slot[G*2+:2]),
          .aq_valid(aq_group_valid_reg[G]),
          .aq_wslot(aq[132+:2]),
          .aq_col(aq[128+:4]),
          .aq_data(aq[127:0]),
          .y_load_lo(valid[1+pe/8]),
          .y_load_hi(valid[1+OCTETS+pe/8]),
          .y_commit(group_commit[G]),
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
  wire       tree_copy_high;

  vmd_array_pipe #(
      .WIDTH(4),
      .DEPTH(OP_READ_DELAY + PE_DELAY)
  ) u_span_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({op_copy_high, op_span_log}),
      .out_data({tree_copy_high, tree_span_log})
  );

  // Adder trees, one per lane and component, each with a sum per port copy
  wire [`VMD_LANES*2*PORT_COPIES*TREE_W-1:0] tree_sum;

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
          .copy_high(tree_copy_high),
          .in_data(leaves),
          .sums(tree_sum[tree*PORT_COPIES*TREE_W+:PORT_COPIES*TREE_W])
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
        op_copy_high,
        op_layers,
        op_iter,
        op_ctx
      }),
      .out_data(tag)
  );

  wire                       tag_valid = tag[TAG_VALID];
  wire [    `VMD_PASS_W-1:0] tag_type = tag[TAG_TYPE+:`VMD_PASS_W];
  wire [                3:0] tag_mask = tag[TAG_MASK+:4];
  wire [                7:0] tag_index = tag[TAG_INDEX+:8];
  wire                       tag_last = tag[TAG_LAST];
  wire [      `VMD_RE_W-1:0] tag_re = tag[TAG_RE+:`VMD_RE_W];
  wire [                1:0] tag_wslot = tag[TAG_WSLOT+:2];
  wire [   `VMD_SHIFT_W-1:0] tag_shift = tag[TAG_SHIFT+:`VMD_SHIFT_W];
  wire [                1:0] tag_copies_log = tag[TAG_COPIES+:2];
  wire                       tag_copy_high = tag[TAG_COPY_HIGH];
  wire [   `VMD_LAYER_W-1:0] tag_layers = tag[TAG_LAYERS+:`VMD_LAYER_W];
  wire                       tag_iter = tag[TAG_ITER];
  wire [`VMD_ITER_CTX_W-1:0] tag_ctx = tag[TAG_CTX+:`VMD_ITER_CTX_W];
  wire                       tag_iter_pass = (tag_type == `VMD_PASS_ITER);
  wire                       tag_exact = (tag_type == `VMD_PASS_MF) || tag_iter_pass;

  // Gram entries leave as exact 40-bit integers
  always @(posedge clk) begin
    if (!rst_n) begin
      gram_valid <= 1'b0;
    end else begin
      gram_valid <= tag_valid && (tag_type == `VMD_PASS_GRAM);
    end
  end

  always @(posedge clk) begin
    gram_iter  <= tag_iter;
    gram_index <= tag_index;
    gram_mask  <= tag_mask;
    gram_last  <= tag_last;
  end

  // Mark the ports that carry a result. RE and MF passes give lane l of
  // copy c on port 4c + l; an ITER pass gives layer p of one RE on port p.
  wire [`VMD_EST_PORTS-1:0] port_mask;
  wire [`VMD_EST_PORTS*`VMD_RE_W-1:0] port_re;
  wire [`VMD_EST_PORTS*LAYER_INDEX_W-1:0] port_layer;

  genvar port;
  generate
    for (port = 0; port < `VMD_EST_PORTS; port = port + 1) begin : g_port_mask
      localparam LANE = port % `VMD_LANES;
      localparam COPY = port / `VMD_LANES;
      localparam [3:0] COPY_LOW = COPY;
      localparam [3:0] COPY_HIGH = COPY + 4;
      localparam [LAYER_INDEX_W-1:0] PORT_LAYER = port;
      wire [3:0] copy = tag_copy_high ? COPY_HIGH : COPY_LOW;
      wire [4:0] re = tag_iter_pass ? {1'b0, tag_re} : {1'b0, tag_re} + {1'b0, copy};
      wire [LAYER_INDEX_W-1:0] layer = tag_iter_pass ? PORT_LAYER : {tag_wslot, LANE[1:0]};

      assign port_re[port*`VMD_RE_W+:`VMD_RE_W] = re[`VMD_RE_W-1:0];
      assign port_layer[port*LAYER_INDEX_W+:LAYER_INDEX_W] = layer;
      assign port_mask[port] = (COPY < PORT_COPIES) && tag_mask[LANE] &&
          (copy < (4'd1 << tag_copies_log)) && (re < `VMD_RE_PER_PRB) &&
          ({1'b0, layer} < tag_layers);
    end
  endgenerate

  // Round the estimates: add the bias, then shift and saturate. Gram
  // entries and exact sums leave from the bias stage, whose shift is zero
  // for Gram, MF and ITER passes.
  reg [`VMD_EST_PORTS-1:0] round_mask_reg;
  reg round_last_reg;
  reg round_valid_reg;
  reg [`VMD_EST_PORTS*`VMD_RE_W-1:0] round_re_reg;
  reg [`VMD_EST_PORTS*LAYER_INDEX_W-1:0] round_layer_reg;
  reg [`VMD_SHIFT_W-1:0] round_shift_reg;

  wire [ROUND_W-1:0] est_bias = (tag_shift == {`VMD_SHIFT_W{1'b0}}) ? {ROUND_W{1'b0}} :
      ({{(ROUND_W - 1) {1'b0}}, 1'b1} << (tag_shift - 1'b1));

  always @(posedge clk) begin
    if (!rst_n) begin
      round_valid_reg <= 1'b0;
      sum_valid <= {`VMD_EST_PORTS{1'b0}};
      sum_last <= 1'b0;
      est_valid <= {`VMD_EST_PORTS{1'b0}};
      est_last <= 1'b0;
    end else begin
      round_valid_reg <= tag_valid && (tag_type == `VMD_PASS_RE);
      sum_valid <= (tag_valid && tag_exact) ? port_mask : {`VMD_EST_PORTS{1'b0}};
      sum_last <= tag_valid && tag_exact && tag_last;
      est_valid <= round_valid_reg ? round_mask_reg : {`VMD_EST_PORTS{1'b0}};
      est_last <= round_valid_reg && round_last_reg;
    end
  end

  always @(posedge clk) begin
    round_mask_reg <= port_mask;
    round_last_reg <= tag_last;
    round_re_reg <= port_re;
    round_layer_reg <= port_layer;
    round_shift_reg <= tag_shift;
    sum_iter <= tag_iter_pass;
    sum_ctx <= tag_ctx;
  end

  // Count passes from acceptance to their last output. Every pass has one last-op tag,
  // and an RE pass's last estimate leaves two cycles after it, the latest of any pass.
  reg                pass_out_reg;
  reg                pass_end_reg;
  reg [FLIGHT_W-1:0] flight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_out_reg <= 1'b0;
      pass_end_reg <= 1'b0;
      flight_reg   <= {FLIGHT_W{1'b0}};
    end else begin
      pass_out_reg <= tag_valid && tag_last;
      pass_end_reg <= pass_out_reg;
      flight_reg   <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, pass_valid && pass_ready} -
                      {{(FLIGHT_W - 1) {1'b0}}, pass_end_reg};
    end
  end

  assign array_quiet = flight_reg == {FLIGHT_W{1'b0}};

  reg [`VMD_EST_PORTS*`VMD_RE_W-1:0] est_re_reg;
  reg [`VMD_EST_PORTS*LAYER_INDEX_W-1:0] est_layer_reg;

  always @(posedge clk) begin
    est_re_reg <= round_re_reg;
    est_layer_reg <= round_layer_reg;
  end

  assign sum_re = round_re_reg;
  assign sum_layer = round_layer_reg;
  assign est_re = est_re_reg;
  assign est_layer = est_layer_reg;

  genvar part;
  generate
    // Port 4c + l carries lane l of copy c, or of copy c + 4 in the second cycle of eight copies
    for (port = 0; port < `VMD_EST_PORTS; port = port + 1) begin : g_port
      localparam LANE = port % `VMD_LANES;
      localparam COPY = port / `VMD_LANES;

      if (COPY < PORT_COPIES) begin : g_copy_port
        for (part = 0; part < 2; part = part + 1) begin : g_part
          localparam TREE = 2 * LANE + part;
          wire [TREE_W-1:0] sum = tree_sum[(TREE*PORT_COPIES+COPY)*TREE_W+:TREE_W];
          reg [ROUND_W-1:0] round_reg;
          reg [`VMD_EST_W-1:0] est_reg;
          wire [ROUND_W-1:0] shifted = $signed(round_reg) >>> round_shift_reg;
          wire [`VMD_SUM_W-1:0] round_wide = {
            {(`VMD_SUM_W - ROUND_W + 1) {round_reg[ROUND_W-1]}}, round_reg[ROUND_W-2:0]
          };

          always @(posedge clk) begin
            round_reg <= {sum[TREE_W-1], sum} + est_bias;
            est_reg   <= saturate(shifted);
          end

          assign est_data[port*`VMD_CPLX_W+part*`VMD_EST_W+:`VMD_EST_W] = est_reg;

          // Gram entries are the whole tree's sums, on the ports of the first copy
          if (COPY == 0) begin : g_gram
            assign gram_data[(2*LANE+part)*`VMD_GRAM_W+:`VMD_GRAM_W] = round_wide;
          end
          assign sum_data[(2*port+part)*`VMD_SUM_W+:`VMD_SUM_W] = round_wide;
        end
      end else begin : g_idle_port
        assign est_data[port*`VMD_CPLX_W+:`VMD_CPLX_W]   = {`VMD_CPLX_W{1'b0}};
        assign sum_data[2*port*`VMD_SUM_W+:2*`VMD_SUM_W] = {2 * `VMD_SUM_W{1'b0}};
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
