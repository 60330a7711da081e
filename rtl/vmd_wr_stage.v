// Write engine LLR gather and staging

`include "vmd_defs.vh"

module vmd_wr_stage #(
    parameter UE_BYTES_W = 11,
    parameter STAGE_AW = 7,
    parameter GROUP_DEPTH = 4,
    parameter QUEUE_DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       abort,
    input  wire                       ports_ready,
    // LLR words from the demapper
    input  wire                       llr_valid,
    output wire                       llr_ready,
    input  wire [    `VMD_SLOT_W-1:0] llr_slot,
    input  wire [     `VMD_PRB_W-1:0] llr_prb_index,
    input  wire [     `VMD_SYM_W-1:0] llr_symbol_index,
    input  wire [                3:0] llr_layer0,
    input  wire [                3:0] llr_layers,
    input  wire [`VMD_AXI_DATA_W-1:0] llr_data,
    input  wire                       llr_group_last,
    input  wire                       llr_job_end,
    // Layout tables of the three slots
    input  wire [           3*64-1:0] table_layer_ue,
    input  wire [           3*64-1:0] table_ue_first,
    input  wire [           3*64-1:0] table_ue_last,
    input  wire [           3*64-1:0] table_ue_qm,
    input  wire [3*16*UE_BYTES_W-1:0] table_ue_bytes,
    input  wire [           3*80-1:0] table_ue_offset,
    input  wire [            3*6-1:0] table_group_beats,
    // Staging RAM write port
    output reg                        stage_wr_en,
    output reg  [       STAGE_AW-1:0] stage_wr_addr,
    output reg  [`VMD_AXI_DATA_W-1:0] stage_wr_data,
    // Staging beats released by the W channel
    input  wire                       release_valid,
    input  wire [                4:0] release_beats,
    // Finished groups and job ends
    output wire                       group_valid,
    input  wire                       group_ready,
    output wire [    `VMD_SLOT_W-1:0] group_slot,
    output wire [       STAGE_AW-1:0] group_base,
    output wire [     `VMD_SYM_W-1:0] group_symbol,
    output wire [     `VMD_PRB_W-1:0] group_prb,
    output wire                       group_job_end,
    output wire                       idle
);

  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam IN_W = 2 + `VMD_SLOT_W + `VMD_PRB_W + `VMD_SYM_W + 4 + 4 + DATA_W;
  localparam LANES = 8;
  localparam TAG_W = $clog2(GROUP_DEPTH);
  localparam CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam COUNT_W = $clog2(QUEUE_DEPTH) + 1;
  localparam [STAGE_AW:0] RING_BEATS = 1 << STAGE_AW;
  localparam [TAG_W:0] GROUP_ENTRIES = GROUP_DEPTH;
  localparam [CREDIT_W:0] QUEUE_ROOM = QUEUE_DEPTH;

  // Input queue
  wire            in_push;
  wire            in_ready;
  wire            head_valid;
  wire            head_pop;
  wire [IN_W-1:0] head_data;
  wire [     1:0] in_count;
  reg             llr_ready_reg;

  // Register the ready from the queue fill of the next cycle. Under abort every word is taken
  // and dropped. The ready follows the abort level a cycle late, which only delays the drain,
  // because the flush that ends an abort comes while the demapper holds no word.
  wire [     1:0] in_count_next = flush ? 2'd0 : in_count + {1'b0, in_push} - {1'b0, head_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_ready_reg <= 1'b0;
    end else begin
      llr_ready_reg <= ports_ready && (abort || (in_count_next != 2'd2));
    end
  end

  assign llr_ready = llr_ready_reg;
  assign in_push   = llr_valid && llr_ready_reg && !abort && in_ready;

  vmd_fifo #(
      .WIDTH(IN_W),
      .DEPTH(2)
  ) u_in_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(in_push),
      .in_ready(in_ready),
      .in_data({
        llr_job_end,
        llr_group_last,
        llr_slot,
        llr_prb_index,
        llr_symbol_index,
        llr_layer0,
        llr_layers,
        llr_data
      }),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_data),
      .count(in_count)
  );

  wire                   head_job_end = head_data[IN_W-1];
  wire                   head_group_last = head_data[IN_W-2];
  wire [`VMD_SLOT_W-1:0] head_slot = head_data[IN_W-3-:`VMD_SLOT_W];
  wire [ `VMD_PRB_W-1:0] head_prb = head_data[DATA_W+8+`VMD_SYM_W+:`VMD_PRB_W];
  wire [ `VMD_SYM_W-1:0] head_symbol = head_data[DATA_W+8+:`VMD_SYM_W];
  wire [            3:0] head_layer0 = head_data[DATA_W+4+:4];
  wire [            3:0] head_layers = head_data[DATA_W+:4];
  wire [            3:0] head_word_last = head_layer0 + head_layers - 4'd1;
  wire [           63:0] head_layer_ue = table_layer_ue[64*head_slot+:64];

  // Decode 1: UEs of the word's first and last layer
  reg                    d1_valid_reg;
  reg                    d1_job_end_reg;
  reg                    d1_group_last_reg;
  reg  [`VMD_SLOT_W-1:0] d1_slot_reg;
  reg  [ `VMD_PRB_W-1:0] d1_prb_reg;
  reg  [ `VMD_SYM_W-1:0] d1_symbol_reg;
  reg  [            3:0] d1_layer0_reg;
  reg  [            3:0] d1_word_last_reg;
  reg  [            3:0] d1_ue_first_reg;
  reg  [            3:0] d1_ue_last_reg;
  reg  [     DATA_W-1:0] d1_word_reg;

  wire                   d2_load;
  wire                   d1_free = !d1_valid_reg || d2_load;
  wire                   d1_load = head_valid && !abort && d1_free;

  assign head_pop = head_valid && (abort || d1_free);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      d1_valid_reg <= 1'b0;
    end else if (d1_free) begin
      d1_valid_reg <= d1_load;
    end
  end

  always @(posedge clk) begin
    if (d1_load) begin
      d1_job_end_reg    <= head_job_end;
      d1_group_last_reg <= head_group_last;
      d1_slot_reg       <= head_slot;
      d1_prb_reg        <= head_prb;
      d1_symbol_reg     <= head_symbol;
      d1_layer0_reg     <= head_layer0;
      d1_word_last_reg  <= head_word_last;
      d1_ue_first_reg   <= head_layer_ue[4*head_layer0+:4];
      d1_ue_last_reg    <= head_layer_ue[4*head_word_last+:4];
      d1_word_reg       <= head_data[DATA_W-1:0];
    end
  end

  // Decode 2: the segment of every lane; lane m serves the word's UE u with u mod 8 = m
  wire [                63:0] d1_ue_first_table = table_ue_first[64*d1_slot_reg+:64];
  wire [                63:0] d1_ue_last_table = table_ue_last[64*d1_slot_reg+:64];
  wire [                63:0] d1_ue_qm_table = table_ue_qm[64*d1_slot_reg+:64];

  wire [           LANES-1:0] decode_on;
  wire [         4*LANES-1:0] decode_ue;
  wire [         3*LANES-1:0] decode_first;
  wire [         4*LANES-1:0] decode_qm;
  wire [         7*LANES-1:0] decode_length;
  wire [         5*LANES-1:0] decode_offset;
  wire [UE_BYTES_W*LANES-1:0] decode_bytes;

  genvar gm;
  generate
    for (gm = 0; gm < LANES; gm = gm + 1) begin : g_decode
      localparam [2:0] LANE = gm;
      wire [2:0] delta = LANE - d1_ue_first_reg[2:0];
      wire [4:0] ue_wide = {1'b0, d1_ue_first_reg} + {2'b00, delta};
      wire [3:0] ue = ue_wide[3:0];
      wire [3:0] first_layer = d1_ue_first_table[4*ue+:4];
      wire [3:0] last_layer = d1_ue_last_table[4*ue+:4];
      wire [3:0] qm = d1_ue_qm_table[4*ue+:4];
      wire [3:0] segment_first = (first_layer > d1_layer0_reg) ? first_layer : d1_layer0_reg;
      wire [3:0] segment_last = (last_layer < d1_word_last_reg) ? last_layer : d1_word_last_reg;
      wire [6:0] count = {3'd0, segment_last - segment_first + 4'd1};

      assign decode_on[gm] = !d1_job_end_reg && (ue_wide <= {1'b0, d1_ue_last_reg});
      assign decode_ue[4*gm+:4] = ue;
      assign decode_first[3*gm+:3] = segment_first[2:0] - d1_layer0_reg[2:0];
      assign decode_qm[4*gm+:4] = qm;
      assign decode_length[7*gm+:7] = (qm == 4'd2) ? (count << 1) :
                                      (qm == 4'd4) ? (count << 2) :
                                      (qm == 4'd6) ? ((count << 2) + (count << 1)) : (count << 3);
      assign decode_offset[5*gm+:5] = table_ue_offset[5*(16*d1_slot_reg+ue)+:5];
      assign decode_bytes[UE_BYTES_W*gm+:UE_BYTES_W] =
          table_ue_bytes[UE_BYTES_W*(16*d1_slot_reg+ue)+:UE_BYTES_W];
    end
  endgenerate

  reg                         d2_valid_reg;
  reg                         d2_job_end_reg;
  reg                         d2_group_last_reg;
  reg  [     `VMD_SLOT_W-1:0] d2_slot_reg;
  reg  [      `VMD_PRB_W-1:0] d2_prb_reg;
  reg  [      `VMD_SYM_W-1:0] d2_symbol_reg;
  reg  [                 5:0] d2_group_beats_reg;
  reg  [          DATA_W-1:0] d2_word_reg;
  reg  [           LANES-1:0] d2_on_reg;
  reg  [         4*LANES-1:0] d2_ue_reg;
  reg  [         3*LANES-1:0] d2_first_reg;
  reg  [         4*LANES-1:0] d2_qm_reg;
  reg  [         7*LANES-1:0] d2_length_reg;
  reg  [         5*LANES-1:0] d2_offset_reg;
  reg  [UE_BYTES_W*LANES-1:0] d2_bytes_reg;

  wire                        d2_take;
  wire                        d2_free = !d2_valid_reg || d2_take;

  assign d2_load = d1_valid_reg && d2_free;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      d2_valid_reg <= 1'b0;
    end else if (d2_free) begin
      d2_valid_reg <= d1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (d2_load) begin
      d2_job_end_reg     <= d1_job_end_reg;
      d2_group_last_reg  <= d1_group_last_reg;
      d2_slot_reg        <= d1_slot_reg;
      d2_prb_reg         <= d1_prb_reg;
      d2_symbol_reg      <= d1_symbol_reg;
      d2_group_beats_reg <= table_group_beats[6*d1_slot_reg+:6];
      d2_word_reg        <= d1_word_reg;
      d2_on_reg          <= decode_on;
      d2_ue_reg          <= decode_ue;
      d2_first_reg       <= decode_first;
      d2_qm_reg          <= decode_qm;
      d2_length_reg      <= decode_length;
      d2_offset_reg      <= decode_offset;
      d2_bytes_reg       <= decode_bytes;
    end
  end

  // Acceptance state
  reg [UE_BYTES_W-1:0] fill_reg[0:15];
  reg [CREDIT_W-1:0] credit_used_reg[0:LANES-1];
  reg in_group_reg;
  reg [STAGE_AW-1:0] next_base_reg;
  reg [STAGE_AW-1:0] group_base_reg;
  reg [TAG_W-1:0] group_tag_reg;
  reg [STAGE_AW:0] ring_used_reg;
  reg [TAG_W-1:0] table_head_reg;
  reg [TAG_W-1:0] table_tail_reg;
  reg [TAG_W:0] table_count_reg;

  wire group_start = !d2_job_end_reg && !in_group_reg;
  wire needs_entry = d2_job_end_reg || group_start;
  wire entry_ok = !needs_entry || (table_count_reg != GROUP_ENTRIES);
  wire [STAGE_AW:0] ring_need = ring_used_reg + {{(STAGE_AW - 5) {1'b0}}, d2_group_beats_reg};
  wire ring_ok = !group_start || (ring_need <= RING_BEATS);
  wire [STAGE_AW-1:0] word_base = group_start ? next_base_reg : group_base_reg;
  wire [TAG_W-1:0] word_tag = group_start ? table_tail_reg : group_tag_reg;

  // Per lane: position in the chunk, beat writes and credits
  wire [LANES-1:0] lane_ok;
  wire [LANES-1:0] lane_full;
  wire [LANES-1:0] lane_end;
  wire [LANES-1:0] lane_write0;
  wire [LANES-1:0] lane_write1;
  wire [6*LANES-1:0] lane_pos;
  wire [STAGE_AW*LANES-1:0] lane_addr;
  wire [UE_BYTES_W*LANES-1:0] lane_sum;
  wire [2*LANES-1:0] lane_need;
  wire accept;

  generate
    for (gm = 0; gm < LANES; gm = gm + 1) begin : g_accept
      wire                  ue_high = d2_ue_reg[4*gm+3];
      wire [UE_BYTES_W-1:0] fill = ue_high ? fill_reg[gm+8] : fill_reg[gm];
      wire [           6:0] length = d2_length_reg[7*gm+:7];
      wire [           6:0] reach = {1'b0, fill[5:0]} + length;
      wire [UE_BYTES_W-1:0] sum = fill + {{(UE_BYTES_W - 7) {1'b0}}, length};
      wire                  chunk_end = (sum == d2_bytes_reg[UE_BYTES_W*gm+:UE_BYTES_W]);
      wire                  on = d2_on_reg[gm];
      wire [    CREDIT_W:0] used = {1'b0, credit_used_reg[gm]};

      assign lane_pos[6*gm+:6] = fill[5:0];
      assign lane_full[gm] = reach[6];
      assign lane_end[gm] = chunk_end;
      assign lane_sum[UE_BYTES_W*gm+:UE_BYTES_W] = sum;
      assign lane_write0[gm] = on && (reach[6] || chunk_end);
      assign lane_write1[gm] = on && chunk_end && (reach > 7'd64);
      assign lane_need[2*gm+:2] = {1'b0, lane_write0[gm]} + {1'b0, lane_write1[gm]};
      assign lane_ok[gm] = (used + {{(CREDIT_W - 1) {1'b0}}, lane_need[2*gm+:2]}) <= QUEUE_ROOM;
      assign lane_addr[STAGE_AW*gm+:STAGE_AW] = word_base +
          {{(STAGE_AW - 5) {1'b0}}, d2_offset_reg[5*gm+:5]} +
          {{(STAGE_AW - UE_BYTES_W + 6) {1'b0}}, fill[UE_BYTES_W-1:6]};
    end
  endgenerate

  assign accept  = d2_valid_reg && !abort && (&lane_ok) && entry_ok && ring_ok;
  assign d2_take = d2_valid_reg && (abort || accept);

  wire claim = accept && group_start;
  wire alloc = accept && needs_entry;

  // Move the fill of each UE of the word, back to zero at its chunk's end
  always @(posedge clk) begin : fill_update
    integer u;
    for (u = 0; u < 16; u = u + 1) begin
      if (!rst_n || flush) begin
        fill_reg[u] <= {UE_BYTES_W{1'b0}};
      end else if (accept && d2_on_reg[u%LANES] && (d2_ue_reg[4*(u%LANES)+3] == (u >= LANES))) begin
        fill_reg[u] <= lane_end[u%LANES] ? {UE_BYTES_W{1'b0}} :
            lane_sum[UE_BYTES_W*(u%LANES)+:UE_BYTES_W];
      end
    end
  end

  // Open and close groups, claim ring space
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_group_reg   <= 1'b0;
      next_base_reg  <= {STAGE_AW{1'b0}};
      group_base_reg <= {STAGE_AW{1'b0}};
      group_tag_reg  <= {TAG_W{1'b0}};
      ring_used_reg  <= {(STAGE_AW + 1) {1'b0}};
    end else begin
      if (accept && !d2_job_end_reg) in_group_reg <= !d2_group_last_reg;
      if (claim) begin
        next_base_reg  <= next_base_reg + {{(STAGE_AW - 6) {1'b0}}, d2_group_beats_reg};
        group_base_reg <= next_base_reg;
        group_tag_reg  <= table_tail_reg;
      end
      ring_used_reg <= ring_used_reg +
          (claim ? {{(STAGE_AW - 5) {1'b0}}, d2_group_beats_reg} : {(STAGE_AW + 1) {1'b0}}) -
          (release_valid ? {{(STAGE_AW - 4) {1'b0}}, release_beats} : {(STAGE_AW + 1) {1'b0}});
    end
  end

  // Word for the lanes' compaction stage
  reg [DATA_W-1:0] c_word_reg;

  always @(posedge clk) begin
    if (accept) c_word_reg <= d2_word_reg;
  end

  // Gather lanes
  wire [         LANES-1:0] head_valid_lane;
  wire [STAGE_AW*LANES-1:0] head_addr_lane;
  wire [   TAG_W*LANES-1:0] head_tag_lane;
  wire [  DATA_W*LANES-1:0] head_data_lane;
  // Queue fills and two-beat pushes, read only by the checker and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ COUNT_W*LANES-1:0] queue_count_lane;
  wire [         LANES-1:0] double_push_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         LANES-1:0] idle_lane;
  wire [         LANES-1:0] pop;

  generate
    for (gm = 0; gm < LANES; gm = gm + 1) begin : g_lane
      vmd_wr_lane #(
          .STAGE_AW   (STAGE_AW),
          .TAG_W      (TAG_W),
          .QUEUE_DEPTH(QUEUE_DEPTH)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .issue        (accept && d2_on_reg[gm]),
          .issue_ue_high(d2_ue_reg[4*gm+3]),
          .issue_first  (d2_first_reg[3*gm+:3]),
          .issue_qm     (d2_qm_reg[4*gm+:4]),
          .issue_pos    (lane_pos[6*gm+:6]),
          .issue_full   (lane_full[gm]),
          .issue_write0 (lane_write0[gm]),
          .issue_write1 (lane_write1[gm]),
          .issue_addr   (lane_addr[STAGE_AW*gm+:STAGE_AW]),
          .issue_tag    (word_tag),
          .word         (c_word_reg),
          .head_valid   (head_valid_lane[gm]),
          .head_addr    (head_addr_lane[STAGE_AW*gm+:STAGE_AW]),
          .head_tag     (head_tag_lane[TAG_W*gm+:TAG_W]),
          .head_data    (head_data_lane[DATA_W*gm+:DATA_W]),
          .head_pop     (pop[gm]),
          .queue_count  (queue_count_lane[COUNT_W*gm+:COUNT_W]),
          .double_push  (double_push_lane[gm]),
          .idle         (idle_lane[gm])
      );
    end
  endgenerate

  // Write the oldest group's beat of the lowest lane, or any lane's beat if none is of that group
  wire [LANES-1:0] head_oldest;

  generate
    for (gm = 0; gm < LANES; gm = gm + 1) begin : g_oldest
      assign head_oldest[gm] = head_valid_lane[gm] &&
          (head_tag_lane[TAG_W*gm+:TAG_W] == table_head_reg);
    end
  endgenerate

  wire [LANES-1:0] candidates = (head_oldest != {LANES{1'b0}}) ? head_oldest : head_valid_lane;
  wire             write_any = (head_valid_lane != {LANES{1'b0}});

  assign pop = candidates & ~(candidates -{{(LANES - 1) {1'b0}}, 1'b1});

  reg [  DATA_W-1:0] pick_data;
  reg [STAGE_AW-1:0] pick_addr;
  reg [   TAG_W-1:0] pick_tag;

  always @(*) begin : pick_mux
    integer k;
    pick_data = {DATA_W{1'b0}};
    pick_addr = {STAGE_AW{1'b0}};
    pick_tag  = {TAG_W{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      pick_data = pick_data | (head_data_lane[DATA_W*k+:DATA_W] & {DATA_W{pop[k]}});
      pick_addr = pick_addr | (head_addr_lane[STAGE_AW*k+:STAGE_AW] & {STAGE_AW{pop[k]}});
      pick_tag  = pick_tag | (head_tag_lane[TAG_W*k+:TAG_W] & {TAG_W{pop[k]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_wr_en <= 1'b0;
    end else begin
      stage_wr_en <= write_any;
    end
  end

  always @(posedge clk) begin
    if (write_any) begin
      stage_wr_addr <= pick_addr;
      stage_wr_data <= pick_data;
    end
  end

  // Return a lane's credit with its write
  always @(posedge clk) begin : credit_update
    integer k;
    for (k = 0; k < LANES; k = k + 1) begin
      if (!rst_n || flush) begin
        credit_used_reg[k] <= {CREDIT_W{1'b0}};
      end else begin
        credit_used_reg[k] <= credit_used_reg[k] +
            (accept ? {{(CREDIT_W - 2) {1'b0}}, lane_need[2*k+:2]} : {CREDIT_W{1'b0}}) -
            {{(CREDIT_W - 1) {1'b0}}, pop[k]};
      end
    end
  end

  // Group table, in word order; a group leaves once all its beats are written
  reg                    entry_job_end_reg                      [0:GROUP_DEPTH-1];
  reg  [`VMD_SLOT_W-1:0] entry_slot_reg                         [0:GROUP_DEPTH-1];
  reg  [   STAGE_AW-1:0] entry_base_reg                         [0:GROUP_DEPTH-1];
  reg  [ `VMD_SYM_W-1:0] entry_symbol_reg                       [0:GROUP_DEPTH-1];
  reg  [ `VMD_PRB_W-1:0] entry_prb_reg                          [0:GROUP_DEPTH-1];
  reg  [            5:0] entry_remaining_reg                    [0:GROUP_DEPTH-1];

  wire                   group_pop = group_valid && group_ready;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      table_head_reg  <= {TAG_W{1'b0}};
      table_tail_reg  <= {TAG_W{1'b0}};
      table_count_reg <= {(TAG_W + 1) {1'b0}};
    end else begin
      table_head_reg  <= table_head_reg + {{(TAG_W - 1) {1'b0}}, group_pop};
      table_tail_reg  <= table_tail_reg + {{(TAG_W - 1) {1'b0}}, alloc};
      table_count_reg <= table_count_reg + {{TAG_W{1'b0}}, alloc} - {{TAG_W{1'b0}}, group_pop};
    end
  end

  always @(posedge clk) begin : entry_update
    integer e;
    for (e = 0; e < GROUP_DEPTH; e = e + 1) begin
      if (alloc && (table_tail_reg == e[TAG_W-1:0])) begin
        entry_job_end_reg[e]   <= d2_job_end_reg;
        entry_slot_reg[e]      <= d2_slot_reg;
        entry_base_reg[e]      <= next_base_reg;
        entry_symbol_reg[e]    <= d2_symbol_reg;
        entry_prb_reg[e]       <= d2_prb_reg;
        entry_remaining_reg[e] <= d2_job_end_reg ? 6'd0 : d2_group_beats_reg;
      end else if (write_any && (pick_tag == e[TAG_W-1:0])) begin
        entry_remaining_reg[e] <= entry_remaining_reg[e] - 6'd1;
      end
    end
  end

  assign group_valid = (table_count_reg != {(TAG_W + 1) {1'b0}}) &&
      (entry_job_end_reg[table_head_reg] || (entry_remaining_reg[table_head_reg] == 6'd0));
  assign group_slot = entry_slot_reg[table_head_reg];
  assign group_base = entry_base_reg[table_head_reg];
  assign group_symbol = entry_symbol_reg[table_head_reg];
  assign group_prb = entry_prb_reg[table_head_reg];
  assign group_job_end = entry_job_end_reg[table_head_reg];

  assign idle = !head_valid && !d1_valid_reg && !d2_valid_reg && (&idle_lane) && !stage_wr_en;

endmodule
