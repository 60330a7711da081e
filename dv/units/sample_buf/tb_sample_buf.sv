// Sample buffer unit testbench

module tb_sample_buf;

  import vmd_tb_pkg::*;

  localparam int DEPTH = 1024;
  localparam int LATENCY = 2;
  localparam int WATCHDOG = 1_000_000;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         flush = 1'b0;
  logic                         data_beat_valid = 1'b0;
  logic [                511:0] data_beat_data;
  logic                         data_beat_err;
  logic                         sb_rd_en = 1'b0;
  logic [                511:0] sb_rd_data;
  logic                         sb_rd_err;
  logic [$clog2(DEPTH + 1)-1:0] sb_count;

  always #1 clk = ~clk;

  vmd_sample_buf #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .data_beat_valid(data_beat_valid),
      .data_beat_data (data_beat_data),
      .data_beat_err  (data_beat_err),
      .sb_rd_en       (sb_rd_en),
      .sb_rd_data     (sb_rd_data),
      .sb_rd_err      (sb_rd_err),
      .sb_count       (sb_count)
  );

  random_source             rng;
  int                       seed;
  longint                   cycle = 0;
  int                       errors = 0;
  int                       held = 0;
  int                       count_model = 0;
  int                       pushes = 0;
  int                       pops = 0;
  int                       checked = 0;
  int                       max_held = 0;
  int                       push_percent = 100;
  int                       pop_percent = 100;
  logic         [    512:0] model              [        $];
  // Pops decided at an edge show sb_rd_en in the next cycle and data LATENCY cycles later
  logic         [    512:0] in_flight          [LATENCY+1];
  logic         [LATENCY:0] pop_pipe = '0;
  longint                   serial = 0;
  int                       deferred = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("FAIL: cycle %0d: %s", cycle, message);
  endfunction

  // Beat contents: a serial number spread over the beat with a random tail
  function automatic logic [512:0] make_beat();
    logic [512:0] beat;
    for (int word = 0; word < 16; word++) beat[32*word+:32] = rng.next();
    beat[63:0] = serial;
    beat[512]  = rng.chance(10);
    serial++;
    return beat;
  endfunction

  // Drive pushes and pops; the model decides both from its own count
  always @(posedge clk) begin
    logic [512:0] beat;
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cycle);
      $finish;
    end

    if (u_dut.g_bank[0].defer || u_dut.g_bank[1].defer) deferred++;

    // Check the data popped LATENCY cycles ago
    if (rst_n && pop_pipe[LATENCY]) begin
      checked++;
      if ({sb_rd_err, sb_rd_data} !== in_flight[LATENCY])
        fail($sformatf("popped beat %0d, expected %0d", sb_rd_data[63:0], in_flight[LATENCY][63:0]
             ));
    end
    for (int stage = LATENCY; stage > 0; stage--) in_flight[stage] = in_flight[stage-1];
    pop_pipe = {pop_pipe[LATENCY-1:0], 1'b0};

    // Check the count against the beats written and popped so far
    if (!rst_n || flush) begin
      count_model = 0;
    end else begin
      if (sb_count !== count_model) fail($sformatf("count %0d, model %0d", sb_count, count_model));
      count_model += int'(data_beat_valid) - int'(sb_rd_en);
    end

    if (!rst_n || flush) begin
      data_beat_valid <= 1'b0;
      sb_rd_en <= 1'b0;
    end else begin
      // Pop against the count before this edge's push
      if (held > 0 && rng.chance(pop_percent)) begin
        sb_rd_en <= 1'b1;
        in_flight[0] = model.pop_front();
        pop_pipe[0]  = 1'b1;
        held--;
        pops++;
      end else begin
        sb_rd_en <= 1'b0;
      end
      if (held < DEPTH && rng.chance(push_percent)) begin
        beat = make_beat();
        data_beat_valid <= 1'b1;
        {data_beat_err, data_beat_data} <= beat;
        model.push_back(beat);
        held++;
        pushes++;
      end else begin
        data_beat_valid <= 1'b0;
        data_beat_data  <= {rng.next(), rng.next()};
      end
      if (held > max_held) max_held = held;
    end
  end

  task automatic run_phase(string name, int cycles, int push, int pop);
    push_percent = push;
    pop_percent  = pop;
    repeat (cycles) @(posedge clk);
    $display("%s: %0d pushes, %0d pops, %0d checked, most held %0d", name, pushes, pops, checked,
             max_held);
  endtask

  task automatic flush_buffer();
    push_percent = 0;
    pop_percent  = 0;
    @(posedge clk);
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    model.delete();
    held = 0;
    pops -= $countones(pop_pipe);
    pop_pipe = '0;
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    $display("sample buffer test, seed %0d", seed);
    push_percent = 0;
    pop_percent  = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Full rate both ways from every fill level parity
    run_phase("fill to 37", 37, 100, 0);
    run_phase("full rate, odd fill", 4000, 100, 100);
    run_phase("one more", 1, 100, 0);
    run_phase("full rate, even fill", 4000, 100, 100);
    run_phase("fill to full", 1200, 100, 0);
    run_phase("push and pop at full", 3000, 100, 100);
    run_phase("drain", 1200, 0, 100);

    // Random patterns, with flushes between them
    for (int round = 0; round < 8; round++) begin
      run_phase($sformatf("random %0d", round), 6000, rng.range(20, 100), rng.range(20, 100));
      if (round % 2 == 1) flush_buffer();
    end
    run_phase("final drain", 1200, 0, 100);

    if (pops != checked) fail($sformatf("%0d pops, %0d checked", pops, checked));
    $display("writes deferred behind a read of the same bank: %0d", deferred);
    if (deferred == 0) fail("no write was ever deferred");
    if (errors == 0) $display("PASS: sample buffer, %0d beats checked", checked);
    else $display("FAIL: sample buffer with %0d errors", errors);
    $finish;
  end

endmodule
