// RAM wrapper testbench

module tb_ram_wrappers;

  import vmd_tb_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  random_source rng;
  int           seed;
  int           errors = 0;
  int           checks = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("FAIL: %s", message);
  endfunction

  // One-port wrapper against a reference array
  `define SP_CASE(NAME, D, W) \
    logic              NAME``_en; \
    logic              NAME``_we; \
    logic [$clog2(D)-1:0] NAME``_addr; \
    logic [W-1:0]      NAME``_wdata; \
    logic [W-1:0]      NAME``_rdata; \
    logic [W-1:0]      NAME``_model[D]; \
    logic [W-1:0]      NAME``_expect; \
    logic              NAME``_check = 1'b0; \
    vmd_ram_sp #(.DEPTH(D), .WIDTH(W)) u_``NAME ( \
        .clk(clk), .en(NAME``_en), .we(NAME``_we), .addr(NAME``_addr), \
        .wdata(NAME``_wdata), .rdata(NAME``_rdata)); \
    always @(posedge clk) begin \
      if (NAME``_check) begin \
        checks++; \
        if (NAME``_rdata !== NAME``_expect) fail($sformatf("%s read %h, expected %h", `"NAME`", \
            NAME``_rdata, NAME``_expect)); \
      end \
      NAME``_check = 1'b0; \
      if (NAME``_en && NAME``_we) NAME``_model[NAME``_addr] = NAME``_wdata; \
      if (NAME``_en && !NAME``_we && written_``NAME[NAME``_addr]) begin \
        NAME``_expect = NAME``_model[NAME``_addr]; \
        NAME``_check = 1'b1; \
      end \
      if (NAME``_en && NAME``_we) written_``NAME[NAME``_addr] = 1'b1; \
      NAME``_en <= rng.chance(80); \
      NAME``_we <= rng.chance(50); \
      NAME``_addr <= ($clog2(D))'(rng.range(0, D - 1)); \
      for (int w = 0; w < W; w += 32) NAME``_wdata[w+:32] <= rng.next(); \
    end

  // Read and write ports against a reference array; same-address reads see old data
  `define RW_CASE(NAME, D, W) \
    logic              NAME``_wr_en; \
    logic [$clog2(D)-1:0] NAME``_wr_addr; \
    logic [W-1:0]      NAME``_wr_data; \
    logic              NAME``_rd_en; \
    logic [$clog2(D)-1:0] NAME``_rd_addr; \
    logic [W-1:0]      NAME``_rd_data; \
    logic [W-1:0]      NAME``_model[D]; \
    logic [W-1:0]      NAME``_expect; \
    logic              NAME``_check = 1'b0; \
    vmd_ram_1r1w #(.DEPTH(D), .WIDTH(W)) u_``NAME ( \
        .clk(clk), .wr_en(NAME``_wr_en), .wr_addr(NAME``_wr_addr), .wr_data(NAME``_wr_data), \
        .rd_en(NAME``_rd_en), .rd_addr(NAME``_rd_addr), .rd_data(NAME``_rd_data)); \
    always @(posedge clk) begin \
      if (NAME``_check) begin \
        checks++; \
        if (NAME``_rd_data !== NAME``_expect) fail($sformatf("%s read %h, expected %h", `"NAME`", \
            NAME``_rd_data, NAME``_expect)); \
      end \
      NAME``_check = 1'b0; \
      if (NAME``_rd_en && written_``NAME[NAME``_rd_addr]) begin \
        NAME``_expect = NAME``_model[NAME``_rd_addr]; \
        NAME``_check = 1'b1; \
      end \
      if (NAME``_wr_en) begin \
        NAME``_model[NAME``_wr_addr] = NAME``_wr_data; \
        written_``NAME[NAME``_wr_addr] = 1'b1; \
      end \
      NAME``_wr_en <= rng.chance(70); \
      NAME``_rd_en <= rng.chance(70); \
      NAME``_wr_addr <= ($clog2(D))'(rng.range(0, D - 1)); \
      NAME``_rd_addr <= rng.chance(20) ? ($clog2(D))'(rng.range(0, D - 1)) : \
          ($clog2(D))'(rng.range(0, D - 1)); \
      for (int w = 0; w < W; w += 32) NAME``_wr_data[w+:32] <= rng.next(); \
    end

  bit written_sp_256x256[1024];
  bit written_sp_64x256 [ 128];
  bit written_sp_128x64 [ 300];
  bit written_sp_flops  [ 100];
  bit written_rw_64x64  [  48];
  bit written_rw_32x46  [ 200];
  bit written_rw_flops  [  64];

  `SP_CASE(sp_256x256, 1024, 256)
  `SP_CASE(sp_64x256, 128, 512)
  `SP_CASE(sp_128x64, 300, 70)
  `SP_CASE(sp_flops, 100, 40)
  `RW_CASE(rw_64x64, 48, 512)
  `RW_CASE(rw_32x46, 200, 100)
  `RW_CASE(rw_flops, 64, 32)

  // Make same-address read and write common in one case
  always @(posedge clk) begin
    if (rng.chance(30)) rw_64x64_rd_addr <= rw_64x64_wr_addr;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    $display("RAM wrapper test, seed %0d", seed);
    repeat (40000) @(posedge clk);
    $display("%0d reads checked", checks);
    if (checks < 10000) fail("too few reads checked");
    if (errors == 0) $display("PASS: RAM wrappers");
    else $display("FAIL: RAM wrappers with %0d errors", errors);
    $finish;
  end

endmodule
