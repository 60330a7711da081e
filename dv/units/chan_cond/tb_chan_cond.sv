// Channel conditioner unit testbench

`include "vmd_defs.vh"

module tb_chan_cond;

  localparam MAX_BLOCKS = 32;
  localparam MAX_ROWS = 256;
  localparam MAX_LOADS = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  // Stimulus
  integer                              block_count;
  integer                              block_job            [MAX_BLOCKS];
  integer                              block_est            [MAX_BLOCKS];
  integer                              block_loads          [MAX_BLOCKS];
  integer                              load_est0            [MAX_BLOCKS] [MAX_LOADS];
  integer                              load_est1            [MAX_BLOCKS] [MAX_LOADS];
  integer                              load_weight          [MAX_BLOCKS] [MAX_LOADS];
  reg     [                      31:0] block_rows           [MAX_BLOCKS] [ MAX_ROWS] [16];
  reg     [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc;
  integer                              job_ant              [`VMD_SLOTS];
  integer                              gap_percent;
  integer                              out_file;
  integer                              errors = 0;
  reg                                  flush = 1'b0;
  bit                                  recording = 1'b1;
  integer                              disturb;
  integer                              start_delay;
  longint                              disturb_release = -1;

  // Design under test
  reg                                  job_start_valid;
  reg     [                       1:0] job_start_slot;
  reg                                  chan_beat_valid;
  reg     [                     511:0] chan_beat_data;
  reg                                  chan_beat_last;
  reg     [                       1:0] chan_beat_slot;
  reg                                  hload_valid;
  wire                                 hload_ready;
  reg     [                       1:0] hload_slot;
  reg                                  hload_block_slot;
  reg     [                       1:0] hload_est0;
  reg     [                       1:0] hload_est1;
  reg     [                      15:0] hload_weight;
  reg                                  hload_hreg;
  reg                                  hload_release;
  wire                                 hload_done_valid;
  wire                                 hload_done_hreg;
  wire    [                       3:0] hload_done_exp;
  wire    [                      39:0] hload_done_sigma2;
  wire                                 hload_done_zero;
  wire                                 block_free_valid;
  wire                                 h_row_valid;
  wire                                 h_row_hreg;
  wire    [                       5:0] h_row_index;
  wire    [                     511:0] h_row_data;
  reg                                  lane_pop;
  reg     [   `VMD_LANE_POP_TAG_W-1:0] lane_pop_tag;
  wire                                 sb_rd_en;
  reg     [                     511:0] sb_rd_data;
  wire                                 lane_valid;
  wire    [       `VMD_LANE_TAG_W-1:0] lane_tag;
  wire    [                     511:0] lane_data;

  vmd_chan_cond dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job_desc(job_desc),
      .job_start_valid(job_start_valid),
      .job_start_slot(job_start_slot),
      .chan_beat_valid(chan_beat_valid),
      .chan_beat_data(chan_beat_data),
      .chan_beat_last(chan_beat_last),
      .chan_beat_err(1'b0),
      .chan_beat_slot(chan_beat_slot),
      .hload_valid(hload_valid),
      .hload_ready(hload_ready),
      .hload_slot(hload_slot),
      .hload_block_slot(hload_block_slot),
      .hload_est0(hload_est0),
      .hload_est1(hload_est1),
      .hload_weight(hload_weight),
      .hload_hreg(hload_hreg),
      .hload_release(hload_release),
      .hload_done_valid(hload_done_valid),
      .hload_done_hreg(hload_done_hreg),
      .hload_done_exp(hload_done_exp),
      .hload_done_sigma2(hload_done_sigma2),
      .hload_done_zero(hload_done_zero),
      .block_free_valid(block_free_valid),
      .h_row_valid(h_row_valid),
      .h_row_hreg(h_row_hreg),
      .h_row_index(h_row_index),
      .h_row_data(h_row_data),
      .lane_pop(lane_pop),
      .lane_pop_tag(lane_pop_tag),
      .sb_rd_en(sb_rd_en),
      .sb_rd_data(sb_rd_data),
      .sb_rd_err(1'b0),
      .lane_valid(lane_valid),
      .lane_tag(lane_tag),
      .lane_data(lane_data)
  );

  // Cycle counter and watchdog
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 100000) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Sample buffer model for the data lane: returns the pop count two cycles later
  reg [511:0] sb_pipe[`VMD_SB_RD_LATENCY];
  integer pops = 0;
  always @(posedge clk) begin
    for (int stage = `VMD_SB_RD_LATENCY - 1; stage > 0; stage--) sb_pipe[stage] <= sb_pipe[stage-1];
    sb_pipe[0] <= sb_rd_en ? {16{pops[31:0]}} : 512'd0;
    if (rst_n && sb_rd_en) pops++;
  end
  assign sb_rd_data = sb_pipe[`VMD_SB_RD_LATENCY-1];

  // Report the cycles from each dispatch to the job's weights
  longint dispatch_cycle[`VMD_SLOTS];
  logic [`VMD_SLOTS-1:0] ready_seen = '0;
  always @(posedge clk) begin
    for (int slot = 0; slot < `VMD_SLOTS; slot++) begin
      if (job_start_valid && job_start_slot == slot) dispatch_cycle[slot] = cycle;
      if (rst_n && dut.job_ready[slot] && !ready_seen[slot])
        $display(
            "tb_chan_cond: job slot %0d ready %0d cycles after its dispatch",
            slot,
            cycle - dispatch_cycle[slot]
        );
    end
    ready_seen <= dut.job_ready;
  end

  // The lane whitens antenna 0 of slot 0 by its weight: sat16(rnd(y w, 16))
  function automatic logic [31:0] whitened(input integer sample, input logic [16:0] weight);
    longint product = (longint'(sample) * weight + 32768) >>> 16;
    if (product > 32767) product = 32767;
    return {16'd0, product[15:0]};
  endfunction

  integer lane_seen = 0;
  always @(posedge clk) begin
    if (rst_n && lane_valid) begin
      if (lane_data[31:0] != whitened(
              lane_seen, dut.job_weights[16:0]
          ) || lane_tag[`VMD_LT_LO_DEST] != lane_seen[2:0]) begin
        $display("FAIL: data lane beat %0d carries %0d, tag %0d", lane_seen, lane_data[31:0],
                 lane_tag);
        errors++;
      end
      lane_seen++;
    end
  end

  // Track free block slots
  integer blocks_free = 2;
  integer loads_done = 0;
  integer load_index = 0;
  integer done_index = 0;
  integer row_load = -1;
  always @(posedge clk) begin
    if (rst_n && recording && block_free_valid) blocks_free++;
    if (rst_n && recording && h_row_valid) begin
      if (h_row_index == 6'd0) row_load++;
      $fdisplay(out_file, "R %0d %0d %0d %h", row_load, h_row_hreg, h_row_index, h_row_data);
    end
    if (rst_n && recording && hload_done_valid) begin
      $fdisplay(out_file, "D %0d %0d %0d %0d %0d", done_index, hload_done_hreg, hload_done_exp,
                hload_done_sigma2, hload_done_zero);
      done_index++;
    end
  end

  // Ingress thread: blocks go out as soon as a block slot is free
  task automatic ingress_thread();
    for (int block = 0; block < block_count; block++) begin
      int rows = block_est[block] * job_ant[block_job[block]];
      @(negedge clk);
      chan_beat_valid = 1'b0;
      while (blocks_free == 0) @(negedge clk);
      blocks_free--;
      for (int row = 0; row < rows; row++) begin
        if ($urandom % 100 < gap_percent) begin
          chan_beat_valid = 1'b0;
          @(negedge clk);
        end
        chan_beat_valid = 1'b1;
        chan_beat_last  = (row == rows - 1);
        chan_beat_slot  = block_job[block][1:0];
        for (int k = 0; k < 16; k++) chan_beat_data[32*k+:32] = block_rows[block][row][k];
        @(negedge clk);
      end
      chan_beat_valid = 1'b0;
    end
  endtask

  // Load thread: the listed loads of every block, the last one releasing the slot
  task automatic load_thread();
    for (int block = 0; block < block_count; block++) begin
      for (int load = 0; load < block_loads[block]; load++) begin
        bit ready_now;
        @(negedge clk);
        hload_valid = 1'b1;
        hload_slot = block_job[block][1:0];
        hload_block_slot = block[0];
        hload_est0 = load_est0[block][load][1:0];
        hload_est1 = load_est1[block][load][1:0];
        hload_weight = load_weight[block][load][15:0];
        hload_hreg = load_index[0];
        hload_release = (load == block_loads[block] - 1);
        forever begin
          ready_now = hload_ready;
          @(posedge clk);
          if (ready_now) break;
          @(negedge clk);
        end
        load_index++;
        @(negedge clk);
        hload_valid = 1'b0;
        repeat ($urandom % 4) @(negedge clk);
      end
    end
  endtask

  // Pop thread: a stream of data lane pops with gaps
  task automatic pop_thread();
    repeat (4) @(negedge clk);
    while (!dut.job_ready[0]) @(negedge clk);
    for (int pop = 0; pop < 200; pop++) begin
      @(negedge clk);
      lane_pop = ($urandom % 2 == 0);
      lane_pop_tag = {lane_pop, 3'b001, pop[2:0], 12'd0};
      if (!lane_pop) pop--;
    end
    @(negedge clk);
    lane_pop = 1'b0;
    lane_pop_tag = '0;
  endtask

  // Dispatch the three jobs, the last one after a delay
  task automatic start_jobs(input integer delay);
    for (int slot = 0; slot < `VMD_SLOTS; slot++) begin
      @(negedge clk);
      if (slot == `VMD_SLOTS - 1) begin
        job_start_valid = 1'b0;
        repeat (delay) @(negedge clk);
      end
      job_start_valid = 1'b1;
      job_start_slot  = slot[1:0];
    end
    @(negedge clk);
    job_start_valid = 1'b0;
  endtask

  // Stream one block and part of the next, start a load, then reset or flush
  task automatic disturb_traffic();
    int rows = block_est[0] * job_ant[block_job[0]];
    recording = 1'b0;
    for (int row = 0; row < rows + 8; row++) begin
      int block = (row < rows) ? 0 : 1;
      int index = (row < rows) ? row : row - rows;
      @(negedge clk);
      chan_beat_valid = 1'b1;
      chan_beat_last  = (row == rows - 1);
      chan_beat_slot  = block_job[block][1:0];
      for (int k = 0; k < 16; k++) chan_beat_data[32*k+:32] = block_rows[block][index][k];
    end
    @(negedge clk);
    chan_beat_valid = 1'b0;
    hload_valid = 1'b1;
    hload_slot = block_job[0][1:0];
    hload_block_slot = 1'b0;
    hload_est0 = 2'd0;
    hload_est1 = 2'd0;
    hload_weight = 16'd0;
    hload_hreg = 1'b0;
    hload_release = 1'b0;
    forever begin
      bit ready_now;
      ready_now = hload_ready;
      @(posedge clk);
      if (ready_now) break;
      @(negedge clk);
    end
    @(negedge clk);
    hload_valid = 1'b0;
    repeat (6) @(negedge clk);
    $display("tb_chan_cond: %s at cycle %0d with a load in progress",
             disturb == 1 ? "reset" : "flush", cycle);
    if (disturb == 1) rst_n = 1'b0;
    else flush = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    flush = 1'b0;
    disturb_release = cycle;
    recording = 1'b1;
  endtask

  // Stream part of a block and hold a load for it, then flush with the load still
  // waiting. The load is withdrawn in the cycle after the flush, as the sequencer does
  // under abort when the read engine has dropped the rest of the block.
  task automatic disturb_waiting();
    int rows = block_est[0] * job_ant[block_job[0]];
    recording = 1'b0;
    for (int row = 0; row < rows - 1; row++) begin
      @(negedge clk);
      chan_beat_valid = 1'b1;
      chan_beat_last  = 1'b0;
      chan_beat_slot  = block_job[0][1:0];
      for (int k = 0; k < 16; k++) chan_beat_data[32*k+:32] = block_rows[0][row][k];
    end
    @(negedge clk);
    chan_beat_valid = 1'b0;
    hload_valid = 1'b1;
    hload_slot = block_job[0][1:0];
    hload_block_slot = 1'b0;
    hload_est0 = 2'd0;
    hload_est1 = 2'd0;
    hload_weight = 16'd0;
    hload_hreg = 1'b0;
    hload_release = 1'b1;

    // Check that the load waits for its block
    repeat (24) begin
      @(posedge clk);
      if (hload_ready) begin
        $display("FAIL: load of an incomplete block accepted at cycle %0d", cycle);
        errors++;
      end
    end
    @(negedge clk);
    $display("tb_chan_cond: flush at cycle %0d with a load waiting for its block", cycle);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    hload_valid = 1'b0;
    hload_release = 1'b0;
    disturb_release = cycle;
    recording = 1'b1;
  endtask

  // Dispatch every job with scrambled variances, then flush or dispatch
  // again with the real ones while the weights are still being computed
  task automatic disturb_weights();
    reg [`VMD_SLOTS*`VMD_DESC_W-1:0] saved = job_desc;
    for (int slot = 0; slot < `VMD_SLOTS; slot++) begin
      job_desc[slot*`VMD_DESC_W+37] = 1'b1;
      for (int a = 0; a < `VMD_MAX_ANT; a++)
      job_desc[slot*`VMD_DESC_W+`VMD_D_NOISE_LSB+32*a+:32] = 32'd1000 + 32'd77 * a;
    end
    start_jobs(0);
    repeat (40 + $urandom % 80) @(negedge clk);
    job_desc = saved;
    if (disturb == 3) begin
      $display("tb_chan_cond: flush at cycle %0d with weights in progress", cycle);
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end else begin
      $display("tb_chan_cond: jobs dispatched again at cycle %0d with weights in progress", cycle);
    end
  endtask

  // Nothing from before the reset or flush may leave after it
  always @(posedge clk) begin
    if (rst_n && disturb_release >= 0 && cycle < disturb_release + 8 &&
        (h_row_valid || hload_done_valid || block_free_valid)) begin
      $display("FAIL: output valid %0d cycles after the reset or flush", cycle - disturb_release);
      errors++;
    end
  end

  task automatic read_stimulus(input string path);
    integer file, code, value, layers;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1);
    end
    job_desc = '0;
    for (int slot = 0; slot < `VMD_SLOTS; slot++) begin
      integer whiten;
      code = $fscanf(file, "%d %d %d", job_ant[slot], layers, whiten);
      job_desc[slot*`VMD_DESC_W+64+:8] = job_ant[slot][7:0];
      job_desc[slot*`VMD_DESC_W+72+:8] = layers[7:0];
      job_desc[slot*`VMD_DESC_W+37] = whiten[0];
      for (int a = 0; a < 64; a++) begin
        code = $fscanf(file, "%h", value);
        job_desc[slot*`VMD_DESC_W+`VMD_D_NOISE_LSB+32*a+:32] = value;
      end
    end
    code = $fscanf(file, "%d", block_count);
    for (int block = 0; block < block_count; block++) begin
      code = $fscanf(file, "%d %d %d", block_job[block], block_est[block], block_loads[block]);
      for (int load = 0; load < block_loads[block]; load++) begin
        integer est0, est1, weight;
        code = $fscanf(file, "%d %d %d", est0, est1, weight);
        load_est0[block][load] = est0;
        load_est1[block][load] = est1;
        load_weight[block][load] = weight;
      end
      for (int row = 0; row < block_est[block] * job_ant[block_job[block]]; row++)
      for (int k = 0; k < 16; k++) begin
        code = $fscanf(file, "%h", value);
        block_rows[block][row][k] = value;
      end
    end
    $fclose(file);
  endtask

  initial begin
    string stim_path, out_path;
    chan_beat_valid = 1'b0;
    hload_valid = 1'b0;
    job_start_valid = 1'b0;
    lane_pop = 1'b0;
    lane_pop_tag = '0;
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("out=%s", out_path)) out_path = "out.txt";
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("disturb=%d", disturb)) disturb = 0;
    if (!$value$plusargs("start_delay=%d", start_delay)) start_delay = 0;
    read_stimulus(stim_path);
    out_file = $fopen(out_path, "w");
    $display("tb_chan_cond: %0d blocks, gap %0d percent", block_count, gap_percent);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (disturb == 1 || disturb == 2) begin
      start_jobs(0);
      disturb_traffic();
    end else if (disturb == 5) begin
      start_jobs(0);
      disturb_waiting();
    end else if (disturb != 0) begin
      disturb_weights();
    end
    fork
      start_jobs(start_delay);
      ingress_thread();
      load_thread();
      pop_thread();
    join
    while (done_index < load_index) @(posedge clk);
    repeat (8) @(posedge clk);
    for (int slot = 0; slot < `VMD_SLOTS; slot++)
    for (int a = 0; a < `VMD_MAX_ANT; a++)
    $fdisplay(out_file, "W %0d %0d %0d", slot, a, dut.u_lane.lane_weights[(64*slot+a)*17+:17]);
    if (lane_seen != 200) begin
      $display("FAIL: data lane delivered %0d of 200 beats", lane_seen);
      errors++;
    end
    $fclose(out_file);
    if (errors != 0) begin
      $display("FAIL: %0d testbench errors", errors);
      $fatal(1);
    end
    $display("tb_chan_cond: %0d loads in %0d cycles", load_index, cycle);
    $finish;
  end

endmodule
