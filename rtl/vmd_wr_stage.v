// Write engine LLR staging

`include "vmd_defs.vh"

module vmd_wr_stage #(
    parameter UE_BYTES_W = 11,
    parameter STAGE_AW = 6,
    parameter GROUP_DEPTH = 4,
    parameter LANES = 4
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
    input  wire [           3*64-1:0] table_layer_end,
    input  wire [           3*64-1:0] table_layer_qm,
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
  localparam BYTES = `VMD_BEAT_BYTES;
  localparam IN_W = 2 + `VMD_SLOT_W + `VMD_PRB_W + `VMD_SYM_W + 4 + 4 + DATA_W;
  localparam GROUP_W = `VMD_SLOT_W + STAGE_AW + `VMD_SYM_W + `VMD_PRB_W + 1;
  localparam [STAGE_AW:0] RING_BEATS = 1 << STAGE_AW;
  localparam CREDIT_W = $clog2(GROUP_DEPTH + 1);
  localparam [CREDIT_W-1:0] GROUP_CREDITS = GROUP_DEPTH;
  localparam WRITES = 2 * LANES;
  localparam STEP_W = $clog2(WRITES);

  // Input skid FIFO
  wire in_push;
  wire in_ready;
  wire head_valid;
  wire head_pop;
  wire [IN_W-1:0] head_data;

  wire [1:0] in_count;
  reg        llr_ready_reg;

  // Register the ready from the queue fill of the next cycle. Under abort every word is taken
  // and dropped. The ready follows the abort level a cycle late, which only delays the drain,
  // because the flush that ends an abort comes while the demapper holds no word.
  wire [1:0] in_count_next = flush ? 2'd0 : in_count + {1'b0, in_push} - {1'b0, head_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_ready_reg <= 1'b0;
    end else begin
      llr_ready_reg <= ports_ready && (abort || (in_count_next != 2'd2));
    end
  end

  assign llr_ready = llr_ready_reg;
  assign in_push   = llr_valid && llr_ready_reg && !abort && in_ready;

  // Occupancy and full flags that this unit does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] unused_group_count;
  wire       unused_group_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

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
  wire [     DATA_W-1:0] head_word = head_data[DATA_W-1:0];

  // Split the head word at UE boundaries, LANES segments per cycle
  reg  [            2:0] split_reg;
  reg                    in_group_reg;
  reg  [   STAGE_AW-1:0] next_base_reg;
  reg  [     STAGE_AW:0] ring_used_reg;
  reg  [   CREDIT_W-1:0] credits_used_reg;
  reg                    hold_reg;

  wire [           63:0] slot_layer_ue = table_layer_ue[64*head_slot+:64];
  wire [           63:0] slot_layer_end = table_layer_end[64*head_slot+:64];
  wire [           63:0] slot_layer_qm = table_layer_qm[64*head_slot+:64];
  wire [            3:0] word_last = head_layer0 + head_layers - 4'd1;

  reg  [    4*LANES-1:0] cut_first;
  reg  [    4*LANES-1:0] cut_last;
  reg  [      LANES-1:0] cut_on;
  reg  [            3:0] cut_cursor;
  reg  [            3:0] cut_ue_last;
  reg  [            3:0] taken_last;
  reg                    cut_open;

  // Walk the segments from the split point; each ends at its UE's last layer or the word's
  always @(*) begin : cut_walk
    integer k;
    cut_cursor = head_layer0 + {1'b0, split_reg};
    cut_open   = 1'b1;
    taken_last = cut_cursor;
    for (k = 0; k < LANES; k = k + 1) begin
      cut_on[k]    = cut_open;
      cut_first[4*k+:4] = cut_cursor;
      cut_ue_last  = slot_layer_end[4*cut_cursor+:4];
      cut_last[4*k+:4]  = (cut_ue_last < word_last) ? cut_ue_last : word_last;
      if (cut_open) taken_last = cut_last[4*k+:4];
      cut_open   = cut_open && (cut_last[4*k+:4] != word_last);
      cut_cursor = cut_last[4*k+:4] + 4'd1;
    end
  end

  wire              word_done = (taken_last == word_last);
  wire [       2:0] split_next = taken_last[2:0] - head_layer0[2:0] + 3'd1;
  wire              group_start = !head_job_end && !in_group_reg;
  wire              needs_credit = head_job_end || group_start;
  wire              credit_ok = !needs_credit || (credits_used_reg != GROUP_CREDITS);
  wire [       5:0] group_beats = table_group_beats[6*head_slot+:6];
  wire [STAGE_AW:0] ring_need = ring_used_reg + group_beats;
  wire              ring_ok = !group_start || (ring_need <= RING_BEATS);
  wire              advance = !hold_reg;
  wire              emit = head_valid && !abort && advance && credit_ok && ring_ok;
  wire              group_pop;

  assign head_pop = head_valid && (abort || (emit && (head_job_end || word_done)));

  // Segment stage
  reg                   seg_valid_reg;
  reg                   seg_end_reg;
  reg                   seg_group_last_reg;
  reg [`VMD_SLOT_W-1:0] seg_slot_reg;
  reg [   STAGE_AW-1:0] seg_base_reg;
  reg [ `VMD_SYM_W-1:0] seg_symbol_reg;
  reg [ `VMD_PRB_W-1:0] seg_prb_reg;
  reg [     DATA_W-1:0] seg_word_reg;
  reg [      LANES-1:0] seg_on_reg;
  reg [            3:0] seg_ue_reg         [0:LANES-1];
  reg [            2:0] seg_index_reg      [0:LANES-1];
  reg [            3:0] seg_count_reg      [0:LANES-1];
  reg [            3:0] seg_qm_reg         [0:LANES-1];
  reg [   STAGE_AW-1:0] group_base_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      split_reg      <= 3'd0;
      in_group_reg   <= 1'b0;
      next_base_reg  <= {STAGE_AW{1'b0}};
      group_base_reg <= {STAGE_AW{1'b0}};
      seg_valid_reg  <= 1'b0;
    end else if (advance) begin
      seg_valid_reg <= emit;
      if (emit) begin
        split_reg <= (head_job_end || word_done) ? 3'd0 : split_next;
        if (group_start) begin
          in_group_reg   <= 1'b1;
          next_base_reg  <= next_base_reg + group_beats;
          group_base_reg <= next_base_reg;
        end else if (head_group_last && word_done) begin
          in_group_reg <= 1'b0;
        end
      end else if (abort) begin
        split_reg <= 3'd0;
      end
    end
  end

  always @(posedge clk) begin : seg_load
    integer k;
    if (advance && emit) begin
      seg_end_reg        <= head_job_end;
      seg_group_last_reg <= head_group_last && word_done;
      seg_slot_reg       <= head_slot;
      seg_base_reg       <= group_start ? next_base_reg : group_base_reg;
      seg_symbol_reg     <= head_symbol;
      seg_prb_reg        <= head_prb;
      seg_word_reg       <= head_word;
      seg_on_reg         <= cut_on & {LANES{!head_job_end}};
      for (k = 0; k < LANES; k = k + 1) begin
        seg_ue_reg[k]    <= slot_layer_ue[4*cut_first[4*k+:4]+:4];
        seg_index_reg[k] <= cut_first[4*k+:3] - head_layer0[2:0];
        seg_count_reg[k] <= cut_last[4*k+:4] - cut_first[4*k+:4] + 4'd1;
        seg_qm_reg[k]    <= slot_layer_qm[4*cut_first[4*k+:4]+:4];
      end
    end
  end

  // Ring space and group queue credits; the W channel reads the ring in order
  wire claim = advance && emit && group_start;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_used_reg    <= {(STAGE_AW + 1) {1'b0}};
      credits_used_reg <= {CREDIT_W{1'b0}};
    end else begin
      ring_used_reg <= ring_used_reg + (claim ? {1'b0, group_beats} : 7'd0) -
          (release_valid ? {2'b00, release_beats} : 7'd0);
      credits_used_reg <= credits_used_reg + (advance && emit && needs_credit) - group_pop;
    end
  end

  // Placement and merge stage registers
  reg                       place_valid_reg;
  reg                       place_end_reg;
  reg                       place_group_last_reg;
  reg     [`VMD_SLOT_W-1:0] place_slot_reg;
  reg     [   STAGE_AW-1:0] place_base_reg;
  reg     [ `VMD_SYM_W-1:0] place_symbol_reg;
  reg     [ `VMD_PRB_W-1:0] place_prb_reg;
  reg     [      LANES-1:0] place_on_reg;
  reg     [      LANES-1:0] place_chunk_end_reg;
  reg     [            3:0] place_ue_reg         [0:LANES-1];
  reg     [            5:0] place_lane_reg       [0:LANES-1];
  reg     [            6:0] place_len_reg        [0:LANES-1];
  reg     [   STAGE_AW-1:0] place_addr_reg       [0:LANES-1];
  reg     [     DATA_W-1:0] place_data_reg       [0:LANES-1];

  reg                       merge_valid_reg;
  reg                       merge_end_reg;
  reg                       merge_group_last_reg;
  reg     [`VMD_SLOT_W-1:0] merge_slot_reg;
  reg     [   STAGE_AW-1:0] merge_base_reg;
  reg     [ `VMD_SYM_W-1:0] merge_symbol_reg;
  reg     [ `VMD_PRB_W-1:0] merge_prb_reg;
  reg     [     STEP_W-1:0] merge_last_step_reg;
  reg     [     STEP_W-1:0] merge_step_reg;
  reg     [      LANES-1:0] merge_on_reg;
  reg     [      LANES-1:0] merge_full_reg;
  reg     [      LANES-1:0] merge_spill_reg;
  reg     [     WRITES-1:0] merge_writes_reg;
  reg     [            3:0] merge_ue_reg         [0:LANES-1];
  reg     [            5:0] merge_lane_reg       [0:LANES-1];
  reg     [   STAGE_AW-1:0] merge_addr_reg       [0:LANES-1];
  reg     [     DATA_W-1:0] merge_data_reg       [0:LANES-1];

  // Fill position of every UE's chunk
  reg     [ UE_BYTES_W-1:0] fill_reg             [     0:15];
  wire    [ UE_BYTES_W-1:0] seg_next             [0:LANES-1];
  wire    [ UE_BYTES_W-1:0] seg_pos              [0:LANES-1];
  wire    [            6:0] seg_len              [0:LANES-1];
  wire    [     DATA_W-1:0] compact              [0:LANES-1];
  wire    [      LANES-1:0] seg_chunk_end;
  wire    [   STAGE_AW-1:0] seg_addr             [0:LANES-1];
  wire    [     DATA_W-1:0] rotated              [0:LANES-1];
  wire    [            6:0] reach                [0:LANES-1];
  wire    [     DATA_W-1:0] merged               [0:LANES-1];
  wire    [     DATA_W-1:0] partial_flat         [     0:15];
  wire    [      LANES-1:0] place_full;
  wire    [      LANES-1:0] place_spill;
  integer                   ue;

  genvar gb;
  genvar gl;
  generate
    for (gl = 0; gl < LANES; gl = gl + 1) begin : g_lane

      // Compact the segment's layers to Qm bytes each
      wire [DATA_W-1:0] shifted = seg_word_reg >> (64 * seg_index_reg[gl]);

      for (gb = 0; gb < BYTES; gb = gb + 1) begin : g_pack
        localparam SRC2 = 8 * (gb / 2) + gb % 2;
        localparam SRC4 = 8 * (gb / 4) + gb % 4;
        localparam SRC6 = 8 * (gb / 6) + gb % 6;
        wire [7:0] qpsk = (SRC2 < BYTES) ? shifted[8*(SRC2%BYTES)+:8] : 8'd0;
        wire [7:0] qam16 = (SRC4 < BYTES) ? shifted[8*(SRC4%BYTES)+:8] : 8'd0;
        wire [7:0] qam64 = (SRC6 < BYTES) ? shifted[8*(SRC6%BYTES)+:8] : 8'd0;
        assign compact[gl][8*gb+:8] = (seg_qm_reg[gl] == 4'd2) ? qpsk :
                                      (seg_qm_reg[gl] == 4'd4) ? qam16 :
                                      (seg_qm_reg[gl] == 4'd6) ? qam64 : shifted[8*gb+:8];
      end

      // Place the segment in its UE chunk
      wire [UE_BYTES_W-1:0] chunk_bytes =
          table_ue_bytes[UE_BYTES_W*(16*seg_slot_reg+seg_ue_reg[gl])+:UE_BYTES_W];
      wire [4:0] chunk_offset = table_ue_offset[5*(16*seg_slot_reg+seg_ue_reg[gl])+:5];

      assign seg_len[gl] = seg_count_reg[gl] * seg_qm_reg[gl];
      assign seg_pos[gl] = fill_reg[seg_ue_reg[gl]];
      assign seg_next[gl] = seg_pos[gl] + {{(UE_BYTES_W - 7) {1'b0}}, seg_len[gl]};
      assign seg_chunk_end[gl] = (seg_next[gl] == chunk_bytes);
      assign seg_addr[gl] = seg_base_reg + chunk_offset + seg_pos[gl][UE_BYTES_W-1:6];

      always @(posedge clk) begin
        if (advance && seg_valid_reg) begin
          place_ue_reg[gl]   <= seg_ue_reg[gl];
          place_lane_reg[gl] <= seg_pos[gl][5:0];
          place_len_reg[gl]  <= seg_len[gl];
          place_addr_reg[gl] <= seg_addr[gl];
          place_data_reg[gl] <= compact[gl];
        end
      end

      // Rotate the segment to its byte lanes
      assign rotated[gl] = (place_data_reg[gl] << (8 * place_lane_reg[gl])) |
          (place_data_reg[gl] >> (DATA_W - 8 * place_lane_reg[gl]));
      assign reach[gl] = {1'b0, place_lane_reg[gl]} + place_len_reg[gl];
      assign place_full[gl] = (reach[gl] >= 7'd64);
      assign place_spill[gl] = (reach[gl] > 7'd64);

      always @(posedge clk) begin
        if (advance && place_valid_reg) begin
          merge_ue_reg[gl]   <= place_ue_reg[gl];
          merge_lane_reg[gl] <= place_lane_reg[gl];
          merge_addr_reg[gl] <= place_addr_reg[gl];
          merge_data_reg[gl] <= rotated[gl];
        end
      end

      // Merge with the UE's partial beat
      wire [DATA_W-1:0] partial = partial_flat[merge_ue_reg[gl]];
      wire [ BYTES-1:0] keep = ~({BYTES{1'b1}} << merge_lane_reg[gl]);

      for (gb = 0; gb < BYTES; gb = gb + 1) begin : g_merge
        assign merged[gl][8*gb+:8] = keep[gb] ? partial[8*gb+:8] : merge_data_reg[gl][8*gb+:8];
      end
    end
  endgenerate

  // Advance the fill of every UE in the segment stage; the segments of a word own distinct UEs
  always @(posedge clk) begin : fill_update
    integer k;
    if (!rst_n || flush) begin
      for (ue = 0; ue < 16; ue = ue + 1) fill_reg[ue] <= {UE_BYTES_W{1'b0}};
    end else if (advance && seg_valid_reg && !seg_end_reg) begin
      for (ue = 0; ue < 16; ue = ue + 1) begin
        if (seg_group_last_reg) begin
          fill_reg[ue] <= {UE_BYTES_W{1'b0}};
        end else begin
          for (k = 0; k < LANES; k = k + 1) begin
            if (seg_on_reg[k] && (seg_ue_reg[k] == ue[3:0])) fill_reg[ue] <= seg_next[k];
          end
        end
      end
    end
  end

  // List the beat writes of the pass in lane order: a full beat or a chunk end, then a spill
  reg [WRITES-1:0] place_writes;
  reg [       3:0] place_write_count;

  always @(*) begin : write_list
    integer k;
    place_write_count = 4'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      place_writes[2*k] = place_on_reg[k] && (place_full[k] || place_chunk_end_reg[k]);
      place_writes[2*k+1] = place_on_reg[k] && place_spill[k] && place_chunk_end_reg[k];
      place_write_count = place_write_count + {3'd0, place_writes[2*k]} +
          {3'd0, place_writes[2*k+1]};
    end
  end

  wire [STEP_W-1:0] place_last_step = (place_write_count == 4'd0) ? {STEP_W{1'b0}} :
      place_write_count[STEP_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      place_valid_reg <= 1'b0;
      merge_valid_reg <= 1'b0;
    end else if (advance) begin
      place_valid_reg <= seg_valid_reg;
      merge_valid_reg <= place_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance && seg_valid_reg) begin
      place_end_reg        <= seg_end_reg;
      place_group_last_reg <= seg_group_last_reg;
      place_slot_reg       <= seg_slot_reg;
      place_base_reg       <= seg_base_reg;
      place_symbol_reg     <= seg_symbol_reg;
      place_prb_reg        <= seg_prb_reg;
      place_on_reg         <= seg_on_reg;
      place_chunk_end_reg  <= seg_chunk_end;
    end
  end

  always @(posedge clk) begin
    if (advance && place_valid_reg) begin
      merge_end_reg        <= place_end_reg;
      merge_group_last_reg <= place_group_last_reg;
      merge_slot_reg       <= place_slot_reg;
      merge_base_reg       <= place_base_reg;
      merge_symbol_reg     <= place_symbol_reg;
      merge_prb_reg        <= place_prb_reg;
      merge_last_step_reg  <= place_end_reg ? {STEP_W{1'b0}} : place_last_step;
      merge_on_reg         <= place_on_reg;
      merge_full_reg       <= place_full;
      merge_spill_reg      <= place_spill;
      merge_writes_reg     <= place_writes;
    end
  end

  // Hold the pipeline while the pass's beat writes take more than one cycle
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_reg       <= 1'b0;
      merge_step_reg <= {STEP_W{1'b0}};
    end else if (advance) begin
      hold_reg       <= place_valid_reg && !place_end_reg && (place_last_step != {STEP_W{1'b0}});
      merge_step_reg <= {STEP_W{1'b0}};
    end else begin
      hold_reg       <= (merge_step_reg + 1'b1 != merge_last_step_reg);
      merge_step_reg <= merge_step_reg + 1'b1;
    end
  end

  // Update the partial beats once, in the pass's last cycle
  wire merge_data = merge_valid_reg && !merge_end_reg && advance;

  genvar gu;
  generate
    for (gu = 0; gu < 16; gu = gu + 1) begin : g_partial
      reg [DATA_W-1:0] partial_reg;
      reg              hit;
      reg [DATA_W-1:0] update;

      // Take the one lane that holds this UE, if any
      always @(*) begin : lane_hit
        integer k;
        hit    = 1'b0;
        update = partial_reg;
        for (k = 0; k < LANES; k = k + 1) begin
          if (merge_on_reg[k] && (merge_ue_reg[k] == gu)) begin
            hit = 1'b1;
            if (!merge_full_reg[k]) update = merged[k];
            else if (merge_spill_reg[k]) update = merge_data_reg[k];
          end
        end
      end

      always @(posedge clk) begin
        if (merge_data && hit) partial_reg <= update;
      end

      assign partial_flat[gu] = partial_reg;
    end
  endgenerate

  // Write one beat per cycle, the write whose rank in the list equals the step
  reg                write_any_next;
  reg [STAGE_AW-1:0] write_addr;
  reg [  DATA_W-1:0] write_data;
  reg [  STEP_W-1:0] write_rank;

  always @(*) begin : write_select
    integer k;
    write_any_next = 1'b0;
    write_addr     = merge_addr_reg[0];
    write_data     = merged[0];
    write_rank     = {STEP_W{1'b0}};
    for (k = 0; k < WRITES; k = k + 1) begin
      if (merge_writes_reg[k]) begin
        if (write_rank == merge_step_reg) begin
          write_any_next = 1'b1;
          write_addr     = merge_addr_reg[k/2] + {{(STAGE_AW - 1) {1'b0}}, k[0]};
          write_data     = k[0] ? merge_data_reg[k/2] : merged[k/2];
        end
        write_rank = write_rank + 1'b1;
      end
    end
  end

  wire write_any = merge_valid_reg && !merge_end_reg && write_any_next;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_wr_en <= 1'b0;
    end else begin
      stage_wr_en <= write_any;
    end
  end

  always @(posedge clk) begin
    if (write_any) begin
      stage_wr_addr <= write_addr;
      stage_wr_data <= write_data;
    end
  end

  // Queue finished groups and job ends
  wire group_push = advance && merge_valid_reg && (merge_end_reg || merge_group_last_reg);

  vmd_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(GROUP_DEPTH)
  ) u_group_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (group_push),
      .in_ready (unused_group_in_ready),
      .in_data  ({merge_slot_reg, merge_base_reg, merge_symbol_reg, merge_prb_reg, merge_end_reg}),
      .out_valid(group_valid),
      .out_ready(group_ready),
      .out_data ({group_slot, group_base, group_symbol, group_prb, group_job_end}),
      .count    (unused_group_count)
  );

  assign group_pop = group_valid && group_ready;
  assign idle = !head_valid && !seg_valid_reg && !place_valid_reg && !merge_valid_reg;

endmodule
