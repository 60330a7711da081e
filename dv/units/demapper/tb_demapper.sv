// Soft demapper testbench

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_demapper;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc;
  logic grp_valid, grp_ready, grp_item_first, grp_drop, grp_job_end, grp_pivot;
  logic [1:0] grp_slot;
  logic [8:0] grp_prb_index;
  logic [3:0] grp_symbol_index;
  logic [15:0] est_valid;
  logic [63:0] est_re;
  logic [63:0] est_layer;
  logic [511:0] est_data;
  logic est_last;
  logic item_valid, item_ready, item_pivot;
  logic [16*18-1:0] item_unbias;
  logic [16*18-1:0] item_llr_scale;
  logic [16*32-1:0] item_sinr;
  logic iter_item_valid, iter_item_ready, iter_item_pivot;
  logic [16*18-1:0] iter_item_unbias;
  logic [16*18-1:0] iter_item_llr_scale;
  logic [16*32-1:0] iter_item_sinr;
  logic llr_valid, llr_ready, llr_group_last, llr_job_end;
  logic [1:0] llr_slot;
  logic [8:0] llr_prb_index;
  logic [3:0] llr_symbol_index, llr_re, llr_layer0, llr_layers;
  logic [511:0] llr_data;
  logic dem_quiet;
  logic sinr_valid, sinr_ready;
  logic [1:0] sinr_slot;
  logic [8:0] sinr_block_index;
  logic [255:0] sinr_data;
  int sinr_records = 0;

  vmd_demapper dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (1'b0),
      .dem_quiet       (dem_quiet),
      .job_desc        (job_desc),
      .grp_valid       (grp_valid),
      .grp_ready       (grp_ready),
      .grp_slot        (grp_slot),
      .grp_prb_index   (grp_prb_index),
      .grp_symbol_index(grp_symbol_index),
      .grp_item_first  (grp_item_first),
      .grp_drop        (grp_drop),
      .grp_job_end     (grp_job_end),
      .grp_pivot       (grp_pivot),
      .est_valid       (est_valid),
      .est_re          (est_re),
      .est_layer       (est_layer),
      .est_data        (est_data),
      .est_last        (est_last),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item_unbias     (item_unbias),
      .item_llr_scale  (item_llr_scale),
      .item_sinr       (item_sinr),
      .item_pivot      (item_pivot),
      .iter_item_valid (iter_item_valid),
      .iter_item_ready (iter_item_ready),
      .iter_item_unbias(iter_item_unbias),
      .iter_item_llr_scale(iter_item_llr_scale),
      .iter_item_sinr  (iter_item_sinr),
      .iter_item_pivot (iter_item_pivot),
      .llr_valid       (llr_valid),
      .llr_ready       (llr_ready),
      .llr_slot        (llr_slot),
      .llr_prb_index   (llr_prb_index),
      .llr_symbol_index(llr_symbol_index),
      .llr_re          (llr_re),
      .llr_layer0      (llr_layer0),
      .llr_layers      (llr_layers),
      .llr_data        (llr_data),
      .llr_group_last  (llr_group_last),
      .llr_job_end     (llr_job_end),
      .sinr_valid      (sinr_valid),
      .sinr_ready      (sinr_ready),
      .sinr_slot       (sinr_slot),
      .sinr_block_index(sinr_block_index),
      .sinr_data       (sinr_data)
  );

  // Take SINR records; their values are checked by the report unit's own testbench
  logic sinr_go;
  always @(posedge clk) sinr_go <= ($urandom % 100) >= stall_pct;
  assign sinr_ready = rst_n && sinr_go;
  always @(posedge clk) if (rst_n && sinr_valid && sinr_ready) sinr_records++;

  int errors = 0;
  longint cycle = 0;
  int stall_pct;
  int port_max;
  bit full_beats;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail_check(input string text);
    errors++;
    $display("FAIL: cycle %0d: %s", cycle, text);
    if (errors > 10) $finish;
  endtask

  // Stimulus read from the model's file
  typedef struct {
    int         slot;
    int         prb;
    int         symbol;
    bit         first;
    bit         drop;
    bit         pivot;
    bit         job_end;
    int         layers;
    logic [31:0] est[12][16];
  } group_t;
  typedef struct {
    bit              pivot;
    logic [16*18-1:0] unbias;
    logic [16*18-1:0] scale;
    logic [16*32-1:0] sinr;
  } item_t;
  typedef struct {
    bit           job_end;
    int           slot, prb, symbol, re, layer0, layers, last;
    logic [511:0] data;
  } word_t;

  group_t groups[$];
  group_t est_queue[$];
  item_t  items[$];
  item_t  iter_items[$];
  bit     iter_jobs;
  word_t  words[$];
  int     job_layers[3];
  int     pivots_expected = 0;
  int     pivots_seen = 0;
  bit     last_item_pivot;
  int     job_mods[3][16];
  logic [`VMD_DESC_W-1:0] descs[$];
  int     desc_slot[$];
  int     group_desc[$];

  task automatic load(input string folder);
    int fd, code, k, re, value;
    string kind, line;
    group_t g;
    item_t it;
    word_t w;
    fd = $fopen({folder, "/stimulus.txt"}, "r");
    if (fd == 0) begin
      fail_check("cannot open stimulus");
      $finish;
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind == "job") begin
        logic [`VMD_DESC_W-1:0] desc;
        int slot, layers;
        code = $fscanf(fd, "%d %d", slot, layers);
        desc = '0;
        desc[`VMD_D_LAYERS] = layers[7:0];
        desc[`VMD_D_SYMBOL_MASK] = 14'h3FFF;
        desc[`VMD_D_PRB_COUNT] = 9'd3;
        // Every second job is iterative and takes its items from the second port
        if (iter_jobs && descs.size() % 2 == 1) desc[`VMD_D_MODE] = `VMD_MODE_ITERATIVE;
        for (k = 0; k < 16; k++) begin
          code = $fscanf(fd, "%d", value);
          desc[`VMD_D_LAYER_MOD_LSB+4*k+:4] = value[3:0];
        end
        job_layers[slot] = layers;
        descs.push_back(desc);
        desc_slot.push_back(slot);
      end else if (kind == "item") begin
        int pivot;
        code = $fscanf(fd, "%d", pivot);
        it.pivot = pivot[0];
        for (k = 0; k < 16; k++) begin
          code = $fscanf(fd, "%d", value);
          it.unbias[18*k+:18] = value[17:0];
        end
        for (k = 0; k < 16; k++) begin
          code = $fscanf(fd, "%d", value);
          it.scale[18*k+:18] = value[17:0];
        end
        for (k = 0; k < 16; k++) begin
          longint wide;
          code = $fscanf(fd, "%d", wide);
          it.sinr[32*k+:32] = wide[31:0];
        end
        last_item_pivot = it.pivot;
        if (descs[descs.size()-1][`VMD_D_MODE] == `VMD_MODE_ITERATIVE) iter_items.push_back(it);
        else items.push_back(it);
      end else if (kind == "group") begin
        int s, p, y, f, d, v;
        code = $fscanf(fd, "%d %d %d %d %d %d", s, p, y, f, d, v);
        g.slot = s;
        g.prb = p;
        g.symbol = y;
        g.first = f[0];
        g.drop = d[0];
        g.pivot = v[0];
        g.job_end = 0;
        g.layers = job_layers[s];
        // A group that opens an item counts a pivot when the item or the group is flagged
        if (g.first && (last_item_pivot || g.pivot)) pivots_expected++;
        for (re = 0; re < 12; re++) begin
          code = $fscanf(fd, "%s", kind);
          for (k = 0; k < 16; k++) begin
            code = $fscanf(fd, "%h", g.est[re][k]);
          end
        end
        groups.push_back(g);
        group_desc.push_back(descs.size() - 1);
      end else if (kind == "end") begin
        int s;
        code = $fscanf(fd, "%d", s);
        g.slot = s;
        g.job_end = 1;
        groups.push_back(g);
        group_desc.push_back(descs.size() - 1);
      end
    end
    $fclose(fd);
    fd = $fopen({folder, "/expect.txt"}, "r");
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind == "end") begin
        code = $fscanf(fd, "%d", w.slot);
        w.job_end = 1;
      end else begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d %h", w.slot, w.prb, w.symbol, w.re, w.layer0,
                       w.layers, w.last, w.data);
        w.job_end = 0;
      end
      words.push_back(w);
    end
    $fclose(fd);
    $display("demapper: %0d group commands, %0d solver items, %0d iterative items, %0d expected words",
             groups.size(), items.size(), iter_items.size(), words.size());
  endtask

  function automatic bit stall();
    return ($urandom % 100) < stall_pct;
  endfunction

  // Group commands; a job's descriptor is written into its slot before its first group
  int next_group = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
    end else begin
      if (grp_valid && grp_ready) begin
        if (!groups[next_group].job_end) est_queue.push_back(groups[next_group]);
        next_group++;
        grp_valid <= 1'b0;
      end else if (!grp_valid && next_group < groups.size() && !stall()) begin
        group_t g;
        g = groups[next_group];
        job_desc[g.slot*`VMD_DESC_W+:`VMD_DESC_W] <= descs[group_desc[next_group]];
        grp_valid <= 1'b1;
        grp_slot <= g.slot[1:0];
        grp_prb_index <= g.prb[8:0];
        grp_symbol_index <= g.symbol[3:0];
        grp_item_first <= g.first;
        grp_drop <= g.drop;
        grp_job_end <= g.job_end;
        grp_pivot <= g.pivot;
      end
    end
  end

  // Estimates of reserved groups, a random number of ports per beat. Port 4c + l carries
  // layers equal to l mod 4, as the array's ports do.
  int lane_sent[4] = '{0, 0, 0, 0};
  always @(posedge clk) begin
    est_valid <= '0;
    est_last <= 1'b0;
    if (rst_n && est_queue.size() > 0 && !stall()) begin
      group_t g;
      int p, count, lane, lane_layers, k, re, layer;
      bit done;
      g = est_queue[0];
      count = full_beats ? port_max : 1 + $urandom % port_max;
      for (p = 0; p < 16; p++) begin
        lane = p % 4;
        lane_layers = (g.layers - lane + 3) / 4;
        if (p < count && lane_sent[lane] < 12 * lane_layers) begin
          k = lane_sent[lane];
          re = k / lane_layers;
          layer = lane + 4 * (k % lane_layers);
          est_valid[p] <= 1'b1;
          est_re[4*p+:4] <= 4'(re);
          est_layer[4*p+:4] <= 4'(layer);
          est_data[32*p+:32] <= g.est[re][layer];
          lane_sent[lane]++;
        end
      end
      done = 1;
      for (lane = 0; lane < 4; lane++) if (lane_sent[lane] < 12 * ((g.layers - lane + 3) / 4)) done = 0;
      if (done) begin
        est_last <= 1'b1;
        lane_sent = '{0, 0, 0, 0};
        void'(est_queue.pop_front());
      end
    end
  end

  // Item parameters in order
  int next_item = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else begin
      if (item_valid && item_ready) begin
        item_valid <= 1'b0;
        next_item++;
      end else if (!item_valid && next_item < items.size() && !stall()) begin
        item_valid <= 1'b1;
        item_pivot <= items[next_item].pivot;
        item_unbias <= items[next_item].unbias;
        item_llr_scale <= items[next_item].scale;
        item_sinr <= items[next_item].sinr;
      end
    end
  end

  // Item parameters of iterative jobs in their own order
  int next_iter_item = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      iter_item_valid <= 1'b0;
    end else begin
      if (iter_item_valid && iter_item_ready) begin
        iter_item_valid <= 1'b0;
        next_iter_item++;
      end else if (!iter_item_valid && next_iter_item < iter_items.size() && !stall()) begin
        iter_item_valid     <= 1'b1;
        iter_item_pivot     <= iter_items[next_iter_item].pivot;
        iter_item_unbias    <= iter_items[next_iter_item].unbias;
        iter_item_llr_scale <= iter_items[next_iter_item].scale;
        iter_item_sinr      <= iter_items[next_iter_item].sinr;
      end
    end
  end

  // Time the groups leaving, overall and between groups of one job
  int     groups_out = 0;
  longint first_group_end = 0;
  longint last_group_end = 0;
  longint job_cycles = 0;
  int     job_steps = 0;
  bit     job_open = 0;
  always @(posedge clk) begin
    if (rst_n && llr_valid && llr_ready && llr_job_end) job_open <= 0;
    if (rst_n && llr_valid && llr_ready && llr_group_last && !llr_job_end) begin
      if (groups_out == 0) first_group_end <= cycle;
      if (job_open) begin
        job_cycles <= job_cycles + (cycle - last_group_end);
        job_steps  <= job_steps + 1;
      end
      job_open <= 1;
      last_group_end <= cycle;
      groups_out <= groups_out + 1;
    end
  end

  // Count the pivot reports
  always @(posedge clk) if (rst_n && dut.pivot_valid) pivots_seen++;

  // Compare every LLR word with the model
  int next_word = 0;
  logic llr_go;
  always @(posedge clk) llr_go <= !stall();
  assign llr_ready = rst_n && llr_go;
  always @(posedge clk) begin
    if (rst_n && llr_valid && llr_ready) begin
      word_t w;
      if (next_word >= words.size()) fail_check("extra LLR word");
      else begin
        w = words[next_word];
        if (w.job_end != llr_job_end || llr_slot != w.slot) begin
          fail_check($sformatf("word %0d: job end %0d slot %0d, expected %0d %0d", next_word,
                               llr_job_end, llr_slot, w.job_end, w.slot));
        end else if (!w.job_end && (llr_prb_index != w.prb || llr_symbol_index != w.symbol ||
                                    llr_re != w.re || llr_layer0 != w.layer0 ||
                                    llr_layers != w.layers || llr_group_last != w.last)) begin
          fail_check($sformatf("word %0d: prb %0d sym %0d re %0d layer0 %0d layers %0d last %0d, expected %0d %0d %0d %0d %0d %0d",
                               next_word, llr_prb_index, llr_symbol_index, llr_re, llr_layer0,
                               llr_layers, llr_group_last, w.prb, w.symbol, w.re, w.layer0,
                               w.layers, w.last));
        end else if (!w.job_end && llr_data != w.data) begin
          fail_check($sformatf("word %0d (prb %0d sym %0d re %0d layer0 %0d): LLRs\n  got      %h\n  expected %h",
                               next_word, w.prb, w.symbol, w.re, w.layer0, llr_data, w.data));
        end
      end
      next_word++;
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace") && dut.state_reg == 0 && dut.head_ready)
      $display("%0d start slot %0d prb %0d sym %0d first %b drop %b pivot %b item_pivot %b item_valid %b",
               cycle, dut.cmd_slot, dut.cmd_prb, dut.cmd_symbol, dut.cmd_item_first, dut.cmd_drop,
               dut.cmd_pivot, item_pivot, item_valid);
  end

  initial begin
    string folder;
    longint last_progress;
    int last_word;
    if (!$value$plusargs("vectors=%s", folder)) folder = ".";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("ports=%d", port_max)) port_max = 16;
    iter_jobs = $test$plusargs("iter_jobs");
    full_beats = $test$plusargs("full_beats");
    load(folder);
    job_desc = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    last_progress = cycle;
    last_word = 0;
    while (next_word < words.size() && cycle - last_progress < 5000) begin
      @(posedge clk);
      if (next_word != last_word) begin
        last_word = next_word;
        last_progress = cycle;
      end
    end
    if (next_word < words.size()) fail_check($sformatf("watchdog: %0d of %0d words", next_word, words.size()));
    if (pivots_seen != pivots_expected)
      fail_check($sformatf("%0d pivot reports, expected %0d", pivots_seen, pivots_expected));
    if (next_item != items.size() || next_iter_item != iter_items.size())
      fail_check($sformatf("items taken %0d of %0d from the solver, %0d of %0d iterative",
                           next_item, items.size(), next_iter_item, iter_items.size()));
    repeat (50) @(posedge clk);
    $display("demapper: %0d words checked and %0d SINR records taken in %0d cycles, %0d%% stalls",
             next_word, sinr_records, cycle, stall_pct);
    if (job_steps > 0) begin
      real per_group;
      real limit;
      per_group = real'(job_cycles) / real'(job_steps);
      $display("demapper: %0d groups out in %0d cycles, %0.2f cycles per group within a job",
               groups_out, last_group_end - first_group_end, per_group);
      if ($value$plusargs("max_group_cycles=%f", limit) && per_group > limit)
        fail_check($sformatf("%0.2f cycles per group against at most %0.2f", per_group, limit));
    end
    if (errors == 0) $display("PASS: demapper against the model, %0d words", next_word);
    $finish;
  end

endmodule
