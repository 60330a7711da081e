// Write engine gather lane

`include "vmd_defs.vh"

module vmd_wr_lane #(
    parameter STAGE_AW = 7,
    parameter TAG_W = 2,
    parameter QUEUE_DEPTH = 4
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         flush,
    // Segment accepted in stage A
    input  wire                         issue,
    input  wire                         issue_ue_high,
    input  wire [                  2:0] issue_first,
    input  wire [                  3:0] issue_qm,
    input  wire [                  5:0] issue_pos,
    input  wire                         issue_full,
    input  wire                         issue_write0,
    input  wire                         issue_write1,
    input  wire [         STAGE_AW-1:0] issue_addr,
    input  wire [            TAG_W-1:0] issue_tag,
    // Word of the accepted segment, one cycle after the issue
    input  wire [  `VMD_AXI_DATA_W-1:0] word,
    // Beat queue head
    output wire                         head_valid,
    output wire [         STAGE_AW-1:0] head_addr,
    output wire [            TAG_W-1:0] head_tag,
    output wire [  `VMD_AXI_DATA_W-1:0] head_data,
    input  wire                         head_pop,
    output wire [$clog2(QUEUE_DEPTH):0] queue_count,
    output wire                         double_push,
    output wire                         idle
);

  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam BYTES = `VMD_BEAT_BYTES;
  localparam PTR_W = $clog2(QUEUE_DEPTH);

  // Compaction stage registers
  reg                c_valid_reg;
  reg                c_ue_high_reg;
  reg [         2:0] c_first_reg;
  reg [         3:0] c_qm_reg;
  reg [         5:0] c_pos_reg;
  reg                c_full_reg;
  reg                c_write0_reg;
  reg                c_write1_reg;
  reg [STAGE_AW-1:0] c_addr_reg;
  reg [   TAG_W-1:0] c_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      c_ue_high_reg <= issue_ue_high;
      c_first_reg   <= issue_first;
      c_qm_reg      <= issue_qm;
      c_pos_reg     <= issue_pos;
      c_full_reg    <= issue_full;
      c_write0_reg  <= issue_write0;
      c_write1_reg  <= issue_write1;
      c_addr_reg    <= issue_addr;
      c_tag_reg     <= issue_tag;
    end
  end

  // Shift to the UE's first layer and keep Qm bytes of every layer octet
  wire [DATA_W-1:0] shifted = word >> (64 * c_first_reg);
  wire [DATA_W-1:0] compact;

  genvar gb;
  generate
    for (gb = 0; gb < BYTES; gb = gb + 1) begin : g_pack
      localparam SRC2 = 8 * (gb / 2) + gb % 2;
      localparam SRC4 = 8 * (gb / 4) + gb % 4;
      localparam SRC6 = 8 * (gb / 6) + gb % 6;
      wire [7:0] qpsk = (SRC2 < BYTES) ? shifted[8*(SRC2%BYTES)+:8] : 8'd0;
      wire [7:0] qam16 = (SRC4 < BYTES) ? shifted[8*(SRC4%BYTES)+:8] : 8'd0;
      wire [7:0] qam64 = (SRC6 < BYTES) ? shifted[8*(SRC6%BYTES)+:8] : 8'd0;
      assign compact[8*gb+:8] = (c_qm_reg == 4'd2) ? qpsk :
                                (c_qm_reg == 4'd4) ? qam16 :
                                (c_qm_reg == 4'd6) ? qam64 : shifted[8*gb+:8];
    end
  endgenerate

  // Merge stage registers
  reg                m_valid_reg;
  reg                m_ue_high_reg;
  reg [         5:0] m_pos_reg;
  reg                m_full_reg;
  reg                m_write0_reg;
  reg                m_write1_reg;
  reg [STAGE_AW-1:0] m_addr_reg;
  reg [   TAG_W-1:0] m_tag_reg;
  reg [  DATA_W-1:0] m_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= c_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (c_valid_reg) begin
      m_ue_high_reg <= c_ue_high_reg;
      m_pos_reg     <= c_pos_reg;
      m_full_reg    <= c_full_reg;
      m_write0_reg  <= c_write0_reg;
      m_write1_reg  <= c_write1_reg;
      m_addr_reg    <= c_addr_reg;
      m_tag_reg     <= c_tag_reg;
      m_data_reg    <= compact;
    end
  end

  // Rotate the segment to its byte lanes and merge it below the partial beat's fill
  reg [DATA_W-1:0] partial_low_reg;
  reg [DATA_W-1:0] partial_high_reg;

  wire [DATA_W-1:0] rotated = (m_data_reg << (8 * m_pos_reg)) |
      (m_data_reg >> (DATA_W - 8 * m_pos_reg));
  wire [DATA_W-1:0] partial = m_ue_high_reg ? partial_high_reg : partial_low_reg;
  wire [BYTES-1:0] keep = ~({BYTES{1'b1}} << m_pos_reg);
  wire [DATA_W-1:0] merged;

  generate
    for (gb = 0; gb < BYTES; gb = gb + 1) begin : g_merge
      assign merged[8*gb+:8] = keep[gb] ? partial[8*gb+:8] : rotated[8*gb+:8];
    end
  endgenerate

  // Keep the spill after a full beat, the merged beat otherwise
  wire [DATA_W-1:0] partial_next = m_full_reg ? rotated : merged;

  always @(posedge clk) begin
    if (m_valid_reg && !m_ue_high_reg) partial_low_reg <= partial_next;
    if (m_valid_reg && m_ue_high_reg) partial_high_reg <= partial_next;
  end

  // Beat queue: the merged beat first, then the spill beat that ends the chunk
  reg  [  DATA_W-1:0] queue_data_reg                                            [0:QUEUE_DEPTH-1];
  reg  [STAGE_AW-1:0] queue_addr_reg                                            [0:QUEUE_DEPTH-1];
  reg  [   TAG_W-1:0] queue_tag_reg                                             [0:QUEUE_DEPTH-1];
  reg  [   PTR_W-1:0] write_ptr_reg;
  reg  [   PTR_W-1:0] read_ptr_reg;
  reg  [     PTR_W:0] count_reg;

  wire                push0 = m_valid_reg && m_write0_reg;
  wire                push1 = m_valid_reg && m_write1_reg;
  wire [   PTR_W-1:0] spill_ptr = write_ptr_reg + {{(PTR_W - 1) {1'b0}}, push0};
  wire                pop = head_pop && head_valid;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {(PTR_W + 1) {1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + {{(PTR_W - 1) {1'b0}}, push0} +
          {{(PTR_W - 1) {1'b0}}, push1};
      read_ptr_reg <= read_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
      count_reg <= count_reg + {{PTR_W{1'b0}}, push0} + {{PTR_W{1'b0}}, push1} -
          {{PTR_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push0) begin
      queue_data_reg[write_ptr_reg] <= merged;
      queue_addr_reg[write_ptr_reg] <= m_addr_reg;
      queue_tag_reg[write_ptr_reg]  <= m_tag_reg;
    end
    if (push1) begin
      queue_data_reg[spill_ptr] <= rotated;
      queue_addr_reg[spill_ptr] <= m_addr_reg + {{(STAGE_AW - 1) {1'b0}}, 1'b1};
      queue_tag_reg[spill_ptr]  <= m_tag_reg;
    end
  end

  assign head_valid  = (count_reg != {(PTR_W + 1) {1'b0}});
  assign head_addr   = queue_addr_reg[read_ptr_reg];
  assign head_tag    = queue_tag_reg[read_ptr_reg];
  assign head_data   = queue_data_reg[read_ptr_reg];
  assign queue_count = count_reg;
  assign double_push = push1;
  assign idle        = !c_valid_reg && !m_valid_reg && !head_valid;

endmodule
