// Descriptor fetch and job table storage

`include "vmd_defs.vh"

module vmd_job_fetch #(
    parameter [4:0] FEATURES     = 5'b00000,
    parameter       MAX_ANTENNAS = 64
) (
    input wire clk,
    input wire rst_n,

    // Register file
    input wire                       ctrl_enable,
    input wire                       ctrl_abort,
    input wire [`VMD_AXI_ADDR_W-1:0] desc_base,
    input wire [`VMD_RING_IDX_W-1:0] desc_prod,
    input wire [`VMD_RING_IDX_W-1:0] desc_cons,

    // Scheduler state
    input wire                  abort_level,
    input wire                  abort_idle,
    input wire                  flush,
    input wire                  fatal_valid,
    input wire                  fatal_desc_fire,
    input wire                  cpl_failed,
    input wire                  fetch_hint,
    input wire [`VMD_SLOTS-1:0] slot_free,
    input wire [`VMD_SLOTS-1:0] slot_live,

    // Descriptor read port
    output wire                       desc_req_valid,
    input  wire                       desc_req_ready,
    output wire [`VMD_AXI_ADDR_W-1:0] desc_req_addr,
    output wire [ `VMD_REQ_LEN_W-1:0] desc_req_len,
    output wire [    `VMD_SLOT_W-1:0] desc_req_slot,
    input  wire                       desc_beat_valid,
    input  wire [`VMD_AXI_DATA_W-1:0] desc_beat_data,
    input  wire                       desc_beat_err,
    output wire                       desc_cons_inc,

    // Job table
    output wire [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,

    // Fetch events for the slots
    output wire                    fetch_alloc,
    output wire [ `VMD_SLOT_W-1:0] alloc_ptr,
    output wire [ `VMD_SLOT_W-1:0] fetch_slot,
    output wire                    fetch_requesting,
    output wire                    fetch_cancel,
    output wire                    beat_failed,
    output wire                    fetch_drop,
    output wire                    check_finish,
    output wire [`VMD_FIELD_W-1:0] check_field,
    output wire [             2:0] fetch_state,
    output wire                    fetch_idle,
    output wire                    fetch_settled,

    // Descriptor read halt
    output wire                       stop_pending,
    output wire [`VMD_RING_IDX_W-1:0] stop_index
);

  localparam SLOTS = `VMD_SLOTS;
  localparam SLOT_W = `VMD_SLOT_W;
  localparam DESC_W = `VMD_DESC_W;
  localparam BEAT_W = `VMD_AXI_DATA_W;
  localparam ADDR_W = `VMD_AXI_ADDR_W;
  localparam IDX_W = `VMD_RING_IDX_W;
  localparam BEATS = `VMD_DESC_BEATS;
  localparam integer LAST_BEAT_INDEX = BEATS - 1;
  localparam [2:0] LAST_BEAT = LAST_BEAT_INDEX[2:0];

  // Fetch states
  localparam [2:0] FETCH_IDLE = 3'd0;
  localparam [2:0] FETCH_ADDR_LO = 3'd1;
  localparam [2:0] FETCH_ADDR_HI = 3'd2;
  localparam [2:0] FETCH_REQ = 3'd3;
  localparam [2:0] FETCH_BEATS = 3'd4;
  localparam [2:0] FETCH_CHECK = 3'd5;

  reg [2:0] fetch_state_reg;
  reg [SLOT_W-1:0] alloc_ptr_reg;
  reg hint_ok_reg;
  reg stop_reg;
  reg stop_reported_reg;
  reg [IDX_W-1:0] stop_index_reg;
  reg [SLOT_W-1:0] fetch_slot_reg;
  reg [IDX_W-1:0] fetch_index_reg;
  reg [32:0] fetch_addr_lo_reg;
  reg [ADDR_W-1:0] fetch_addr_reg;
  reg desc_req_valid_reg;
  reg [2:0] beat_count_reg;
  reg beat_err_reg;
  reg cons_inc_reg;

  // A halt reported this cycle clears ENABLE only at its end
  wire fetch_allowed = ctrl_enable && !ctrl_abort && abort_idle && !stop_reg && !fatal_valid &&
                       hint_ok_reg && desc_prod != desc_cons && slot_free[alloc_ptr_reg];
  wire check_done;
  wire beat_take = fetch_state_reg == FETCH_BEATS && desc_beat_valid && !flush;
  wire beat_final = beat_take && beat_count_reg == LAST_BEAT;
  wire beat_passed = beat_final && !(beat_err_reg || desc_beat_err);

  assign fetch_alloc = fetch_state_reg == FETCH_IDLE && fetch_allowed;
  assign fetch_cancel = (fetch_state_reg == FETCH_ADDR_LO || fetch_state_reg == FETCH_ADDR_HI) &&
                        abort_level;
  assign beat_failed = beat_final && (beat_err_reg || desc_beat_err);
  // The read engine refuses requests under abort, so flush withdraws a pending one
  assign fetch_drop = (fetch_state_reg == FETCH_REQ || fetch_state_reg == FETCH_BEATS) && flush;
  assign check_finish = fetch_state_reg == FETCH_CHECK && check_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg    <= FETCH_IDLE;
      desc_req_valid_reg <= 1'b0;
      beat_count_reg     <= 3'd0;
      beat_err_reg       <= 1'b0;
      cons_inc_reg       <= 1'b0;
      alloc_ptr_reg      <= {SLOT_W{1'b0}};
      stop_reg           <= 1'b0;
      stop_reported_reg  <= 1'b0;
      stop_index_reg     <= {IDX_W{1'b0}};
    end else begin
      cons_inc_reg <= beat_passed;
      case (fetch_state_reg)
        FETCH_IDLE: begin
          if (fetch_alloc) begin
            fetch_state_reg <= FETCH_ADDR_LO;
          end
        end
        FETCH_ADDR_LO: begin
          fetch_state_reg <= abort_level ? FETCH_IDLE : FETCH_ADDR_HI;
        end
        FETCH_ADDR_HI: begin
          if (abort_level) begin
            fetch_state_reg <= FETCH_IDLE;
          end else begin
            fetch_state_reg    <= FETCH_REQ;
            desc_req_valid_reg <= 1'b1;
          end
        end
        FETCH_REQ: begin
          if (fetch_drop) begin
            fetch_state_reg    <= FETCH_IDLE;
            desc_req_valid_reg <= 1'b0;
          end else if (desc_req_ready) begin
            fetch_state_reg    <= FETCH_BEATS;
            desc_req_valid_reg <= 1'b0;
            beat_count_reg     <= 3'd0;
            beat_err_reg       <= 1'b0;
          end
        end
        FETCH_BEATS: begin
          if (fetch_drop) begin
            fetch_state_reg <= FETCH_IDLE;
          end else if (beat_take) begin
            beat_count_reg <= beat_count_reg + 1'b1;
            beat_err_reg   <= beat_err_reg | desc_beat_err;
            if (beat_failed) begin
              fetch_state_reg <= FETCH_IDLE;
              stop_reg        <= 1'b1;
              stop_index_reg  <= fetch_index_reg;
            end else if (beat_passed) begin
              fetch_state_reg <= FETCH_CHECK;
              alloc_ptr_reg <= (alloc_ptr_reg == SLOTS - 1) ? {SLOT_W{1'b0}} : alloc_ptr_reg + 1'b1;
            end
          end
        end
        FETCH_CHECK: begin
          if (check_done) begin
            fetch_state_reg <= FETCH_IDLE;
          end
        end
        default: fetch_state_reg <= FETCH_IDLE;
      endcase

      // Release the stop once the halt has cleared ENABLE
      if (fatal_desc_fire) begin
        stop_reported_reg <= 1'b1;
      end
      if (stop_reported_reg && !ctrl_enable) begin
        stop_reg          <= 1'b0;
        stop_reported_reg <= 1'b0;
      end

      // Drop a pending fetch halt under a record write halt; the failed descriptor was not counted
      if (cpl_failed) begin
        stop_reg          <= 1'b0;
        stop_reported_reg <= 1'b0;
      end
    end
  end

  // Compute the fetch address over two cycles
  always @(posedge clk) begin
    if (fetch_alloc) begin
      fetch_slot_reg  <= alloc_ptr_reg;
      fetch_index_reg <= desc_cons;
    end
    if (fetch_state_reg == FETCH_ADDR_LO) begin
      fetch_addr_lo_reg <= {1'b0, desc_base[31:0]} + {8'd0, fetch_index_reg, 9'd0};
    end
    if (fetch_state_reg == FETCH_ADDR_HI) begin
      fetch_addr_reg <= {desc_base[ADDR_W-1:32] + fetch_addr_lo_reg[32], fetch_addr_lo_reg[31:0]};
    end
  end

  // Gate fetches on the sequencer's hint for the job fetched last. The gate
  // closes at the fetch itself, not at dispatch, so that a second descriptor
  // is not fetched while the first is still being validated; that would put
  // the whole first job into the second job's span. A job that never reaches
  // compute (invalid, failed fetch) reopens it once nothing is live.
  always @(posedge clk) begin
    if (!rst_n) begin
      hint_ok_reg <= 1'b1;
    end else if (fetch_alloc) begin
      hint_ok_reg <= 1'b0;
    end else if (fetch_hint || slot_live == {SLOTS{1'b0}}) begin
      hint_ok_reg <= 1'b1;
    end
  end

  vmd_desc_check #(
      .FEATURES    (FEATURES),
      .MAX_ANTENNAS(MAX_ANTENNAS)
  ) u_desc_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_take),
      .beat_index (beat_count_reg),
      .beat_data  (desc_beat_data),
      .check_start(beat_passed),
      .check_done (check_done),
      .check_field(check_field)
  );

  // Store descriptor beats in the fetch slot
  genvar desc_slot_g;
  generate
    for (desc_slot_g = 0; desc_slot_g < SLOTS; desc_slot_g = desc_slot_g + 1) begin : gen_desc
      reg     [DESC_W-1:0] data_reg;
      integer              beat;

      always @(posedge clk) begin
        for (beat = 0; beat < BEATS; beat = beat + 1) begin
          if (beat_take && fetch_slot_reg == desc_slot_g && beat_count_reg == beat[2:0]) begin
            data_reg[BEAT_W*beat+:BEAT_W] <= desc_beat_data;
          end
        end
      end

      assign job_desc[DESC_W*desc_slot_g+:DESC_W] = data_reg;
    end
  endgenerate

  assign desc_req_valid = desc_req_valid_reg;
  assign desc_req_addr = fetch_addr_reg;
  assign desc_req_len = `VMD_DESC_BYTES;
  assign desc_req_slot = fetch_slot_reg;
  assign desc_cons_inc = cons_inc_reg;

  assign alloc_ptr = alloc_ptr_reg;
  assign fetch_slot = fetch_slot_reg;
  assign fetch_requesting = fetch_state_reg == FETCH_ADDR_HI && !abort_level;
  assign fetch_state = fetch_state_reg;
  assign fetch_idle = fetch_state_reg == FETCH_IDLE;
  assign fetch_settled = fetch_state_reg == FETCH_IDLE || fetch_state_reg == FETCH_REQ ||
                         fetch_state_reg == FETCH_BEATS;
  assign stop_pending = stop_reg && !stop_reported_reg;
  assign stop_index = stop_index_reg;

endmodule
