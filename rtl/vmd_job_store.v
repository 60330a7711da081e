// Context store and descriptor copies of the job table

`include "vmd_defs.vh"

module vmd_job_store #(
    parameter CONTEXTS = 1,
    parameter CTX_W    = (CONTEXTS > 2) ? 2 : 1
) (
    input wire clk,
    input wire rst_n,

    // Descriptor beats of the fetch
    input wire                       beat_write,
    input wire [          CTX_W-1:0] beat_ctx,
    input wire [                2:0] beat_index,
    input wire [`VMD_AXI_DATA_W-1:0] beat_data,

    // Copy of a picked slice's descriptor into its entry
    input  wire                   copy_start,
    input  wire [`VMD_SLOT_W-1:0] copy_slot,
    input  wire [      CTX_W-1:0] copy_from,
    input  wire [ `VMD_SLOTS-1:0] copy_abort,
    output wire                   copy_busy,
    output wire [   CONTEXTS-1:0] copy_ctx,
    output wire                   copy_done,
    output wire [`VMD_SLOT_W-1:0] copy_done_slot,

    // Job table descriptors
    output wire [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc
);

  localparam SLOTS = `VMD_SLOTS;
  localparam SLOT_W = `VMD_SLOT_W;
  localparam DESC_W = `VMD_DESC_W;
  localparam BEAT_W = `VMD_AXI_DATA_W;
  localparam BEATS = `VMD_DESC_BEATS;
  localparam DEPTH = BEATS * CONTEXTS;
  localparam RAM_ADDR_W = $clog2(DEPTH);

  reg copy_busy_reg;
  reg [SLOT_W-1:0] copy_slot_reg;
  reg [CTX_W-1:0] copy_ctx_reg;
  reg [3:0] read_beat_reg;
  reg land_valid_reg;
  reg [2:0] land_beat_reg;

  // A fetch beat takes the port, because the descriptor stream has no ready
  wire copy_read = copy_busy_reg && !read_beat_reg[3] && !beat_write;
  wire copy_stop = copy_abort[copy_slot_reg];
  // One context uses the beat index alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CTX_W+2:0] write_addr = {beat_ctx, beat_index};
  wire [CTX_W+2:0] read_addr = {copy_ctx_reg, read_beat_reg[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RAM_ADDR_W-1:0] ram_addr = beat_write ? write_addr[RAM_ADDR_W-1:0] :
      read_addr[RAM_ADDR_W-1:0];
  wire [BEAT_W-1:0] ram_rdata;

  vmd_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk  (clk),
      .en   (beat_write || copy_read),
      .we   (beat_write),
      .addr (ram_addr),
      .wdata(beat_data),
      .rdata(ram_rdata)
  );

  assign copy_done = copy_busy_reg && land_valid_reg && land_beat_reg == 3'd7 && !copy_stop;

  // Read the store one beat a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_busy_reg  <= 1'b0;
      land_valid_reg <= 1'b0;
      read_beat_reg  <= 4'd0;
    end else begin
      land_valid_reg <= copy_read && !copy_stop;
      if (copy_start) begin
        copy_busy_reg <= 1'b1;
        copy_slot_reg <= copy_slot;
        copy_ctx_reg  <= copy_from;
        read_beat_reg <= 4'd0;
      end else if (copy_stop || copy_done) begin
        copy_busy_reg <= 1'b0;
      end else if (copy_read) begin
        read_beat_reg <= read_beat_reg + 1'b1;
      end
      land_beat_reg <= read_beat_reg[2:0];
    end
  end

  // Land each beat in the entry's descriptor
  genvar slot_g;
  generate
    for (slot_g = 0; slot_g < SLOTS; slot_g = slot_g + 1) begin : gen_desc
      reg     [DESC_W-1:0] data_reg;
      integer              beat;

      always @(posedge clk) begin
        for (beat = 0; beat < BEATS; beat = beat + 1) begin
          if (land_valid_reg && copy_busy_reg && copy_slot_reg == slot_g &&
              land_beat_reg == beat[2:0]) begin
            data_reg[BEAT_W*beat+:BEAT_W] <= ram_rdata;
          end
        end
      end

      assign job_desc[DESC_W*slot_g+:DESC_W] = data_reg;
    end
  endgenerate

  genvar ctx_g;
  generate
    for (ctx_g = 0; ctx_g < CONTEXTS; ctx_g = ctx_g + 1) begin : gen_ctx
      assign copy_ctx[ctx_g] = copy_busy_reg && copy_ctx_reg == ctx_g;
    end
  endgenerate

  assign copy_busy = copy_busy_reg;
  assign copy_done_slot = copy_slot_reg;

endmodule
