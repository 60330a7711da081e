// Direct solver testbench

`include "vmd_defs.vh"

module tb_ldl_solver;

  localparam N = 16;
  localparam ENTRIES = N * (N + 1) / 2;
  localparam MAX_CASES = 256;
  localparam WATCHDOG = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg flush = 1'b0;
  always #1 clk = ~clk;

  // stimulus
  integer case_count;
  integer case_layers[0:MAX_CASES-1];
  reg [39:0] case_sigma2[0:MAX_CASES-1];
  reg [63:0] case_mods[0:MAX_CASES-1];
  reg [39:0] case_re[0:MAX_CASES-1][0:ENTRIES-1];
  reg [39:0] case_im[0:MAX_CASES-1][0:ENTRIES-1];

  // solver ports
  reg solve_valid = 1'b0;
  wire solve_ready;
  reg solve_buf = 1'b0;
  reg [`VMD_SLOT_W-1:0] solve_slot = 0;
  reg [`VMD_LAYER_W-1:0] solve_layers = 0;
  reg [`VMD_SIGMA2_W-1:0] solve_sigma2 = 0;
  reg gram_valid = 1'b0;
  reg [7:0] gram_index = 0;
  reg [3:0] gram_mask = 0;
  reg [319:0] gram_data = 0;
  reg gram_last = 1'b0;
  wire solve_done_valid;
  wire solve_done_buf;
  wire solve_done_pivot;
  wire [5:0] solve_done_shift;
  reg ainv_rd_valid = 1'b0;
  reg ainv_rd_buf = 1'b0;
  reg [5:0] ainv_rd_index = 0;
  wire [127:0] ainv_rd_data;
  reg ainv_release_valid = 1'b0;
  reg ainv_release_buf = 1'b0;
  wire item_valid;
  reg item_ready = 1'b0;
  wire [16*`VMD_UNBIAS_W-1:0] item_unbias;
  wire [16*`VMD_LLRSCALE_W-1:0] item_llr_scale;
  wire [16*32-1:0] item_sinr;
  wire item_pivot;
  wire solver_quiet;
  reg [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc = 0;

  vmd_ldl_solver dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .job_desc          (job_desc),
      .solve_valid       (solve_valid),
      .solve_ready       (solve_ready),
      .solve_buf         (solve_buf),
      .solve_slot        (solve_slot),
      .solve_layers      (solve_layers),
      .solve_sigma2      (solve_sigma2),
      .gram_valid        (gram_valid),
      .gram_index        (gram_index),
      .gram_mask         (gram_mask),
      .gram_data         (gram_data),
      .gram_last         (gram_last),
      .solve_done_valid  (solve_done_valid),
      .solve_done_buf    (solve_done_buf),
      .solve_done_pivot  (solve_done_pivot),
      .solve_done_shift  (solve_done_shift),
      .ainv_rd_valid     (ainv_rd_valid),
      .ainv_rd_buf       (ainv_rd_buf),
      .ainv_rd_index     (ainv_rd_index),
      .ainv_rd_data      (ainv_rd_data),
      .ainv_release_valid(ainv_release_valid),
      .ainv_release_buf  (ainv_release_buf),
      .item_valid        (item_valid),
      .item_ready        (item_ready),
      .item_unbias       (item_unbias),
      .item_llr_scale    (item_llr_scale),
      .item_sinr         (item_sinr),
      .item_pivot        (item_pivot),
      .solver_quiet      (solver_quiet)
  );

  integer out_file;
  integer cycle = 0;
  integer isolated = 0;
  integer item_stall = 0;
  integer seed = 1;
  integer last_gram_cycle[0:MAX_CASES-1];
  integer done_count = 0;
  integer item_count = 0;
  integer sent_count = 0;
  integer disrupt = 0;
  integer reset_after = 8;
  reg main_phase = 1'b0;
  integer read_count = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // read the stimulus file
  task automatic load_cases(input string path);
    integer file;
    integer c;
    integer e;
    integer count;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    count = $fscanf(file, "%d\n", case_count);
    for (c = 0; c < case_count; c = c + 1) begin
      count = $fscanf(file, "%d %h %h\n", case_layers[c], case_sigma2[c], case_mods[c]);
      for (e = 0; e < ENTRIES; e = e + 1) begin
        count = $fscanf(file, "%h %h\n", case_re[c][e], case_im[c][e]);
      end
    end
    $fclose(file);
  endtask

  // issue one solve and its Gram beats
  task automatic send_case(input integer c);
    integer entries;
    integer index;
    integer lane;
    solve_valid  <= 1'b1;
    solve_buf    <= c[0];
    solve_slot   <= c % 3;
    solve_layers <= case_layers[c];
    solve_sigma2 <= case_sigma2[c];
    job_desc[(c%3)*`VMD_DESC_W+`VMD_D_LAYER_MOD_LSB+:64] <= case_mods[c];
    @(posedge clk);
    while (!solve_ready) @(posedge clk);
    solve_valid <= 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);
    entries = case_layers[c] * (case_layers[c] + 1) / 2;
    for (index = 0; index < entries; index = index + 4) begin
      gram_valid <= 1'b1;
      gram_index <= index;
      gram_last  <= index + 4 >= entries;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        gram_mask[lane] <= index + lane < entries;
        gram_data[80*lane+:80] <= (index + lane < entries) ?
            {case_im[c][index+lane], case_re[c][index+lane]} : 80'd0;
      end
      @(posedge clk);
      last_gram_cycle[c] = cycle;
    end
    gram_valid <= 1'b0;
    gram_last  <= 1'b0;
    sent_count = sent_count + 1;
  endtask

  // producer: back to back unless isolated
  initial begin : producer
    integer c;
    wait (rst_n);
    @(posedge clk);
    if (disrupt != 0) begin
      // start a solve that a flush or a reset then cuts short
      send_case(0);
      if (disrupt == 3) begin
        repeat (reset_after) @(posedge clk);
      end else begin
        repeat ($urandom_range(20, 400)) @(posedge clk);
      end
      if (disrupt == 1) begin
        $display("tb_ldl_solver: flush at cycle %0d", cycle);
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
      end else begin
        $display("tb_ldl_solver: reset at cycle %0d, %0d cycles after the last Gram beat", cycle,
                 cycle - last_gram_cycle[0]);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
      sent_count = 0;
    end
    main_phase = 1;
    for (c = 0; c < case_count; c = c + 1) begin
      if (isolated) begin
        while (item_count < c || read_count < c) @(posedge clk);
        repeat (4) @(posedge clk);
      end
      send_case(c);
    end
  end

  integer debug = 0;

  // optional trace of the sequencer
  reg [3:0] last_state = 0;
  always @(posedge clk) begin
    if (debug > 1 && dut.u_core.state_reg != last_state) begin
      $display("cycle %0d state %0d j %0d k %0d", cycle, dut.u_core.state_reg, dut.u_core.j_reg,
               dut.u_core.k_reg);
    end
    last_state <= dut.u_core.state_reg;
  end

  // optional dump of the solver's internal words
  task automatic dump_state(input integer c);
    $fdisplay(out_file, "S %0d %0d %0d %0d %0d", c, dut.u_core.u_prep.norm_shift, dut.u_core.q_reg,
              dut.u_core.u_reg, dut.u_core.u_prep.sigma_n);
    $fdisplay(out_file, "R %0d 0 %h", c, dut.u_core.g_lane[0].u_lane.row_out);
    $fdisplay(out_file, "R %0d 1 %h", c, dut.u_core.g_lane[1].u_lane.row_out);
    $fdisplay(out_file, "R %0d 2 %h", c, dut.u_core.g_lane[2].u_lane.row_out);
    $fdisplay(out_file, "R %0d 3 %h", c, dut.u_core.g_lane[3].u_lane.row_out);
    $fdisplay(out_file, "L %0d 1 %h", c, dut.u_core.g_lane[1].u_lane.lm_out);
    $fdisplay(out_file, "L %0d 2 %h", c, dut.u_core.g_lane[2].u_lane.lm_out);
    $fdisplay(out_file, "L %0d 3 %h", c, dut.u_core.g_lane[3].u_lane.lm_out);
    for (int p = 0; p < 16; p++) begin
      $fdisplay(out_file, "Y %0d %0d %0d %0d", c, p, dut.u_core.pivot_y_reg[p],
                dut.u_core.pivot_n_reg[p]);
    end
  endtask

  // record every completion as it happens
  integer done_latency[0:MAX_CASES-1];
  integer done_buf[0:MAX_CASES-1];
  integer done_pivot[0:MAX_CASES-1];
  integer done_shift[0:MAX_CASES-1];

  always @(posedge clk) begin
    if (rst_n && main_phase && solve_done_valid) begin
      done_latency[done_count] = cycle - last_gram_cycle[done_count];
      done_buf[done_count]     = solve_done_buf;
      done_pivot[done_count]   = solve_done_pivot;
      done_shift[done_count]   = solve_done_shift;
      done_count               = done_count + 1;
    end
  end

  // read each completed A^-1 back, then release its buffer
  initial begin : consumer
    integer c;
    integer t;
    integer lane;
    wait (rst_n);
    for (c = 0; c < case_count; c = c + 1) begin
      while (done_count <= c) @(posedge clk);
      $fdisplay(out_file, "D %0d %0d %0d %0d %0d", c, done_buf[c], done_pivot[c], done_shift[c],
                done_latency[c]);
      if (done_buf[c] != c % 2) begin
        $display("FAIL: case %0d completed buffer %0d", c, done_buf[c]);
      end
      if (debug) dump_state(c);
      for (t = 0; t < 64; t = t + 1) begin
        @(negedge clk);
        ainv_rd_valid = 1'b1;
        ainv_rd_buf   = c[0];
        ainv_rd_index = t;
        @(negedge clk);
        ainv_rd_valid = 1'b0;
        repeat (`VMD_AINV_RD_LATENCY - 1) @(negedge clk);
        for (lane = 0; lane < 4; lane = lane + 1) begin
          $fdisplay(out_file, "A %0d %0d %0d %h", c, 4 * (t / 16) + lane, t % 16,
                    ainv_rd_data[32*lane+:32]);
        end
      end
      @(posedge clk);
      ainv_release_valid <= 1'b1;
      ainv_release_buf   <= c[0];
      @(posedge clk);
      ainv_release_valid <= 1'b0;
      read_count = read_count + 1;
    end
  end

  // demapper side: take items with random stalls
  always @(posedge clk) begin
    if (rst_n) begin
      if (main_phase && item_valid && item_ready) begin
        $fdisplay(out_file, "I %0d %0d %h %h %h", item_count, item_pivot, item_unbias,
                  item_llr_scale, item_sinr);
        item_count = item_count + 1;
      end
      item_ready <= ($urandom_range(0, 99) >= item_stall);
    end
  end

  // run and watch for a hang
  initial begin
    string stim;
    string out;
    if (!$value$plusargs("stim=%s", stim)) stim = "stim.txt";
    if (!$value$plusargs("out=%s", out)) out = "out.txt";
    void'($value$plusargs("isolated=%d", isolated));
    void'($value$plusargs("item_stall=%d", item_stall));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("debug=%d", debug));
    void'($value$plusargs("disrupt=%d", disrupt));
    void'($value$plusargs("reset_after=%d", reset_after));
    void'($urandom(seed));
    load_cases(stim);
    out_file = $fopen(out, "w");
    $display("tb_ldl_solver: %0d cases, isolated %0d, item stall %0d%%, disrupt %0d", case_count,
             isolated, item_stall, disrupt);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        while (item_count < case_count || read_count < case_count) @(posedge clk);
        repeat (10) @(posedge clk);
      end
      begin
        repeat (WATCHDOG + 5000 * case_count) @(posedge clk);
        $display("FAIL: watchdog after %0d cycles, %0d done, %0d items", cycle, done_count,
                 item_count);
      end
    join_any
    if (!solver_quiet) begin
      $display("FAIL: solver not quiet at the end");
    end
    $fclose(out_file);
    $display("tb_ldl_solver: finished at cycle %0d", cycle);
    $finish;
  end

endmodule
