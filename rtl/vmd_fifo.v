// Synchronous flop FIFO

module vmd_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    input  wire                         in_valid,
    output wire                         in_ready,
    input  wire [            WIDTH-1:0] in_data,
    output wire                         out_valid,
    input  wire                         out_ready,
    output wire [            WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH + 1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_ENTRY = LAST[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg  [DEPTH*WIDTH-1:0] storage_reg;
  reg  [      PTR_W-1:0] wr_ptr_reg;
  reg  [      PTR_W-1:0] rd_ptr_reg;
  reg  [    COUNT_W-1:0] count_reg;

  wire                   push = in_valid && in_ready;
  wire                   pop = out_valid && out_ready;

  assign in_ready = (count_reg != FULL_COUNT);
  assign out_valid = (count_reg != {COUNT_W{1'b0}});
  assign out_data = storage_reg[rd_ptr_reg*WIDTH+:WIDTH];
  assign count = count_reg;

  // Write the entry at the write pointer
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      always @(posedge clk) begin
        if (push && (wr_ptr_reg == entry)) begin
          storage_reg[entry*WIDTH+:WIDTH] <= in_data;
        end
      end
    end
  endgenerate

  // Advance pointers and count
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

endmodule
