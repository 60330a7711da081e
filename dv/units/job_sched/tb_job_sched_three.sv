// Job scheduler testbench for three jobs in flight per context

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_job_sched_three;

  localparam int C = `TB_CONTEXTS;
  localparam int SLOTS = `VMD_SLOTS;
  localparam int DESC_W = `VMD_DESC_W;
  localparam logic [31:0] TAG_BASE = 32'h3A00_0000;

  // Model timing, in cycles
  localparam int DESC_LATENCY = 6;
  localparam int LOOK_DELAY = 6;
  localparam int BURST_GAP = 4;
  localparam int RESP_LATENCY = 6;
  localparam int CLOSE_DELAY = 3;
  localparam int CPL_LATENCY = 3;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  string  scenario;
  int     seed;
  int     errors;
  longint cycle;

  logic clk;
  logic rst_n;

  // Register side of the scheduler
  logic [C-1:0] ctrl_enable, ctrl_abort;
  logic [C*64-1:0] desc_base, cpl_base;
  logic [C*4-1:0] desc_size, cpl_size;
  logic [C*16-1:0] desc_prod, desc_cons, cpl_prod, cpl_cons;
  logic [C*9-1:0] slice_prbs;
  logic [C*4-1:0] weight;
  logic [C-1:0] sched_idle, sched_busy, desc_cons_inc, cpl_event_valid, abort_done, fatal_valid;
  logic [31:0] cpl_event_tag, cpl_event_pivot_blocks;
  logic [7:0] cpl_event_status, cpl_event_detail;
  logic [C*2-1:0] fatal_cause;
  logic [C*16-1:0] fatal_index;

  // Scheduler environment
  logic desc_req_valid, desc_req_ready;
  logic [63:0] desc_req_addr;
  logic [15:0] desc_req_len;
  logic [1:0] desc_req_slot;
  logic desc_beat_valid, desc_beat_last;
  logic [1:0] desc_beat_slot;
  logic [511:0] desc_beat_data;
  logic rd_err_valid;
  logic [1:0] rd_err_slot, rd_err_stream, rd_err_resp;
  logic [63:0] rd_err_addr;
  logic [SLOTS*DESC_W-1:0] job_desc;
  logic [SLOTS*`VMD_SLICE_W-1:0] job_slice;
  logic job_start_valid, job_start_ready;
  logic [1:0] job_start_slot;
  logic [SLOTS-1:0] job_fail, job_cancel;
  logic seq_lookahead, fetch_hint;
  logic [1:0] fetch_hint_slot;
  logic wr_job_done_valid, wr_job_done_err;
  logic [1:0] wr_job_done_slot, wr_job_err_resp;
  logic [63:0] wr_job_err_addr;
  logic [31:0] wr_job_llr_bytes;
  logic wr_resp_valid, wr_resp_err;
  logic [1:0] wr_resp_slot, wr_resp_code;
  logic [63:0] wr_resp_addr;
  logic [SLOTS*32-1:0] wr_llr_bytes;
  logic cpl_valid, cpl_ready;
  logic [63:0] cpl_addr;
  logic [511:0] cpl_data;
  logic cpl_done_valid;
  logic abort, abort_flush_next, rd_quiet, seq_quiet, wr_quiet, flush;

  vmd_job_sched #(
      .FEATURES(5'b11111),
      .CONTEXTS(C)
  ) u_sched (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctrl_enable           (ctrl_enable),
      .ctrl_abort            (ctrl_abort),
      .desc_base             (desc_base),
      .desc_size             (desc_size),
      .desc_prod             (desc_prod),
      .desc_cons             (desc_cons),
      .cpl_base              (cpl_base),
      .cpl_size              (cpl_size),
      .cpl_prod              (cpl_prod),
      .cpl_cons              (cpl_cons),
      .slice_prbs            (slice_prbs),
      .weight                (weight),
      .sched_idle            (sched_idle),
      .sched_busy            (sched_busy),
      .desc_cons_inc         (desc_cons_inc),
      .cpl_event_valid       (cpl_event_valid),
      .cpl_event_tag         (cpl_event_tag),
      .cpl_event_status      (cpl_event_status),
      .cpl_event_detail      (cpl_event_detail),
      .cpl_event_pivot_blocks(cpl_event_pivot_blocks),
      .abort_done            (abort_done),
      .fatal_valid           (fatal_valid),
      .fatal_cause           (fatal_cause),
      .fatal_index           (fatal_index),
      .desc_req_valid        (desc_req_valid),
      .desc_req_ready        (desc_req_ready),
      .desc_req_addr         (desc_req_addr),
      .desc_req_len          (desc_req_len),
      .desc_req_slot         (desc_req_slot),
      .desc_beat_valid       (desc_beat_valid),
      .desc_beat_data        (desc_beat_data),
      .desc_beat_last        (desc_beat_last),
      .desc_beat_err         (1'b0),
      .desc_beat_slot        (desc_beat_slot),
      .rd_err_valid          (rd_err_valid),
      .rd_err_slot           (rd_err_slot),
      .rd_err_stream         (rd_err_stream),
      .rd_err_resp           (rd_err_resp),
      .rd_err_addr           (rd_err_addr),
      .job_desc              (job_desc),
      .job_slice             (job_slice),
      .job_start_valid       (job_start_valid),
      .job_start_ready       (job_start_ready),
      .job_start_slot        (job_start_slot),
      .job_fail              (job_fail),
      .job_cancel            (job_cancel),
      .seq_lookahead         (seq_lookahead),
      .fetch_hint            (fetch_hint),
      .fetch_hint_slot       (fetch_hint_slot),
      .pivot_valid           (1'b0),
      .pivot_slot            (2'd0),
      .wr_job_done_valid     (wr_job_done_valid),
      .wr_job_done_slot      (wr_job_done_slot),
      .wr_job_done_err       (wr_job_done_err),
      .wr_job_err_resp       (wr_job_err_resp),
      .wr_job_err_addr       (wr_job_err_addr),
      .wr_job_llr_bytes      (wr_job_llr_bytes),
      .wr_resp_valid         (wr_resp_valid),
      .wr_resp_slot          (wr_resp_slot),
      .wr_resp_err           (wr_resp_err),
      .wr_resp_code          (wr_resp_code),
      .wr_resp_addr          (wr_resp_addr),
      .wr_llr_bytes          (wr_llr_bytes),
      .cpl_valid             (cpl_valid),
      .cpl_ready             (cpl_ready),
      .cpl_addr              (cpl_addr),
      .cpl_data              (cpl_data),
      .cpl_done_valid        (cpl_done_valid),
      .cpl_done_err          (1'b0),
      .abort                 (abort),
      .abort_flush_next      (abort_flush_next),
      .rd_quiet              (rd_quiet),
      .seq_quiet             (seq_quiet),
      .array_quiet           (seq_quiet),
      .solver_quiet          (seq_quiet),
      .iter_quiet            (seq_quiet),
      .dem_quiet             (seq_quiet),
      .wr_quiet              (wr_quiet),
      .flush                 (flush)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  task automatic fail(input string message);
    $display("FAIL: cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "FAIL: too many errors");
  endtask

  function automatic logic [63:0] desc_base_of(int c);
    return 64'h0000_0012_0000_0000 + 64'(c) * 64'h0100_0000;
  endfunction

  function automatic logic [63:0] cpl_base_of(int c);
    return 64'h0000_0045_0000_0000 + 64'(c) * 64'h0100_0000;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [DESC_W-1:0] desc;
    int     ctx;
    int     ring_index;
    // plan
    int     hint_delay;       // dispatch to fetch hint
    int     compute_len;      // hint to the load of the last write burst
    int     bursts;
    bit     hold_hint;
    bit     hold_compute;     // the last burst waits for the test
    bit     hold_done;        // the end report waits for the test
    bit     hold_beats;       // the descriptor's beats wait for the test or the drain
    int     done_delay;       // cycles from the close to the end report, at least
    int     read_error_at;    // cycles from the hint to a sample read error
    int     write_error_first;  // first PRB of the slice whose response fails
    int     write_error_burst;  // that response, -1 for none
    bit     hold_fail_close;  // a failed slice stays open for the test
    // what happened
    int     fetches;
    bit     counted;
    bit     cut;
    int     dispatches;
    bit     hinted;
    bit     closed;
    bit     ended;            // its last slice, or a failed slice, has ended
    int     next_first;       // first PRB of the next slice to be dispatched
    bit     replayed;
    bit     aborted;          // ended by the flush of its context's abort
    int     records;
    int     status_seen;
    longint llr_seen;
    longint cycles_seen;
    longint req_cycle;
    longint hint_cycle;
    longint close_cycle;
    longint load_cycle;       // first load of the last write burst
    longint done_cycle;       // the last end report
    longint resp_cycle;
    bit     wrote;
    longint bytes;            // answered OKAY in the run that counts
    bit     failed;
    int     err_status;
    logic [3:0] err_detail;
    logic [63:0] err_addr;
  } job_t;

  job_t jobs[$];
  int ring_job[C][int];
  int sw_prod[C];
  int desc_log2[C];
  int cpl_log2[C];
  int fetch_expect[C];
  int in_flight[C];           // fetch requests whose record is not answered
  int max_in_flight[C];
  int record_queue[C][$];     // counted jobs in ring order
  int desc_incs[C];
  int cpl_events[C];
  int counted_jobs[C];
  int record_writes[C];
  bit abort_written[C];       // an abort of the context since it was last enabled
  bit abort_flushed[C];       // that abort's flush has come
  int aborts_completed[C];

  function automatic logic [DESC_W-1:0] make_desc(input int serial);
    logic [DESC_W-1:0] d;
    int count;
    for (int w = 0; w < DESC_W / 32; w++) d[32*w+:32] = $urandom;
    count = $urandom_range(1, 4);
    d[`VMD_D_TAG] = TAG_BASE + serial;
    d[`VMD_D_MODE] = 0;
    d[`VMD_D_ITERS] = 1;
    d[`VMD_D_WHITEN] = 0;
    d[`VMD_D_BLOCK] = 0;
    d[`VMD_D_TIME_MODE] = 0;
    d[`VMD_D_EST_COUNT] = 1;
    d[`VMD_D_ANTENNAS] = 64;
    d[`VMD_D_LAYERS] = 1;
    d[`VMD_D_PRB_START] = 0;
    d[`VMD_D_PRB_COUNT] = count;
    d[`VMD_D_SYMBOL_MASK] = 14'h0001;
    for (int s = 0; s < 14; s++) d[`VMD_D_SYMBOL_CFG_LSB+16*s+:16] = 0;
    for (int l = 0; l < 16; l++) begin
      d[`VMD_D_LAYER_UE_LSB+4*l+:4] = 0;
      d[`VMD_D_LAYER_MOD_LSB+4*l+:4] = 2;
    end
    d[`VMD_D_SYMBOL_STRIDE] = count * 12 * 64 * 4;
    return d;
  endfunction

  // Add a job to a context's plan and return its number
  function automatic int add_job(input int c);
    job_t j;
    j = '{default: 0};
    j.desc = make_desc(jobs.size());
    j.ctx = c;
    j.ring_index = -1;
    j.hint_delay = 20 + $urandom_range(0, 4);
    j.compute_len = 30 + $urandom_range(0, 4);
    j.bursts = 3;
    j.status_seen = -1;
    j.read_error_at = 1 << 20;
    j.write_error_burst = -1;
    jobs.push_back(j);
    return jobs.size() - 1;
  endfunction

  function automatic int job_of_slot(int slot);
    return int'(job_desc[DESC_W*slot+:32] - TAG_BASE);
  endfunction

  function automatic int free_entries(int c);
    int size;
    size = 1 << cpl_log2[c];
    return (int'(cpl_cons[16*c+:16]) - int'(cpl_prod[16*c+:16]) - 1 + size) % size;
  endfunction

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= '0;
      ctrl_abort  <= '0;
      desc_cons   <= '0;
      cpl_prod    <= '0;
    end else begin
      if ($countones(cpl_event_valid) > 1) fail("two record events in one cycle");
      for (int c = 0; c < C; c++) begin
        if (desc_cons_inc[c]) begin
          desc_cons[16*c+:16] <= 16'((desc_cons[16*c+:16] + 1) % (1 << desc_log2[c]));
          desc_incs[c]++;
          if (desc_incs[c] > counted_jobs[c])
            fail($sformatf("context %0d DESC_CONS advanced past its %0d returned descriptors", c,
                           counted_jobs[c]));
        end
        if (cpl_event_valid[c]) begin
          cpl_prod[16*c+:16] <= 16'((cpl_prod[16*c+:16] + 1) % (1 << cpl_log2[c]));
          cpl_events[c]++;
          if (cpl_events[c] > record_writes[c])
            fail($sformatf("context %0d CPL_PROD advanced without a record response", c));
        end
        if (abort_done[c]) begin
          if (!ctrl_abort[c]) fail($sformatf("context %0d abort done without an abort", c));
          ctrl_enable[c] <= 1'b0;
          ctrl_abort[c]  <= 1'b0;
          aborts_completed[c]++;
        end
        if (fatal_valid[c]) begin
          fail($sformatf("context %0d halted", c));
          ctrl_enable[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor read port
  // ---------------------------------------------------------------------------

  int fetch_queue[$];
  int beat_index;
  longint beat_at;
  bit req_open;
  longint req_start;
  bit desc_stall;
  bit hold_lookahead;
  bit desc_issued;            // a fetch in flight at the drain was issued on the bus
  int rd_quiet_delay;         // cycles from the drain's last descriptor beat to rd_quiet
  longint rd_quiet_at;
  wire others_quiet = seq_quiet && wr_quiet;
  longint drain_beat_cycle;   // last descriptor beat in the drain

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready  <= 1'b0;
      desc_beat_valid <= 1'b0;
      desc_beat_last  <= 1'b0;
      rd_quiet        <= 1'b0;
      fetch_queue.delete();
      beat_index = 0;
      req_open = 0;
      rd_quiet_at = 0;
    end else begin
      desc_beat_valid <= 1'b0;
      desc_beat_last  <= 1'b0;

      // The flush cuts off a fetch whose beats have not come
      if (flush) begin
        foreach (fetch_queue[i]) begin
          jobs[fetch_queue[i]].cut = 1;
          in_flight[jobs[fetch_queue[i]].ctx]--;
          $display("cycle %0d: flush cuts off the fetch of job %0d", cycle, fetch_queue[i]);
        end
        fetch_queue.delete();
        beat_index = 0;
      end

      if (desc_req_valid && !req_open) begin
        req_open = 1;
        req_start = cycle;
      end
      if ((desc_req_valid && desc_req_ready) || flush) req_open = 0;
      if (desc_req_valid && desc_req_ready && !flush) begin
        int c, index, n;
        c = int'(desc_req_slot);
        index = int'((desc_req_addr - desc_base_of(c)) >> 9);
        if (c >= C || desc_req_addr[8:0] != 0 || desc_req_len != 512)
          fail($sformatf("descriptor request %h len %0d slot %0d", desc_req_addr, desc_req_len, c));
        else if (index != fetch_expect[c])
          fail($sformatf("context %0d fetched ring index %0d, expected %0d", c, index, fetch_expect[c]));
        else if (!ring_job[c].exists(index))
          fail($sformatf("context %0d fetched empty entry %0d", c, index));
        else begin
          n = ring_job[c][index];
          in_flight[c]++;
          if (in_flight[c] > max_in_flight[c]) max_in_flight[c] = in_flight[c];
          if (in_flight[c] > 3) fail($sformatf("context %0d has %0d jobs in flight", c, in_flight[c]));
          if (in_flight[c] > free_entries(c))
            fail($sformatf("context %0d fetched job %0d with %0d jobs in flight and %0d free entries",
                           c, n, in_flight[c], free_entries(c)));
          if (abort_written[c]) fail($sformatf("context %0d fetched job %0d during its abort", c, n));
          jobs[n].fetches++;
          jobs[n].cut = 0;
          jobs[n].req_cycle = req_start;
          fetch_queue.push_back(n);
          if (fetch_queue.size() == 1) beat_at = cycle + DESC_LATENCY;
          $display("cycle %0d: context %0d fetches job %0d (index %0d), %0d in flight", req_start, c,
                   n, index, in_flight[c]);
        end
      end
      desc_req_ready <= !desc_stall && !abort;

      // Beats in order, eight per descriptor; under abort only a fetch issued before the drain
      // returns, after every other unit is quiet
      if (fetch_queue.size() > 0 && cycle >= beat_at && !flush) begin
        int n;
        bit go;
        n = fetch_queue[0];
        go = abort ? (desc_issued && others_quiet) : !jobs[n].hold_beats;
        if (go) begin
          desc_beat_valid <= 1'b1;
          desc_beat_data  <= jobs[n].desc[512*beat_index+:512];
          desc_beat_last  <= beat_index == 7;
          desc_beat_slot  <= 2'(jobs[n].ctx);
          if (beat_index == 7) begin
            int c;
            c = jobs[n].ctx;
            beat_index = 0;
            jobs[n].counted = 1;
            counted_jobs[c]++;
            record_queue[c].push_back(n);
            fetch_expect[c] = (fetch_expect[c] + 1) % (1 << desc_log2[c]);
            void'(fetch_queue.pop_front());
            if (fetch_queue.size() > 0) beat_at = cycle + DESC_LATENCY;
            if (abort) begin
              rd_quiet_at = cycle + 1 + rd_quiet_delay;
              drain_beat_cycle = cycle + 1;
            end
            if (abort) $display("cycle %0d: job %0d descriptor returned during the drain", cycle, n);
            else $display("cycle %0d: job %0d descriptor returned", cycle, n);
          end else beat_index++;
        end
      end

      // Quiet once the other units are, and a fetch issued before the drain has returned
      if (!abort) rd_quiet_at = 0;
      rd_quiet <= abort && others_quiet && (fetch_queue.size() == 0 || !desc_issued) && cycle >= rd_quiet_at;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer and write engine
  // ---------------------------------------------------------------------------

  typedef struct {
    int     job;
    int     slot;
    int     ctx;
    int     first;
    int     prbs;
    bit     last;
    longint bytes;            // answered OKAY
    longint look_at;
    longint hint_at;
    longint last_at;          // load of the last write burst
    longint last_load;
    int     issued;
    int     answered;
    longint answer_at;        // response of the oldest unanswered burst
    longint last_resp;
    bit     hinted;
    bit     closed;
    bit     failed;           // a read or write error: no further burst
    longint fail_at;
    longint close_at;
    bit     write_failed;
    logic [1:0] err_resp;
    logic [63:0] err_addr;
  } slice_t;

  slice_t slices[$];
  int flushes;
  int replays;
  int abort_trigger_job;      // job whose last burst load times an abort
  int abort_trigger_ctx;
  int abort_trigger_offset;
  longint abort_trigger_at;
  longint abort_write_cycle[C];

  function automatic int bytes_of(int n, int burst);
    return 64 * (n + 1) + burst;
  endfunction

  function automatic longint burst_time(slice_t s, int burst);
    if (burst == jobs[s.job].bursts - 1) return s.last_at;
    return s.hint_at + 2 + BURST_GAP * burst;
  endfunction

  function automatic int computing();
    int count;
    count = 0;
    foreach (slices[i]) if (!slices[i].closed) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_start_ready   <= 1'b0;
      seq_lookahead     <= 1'b1;
      fetch_hint        <= 1'b0;
      wr_job_done_valid <= 1'b0;
      wr_job_done_err   <= 1'b0;
      wr_resp_valid     <= 1'b0;
      wr_resp_err       <= 1'b0;
      wr_llr_bytes      <= '0;
      rd_err_valid      <= 1'b0;
      slices.delete();
    end else begin
      bit look, hint_given, resp_given, older_open;
      fetch_hint        <= 1'b0;
      wr_job_done_valid <= 1'b0;
      wr_job_done_err   <= 1'b0;
      wr_resp_valid     <= 1'b0;
      wr_resp_err       <= 1'b0;
      rd_err_valid      <= 1'b0;

      // Flush: slices of aborting contexts end, the others run again
      if (flush) begin
        flushes++;
        if (drain_beat_cycle != 0)
          $display("cycle %0d: flush, %0d cycles after the last descriptor beat", cycle, cycle - drain_beat_cycle);
        else $display("cycle %0d: flush", cycle);
        drain_beat_cycle = 0;
        foreach (slices[i]) begin
          int n;
          n = slices[i].job;
          if (int'(wr_llr_bytes[32*slices[i].slot+:32]) != slices[i].bytes)
            fail($sformatf("model: slice of job %0d counts %0d bytes, slot %0d", n, slices[i].bytes,
                           wr_llr_bytes[32*slices[i].slot+:32]));
          if (ctrl_abort[slices[i].ctx]) begin
            jobs[n].aborted = 1;
          end else if (jobs[n].failed) begin
            // A slice of a failed job ends, and its bytes answered OKAY count
            jobs[n].ended = 1;
            $display("cycle %0d: failed job %0d ends in entry %0d at the flush", cycle, n, slices[i].slot);
          end else begin
            // The slice runs again and only its last run's bytes count, but CYCLES keeps every response
            jobs[n].replayed = 1;
            jobs[n].bytes -= slices[i].bytes;
            jobs[n].hinted = 0;
            if (slices[i].first < jobs[n].next_first) jobs[n].next_first = slices[i].first;
            replays++;
          end
        end
        for (int c = 0; c < C; c++) if (ctrl_abort[c]) abort_flushed[c] = 1;
        slices.delete();
        wr_llr_bytes <= '0;
      end

      // Accept a slice
      if (job_start_valid && job_start_ready && !flush) begin
        slice_t s;
        int n;
        n = job_of_slot(job_start_slot);
        if (n < 0 || n >= jobs.size() || !jobs[n].counted) fail($sformatf("dispatch of unknown job in entry %0d", job_start_slot));
        else begin
          int count, length, prbs;
          // One-PRB blocks, so a slice is SLICE_PRBS long
          count = int'(jobs[n].desc[`VMD_D_PRB_COUNT]);
          length = int'(slice_prbs[9*jobs[n].ctx+:9]);
          if (length == 0) length = count;
          prbs = (count - jobs[n].next_first < length) ? count - jobs[n].next_first : length;
          if (job_desc[DESC_W*job_start_slot+:DESC_W] != jobs[n].desc) fail($sformatf("job %0d descriptor differs", n));
          if (jobs[n].next_first >= count) fail($sformatf("job %0d dispatched twice", n));
          else if (job_slice[`VMD_SLICE_W*job_start_slot+:`VMD_SLICE_W] != {9'(prbs), 9'(jobs[n].next_first)})
            fail($sformatf("job %0d slice fields %h", n, job_slice[`VMD_SLICE_W*job_start_slot+:`VMD_SLICE_W]));
          if (jobs[n].records > 0) fail($sformatf("job %0d dispatched after its record", n));
          if (abort_flushed[jobs[n].ctx]) fail($sformatf("job %0d dispatched after its context's abort flush", n));
          if (jobs[n].ended) fail($sformatf("job %0d dispatched after it ended", n));
          jobs[n].dispatches++;
          s = '{default: 0};
          s.job = n;
          s.slot = job_start_slot;
          s.ctx = jobs[n].ctx;
          s.first = jobs[n].next_first;
          s.prbs = prbs;
          s.last = s.first + prbs == count;
          jobs[n].next_first = s.first + prbs;
          s.look_at = cycle + LOOK_DELAY;
          s.hint_at = cycle + jobs[n].hint_delay;
          s.last_at = s.hint_at + jobs[n].compute_len;
          s.answer_at = NEVER;
          slices.push_back(s);
          if (abort_trigger_job == n) abort_trigger_at = s.last_at + abort_trigger_offset - 1;
          $display("cycle %0d: job %0d dispatched in entry %0d, PRBs %0d to %0d", cycle, n, job_start_slot,
                   s.first, s.first + prbs - 1);
        end
      end
      job_start_ready <= computing() < 2 && !abort && !flush;

      look = 1;
      foreach (slices[i]) if (cycle < slices[i].look_at) look = 0;
      seq_lookahead <= look && !(job_start_valid && job_start_ready) && !hold_lookahead;

      // Hints, burst loads and closes stop under abort
      hint_given = 0;
      resp_given = 0;
      older_open = 0;
      foreach (slices[i]) begin
        int n;
        n = slices[i].job;
        if (!abort && !flush) begin
          if (!slices[i].hinted && !hint_given && cycle >= slices[i].hint_at && !jobs[n].hold_hint) begin
            fetch_hint      <= 1'b1;
            fetch_hint_slot <= 2'(slices[i].slot);
            slices[i].hinted = 1;
            jobs[n].hinted = 1;
            jobs[n].hint_cycle = cycle + 1;
            hint_given = 1;
          end
          // A sample read error stops the slice's reads and its further bursts
          if (slices[i].hinted && !slices[i].failed &&
              cycle >= jobs[n].hint_cycle + jobs[n].read_error_at) begin
            logic [1:0] resp;
            logic [63:0] addr;
            resp = 2'($urandom_range(2, 3));
            addr = {$urandom, $urandom};
            rd_err_valid  <= 1'b1;
            rd_err_slot   <= 2'(slices[i].slot);
            rd_err_stream <= 2'd2;
            rd_err_resp   <= resp;
            rd_err_addr   <= addr;
            jobs[n].failed = 1;
            jobs[n].err_status = `VMD_ST_READ_ERROR;
            jobs[n].err_detail = {2'd2, resp};
            jobs[n].err_addr = {addr[63:6], 6'd0};
            slices[i].failed = 1;
            slices[i].fail_at = cycle;
            $display("cycle %0d: sample read error of job %0d", cycle + 1, n);
          end
          // Bursts follow pick order, so a slice loads only behind closed ones
          if (slices[i].hinted && slices[i].issued < jobs[n].bursts && !older_open && !slices[i].failed &&
              cycle >= burst_time(slices[i], slices[i].issued) &&
              !(slices[i].issued == jobs[n].bursts - 1 && jobs[n].hold_compute)) begin
            if (slices[i].issued == slices[i].answered) slices[i].answer_at = cycle + RESP_LATENCY;
            slices[i].issued++;
            if (slices[i].issued == jobs[n].bursts) begin
              slices[i].last_load = cycle;
              if (jobs[n].load_cycle == 0) jobs[n].load_cycle = cycle;
            end
          end
          // The end marker is queued a few cycles after the last burst's load, never under abort
          // Its end marker follows the dropped groups through the demapper
          if (slices[i].failed && !slices[i].closed && slices[i].issued < jobs[n].bursts &&
              cycle >= slices[i].fail_at + 12 && !jobs[n].hold_fail_close) begin
            slices[i].last_load = cycle;
            slices[i].closed = 1;
            slices[i].close_at = cycle;
            jobs[n].closed = 1;
            jobs[n].close_cycle = cycle;
          end
          if (!slices[i].closed && slices[i].issued == jobs[n].bursts &&
              cycle >= slices[i].last_load + CLOSE_DELAY) begin
            slices[i].closed = 1;
            slices[i].close_at = cycle;
            jobs[n].closed = 1;
            jobs[n].close_cycle = cycle;
          end
        end
        if (!slices[i].closed) older_open = 1;
        // Issued bursts are answered, also during the drain
        if (!flush && !resp_given && slices[i].answered < slices[i].issued && cycle >= slices[i].answer_at) begin
          int b;
          b = bytes_of(n, slices[i].answered);
          wr_resp_valid <= 1'b1;
          wr_resp_slot  <= 2'(slices[i].slot);
          if (slices[i].first == jobs[n].write_error_first && slices[i].answered == jobs[n].write_error_burst) begin
            // A failing response stops the slice's further bursts, as the write engine drops them
            logic [1:0] code;
            logic [63:0] addr;
            code = 2'($urandom_range(2, 3));
            addr = {$urandom, $urandom};
            wr_resp_err  <= 1'b1;
            wr_resp_code <= code;
            wr_resp_addr <= addr;
            if (!jobs[n].failed) begin
              jobs[n].failed = 1;
              jobs[n].err_status = `VMD_ST_WRITE_ERROR;
              jobs[n].err_detail = {2'd3, code};
              jobs[n].err_addr = addr;
            end
            if (!slices[i].failed) begin
              slices[i].failed = 1;
              slices[i].fail_at = cycle;
            end
            slices[i].write_failed = 1;
            slices[i].err_resp = code;
            slices[i].err_addr = addr;
            $display("cycle %0d: write error response of job %0d", cycle + 1, n);
          end else begin
            wr_llr_bytes[32*slices[i].slot+:32] <= wr_llr_bytes[32*slices[i].slot+:32] + 32'(b);
            jobs[n].bytes += b;
            slices[i].bytes += b;
          end
          jobs[n].wrote = 1;
          jobs[n].resp_cycle = cycle + 1;
          slices[i].answered++;
          slices[i].last_resp = cycle;
          slices[i].answer_at = slices[i].answered < slices[i].issued ?
              burst_time(slices[i], slices[i].answered) + RESP_LATENCY : NEVER;
          if (slices[i].answer_at <= cycle) slices[i].answer_at = cycle + 1;
          resp_given = 1;
        end
      end

      // End reports follow dispatch order, once the slice is closed and its responses are in
      if (!flush && slices.size() > 0) begin
        slice_t s;
        int n;
        s = slices[0];
        n = s.job;
        if (s.closed && s.answered == s.issued && cycle > s.last_resp && !jobs[n].hold_done &&
            cycle >= s.close_at + jobs[n].done_delay &&
            !(resp_given && s.answered == jobs[n].bursts && s.last_resp == cycle)) begin
          wr_job_done_valid <= 1'b1;
          wr_job_done_slot  <= 2'(s.slot);
          wr_job_done_err   <= s.write_failed;
          wr_job_err_resp   <= s.write_failed ? s.err_resp : 2'd0;
          wr_job_err_addr   <= s.write_failed ? s.err_addr : 64'd0;
          wr_job_llr_bytes  <= wr_llr_bytes[32*s.slot+:32];
          wr_llr_bytes[32*s.slot+:32] <= '0;
          if (s.last || s.failed) jobs[n].ended = 1;
          jobs[n].done_cycle = cycle + 1;
          $display("cycle %0d: job %0d ends in entry %0d", cycle + 1, n, s.slot);
          void'(slices.pop_front());
        end
      end
    end
  end

  // An abort timed from a slice's last burst load
  always @(posedge clk) begin
    if (rst_n && abort_trigger_job >= 0 && cycle == abort_trigger_at) begin
      ctrl_abort[abort_trigger_ctx] <= 1'b1;
      abort_written[abort_trigger_ctx] = 1;
      abort_write_cycle[abort_trigger_ctx] = cycle + 1;
      abort_trigger_job = -1;
      $display("cycle %0d: abort of context %0d written", cycle + 1, abort_trigger_ctx);
    end
  end

  // Quiet flags under a drain; the descriptor port is last
  always @(posedge clk) begin
    if (!rst_n || !abort) begin
      seq_quiet <= 1'b0;
      wr_quiet  <= 1'b0;
    end else begin
      bit wr_done;
      wr_done = 1;
      foreach (slices[i]) if (slices[i].answered < slices[i].issued || slices[i].closed) wr_done = 0;
      seq_quiet <= 1'b1;
      wr_quiet  <= wr_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion records
  // ---------------------------------------------------------------------------

  bit cpl_pending;
  int pending_ctx;
  longint cpl_resp_at;
  bit hold_cpl_resp;
  longint last_cpl_resp[C];
  longint cpl_issue_cycle;
  bit cpl_valid_prev;

  always @(posedge clk) begin
    if (!rst_n) cpl_valid_prev <= 1'b0;
    else begin
      if (cpl_valid && !cpl_valid_prev) cpl_issue_cycle = cycle;
      cpl_valid_prev <= cpl_valid && !cpl_ready;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready      <= 1'b0;
      cpl_done_valid <= 1'b0;
      cpl_pending = 0;
    end else begin
      cpl_done_valid <= 1'b0;
      cpl_ready <= 1'b1;
      if (cpl_valid && cpl_ready) begin
        int c, n, exp_status;
        longint exp_llr, exp_cycles;
        c = -1;
        for (int k = 0; k < C; k++)
          if (cpl_addr >= cpl_base_of(k) && cpl_addr < cpl_base_of(k) + 64 * (1 << cpl_log2[k])) c = k;
        if (cpl_pending) fail("second record before the response");
        if (c < 0) fail($sformatf("record at %h outside every ring", cpl_addr));
        else if (record_queue[c].size() == 0) fail($sformatf("context %0d record with no job counted", c));
        else begin
          n = record_queue[c].pop_front();
          if (cpl_addr != cpl_base_of(c) + 64 * cpl_prod[16*c+:16])
            fail($sformatf("context %0d record at %h, CPL_PROD %0d", c, cpl_addr, cpl_prod[16*c+:16]));
          if (cpl_data[`VMD_C_TAG] != TAG_BASE + n)
            fail($sformatf("context %0d record tag %h, expected job %0d", c, cpl_data[`VMD_C_TAG], n));
          // Own status once its slice ended, else ABORTED by its context's abort
          if (jobs[n].failed) exp_status = jobs[n].err_status;
          else if (jobs[n].ended) exp_status = `VMD_ST_OK;
          else if (abort_written[c]) exp_status = `VMD_ST_ABORTED;
          else begin
            exp_status = -1;
            fail($sformatf("record of job %0d before its slice ended", n));
          end
          exp_llr = jobs[n].bytes;
          jobs[n].records++;
          jobs[n].status_seen = int'(cpl_data[`VMD_C_STATUS]);
          jobs[n].llr_seen = longint'(cpl_data[`VMD_C_LLR_BYTES]);
          if (jobs[n].failed && !jobs[n].ended) fail($sformatf("record of failed job %0d before its slice ended", n));
          if (int'(cpl_data[`VMD_C_STATUS]) != exp_status ||
              cpl_data[`VMD_C_DETAIL] != (jobs[n].failed ? 8'(jobs[n].err_detail) : 8'd0) ||
              cpl_data[`VMD_C_ERROR_ADDR] != (jobs[n].failed ? jobs[n].err_addr : 64'd0))
            fail($sformatf("job %0d status %0d detail %0d, expected %0d", n, cpl_data[`VMD_C_STATUS],
                           cpl_data[`VMD_C_DETAIL], exp_status));
          if (cpl_data[`VMD_C_DESC_INDEX] != jobs[n].ring_index)
            fail($sformatf("job %0d ring index %0d, expected %0d", n, cpl_data[`VMD_C_DESC_INDEX],
                           jobs[n].ring_index));
          if (cpl_data[`VMD_C_LLR_BYTES] != 32'(exp_llr))
            fail($sformatf("job %0d LLR bytes %0d, expected %0d", n, cpl_data[`VMD_C_LLR_BYTES], exp_llr));
          if (cpl_data[`VMD_C_PIVOT_BLOCKS] != 0 || cpl_data[`VMD_C_FLAGS] != 0)
            fail($sformatf("job %0d pivots %0d", n, cpl_data[`VMD_C_PIVOT_BLOCKS]));
          // CYCLES ends at the last data write response, or at the record of a job without one
          begin
            longint delta;
            exp_cycles = (jobs[n].wrote ? jobs[n].resp_cycle : cpl_valid_prev ? cpl_issue_cycle : cycle) -
                jobs[n].req_cycle;
            delta = longint'(cpl_data[`VMD_C_CYCLES]) - exp_cycles;
            if (delta < -1 || delta > 1)
              fail($sformatf("job %0d CYCLES %0d, expected %0d", n, cpl_data[`VMD_C_CYCLES], exp_cycles));
            jobs[n].cycles_seen = longint'(cpl_data[`VMD_C_CYCLES]);
          end
          $display("cycle %0d: record of job %0d at entry %0d, status %0d, LLR bytes %0d", cycle, n,
                   cpl_prod[16*c+:16], cpl_data[`VMD_C_STATUS], cpl_data[`VMD_C_LLR_BYTES]);
          pending_ctx = c;
        end
        cpl_pending = 1;
        cpl_resp_at = cycle + CPL_LATENCY;
      end else if (cpl_pending && cycle >= cpl_resp_at && !hold_cpl_resp) begin
        cpl_done_valid <= 1'b1;
        cpl_pending = 0;
        in_flight[pending_ctx]--;
        record_writes[pending_ctx]++;
        last_cpl_resp[pending_ctx] = cycle + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------

  task automatic clear_model();
    jobs.delete();
    for (int c = 0; c < C; c++) begin
      ring_job[c].delete();
      record_queue[c].delete();
      sw_prod[c] = 0;
      fetch_expect[c] = 0;
      in_flight[c] = 0;
      max_in_flight[c] = 0;
      desc_incs[c] = 0;
      cpl_events[c] = 0;
      counted_jobs[c] = 0;
      record_writes[c] = 0;
      abort_written[c] = 0;
      abort_flushed[c] = 0;
      aborts_completed[c] = 0;
      last_cpl_resp[c] = 0;
      abort_write_cycle[c] = 0;
    end
    desc_stall = 0;
    hold_lookahead = 0;
    drain_beat_cycle = 0;
    desc_issued = 1;
    rd_quiet_delay = 0;
    hold_cpl_resp = 0;
    abort_trigger_job = -1;
    flushes = 0;
    replays = 0;
  endtask

  // Outputs that must stay low through reset and in the cycle it is released
  task automatic check_reset_outputs(input string when);
    if (desc_req_valid || job_start_valid || cpl_valid || flush || abort || desc_cons_inc != 0 ||
        cpl_event_valid != 0 || abort_done != 0 || fatal_valid != 0 || job_fail != 0 || job_cancel != 0)
      fail($sformatf("request high %s", when));
  endtask

  // Reset, then program every context with its rings and enable the given ones
  task automatic start_run(input logic [C-1:0] enable, input int cpl_size_0);
    int length;
    length = $urandom_range(8, 20);
    rst_n <= 1'b0;
    @(posedge clk);
    repeat (length) begin
      @(posedge clk);
      check_reset_outputs("during reset");
    end
    clear_model();
    rst_n <= 1'b1;
    @(posedge clk);
    check_reset_outputs("in the release cycle");
    @(posedge clk);
    if (sched_idle != '1 || sched_busy != '0)
      fail($sformatf("idle %b busy %b after reset", sched_idle, sched_busy));
    for (int c = 0; c < C; c++) begin
      desc_base[64*c+:64] <= desc_base_of(c);
      cpl_base[64*c+:64] <= cpl_base_of(c);
      desc_prod[16*c+:16] <= '0;
      cpl_cons[16*c+:16] <= '0;
      slice_prbs[9*c+:9] <= '0;
      weight[4*c+:4] <= 4'd1;
    end
    for (int c = 0; c < C; c++) begin
      desc_log2[c] = 4;
      cpl_log2[c] = (c == 0) ? cpl_size_0 : 4;
      desc_size[4*c+:4] <= 4'(desc_log2[c]);
      cpl_size[4*c+:4] <= 4'(cpl_log2[c]);
    end
    @(posedge clk);
    ctrl_enable <= enable;
  endtask

  // Post jobs of one context in order
  task automatic post_one(input int c, input int n);
    jobs[n].ring_index = sw_prod[c];
    ring_job[c][sw_prod[c]] = n;
    sw_prod[c] = (sw_prod[c] + 1) % (1 << desc_log2[c]);
    desc_prod[16*c+:16] <= 16'(sw_prod[c]);
  endtask

  task automatic post(input int c, input int list[$]);
    foreach (list[i]) post_one(c, list[i]);
  endtask

  task automatic write_abort(input int c);
    ctrl_abort[c] <= 1'b1;
    abort_written[c] = 1;
    abort_write_cycle[c] = cycle + 1;
    $display("cycle %0d: abort of context %0d written", cycle + 1, c);
  endtask

  task automatic enable_again(input int c);
    abort_written[c] = 0;
    abort_flushed[c] = 0;
    ctrl_enable[c] <= 1'b1;
  endtask

  // Wait for a job event; a time-out fails with the given text
  typedef enum int {
    EV_FETCH,
    EV_COUNT,
    EV_DISPATCH,
    EV_HINT,
    EV_CLOSE,
    EV_END,
    EV_END_REPORT,
    EV_RECORD
  } event_t;

  function automatic bit reached(int n, event_t e);
    case (e)
      EV_FETCH: return jobs[n].fetches > 0;
      EV_COUNT: return jobs[n].counted;
      EV_DISPATCH: return jobs[n].dispatches > 0;
      EV_HINT: return jobs[n].hinted;
      EV_CLOSE: return jobs[n].closed;
      EV_END: return jobs[n].ended;
      EV_END_REPORT: return jobs[n].done_cycle != 0;
      default: return jobs[n].records > 0;
    endcase
  endfunction

  task automatic wait_for(input int n, input event_t e, input int limit, input string what, output bit ok);
    longint start;
    start = cycle;
    while (!reached(n, e) && cycle - start < limit) @(posedge clk);
    ok = reached(n, e);
    if (!ok) fail($sformatf("%s: not seen within %0d cycles", what, limit));
  endtask

  task automatic wait_abort_done(input int c, input int done_before);
    longint start;
    start = cycle;
    while (aborts_completed[c] == done_before && cycle - start < 5000) @(posedge clk);
    if (aborts_completed[c] == done_before) fail($sformatf("abort of context %0d not done", c));
    @(posedge clk);
  endtask

  task automatic wait_records(input int c, input int count, input int limit);
    longint start;
    start = cycle;
    while ((record_writes[c] < count || cpl_pending) && cycle - start < limit) @(posedge clk);
    repeat (4) @(posedge clk);
    if (record_writes[c] != count)
      fail($sformatf("context %0d wrote %0d records, expected %0d", c, record_writes[c], count));
  endtask

  // Register values and counts against the jobs that the context counted
  task automatic check_counts(input int c, input int counted, input int records, input string when);
    int dsize, csize;
    dsize = 1 << desc_log2[c];
    csize = 1 << cpl_log2[c];
    if (desc_incs[c] != counted || int'(desc_cons[16*c+:16]) != counted % dsize)
      fail($sformatf("%s: context %0d DESC_CONS %0d after %0d increments, expected %0d", when, c,
                     desc_cons[16*c+:16], desc_incs[c], counted));
    if (cpl_events[c] != records || int'(cpl_prod[16*c+:16]) != records % csize)
      fail($sformatf("%s: context %0d CPL_PROD %0d after %0d events, expected %0d", when, c,
                     cpl_prod[16*c+:16], cpl_events[c], records));
  endtask

  task automatic expect_record(input int n, input int status, input string when);
    if (jobs[n].records != 1)
      fail($sformatf("%s: job %0d has %0d records, expected one", when, n, jobs[n].records));
    else if (jobs[n].status_seen != status)
      fail($sformatf("%s: job %0d completed with status %0d, expected %0d", when, n,
                     jobs[n].status_seen, status));
  endtask

  function automatic bit idle_now();
    return sched_idle == '1 && sched_busy == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // Three short jobs of one context in flight, then a fetch held by three busy records
  task automatic run_overlap(input int c);
    int j[$];
    bit ok;
    longint released;
    start_run(1 << c, 4);
    $display("-- three jobs in flight in context %0d", c);
    for (int i = 0; i < 6; i++) j.push_back(add_job(c));
    jobs[j[0]].hold_done = 1;
    post(c, j);

    // Job 2 is fetched while job 0 waits in write-back and job 1 computes
    wait_for(j[2], EV_FETCH, 2000, "job 2 fetched while job 0 waits in write-back", ok);
    if (ok) begin
      if (!jobs[j[0]].closed || jobs[j[0]].ended) fail("job 0 not in write-back at job 2's fetch");
      if (jobs[j[1]].dispatches != 1 || jobs[j[1]].closed) fail("job 1 not computing at job 2's fetch");
      if (jobs[j[0]].records + jobs[j[1]].records != 0) fail("a record written before job 2's fetch");
      // The gate opens at job 1's hint and the third record is free, so the fetch follows the hint
      $display("job 2 fetched %0d cycles after job 1's hint, three jobs in flight",
               jobs[j[2]].req_cycle - jobs[j[1]].hint_cycle);
      if (jobs[j[2]].req_cycle - jobs[j[1]].hint_cycle > 16) fail("job 2 fetched more than 16 cycles after job 1's hint");
    end
    wait_for(j[2], EV_COUNT, 200, "job 2 descriptor", ok);
    repeat (3) @(posedge clk);
    check_counts(c, 3, 0, "three jobs counted");

    // With three records busy, job 3 is fetched after record 0's response
    hold_cpl_resp = 1;
    jobs[j[0]].hold_done = 0;
    wait_for(j[0], EV_RECORD, 500, "record of job 0", ok);
    wait_for(j[2], EV_HINT, 2000, "hint of job 2", ok);
    repeat (40) @(posedge clk);
    if (jobs[j[3]].fetches != 0) fail("job 3 fetched with three records busy");
    hold_cpl_resp = 0;
    wait_for(j[3], EV_FETCH, 200, "job 3 fetched after record 0's response", ok);
    if (ok) begin
      released = last_cpl_resp[c];
      $display("job 3 fetch request %0d cycles after record 0's response", jobs[j[3]].req_cycle - released);
      if (jobs[j[3]].req_cycle <= released || jobs[j[3]].req_cycle > released + 16)
        fail($sformatf("job 3 fetched at cycle %0d, record 0 answered at %0d", jobs[j[3]].req_cycle,
                       released));
    end

    // The rest in order
    wait_records(c, 6, 5000);
    check_counts(c, 6, 6, "end of run");
    foreach (j[i]) expect_record(j[i], `VMD_ST_OK, "end of run");
  endtask

  // Both contexts with three jobs in flight at once, each job's end report held back
  task automatic run_both();
    int j[C][$];
    start_run('1, 4);
    $display("-- three jobs in flight in every context");
    for (int i = 0; i < 9; i++)
      for (int c = 0; c < C; c++) begin
        int n;
        n = add_job(c);
        jobs[n].done_delay = 150 + $urandom_range(0, 100);
        j[c].push_back(n);
      end
    for (int c = 0; c < C; c++) post(c, j[c]);
    for (int c = 0; c < C; c++) wait_records(c, 9, 20000);
    for (int c = 0; c < C; c++) begin
      check_counts(c, 9, 9, "end of run");
      foreach (j[c][i]) expect_record(j[c][i], `VMD_ST_OK, "end of run");
      $display("context %0d: at most %0d jobs in flight", c, max_in_flight[c]);
    end
    // The pick order decides which context reaches three, so the run needs one of them to
    if (max_in_flight.max() != '{3}) fail("no context had three jobs in flight beside the other's jobs");
  endtask

  // Row 51: four short jobs against a completion ring of SIZE 2 that software empties late
  task automatic run_ring();
    int j[$];
    bit ok;
    longint start, written;
    start_run(1, 2);
    for (int i = 0; i < 4; i++) j.push_back(add_job(0));
    jobs[j[0]].hold_done = 1;
    post(0, j);
    wait_for(j[2], EV_FETCH, 2000, "job 2 fetched against one unreserved entry", ok);
    jobs[j[0]].hold_done = 0;

    // Records 0 to 2 fill the ring, and job 3 waits for CPL_CONS
    start = cycle;
    while (int'(cpl_events[0]) < 3 && cycle - start < 3000) begin
      @(posedge clk);
      if (cpl_events[0] >= 1 && jobs[j[3]].fetches != 0) begin
        fail("job 3 fetched before CPL_CONS was written");
        break;
      end
    end
    repeat (50) @(posedge clk);
    check_counts(0, 3, 3, "ring full");
    if (jobs[j[3]].fetches != 0) fail("job 3 fetched into a full ring");
    cpl_cons[15:0] <= 16'(cpl_events[0] % 4);
    written = cycle + 1;
    wait_for(j[3], EV_FETCH, 200, "job 3 fetched after the CPL_CONS write", ok);
    if (ok) $display("job 3 fetch request %0d cycles after the CPL_CONS write", jobs[j[3]].req_cycle - written);
    wait_records(0, 4, 3000);
    check_counts(0, 4, 4, "end of run");
    foreach (j[i]) expect_record(j[i], `VMD_ST_OK, "end of run");
  endtask

  // Row 53: abort with a drain while the third job's descriptor is in flight. Its read
  // returns at the end of the drain, rd_quiet_delay cycles ahead of the flush, or the
  // flush cuts it off. In the interface chapter's example the third job already waits in
  // its store
  task automatic run_abort_fetch(input bit issued, input int late, input bit other, input bit stored);
    int j[$];
    int other_job;
    bit ok;
    other_job = -1;
    start_run(other ? 2'b11 : 2'b01, 4);
    rd_quiet_delay = late;
    desc_issued = issued;
    if (stored) $display("-- abort with job 2 waiting in its store");
    else if (issued) $display("-- abort with job 2's descriptor returning in the drain, rd_quiet %0d cycles after it", late);
    else $display("-- abort with job 2's fetch cut off by the flush");
    if (other) $display("   context 1 has a job in write-back");
    if (other) begin
      other_job = add_job(1);
      jobs[other_job].hold_done = 1;
      post_one(1, other_job);
      wait_for(other_job, EV_CLOSE, 2000, "context 1 job closed", ok);
    end
    for (int i = 0; i < 4; i++) j.push_back(add_job(0));
    jobs[j[0]].hold_done = 1;
    jobs[j[1]].hold_compute = 1;
    jobs[j[1]].bursts = 4;
    jobs[j[2]].hold_beats = !stored;
    for (int i = 0; i < 3; i++) post_one(0, j[i]);
    if (stored) begin
      wait_for(j[1], EV_DISPATCH, 2000, "job 1 dispatched", ok);
      hold_lookahead = 1;
      wait_for(j[2], EV_COUNT, 2000, "job 2 counted while job 0 waits in write-back and job 1 computes", ok);
      if (!ok) return;
      repeat (12) @(posedge clk);
    end else begin
      wait_for(j[2], EV_FETCH, 2000, "job 2 fetched while job 0 waits in write-back and job 1 computes", ok);
      if (!ok) return;
      repeat (4) @(posedge clk);
    end
    write_abort(0);
    jobs[j[0]].hold_done = 0;
    if (other) jobs[other_job].hold_done = 0;
    wait_abort_done(0, 0);
    hold_lookahead = 0;
    if (flushes != 1) fail($sformatf("%0d flushes, expected one drain", flushes));
    repeat (10) @(posedge clk);
    expect_record(j[0], `VMD_ST_OK, "after abort");
    expect_record(j[1], `VMD_ST_ABORTED, "after abort");
    if (issued) begin
      expect_record(j[2], `VMD_ST_ABORTED, "after abort");
      if (jobs[j[2]].llr_seen != 0) fail("job 2 aborted with LLR bytes");
      check_counts(0, 3, 3, "after abort");
    end else begin
      if (jobs[j[2]].records != 0 || !jobs[j[2]].cut) fail("cut-off job 2 has a record");
      check_counts(0, 2, 2, "after abort");
    end
    if (jobs[j[1]].llr_seen == 0) fail("job 1 aborted without the bytes answered before the flush");
    if (other) expect_record(other_job, `VMD_ST_OK, "after abort");
    if (!idle_now()) fail("not idle after the abort");

    // Enabled again, the context goes on at DESC_CONS and job 2 runs only if it was cut off
    jobs[j[2]].hold_beats = 0;
    enable_again(0);
    post_one(0, j[3]);
    wait_records(0, 4, 3000);
    expect_record(j[3], `VMD_ST_OK, "after enable");
    if (issued) begin
      if (jobs[j[2]].dispatches != 0 || jobs[j[2]].fetches != 1) fail("aborted job 2 fetched or run again");
      expect_record(j[2], `VMD_ST_ABORTED, "after enable");
    end else begin
      expect_record(j[2], `VMD_ST_OK, "after enable");
      if (jobs[j[2]].fetches != 2 || jobs[j[2]].dispatches != 1) fail("cut-off job 2 not fetched again once");
    end
    check_counts(0, 4, 4, "after enable");
  endtask

  // Row 56: abort written from one cycle before a slice's last burst load to past its close.
  // The slice belongs to the aborted context, or to the other one while the aborted context
  // computes
  task automatic run_abort_window(input int offset, input bit target_other);
    int target, busy, next;
    bit ok, closed_before;
    longint nominal_close;
    start_run(target_other ? 2'b11 : 2'b01, 4);
    $display("-- abort written %0d cycles from the last burst load of a job of context %0d", offset,
             target_other);
    busy = -1;
    next = -1;
    abort_trigger_job = jobs.size();
    abort_trigger_ctx = 0;
    abort_trigger_offset = offset;
    abort_trigger_at = NEVER;
    if (target_other) begin
      // The target is older, so its bursts are not held behind the computing job
      target = add_job(1);
      jobs[target].compute_len = 90;
      busy = add_job(0);
      jobs[busy].hold_compute = 1;
      post_one(1, target);
      wait_for(target, EV_HINT, 2000, "context 1 job computing", ok);
      post_one(0, busy);
    end else begin
      target = add_job(0);
      next = add_job(0);
      jobs[next].hold_beats = 1;
      post_one(0, target);
      post_one(0, next);
    end
    wait_for(target, EV_DISPATCH, 2000, "target job dispatched", ok);
    if (!ok) return;
    while (!abort_written[0] && cycle < 5000) @(posedge clk);
    if (target_other && jobs[busy].dispatches == 0) fail("context 0 job not computing at the abort");
    wait_abort_done(0, 0);
    nominal_close = jobs[target].load_cycle != 0 ? jobs[target].load_cycle + CLOSE_DELAY : NEVER;
    closed_before = jobs[target].close_cycle != 0 && jobs[target].close_cycle < abort_write_cycle[0] + 100;
    $display("abort written in cycle %0d, last burst loaded in cycle %0d, end queued in cycle %0d",
             abort_write_cycle[0], jobs[target].load_cycle, closed_before ? jobs[target].close_cycle : -1);
    // Written in or after the closing cycle, the drain starts later and the slice is complete
    if (abort_write_cycle[0] >= nominal_close && !closed_before)
      fail("slice not closed although the abort came in or after its closing cycle");
    if (target_other) begin
      wait_records(1, 1, 3000);
      expect_record(target, `VMD_ST_OK, "other context");
      if (closed_before == jobs[target].replayed)
        fail($sformatf("other context's slice %s", closed_before ? "run again after it closed" :
                       "not run again although it was not closed"));
      expect_record(busy, `VMD_ST_ABORTED, "aborted context");
    end else begin
      repeat (10) @(posedge clk);
      expect_record(target, closed_before ? `VMD_ST_OK : `VMD_ST_ABORTED, "aborted context");
      if (jobs[next].fetches != 0) begin
        expect_record(next, `VMD_ST_ABORTED, "aborted context");
        if (jobs[next].dispatches != 0) fail("job after the target run after the abort");
      end
    end
  endtask

  // Row 52: a read error fails one job of three in flight. The job in write-back and the job
  // in the store keep their own status, so the store of count 2 survives an error of count 0 or 1
  task automatic run_read_error(input int failing);
    int j[$];
    bit ok;
    start_run(1, 4);
    $display("-- sample read error in job %0d of three in flight", failing);
    for (int i = 0; i < 4; i++) j.push_back(add_job(0));
    if (failing == 1) begin
      // Job 0 in write-back, job 1 fails while job 2's descriptor arrives
      jobs[j[0]].hold_done = 1;
      jobs[j[1]].read_error_at = 12;
      post(0, j);
      wait_for(j[1], EV_CLOSE, 2000, "failed job 1 closed", ok);
      if (jobs[j[2]].fetches == 0) fail("job 2 not fetched at the error of job 1");
      jobs[j[0]].hold_done = 0;
    end else begin
      // Job 0 fails while job 1 computes and job 2 waits in its store for a pick
      jobs[j[0]].hold_compute = 1;
      post(0, j);
      wait_for(j[1], EV_DISPATCH, 2000, "job 1 dispatched", ok);
      hold_lookahead = 1;
      wait_for(j[2], EV_COUNT, 2000, "job 2 counted", ok);
      repeat (12) @(posedge clk);
      if (jobs[j[2]].dispatches != 0) fail("job 2 left its store before the error");
      jobs[j[0]].read_error_at = 0;
      repeat (20) @(posedge clk);
      hold_lookahead = 0;
    end
    wait_records(0, 4, 5000);
    for (int i = 0; i < 4; i++) expect_record(j[i], i == failing ? `VMD_ST_READ_ERROR : `VMD_ST_OK, "end of run");
    check_counts(0, 4, 4, "end of run");
  endtask

  // A failed slice that has written data, with its end report held long after its last response
  task automatic run_fail_late(input bit write);
    int j[$];
    start_run(1, 4);
    $display("-- %s error after a data write, end report 300 cycles after the close",
             write ? "write" : "sample read");
    for (int i = 0; i < 2; i++) j.push_back(add_job(0));
    if (write) begin
      jobs[j[0]].write_error_first = 0;
      jobs[j[0]].write_error_burst = 1;
    end else begin
      jobs[j[0]].read_error_at = 10;
    end
    jobs[j[0]].done_delay = 300;
    post(0, j);
    wait_records(0, 2, 5000);
    expect_record(j[0], write ? `VMD_ST_WRITE_ERROR : `VMD_ST_READ_ERROR, "end of run");
    expect_record(j[1], `VMD_ST_OK, "end of run");
    check_counts(0, 2, 2, "end of run");
    $display("job %0d: last response %0d, end report %0d, CYCLES %0d from the request at %0d", j[0],
             jobs[j[0]].resp_cycle, jobs[j[0]].done_cycle, jobs[j[0]].cycles_seen, jobs[j[0]].req_cycle);
    if (!jobs[j[0]].wrote || jobs[j[0]].done_cycle - jobs[j[0]].resp_cycle < 200)
      fail("failed job's end report not 200 cycles after its last response");
  endtask

  // A failed slice ended by the flush of another context's abort, after an OK slice of its job.
  // The failing response is the job's last, and no end report follows it
  task automatic run_fail_flush();
    int a, b;
    bit ok;
    longint start, first_end;
    start_run(2'b11, 4);
    $display("-- write error in the second of two slices, flushed by context 1's abort");
    slice_prbs[8:0] <= 9'd1;
    a = add_job(0);
    jobs[a].desc[`VMD_D_PRB_COUNT] = 2;
    jobs[a].desc[`VMD_D_SYMBOL_STRIDE] = 2 * 12 * 64 * 4;
    jobs[a].write_error_first = 1;
    jobs[a].write_error_burst = 1;
    jobs[a].hold_fail_close = 1;
    b = add_job(1);
    jobs[b].hold_compute = 1;
    post_one(0, a);

    // Hold the second slice's hint until 50 cycles after the first slice's end report, and hold
    // its last burst, so that the failing response is the job's last
    wait_for(a, EV_HINT, 2000, "first slice's hint", ok);
    if (!ok) return;
    jobs[a].hold_hint = 1;
    wait_for(a, EV_END_REPORT, 2000, "first slice's end report", ok);
    if (!ok) return;
    first_end = jobs[a].done_cycle;
    jobs[a].hold_compute = 1;
    repeat (50) @(posedge clk);
    jobs[a].hold_hint = 0;
    start = cycle;
    while (!jobs[a].failed && cycle - start < 2000) @(posedge clk);
    if (!jobs[a].failed) begin
      fail("job of context 0 did not fail");
      return;
    end
    if (jobs[a].done_cycle == 0 || jobs[a].done_cycle >= jobs[a].resp_cycle)
      fail("first slice not ended before the failing response");
    post_one(1, b);
    wait_for(b, EV_DISPATCH, 2000, "context 1 job computing", ok);
    if (!ok) return;
    repeat (4) @(posedge clk);
    write_abort(1);
    wait_abort_done(1, 0);
    wait_records(0, 1, 2000);
    wait_records(1, 1, 2000);
    if (flushes != 1) fail($sformatf("%0d flushes, expected one drain", flushes));
    if (jobs[a].replayed) fail("slice of the failed job run again");
    if (jobs[a].done_cycle != first_end) fail("failed slice ended by an end report, not by the flush");
    expect_record(a, `VMD_ST_WRITE_ERROR, "after the flush");
    expect_record(b, `VMD_ST_ABORTED, "after the flush");
    $display("job %0d: first slice ended %0d, failing response %0d, CYCLES %0d from the request at %0d", a,
             jobs[a].done_cycle, jobs[a].resp_cycle, jobs[a].cycles_seen, jobs[a].req_cycle);
  endtask

  // Row 58: reset with nonzero counts, then normal jobs on the programmed context
  task automatic run_reset(input int point);
    int j[$];
    int k[$];
    bit ok;
    start_run(1, (point == 0) ? 2 : 4);
    $display("-- reset point %0d", point);
    for (int i = 0; i < 6; i++) j.push_back(add_job(0));
    case (point)
      0: begin
        // Case 51 with DESC_CONS 3, CPL_PROD 1 and record 1's write in flight
        jobs[j[0]].hold_done = 1;
        for (int i = 0; i < 4; i++) post_one(0, j[i]);
        wait_for(j[2], EV_FETCH, 2000, "job 2 fetched", ok);
        wait_for(j[2], EV_COUNT, 200, "job 2 counted", ok);
        jobs[j[0]].hold_done = 0;
        wait_for(j[0], EV_RECORD, 1000, "record of job 0", ok);
        while (record_writes[0] < 1 || cpl_pending) @(posedge clk);
        hold_cpl_resp = 1;
        wait_for(j[1], EV_RECORD, 1000, "record of job 1 issued", ok);
        repeat (2) @(posedge clk);
        check_counts(0, 3, 1, "before reset");
      end
      1: begin
        // Counts past one wrap, job 4 fetched and its beats held
        jobs[j[4]].hold_beats = 1;
        post(0, j);
        wait_for(j[4], EV_FETCH, 3000, "job 4 fetched", ok);
        wait_for(j[3], EV_RECORD, 3000, "record of job 3", ok);
        repeat (3) @(posedge clk);
      end
      2: begin
        // Two records written, job 2 computing and job 3 counted
        jobs[j[2]].hold_compute = 1;
        post(0, j);
        wait_for(j[3], EV_COUNT, 3000, "job 3 counted", ok);
        wait_for(j[1], EV_RECORD, 3000, "record of job 1", ok);
        repeat (5) @(posedge clk);
      end
      default: begin
        // In the drain of an abort with three jobs in flight
        jobs[j[0]].hold_done = 1;
        jobs[j[1]].hold_compute = 1;
        for (int i = 0; i < 3; i++) post_one(0, j[i]);
        wait_for(j[2], EV_COUNT, 2000, "job 2 counted", ok);
        write_abort(0);
        repeat (6) @(posedge clk);
        if (!abort) fail("no drain for the reset to meet");
      end
    endcase

    // Counted jobs get no record after the reset; the context starts again from its new programming
    start_run(1, 4);
    for (int i = 0; i < 4; i++) k.push_back(add_job(0));
    post_one(0, k[0]);
    wait_records(0, 1, 2000);
    expect_record(k[0], `VMD_ST_OK, "first job after reset");
    check_counts(0, 1, 1, "first job after reset");
    jobs[k[1]].hold_done = 1;
    for (int i = 1; i < 4; i++) post_one(0, k[i]);
    wait_for(k[3], EV_FETCH, 2000, "third job in flight after reset", ok);
    jobs[k[1]].hold_done = 0;
    wait_records(0, 4, 3000);
    foreach (k[i]) expect_record(k[i], `VMD_ST_OK, "after reset");
    check_counts(0, 4, 4, "after reset");
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "three_overlap";
    void'($urandom(seed));
    rst_n = 1'b0;
    ctrl_enable = '0;
    ctrl_abort = '0;
    desc_prod = '0;
    cpl_cons = '0;
    clear_model();
    $display("scenario %s seed %0d contexts %0d", scenario, seed, C);
    case (scenario)
      "three_overlap": begin
        run_overlap(0);
        run_overlap(C - 1);
        run_both();
      end
      "three_ring": run_ring();
      "three_abort_fetch": begin
        for (int late = 0; late < 16; late += 2) run_abort_fetch(1, late, late % 4 == 2, 0);
        run_abort_fetch(0, 0, 0, 0);
        run_abort_fetch(0, 0, 1, 0);
        run_abort_fetch(1, 0, 0, 1);
        run_abort_fetch(1, 0, 1, 1);
      end
      "three_abort_window": begin
        for (int offset = -1; offset <= CLOSE_DELAY + 1; offset++) run_abort_window(offset, 0);
        for (int offset = -1; offset <= CLOSE_DELAY + 1; offset++) run_abort_window(offset, 1);
      end
      "three_read_error": begin
        run_read_error(1);
        run_read_error(0);
      end
      "three_reset": for (int point = 0; point < 4; point++) run_reset(point);
      "three_fail_cycles": begin
        run_fail_late(0);
        run_fail_late(1);
        run_fail_flush();
      end
      default: $fatal(1, "FAIL: unknown scenario %s", scenario);
    endcase
    repeat (20) @(posedge clk);
    if (errors == 0) $display("PASS: job_sched %s contexts %0d seed %0d", scenario, C, seed);
    else $fatal(1, "FAIL: job_sched %s contexts %0d seed %0d, %0d errors", scenario, C, seed, errors);
    $finish;
  end

  // Cycle watchdog
  longint total_cycles = 0;
  always @(posedge clk) begin
    total_cycles++;
    if (total_cycles > 400000) $fatal(1, "FAIL: watchdog at %0d cycles", total_cycles);
  end

endmodule
