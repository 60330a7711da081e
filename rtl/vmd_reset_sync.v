// Reset synchronizer

module vmd_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg meta_reg;
  reg sync_reg;

  // Assert at once, release after two clock edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      meta_reg <= 1'b0;
      sync_reg <= 1'b0;
    end else begin
      meta_reg <= 1'b1;
      sync_reg <= meta_reg;
    end
  end

  // Gate with the input so that reset reaches the logic before the first clock
  // edge, whatever state the synchronizer flops power up in
  assign rst_n_out = sync_reg & rst_n_in;

endmodule
