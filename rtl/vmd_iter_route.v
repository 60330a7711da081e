// Quad routing of an update beat to the store columns

module vmd_iter_route #(
    parameter ENTRY_W = 32
) (
    input  wire [           15:0] in_valid,
    // Ports of a group carry one RE and quad, so only port 4g's are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       16*4-1:0] in_re,
    input  wire [       16*4-1:0] in_layer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 16*ENTRY_W-1:0] in_data,
    output reg  [            3:0] column_valid,
    output reg  [        4*4-1:0] column_re,
    output reg  [4*4*ENTRY_W-1:0] column_data
);

  localparam QUAD_W = 4 * ENTRY_W;

  // Quad of each port group: its RE, its quad and the column they select.
  // A group writes its whole quad, because the macros have no write mask.
  wire [3:0] group_valid;
  wire [7:0] group_column;

  genvar group;
  generate
    for (group = 0; group < 4; group = group + 1) begin : g_group
      assign group_valid[group] = |in_valid[4*group+:4];
      assign group_column[2*group+:2] = in_re[16*group+:2] + in_layer[16*group+2+:2];
    end
  endgenerate

  // Select the group for every column. The groups of a beat select distinct
  // columns (a_route_distinct), so the select is an AND-OR.
  integer column;
  integer source;
  reg hit;

  always @(*) begin
    column_valid = 4'd0;
    column_re    = 16'd0;
    column_data  = {4 * QUAD_W{1'b0}};
    for (column = 0; column < 4; column = column + 1) begin
      for (source = 0; source < 4; source = source + 1) begin
        hit = group_valid[source] && (group_column[2*source+:2] == column[1:0]);
        column_valid[column] = column_valid[column] | hit;
        column_re[4*column+:4] = column_re[4*column+:4] | ({4{hit}} & in_re[16*source+:4]);
        column_data[column*QUAD_W+:QUAD_W] = column_data[column*QUAD_W+:QUAD_W] |
            ({QUAD_W{hit}} & in_data[source*QUAD_W+:QUAD_W]);
      end
    end
  end

endmodule
