// Vector harness of the datapath testbenches

`timescale 1ns / 1ps

module tb_gate_vectors #(
    parameter IN_W         = 1,
    parameter OUT_W        = 1,
    parameter LATENCY      = 1,
    parameter RESET_CYCLES = 0,
    parameter CONTROL_W    = 0,
    parameter MAX_VECTORS  = 65536
) (
    output reg              clk,
    output reg              rst_n,
    output reg  [ IN_W-1:0] stimulus,
    input  wire [OUT_W-1:0] response
);

  localparam VECTOR_W = IN_W + 2 * OUT_W;
  localparam REPORTED = 10;
  localparam PROGRESS = 500;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Vector fields, low to high: stimulus, expected response, compare mask
  reg     [VECTOR_W-1:0] vectors              [0:MAX_VECTORS-1];
  reg     [VECTOR_W-1:0] vector;
  reg     [   OUT_W-1:0] expected;
  reg     [   OUT_W-1:0] compare_mask;
  reg     [      1023:0] path;

  integer                count;
  integer                step;
  integer                index;
  integer                errors = 0;
  integer                mismatches = 0;
  integer                unknown = 0;
  integer                unknown_at_start = 0;

  // Watch the control outputs on every cycle out of reset
  wire    [        31:0] control_checked;
  wire    [        31:0] control_unknown;

  generate
    if (CONTROL_W > 0) begin : g_watch
      tb_gate_watch #(
          .WIDTH   (CONTROL_W),
          .PROGRESS(0)
      ) u_watch (
          .clk    (clk),
          .rst_n  (rst_n),
          .watched(response[CONTROL_W-1:0]),
          .checked(control_checked),
          .unknown(control_unknown)
      );
    end else begin : g_no_watch
      assign control_checked = 32'd0;
      assign control_unknown = 32'd0;
    end
  endgenerate

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", path) || !$value$plusargs("count=%d", count)) begin
      $display("FAIL: +vectors and +count are needed");
      $finish;
    end
    if (count < 1 || count > MAX_VECTORS) begin
      $display("FAIL: +count=%0d is outside 1 to %0d", count, MAX_VECTORS);
      $finish;
    end
    $readmemh(path, vectors, 0, count - 1);
    $display("gate: %0d vectors of %0d input and %0d output bits, latency %0d", count, IN_W, OUT_W,
             LATENCY);

    // Record that the pipeline starts unknown
    @(negedge clk);
    unknown_at_start = (^response === 1'bx);

    // Hold reset with quiet inputs
    if (RESET_CYCLES > 0) begin
      stimulus = {IN_W{1'b0}};
      repeat (RESET_CYCLES) @(negedge clk);
    end
    rst_n = 1'b1;

    for (step = 0; step < count + LATENCY; step = step + 1) begin
      // Compare the response to the vector applied LATENCY cycles ago
      if (step >= LATENCY) begin
        index        = step - LATENCY;
        vector       = vectors[index];
        expected     = vector[IN_W+:OUT_W];
        compare_mask = vector[IN_W+OUT_W+:OUT_W];
        if (^vector === 1'bx) begin
          $display("FAIL: vector %0d of the file is unknown or missing", index);
          errors = errors + 1;
        end else if ((response & compare_mask) !== (expected & compare_mask)) begin
          mismatches = mismatches + 1;
          if (^(response & compare_mask) === 1'bx) begin
            unknown = unknown + 1;
          end
          if (mismatches <= REPORTED) begin
            $display("FAIL: vector %0d input %h", index, vector[IN_W-1:0]);
            $display("FAIL: vector %0d expected %h, observed %h, mask %h", index, expected,
                     response, compare_mask);
          end
        end
      end

      if (step > 0 && step % PROGRESS == 0) begin
        $display("gate: %0d of %0d vectors applied, %0d mismatches", step, count, mismatches);
      end

      // Apply the next vector
      vector   = (step < count) ? vectors[step] : {VECTOR_W{1'b0}};
      stimulus = vector[IN_W-1:0];
      @(negedge clk);
    end

    if (!unknown_at_start) begin
      $display("FAIL: the output was known before reset or any input reached it");
      errors = errors + 1;
    end
    errors = errors + mismatches;
    if (CONTROL_W > 0) begin
      $display("gate: control outputs checked on %0d cycles out of reset, %0d unknown",
               control_checked, control_unknown);
      if (control_checked == 0 || control_unknown != 0) errors = errors + 1;
    end
    $display("gate: %0d vectors checked, %0d mismatches, %0d unknown, output %0s at the start",
             count, mismatches, unknown, unknown_at_start ? "unknown" : "known");
    if (errors == 0) $display("gate: finished");
    $finish;
  end

endmodule
