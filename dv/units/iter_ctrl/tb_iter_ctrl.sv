// Iterative control testbench

`include "vmd_defs.vh"

module tb_iter_ctrl;

  localparam N = 16;
  localparam ENTRIES = N * (N + 1) / 2;
  localparam MAX_ITEMS = 512;
  localparam MAX_GROUPS = 1024;
  localparam RING = 1024;
  localparam LATENCY = 24;
  localparam X_READ_DELAY = 10;
  localparam WATCHDOG = 4000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg flush = 1'b0;
  always #1 clk = ~clk;

  // Stimulus
  integer item_count;
  integer group_count;
  integer prefix_items;
  integer prefix_groups;
  integer item_antennas[0:MAX_ITEMS-1];
  integer item_layers[0:MAX_ITEMS-1];
  integer item_iters[0:MAX_ITEMS-1];
  integer item_exp[0:MAX_ITEMS-1];
  integer item_groups[0:MAX_ITEMS-1];
  integer item_first_group[0:MAX_ITEMS-1];
  reg [39:0] item_sigma2[0:MAX_ITEMS-1];
  reg [63:0] item_mods[0:MAX_ITEMS-1];
  reg [39:0] gram_re[0:MAX_ITEMS-1][0:ENTRIES-1];
  reg [39:0] gram_im[0:MAX_ITEMS-1][0:ENTRIES-1];
  integer group_item[0:MAX_GROUPS-1];
  reg [39:0] ymf_re[0:MAX_GROUPS-1][0:11][0:N-1];
  reg [39:0] ymf_im[0:MAX_GROUPS-1][0:11][0:N-1];

  // DUT ports
  reg [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc = 0;
  reg it_item_valid = 1'b0;
  wire it_item_ready;
  reg [`VMD_SLOT_W-1:0] it_item_slot = 0;
  reg [`VMD_SIGMA2_W-1:0] it_item_sigma2 = 0;
  reg [`VMD_EXP_W-1:0] it_item_exp = 0;
  reg [1:0] it_item_wslot = 0;
  reg it_group_valid = 1'b0;
  wire it_group_ready;
  wire it_group_open_ready;
  reg it_group_item_first = 1'b0;
  wire [1:0] it_group_ctx;
  wire [3:0] iter_x_ready;
  wire iter_busy;
  reg pass_valid = 1'b0;
  reg [`VMD_PASS_W-1:0] pass_type = 0;
  reg [1:0] pass_ctx = 0;
  reg gram_valid = 1'b0;
  reg [7:0] gram_index = 0;
  reg [3:0] gram_mask = 0;
  reg [319:0] gram_data = 0;
  reg gram_last = 1'b0;
  reg [15:0] sum_valid = 0;
  reg sum_iter = 1'b0;
  reg [1:0] sum_ctx = 0;
  reg [63:0] sum_re = 0;
  reg [63:0] sum_layer = 0;
  reg [16*80-1:0] sum_data = 0;
  reg sum_last = 1'b0;
  reg x_rd_valid = 1'b0;
  reg [1:0] x_rd_ctx = 0;
  reg [3:0] x_rd_re = 0;
  wire [511:0] x_rd_data;
  wire aq_valid;
  wire [1:0] aq_wslot;
  wire [3:0] aq_col;
  wire [511:0] aq_data;
  wire [15:0] est_valid;
  wire [63:0] est_re;
  wire [63:0] est_layer;
  wire [511:0] est_data;
  wire est_last;
  wire item_valid;
  reg item_ready = 1'b0;
  wire [16*`VMD_UNBIAS_W-1:0] item_unbias;
  wire [16*`VMD_LLRSCALE_W-1:0] item_llr_scale;
  wire [16*32-1:0] item_sinr;
  wire item_pivot;

  vmd_iter_ctrl dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush),
      .job_desc           (job_desc),
      .it_item_valid      (it_item_valid),
      .it_item_ready      (it_item_ready),
      .it_item_slot       (it_item_slot),
      .it_item_sigma2     (it_item_sigma2),
      .it_item_exp        (it_item_exp),
      .it_item_wslot      (it_item_wslot),
      .it_group_valid     (it_group_valid),
      .it_group_ready     (it_group_ready),
      .it_group_open_ready(it_group_open_ready),
      .it_group_item_first(it_group_item_first),
      .it_group_ctx       (it_group_ctx),
      .iter_x_ready       (iter_x_ready),
      .iter_busy          (iter_busy),
      .pass_valid         (pass_valid),
      .pass_ready         (1'b1),
      .pass_type          (pass_type),
      .pass_ctx           (pass_ctx),
      .gram_valid         (gram_valid),
      .gram_iter          (1'b1),
      .gram_index         (gram_index),
      .gram_mask          (gram_mask),
      .gram_data          (gram_data),
      .gram_last          (gram_last),
      .sum_valid          (sum_valid),
      .sum_iter           (sum_iter),
      .sum_ctx            (sum_ctx),
      .sum_re             (sum_re),
      .sum_layer          (sum_layer),
      .sum_data           (sum_data),
      .sum_last           (sum_last),
      .x_rd_valid         (x_rd_valid),
      .x_rd_ctx           (x_rd_ctx),
      .x_rd_re            (x_rd_re),
      .x_rd_data          (x_rd_data),
      .aq_valid           (aq_valid),
      .aq_wslot           (aq_wslot),
      .aq_col             (aq_col),
      .aq_data            (aq_data),
      .iter_est_valid     (est_valid),
      .iter_est_re        (est_re),
      .iter_est_layer     (est_layer),
      .iter_est_data      (est_data),
      .iter_est_last      (est_last),
      .iter_item_valid    (item_valid),
      .iter_item_ready    (item_ready),
      .iter_item_unbias   (item_unbias),
      .iter_item_llr_scale(item_llr_scale),
      .iter_item_sinr     (item_sinr),
      .iter_item_pivot    (item_pivot),
      .iter_quiet         ()
  );

  // Read the stimulus
  task automatic load(input string path);
    integer file;
    integer count;
    integer i;
    integer e;
    integer g;
    integer r;
    integer l;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    count = $fscanf(file, "%d %d %d %d\n", item_count, group_count, prefix_items, prefix_groups);
    g = 0;
    for (i = 0; i < item_count; i = i + 1) begin
      count = $fscanf(
          file,
          "%d %d %d %h %d %h %d\n",
          item_antennas[i],
          item_layers[i],
          item_iters[i],
          item_sigma2[i],
          item_exp[i],
          item_mods[i],
          item_groups[i]
      );
      for (e = 0; e < ENTRIES; e = e + 1) begin
        count = $fscanf(file, "%h %h\n", gram_re[i][e], gram_im[i][e]);
      end
      item_first_group[i] = g;
      for (count = 0; count < item_groups[i]; count = count + 1) begin
        group_item[g] = i;
        for (r = 0; r < 12; r = r + 1) begin
          for (l = 0; l < N; l = l + 1) begin
            e = $fscanf(file, "%h %h\n", ymf_re[g][r][l], ymf_im[g][r][l]);
          end
        end
        g = g + 1;
      end
    end
    $fclose(file);
  endtask

  integer out_file;
  integer cycle = 0;
  integer seed = 1;
  integer item_stall = 20;
  integer group_hold = 0;
  integer disrupt = 0;
  integer packing = 0;
  reg main_phase = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // Sequencer and array model
  integer first_item;
  integer last_item;
  integer first_group;
  integer last_group;
  integer next_item_cmd;
  integer next_gram;
  integer next_group_cmd;
  integer next_mf;
  integer items_accepted;
  integer groups_accepted;
  integer array_free;
  integer group_ctx_of[0:MAX_GROUPS-1];
  integer group_passes[0:MAX_GROUPS-1];
  reg group_after_report[0:MAX_GROUPS-1];
  integer oldest_group;
  reg running = 1'b0;

  // Scheduled port beats, by cycle
  reg sched_gram_valid[0:RING-1];
  reg [7:0] sched_gram_index[0:RING-1];
  reg [3:0] sched_gram_mask[0:RING-1];
  reg [319:0] sched_gram_data[0:RING-1];
  reg sched_gram_last[0:RING-1];
  reg [15:0] sched_sum_valid[0:RING-1];
  reg sched_sum_iter[0:RING-1];
  reg [1:0] sched_sum_ctx[0:RING-1];
  reg [63:0] sched_sum_re[0:RING-1];
  reg [63:0] sched_sum_layer[0:RING-1];
  reg [16*80-1:0] sched_sum_data[0:RING-1];
  reg sched_sum_last[0:RING-1];
  reg sched_read_valid[0:RING-1];
  reg [1:0] sched_read_ctx[0:RING-1];
  reg [3:0] sched_read_re[0:RING-1];
  integer sched_read_group[0:RING-1];

  // W slots as the array would hold them
  reg signed [15:0] w_re[0:3][0:N-1][0:N-1];
  reg signed [15:0] w_im[0:3][0:N-1][0:N-1];

  // Outputs seen
  integer aq_item;
  integer est_group;
  integer items_seen;

  // The array's passes in flight, dropped only by a reset
  task automatic clear_ring();
    integer s;
    for (s = 0; s < RING; s = s + 1) begin
      sched_gram_valid[s] = 1'b0;
      sched_sum_valid[s]  = 16'd0;
      sched_read_valid[s] = 1'b0;
    end
    array_free = 0;
  endtask

  task automatic clear_model();
    next_item_cmd   = first_item;
    next_gram       = first_item;
    next_group_cmd  = first_group;
    next_mf         = first_group;
    items_accepted  = first_item;
    groups_accepted = first_group;
    oldest_group    = first_group;
    aq_item         = first_item;
    est_group       = first_group;
    items_seen      = first_item;
  endtask

  // Schedule one Gram pass
  task automatic issue_gram(input integer i, input integer now);
    integer entries;
    integer beat;
    integer lane;
    integer at;
    entries = item_layers[i] * (item_layers[i] + 1) / 2;
    for (beat = 0; beat * 4 < entries; beat = beat + 1) begin
      at = (now + beat + LATENCY) % RING;
      sched_gram_valid[at] = 1'b1;
      sched_gram_index[at] = beat * 4;
      sched_gram_last[at] = (beat * 4 + 4 >= entries);
      for (lane = 0; lane < 4; lane = lane + 1) begin
        sched_gram_mask[at][lane] = (beat * 4 + lane < entries);
        sched_gram_data[at][80*lane+:80] = (beat * 4 + lane < entries) ?
            {gram_im[i][beat*4+lane], gram_re[i][beat*4+lane]} : 80'd0;
      end
    end
    array_free = now + (entries + 3) / 4;
  endtask

  // Schedule one MF pass: one RE per period, four layers a beat, or four REs a
  // beat when packing
  task automatic issue_mf(input integer g, input integer now);
    integer i;
    integer quads;
    integer period;
    integer r;
    integer q;
    integer lane;
    integer copy;
    integer copies;
    integer at;
    integer port;
    integer layer;
    integer beat;
    i = group_item[g];
    quads = (item_layers[i] + 3) / 4;
    copies = packing ? 4 : 1;
    period = (item_antennas[i] / 16 > quads) ? item_antennas[i] / 16 : quads;
    if (period < 1) period = 1;
    beat = 0;
    for (r = 0; r < 12; r = r + copies) begin
      for (q = 0; q < quads; q = q + 1) begin
        at = (now + (r / copies) * period + q + LATENCY) % RING;
        sched_sum_valid[at] = 16'd0;
        sched_sum_iter[at] = 1'b0;
        sched_sum_ctx[at] = group_ctx_of[g];
        sched_sum_last[at] = (r + copies >= 12) && (q == quads - 1);
        for (copy = 0; copy < copies; copy = copy + 1) begin
          for (lane = 0; lane < 4; lane = lane + 1) begin
            port  = 4 * copy + lane;
            layer = 4 * q + lane;
            if (layer < item_layers[i] && r + copy < 12) begin
              sched_sum_valid[at][port] = 1'b1;
              sched_sum_re[at][4*port+:4] = r + copy;
              sched_sum_layer[at][4*port+:4] = layer;
              sched_sum_data[at][80*port+:80] = {
                ymf_im[g][r+copy][layer], ymf_re[g][r+copy][layer]
              };
            end
          end
        end
      end
    end
    array_free = now + 12 / copies * period;
  endtask

  // Schedule one ITER pass: operand reads with the ops, sums once the operands
  // return
  task automatic issue_iter(input integer g, input integer now);
    integer r;
    integer at;
    for (r = 0; r < 12; r = r + 1) begin
      at = (now + r + X_READ_DELAY) % RING;
      sched_read_valid[at] = 1'b1;
      sched_read_ctx[at]   = group_ctx_of[g];
      sched_read_re[at]    = r;
      sched_read_group[at] = g;
    end
    array_free = now + 12;
  endtask

  // Multiply Aq by a returned operand and schedule the sums
  task automatic product(input integer g, input integer r, input integer read_cycle);
    integer i;
    integer slot;
    integer row;
    integer col;
    integer at;
    reg signed [15:0] xr;
    reg signed [15:0] xi;
    reg signed [39:0] accum_re;
    reg signed [39:0] accum_im;
    i = group_item[g];
    slot = i % 4;
    at = (read_cycle + LATENCY - X_READ_DELAY) % RING;
    sched_sum_valid[at] = 16'd0;
    sched_sum_iter[at] = 1'b1;
    sched_sum_ctx[at] = group_ctx_of[g];
    sched_sum_last[at] = (r == 11);
    for (row = 0; row < N; row = row + 1) begin
      accum_re = 0;
      accum_im = 0;
      for (col = 0; col < N; col = col + 1) begin
        xr = x_rd_data[32*col+:16];
        xi = x_rd_data[32*col+16+:16];
        accum_re = accum_re + w_re[slot][row][col] * xr - w_im[slot][row][col] * xi;
        accum_im = accum_im + w_re[slot][row][col] * xi + w_im[slot][row][col] * xr;
      end
      if (row < item_layers[i]) begin
        sched_sum_valid[at][row] = 1'b1;
        sched_sum_re[at][4*row+:4] = r;
        sched_sum_layer[at][4*row+:4] = row;
        sched_sum_data[at][80*row+:80] = {accum_im, accum_re};
      end
    end
  endtask

  // One cycle of the model: observe the handshakes of the cycle that ends, then
  // drive the next one. An operand read in cycle c is on x_rd_data in cycle
  // c + 2, which this block sees at the start of cycle c + 3.
  reg [3:0] x_ready_seen;

  always @(posedge clk) begin : model
    integer now;
    integer g;
    integer i;
    integer at;
    integer chosen;
    now = cycle + 1;

    // Operands returned for the read three cycles back
    at = (now + RING - 3) % RING;
    if (sched_read_valid[at]) begin
      product(sched_read_group[at], sched_read_re[at], now - 3);
      sched_read_valid[at] = 1'b0;
    end

    if (running) begin
      // Handshakes of the cycle that ends
      if (it_item_valid && it_item_ready) begin
        items_accepted = items_accepted + 1;
        next_item_cmd  = next_item_cmd + 1;
      end
      if (it_group_valid && (it_group_item_first ? it_group_open_ready : it_group_ready)) begin
        group_ctx_of[next_group_cmd] = it_group_ctx;
        group_passes[next_group_cmd] = 0;
        groups_accepted = groups_accepted + 1;
        next_group_cmd = next_group_cmd + 1;
      end

      // Item command
      if (next_item_cmd < last_item) begin
        i = next_item_cmd;
        it_item_valid  <= 1'b1;
        it_item_slot   <= i % 3;
        it_item_sigma2 <= item_sigma2[i];
        it_item_exp    <= item_exp[i];
        it_item_wslot  <= i % 4;
        job_desc[(i%3)*`VMD_DESC_W+64+:8] <= item_antennas[i];
        job_desc[(i%3)*`VMD_DESC_W+72+:8] <= item_layers[i];
        job_desc[(i%3)*`VMD_DESC_W+34+:3] <= item_iters[i];
        job_desc[(i%3)*`VMD_DESC_W+`VMD_D_LAYER_MOD_LSB+:64] <= item_mods[i];
      end else begin
        it_item_valid <= 1'b0;
      end

      // Group command, once the previous group's MF pass is out. A drawn first group waits
      // for its item's report as well, which the item port allows.
      if (next_group_cmd < last_group && next_mf == next_group_cmd &&
          group_item[next_group_cmd] < items_accepted &&
          (!group_after_report[next_group_cmd] || group_item[next_group_cmd] < items_seen)) begin
        it_group_valid      <= 1'b1;
        it_group_item_first <= (item_first_group[group_item[next_group_cmd]] == next_group_cmd);
      end else begin
        it_group_valid <= 1'b0;
      end

      // Pass choice: ITER of the oldest ready group, then MF, then Gram. Final
      // passes go in group order, so that estimates leave in group order.
      pass_valid <= 1'b0;
      if (now >= array_free) begin
        chosen = -1;
        for (g = oldest_group; g < next_mf; g = g + 1) begin
          if (chosen < 0 && group_passes[g] <= item_iters[group_item[g]] &&
              x_ready_seen[group_ctx_of[g]] &&
              (group_passes[g] < item_iters[group_item[g]] || g == oldest_group)) begin
            chosen = g;
          end
        end
        if (chosen >= 0) begin
          issue_iter(chosen, now);
          group_passes[chosen] = group_passes[chosen] + 1;
          pass_valid <= 1'b1;
          pass_type  <= `VMD_PASS_ITER;
          pass_ctx   <= group_ctx_of[chosen];
        end else if (next_mf < groups_accepted && group_item[next_mf] < next_gram) begin
          issue_mf(next_mf, now);
          pass_valid <= 1'b1;
          pass_type  <= `VMD_PASS_MF;
          pass_ctx   <= group_ctx_of[next_mf];
          next_mf = next_mf + 1;
        end else if (next_gram < items_accepted) begin
          issue_gram(next_gram, now);
          pass_valid <= 1'b1;
          pass_type  <= `VMD_PASS_GRAM;
          next_gram = next_gram + 1;
        end
      end
      while (oldest_group < next_mf &&
             group_passes[oldest_group] > item_iters[group_item[oldest_group]]) begin
        oldest_group = oldest_group + 1;
      end
    end else begin
      it_item_valid  <= 1'b0;
      it_group_valid <= 1'b0;
      pass_valid     <= 1'b0;
    end

    // Port beats of this cycle, also those of passes accepted before a flush
    at = now % RING;
    gram_valid <= sched_gram_valid[at];
    gram_index <= sched_gram_index[at];
    gram_mask  <= sched_gram_mask[at];
    gram_data  <= sched_gram_data[at];
    gram_last  <= sched_gram_valid[at] && sched_gram_last[at];
    sched_gram_valid[at] = 1'b0;
    sum_valid <= sched_sum_valid[at];
    sum_iter  <= sched_sum_iter[at];
    sum_ctx   <= sched_sum_ctx[at];
    sum_re    <= sched_sum_re[at];
    sum_layer <= sched_sum_layer[at];
    sum_data  <= sched_sum_data[at];
    sum_last  <= (sched_sum_valid[at] != 16'd0) && sched_sum_last[at];
    sched_sum_valid[at] = 16'd0;
    x_rd_valid <= sched_read_valid[at];
    x_rd_ctx   <= sched_read_ctx[at];
    x_rd_re    <= sched_read_re[at];
    x_ready_seen = iter_x_ready;
  end

  // Record the outputs
  integer group_done_cycle[0:MAX_GROUPS-1];

  always @(posedge clk) begin : record
    integer port;
    if (running && rst_n && !flush) begin
      if (aq_valid) begin
        if (main_phase) begin
          $fdisplay(out_file, "A %0d %0d %h", aq_item, aq_col, aq_data);
        end
        for (port = 0; port < N; port = port + 1) begin
          w_re[aq_wslot][port][aq_col] = aq_data[32*port+:16];
          w_im[aq_wslot][port][aq_col] = aq_data[32*port+16+:16];
        end
        if (aq_col == 4'd15) aq_item = aq_item + 1;
      end
      for (port = 0; port < N; port = port + 1) begin
        if (est_valid[port] && main_phase) begin
          $fdisplay(out_file, "E %0d %0d %0d %h", est_group, est_re[4*port+:4],
                    est_layer[4*port+:4], est_data[32*port+:32]);
        end
      end
      if (est_last) begin
        if (main_phase) $fdisplay(out_file, "T %0d %0d", est_group, cycle);
        est_group = est_group + 1;
      end
      if (item_valid && item_ready) begin
        if (main_phase) begin
          $fdisplay(out_file, "I %0d %0d %h %h %h", items_seen, item_pivot, item_unbias,
                    item_llr_scale, item_sinr);
        end
        items_seen = items_seen + 1;
      end
    end
    item_ready  <= ($urandom_range(0, 99) >= item_stall);
  end

  // Run one phase until every group has its estimates
  task automatic run_phase(input integer items_from, input integer items_to,
                           input integer groups_from, input integer groups_to, input integer cut);
    integer waited;
    first_item  = items_from;
    last_item   = items_to;
    first_group = groups_from;
    last_group  = groups_to;
    clear_model();
    running = 1'b1;
    waited  = 0;
    while ((est_group < last_group || items_seen < last_item) &&
           waited < WATCHDOG * (items_to - items_from + 4) && (cut == 0 || waited < cut)) begin
      @(posedge clk);
      waited = waited + 1;
    end
    if (cut == 0 && (est_group < last_group || items_seen < last_item)) begin
      $display("FAIL: watchdog after %0d cycles, %0d of %0d groups, %0d of %0d items", waited,
               est_group - groups_from, groups_to - groups_from, items_seen - items_from,
               items_to - items_from);
    end
    @(negedge clk);
    running = 1'b0;
  endtask

  initial begin
    string  stim;
    string  out;
    integer cut;
    integer drawn;
    if (!$value$plusargs("stim=%s", stim)) stim = "stim.txt";
    if (!$value$plusargs("out=%s", out)) out = "out.txt";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("item_stall=%d", item_stall));
    void'($value$plusargs("group_hold=%d", group_hold));
    void'($value$plusargs("disrupt=%d", disrupt));
    void'($value$plusargs("packed=%d", packing));
    void'($urandom(seed));
    clear_ring();
    load(stim);

    // Draw the first groups that wait for their item's report
    for (drawn = 0; drawn < group_count; drawn = drawn + 1) begin
      group_after_report[drawn] = (group_hold > 0) && (item_first_group[group_item[drawn]] == drawn) &&
          ($urandom_range(0, 99) < group_hold);
    end
    out_file = $fopen(out, "w");
    $display("tb_iter_ctrl: %0d items, %0d groups, item stall %0d%%, group hold %0d%%, disrupt %0d, packed %0d",
             item_count - prefix_items, group_count - prefix_groups, item_stall, group_hold,
             disrupt, packing);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (disrupt != 0 && prefix_items > 0) begin
      cut = $urandom_range(60, 400);
      run_phase(0, prefix_items, 0, prefix_groups, cut);
      if (disrupt == 1) begin
        $display("tb_iter_ctrl: flush at cycle %0d", cycle);
        flush <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
      end else begin
        $display("tb_iter_ctrl: reset at cycle %0d", cycle);
        rst_n <= 1'b0;
        clear_ring();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
      @(posedge clk);
    end
    main_phase = 1'b1;
    $fdisplay(out_file, "S %0d", cycle);
    run_phase(prefix_items, item_count, prefix_groups, group_count, 0);
    repeat (40) @(posedge clk);
    if (iter_busy) $display("FAIL: a group context is still busy at the end");
    $fdisplay(out_file, "F %0d", cycle);
    $fclose(out_file);
    $display("tb_iter_ctrl: finished at cycle %0d", cycle);
    $finish;
  end

endmodule
