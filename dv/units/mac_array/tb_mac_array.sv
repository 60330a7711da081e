// MAC array unit testbench

`include "vmd_defs.vh"

`ifndef PE_COUNT
`define PE_COUNT 64
`endif

module tb_mac_array;

  localparam PE_COUNT = `PE_COUNT;
  localparam MAX_ITEMS = 16;
  localparam MAX_GROUPS = 16;
  localparam MAX_PASSES = 1024;
  localparam RES = `VMD_RE_PER_PRB;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  // Stimulus
  integer                    item_count;
  integer                    item_layers        [MAX_ITEMS];
  integer                    item_antennas      [MAX_ITEMS];
  integer                    item_fshift        [MAX_ITEMS];
  integer                    item_eshift        [MAX_ITEMS];
  integer                    item_groups        [MAX_ITEMS];
  reg     [            16:0] weight_mem         [MAX_ITEMS] [  PE_COUNT];
  reg     [            31:0] h_mem              [MAX_ITEMS] [  PE_COUNT][ 16];
  reg     [            31:0] ainv_mem           [MAX_ITEMS] [        16][ 16];
  reg     [            31:0] x_mem              [MAX_ITEMS] [MAX_GROUPS][RES] [16];
  bit                        iter_mode;
  reg     [            31:0] y_mem              [MAX_ITEMS] [MAX_GROUPS][RES] [PE_COUNT];
  integer                    gap_percent;
  bit                        verbose;
  bit                        recording = 1'b1;
  integer                    reset_at;
  longint                    reset_release = -1;
  integer                    out_file;

  // Design under test
  reg                        pass_valid;
  wire                       pass_ready;
  reg     [ `VMD_PASS_W-1:0] pass_type;
  reg                        pass_hreg;
  reg     [`VMD_LAYER_W-1:0] pass_layers;
  reg     [  `VMD_ANT_W-1:0] pass_antennas;
  reg                        pass_ainv_buf;
  reg     [`VMD_SHIFT_W-1:0] pass_shift;
  wire                       pass_done_valid;
  wire    [ `VMD_PASS_W-1:0] pass_done_type;
  wire                       pass_done_hreg;
  wire    [             1:0] hreg_busy;
  reg                        h_row_valid;
  reg                        h_row_hreg;
  reg     [             5:0] h_row_index;
  reg     [           511:0] h_row_data;
  wire                       ainv_rd_valid;
  wire                       ainv_rd_buf;
  wire    [             5:0] ainv_rd_index;
  reg     [           127:0] ainv_rd_data;
  wire                       lane_pop;
  wire    [`VMD_LANE_POP_TAG_W-1:0] lane_pop_tag;
  wire                       lane_valid;
  wire    [`VMD_LANE_TAG_W-1:0] lane_tag;
  reg     [`VMD_SLOTS*`VMD_MAX_ANT*`VMD_WEIGHT_W-1:0] lane_weights;
  reg     [  `VMD_SLOT_W-1:0] pass_slot;
  wire    [           511:0] lane_data;
  wire                       sb_rd_en;
  reg     [           511:0] sb_rd_data;
  wire                       gram_valid;
  wire    [             7:0] gram_index;
  wire    [             3:0] gram_mask;
  wire    [           319:0] gram_data;
  wire                       gram_last;
  wire    [            15:0] est_valid;
  wire    [            63:0] est_re;
  wire    [            63:0] est_layer;
  wire    [           511:0] est_data;
  wire                       est_last;
  reg                        pass_iter;
  reg     [             1:0] pass_ctx;
  reg     [             1:0] pass_wslot;
  wire                       x_rd_valid;
  wire    [             1:0] x_rd_ctx;
  wire    [             3:0] x_rd_re;
  reg     [           511:0] x_rd_data;
  reg                        aq_valid;
  reg     [             1:0] aq_wslot;
  reg     [             3:0] aq_col;
  reg     [           511:0] aq_data;
  wire                       gram_iter;
  wire    [            15:0] sum_valid;
  wire                       sum_iter;
  wire    [             1:0] sum_ctx;
  wire    [            63:0] sum_re;
  wire    [            63:0] sum_layer;
  wire    [          1279:0] sum_data;
  wire                       sum_last;
  wire                       array_quiet;

  vmd_mac_array #(
      .PE_COUNT(PE_COUNT)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .abort_flush_next(1'b0),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_type(pass_type),
      .pass_slot(pass_slot),
      .pass_hreg(pass_hreg),
      .pass_layers(pass_layers),
      .pass_antennas(pass_antennas),
      .pass_ainv_buf(pass_ainv_buf),
      .pass_shift(pass_shift),
      .pass_iter(pass_iter),
      .pass_ctx(pass_ctx),
      .pass_wslot(pass_wslot),
      .pass_done_valid(pass_done_valid),
      .pass_done_type(pass_done_type),
      .pass_done_hreg(pass_done_hreg),
      .hreg_busy(hreg_busy),
      .h_row_valid(h_row_valid),
      .h_row_hreg(h_row_hreg),
      .h_row_index(h_row_index),
      .h_row_data(h_row_data),
      .ainv_rd_valid(ainv_rd_valid),
      .ainv_rd_buf(ainv_rd_buf),
      .ainv_rd_index(ainv_rd_index),
      .ainv_rd_data(ainv_rd_data),
      .x_rd_valid(x_rd_valid),
      .x_rd_ctx(x_rd_ctx),
      .x_rd_re(x_rd_re),
      .x_rd_data(x_rd_data),
      .aq_valid(aq_valid),
      .aq_wslot(aq_wslot),
      .aq_col(aq_col),
      .aq_data(aq_data),
      .lane_pop(lane_pop),
      .lane_pop_tag(lane_pop_tag),
      .lane_valid(lane_valid),
      .lane_tag(lane_tag),
      .lane_data(lane_data),
      .gram_valid(gram_valid),
      .gram_iter(gram_iter),
      .gram_index(gram_index),
      .gram_mask(gram_mask),
      .gram_data(gram_data),
      .gram_last(gram_last),
      .est_valid(est_valid),
      .est_re(est_re),
      .est_layer(est_layer),
      .est_data(est_data),
      .est_last(est_last),
      .sum_valid(sum_valid),
      .sum_iter(sum_iter),
      .sum_ctx(sum_ctx),
      .sum_re(sum_re),
      .sum_layer(sum_layer),
      .sum_data(sum_data),
      .sum_last(sum_last),
      .array_quiet(array_quiet)
  );

  vmd_data_lane u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .lane_pop(lane_pop),
      .lane_pop_tag(lane_pop_tag),
      .lane_weights(lane_weights),
      .sb_rd_en(sb_rd_en),
      .sb_rd_data(sb_rd_data),
      .sb_rd_err(1'b0),
      .lane_valid(lane_valid),
      .lane_tag(lane_tag),
      .lane_data(lane_data)
  );

  // Pass bookkeeping
  integer done_filters = 0;
  integer done_passes = 0;
  integer issued_passes = 0;
  bit loaded[MAX_ITEMS];
  bit filtered[MAX_ITEMS];
  integer gram_queue[$];
  integer est_queue[$];
  longint accept_cycle[MAX_PASSES];
  integer accept_type[MAX_PASSES];
  integer accept_item[MAX_PASSES];
  integer filter_item_queue[$];
  integer mf_item_queue[$];
  integer mf_done[MAX_ITEMS];
  integer ctx_item[4];
  integer ctx_group[4];
  integer group_count = 0;
  integer sum_groups = 0;
  longint first_gram_cycle = -1;
  longint first_sum_cycle = -1;

  // Cycle counter and watchdog
  longint cycle = 0;
  longint cycle_limit = 200000;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == cycle_limit) begin
      $display("FAIL: watchdog at cycle %0d, %0d passes issued, %0d done", cycle, issued_passes,
               done_passes);
      $fatal(1);
    end
  end

  // Sample buffer model: a beat queue with a two-cycle read
  reg [511:0] sb_queue[$];
  reg [511:0] sb_pipe[`VMD_SB_RD_LATENCY];
  integer errors = 0;

  always @(posedge clk) begin
    for (int stage = `VMD_SB_RD_LATENCY - 1; stage > 0; stage--) begin
      sb_pipe[stage] <= sb_pipe[stage-1];
    end
    if (sb_rd_en && rst_n) begin
      if (sb_queue.size() == 0) begin
        $display("FAIL: pop of an empty sample buffer at cycle %0d", cycle);
        errors++;
        sb_pipe[0] <= 512'd0;
      end else begin
        sb_pipe[0] <= sb_queue.pop_front();
      end
    end
  end
  assign sb_rd_data = sb_pipe[`VMD_SB_RD_LATENCY-1];

  // A^-1 read model; the buffer holds the item of the last filter issued on it
  integer buf_item[2];
  reg [127:0] ainv_pipe[`VMD_AINV_RD_LATENCY];

  always @(posedge clk) begin
    reg [127:0] entries;
    for (int stage = `VMD_AINV_RD_LATENCY - 1; stage > 0; stage--) begin
      ainv_pipe[stage] <= ainv_pipe[stage-1];
    end
    entries = 128'd0;
    if (ainv_rd_valid) begin
      for (int lane = 0; lane < 4; lane++) begin
        int row, item;
        row  = 4 * ainv_rd_index[5:4] + lane;
        item = buf_item[ainv_rd_buf];
        if (row < item_layers[item]) begin
          entries[32*lane+:32] = ainv_mem[item][row][ainv_rd_index[3:0]];
        end
      end
    end
    ainv_pipe[0] <= entries;
  end
  assign ainv_rd_data = ainv_pipe[`VMD_AINV_RD_LATENCY-1];

  // Operand read model: X of the context's group, zero above the layers
  reg [511:0] x_pipe[`VMD_X_RD_LATENCY];

  always @(posedge clk) begin
    reg [511:0] entries;
    for (int stage = `VMD_X_RD_LATENCY - 1; stage > 0; stage--) x_pipe[stage] <= x_pipe[stage-1];
    entries = 512'd0;
    if (x_rd_valid) begin
      int item, group;
      item  = ctx_item[x_rd_ctx];
      group = ctx_group[x_rd_ctx];
      for (int layer = 0; layer < 16; layer++) begin
        if (layer < item_layers[item]) entries[32*layer+:32] = x_mem[item][group][x_rd_re][layer];
      end
    end
    x_pipe[0] <= entries;
  end
  assign x_rd_data = x_pipe[`VMD_X_RD_LATENCY-1];

  // Write an item's Aq into its W slot, one column a cycle, zero above the layers
  task automatic write_aq(input int item);
    for (int col = 0; col < 16; col++) begin
      reg [511:0] data = 512'd0;
      for (int row = 0; row < 16; row++) begin
        if (row < item_layers[item] && col < item_layers[item]) begin
          data[32*row+:32] = ainv_mem[item][row][col];
        end
      end
      if (clk) @(negedge clk);
      aq_valid = 1'b1;
      aq_wslot = item % 4;
      aq_col = col[3:0];
      aq_data = data;
      @(negedge clk);
      aq_valid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && pass_done_valid) begin
      if (pass_done_type == `VMD_PASS_FILTER) filtered[filter_item_queue.pop_front()] = 1'b1;
      if (pass_done_type == `VMD_PASS_MF) begin
        int item;
        item = mf_item_queue.pop_front();
        mf_done[item]++;
        if (mf_done[item] == item_groups[item]) filtered[item] = 1'b1;
      end
      done_passes++;
      if (verbose) $display("cycle %0d: pass done, type %0d", cycle, pass_done_type);
    end
  end

  // Issue one pass and wait for its acceptance; drive and sample at the falling edge
  task automatic issue(input int kind, input int item, input int group);
    int gap;
    bit ready_now;
    gap = ($urandom % 100 < gap_percent) ? $urandom % 64 : 0;
    if (clk) @(negedge clk);
    repeat (gap) @(negedge clk);
    pass_valid = 1'b1;
    pass_type = kind[`VMD_PASS_W-1:0];
    pass_hreg = item[0];
    pass_slot = item % `VMD_SLOTS;
    pass_layers = item_layers[item][`VMD_LAYER_W-1:0];
    pass_antennas = item_antennas[item][`VMD_ANT_W-1:0];
    pass_ainv_buf = item[0];
    pass_shift = (kind == `VMD_PASS_FILTER) ? item_fshift[item][5:0] : item_eshift[item][5:0];
    pass_iter = iter_mode;
    pass_wslot = item % 4;
    if (kind == `VMD_PASS_MF) begin
      pass_ctx = group_count % 4;
      ctx_item[pass_ctx] = item;
      ctx_group[pass_ctx] = group;
      mf_item_queue.push_back(item);
    end
    if (kind == `VMD_PASS_ITER) begin
      pass_ctx = group_count % 4;
      group_count++;
    end
    // Lay the group out as memory holds it, REs back to back in whole octets of antennas
    if (kind == `VMD_PASS_RE || kind == `VMD_PASS_MF) begin
      int stride = 8 * ((item_antennas[item] + 7) / 8);
      int words = RES * stride;
      reg [511:0] data = 512'd0;
      for (int word = 0; word < words; word++) begin
        int re = word / stride;
        int a = word % stride;
        data[32*(word%16)+:32] = (a < item_antennas[item]) ? y_mem[item][group][re][a] : 32'd0;
        if (word % 16 == 15) begin
          sb_queue.push_back(data);
          data = 512'd0;
        end
      end
      if (kind == `VMD_PASS_RE) est_queue.push_back(item * 100 + group);
    end
    if (kind == `VMD_PASS_GRAM) gram_queue.push_back(item);
    // Set the slot's weights before the item's first pass that reads samples
    if (kind == (iter_mode ? `VMD_PASS_GRAM : `VMD_PASS_FILTER)) begin
      for (int a = 0; a < `VMD_MAX_ANT; a++) begin
        lane_weights[((item%`VMD_SLOTS)*`VMD_MAX_ANT+a)*`VMD_WEIGHT_W+:`VMD_WEIGHT_W] =
            (a < PE_COUNT) ? weight_mem[item][a] : `VMD_WEIGHT_ONE;
      end
    end
    if (kind == `VMD_PASS_FILTER) begin
      buf_item[item%2] = item;
      filter_item_queue.push_back(item);
    end
    forever begin
      ready_now = pass_ready;
      @(posedge clk);
      if (ready_now) break;
      @(negedge clk);
    end
    accept_cycle[issued_passes] = cycle;
    accept_type[issued_passes]  = kind;
    accept_item[issued_passes]  = item;
    issued_passes++;
    if (recording) $fdisplay(out_file, "C %0d %0d %0d %0d", kind, item, group, cycle);
    if (verbose)
      $display("cycle %0d: accepted type %0d item %0d group %0d", cycle, kind, item, group);
    @(negedge clk);
    pass_valid = 1'b0;
  endtask

  // Load an item's H rows, one per cycle, into its register
  task automatic load_h(input int item);
    for (int row = 0; row < item_antennas[item]; row++) begin
      reg [511:0] data;
      for (int k = 0; k < 16; k++) data[32*k+:32] = h_mem[item][row][k];
      if (row > 0 || clk) @(negedge clk);
      if ($urandom % 100 < gap_percent) begin
        h_row_valid = 1'b0;
        @(negedge clk);
      end
      if (hreg_busy[item%2]) begin
        $display("FAIL: H load into busy register %0d at cycle %0d", item % 2, cycle);
        errors++;
      end
      h_row_valid = 1'b1;
      h_row_hreg  = item[0];
      h_row_index = row[5:0];
      h_row_data  = data;
    end
    @(negedge clk);
    h_row_valid  = 1'b0;
    loaded[item] = 1'b1;
  endtask

  // Load thread: an H register is refilled once the filter two items back has read it
  task automatic load_thread();
    for (int item = 0; item < item_count; item++) begin
      if (item >= 2) begin
        while (!filtered[item-2]) @(posedge clk);
      end
      load_h(item);
    end
  endtask

  // Iterative pass thread: Aq, Gram, then MF and ITER of every group
  task automatic iter_pass_thread();
    for (int item = 0; item < item_count; item++) begin
      while (!loaded[item]) @(posedge clk);
      write_aq(item);
      issue(`VMD_PASS_GRAM, item, 0);
      for (int group = 0; group < item_groups[item]; group++) begin
        issue(`VMD_PASS_MF, item, group);
        issue(`VMD_PASS_ITER, item, group);
      end
    end
  endtask

  // Pass thread: direct schedule with the Gram of item n+2 between groups of item n
  task automatic pass_thread();
    bit gram_issued[MAX_ITEMS];
    for (int item = 0; item < item_count && item < 2; item++) begin
      while (!loaded[item]) @(posedge clk);
      issue(`VMD_PASS_GRAM, item, 0);
      gram_issued[item] = 1'b1;
    end
    for (int item = 0; item < item_count; item++) begin
      issue(`VMD_PASS_FILTER, item, 0);
      for (int group = 0; group < item_groups[item]; group++) begin
        issue(`VMD_PASS_RE, item, group);
        if (item + 2 < item_count && !gram_issued[item+2] && loaded[item+2]) begin
          issue(`VMD_PASS_GRAM, item + 2, 0);
          gram_issued[item+2] = 1'b1;
        end
      end
      if (item + 2 < item_count && !gram_issued[item+2]) begin
        while (!loaded[item+2]) @(posedge clk);
        issue(`VMD_PASS_GRAM, item + 2, 0);
        gram_issued[item+2] = 1'b1;
      end
    end
  endtask

  // Record Gram entries and estimates
  always @(posedge clk) begin
    if (rst_n && recording && gram_valid) begin
      for (int lane = 0; lane < 4; lane++) begin
        logic signed [39:0] real_part, imag_part;
        real_part = gram_data[80*lane+:40];
        imag_part = gram_data[80*lane+40+:40];
        if (gram_mask[lane]) begin
          $fdisplay(out_file, "G %0d %0d %0d %0d", gram_queue[0], gram_index + lane, real_part,
                    imag_part);
        end
      end
      if (gram_last) void'(gram_queue.pop_front());
    end
    if (verbose && est_valid != 0) $display("%0t est %h %h", $time, est_valid, est_data[63:0]);
    if (verbose && est_valid != 0) $display("%0t est %h %h", $time, est_valid, est_data[63:0]);
    if (rst_n && recording && est_valid != 16'd0) begin
      for (int port = 0; port < 16; port++) begin
        logic signed [15:0] real_part, imag_part;
        real_part = est_data[32*port+:16];
        imag_part = est_data[32*port+16+:16];
        if (est_valid[port]) begin
          $fdisplay(out_file, "E %0d %0d %0d %0d %0d %0d", est_queue[0] / 100, est_queue[0] % 100,
                    est_re[4*port+:4], est_layer[4*port+:4], real_part, imag_part);
        end
      end
    end
    if (rst_n && recording && est_last) void'(est_queue.pop_front());
    if (rst_n && recording && sum_valid != 16'd0) begin
      for (int port = 0; port < 16; port++) begin
        logic signed [39:0] real_part, imag_part;
        real_part = sum_data[80*port+:40];
        imag_part = sum_data[80*port+40+:40];
        if (sum_valid[port]) begin
          $fdisplay(out_file, "S %0d %0d %0d %0d %0d %0d %0d", ctx_item[sum_ctx], ctx_group[sum_ctx],
                    sum_iter, sum_re[4*port+:4], sum_layer[4*port+:4], real_part, imag_part);
        end
      end
    end
    if (rst_n && recording && sum_last) sum_groups++;
    if (rst_n && recording && gram_valid && first_gram_cycle < 0) first_gram_cycle = cycle;
    if (rst_n && recording && sum_valid != 16'd0 && first_sum_cycle < 0) first_sum_cycle = cycle;
    if (rst_n && recording && gram_valid && gram_iter != iter_mode) begin
      $display("FAIL: gram_iter %0d in a run with iterative mode %0d", gram_iter, iter_mode);
      errors++;
    end
  end

  // Start a Gram and an RE pass, then reset in the middle of the RE pass
  task automatic reset_in_traffic();
    recording = 1'b0;
    load_h(0);
    issue(`VMD_PASS_GRAM, 0, 0);
    issue(`VMD_PASS_RE, 0, 0);
    repeat (reset_at) @(negedge clk);
    $display("tb_mac_array: reset at cycle %0d with passes in flight", cycle);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    sb_queue.delete();
    gram_queue.delete();
    est_queue.delete();
    filter_item_queue.delete();
    loaded[0] = 1'b0;
    issued_passes = 0;
    done_passes = 0;
    rst_n = 1'b1;
    reset_release = cycle;
    fork
      begin
        @(posedge clk);
        if (!pass_ready) begin
          $display("FAIL: pass_ready low in the first cycle after reset");
          errors++;
        end
      end
    join_none
    recording = 1'b1;
  endtask

  // Nothing from before the reset may leave after it
  always @(posedge clk) begin
    if (rst_n && reset_release >= 0 && cycle < reset_release + 8 &&
        (gram_valid || est_valid != 16'd0 || est_last || pass_done_valid || lane_pop || lane_valid)) begin
      $display("FAIL: output valid at cycle %0d, %0d cycles after reset", cycle,
               cycle - reset_release);
      errors++;
    end
  end

  // Read the stimulus file
  task automatic read_stimulus(input string path);
    integer file, code, count;
    integer layers, antennas, fshift, eshift, groups;
    reg [31:0] word;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    code = $fscanf(file, "%d", item_count);
    for (int item = 0; item < item_count; item++) begin
      code = $fscanf(file, "%d %d %d %d %d", layers, antennas, fshift, eshift, groups);
      item_layers[item] = layers;
      item_antennas[item] = antennas;
      item_fshift[item] = fshift;
      item_eshift[item] = eshift;
      item_groups[item] = groups;
      for (int a = 0; a < PE_COUNT; a++) begin
        code = $fscanf(file, "%h", word);
        weight_mem[item][a] = word[16:0];
      end
      for (int a = 0; a < PE_COUNT; a++)
      for (int k = 0; k < 16; k++) begin
        code = $fscanf(file, "%h", word);
        h_mem[item][a][k] = word;
      end
      for (int l = 0; l < 16; l++)
      for (int k = 0; k < 16; k++) begin
        code = $fscanf(file, "%h", word);
        ainv_mem[item][l][k] = word;
      end
      for (int g = 0; g < item_groups[item]; g++)
      for (int re = 0; re < RES; re++)
      for (int a = 0; a < PE_COUNT; a++) begin
        code = $fscanf(file, "%h", word);
        y_mem[item][g][re][a] = word;
      end
      for (int g = 0; g < item_groups[item]; g++)
      for (int re = 0; re < RES; re++)
      for (int l = 0; l < 16; l++) begin
        code = $fscanf(file, "%h", word);
        x_mem[item][g][re][l] = word;
      end
    end
    $fclose(file);
  endtask

  initial begin
    string stim_path, out_path;
    longint watchdog;
    pass_valid  = 1'b0;
    pass_slot   = 2'd0;
    pass_iter   = 1'b0;
    pass_ctx    = 2'd0;
    pass_wslot  = 2'd0;
    aq_valid    = 1'b0;
    iter_mode   = $test$plusargs("iter");
    h_row_valid = 1'b0;
    lane_weights = {`VMD_SLOTS * `VMD_MAX_ANT{`VMD_WEIGHT_ONE}};
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("out=%s", out_path)) out_path = "out.txt";
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    verbose = $test$plusargs("verbose");
    for (int item = 0; item < MAX_ITEMS; item++) mf_done[item] = 0;
    read_stimulus(stim_path);
    out_file = $fopen(out_path, "w");
    $display("tb_mac_array: PE_COUNT %0d, %0d items, gap %0d percent", PE_COUNT, item_count,
             gap_percent);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (reset_at > 0) reset_in_traffic();
    fork
      load_thread();
      if (iter_mode) iter_pass_thread();
      else pass_thread();
    join
    watchdog = cycle + 2000;
    while ((gram_queue.size() != 0 || est_queue.size() != 0 || done_passes != issued_passes ||
            sum_groups != 2 * group_count)
           && cycle < watchdog) begin
      @(posedge clk);
    end
    if (cycle >= watchdog) begin
      $display("FAIL: watchdog, %0d Gram and %0d RE passes without results", gram_queue.size(),
               est_queue.size());
      errors++;
    end
    if (sb_queue.size() != 0) begin
      $display("FAIL: %0d sample beats left in the buffer", sb_queue.size());
      errors++;
    end
    // The array is quiet once every result has left
    repeat (4) @(posedge clk);
    if (!array_quiet) begin
      $display("FAIL: array not quiet after its last result");
      errors++;
    end
    report_cycles();
    $fclose(out_file);
    if (errors != 0) begin
      $display("FAIL: %0d testbench errors", errors);
      $fatal(1);
    end
    $display("tb_mac_array: finished, results in %s", out_path);
    $finish;
  end

  // Print accepted passes with their lengths and gaps
  task automatic report_cycles();
    string names[5] = '{"gram", "filter", "re", "mf", "iter"};
    longint total = accept_cycle[issued_passes-1] - accept_cycle[0];
    for (int p = 0; p < issued_passes; p++) begin
      longint span = (p + 1 < issued_passes) ? accept_cycle[p+1] - accept_cycle[p] : -1;
      $display("cycles: pass %0d %s item %0d accepted at %0d, next pass after %0d", p,
               names[accept_type[p]], accept_item[p], accept_cycle[p] - accept_cycle[0], span);
    end
    $display("cycles: %0d passes from first to last acceptance in %0d cycles", issued_passes,
             total);
    if (accept_type[0] == `VMD_PASS_GRAM && first_gram_cycle >= 0) begin
      $display("cycles: first Gram entry %0d cycles after its pass was accepted",
               first_gram_cycle - accept_cycle[0]);
    end
    if (iter_mode && first_sum_cycle >= 0) begin
      $display("cycles: first MF sum %0d cycles after its pass was accepted",
               first_sum_cycle - accept_cycle[1]);
    end
  endtask

endmodule
