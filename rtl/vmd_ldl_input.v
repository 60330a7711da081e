// Solver input matrix

`include "vmd_defs.vh"

module vmd_ldl_input (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // reservation
    input  wire                     solve_valid,
    output wire                     solve_ready,
    input  wire                     solve_buf,
    input  wire [  `VMD_SLOT_W-1:0] solve_slot,
    input  wire [ `VMD_LAYER_W-1:0] solve_layers,
    input  wire [`VMD_SIGMA2_W-1:0] solve_sigma2,

    // Gram entries
    input wire                                gram_valid,
    input wire [                         7:0] gram_index,
    input wire [              `VMD_LANES-1:0] gram_mask,
    input wire [`VMD_LANES*2*`VMD_GRAM_W-1:0] gram_data,
    input wire                                gram_last,

    // hand-over to the working storage
    output wire                         full,
    input  wire                         take,
    output wire                         held_buf,
    output wire [      `VMD_SLOT_W-1:0] held_slot,
    output wire [     `VMD_LAYER_W-1:0] held_layers,
    output wire [    `VMD_SIGMA2_W-1:0] held_sigma2,
    output wire [136*2*`VMD_GRAM_W-1:0] held_matrix,
    output wire                         reserved
);

  localparam ENTRIES = `VMD_MAX_LAYERS * (`VMD_MAX_LAYERS + 1) / 2;
  localparam EW = 2 * `VMD_GRAM_W;

  reg reserved_reg;
  reg full_reg;
  reg buf_reg;
  reg [`VMD_SLOT_W-1:0] slot_reg;
  reg [`VMD_LAYER_W-1:0] layers_reg;
  reg [`VMD_SIGMA2_W-1:0] sigma2_reg;
  reg [ENTRIES*EW-1:0] matrix_reg;

  wire accept = solve_valid && solve_ready;

  assign solve_ready = !reserved_reg;
  assign full = full_reg;
  assign reserved = reserved_reg;
  assign held_buf = buf_reg;
  assign held_slot = slot_reg;
  assign held_layers = layers_reg;
  assign held_sigma2 = sigma2_reg;
  assign held_matrix = matrix_reg;

  // track the reservation
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      reserved_reg <= 1'b0;
      full_reg     <= 1'b0;
    end else begin
      if (accept) begin
        reserved_reg <= 1'b1;
      end else if (take) begin
        reserved_reg <= 1'b0;
      end
      if (gram_valid && gram_last) begin
        full_reg <= 1'b1;
      end else if (take) begin
        full_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      buf_reg    <= solve_buf;
      slot_reg   <= solve_slot;
      layers_reg <= solve_layers;
      sigma2_reg <= solve_sigma2;
    end
  end

  // store the lanes of each Gram beat
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg hit;
      reg [EW-1:0] value;
      integer lane;
      always @(*) begin
        hit   = 1'b0;
        value = {EW{1'b0}};
        for (lane = 0; lane < `VMD_LANES; lane = lane + 1) begin
          if (gram_mask[lane] && {1'b0, gram_index} + lane[8:0] == entry) begin
            hit   = 1'b1;
            value = gram_data[EW*lane+:EW];
          end
        end
      end
      always @(posedge clk) begin
        if (gram_valid && hit) begin
          matrix_reg[EW*entry+:EW] <= value;
        end
      end
    end
  endgenerate

endmodule
