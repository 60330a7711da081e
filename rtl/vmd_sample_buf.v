// Sample beat buffer

`include "vmd_defs.vh"

module vmd_sample_buf #(
    parameter DEPTH = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Data beats from the read engine
    input wire                       data_beat_valid,
    input wire [`VMD_AXI_DATA_W-1:0] data_beat_data,
    input wire                       data_beat_err,

    // Pop side
    input  wire                         sb_rd_en,
    output wire [  `VMD_AXI_DATA_W-1:0] sb_rd_data,
    output wire                         sb_rd_err,
    output wire [$clog2(DEPTH + 1)-1:0] sb_count
);

  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam BANKS = 2;
  localparam BANK_DEPTH = DEPTH / BANKS;
  localparam BANK_ADDR_W = PTR_W - 1;

  // Pointers and occupancy
  reg [  PTR_W-1:0] wr_ptr_reg;
  reg [  PTR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (data_beat_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (sb_rd_en) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (data_beat_valid && !sb_rd_en) begin
        count_reg <= count_reg + 1'b1;
      end else if (sb_rd_en && !data_beat_valid) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  assign sb_count = count_reg;

  // Banks by address parity, each with one deferred write
  wire [BANKS*DATA_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire                   read_here = sb_rd_en && (rd_ptr_reg[0] == bank);
      wire                   write_here = data_beat_valid && (wr_ptr_reg[0] == bank);

      reg                    deferred_valid_reg;
      reg  [BANK_ADDR_W-1:0] deferred_addr_reg;
      reg  [     DATA_W-1:0] deferred_data_reg;

      // A read owns the port, so an arriving write waits one cycle
      wire                   write_deferred = deferred_valid_reg && !read_here;
      wire                   write_direct = write_here && !read_here && !deferred_valid_reg;
      wire                   defer = write_here && !write_direct;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          deferred_valid_reg <= 1'b0;
        end else if (defer) begin
          deferred_valid_reg <= 1'b1;
        end else if (write_deferred) begin
          deferred_valid_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (defer) begin
          deferred_addr_reg <= wr_ptr_reg[PTR_W-1:1];
          deferred_data_reg <= data_beat_data;
        end
      end

      wire ram_en = read_here || write_deferred || write_direct;
      wire ram_we = !read_here;
      wire [BANK_ADDR_W-1:0] ram_addr = read_here ? rd_ptr_reg[PTR_W-1:1] :
          write_deferred ? deferred_addr_reg : wr_ptr_reg[PTR_W-1:1];
      wire [DATA_W-1:0] ram_wdata = write_deferred ? deferred_data_reg : data_beat_data;

      vmd_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(DATA_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(bank_rdata[bank*DATA_W+:DATA_W])
      );

    end
  endgenerate

  // Error flags beside the data
  wire err_rdata;

  vmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(1)
  ) u_err_ram (
      .clk    (clk),
      .wr_en  (data_beat_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(data_beat_err),
      .rd_en  (sb_rd_en),
      .rd_addr(rd_ptr_reg),
      .rd_data(err_rdata)
  );

  // Register the selected bank for the second cycle of latency
  reg              read_bank_reg;
  reg [DATA_W-1:0] rd_data_reg;
  reg              rd_err_reg;

  always @(posedge clk) begin
    if (sb_rd_en) begin
      read_bank_reg <= rd_ptr_reg[0];
    end
    rd_data_reg <= read_bank_reg ? bank_rdata[DATA_W+:DATA_W] : bank_rdata[DATA_W-1:0];
    rd_err_reg  <= err_rdata;
  end

  assign sb_rd_data = rd_data_reg;
  assign sb_rd_err  = rd_err_reg;

endmodule
