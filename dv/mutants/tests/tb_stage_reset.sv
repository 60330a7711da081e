// Write staging RAM port under reset and flush

`include "vmd_defs.vh"

module tb_stage_reset;

  localparam UE_BYTES_W = 11;
  localparam STAGE_AW = 7;
  localparam DATA_W = `VMD_AXI_DATA_W;
  localparam CYCLES = 4000;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg rst_n = 1'b0;
  reg flush = 1'b0;
  reg abort = 1'b0;
  reg ports_ready = 1'b1;
  reg llr_valid = 1'b0;
  reg [`VMD_SLOT_W-1:0] llr_slot = 0;
  reg [`VMD_PRB_W-1:0] llr_prb_index = 0;
  reg [`VMD_SYM_W-1:0] llr_symbol_index = 0;
  reg [3:0] llr_layer0 = 0;
  reg [3:0] llr_layers = 0;
  reg [DATA_W-1:0] llr_data = 0;
  reg llr_group_last = 1'b0;
  reg llr_job_end = 1'b0;
  reg [3*64-1:0] table_layer_ue = 0;
  reg [3*64-1:0] table_ue_first = 0;
  reg [3*64-1:0] table_ue_last = 0;
  reg [3*64-1:0] table_ue_qm = 0;
  reg [3*16*UE_BYTES_W-1:0] table_ue_bytes = 0;
  reg [3*80-1:0] table_ue_offset = 0;
  reg [3*6-1:0] table_group_beats = 0;
  reg release_valid = 1'b0;
  reg [4:0] release_beats = 0;
  reg group_ready = 1'b1;

  wire llr_ready;
  wire stage_wr_en;
  wire [STAGE_AW-1:0] stage_wr_addr;
  wire [DATA_W-1:0] stage_wr_data;
  wire group_valid;
  wire [`VMD_SLOT_W-1:0] group_slot;
  wire [STAGE_AW-1:0] group_base;
  wire [`VMD_SYM_W-1:0] group_symbol;
  wire [`VMD_PRB_W-1:0] group_prb;
  wire group_job_end;
  wire idle;

  vmd_wr_stage #(
      .UE_BYTES_W(UE_BYTES_W),
      .STAGE_AW  (STAGE_AW)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .abort            (abort),
      .ports_ready      (ports_ready),
      .llr_valid        (llr_valid),
      .llr_ready        (llr_ready),
      .llr_slot         (llr_slot),
      .llr_prb_index    (llr_prb_index),
      .llr_symbol_index (llr_symbol_index),
      .llr_layer0       (llr_layer0),
      .llr_layers       (llr_layers),
      .llr_data         (llr_data),
      .llr_group_last   (llr_group_last),
      .llr_job_end      (llr_job_end),
      .table_layer_ue   (table_layer_ue),
      .table_ue_first   (table_ue_first),
      .table_ue_last    (table_ue_last),
      .table_ue_qm      (table_ue_qm),
      .table_ue_bytes   (table_ue_bytes),
      .table_ue_offset  (table_ue_offset),
      .table_group_beats(table_group_beats),
      .stage_wr_en      (stage_wr_en),
      .stage_wr_addr    (stage_wr_addr),
      .stage_wr_data    (stage_wr_data),
      .release_valid    (release_valid),
      .release_beats    (release_beats),
      .group_valid      (group_valid),
      .group_ready      (group_ready),
      .group_slot       (group_slot),
      .group_base       (group_base),
      .group_symbol     (group_symbol),
      .group_prb        (group_prb),
      .group_job_end    (group_job_end),
      .idle             (idle)
  );

  // Fill a wide vector with random words
  function automatic [3*16*UE_BYTES_W-1:0] random_bits();
    integer word;
    for (word = 0; word < (3 * 16 * UE_BYTES_W + 31) / 32; word = word + 1) begin
      random_bits[32*word+:32] = $urandom;
    end
  endfunction

  integer errors = 0;
  integer cleared_checks = 0;
  integer writes = 0;
  integer cycle;
  integer seed = 1;
  reg cleared_last = 1'b0;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(posedge clk);

      // Check the write enable one edge after reset or flush was sampled
      if (cleared_last) begin
        cleared_checks = cleared_checks + 1;
        if (stage_wr_en) begin
          errors = errors + 1;
          if (errors <= 5) $display("FAIL: staging write at cycle %0d right after reset or flush", cycle);
        end
      end else if (stage_wr_en) begin
        writes = writes + 1;
      end
      cleared_last = !rst_n || flush;

      // Drive random traffic, short resets and flush pulses
      rst_n             <= (cycle >= 4) && ($urandom_range(0, 99) != 0);
      flush             <= ($urandom_range(0, 49) == 0);
      abort             <= ($urandom_range(0, 99) == 0);
      ports_ready       <= ($urandom_range(0, 7) != 0);
      llr_valid         <= $urandom;
      llr_slot          <= $urandom;
      llr_prb_index     <= $urandom;
      llr_symbol_index  <= $urandom;
      llr_layer0        <= $urandom;
      llr_layers        <= $urandom;
      llr_data          <= {16{$urandom}};
      llr_group_last    <= ($urandom_range(0, 3) == 0);
      llr_job_end       <= ($urandom_range(0, 15) == 0);
      release_valid     <= $urandom;
      release_beats     <= $urandom;
      group_ready       <= $urandom;
      if (cycle % 500 == 0) begin
        table_layer_ue    <= random_bits();
        table_ue_first    <= random_bits();
        table_ue_last     <= random_bits();
        table_ue_qm       <= random_bits();
        table_ue_bytes    <= random_bits();
        table_ue_offset   <= random_bits();
        table_group_beats <= random_bits();
      end
    end
    $display("%0d cycles, %0d checks after reset or flush, %0d staging writes elsewhere", CYCLES,
             cleared_checks, writes);
    if (cleared_checks == 0) begin
      $display("FAIL: no reset or flush was applied");
      errors = errors + 1;
    end
    if (errors == 0) $display("staging write port under reset and flush: all checks passed");
    else $fatal(1, "%0d checks failed", errors);
    $finish;
  end

endmodule
