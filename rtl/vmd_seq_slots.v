// Sequencer pass releases and W slots

`include "vmd_defs.vh"

module vmd_seq_slots (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Passes
    input wire                    pass_valid,
    input wire                    pass_fire,
    input wire                    pass_done_valid,
    input wire                    take,
    input wire [             1:0] take_free_hreg,
    input wire [             1:0] take_free_buf,
    input wire [`VMD_W_SLOTS-1:0] take_free_w,
    input wire [`VMD_W_SLOTS-1:0] take_read_w,

    // W slots of direct filters
    input wire [`VMD_W_SLOTS-1:0] filter_w,
    input wire [`VMD_W_SLOTS-1:0] loose_w,

    // W slots of iterative items
    input wire [`VMD_W_SLOTS-1:0] grant_w,
    input wire [`VMD_W_SLOTS-1:0] close_w,

    // Releases that wait for an idle array
    input wire [             1:0] idle_free_hreg,
    input wire [`VMD_W_SLOTS-1:0] idle_free_w,
    input wire                    iter_live,

    output wire [             1:0] free_hreg,
    output wire [             1:0] free_buf,
    output wire [`VMD_W_SLOTS-1:0] w_filter_busy,
    output wire [`VMD_W_SLOTS-1:0] w_iter_free,
    output wire [`VMD_W_SLOTS-1:0] w_busy,
    output wire [             4:0] flight_fill,
    output wire                    drained
);

  localparam SLOTS = `VMD_W_SLOTS;
  localparam RECORD_W = 4 + 2 * SLOTS;
  localparam FLIGHT_DEPTH = 16;
  localparam FLIGHT_PTR_W = 4;
  localparam COUNT_W = 5;

  reg  [             RECORD_W-1:0] pass_record_reg;
  reg  [FLIGHT_DEPTH*RECORD_W-1:0] flight_record_reg;
  reg  [         FLIGHT_PTR_W-1:0] flight_head_reg;
  reg  [           FLIGHT_PTR_W:0] flight_fill_reg;
  reg  [                SLOTS-1:0] w_busy_reg;
  reg  [                SLOTS-1:0] w_wait_reg;
  reg  [                SLOTS-1:0] w_hold_reg;
  reg  [                SLOTS-1:0] w_iter_hold_reg;
  reg  [                SLOTS-1:0] w_iter_open_reg;
  reg  [        SLOTS*COUNT_W-1:0] w_readers_reg;
  reg  [                      1:0] idle_hreg_reg;
  reg  [                SLOTS-1:0] idle_w_reg;

  wire [             RECORD_W-1:0] take_record;
  wire [             RECORD_W-1:0] done_record;
  wire [         FLIGHT_PTR_W-1:0] flight_tail;
  wire                             needs_fire;
  wire                             array_idle;
  wire [                SLOTS-1:0] done_read_w;
  wire [                SLOTS-1:0] done_free_w;
  wire [                SLOTS-1:0] fire_read_w;
  wire [                SLOTS-1:0] reading;

  // Record per pass the H register, A^-1 buffer and W slots it frees and the W slots it reads
  assign take_record = {take_free_hreg, take_free_buf, take_free_w, take_read_w};
  assign flight_tail = flight_head_reg + flight_fill_reg[FLIGHT_PTR_W-1:0];
  assign done_record = pass_done_valid ? flight_record_reg[flight_head_reg*RECORD_W+:RECORD_W] :
                                         {RECORD_W{1'b0}};
  assign done_read_w = done_record[SLOTS-1:0];
  assign done_free_w = done_record[2*SLOTS-1:SLOTS];
  assign fire_read_w = pass_fire ? pass_record_reg[SLOTS-1:0] : {SLOTS{1'b0}};
  assign array_idle = (flight_fill_reg == {(FLIGHT_PTR_W + 1) {1'b0}}) && !pass_valid && !iter_live;

  assign free_hreg = done_record[RECORD_W-1-:2] | (array_idle ? idle_hreg_reg : 2'b00);
  assign free_buf = done_record[RECORD_W-3-:2];

  always @(posedge clk) begin
    if (take) pass_record_reg <= take_record;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      flight_record_reg <= {FLIGHT_DEPTH * RECORD_W{1'b0}};
      flight_head_reg   <= {FLIGHT_PTR_W{1'b0}};
      flight_fill_reg   <= {(FLIGHT_PTR_W + 1) {1'b0}};
    end else begin
      if (pass_done_valid) flight_head_reg <= flight_head_reg + 1'b1;
      flight_fill_reg <= flight_fill_reg - {{FLIGHT_PTR_W{1'b0}}, pass_done_valid} +
                         {{FLIGHT_PTR_W{1'b0}}, pass_fire};
      if (pass_fire) flight_record_reg[flight_tail*RECORD_W+:RECORD_W] <= pass_record_reg;
    end
  end

  // Count readers in flight per W slot
  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          w_readers_reg[s*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else begin
          w_readers_reg[s*COUNT_W+:COUNT_W] <= w_readers_reg[s*COUNT_W+:COUNT_W] +
                                               {{(COUNT_W - 1) {1'b0}}, fire_read_w[s]} -
                                               {{(COUNT_W - 1) {1'b0}}, done_read_w[s]};
        end
      end
      assign reading[s] = w_readers_reg[s*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
    end
  endgenerate

  // Direct W slots are free once the last RE pass reading them is accepted, because a
  // later filter writes W only after its own issue cycles in the same pipeline
  assign needs_fire = take || (pass_valid && !pass_fire);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w_busy_reg <= {SLOTS{1'b0}};
      w_wait_reg <= {SLOTS{1'b0}};
      w_hold_reg <= {SLOTS{1'b0}};
    end else begin
      w_busy_reg <= (w_busy_reg | filter_w) & ~w_hold_reg;
      w_hold_reg <= (pass_fire ? w_wait_reg : {SLOTS{1'b0}}) |
                    (needs_fire ? {SLOTS{1'b0}} : loose_w);
      w_wait_reg <= (pass_fire ? {SLOTS{1'b0}} : w_wait_reg) |
                    (needs_fire ? loose_w : {SLOTS{1'b0}});
    end
  end

  // An iterative item holds its Aq slot until its final ITER pass is done. A filter may
  // take the slot once that pass is accepted, but a new Aq only once no pass reads it,
  // because the Aq write does not follow the op pipeline.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w_iter_hold_reg <= {SLOTS{1'b0}};
      w_iter_open_reg <= {SLOTS{1'b0}};
      idle_hreg_reg   <= 2'b00;
      idle_w_reg      <= {SLOTS{1'b0}};
    end else begin
      w_iter_hold_reg <= (w_iter_hold_reg | grant_w) & ~done_free_w & ~(array_idle ? idle_w_reg : 4'b0000);
      w_iter_open_reg <= (w_iter_open_reg | grant_w) & ~close_w & ~(array_idle ? idle_w_reg : 4'b0000);
      idle_hreg_reg <= (array_idle ? 2'b00 : idle_hreg_reg) | idle_free_hreg;
      idle_w_reg <= (array_idle ? 4'b0000 : idle_w_reg) | idle_free_w;
    end
  end

  // The array, the solver and the iterative control report their own tails
  assign drained = flight_fill_reg == {(FLIGHT_PTR_W + 1) {1'b0}};
  assign w_busy = w_busy_reg;
  assign w_filter_busy = w_busy_reg | w_iter_open_reg;
  assign w_iter_free = ~(w_busy_reg | w_iter_hold_reg | reading);
  assign flight_fill = flight_fill_reg;

endmodule
