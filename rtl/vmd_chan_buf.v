// Channel buffer

module vmd_chan_buf (
    input  wire         clk,
    // Write port, one row per cycle
    input  wire         wr_valid,
    input  wire         wr_block,
    input  wire [  1:0] wr_est,
    input  wire [  5:0] wr_row,
    input  wire [511:0] wr_data,
    // Read port, one row of one or two estimates, data one cycle later
    input  wire         rd_valid,
    input  wire         rd_pair,
    input  wire         rd_block,
    input  wire [  1:0] rd_est0,
    input  wire [  1:0] rd_est1,
    input  wire [  5:0] rd_row,
    output wire [511:0] rd_data0,
    output wire [511:0] rd_data1
);

  // Banks by block slot and estimate parity. The writer and the reader work
  // on different block slots, and a pair reads estimates of both parities,
  // so a bank sees one access per cycle.
  wire [511:0] bank_data[0:3];
  reg [1:0] rd_bank0_reg;
  reg [1:0] rd_bank1_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      wire write = wr_valid && ({wr_block, wr_est[0]} == bank);
      wire read0 = rd_valid && ({rd_block, rd_est0[0]} == bank);
      wire read1 = rd_valid && rd_pair && ({rd_block, rd_est1[0]} == bank);
      wire [6:0] address = write ? {wr_est[1], wr_row} :
          (read0 ? {rd_est0[1], rd_row} : {rd_est1[1], rd_row});

      vmd_ram_sp #(
          .DEPTH(128),
          .WIDTH(512)
      ) u_ram (
          .clk(clk),
          .en(write || read0 || read1),
          .we(write),
          .addr(address),
          .wdata(wr_data),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  // Select the banks read last cycle
  always @(posedge clk) begin
    if (rd_valid) begin
      rd_bank0_reg <= {rd_block, rd_est0[0]};
      rd_bank1_reg <= {rd_block, rd_est1[0]};
    end
  end

  assign rd_data0 = bank_data[rd_bank0_reg];
  assign rd_data1 = bank_data[rd_bank1_reg];

endmodule
