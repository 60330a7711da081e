// MAC array pass control

`include "vmd_defs.vh"

module vmd_array_ctrl #(
    parameter PE_COUNT = 64,
    parameter BCAST_STAGES = 2,
    parameter LANE_LATENCY = `VMD_LANE_LATENCY,
    parameter FILTER_SHIFT_MAX = 37,
    parameter EST_SHIFT_MAX = 39
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           abort_flush_next,
    // Pass command
    input  wire                           pass_valid,
    output wire                           pass_ready,
    input  wire [        `VMD_PASS_W-1:0] pass_type,
    input  wire [        `VMD_SLOT_W-1:0] pass_slot,
    input  wire                           pass_hreg,
    input  wire [       `VMD_LAYER_W-1:0] pass_layers,
    input  wire [         `VMD_ANT_W-1:0] pass_antennas,
    input  wire                           pass_ainv_buf,
    input  wire [       `VMD_SHIFT_W-1:0] pass_shift,
    input  wire                           pass_iter,
    input  wire [    `VMD_ITER_CTX_W-1:0] pass_ctx,
    input  wire [                    1:0] pass_wslot,
    output reg                            pass_done_valid,
    output reg  [        `VMD_PASS_W-1:0] pass_done_type,
    output reg                            pass_done_hreg,
    output wire [                    1:0] hreg_busy,
    // A^-1 reads
    output wire                           ainv_rd_valid,
    output wire                           ainv_rd_buf,
    output wire [                    5:0] ainv_rd_index,
    // Operand reads of ITER passes
    output wire                           x_rd_valid,
    output wire [    `VMD_ITER_CTX_W-1:0] x_rd_ctx,
    output wire [          `VMD_RE_W-1:0] x_rd_re,
    // Sample pops
    output reg                            lane_pop,
    output reg  [`VMD_LANE_POP_TAG_W-1:0] lane_pop_tag,
    // Op issue
    output reg                            op_valid,
    output reg  [        `VMD_PASS_W-1:0] op_type,
    output reg                            op_hreg,
    output reg  [                   15:0] op_row,
    output reg  [                   15:0] op_col,
    output reg  [                    1:0] op_wslot,
    output reg                            op_first,
    output reg                            op_write,
    output reg  [                    3:0] op_lane_mask,
    output reg  [       `VMD_SHIFT_W-1:0] op_shift,
    output reg  [         `VMD_ANT_W-1:0] op_antennas,
    output reg  [                    2:0] op_span_log,
    output reg  [                    1:0] op_copies_log,
    output reg                            op_copy_high,
    output reg                            op_group_last,
    output reg  [                    7:0] op_gram_index,
    output reg  [          `VMD_RE_W-1:0] op_re,
    output reg  [       `VMD_LAYER_W-1:0] op_layers,
    output reg                            op_iter,
    output reg  [    `VMD_ITER_CTX_W-1:0] op_ctx
);

  localparam STEP_CYCLES = `VMD_LANES;
  localparam GROUP_RES = `VMD_RE_PER_PRB;
  localparam OP_READ_DELAY = `VMD_AINV_RD_LATENCY + BCAST_STAGES;
  localparam PE_LOG = $clog2(PE_COUNT);
  localparam ITER_SPAN_LOG = (PE_LOG > 4) ? 4 : PE_LOG;

  // An RE pass pops its first beat two cycles after acceptance, so the
  // lane's registered pop reaches the sample buffer in the third, and works
  // in steps of four cycles, one group of side-by-side REs per step. Its ops
  // trail by LEAD so that the ops of step k read the committed samples of
  // step k, which land LANE_LATENCY + LANE_STAGES + 2 cycles after the
  // step's last pop. Samples skip the root stage of the broadcast, because
  // the lane's output register already drives the PE groups.
  localparam POP_DELAY = 2;
  localparam LANE_STAGES = BCAST_STAGES - 1;
  localparam LEAD = POP_DELAY + (STEP_CYCLES - 1) + LANE_LATENCY + LANE_STAGES + 2 - OP_READ_DELAY;
  localparam DELAY = LEAD - 2;

  // A filter's last W slot can be read 4 cycles after its read cycle. The
  // next RE pass reads that slot in its op J - 1 (J slots in use), and the
  // filter books 5 - J idle cycles behind it. That is one more than the
  // write needs, and the PEs rely on the idle cycle to keep the filter's
  // shift until its last W write.
  localparam W_BOOK_LATENCY = 5;
  localparam GAP1 = W_BOOK_LATENCY - 1;
  localparam GAP2 = W_BOOK_LATENCY - 2;
  localparam GAP3 = W_BOOK_LATENCY - 3;
  localparam GAP4 = W_BOOK_LATENCY - 4;

  localparam BOOK_W = 7;
  localparam CMD_TYPE = `VMD_SHIFT_W + 1 + `VMD_ANT_W + `VMD_LAYER_W + 1;
  localparam CMD_COPIES = CMD_TYPE + `VMD_PASS_W;
  localparam CMD_W = 1 + `VMD_ITER_CTX_W + 2 + 3 + 2 + `VMD_PASS_W + 1 + `VMD_LAYER_W + `VMD_ANT_W +
      1 + `VMD_SHIFT_W;

  // Lower-triangle entries L(L+1)/2
  function [7:0] gram_entries;
    input [`VMD_LAYER_W-1:0] layers;
    begin
      case (layers)
        5'd1: gram_entries = 8'd1;
        5'd2: gram_entries = 8'd3;
        5'd3: gram_entries = 8'd6;
        5'd4: gram_entries = 8'd10;
        5'd5: gram_entries = 8'd15;
        5'd6: gram_entries = 8'd21;
        5'd7: gram_entries = 8'd28;
        5'd8: gram_entries = 8'd36;
        5'd9: gram_entries = 8'd45;
        5'd10: gram_entries = 8'd55;
        5'd11: gram_entries = 8'd66;
        5'd12: gram_entries = 8'd78;
        5'd13: gram_entries = 8'd91;
        5'd14: gram_entries = 8'd105;
        5'd15: gram_entries = 8'd120;
        default: gram_entries = 8'd136;
      endcase
    end
  endfunction

  // Issue cycles of each pass type
  function [BOOK_W-1:0] pass_cycles;
    input [`VMD_PASS_W-1:0] kind;
    input [`VMD_LAYER_W-1:0] layers;
    input [1:0] copies_log;
    begin
      if (kind == `VMD_PASS_GRAM) begin
        case (layers)
          5'd1, 5'd2: pass_cycles = 7'd1;
          5'd3: pass_cycles = 7'd2;
          5'd4: pass_cycles = 7'd3;
          5'd5: pass_cycles = 7'd4;
          5'd6: pass_cycles = 7'd6;
          5'd7: pass_cycles = 7'd7;
          5'd8: pass_cycles = 7'd9;
          5'd9: pass_cycles = 7'd12;
          5'd10: pass_cycles = 7'd14;
          5'd11: pass_cycles = 7'd17;
          5'd12: pass_cycles = 7'd20;
          5'd13: pass_cycles = 7'd23;
          5'd14: pass_cycles = 7'd27;
          5'd15: pass_cycles = 7'd30;
          default: pass_cycles = 7'd34;
        endcase
      end else if (kind == `VMD_PASS_FILTER) begin
        case (layers)
          5'd1: pass_cycles = 7'd1 + GAP1;
          5'd2: pass_cycles = 7'd2 + GAP1;
          5'd3: pass_cycles = 7'd3 + GAP1;
          5'd4: pass_cycles = 7'd4 + GAP1;
          5'd5: pass_cycles = 7'd10 + GAP2;
          5'd6: pass_cycles = 7'd12 + GAP2;
          5'd7: pass_cycles = 7'd14 + GAP2;
          5'd8: pass_cycles = 7'd16 + GAP2;
          5'd9: pass_cycles = 7'd27 + GAP3;
          5'd10: pass_cycles = 7'd30 + GAP3;
          5'd11: pass_cycles = 7'd33 + GAP3;
          5'd12: pass_cycles = 7'd36 + GAP3;
          5'd13: pass_cycles = 7'd52 + GAP4;
          5'd14: pass_cycles = 7'd56 + GAP4;
          5'd15: pass_cycles = 7'd60 + GAP4;
          default: pass_cycles = 7'd64 + GAP4;
        endcase
      end else if (kind == `VMD_PASS_ITER) begin
        pass_cycles = GROUP_RES;
      end else begin
        case (copies_log)
          2'd0: pass_cycles = STEP_CYCLES * GROUP_RES;
          2'd1: pass_cycles = STEP_CYCLES * GROUP_RES / 2;
          2'd2: pass_cycles = STEP_CYCLES * GROUP_RES / 4;
          default: pass_cycles = STEP_CYCLES * 2;
        endcase
      end
    end
  endfunction

  // Row and column of lower-triangle entry i(i+1)/2 + j
  function [7:0] tri_decode;
    input [7:0] index;
    integer row;
    integer first;
    reg [7:0] base;
    reg [3:0] row_found;
    begin
      base = 8'd0;
      row_found = 4'd0;
      for (row = 1; row < `VMD_MAX_LAYERS; row = row + 1) begin
        first = row * (row + 1) / 2;
        if (index >= first[7:0]) begin
          base = first[7:0];
          row_found = row[3:0];
        end
      end
      tri_decode = {row_found, index[3:0] - base[3:0]};
    end
  endfunction

  // Copy geometry: copies of S = 2^ceil(log2 antennas) PEs, at least 8
  function [2:0] span_log;
    input [`VMD_ANT_W-1:0] antennas;
    begin
      if (antennas <= 7'd8) begin
        span_log = 3'd3;
      end else if (antennas <= 7'd16) begin
        span_log = 3'd4;
      end else if (antennas <= 7'd32) begin
        span_log = 3'd5;
      end else begin
        span_log = 3'd6;
      end
      if (span_log > PE_LOG[2:0]) begin
        span_log = PE_LOG[2:0];
      end
    end
  endfunction

  wire [       2:0] pass_span_log = span_log(pass_antennas);
  wire [       1:0] pass_copies_log = PE_LOG[1:0] - pass_span_log[1:0];

  // Booking of issue cycles
  reg  [BOOK_W-1:0] book_left_reg;
  reg  [BOOK_W-1:0] book_left_next;
  reg               pass_ready_reg;
  wire              accept = pass_valid && pass_ready;

  // Call the length table outside the process, whose locals would otherwise elaborate as latches
  wire [BOOK_W-1:0] pass_length = pass_cycles(pass_type, pass_layers, pass_copies_log);

  // Refuse passes in reset at once
  assign pass_ready = rst_n && pass_ready_reg;

  always @(*) begin
    if (accept) begin
      book_left_next = pass_length - 1'b1;
    end else if (book_left_reg != {BOOK_W{1'b0}}) begin
      book_left_next = book_left_reg - 1'b1;
    end else begin
      book_left_next = {BOOK_W{1'b0}};
    end
  end

  // Load the ready a cycle ahead, low in every cycle of abort and flush. No pass may
  // start from the abort request to the flush, and abort_flush_next leads both by one.
  always @(posedge clk) begin
    if (!rst_n) begin
      book_left_reg  <= {BOOK_W{1'b0}};
      pass_ready_reg <= 1'b1;
    end else begin
      book_left_reg  <= book_left_next;
      pass_ready_reg <= !abort_flush_next && (book_left_next == {BOOK_W{1'b0}});
    end
  end

  // Delay accepted commands to their first issue cycle
  wire [CMD_W-1:0] cmd_in = {
    pass_iter,
    pass_ctx,
    pass_wslot,
    pass_span_log,
    pass_copies_log,
    pass_type,
    pass_hreg,
    pass_layers,
    pass_antennas,
    pass_ainv_buf,
    pass_shift
  };
  wire [CMD_W-1:0] cmd_out;
  wire cmd_valid;
  wire [`VMD_LAYER_W-1:0] cmd_layers = cmd_out[`VMD_SHIFT_W+1+`VMD_ANT_W+:`VMD_LAYER_W];
  wire [3:0] cmd_layers_less = cmd_layers[3:0] - 1'b1;
  wire [`VMD_PASS_W-1:0] cmd_type = cmd_out[CMD_TYPE+:`VMD_PASS_W];
  wire [`VMD_SHIFT_W-1:0] cmd_shift = cmd_out[`VMD_SHIFT_W-1:0];
  wire [1:0] cmd_copies_log = cmd_out[CMD_COPIES+:2];
  wire cmd_exact = (cmd_type == `VMD_PASS_GRAM) || (cmd_type == `VMD_PASS_MF) ||
      (cmd_type == `VMD_PASS_ITER);

  // Clamp shifts past the sum width; the rounded result is the same
  wire [`VMD_SHIFT_W-1:0] shift_max = (cmd_type == `VMD_PASS_FILTER) ?
      FILTER_SHIFT_MAX[`VMD_SHIFT_W-1:0] : EST_SHIFT_MAX[`VMD_SHIFT_W-1:0];
  wire [`VMD_SHIFT_W-1:0] cmd_shift_clamped = (cmd_shift > shift_max) ? shift_max : cmd_shift;

  vmd_array_pipe #(
      .WIDTH(CMD_W + 1),
      .DEPTH(DELAY)
  ) u_cmd_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({accept, cmd_in}),
      .out_data({cmd_valid, cmd_out})
  );

  // Op generator state
  reg gen_active_reg;
  reg [`VMD_PASS_W-1:0] gen_type_reg;
  reg gen_hreg_reg;
  reg [`VMD_LAYER_W-1:0] gen_layers_reg;
  reg [`VMD_ANT_W-1:0] gen_antennas_reg;
  reg gen_ainv_buf_reg;
  reg [`VMD_SHIFT_W-1:0] gen_shift_reg;
  reg gen_iter_reg;
  reg [`VMD_ITER_CTX_W-1:0] gen_ctx_reg;
  reg [1:0] gen_wslot_reg;
  reg [2:0] gen_span_log_reg;
  reg [1:0] gen_copies_log_reg;
  reg [7:0] gen_entry_reg;
  reg [7:0] gen_entries_reg;
  reg [3:0] gen_outer_reg;
  reg [3:0] gen_inner_reg;
  reg [1:0] gen_blocks_reg;
  reg [3:0] gen_steps_last_reg;
  reg [3:0] gen_re_base_reg;

  wire [3:0] layer_last = gen_layers_reg[3:0] - 1'b1;
  wire gen_gram = (gen_type_reg == `VMD_PASS_GRAM);
  wire gen_filter = (gen_type_reg == `VMD_PASS_FILTER);
  wire gen_iter_pass = (gen_type_reg == `VMD_PASS_ITER);
  wire gen_mf = (gen_type_reg == `VMD_PASS_MF);
  wire filter_write = (gen_inner_reg == layer_last);
  wire filter_last = filter_write && (gen_outer_reg[1:0] == gen_blocks_reg);
  wire gram_last = ({1'b0, gen_entry_reg} + 9'd4 >= {1'b0, gen_entries_reg});

  // Eight copies visit each W slot twice, four copies at a time
  wire re_eight = (gen_copies_log_reg == 2'd3);
  wire [1:0] re_wslot = re_eight ? {1'b0, gen_inner_reg[1]} : gen_inner_reg[1:0];
  wire [1:0] re_step_last_op = re_eight ? {gen_blocks_reg[0], 1'b0} : gen_blocks_reg;
  wire re_step_end = (gen_inner_reg[1:0] == 2'd3);
  wire re_last = (gen_outer_reg == gen_steps_last_reg) && re_step_end;
  wire group_last = (gen_outer_reg == gen_steps_last_reg) && (gen_inner_reg[1:0] == re_step_last_op);
  wire iter_last = (gen_outer_reg == GROUP_RES - 1);
  wire gen_last = gen_gram ? gram_last : (gen_filter ? filter_last :
      (gen_iter_pass ? iter_last : re_last));

  // Per-lane Gram entries
  reg [15:0] gram_row;
  reg [15:0] gram_col;
  reg [3:0] gram_mask;
  reg [3:0] re_mask;
  reg [15:0] mf_row;
  reg [7:0] lane_entry;
  reg [7:0] lane_rc;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < `VMD_LANES; lane = lane + 1) begin
      lane_entry = gen_entry_reg + lane[7:0];
      lane_rc = tri_decode(lane_entry);
      gram_row[4*lane+:4] = lane_rc[7:4];
      gram_col[4*lane+:4] = lane_rc[3:0];
      gram_mask[lane] = (lane_entry < gen_entries_reg);
      re_mask[lane] = ({1'b0, re_wslot, lane[1:0]} < gen_layers_reg);
      mf_row[4*lane+:4] = {re_wslot, lane[1:0]};
    end
  end

  // Advance the generator
  always @(posedge clk) begin
    if (!rst_n) begin
      gen_active_reg <= 1'b0;
    end else if (cmd_valid) begin
      gen_active_reg <= 1'b1;
    end else if (gen_active_reg && gen_last) begin
      gen_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_valid) begin
      {gen_iter_reg, gen_ctx_reg, gen_wslot_reg, gen_span_log_reg, gen_copies_log_reg,
       gen_type_reg, gen_hreg_reg, gen_layers_reg, gen_antennas_reg, gen_ainv_buf_reg} <=
          cmd_out[CMD_W-1:`VMD_SHIFT_W];
      gen_shift_reg <= cmd_exact ? {`VMD_SHIFT_W{1'b0}} : cmd_shift_clamped;
      gen_entry_reg <= 8'd0;
      gen_entries_reg <= gram_entries(cmd_layers);
      gen_outer_reg <= 4'd0;
      gen_inner_reg <= 4'd0;
      gen_blocks_reg <= cmd_layers_less[3:2];
      gen_steps_last_reg <= (cmd_copies_log == 2'd3) ? 4'd1 : (4'd12 >> cmd_copies_log) - 1'b1;
      gen_re_base_reg <= 4'd0;
    end else if (gen_active_reg) begin
      gen_entry_reg <= gen_entry_reg + 8'd4;
      if (gen_filter ? filter_write : (gen_iter_pass || (gen_inner_reg[1:0] == 2'd3))) begin
        gen_inner_reg   <= 4'd0;
        gen_outer_reg   <= gen_outer_reg + 1'b1;
        gen_re_base_reg <= gen_re_base_reg + (4'd1 << gen_copies_log_reg);
      end else begin
        gen_inner_reg <= gen_inner_reg + 1'b1;
      end
    end
  end

  // Issue one op per cycle
  reg op_ainv_buf;
  reg op_pass_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else begin
      op_valid <= gen_active_reg;
    end
  end

  always @(posedge clk) begin
    op_type <= gen_type_reg;
    op_hreg <= gen_hreg_reg;
    op_antennas <= gen_antennas_reg;
    op_ainv_buf <= gen_ainv_buf_reg;
    op_shift <= gen_shift_reg;
    op_pass_last <= gen_last;
    op_gram_index <= gen_entry_reg;
    op_first <= (gen_inner_reg == 4'd0);
    op_write <= gen_filter && filter_write;
    op_copies_log <= gen_copies_log_reg;
    op_layers <= gen_layers_reg;
    op_iter <= gen_iter_reg;
    op_ctx <= gen_ctx_reg;
    if (gen_gram) begin
      op_row <= gram_row;
      op_col <= gram_col;
      op_wslot <= 2'd0;
      op_lane_mask <= gram_mask;
      op_group_last <= gram_last;
      op_span_log <= PE_LOG[2:0];
      op_copy_high <= 1'b0;
      op_re <= 4'd0;
    end else if (gen_filter) begin
      op_row <= {4{gen_inner_reg}};
      op_col <= {4{gen_inner_reg}};
      op_wslot <= gen_outer_reg[1:0];
      op_lane_mask <= 4'b1111;
      op_group_last <= filter_last;
      op_span_log <= gen_span_log_reg;
      op_copy_high <= 1'b0;
      op_re <= 4'd0;
    end else if (gen_iter_pass) begin
      // Run one RE a cycle on all PEs, the trees split at 16 PEs
      op_row <= 16'd0;
      op_col <= 16'd0;
      op_wslot <= gen_wslot_reg;
      op_lane_mask <= 4'b1111;
      op_group_last <= iter_last;
      op_span_log <= ITER_SPAN_LOG[2:0];
      op_copies_log <= PE_LOG[1:0] - ITER_SPAN_LOG[1:0];
      op_antennas <= `VMD_MAX_ANT;
      op_copy_high <= 1'b0;
      op_re <= gen_outer_reg;
    end else begin
      op_row <= gen_mf ? mf_row : 16'd0;
      op_col <= 16'd0;
      op_wslot <= re_wslot;
      op_lane_mask <= re_mask;
      op_group_last <= group_last;
      op_span_log <= gen_span_log_reg;
      op_copy_high <= re_eight && gen_inner_reg[0];
      op_re <= gen_re_base_reg;
    end
  end

  assign ainv_rd_valid = op_valid && (op_type == `VMD_PASS_FILTER);
  assign ainv_rd_buf = op_ainv_buf;
  assign ainv_rd_index = {op_wslot, op_row[3:0]};

  assign x_rd_valid = op_valid && (op_type == `VMD_PASS_ITER);
  assign x_rd_ctx = op_ctx;
  assign x_rd_re = op_re;

  // Sample pops of RE passes. A step of n REs spans n * ceil(A/8) half
  // beats; its beats are emitted at the end of its four cycles and the last
  // one commits the samples. A step that starts in the middle of a beat is
  // shifted: each output beat takes the half carried from the previous pop.
  reg pop_active_reg;
  reg [1:0] pop_cycle_reg;
  reg [3:0] pop_res_left_reg;
  reg pop_shifted_reg;
  reg [3:0] pop_octets_reg;
  reg [1:0] pop_copies_log_reg;
  reg [2:0] pop_octet_log_reg;
  reg [`VMD_SLOT_W-1:0] pop_slot_reg;
  reg [2:0] pop_copy_reg;
  reg [2:0] pop_antenna_reg;

  // Half beats of the current step, and output beats it emits
  wire pop_partial = (pop_res_left_reg < (4'd1 << pop_copies_log_reg));
  wire [1:0] step_res_log = pop_partial ? 2'd2 : pop_copies_log_reg;
  wire [3:0] step_halves = pop_octets_reg << step_res_log;
  wire [2:0] step_emits = step_halves[3:1] + {2'd0, step_halves[0]};
  wire [2:0] emit_sum = {1'b0, pop_cycle_reg} + step_emits;
  wire emit = pop_active_reg && emit_sum[2];
  wire [1:0] emit_index = emit_sum[1:0];
  wire hi_valid = ({1'b0, emit_index, 1'b1} < step_halves);
  wire step_end = (pop_cycle_reg == 2'd3);

  // Copy and antenna octet of the next half and the one after
  wire hi_wrap = ({1'b0, pop_antenna_reg} + 4'd1 == pop_octets_reg);
  wire [2:0] hi_copy = hi_wrap ? pop_copy_reg + 1'b1 : pop_copy_reg;
  wire [2:0] hi_antenna = hi_wrap ? 3'd0 : pop_antenna_reg + 1'b1;
  wire next_wrap = ({1'b0, hi_antenna} + 4'd1 == pop_octets_reg);
  wire [2:0] next_copy = next_wrap ? hi_copy + 1'b1 : hi_copy;
  wire [2:0] next_antenna = next_wrap ? 3'd0 : hi_antenna + 1'b1;
  wire [2:0] lo_dest = (pop_copy_reg << pop_octet_log_reg) + pop_antenna_reg;
  wire [2:0] hi_dest = (hi_copy << pop_octet_log_reg) + hi_antenna;

  // RE and MF passes read samples
  wire pass_samples = (pass_type == `VMD_PASS_RE) || (pass_type == `VMD_PASS_MF);

  // Antenna octets per RE: A / 8 rounded up
  wire [3:0] pass_octets = {1'b0, pass_antennas[5:3]} + {3'd0, pass_antennas[2:0] != 3'd0} +
      {pass_antennas[6], 3'd0};

  // Start the pops in the cycle after acceptance
  wire pop_start = accept && pass_samples;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_active_reg <= 1'b0;
      lane_pop <= 1'b0;
      lane_pop_tag <= {`VMD_LANE_POP_TAG_W{1'b0}};
    end else begin
      if (pop_start) begin
        pop_active_reg <= 1'b1;
      end else if (step_end && (pop_res_left_reg <= (4'd1 << step_res_log))) begin
        pop_active_reg <= 1'b0;
      end
      lane_pop <= emit && (!pop_shifted_reg || hi_valid);
      lane_pop_tag <= {
        emit,
        emit && step_end,
        pop_shifted_reg,
        emit,
        lo_dest,
        pop_antenna_reg,
        emit && hi_valid,
        hi_dest,
        hi_antenna,
        pop_slot_reg
      };
    end
  end

  always @(posedge clk) begin
    if (pop_start) begin
      pop_cycle_reg <= 2'd0;
      pop_res_left_reg <= GROUP_RES[3:0];
      pop_shifted_reg <= 1'b0;
      pop_octets_reg <= pass_octets;
      pop_copies_log_reg <= pass_copies_log;
      pop_octet_log_reg <= (pass_span_log > 3'd3) ? pass_span_log - 3'd3 : 3'd0;
      pop_slot_reg <= pass_slot;
      pop_copy_reg <= 3'd0;
      pop_antenna_reg <= 3'd0;
    end else if (pop_active_reg) begin
      pop_cycle_reg <= pop_cycle_reg + 1'b1;
      if (step_end) begin
        pop_res_left_reg <= pop_res_left_reg - (4'd1 << step_res_log);
        pop_shifted_reg <= pop_shifted_reg ^ step_halves[0];
        pop_copy_reg <= 3'd0;
        pop_antenna_reg <= 3'd0;
      end else if (emit) begin
        pop_copy_reg <= next_copy;
        pop_antenna_reg <= next_antenna;
      end
    end
  end

  // Report a pass once its last op has read its operands
  wire                   done_valid;
  wire [`VMD_PASS_W-1:0] done_type;
  wire                   done_hreg;

  vmd_array_pipe #(
      .WIDTH(`VMD_PASS_W + 2),
      .DEPTH(OP_READ_DELAY)
  ) u_done_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({op_valid && op_pass_last, op_type, op_hreg}),
      .out_data({done_valid, done_type, done_hreg})
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_done_valid <= 1'b0;
      pass_done_type  <= `VMD_PASS_GRAM;
      pass_done_hreg  <= 1'b0;
    end else begin
      pass_done_valid <= done_valid;
      pass_done_type  <= done_type;
      pass_done_hreg  <= done_hreg;
    end
  end

  // Count passes that hold each H register
  wire accept_h = accept && (pass_type != `VMD_PASS_RE) && (pass_type != `VMD_PASS_ITER);
  wire done_h = pass_done_valid && (pass_done_type != `VMD_PASS_RE) &&
      (pass_done_type != `VMD_PASS_ITER);
  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < 2; reg_index = reg_index + 1) begin : g_hreg
      reg  [3:0] users_reg;
      wire       add = accept_h && (pass_hreg == reg_index);
      wire       sub = done_h && (pass_done_hreg == reg_index);

      always @(posedge clk) begin
        if (!rst_n) begin
          users_reg <= 4'd0;
        end else if (add && !sub) begin
          users_reg <= users_reg + 1'b1;
        end else if (sub && !add) begin
          users_reg <= users_reg - 1'b1;
        end
      end

      assign hreg_busy[reg_index] = (users_reg != 4'd0);
    end
  endgenerate

endmodule
