// Solver A^-1 double buffer

`include "vmd_defs.vh"

module vmd_ldl_ainv_buf (
    input wire clk,
    input wire rst_n,

    // column writes: entry (r, c) and its mirror (c, r) for r >= c
    input wire                    wr_buf,
    input wire                    wr_valid,
    input wire [             3:0] wr_col,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            15:0] wr_en,
    input wire [       16*32-1:0] wr_lower,
    input wire [       16*32-1:0] wr_upper,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                    wr_layers_en,
    input wire [`VMD_LAYER_W-1:0] wr_layers,

    // filter read port
    input  wire                                rd_valid,
    input  wire                                rd_buf,
    input  wire [                         5:0] rd_index,
    output reg  [`VMD_LANES*2*`VMD_AINV_W-1:0] rd_data
);

  localparam N = `VMD_MAX_LAYERS;
  localparam BANKS = `VMD_LANES;
  localparam SLOTS = N / BANKS;
  localparam HW = `VMD_AINV_W;
  localparam CW = 2 * HW;
  localparam SW = 3 * HW;
  localparam WORD_W = SLOTS * SW;
  localparam ADDR_W = 5;

  // Only the lower triangle is kept, each entry with the rounded mirror of its
  // imaginary part. Entry (r, c) sits in bank (r + c) mod 4 at word {buffer, c},
  // slot r / 4. A column write then fills one word per bank, and the four rows
  // of a read, whether below or above the diagonal, fall in four different banks.
  reg [`VMD_LAYER_W-1:0] layers_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      layers_reg[0] <= 0;
      layers_reg[1] <= 0;
    end else if (wr_layers_en) begin
      layers_reg[wr_buf] <= wr_layers;
    end
  end

  // Gather each bank's word of the column. Slots of rows above the column are
  // written with whatever their lanes hold, which is safe because those entries
  // are always read through their mirror, so no write enable per row is needed.
  reg [WORD_W-1:0] wr_word[0:BANKS-1];
  integer wr_bank;
  integer wr_slot;
  integer wr_rotate;
  integer wr_row;

  always @(*) begin
    wr_row  = 0;
    wr_slot = 0;
    for (wr_bank = 0; wr_bank < BANKS; wr_bank = wr_bank + 1) begin
      wr_word[wr_bank] = {WORD_W{1'b0}};
      for (wr_rotate = 0; wr_rotate < BANKS; wr_rotate = wr_rotate + 1) begin
        if (wr_col[1:0] == wr_rotate[1:0]) begin
          for (wr_slot = 0; wr_slot < SLOTS; wr_slot = wr_slot + 1) begin
            wr_row = BANKS * wr_slot + ((wr_bank - wr_rotate) & (BANKS - 1));
            wr_word[wr_bank][SW*wr_slot+:SW] = {
              wr_upper[32*wr_row+HW+:HW], wr_lower[32*wr_row+:CW]
            };
          end
        end
      end
    end
  end

  // route each lane's row to its bank
  reg [ADDR_W-1:0] rd_addr[0:BANKS-1];
  reg [1:0] rd_slot[0:BANKS-1];
  reg [BANKS-1:0] rd_mirror;
  reg [3:0] rd_row;
  integer rd_bank;

  always @(*) begin
    for (rd_bank = 0; rd_bank < BANKS; rd_bank = rd_bank + 1) begin
      rd_row = {rd_index[5:4], rd_bank[1:0] - rd_index[1:0]};
      rd_mirror[rd_bank] = rd_row < rd_index[3:0];
      if (rd_mirror[rd_bank]) begin
        rd_addr[rd_bank] = {rd_buf, rd_row};
        rd_slot[rd_bank] = rd_index[3:2];
      end else begin
        rd_addr[rd_bank] = {rd_buf, rd_index[3:0]};
        rd_slot[rd_bank] = rd_row[3:2];
      end
    end
  end

  // banks
  wire [WORD_W-1:0] rd_word[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      vmd_ram_1r1w #(
          .DEPTH(2 * N),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_valid),
          .wr_addr({wr_buf, wr_col}),
          .wr_data(wr_word[bank]),
          .rd_en  (rd_valid),
          .rd_addr(rd_addr[bank]),
          .rd_data(rd_word[bank])
      );
    end
  endgenerate

  // carry the entry position along the RAM read
  reg [`VMD_LANES-1:0] rd_zero_reg;
  reg [1:0] rd_slot_reg[0:BANKS-1];
  reg [BANKS-1:0] rd_mirror_reg;
  reg [1:0] rd_rotate_reg;
  integer lane;
  integer pos_bank;

  always @(posedge clk) begin
    rd_rotate_reg <= rd_index[1:0];
    for (lane = 0; lane < `VMD_LANES; lane = lane + 1) begin
      rd_zero_reg[lane] <= !rd_valid || 4 * rd_index[5:4] + lane >= layers_reg[rd_buf] ||
          {1'b0, rd_index[3:0]} >= layers_reg[rd_buf];
    end
    for (pos_bank = 0; pos_bank < BANKS; pos_bank = pos_bank + 1) begin
      rd_slot_reg[pos_bank]   <= rd_slot[pos_bank];
      rd_mirror_reg[pos_bank] <= rd_mirror[pos_bank];
    end
  end

  // pick each bank's entry, then turn the banks back into lanes
  reg [CW-1:0] rd_entry[0:BANKS-1];
  reg [CW-1:0] rd_lane[0:`VMD_LANES-1];
  integer entry_bank;
  integer entry_slot;
  integer out_lane;
  integer out_rotate;

  always @(*) begin
    for (entry_bank = 0; entry_bank < BANKS; entry_bank = entry_bank + 1) begin
      rd_entry[entry_bank] = {CW{1'b0}};
      for (entry_slot = 0; entry_slot < SLOTS; entry_slot = entry_slot + 1) begin
        if (rd_slot_reg[entry_bank] == entry_slot[1:0]) begin
          rd_entry[entry_bank] = {
            rd_mirror_reg[entry_bank] ? rd_word[entry_bank][SW*entry_slot+CW+:HW] :
                rd_word[entry_bank][SW*entry_slot+HW+:HW],
            rd_word[entry_bank][SW*entry_slot+:HW]
          };
        end
      end
    end
    for (out_lane = 0; out_lane < `VMD_LANES; out_lane = out_lane + 1) begin
      rd_lane[out_lane] = {CW{1'b0}};
      for (out_rotate = 0; out_rotate < BANKS; out_rotate = out_rotate + 1) begin
        if (rd_rotate_reg == out_rotate[1:0]) begin
          rd_lane[out_lane] = rd_entry[(out_lane+out_rotate)&(BANKS-1)];
        end
      end
    end
  end

  integer data_lane;
  always @(posedge clk) begin
    for (data_lane = 0; data_lane < `VMD_LANES; data_lane = data_lane + 1) begin
      if (rd_zero_reg[data_lane]) begin
        rd_data[CW*data_lane+:CW] <= {CW{1'b0}};
      end else begin
        rd_data[CW*data_lane+:CW] <= rd_lane[data_lane];
      end
    end
  end

endmodule
