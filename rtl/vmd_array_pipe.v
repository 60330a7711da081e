// Array delay line

module vmd_array_pipe #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  generate
    if (DEPTH == 0) begin : g_wire
      assign out_data = in_data;
    end else if (DEPTH == 1) begin : g_one
      reg [WIDTH-1:0] stage_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_reg <= {WIDTH{1'b0}};
        end else begin
          stage_reg <= in_data;
        end
      end

      assign out_data = stage_reg;
    end else begin : g_chain
      reg [DEPTH*WIDTH-1:0] stages_reg;

      // Shift one stage per cycle
      always @(posedge clk) begin
        if (!rst_n) begin
          stages_reg <= {DEPTH * WIDTH{1'b0}};
        end else begin
          stages_reg <= {stages_reg[(DEPTH-1)*WIDTH-1:0], in_data};
        end
      end

      assign out_data = stages_reg[DEPTH*WIDTH-1-:WIDTH];
    end
  endgenerate

endmodule
