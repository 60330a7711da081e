// Reciprocal square root unit testbench

module tb_rsqrt;

  localparam MAX_VALUES = 8192;
  localparam LATENCY = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg flush = 1'b0;
  always #1 clk = !clk;

  reg         in_valid;
  reg  [31:0] in_value;
  reg  [12:0] in_tag;
  wire        out_valid;
  wire [31:0] out_y;
  wire [ 5:0] out_n;
  wire [12:0] out_tag;

  vmd_rsqrt #(
      .TAG_W(13)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(in_valid),
      .in_value(in_value),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_y(out_y),
      .out_n(out_n),
      .out_tag(out_tag)
  );

  integer value_count;
  reg [31:0] values[MAX_VALUES];
  integer gap_percent;
  integer disturb;
  integer out_file;
  integer errors = 0;
  integer received = 0;
  bit recording = 1'b0;

  // Cycle counter and watchdog
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 200000) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Results leave in issue order with their tags
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (!recording) begin
        $display("FAIL: result with tag %0d after the reset or flush", out_tag);
        errors++;
      end else begin
        if (out_tag != received[12:0]) begin
          $display("FAIL: result %0d carries tag %0d", received, out_tag);
          errors++;
        end
        $fdisplay(out_file, "%0d %0d %0d", out_tag, out_y, out_n);
        received++;
      end
    end
  end

  // Issue a few values, then reset or flush with them in flight
  task automatic disturb_traffic();
    for (int k = 0; k < LATENCY / 2; k++) begin
      @(negedge clk);
      in_valid = 1'b1;
      in_value = values[k];
      in_tag   = 13'h1FFF;
    end
    @(negedge clk);
    in_valid = 1'b0;
    $display("tb_rsqrt: %s at cycle %0d with %0d values in flight",
             disturb == 1 ? "reset" : "flush", cycle, LATENCY / 2);
    if (disturb == 1) rst_n = 1'b0;
    else flush = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    flush = 1'b0;
  endtask

  initial begin
    string stim_path, out_path;
    integer file, code;
    in_valid = 1'b0;
    in_value = 32'd1;
    in_tag   = 13'd0;
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("out=%s", out_path)) out_path = "out.txt";
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("disturb=%d", disturb)) disturb = 0;
    file = $fopen(stim_path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", stim_path);
      $fatal(1);
    end
    value_count = 0;
    while (value_count < MAX_VALUES && $fscanf(file, "%h", values[value_count]) == 1) value_count++;
    $fclose(file);
    out_file = $fopen(out_path, "w");
    $display("tb_rsqrt: %0d values, gap %0d percent", value_count, gap_percent);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (disturb != 0) disturb_traffic();
    recording = 1'b1;

    // Issue every value, one per cycle with random gaps
    for (int k = 0; k < value_count; k++) begin
      @(negedge clk);
      while ($urandom % 100 < gap_percent) begin
        in_valid = 1'b0;
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_value = values[k];
      in_tag   = k[12:0];
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    $fclose(out_file);
    if (received != value_count) begin
      $display("FAIL: %0d of %0d results", received, value_count);
      errors++;
    end
    if (errors != 0) begin
      $display("FAIL: %0d testbench errors", errors);
      $fatal(1);
    end
    $display("tb_rsqrt: %0d results in %0d cycles", received, cycle);
    $finish;
  end

endmodule
