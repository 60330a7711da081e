// Demapper testbench for Icarus against the model's LLR words

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_gate_demapper;

  localparam MAX_JOBS = 256;
  localparam MAX_ITEMS = 1024;
  localparam MAX_GROUPS = 1024;
  localparam MAX_WORDS = 32768;
  localparam RES = 12;
  localparam LAYERS = 16;
  localparam ITEM_PARAM_W = LAYERS * `VMD_UNBIAS_W;
  localparam ITEM_SCALE_W = LAYERS * `VMD_LLRSCALE_W;
  localparam ITEM_SINR_W = LAYERS * 32;
  localparam WATCHDOG = 5000;
  localparam REPORTED = 10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = !clk;

  // Unit ports
  reg  [`VMD_SLOTS*`VMD_DESC_W-1:0] job_desc;
  reg                               grp_valid;
  wire                              grp_ready;
  reg  [                       1:0] grp_slot;
  reg  [                       8:0] grp_prb_index;
  reg  [                       3:0] grp_symbol_index;
  reg                               grp_item_first;
  reg                               grp_drop;
  reg                               grp_job_end;
  reg                               grp_pivot;
  reg  [                      15:0] est_valid;
  reg  [                      63:0] est_re;
  reg  [                      63:0] est_layer;
  reg  [                     511:0] est_data;
  reg                               est_last;
  reg                               item_valid;
  wire                              item_ready;
  reg                               item_pivot;
  reg  [          ITEM_PARAM_W-1:0] item_unbias;
  reg  [          ITEM_SCALE_W-1:0] item_llr_scale;
  reg  [           ITEM_SINR_W-1:0] item_sinr;
  wire                              iter_item_ready;
  wire                              llr_valid;
  wire                              llr_ready;
  wire                              llr_group_last;
  wire                              llr_job_end;
  wire [                       1:0] llr_slot;
  wire [                       8:0] llr_prb_index;
  wire [                       3:0] llr_symbol_index;
  wire [                       3:0] llr_re;
  wire [                       3:0] llr_layer0;
  wire [                       3:0] llr_layers;
  wire [                     511:0] llr_data;
  wire                              dem_quiet;
  wire                              pivot_valid;
  wire [                       1:0] pivot_slot;
  wire                              sinr_valid;
  wire                              sinr_ready;
  wire [                       1:0] sinr_slot;
  wire [                       8:0] sinr_block_index;
  wire [                     255:0] sinr_data;

  vmd_demapper dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (1'b0),
      .dem_quiet          (dem_quiet),
      .job_desc           (job_desc),
      .pivot_valid        (pivot_valid),
      .pivot_slot         (pivot_slot),
      .grp_valid          (grp_valid),
      .grp_ready          (grp_ready),
      .grp_slot           (grp_slot),
      .grp_prb_index      (grp_prb_index),
      .grp_symbol_index   (grp_symbol_index),
      .grp_item_first     (grp_item_first),
      .grp_drop           (grp_drop),
      .grp_job_end        (grp_job_end),
      .grp_pivot          (grp_pivot),
      .est_valid          (est_valid),
      .est_re             (est_re),
      .est_layer          (est_layer),
      .est_data           (est_data),
      .est_last           (est_last),
      .item_valid         (item_valid),
      .item_ready         (item_ready),
      .item_unbias        (item_unbias),
      .item_llr_scale     (item_llr_scale),
      .item_sinr          (item_sinr),
      .item_pivot         (item_pivot),
      .iter_item_valid    (1'b0),
      .iter_item_ready    (iter_item_ready),
      .iter_item_unbias   ({ITEM_PARAM_W{1'b0}}),
      .iter_item_llr_scale({ITEM_SCALE_W{1'b0}}),
      .iter_item_sinr     ({ITEM_SINR_W{1'b0}}),
      .iter_item_pivot    (1'b0),
      .llr_valid          (llr_valid),
      .llr_ready          (llr_ready),
      .llr_slot           (llr_slot),
      .llr_prb_index      (llr_prb_index),
      .llr_symbol_index   (llr_symbol_index),
      .llr_re             (llr_re),
      .llr_layer0         (llr_layer0),
      .llr_layers         (llr_layers),
      .llr_data           (llr_data),
      .llr_group_last     (llr_group_last),
      .llr_job_end        (llr_job_end),
      .sinr_valid         (sinr_valid),
      .sinr_ready         (sinr_ready),
      .sinr_slot          (sinr_slot),
      .sinr_block_index   (sinr_block_index),
      .sinr_data          (sinr_data)
  );

  // Jobs, items, group commands and expected words from the model's files
  reg     [ `VMD_DESC_W-1:0] desc_mem               [             0:MAX_JOBS-1];
  integer                    job_layers             [                      0:2];
  reg                        item_pivot_mem         [            0:MAX_ITEMS-1];
  reg     [ITEM_PARAM_W-1:0] item_unbias_mem        [            0:MAX_ITEMS-1];
  reg     [ITEM_SCALE_W-1:0] item_scale_mem         [            0:MAX_ITEMS-1];
  reg     [ ITEM_SINR_W-1:0] item_sinr_mem          [            0:MAX_ITEMS-1];
  reg     [             1:0] group_slot_mem         [           0:MAX_GROUPS-1];
  reg     [             8:0] group_prb_mem          [           0:MAX_GROUPS-1];
  reg     [             3:0] group_symbol_mem       [           0:MAX_GROUPS-1];
  reg                        group_first_mem        [           0:MAX_GROUPS-1];
  reg                        group_drop_mem         [           0:MAX_GROUPS-1];
  reg                        group_pivot_mem        [           0:MAX_GROUPS-1];
  reg                        group_end_mem          [           0:MAX_GROUPS-1];
  integer                    group_layers_mem       [           0:MAX_GROUPS-1];
  integer                    group_desc_mem         [           0:MAX_GROUPS-1];
  reg     [            31:0] group_est_mem          [0:MAX_GROUPS*RES*LAYERS-1];
  reg                        word_end_mem           [            0:MAX_WORDS-1];
  reg     [             1:0] word_slot_mem          [            0:MAX_WORDS-1];
  reg     [             8:0] word_prb_mem           [            0:MAX_WORDS-1];
  reg     [             3:0] word_symbol_mem        [            0:MAX_WORDS-1];
  reg     [             3:0] word_re_mem            [            0:MAX_WORDS-1];
  reg     [             3:0] word_layer0_mem        [            0:MAX_WORDS-1];
  reg     [             3:0] word_layers_mem        [            0:MAX_WORDS-1];
  reg                        word_last_mem          [            0:MAX_WORDS-1];
  reg     [           511:0] word_data_mem          [            0:MAX_WORDS-1];

  integer                    job_count = 0;
  integer                    item_count = 0;
  integer                    group_count = 0;
  integer                    word_count = 0;
  integer                    pivots_expected = 0;
  reg                        last_item_pivot = 1'b0;

  integer                    errors = 0;
  integer                    cycle = 0;
  integer                    stall_pct;
  integer                    port_max;
  reg                        full_beats;
  integer                    seed;

  always @(posedge clk) cycle <= cycle + 1;

  task fail_check(input string text);
    begin
      errors = errors + 1;
      if (errors <= REPORTED) $display("FAIL: cycle %0d: %0s", cycle, text);
    end
  endtask

  task load;
    input [8*1024-1:0] folder;
    integer fd;
    integer code;
    integer k;
    integer re;
    integer value;
    integer slot;
    integer layers;
    integer fields[0:5];
    reg [8*16-1:0] kind;
    reg [`VMD_DESC_W-1:0] desc;
    reg [31:0] word;
    begin
      fd = $fopen({folder, "/stimulus.txt"}, "r");
      if (fd == 0) begin
        $display("FAIL: cannot open %0s/stimulus.txt", folder);
        $finish;
      end
      code = $fscanf(fd, "%s", kind);
      while (code == 1) begin
        if (kind == "job") begin
          code = $fscanf(fd, "%d %d", slot, layers);
          desc = {`VMD_DESC_W{1'b0}};
          desc[`VMD_D_LAYERS] = layers[7:0];
          desc[`VMD_D_SYMBOL_MASK] = 14'h3FFF;
          desc[`VMD_D_PRB_COUNT] = 9'd3;
          for (k = 0; k < LAYERS; k = k + 1) begin
            code = $fscanf(fd, "%d", value);
            desc[`VMD_D_LAYER_MOD_LSB+4*k+:4] = value[3:0];
          end
          job_layers[slot] = layers;
          desc_mem[job_count] = desc;
          job_count = job_count + 1;
        end else if (kind == "item") begin
          code = $fscanf(fd, "%d", value);
          item_pivot_mem[item_count] = value[0];
          last_item_pivot = value[0];
          for (k = 0; k < LAYERS; k = k + 1) begin
            code = $fscanf(fd, "%d", value);
            item_unbias_mem[item_count][`VMD_UNBIAS_W*k+:`VMD_UNBIAS_W] = value;
          end
          for (k = 0; k < LAYERS; k = k + 1) begin
            code = $fscanf(fd, "%d", value);
            item_scale_mem[item_count][`VMD_LLRSCALE_W*k+:`VMD_LLRSCALE_W] = value;
          end
          // Read SINRs into 32 bits, because the largest is 2^32 - 1
          for (k = 0; k < LAYERS; k = k + 1) begin
            code = $fscanf(fd, "%d", word);
            item_sinr_mem[item_count][32*k+:32] = word;
          end
          item_count = item_count + 1;
        end else if (kind == "group") begin
          for (k = 0; k < 6; k = k + 1) code = $fscanf(fd, "%d", fields[k]);
          group_slot_mem[group_count]   = fields[0];
          group_prb_mem[group_count]    = fields[1];
          group_symbol_mem[group_count] = fields[2];
          group_first_mem[group_count]  = fields[3];
          group_drop_mem[group_count]   = fields[4];
          group_pivot_mem[group_count]  = fields[5];
          group_end_mem[group_count]    = 1'b0;
          group_layers_mem[group_count] = job_layers[fields[0]];
          group_desc_mem[group_count]   = job_count - 1;

          // Count a pivot for a group that opens an item of a flagged item or group
          if (fields[3] && (last_item_pivot || fields[5])) pivots_expected = pivots_expected + 1;
          for (re = 0; re < RES; re = re + 1) begin
            code = $fscanf(fd, "%s", kind);
            for (k = 0; k < LAYERS; k = k + 1) begin
              code = $fscanf(fd, "%h", word);
              group_est_mem[(group_count*RES+re)*LAYERS+k] = word;
            end
          end
          group_count = group_count + 1;
        end else if (kind == "end") begin
          code                        = $fscanf(fd, "%d", slot);
          group_slot_mem[group_count] = slot;
          group_end_mem[group_count]  = 1'b1;
          group_desc_mem[group_count] = job_count - 1;
          group_count                 = group_count + 1;
        end else begin
          $display("FAIL: unknown stimulus line %0s", kind);
          $finish;
        end
        code = $fscanf(fd, "%s", kind);
      end
      $fclose(fd);

      fd = $fopen({folder, "/expect.txt"}, "r");
      if (fd == 0) begin
        $display("FAIL: cannot open %0s/expect.txt", folder);
        $finish;
      end
      code = $fscanf(fd, "%s", kind);
      while (code == 1) begin
        if (kind == "end") begin
          code = $fscanf(fd, "%d", slot);
          word_end_mem[word_count] = 1'b1;
          word_slot_mem[word_count] = slot;
        end else begin
          for (k = 0; k < 6; k = k + 1) code = $fscanf(fd, "%d", fields[k]);
          code                        = $fscanf(fd, "%d", value);
          word_end_mem[word_count]    = 1'b0;
          word_slot_mem[word_count]   = fields[0];
          word_prb_mem[word_count]    = fields[1];
          word_symbol_mem[word_count] = fields[2];
          word_re_mem[word_count]     = fields[3];
          word_layer0_mem[word_count] = fields[4];
          word_layers_mem[word_count] = fields[5];
          word_last_mem[word_count]   = value[0];
          code                        = $fscanf(fd, "%h", word_data_mem[word_count]);
        end
        word_count = word_count + 1;
        code = $fscanf(fd, "%s", kind);
      end
      $fclose(fd);
      // Stop on a stimulus that the arrays cannot hold
      if (job_count > MAX_JOBS || item_count > MAX_ITEMS || group_count > MAX_GROUPS ||
          word_count > MAX_WORDS) begin
        $display("FAIL: the stimulus is larger than the testbench arrays");
        $finish;
      end
      $display("demapper: %0d group commands, %0d solver items, %0d expected words", group_count,
               item_count, word_count);
    end
  endtask

  function stall;
    input dummy;
    begin
      stall = ($urandom % 100) < stall_pct;
    end
  endfunction

  // Drive group commands, writing a job's descriptor into its slot with its first group
  integer next_group = 0;
  integer queue_head = 0;
  integer queue_tail = 0;
  integer est_queue[0:MAX_GROUPS-1];
  always @(posedge clk) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
    end else if (grp_valid && grp_ready) begin
      if (!group_end_mem[next_group]) begin
        est_queue[queue_tail] = next_group;
        queue_tail = queue_tail + 1;
      end
      next_group = next_group + 1;
      grp_valid <= 1'b0;
    end else if (!grp_valid && next_group < group_count && !stall(0)) begin
      job_desc[group_slot_mem[next_group]*`VMD_DESC_W+:`VMD_DESC_W] <=
          desc_mem[group_desc_mem[next_group]];
      grp_valid <= 1'b1;
      grp_slot <= group_slot_mem[next_group];
      grp_prb_index <= group_prb_mem[next_group];
      grp_symbol_index <= group_symbol_mem[next_group];
      grp_item_first <= group_first_mem[next_group];
      grp_drop <= group_drop_mem[next_group];
      grp_job_end <= group_end_mem[next_group];
      grp_pivot <= group_pivot_mem[next_group];
    end
  end

  // Send the estimates of reserved groups, a random number of ports per beat. Port 4c + l
  // carries layers equal to l mod 4, as the array's ports do.
  integer lane_sent   [0:3];
  integer beat_ports;
  integer port;
  integer port_lane;
  integer lane_layers;
  integer sent;
  integer est_group;
  reg     group_done;
  initial for (port_lane = 0; port_lane < 4; port_lane = port_lane + 1) lane_sent[port_lane] = 0;
  always @(posedge clk) begin
    est_valid <= 16'd0;
    est_last  <= 1'b0;
    if (rst_n && queue_head < queue_tail && !stall(0)) begin
      est_group  = est_queue[queue_head];
      beat_ports = full_beats ? port_max : 1 + $urandom % port_max;
      for (port = 0; port < 16; port = port + 1) begin
        port_lane   = port % 4;
        lane_layers = (group_layers_mem[est_group] - port_lane + 3) / 4;
        sent        = lane_sent[port_lane];
        if (port < beat_ports && sent < RES * lane_layers) begin
          est_valid[port] <= 1'b1;
          est_re[4*port+:4] <= sent / lane_layers;
          est_layer[4*port+:4] <= port_lane + 4 * (sent % lane_layers);
          est_data[32*port+:32] <= group_est_mem[(est_group*RES+sent/lane_layers)*LAYERS+
                                                 port_lane+4*(sent%lane_layers)];
          lane_sent[port_lane] = sent + 1;
        end
      end
      group_done = 1'b1;
      for (port_lane = 0; port_lane < 4; port_lane = port_lane + 1) begin
        if (lane_sent[port_lane] < RES * ((group_layers_mem[est_group] - port_lane + 3) / 4)) begin
          group_done = 1'b0;
        end
      end
      if (group_done) begin
        est_last <= 1'b1;
        for (port_lane = 0; port_lane < 4; port_lane = port_lane + 1) lane_sent[port_lane] = 0;
        queue_head = queue_head + 1;
      end
    end
  end

  // Offer item parameters in order
  integer next_item = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else if (item_valid && item_ready) begin
      item_valid <= 1'b0;
      next_item = next_item + 1;
    end else if (!item_valid && next_item < item_count && !stall(0)) begin
      item_valid     <= 1'b1;
      item_pivot     <= item_pivot_mem[next_item];
      item_unbias    <= item_unbias_mem[next_item];
      item_llr_scale <= item_scale_mem[next_item];
      item_sinr      <= item_sinr_mem[next_item];
    end
  end

  // Take SINR records, whose values the report unit's own testbench checks
  integer sinr_records = 0;
  reg     sinr_go;
  always @(posedge clk) sinr_go <= ($urandom % 100) >= stall_pct;
  assign sinr_ready = rst_n && sinr_go;
  always @(posedge clk) if (rst_n && sinr_valid && sinr_ready) sinr_records = sinr_records + 1;

  // Count the pivot reports
  integer pivots_seen = 0;
  always @(posedge clk) if (rst_n && pivot_valid === 1'b1) pivots_seen = pivots_seen + 1;

  // Compare every LLR word with the model, unknown bits included
  integer next_word = 0;
  integer words_checked = 0;
  reg     llr_go;
  always @(posedge clk) llr_go <= !stall(0);
  assign llr_ready = rst_n && llr_go;
  always @(posedge clk) begin
    if (rst_n && llr_valid && llr_ready) begin
      if (next_word >= word_count) begin
        fail_check("extra LLR word");
      end else if (llr_job_end !== word_end_mem[next_word] ||
                   llr_slot !== word_slot_mem[next_word]) begin
        fail_check($sformatf(
                   "word %0d: job end %b slot %0d, expected %b %0d",
                   next_word,
                   llr_job_end,
                   llr_slot,
                   word_end_mem[next_word],
                   word_slot_mem[next_word]
                   ));
      end else if (!word_end_mem[next_word] &&
                   (llr_prb_index !== word_prb_mem[next_word] ||
                    llr_symbol_index !== word_symbol_mem[next_word] ||
                    llr_re !== word_re_mem[next_word] ||
                    llr_layer0 !== word_layer0_mem[next_word] ||
                    llr_layers !== word_layers_mem[next_word] ||
                    llr_group_last !== word_last_mem[next_word])) begin
        fail_check($sformatf(
                   "word %0d: prb %0d sym %0d re %0d layer0 %0d layers %0d last %b",
                   next_word,
                   llr_prb_index,
                   llr_symbol_index,
                   llr_re,
                   llr_layer0,
                   llr_layers,
                   llr_group_last
                   ));
      end else if (!word_end_mem[next_word] && llr_data !== word_data_mem[next_word]) begin
        fail_check($sformatf(
                   "word %0d: LLRs %h, expected %h", next_word, llr_data, word_data_mem[next_word]
                   ));
      end else begin
        words_checked = words_checked + 1;
      end
      next_word = next_word + 1;
    end
  end

  // Report progress and stop on a stall of the output
  integer last_progress;
  integer last_word;
  reg [8*1024-1:0] folder;
  initial begin
    if (!$value$plusargs("vectors=%s", folder)) folder = ".";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 30;
    if (!$value$plusargs("ports=%d", port_max)) port_max = 16;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    full_beats = $test$plusargs("full_beats");
    seed = $urandom(seed);
    load(folder);
    job_desc = {`VMD_SLOTS * `VMD_DESC_W{1'b0}};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    last_progress = cycle;
    last_word = 0;
    while (next_word < word_count && cycle - last_progress < WATCHDOG) begin
      @(posedge clk);
      if (next_word != last_word) begin
        if (next_word / 500 != last_word / 500) begin
          $display("demapper: %0d of %0d words at cycle %0d", next_word, word_count, cycle);
        end
        last_word = next_word;
        last_progress = cycle;
      end
    end
    if (next_word < word_count) begin
      fail_check($sformatf("watchdog: %0d of %0d words", next_word, word_count));
    end
    if (pivots_seen != pivots_expected) begin
      fail_check($sformatf("%0d pivot reports, expected %0d", pivots_seen, pivots_expected));
    end
    if (next_item != item_count) begin
      fail_check($sformatf("items taken %0d of %0d", next_item, item_count));
    end
    repeat (50) @(posedge clk);
    if (dem_quiet !== 1'b1) fail_check("demapper not quiet at the end");
    $display(
        "demapper: %0d words checked, %0d pivots and %0d SINR records in %0d cycles, %0d%% stalls",
        words_checked, pivots_seen, sinr_records, cycle, stall_pct);
    if (errors == 0) $display("PASS: demapper against the model, %0d words", words_checked);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
