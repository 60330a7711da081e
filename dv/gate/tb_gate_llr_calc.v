// LLR lane testbench against the model's vectors

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_gate_llr_calc;

  localparam MAX_VECTORS = 65536;
  localparam LATENCY = 11;

  reg clk = 1'b0;
  always #5 clk = !clk;

  // Vector fields, low to high: valid, zero, bits per dimension, I, Q,
  // unbiasing gain, LLR weight, expected LLR bytes
  reg  [              159:0] vectors         [0:MAX_VECTORS-1];
  reg                        in_valid;
  reg  [     `VMD_EST_W-1:0] in_re;
  reg  [     `VMD_EST_W-1:0] in_im;
  reg  [  `VMD_UNBIAS_W-1:0] in_unbias;
  reg  [`VMD_LLRSCALE_W-1:0] in_scale;
  reg  [                2:0] in_bits_per_dim;
  reg                        in_zero;
  wire [               63:0] out_llr;

  vmd_llr_calc dut (
      .clk            (clk),
      .in_valid       (in_valid),
      .in_re          (in_re),
      .in_im          (in_im),
      .in_unbias      (in_unbias),
      .in_scale       (in_scale),
      .in_bits_per_dim(in_bits_per_dim),
      .in_zero        (in_zero),
      .out_llr        (out_llr)
  );

  integer count;
  integer step;
  integer index;
  integer errors = 0;
  integer unknown_at_start = 0;
  reg [1023:0] path;
  reg [159:0] vector;

  initial begin
    if (!$value$plusargs("vectors=%s", path) || !$value$plusargs("count=%d", count)) begin
      $display("FAIL: +vectors and +count are needed");
      $finish;
    end
    $readmemh(path, vectors, 0, count - 1);

    for (step = 0; step < count + LATENCY; step = step + 1) begin
      @(negedge clk);

      // Record that the pipeline starts unknown
      if (step == 1) begin
        unknown_at_start = (^out_llr === 1'bx);
      end

      // Compare the result of the vector applied LATENCY cycles ago
      if (step >= LATENCY) begin
        index  = step - LATENCY;
        vector = vectors[index];
        if (out_llr !== vector[159:96]) begin
          errors = errors + 1;
          if (errors <= 10) begin
            $display(
                "FAIL: vector %0d (valid %0d zero %0d bits %0d I %0d Q %0d gain %0d weight %h)",
                index, vector[0], vector[1], vector[4:2], $signed(vector[20:5]),
                $signed(vector[36:21]), vector[54:37], vector[72:55]);
            $display("FAIL: vector %0d expected %h, observed %h", index, vector[159:96], out_llr);
          end
        end
      end

      // Apply the next vector
      vector = (step < count) ? vectors[step] : 160'd0;
      in_valid = vector[0];
      in_zero = vector[1];
      in_bits_per_dim = vector[4:2];
      in_re = vector[20:5];
      in_im = vector[36:21];
      in_unbias = vector[54:37];
      in_scale = vector[72:55];
    end

    if (!unknown_at_start) begin
      $display("FAIL: out_llr was known before the first vector reached it");
      errors = errors + 1;
    end
    $display("gate: %0d vectors checked, %0d mismatches, output %0s before the first result",
             count, errors, unknown_at_start ? "unknown" : "known");
    if (errors == 0) $display("gate: finished");
    $finish;
  end

endmodule
