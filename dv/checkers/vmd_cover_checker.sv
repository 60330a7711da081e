// Test plan cover points at the top level

`include "vmd_defs.vh"

module vmd_cover_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    input logic [         3*`VMD_SLOTS-1:0] slot_state,
    input logic                              fetch_busy,
    input logic                              desc_beat_take,
    input logic [                       2:0] desc_beat_index,
    input logic [     `VMD_AXI_DATA_W-1:0]  desc_beat_data,
    input logic                              job_start_valid,
    input logic                              job_start_ready,
    input logic [           `VMD_SLOT_W-1:0] job_start_slot,
    input logic                              cpl_valid,
    input logic                              cpl_ready,
    input logic [     `VMD_AXI_DATA_W-1:0]  cpl_data,
    input logic                              ctrl_abort,
    input logic                              abort,
    input logic                              rd_err_valid,
    input logic [           `VMD_SLOT_W-1:0] rd_err_slot,
    input logic [         `VMD_STREAM_W-1:0] rd_err_stream,
    input logic                              b_handshake,
    input logic                              b_fail,
    input logic [                       1:0] b_kind,
    input logic [           `VMD_SLOT_W-1:0] b_slot,
    input logic                              solve_done_valid,
    input logic                              solve_done_pivot,
    input logic                              filter_take,
    input logic                              shift_pivot,
    input logic [         `VMD_W_SLOTS-1:0] filter_wslots,
    input logic                              iter_item_valid,
    input logic                              iter_item_ready,
    input logic                              iter_item_pivot,
    input logic                              it_item_valid,
    input logic                              it_item_ready,
    input logic [                       1:0] it_item_wslot
);

  localparam DESC_W = `VMD_DESC_W;
  localparam SLOTS = `VMD_SLOTS;

  // Job classes
  localparam [1:0] CLASS_DIRECT = 2'd0;
  localparam [1:0] CLASS_ITERATIVE = 2'd1;
  localparam [1:0] CLASS_PACKED = 2'd2;

  // Write engine response kinds (vmd_wr_axi)
  localparam [1:0] KIND_LLR = 2'd0;
  localparam [1:0] KIND_SINR = 2'd1;
  localparam [1:0] KIND_CPL = 2'd2;

  // Job table entry states (vmd_job_slot)
  localparam [2:0] SLOT_RUN = 3'd3;

  // W slot owners
  localparam [1:0] OWNER_NONE = 2'd0;
  localparam [1:0] OWNER_DIRECT = 2'd1;
  localparam [1:0] OWNER_ITERATIVE = 2'd2;

  function automatic logic [DESC_W-1:0] desc_of(input logic [`VMD_SLOT_W-1:0] slot);
    desc_of = job_desc[DESC_W*slot+:DESC_W];
  endfunction

  function automatic int class_of(input logic [DESC_W-1:0] desc);
    if (desc[`VMD_D_MODE] == `VMD_MODE_ITERATIVE) class_of = CLASS_ITERATIVE;
    else if (desc[`VMD_D_ANTENNAS] < `VMD_MAX_ANT) class_of = CLASS_PACKED;
    else class_of = CLASS_DIRECT;
  endfunction

  function automatic logic has_mod(input logic [DESC_W-1:0] desc, input logic [3:0] modulation);
    has_mod = 1'b0;
    for (int layer = 0; layer < `VMD_MAX_LAYERS; layer++) begin
      if (layer < desc[`VMD_D_LAYERS] &&
          desc[`VMD_D_LAYER_MOD_LSB+`VMD_D_LAYER_MOD_W*layer+:`VMD_D_LAYER_MOD_W] == modulation)
        has_mod = 1'b1;
    end
  endfunction

  // Descriptors as fetched, by tag, because a record outlives its job's entries
  logic [DESC_W-1:0] fetch_desc_reg;
  logic [DESC_W-1:0] desc_by_tag[logic [31:0]];
  logic [DESC_W-1:0] record_desc_reg;

  always_ff @(posedge clk) begin
    if (desc_beat_take) begin
      fetch_desc_reg[`VMD_AXI_DATA_W*desc_beat_index+:`VMD_AXI_DATA_W] <= desc_beat_data;
    end
  end

  always @(posedge clk) begin
    if (desc_beat_take && desc_beat_index == 3'd7)
      desc_by_tag[fetch_desc_reg[31:0]] = {desc_beat_data, fetch_desc_reg[DESC_W-`VMD_AXI_DATA_W-1:0]};
  end

  function automatic logic [DESC_W-1:0] desc_of_tag(input logic [31:0] tag);
    if (desc_by_tag.exists(tag)) return desc_by_tag[tag];
    return '0;
  endfunction

  // Records written and the job they name
  wire cpl_fire = cpl_valid && cpl_ready;
  wire [7:0] cpl_status = cpl_data[`VMD_C_STATUS];
  wire [DESC_W-1:0] head_desc = desc_of_tag(cpl_data[`VMD_C_TAG]);

  always_ff @(posedge clk) begin
    if (cpl_fire) record_desc_reg <= head_desc;
  end
  wire job_ok = cpl_fire && (cpl_status == `VMD_ST_OK);
  wire job_invalid = cpl_fire && (cpl_status == `VMD_ST_DESC_INVALID);

  // Failed write responses and the job they belong to
  wire write_fail = b_handshake && b_fail;
  wire [1:0] write_fail_kind = b_kind;
  wire [DESC_W-1:0] write_fail_desc = (b_kind == KIND_CPL) ? record_desc_reg : desc_of(b_slot);

  // Track which running jobs have had a data write response
  logic [SLOTS-1:0] written_reg;
  logic             abort_prev_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg    <= '0;
      abort_prev_reg <= 1'b0;
    end else begin
      abort_prev_reg <= abort;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (job_start_valid && job_start_ready && job_start_slot == slot) written_reg[slot] <= 1'b0;
        else if (b_handshake && b_kind != KIND_CPL && b_slot == slot) written_reg[slot] <= 1'b1;
      end
    end
  end

  // Classify the job phases seen when a software abort starts
  wire abort_start = abort && !abort_prev_reg && ctrl_abort;
  logic in_fetch;
  logic in_compute;
  logic in_write;

  always_comb begin
    in_fetch   = fetch_busy;
    in_compute = 1'b0;
    in_write   = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_state[3*slot+:3] == SLOT_RUN && !written_reg[slot]) in_compute = 1'b1;
      if (slot_state[3*slot+:3] == SLOT_RUN && written_reg[slot]) in_write = 1'b1;
    end
  end

  // Track the last owner of each W slot
  logic [1:0] owner_reg[`VMD_W_SLOTS];
  wire        it_item_fire = it_item_valid && it_item_ready;
  logic [`VMD_W_SLOTS-1:0] iter_owned;

  always_comb begin
    for (int slot = 0; slot < `VMD_W_SLOTS; slot++) iter_owned[slot] = owner_reg[slot] == OWNER_ITERATIVE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < `VMD_W_SLOTS; slot++) owner_reg[slot] <= OWNER_NONE;
    end else begin
      for (int slot = 0; slot < `VMD_W_SLOTS; slot++) begin
        if (filter_take && filter_wslots[slot]) owner_reg[slot] <= OWNER_DIRECT;
        else if (it_item_fire && it_item_wslot == slot) owner_reg[slot] <= OWNER_ITERATIVE;
      end
    end
  end

  // Classes of the jobs that fail
  wire [1:0] invalid_class = 2'(class_of(head_desc));
  wire [1:0] read_class = 2'(class_of(desc_of(rd_err_slot)));
  wire [1:0] write_class = 2'(class_of(write_fail_desc));
  wire       read_data = rd_err_valid && rd_err_stream == `VMD_STREAM_DATA;
  wire       read_chan = rd_err_valid && rd_err_stream == `VMD_STREAM_CHAN;
  wire       read_desc = rd_err_valid && rd_err_stream == `VMD_STREAM_DESC;
  wire       write_llr = write_fail && write_fail_kind == KIND_LLR;
  wire       write_sinr = write_fail && write_fail_kind == KIND_SINR;
  wire       write_cpl = write_fail && write_fail_kind == KIND_CPL;

  // Completed jobs by modulation and layer count
  wire [7:0] layers = head_desc[`VMD_D_LAYERS];
  wire       qpsk = has_mod(head_desc, `VMD_MOD_QPSK);
  wire       qam16 = has_mod(head_desc, `VMD_MOD_16QAM);
  wire       qam64 = has_mod(head_desc, `VMD_MOD_64QAM);
  wire       qam256 = has_mod(head_desc, `VMD_MOD_256QAM);

  // Each cover property stands on its own line, because Verilator merges the
  // coverage points of one source line across generate instances
  c_qpsk_l1 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qpsk && layers == 8'd1);
  c_qpsk_l2 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qpsk && layers == 8'd2);
  c_qpsk_l4 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qpsk && layers == 8'd4);
  c_qpsk_l8 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qpsk && layers == 8'd8);
  c_qpsk_l16 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qpsk && layers == 8'd16);
  c_qam16_l1 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam16 && layers == 8'd1);
  c_qam16_l2 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam16 && layers == 8'd2);
  c_qam16_l4 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam16 && layers == 8'd4);
  c_qam16_l8 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam16 && layers == 8'd8);
  c_qam16_l16 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam16 && layers == 8'd16);
  c_qam64_l1 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam64 && layers == 8'd1);
  c_qam64_l2 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam64 && layers == 8'd2);
  c_qam64_l4 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam64 && layers == 8'd4);
  c_qam64_l8 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam64 && layers == 8'd8);
  c_qam64_l16 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam64 && layers == 8'd16);
  c_qam256_l1 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam256 && layers == 8'd1);
  c_qam256_l2 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam256 && layers == 8'd2);
  c_qam256_l4 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam256 && layers == 8'd4);
  c_qam256_l8 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam256 && layers == 8'd8);
  c_qam256_l16 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && qam256 && layers == 8'd16);

  // Antenna counts
  c_ant8 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd8);
  c_ant16 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd16);
  c_ant24 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd24);
  c_ant32 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd32);
  c_ant40 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd40);
  c_ant48 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd48);
  c_ant56 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd56);
  c_ant64 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_ANTENNAS] == 8'd64);

  // Block sizes, time modes and whitening
  c_block1 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_BLOCK] == `VMD_BLOCK_1PRB);
  c_block2 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_BLOCK] == `VMD_BLOCK_2PRB);
  c_block4 : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_BLOCK] == `VMD_BLOCK_4PRB);
  c_hold : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_TIME_MODE] == `VMD_TIME_HOLD);
  c_interp : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_TIME_MODE] == `VMD_TIME_INTERP);
  c_whiten_off : cover property (@(posedge clk) disable iff (!rst_n) job_ok && !head_desc[`VMD_D_WHITEN]);
  c_whiten_on : cover property (@(posedge clk) disable iff (!rst_n) job_ok && head_desc[`VMD_D_WHITEN]);

  // Iteration counts
  wire iterative_ok = job_ok && head_desc[`VMD_D_MODE] == `VMD_MODE_ITERATIVE;
  c_iters1 : cover property (@(posedge clk) disable iff (!rst_n) iterative_ok && head_desc[`VMD_D_ITERS] == 3'd1);
  c_iters2 : cover property (@(posedge clk) disable iff (!rst_n) iterative_ok && head_desc[`VMD_D_ITERS] == 3'd2);
  c_iters3 : cover property (@(posedge clk) disable iff (!rst_n) iterative_ok && head_desc[`VMD_D_ITERS] == 3'd3);
  c_iters4 : cover property (@(posedge clk) disable iff (!rst_n) iterative_ok && head_desc[`VMD_D_ITERS] == 3'd4);

  // Error kinds by job class
  c_direct_invalid : cover property (@(posedge clk) disable iff (!rst_n) job_invalid && invalid_class == CLASS_DIRECT);
  c_direct_read_data : cover property (@(posedge clk) disable iff (!rst_n) read_data && read_class == CLASS_DIRECT);
  c_direct_read_chan : cover property (@(posedge clk) disable iff (!rst_n) read_chan && read_class == CLASS_DIRECT);
  c_direct_read_desc : cover property (@(posedge clk) disable iff (!rst_n) read_desc && read_class == CLASS_DIRECT);
  c_direct_write_llr : cover property (@(posedge clk) disable iff (!rst_n) write_llr && write_class == CLASS_DIRECT);
  c_direct_write_sinr : cover property (@(posedge clk) disable iff (!rst_n) write_sinr && write_class == CLASS_DIRECT);
  c_direct_write_cpl : cover property (@(posedge clk) disable iff (!rst_n) write_cpl && write_class == CLASS_DIRECT);
  c_iterative_invalid : cover property (@(posedge clk) disable iff (!rst_n) job_invalid && invalid_class == CLASS_ITERATIVE);
  c_iterative_read_data : cover property (@(posedge clk) disable iff (!rst_n) read_data && read_class == CLASS_ITERATIVE);
  c_iterative_read_chan : cover property (@(posedge clk) disable iff (!rst_n) read_chan && read_class == CLASS_ITERATIVE);
  c_iterative_read_desc : cover property (@(posedge clk) disable iff (!rst_n) read_desc && read_class == CLASS_ITERATIVE);
  c_iterative_write_llr : cover property (@(posedge clk) disable iff (!rst_n) write_llr && write_class == CLASS_ITERATIVE);
  c_iterative_write_sinr : cover property (@(posedge clk) disable iff (!rst_n) write_sinr && write_class == CLASS_ITERATIVE);
  c_iterative_write_cpl : cover property (@(posedge clk) disable iff (!rst_n) write_cpl && write_class == CLASS_ITERATIVE);
  c_packed_invalid : cover property (@(posedge clk) disable iff (!rst_n) job_invalid && invalid_class == CLASS_PACKED);
  c_packed_read_data : cover property (@(posedge clk) disable iff (!rst_n) read_data && read_class == CLASS_PACKED);
  c_packed_read_chan : cover property (@(posedge clk) disable iff (!rst_n) read_chan && read_class == CLASS_PACKED);
  c_packed_read_desc : cover property (@(posedge clk) disable iff (!rst_n) read_desc && read_class == CLASS_PACKED);
  c_packed_write_llr : cover property (@(posedge clk) disable iff (!rst_n) write_llr && write_class == CLASS_PACKED);
  c_packed_write_sinr : cover property (@(posedge clk) disable iff (!rst_n) write_sinr && write_class == CLASS_PACKED);
  c_packed_write_cpl : cover property (@(posedge clk) disable iff (!rst_n) write_cpl && write_class == CLASS_PACKED);

  // Abort by job phase
  c_abort_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) abort_start && in_fetch);
  c_abort_compute :
  cover property (@(posedge clk) disable iff (!rst_n) abort_start && in_compute);
  c_abort_write :
  cover property (@(posedge clk) disable iff (!rst_n) abort_start && in_write);

  // Pivot kinds
  c_pivot_solver :
  cover property (@(posedge clk) disable iff (!rst_n) solve_done_valid && solve_done_pivot);
  c_pivot_shift :
  cover property (@(posedge clk) disable iff (!rst_n) filter_take && shift_pivot);
  c_pivot_iterative :
  cover property (@(posedge clk) disable iff (!rst_n)
      iter_item_valid && iter_item_ready && iter_item_pivot);

  // W slot hand-overs
  c_wslot_direct_to_iterative :
  cover property (@(posedge clk) disable iff (!rst_n)
      it_item_fire && owner_reg[it_item_wslot] == OWNER_DIRECT);
  c_wslot_iterative_to_direct :
  cover property (@(posedge clk) disable iff (!rst_n)
      filter_take && |(filter_wslots & iter_owned));

endmodule
