// Channel buffer

module vmd_chan_buf (
    input  wire         clk,
    // Write port, one row per cycle
    input  wire         wr_valid,
    input  wire         wr_block,
    input  wire [  1:0] wr_est,
    input  wire [  5:0] wr_row,
    input  wire [511:0] wr_data,
    // Read port, data one cycle later
    input  wire         rd_valid,
    input  wire         rd_block,
    input  wire [  1:0] rd_est,
    input  wire [  5:0] rd_row,
    output wire [511:0] rd_data
);

  // Banks by block slot and estimate parity; the writer and the reader
  // always work on different block slots, so a bank sees one access per cycle
  wire [511:0] bank_data[0:3];
  reg [1:0] rd_bank_reg;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      wire write = wr_valid && ({wr_block, wr_est[0]} == bank);
      wire read = rd_valid && ({rd_block, rd_est[0]} == bank);

      vmd_ram_sp #(
          .DEPTH(128),
          .WIDTH(512)
      ) u_ram (
          .clk(clk),
          .en(write || read),
          .we(write),
          .addr(write ? {wr_est[1], wr_row} : {rd_est[1], rd_row}),
          .wdata(wr_data),
          .rdata(bank_data[bank])
      );
    end
  endgenerate

  // Select the bank read last cycle
  always @(posedge clk) begin
    if (rd_valid) begin
      rd_bank_reg <= {rd_block, rd_est[0]};
    end
  end

  assign rd_data = bank_data[rd_bank_reg];

endmodule
