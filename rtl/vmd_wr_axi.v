// Write engine AXI4 write master

`include "vmd_defs.vh"

module vmd_wr_axi #(
    parameter BURST_BEATS = 16,
    parameter MAX_OUTSTANDING = 128,
    parameter UE_BYTES_W = 11,
    parameter STAGE_AW = 6,
    parameter CMD_W = 2 + `VMD_SLOT_W + 64 + 52 + UE_BYTES_W + STAGE_AW
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       abort,
    input  wire [     `VMD_SLOTS-1:0] job_cancel,
    input  wire                       ports_ready,
    input  wire [                3:0] awcache,
    input  wire [                2:0] awprot,
    // Write commands
    input  wire                       cmd_valid,
    output wire                       cmd_ready,
    input  wire [          CMD_W-1:0] cmd_data,
    // SINR record payloads, in command order
    input  wire [              255:0] payload_data,
    output wire                       payload_pop,
    // Staging RAM read port
    output wire                       stage_rd_en,
    output wire [       STAGE_AW-1:0] stage_rd_addr,
    input  wire [`VMD_AXI_DATA_W-1:0] stage_rd_data,
    output wire                       release_valid,
    output wire [                4:0] release_beats,
    // Completion records
    input  wire                       cpl_valid,
    output wire                       cpl_ready,
    input  wire [`VMD_AXI_ADDR_W-1:0] cpl_addr,
    input  wire [`VMD_AXI_DATA_W-1:0] cpl_data,
    output reg                        cpl_done_valid,
    output reg                        cpl_done_err,
    // Job ends
    output reg                        wr_job_done_valid,
    output reg  [    `VMD_SLOT_W-1:0] wr_job_done_slot,
    output reg                        wr_job_done_err,
    output reg  [                1:0] wr_job_err_resp,
    output reg  [`VMD_AXI_ADDR_W-1:0] wr_job_err_addr,
    output reg  [               31:0] wr_job_llr_bytes,
    // Data write responses, and the LLR bytes of every slot answered OKAY so far
    output reg                        wr_resp_valid,
    output reg  [    `VMD_SLOT_W-1:0] wr_resp_slot,
    output reg                        wr_resp_err,
    output reg  [                1:0] wr_resp_code,
    output wire [`VMD_AXI_ADDR_W-1:0] wr_resp_addr,
    output wire [  `VMD_SLOTS*32-1:0] wr_llr_bytes,
    // AXI4 write channels
    output wire [  `VMD_AXI_ID_W-1:0] m_axi_awid,
    output reg  [`VMD_AXI_ADDR_W-1:0] m_axi_awaddr,
    output reg  [ `VMD_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_awlock,
    output reg  [                3:0] m_axi_awcache,
    output reg  [                2:0] m_axi_awprot,
    output reg                        m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`VMD_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`VMD_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    // One ID, so responses return in issue order
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `VMD_AXI_ID_W-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output reg                        m_axi_bready,
    output wire                       idle
);

  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam STRB_W = `VMD_AXI_STRB_W;
  localparam KIND_LLR = 2'd0;
  localparam KIND_SINR = 2'd1;
  localparam KIND_CPL = 2'd2;
  localparam KIND_END = 2'd3;
  localparam OUT_W = $clog2(MAX_OUTSTANDING + 1);
  // W records of about two groups of 16 UEs, which drain without waiting for responses
  localparam W_DEPTH = ((MAX_OUTSTANDING < 32) ? MAX_OUTSTANDING : 32) + 2;
  localparam W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam W_REC_W = 1 + 2 + 4 + 5 + 5 + STAGE_AW + 6 + 6 + 1 + 1;
  localparam BEAT_DEPTH = 4;
  localparam [OUT_W-1:0] OUT_LIMIT = MAX_OUTSTANDING;
  localparam [6:0] BURST_LIMIT = BURST_BEATS;

  assign m_axi_awid    = {`VMD_AXI_ID_W{1'b0}};
  assign m_axi_awsize  = `VMD_AXI_SIZE_BEAT;
  assign m_axi_awburst = `VMD_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;

  // Fields and flags that this unit does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_end_in_ready;
  wire [2:0] unused_end_count;
  wire unused_beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unpack the command at the head
  wire [1:0] head_kind = cmd_data[CMD_W-1-:2];
  wire [`VMD_SLOT_W-1:0] head_slot = cmd_data[CMD_W-3-:`VMD_SLOT_W];
  wire [63:0] head_addr = cmd_data[CMD_W-3-`VMD_SLOT_W-:64];
  wire [51:0] head_page_next = cmd_data[UE_BYTES_W+STAGE_AW+:52];
  wire [UE_BYTES_W-1:0] head_bytes = cmd_data[STAGE_AW+:UE_BYTES_W];
  wire [STAGE_AW-1:0] head_stage_start = cmd_data[0+:STAGE_AW];

  // Completion record holding
  reg cpl_busy_reg;
  reg cpl_ready_reg;
  reg cpl_pending_reg;
  reg [63:0] cpl_addr_reg;
  reg [51:0] cpl_page_next_reg;
  reg [DATA_W-1:0] cpl_data_reg;
  wire cpl_take;

  // Burst split state
  reg cur_valid_reg;
  reg [1:0] cur_kind_reg;
  reg [`VMD_SLOT_W-1:0] cur_slot_reg;
  reg [63:0] cur_addr_reg;
  reg [51:0] cur_page_next_reg;
  reg [UE_BYTES_W-1:0] cur_bytes_reg;
  reg [STAGE_AW-1:0] cur_stage_start_reg;
  reg [4:0] cur_total_reg;
  reg [4:0] cur_stage_beats_reg;
  reg [5:0] cur_end_lane_reg;
  reg [4:0] cur_beat_reg;
  reg [5:0] cur_page_beat_reg;
  reg cur_next_page_reg;
  reg [UE_BYTES_W-1:0] cur_done_reg;

  // Per-slot accounting
  reg [OUT_W-1:0] outstanding_reg[0:3];
  reg error_reg[0:3];
  reg [1:0] error_resp_reg[0:3];
  reg [63:0] error_addr_reg[0:3];
  reg [31:0] llr_bytes_reg[0:3];
  reg [OUT_W-1:0] outstanding_total_reg;

  // W record queue fill, which the load no longer needs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W_COUNT_W-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire w_in_ready;

  // Next burst of the current chunk
  wire [5:0] lane = cur_addr_reg[5:0];
  wire [4:0] remain = cur_total_reg - cur_beat_reg;
  wire [6:0] to_page_end = 7'd64 - {1'b0, cur_page_beat_reg};
  wire [6:0] beats_first = (to_page_end < BURST_LIMIT) ? to_page_end : BURST_LIMIT;
  wire [6:0] beats = ({2'b00, remain} < beats_first) ? {2'b00, remain} : beats_first;
  wire burst_last = ({2'b00, remain} == beats);
  wire [51:0] burst_page = cur_next_page_reg ? cur_page_next_reg : cur_addr_reg[63:12];
  wire [5:0] beat_reach = {1'b0, cur_beat_reg} + beats[5:0];
  wire [11:0] burst_reach = {beat_reach, 6'd0} - {6'd0, lane};
  wire [UE_BYTES_W-1:0] burst_end =
      (burst_reach > {1'b0, cur_bytes_reg}) ? cur_bytes_reg : burst_reach[UE_BYTES_W-1:0];
  wire [6:0] page_beat_sum = {1'b0, cur_page_beat_reg} + beats;

  // Cancel flags of every slot index, none for the unused fourth
  wire [3:0] cancel = {{(4 - `VMD_SLOTS) {1'b0}}, job_cancel};

  wire data_kind = (cur_kind_reg == KIND_LLR) || (cur_kind_reg == KIND_SINR);
  wire drop = cur_valid_reg && data_kind &&
      (abort || error_reg[cur_slot_reg] || cancel[cur_slot_reg]);
  wire needs_marker =
      (cur_kind_reg == KIND_LLR) ? (cur_beat_reg < cur_stage_beats_reg) : (cur_beat_reg == 5'd0);
  wire aw_free = !m_axi_awvalid || m_axi_awready;
  wire room = (outstanding_total_reg != OUT_LIMIT) && w_in_ready;
  wire burst_go = cur_valid_reg && !drop && aw_free && room;
  wire drop_go = drop && !m_axi_awvalid && (!needs_marker || w_in_ready);
  wire cur_finish = (burst_go && burst_last) || drop_go;
  wire load_free = !cur_valid_reg || cur_finish;
  wire load_cpl = load_free && cpl_pending_reg;
  wire load_cmd = load_free && !cpl_pending_reg && cmd_valid && (head_kind != KIND_END);
  wire take_end = load_free && !cpl_pending_reg && cmd_valid && (head_kind == KIND_END);
  wire end_push = take_end && !abort;

  assign cmd_ready = load_cmd || take_end;
  assign cpl_take  = load_cpl;

  // Load the next chunk
  wire [63:0] load_addr = load_cpl ? cpl_addr_reg : head_addr;
  wire [UE_BYTES_W-1:0] load_bytes = load_cpl ? `VMD_CPL_BYTES : head_bytes;
  wire [10:0] load_reach = {5'd0, load_addr[5:0]} + load_bytes + 11'd63;
  wire [10:0] load_stage = load_bytes + 11'd63;
  wire [5:0] load_end_lane = load_addr[5:0] + load_bytes[5:0] - 6'd1;

  // Low bits of the beat counts and the start beat, which the page counter replaces
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] unused_reach_low = load_reach[5:0];
  wire [5:0] unused_stage_low = load_stage[5:0];
  wire [5:0] unused_page_beat = cur_addr_reg[11:6];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid_reg <= 1'b0;
    end else if (load_free) begin
      cur_valid_reg <= load_cpl || load_cmd;
    end
  end

  always @(posedge clk) begin
    if (load_cpl || load_cmd) begin
      cur_kind_reg        <= load_cpl ? KIND_CPL : head_kind;
      cur_slot_reg        <= head_slot;
      cur_addr_reg        <= load_addr;
      cur_page_next_reg   <= load_cpl ? cpl_page_next_reg : head_page_next;
      cur_bytes_reg       <= load_bytes;
      cur_stage_start_reg <= head_stage_start;
      cur_total_reg       <= load_reach[10:6];
      cur_stage_beats_reg <= load_stage[10:6];
      cur_end_lane_reg    <= load_end_lane;
      cur_beat_reg        <= 5'd0;
      cur_page_beat_reg   <= load_addr[11:6];
      cur_next_page_reg   <= 1'b0;
      cur_done_reg        <= {UE_BYTES_W{1'b0}};
    end else if (burst_go) begin
      cur_beat_reg      <= cur_beat_reg + beats[4:0];
      cur_page_beat_reg <= page_beat_sum[5:0];
      cur_next_page_reg <= cur_next_page_reg || page_beat_sum[6];
      cur_done_reg      <= burst_end;
    end
  end

  // Load the address; the W and B records go out with the load, so W never waits for AWREADY
  wire [W_REC_W-1:0] burst_w_rec = {
    1'b0,
    cur_kind_reg,
    beats[3:0] - 4'd1,
    cur_beat_reg,
    cur_stage_beats_reg,
    cur_stage_start_reg,
    lane,
    cur_end_lane_reg,
    burst_last,
    (cur_kind_reg == KIND_SINR) && (cur_beat_reg == 5'd0)
  };
  wire [5:0] burst_lane = (cur_beat_reg == 5'd0) ? lane : 6'd0;
  wire [UE_BYTES_W-1:0] burst_bytes = burst_end - cur_done_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_axi_awvalid <= 1'b0;
    end else if (aw_free) begin
      m_axi_awvalid <= burst_go;
    end
  end

  always @(posedge clk) begin
    if (burst_go) begin
      m_axi_awaddr  <= {burst_page, cur_page_beat_reg, 6'd0};
      m_axi_awlen   <= {1'b0, beats} - 8'd1;
      m_axi_awcache <= awcache;
      m_axi_awprot  <= awprot;
    end
  end

  // W record queue, with markers for dropped chunks that still own ring beats or a payload
  wire marker_push = drop_go && needs_marker;
  wire [W_REC_W-1:0] marker_rec = {
    1'b1,
    cur_kind_reg,
    4'd0,
    cur_beat_reg,
    cur_stage_beats_reg,
    {STAGE_AW{1'b0}},
    6'd0,
    6'd0,
    1'b0,
    (cur_kind_reg == KIND_SINR) && (cur_beat_reg == 5'd0)
  };
  wire w_head_valid;
  wire [W_REC_W-1:0] w_head;
  wire w_head_pop;

  vmd_fifo #(
      .WIDTH(W_REC_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (burst_go || marker_push),
      .in_ready (w_in_ready),
      .in_data  (burst_go ? burst_w_rec : marker_rec),
      .out_valid(w_head_valid),
      .out_ready(w_head_pop),
      .out_data (w_head),
      .count    (w_count)
  );

  // Response records
  wire                   b_handshake = m_axi_bvalid && m_axi_bready;
  wire [            1:0] b_kind;
  wire [`VMD_SLOT_W-1:0] b_slot;
  wire [ UE_BYTES_W-1:0] b_bytes;
  wire [           63:0] b_addr;
  wire                   b_data = b_handshake && (b_kind != KIND_CPL);
  wire                   b_fail = m_axi_bresp[1];

  vmd_wr_resp #(
      .DEPTH     (MAX_OUTSTANDING),
      .UE_BYTES_W(UE_BYTES_W)
  ) u_resp (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (burst_go),
      .push_kind (cur_kind_reg),
      .push_slot (cur_slot_reg),
      .push_addr ({burst_page, cur_page_beat_reg, burst_lane}),
      .push_bytes(burst_bytes),
      .pop       (b_handshake),
      .head_kind (b_kind),
      .head_slot (b_slot),
      .head_bytes(b_bytes),
      .pop_addr  (b_addr)
  );

  // Walk the W beats of each burst
  wire                w_marker = w_head[W_REC_W-1];
  wire [         1:0] w_kind = w_head[W_REC_W-2-:2];
  wire [         3:0] w_beats_m1 = w_head[W_REC_W-4-:4];
  wire [         4:0] w_first_beat = w_head[W_REC_W-8-:5];
  wire [         4:0] w_stage_beats = w_head[W_REC_W-13-:5];
  wire [STAGE_AW-1:0] w_stage_start = w_head[W_REC_W-18-:STAGE_AW];
  wire [         5:0] w_lane = w_head[8+:6];
  wire [         5:0] w_end_lane = w_head[2+:6];
  wire                w_chunk_last = w_head[1];
  wire                w_pop_payload = w_head[0];

  reg  [         3:0] w_index_reg;
  reg                 w1_valid_reg;
  reg                 w1_push_reg;
  reg  [         1:0] w1_kind_reg;
  reg  [         5:0] w1_lane_reg;
  reg                 w1_first_reg;
  reg                 w1_end_reg;
  reg  [         5:0] w1_end_lane_reg;
  reg                 w1_last_reg;
  reg                 w1_pop_payload_reg;
  reg                 w2_valid_reg;
  reg  [         5:0] w2_lane_reg;
  reg                 w2_first_reg;
  reg                 w2_end_reg;
  reg  [         5:0] w2_end_lane_reg;
  reg                 w2_last_reg;
  reg  [  DATA_W-1:0] w2_data_reg;
  reg  [  DATA_W-1:0] previous_reg;

  wire [         2:0] beat_count;
  wire [         4:0] w_beat = w_first_beat + {1'b0, w_index_reg};
  wire                w_credit = ({1'b0, beat_count} + w1_push_reg + w2_valid_reg) < BEAT_DEPTH;
  wire                w_issue = w_head_valid && w_credit;
  wire                w_burst_end = w_marker || (w_index_reg == w_beats_m1);

  assign w_head_pop    = w_issue && w_burst_end;
  assign stage_rd_en   = w_issue && !w_marker && (w_kind == KIND_LLR) && (w_beat < w_stage_beats);
  assign stage_rd_addr = w_stage_start + {{(STAGE_AW - 5) {1'b0}}, w_beat};
  // Free ring beats as they are read, and the unread rest of a dropped chunk
  wire w_marker_beats = w_marker && (w_kind == KIND_LLR) && (w_first_beat < w_stage_beats);

  assign release_valid = stage_rd_en || (w_issue && w_marker_beats);
  assign release_beats = w_marker ? (w_stage_beats - w_first_beat) : 5'd1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w_index_reg  <= 4'd0;
      w1_valid_reg <= 1'b0;
      w1_push_reg  <= 1'b0;
      w2_valid_reg <= 1'b0;
    end else begin
      if (w_issue) w_index_reg <= w_burst_end ? 4'd0 : w_index_reg + 4'd1;
      w1_valid_reg <= w_issue;
      w1_push_reg  <= w_issue && !w_marker;
      w2_valid_reg <= w1_push_reg;
    end
  end

  always @(posedge clk) begin
    if (w_issue) begin
      w1_kind_reg        <= w_kind;
      w1_lane_reg        <= w_lane;
      w1_first_reg       <= (w_beat == 5'd0);
      w1_end_reg         <= w_chunk_last && w_burst_end;
      w1_end_lane_reg    <= w_end_lane;
      w1_last_reg        <= w_burst_end;
      w1_pop_payload_reg <= w_pop_payload && (w_index_reg == 4'd0);
    end
  end

  // Pick the beat source and rotate it to the address lanes
  wire [DATA_W-1:0] w1_source = (w1_kind_reg == KIND_CPL) ? cpl_data_reg :
      (w1_kind_reg == KIND_SINR) ? {256'd0, payload_data} : stage_rd_data;
  wire [DATA_W-1:0] w1_rotated = (w1_source << (8 * w1_lane_reg)) |
      (w1_source >> (DATA_W - 8 * w1_lane_reg));

  assign payload_pop = w1_valid_reg && w1_pop_payload_reg;

  always @(posedge clk) begin
    if (w1_push_reg) begin
      w2_lane_reg     <= w1_lane_reg;
      w2_first_reg    <= w1_first_reg;
      w2_end_reg      <= w1_end_reg;
      w2_end_lane_reg <= w1_end_lane_reg;
      w2_last_reg     <= w1_last_reg;
      w2_data_reg     <= w1_rotated;
    end
  end

  // Merge with the previous beat of the chunk and form the strobes
  wire [STRB_W-1:0] high_lanes = {STRB_W{1'b1}} << w2_lane_reg;
  wire [STRB_W-1:0] low_lanes = ~({STRB_W{1'b1}} << ({1'b0, w2_end_lane_reg} + 7'd1));
  wire [STRB_W-1:0] strobe = (w2_first_reg ? high_lanes : {STRB_W{1'b1}}) &
      (w2_end_reg ? low_lanes : {STRB_W{1'b1}});
  wire [DATA_W-1:0] beat_data;

  genvar gb;
  generate
    for (gb = 0; gb < STRB_W; gb = gb + 1) begin : g_lane
      assign beat_data[8*gb+:8] = high_lanes[gb] ? w2_data_reg[8*gb+:8] : previous_reg[8*gb+:8];
    end
  endgenerate

  always @(posedge clk) begin
    if (w2_valid_reg) previous_reg <= w2_data_reg;
  end

  vmd_fifo #(
      .WIDTH(DATA_W + STRB_W + 1),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (w2_valid_reg),
      .in_ready (unused_beat_in_ready),
      .in_data  ({w2_last_reg, strobe, beat_data}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wlast, m_axi_wstrb, m_axi_wdata}),
      .count    (beat_count)
  );

  // Completion record intake
  assign cpl_ready = ports_ready && !cpl_busy_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cpl_busy_reg    <= 1'b0;
      cpl_ready_reg   <= 1'b0;
      cpl_pending_reg <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) cpl_busy_reg <= 1'b1;
      else if (b_handshake && (b_kind == KIND_CPL)) cpl_busy_reg <= 1'b0;
      cpl_ready_reg <= cpl_valid && cpl_ready;
      if (cpl_ready_reg) cpl_pending_reg <= 1'b1;
      else if (cpl_take) cpl_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cpl_valid && cpl_ready) begin
      cpl_addr_reg <= cpl_addr;
      cpl_data_reg <= cpl_data;
    end
    cpl_page_next_reg <= cpl_addr_reg[63:12] + 52'd1;
  end

  // Responses
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_axi_bready   <= 1'b0;
      cpl_done_valid <= 1'b0;
      cpl_done_err   <= 1'b0;
    end else begin
      m_axi_bready   <= 1'b1;
      cpl_done_valid <= b_handshake && (b_kind == KIND_CPL);
      cpl_done_err   <= b_handshake && (b_kind == KIND_CPL) && b_fail;
    end
  end

  // Job ends wait in order for their responses and for the slot's late response stage
  reg late_valid_reg;
  reg late_fail_reg;
  reg late_count_reg;
  reg [`VMD_SLOT_W-1:0] late_slot_reg;
  reg [UE_BYTES_W-1:0] late_bytes_reg;
  wire end_valid;
  wire [`VMD_SLOT_W-1:0] end_slot;
  wire done_go = end_valid && (outstanding_reg[end_slot] == {OUT_W{1'b0}}) &&
      !(late_valid_reg && (late_slot_reg == end_slot));

  vmd_fifo #(
      .WIDTH(`VMD_SLOT_W),
      .DEPTH(4)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (end_push),
      .in_ready (unused_end_in_ready),
      .in_data  (head_slot),
      .out_valid(end_valid),
      .out_ready(done_go),
      .out_data (end_slot),
      .count    (unused_end_count)
  );

  // Count bursts and bytes per slot
  wire aw_load_data = burst_go && data_kind;
  integer s;

  // Count OKAY LLR bytes and take a first failure's address from the RAM one cycle after the
  // response, so that the byte add has its own stage after the record queue's head mux
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      late_valid_reg <= 1'b0;
    end else begin
      late_valid_reg <= b_data;
    end
  end

  always @(posedge clk) begin
    if (b_data) begin
      late_fail_reg  <= b_fail && !error_reg[b_slot];
      late_count_reg <= !b_fail && (b_kind == KIND_LLR);
      late_slot_reg  <= b_slot;
      late_bytes_reg <= b_bytes;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding_total_reg <= {OUT_W{1'b0}};
      for (s = 0; s < 4; s = s + 1) begin
        outstanding_reg[s] <= {OUT_W{1'b0}};
        error_reg[s]       <= 1'b0;
        error_resp_reg[s]  <= 2'b00;
        error_addr_reg[s]  <= 64'd0;
        llr_bytes_reg[s]   <= 32'd0;
      end
    end else begin
      outstanding_total_reg <= outstanding_total_reg + burst_go - b_handshake;
      for (s = 0; s < 4; s = s + 1) begin
        outstanding_reg[s] <= outstanding_reg[s] + (aw_load_data && (cur_slot_reg == s[1:0])) -
            (b_data && (b_slot == s[1:0]));
        if (done_go && (end_slot == s[1:0])) begin
          error_reg[s]      <= 1'b0;
          error_resp_reg[s] <= 2'b00;
          error_addr_reg[s] <= 64'd0;
          llr_bytes_reg[s]  <= 32'd0;
        end else if (b_data && (b_slot == s[1:0])) begin
          if (b_fail && !error_reg[s]) begin
            error_reg[s]      <= 1'b1;
            error_resp_reg[s] <= m_axi_bresp;
          end
        end
        if (late_valid_reg && (late_slot_reg == s[1:0])) begin
          if (late_fail_reg) error_addr_reg[s] <= b_addr;
          if (late_count_reg) begin
            llr_bytes_reg[s] <= llr_bytes_reg[s] + {{(32 - UE_BYTES_W) {1'b0}}, late_bytes_reg};
          end
        end
      end
    end
  end

  // Report job ends and data responses
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_job_done_valid <= 1'b0;
      wr_resp_valid     <= 1'b0;
    end else begin
      wr_job_done_valid <= done_go;
      wr_resp_valid     <= b_data;
    end
  end

  always @(posedge clk) begin
    if (b_data) begin
      wr_resp_slot <= b_slot;
      wr_resp_err  <= b_fail;
      wr_resp_code <= m_axi_bresp;
    end
  end

  // The record's address arrives from the RAM in the cycle of wr_resp_valid
  assign wr_resp_addr = b_addr;

  genvar gs;
  generate
    for (gs = 0; gs < `VMD_SLOTS; gs = gs + 1) begin : g_slot_bytes
      assign wr_llr_bytes[32*gs+:32] = llr_bytes_reg[gs];
    end
  endgenerate

  always @(posedge clk) begin
    if (done_go) begin
      wr_job_done_slot <= end_slot;
      wr_job_done_err  <= error_reg[end_slot];
      wr_job_err_resp  <= error_resp_reg[end_slot];
      wr_job_err_addr  <= error_addr_reg[end_slot];
      wr_job_llr_bytes <= llr_bytes_reg[end_slot];
    end
  end

  assign idle = !cur_valid_reg && !m_axi_awvalid && !w_head_valid && !w1_valid_reg &&
      !w2_valid_reg && !m_axi_wvalid && (outstanding_total_reg == {OUT_W{1'b0}}) &&
      !late_valid_reg &&
      !cpl_busy_reg && !cmd_valid;

endmodule
