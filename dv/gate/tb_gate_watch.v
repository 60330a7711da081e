// Unknown-value watch of control outputs

`timescale 1ns / 1ps

module tb_gate_watch #(
    parameter WIDTH    = 1,
    parameter PROGRESS = 1000
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] watched,
    output reg  [     31:0] checked,
    output reg  [     31:0] unknown
);

  localparam REPORTED = 10;

  initial begin
    checked = 0;
    unknown = 0;
  end

  // Check every cycle out of reset
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked = checked + 1;
      if (PROGRESS > 0 && checked % PROGRESS == 0) begin
        $display("gate: %0d cycles out of reset", checked);
      end
      if (^watched === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= REPORTED) begin
          $display("FAIL: unknown control output at %0t: %b", $time, watched);
        end
      end
    end
  end

endmodule
