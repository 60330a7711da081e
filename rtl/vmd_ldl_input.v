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
    output wire                                     full,
    input  wire                                     take,
    output wire                                     held_buf,
    output wire [                  `VMD_SLOT_W-1:0] held_slot,
    output wire [                 `VMD_LAYER_W-1:0] held_layers,
    output wire [                `VMD_SIGMA2_W-1:0] held_sigma2,
    output wire [  `VMD_MAX_LAYERS*`VMD_GRAM_W-1:0] held_diag,
    input  wire [                              3:0] column,
    output wire [`VMD_MAX_LAYERS*2*`VMD_GRAM_W-1:0] column_data,
    output wire                                     reserved
);

  localparam N = `VMD_MAX_LAYERS;
  localparam GW = `VMD_GRAM_W;
  localparam EW = 2 * GW;

  reg reserved_reg;
  reg full_reg;
  reg buf_reg;
  reg [`VMD_SLOT_W-1:0] slot_reg;
  reg [`VMD_LAYER_W-1:0] layers_reg;
  reg [`VMD_SIGMA2_W-1:0] sigma2_reg;

  wire accept = solve_valid && solve_ready;

  assign solve_ready = !reserved_reg;
  assign full = full_reg;
  assign reserved = reserved_reg;
  assign held_buf = buf_reg;
  assign held_slot = slot_reg;
  assign held_layers = layers_reg;
  assign held_sigma2 = sigma2_reg;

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

  // Store the lanes of each Gram beat. Entry (r, c) of the lower triangle is
  // number r(r+1)/2 + c of the beat stream.
  genvar row;
  genvar col;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      wire [(row+1)*EW-1:0] row_entries;

      for (col = 0; col <= row; col = col + 1) begin : g_col
        localparam [8:0] INDEX = row * (row + 1) / 2 + col;
        reg [EW-1:0] entry_reg;
        reg hit;
        reg [EW-1:0] value;
        integer lane;

        always @(*) begin
          hit   = 1'b0;
          value = {EW{1'b0}};
          for (lane = 0; lane < `VMD_LANES; lane = lane + 1) begin
            if (gram_mask[lane] && {1'b0, gram_index} + lane[8:0] == INDEX) begin
              hit   = 1'b1;
              value = gram_data[EW*lane+:EW];
            end
          end
        end

        always @(posedge clk) begin
          if (gram_valid && hit) begin
            entry_reg <= value;
          end
        end

        assign row_entries[EW*col+:EW] = entry_reg;
      end

      // read the diagonal and one column of the row
      reg [EW-1:0] row_column;
      integer select;
      always @(*) begin
        row_column = {EW{1'b0}};
        for (select = 0; select <= row; select = select + 1) begin
          if (column == select[3:0]) begin
            row_column = row_entries[EW*select+:EW];
          end
        end
      end

      assign held_diag[GW*row+:GW]   = row_entries[EW*row+:GW];
      assign column_data[EW*row+:EW] = row_column;
    end
  endgenerate

endmodule
