// Estimate dump monitor

`include "vmd_defs.vh"

module vmd_demapper_monitor (
    input logic                              clk,
    input logic                              rst_n,
    input logic [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc,
    input logic                              read_valid,
    input logic [                      28:0] read_meta,
    input logic [                     255:0] read_data
);

  int    fd = 0;
  string path;

  initial begin
    if ($value$plusargs("est_dump=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $display("FAIL: cannot open estimate dump %s", path);
    end
  end

  // Fields of the read stage: slot, PRB, data symbol, RE, first layer, layers, last, marker
  wire [ 1:0] slot = read_meta[28:27];
  wire [ 8:0] prb = read_meta[26:18];
  wire [ 3:0] symbol = read_meta[17:14];
  wire [ 3:0] re = read_meta[13:10];
  wire [ 3:0] layer0 = read_meta[9:6];
  wire [ 3:0] layers = read_meta[5:2];
  wire        marker = read_meta[0];

  // Write one line per estimate the demapper reads, in the format of the case files
  always @(posedge clk) begin
    if (fd != 0 && rst_n && read_valid && !marker) begin
      logic [31:0] tag;
      shortint i_value, q_value;
      int lane;
      tag = job_desc[slot*`VMD_DESC_W+:32];
      for (lane = 0; lane < layers; lane++) begin
        i_value = read_data[32*lane+:16];
        q_value = read_data[32*lane+16+:16];
        $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d\n", tag, prb, symbol, re, layer0 + lane,
                i_value, q_value);
      end
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
