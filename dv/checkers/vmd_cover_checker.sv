// Test plan cover points at the top level

`include "vmd_defs.vh"

module vmd_cover_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    input logic [         3*`VMD_SLOTS-1:0] slot_state,
    input logic [           `VMD_SLOT_W-1:0] head_slot,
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
  localparam CLASS_DIRECT = 0;
  localparam CLASS_ITERATIVE = 1;
  localparam CLASS_PACKED = 2;

  // Write engine response kinds (vmd_wr_axi)
  localparam [1:0] KIND_LLR = 2'd0;
  localparam [1:0] KIND_SINR = 2'd1;
  localparam [1:0] KIND_CPL = 2'd2;

  // Job table slot states (vmd_job_slot)
  localparam [2:0] SLOT_FETCH = 3'd1;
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

  // Records written and the job they name
  wire cpl_fire = cpl_valid && cpl_ready;
  wire [7:0] cpl_status = cpl_data[`VMD_C_STATUS];
  wire [DESC_W-1:0] head_desc = desc_of(head_slot);
  wire job_ok = cpl_fire && (cpl_status == `VMD_ST_OK);
  wire job_invalid = cpl_fire && (cpl_status == `VMD_ST_DESC_INVALID);

  // Failed write responses and the job they belong to
  wire write_fail = b_handshake && b_fail;
  wire [1:0] write_fail_kind = b_kind;
  wire [DESC_W-1:0] write_fail_desc = desc_of((b_kind == KIND_CPL) ? head_slot : b_slot);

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
    in_fetch   = 1'b0;
    in_compute = 1'b0;
    in_write   = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_state[3*slot+:3] == SLOT_FETCH) in_fetch = 1'b1;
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

  // Modulation by layer count
  localparam int LAYER_COUNTS[5] = '{1, 2, 4, 8, 16};

  genvar mod_g, layers_g, ant_g, value_g, class_g;
  generate
    for (mod_g = 1; mod_g <= 4; mod_g++) begin : g_mod
      for (layers_g = 0; layers_g < 5; layers_g++) begin : g_layers
        c_mod_layers :
        cover property (@(posedge clk) disable iff (!rst_n)
            job_ok && head_desc[`VMD_D_LAYERS] == LAYER_COUNTS[layers_g] &&
            has_mod(head_desc, mod_g));
      end
    end

    // Antenna counts
    for (ant_g = 1; ant_g <= 8; ant_g++) begin : g_antennas
      c_antennas :
      cover property (@(posedge clk) disable iff (!rst_n)
          job_ok && head_desc[`VMD_D_ANTENNAS] == 8 * ant_g);
    end

    // Block sizes
    for (value_g = 0; value_g < 3; value_g++) begin : g_block
      c_block :
      cover property (@(posedge clk) disable iff (!rst_n)
          job_ok && head_desc[`VMD_D_BLOCK] == value_g);
    end

    // Time modes and whitening
    for (value_g = 0; value_g < 2; value_g++) begin : g_time_whiten
      c_time_mode :
      cover property (@(posedge clk) disable iff (!rst_n)
          job_ok && head_desc[`VMD_D_TIME_MODE] == value_g);
      c_whiten :
      cover property (@(posedge clk) disable iff (!rst_n)
          job_ok && head_desc[`VMD_D_WHITEN] == value_g);
    end

    // Iteration counts
    for (value_g = 1; value_g <= 4; value_g++) begin : g_iters
      c_iters :
      cover property (@(posedge clk) disable iff (!rst_n)
          job_ok && head_desc[`VMD_D_MODE] == `VMD_MODE_ITERATIVE &&
          head_desc[`VMD_D_ITERS] == value_g);
    end

    // Error kinds by job class
    for (class_g = 0; class_g < 3; class_g++) begin : g_class
      c_invalid :
      cover property (@(posedge clk) disable iff (!rst_n)
          job_invalid && class_of(head_desc) == class_g);
      c_read_data :
      cover property (@(posedge clk) disable iff (!rst_n)
          rd_err_valid && rd_err_stream == `VMD_STREAM_DATA &&
          class_of(desc_of(rd_err_slot)) == class_g);
      c_read_chan :
      cover property (@(posedge clk) disable iff (!rst_n)
          rd_err_valid && rd_err_stream == `VMD_STREAM_CHAN &&
          class_of(desc_of(rd_err_slot)) == class_g);
      c_read_desc :
      cover property (@(posedge clk) disable iff (!rst_n)
          rd_err_valid && rd_err_stream == `VMD_STREAM_DESC &&
          class_of(desc_of(rd_err_slot)) == class_g);
      c_write_llr :
      cover property (@(posedge clk) disable iff (!rst_n)
          write_fail && write_fail_kind == KIND_LLR && class_of(write_fail_desc) == class_g);
      c_write_sinr :
      cover property (@(posedge clk) disable iff (!rst_n)
          write_fail && write_fail_kind == KIND_SINR && class_of(write_fail_desc) == class_g);
      c_write_cpl :
      cover property (@(posedge clk) disable iff (!rst_n)
          write_fail && write_fail_kind == KIND_CPL && class_of(write_fail_desc) == class_g);
    end
  endgenerate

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
