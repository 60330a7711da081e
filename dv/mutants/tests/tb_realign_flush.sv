// Read realigner flush and reset

`include "vmd_defs.vh"

module tb_realign_flush;

  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam BYTES = `VMD_BEAT_BYTES;
  localparam WAIT_CYCLES = 8;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg rst_n = 1'b0;
  reg flush = 1'b0;
  reg in_valid = 1'b0;
  reg [DATA_W-1:0] in_rotated = {DATA_W{1'b0}};
  reg [BYTES-1:0] in_low_mask = {BYTES{1'b1}};
  reg [BYTES-1:0] in_len_mask = {BYTES{1'b1}};
  reg in_first = 1'b1;
  reg in_last = 1'b1;
  reg in_shifted = 1'b0;
  reg in_extra = 1'b0;

  wire out_valid;
  wire [DATA_W-1:0] out_data;
  wire out_last;
  wire out_err;
  wire [`VMD_SLOT_W-1:0] out_slot;
  wire idle;

  vmd_rd_realign dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .in_valid   (in_valid),
      .in_rotated (in_rotated),
      .in_low_mask(in_low_mask),
      .in_len_mask(in_len_mask),
      .in_err     (1'b0),
      .in_first   (in_first),
      .in_last    (in_last),
      .in_shifted (in_shifted),
      .in_extra   (in_extra),
      .in_slot    (`VMD_SLOT_W'd1),
      .out_valid  (out_valid),
      .out_data   (out_data),
      .out_last   (out_last),
      .out_err    (out_err),
      .out_slot   (out_slot),
      .idle       (idle)
  );

  integer errors = 0;
  integer beats;

  task automatic watch(input integer cycles);
    beats = 0;
    repeat (cycles) begin
      @(posedge clk);
      if (out_valid) beats = beats + 1;
    end
  endtask

  // Drive one AXI beat of a request
  task automatic beat(input reg first, input reg last, input reg shifted);
    in_valid   <= 1'b1;
    in_rotated <= {16{$urandom}};
    in_first   <= first;
    in_last    <= last;
    in_shifted <= shifted;
    in_low_mask <= shifted ? {{(BYTES / 2) {1'b0}}, {(BYTES / 2) {1'b1}}} : {BYTES{1'b1}};
    in_len_mask <= {BYTES{1'b1}};
    @(posedge clk);
    in_valid <= 1'b0;
  endtask

  integer seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    watch(4);

    // Check that a two-beat unaligned request delivers two beats
    beat(1'b1, 1'b0, 1'b1);
    beat(1'b0, 1'b1, 1'b1);
    watch(WAIT_CYCLES);
    $display("reference request: %0d beats delivered", beats);
    if (beats != 2) begin
      $display("FAIL: an unaligned two-beat request delivered %0d beats, expected 2", beats);
      errors = errors + 1;
    end

    // Flush while both beats are queued
    beat(1'b1, 1'b0, 1'b1);
    beat(1'b0, 1'b1, 1'b1);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    watch(WAIT_CYCLES);
    $display("flush with two beats queued: %0d beats after it", beats);
    if (beats != 0 || !idle) begin
      $display("FAIL: %0d beats delivered after a flush, idle %0d", beats, idle);
      errors = errors + 1;
    end

    // Reset while beats arrive, then expect an empty queue
    rst_n       <= 1'b0;
    in_valid    <= 1'b1;
    in_first    <= 1'b1;
    in_last     <= 1'b1;
    in_shifted  <= 1'b0;
    in_low_mask <= {BYTES{1'b1}};
    repeat (3) @(posedge clk);
    rst_n    <= 1'b1;
    in_valid <= 1'b0;
    watch(WAIT_CYCLES);
    $display("reset under beats: %0d beats after it", beats);
    if (beats != 0 || !idle) begin
      $display("FAIL: %0d beats delivered after a reset taken under traffic, idle %0d", beats, idle);
      errors = errors + 1;
    end

    if (errors == 0) $display("realigner flush and reset: all checks passed");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
