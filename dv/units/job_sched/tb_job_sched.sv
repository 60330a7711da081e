// Job scheduler testbench

`timescale 1ns / 1ps
`include "vmd_defs.vh"

module tb_job_sched;

  // Validation rules of the interface chapter. The single-context build of this testbench
  // also rejects the features that its scheduler is built without (UNSUPPORTED)
  function automatic int desc_field(input logic [`VMD_DESC_W-1:0] d, input bit every_feature);
    int mode, iters, block, time_mode, est, ant, layers, start, count, mask;
    longint stride, span;
    mode = d[`VMD_D_MODE];
    iters = d[`VMD_D_ITERS];
    block = d[`VMD_D_BLOCK];
    time_mode = d[`VMD_D_TIME_MODE];
    est = d[`VMD_D_EST_COUNT];
    ant = d[`VMD_D_ANTENNAS];
    layers = d[`VMD_D_LAYERS];
    start = d[`VMD_D_PRB_START];
    count = d[`VMD_D_PRB_COUNT];
    mask = d[`VMD_D_SYMBOL_MASK];
    stride = d[`VMD_D_SYMBOL_STRIDE];
    if (mode > 1) return 1;
    if (mode == 1 && (iters < 1 || iters > 4)) return 2;
    if (block > 2) return 3;
    if (time_mode == 1 && est != 2) return 4;
    if (est < 1 || est > 4) return 5;
    if (ant < 8 || ant > 64 || ant % 8 != 0) return 6;
    if (layers < 1 || layers > 16 || layers > ant) return 7;
    if (start > 272 || count < 1 || count > 273 || start + count > 273) return 8;
    if (mask == 0) return 9;
    for (int s = 0; s < 14; s++) begin
      int cfg = d[`VMD_D_SYMBOL_CFG_LSB+16*s+:16];
      if (mask[s]) begin
        if (time_mode == 0 && cfg >= est) return 10;
        if (time_mode == 1 && cfg > 32768) return 10;
      end
    end
    for (int l = 0; l < layers; l++) begin
      int m = d[`VMD_D_LAYER_MOD_LSB+4*l+:4];
      if (m < 1 || m > 4) return 11;
    end
    for (int l = 0; l < layers; l++) begin
      int ue = d[`VMD_D_LAYER_UE_LSB+4*l+:4];
      if (l == 0) begin
        if (ue != 0) return 12;
      end else begin
        int prev = d[`VMD_D_LAYER_UE_LSB+4*(l-1)+:4];
        int m = d[`VMD_D_LAYER_MOD_LSB+4*l+:4];
        int prev_m = d[`VMD_D_LAYER_MOD_LSB+4*(l-1)+:4];
        if (ue != prev && ue != prev + 1) return 12;
        if (ue == prev && m != prev_m) return 12;
      end
    end
    span = longint'(start + count) * 12 * ant * 4;
    if (stride < span) return 13;
    if (!every_feature && (mode == 1 || time_mode == 1 || d[`VMD_D_WHITEN] || block != 0 || ant < 64)) return 14;
    return 0;
  endfunction

`ifdef TB_MULTI

  // ===========================================================================
  // Several contexts: register file, read engine, sequencer and write engine
  // are modelled here from the interface chapter, and every record is checked
  // against a reference of the ring, slice and record rules.
  // ===========================================================================

  localparam int C = `TB_CONTEXTS;
  localparam int CW = (C > 2) ? 2 : 1;
  localparam int SLOTS = `VMD_SLOTS;
  localparam int DESC_W = `VMD_DESC_W;
  localparam logic [31:0] TAG_BASE = 32'h5C00_0000;

  // Scenario knobs
  string  scenario;
  int     seed;
  int     jobs_per_ctx;
  int     desc_log2[C];
  int     cpl_log2[C];
  int     slice_cfg[C];
  int     weight_cfg[C];
  int     invalid_pct;
  int     rd_err_pct;
  int     wr_err_pct;
  int     stall_pct;
  int     max_prbs;
  int     hold_ctx;          // context whose completion ring is held full, -1 for none
  int     hold_cycles;
  int     abort_count;
  bit     abort_at_writeback;
  int     desc_err_pct;      // jobs of the last context whose first fetch takes a beat error
  int     reset_count;
  longint watchdog;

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
  logic desc_beat_valid, desc_beat_last, desc_beat_err;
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
  logic pivot_valid;
  logic [1:0] pivot_slot;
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
  logic cpl_done_valid, cpl_done_err;
  logic abort, abort_flush_next, rd_quiet, seq_quiet, dem_quiet, wr_quiet, flush;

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
      .desc_beat_err         (desc_beat_err),
      .desc_beat_slot        (2'd0),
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
      .pivot_valid           (pivot_valid),
      .pivot_slot            (pivot_slot),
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
      .cpl_done_err          (cpl_done_err),
      .abort                 (abort),
      .abort_flush_next      (abort_flush_next),
      .rd_quiet              (rd_quiet),
      .seq_quiet             (seq_quiet),
      .array_quiet           (seq_quiet),
      .solver_quiet          (seq_quiet),
      .iter_quiet            (seq_quiet),
      .dem_quiet             (dem_quiet),
      .wr_quiet              (wr_quiet),
      .flush                 (flush)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle;
  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  int errors;

  task automatic fail(input string message);
    $display("FAIL: cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  function automatic logic [63:0] desc_base_of(int c);
    return 64'h0000_0012_0000_0000 + 64'(c) * 64'h0100_0000;
  endfunction

  function automatic logic [63:0] cpl_base_of(int c);
    return 64'h0000_0045_0000_0000 + 64'(c) * 64'h0100_0000;
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs and the reference of slices and records
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [DESC_W-1:0] desc;
    int     ctx;
    int     serial;
    int     field;
    int     ring_index;
    int     prb_count;
    int     block_prbs;
    int     slice_len;        // L of the interface chapter, taken at the fetch request
    int     slices;
    int     next_first;       // first PRB of the next slice to be dispatched
    int     slices_done;
    bit     requested;
    bit     consumed;
    bit     completed;
    longint req_cycle;
    bit     wrote;            // a data write response came for the job
    longint resp_cycle;       // the last one, as the scheduler sees it
    bit     failed;
    int     err_status;
    int     err_detail;
    logic [63:0] err_addr;
    int     err_first;
    longint err_cycle;
    bit     read_failed;
    longint llr_bytes;
    int     pivots;
    int     plan_rd_slice;    // slice index that takes a read error, -1 for none
    int     plan_wr_slice;
    int     plan_desc_beat;   // descriptor beat that returns an error at the first fetch, -1 for none
  } job_t;

  job_t jobs[$];
  int ring_job[C][int];       // ring index -> job number, per context
  int posted[C];
  int sw_prod[C];
  int fetch_expect[C];
  int in_flight[C];           // fetch requests accepted whose record is not written
  int record_queue[C][$];     // counted jobs in ring order
  int cpl_sw_cons[C];
  longint hold_until[C];
  int records[C];
  int records_by_status[C][8];

  // A job of the given size; short jobs, slice edges and block sizes come from the scenario
  function automatic logic [DESC_W-1:0] make_desc(input int serial, input bit invalid);
    logic [DESC_W-1:0] d;
    int est, layers, start, count, block;
    for (int w = 0; w < DESC_W / 32; w++) d[32*w+:32] = $urandom;
    d[`VMD_D_TAG] = TAG_BASE + serial;
    d[`VMD_D_MODE] = $urandom_range(0, 1);
    d[`VMD_D_ITERS] = $urandom_range(1, 4);
    d[`VMD_D_WHITEN] = $urandom_range(0, 1);
    block = $urandom_range(0, 2);
    d[`VMD_D_BLOCK] = block;
    d[`VMD_D_TIME_MODE] = 0;
    est = $urandom_range(1, 4);
    d[`VMD_D_EST_COUNT] = est;
    d[`VMD_D_ANTENNAS] = 8 * $urandom_range(1, 8);
    layers = $urandom_range(1, 8);
    d[`VMD_D_LAYERS] = layers;
    count = $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : $urandom_range(1, max_prbs);
    start = $urandom_range(0, 273 - count);
    d[`VMD_D_PRB_START] = start;
    d[`VMD_D_PRB_COUNT] = count;
    d[`VMD_D_SYMBOL_MASK] = $urandom_range(1, 16383);
    for (int s = 0; s < 14; s++) d[`VMD_D_SYMBOL_CFG_LSB+16*s+:16] = $urandom_range(0, est - 1);
    for (int l = 0; l < 16; l++) begin
      d[`VMD_D_LAYER_UE_LSB+4*l+:4] = 0;
      d[`VMD_D_LAYER_MOD_LSB+4*l+:4] = 2;
    end
    d[`VMD_D_SYMBOL_STRIDE] = (start + count) * 12 * 64 * 4;
    if (invalid) begin
      case ($urandom_range(0, 3))
        0: d[`VMD_D_BLOCK] = 3;
        1: d[`VMD_D_PRB_COUNT] = 0;
        2: d[`VMD_D_SYMBOL_MASK] = 0;
        default: d[`VMD_D_EST_COUNT] = 0;
      endcase
    end
    return d;
  endfunction

  // Slice length of the interface chapter: SLICE_PRBS rounded up to whole blocks
  function automatic int slice_len_of(input int slice_setting, input int block_prbs, input int count);
    if (slice_setting == 0) return count;
    return block_prbs * ((slice_setting + block_prbs - 1) / block_prbs);
  endfunction

  task automatic plan_jobs();
    jobs.delete();
    for (int c = 0; c < C; c++) begin
      for (int i = 0; i < jobs_per_ctx; i++) begin
        job_t j;
        j.serial = jobs.size();
        j.ctx = c;
        j.desc = make_desc(j.serial, $urandom_range(0, 99) < invalid_pct);
        j.field = desc_field(j.desc, 1'b1);
        j.prb_count = j.desc[`VMD_D_PRB_COUNT];
        j.block_prbs = 1 << j.desc[`VMD_D_BLOCK];
        j.plan_rd_slice = ($urandom_range(0, 99) < rd_err_pct) ? $urandom_range(0, 3) : -1;
        j.plan_wr_slice = ($urandom_range(0, 99) < wr_err_pct) ? $urandom_range(0, 3) : -1;
        j.plan_desc_beat = (c == C - 1 && $urandom_range(0, 99) < desc_err_pct) ?
            $urandom_range(0, 7) : -1;
        jobs.push_back(j);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register file and software of every context
  // ---------------------------------------------------------------------------

  function automatic int free_entries(int c);
    int size;
    size = 1 << cpl_log2[c];
    return (cpl_sw_cons[c] - int'(cpl_prod[16*c+:16]) - 1 + size) % size;
  endfunction

  bit abort_req[C];
  longint abort_start[C];
  int aborts_done;
  int aborts_with_drain;
  int held_progress;          // records of other contexts while the held ring is full
  bit halt_due[C];            // a descriptor read error of the context awaits its halt
  int halt_index[C];
  bit halted[C];
  longint reenable_at[C];
  int halts;
  int halts_beside_jobs;      // halts while another context had a job in flight
  int copy_beat_steals;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= '0;
      ctrl_abort  <= '0;
      desc_cons   <= '0;
      cpl_prod    <= '0;
    end else begin
      for (int c = 0; c < C; c++) begin
        int size;
        size = 1 << desc_log2[c];
        if (desc_cons_inc[c]) desc_cons[16*c+:16] <= 16'((desc_cons[16*c+:16] + 1) % size);
        if (cpl_event_valid[c]) begin
          if (hold_ctx >= 0 && c != hold_ctx && cycle < hold_until[hold_ctx] &&
              ((int'(cpl_prod[16*hold_ctx+:16]) + 1) % (1 << cpl_log2[hold_ctx])) == cpl_sw_cons[hold_ctx])
            held_progress++;
          cpl_prod[16*c+:16] <= 16'((cpl_prod[16*c+:16] + 1) % (1 << cpl_log2[c]));
          if (cpl_event_status == `VMD_ST_OK) hold_until[c] = cycle + hold_cycles * (c == hold_ctx);
        end
        if (abort_done[c]) begin
          ctrl_enable[c] <= 1'b0;
          ctrl_abort[c]  <= 1'b0;
        end
        if (fatal_valid[c]) begin
          if (!halt_due[c]) fail($sformatf("context %0d halted", c));
          else begin
            // The halt waits for the context's other records, then clears ENABLE
            if (fatal_cause[2*c+:2] != `VMD_FATAL_DESC_READ || int'(fatal_index[16*c+:16]) != halt_index[c])
              fail($sformatf("context %0d halted with cause %0d index %0d, expected 1 and %0d", c,
                             fatal_cause[2*c+:2], fatal_index[16*c+:16], halt_index[c]));
            if (in_flight[c] != 0 || record_queue[c].size() != 0)
              fail($sformatf("context %0d halted with %0d records to write", c, record_queue[c].size()));
            // Records of context k sit at k * per + count
            for (int k = 0; k < C; k++) begin
              int per;
              bit busy;
              per = $bits(u_sched.rec_busy) / C;
              busy = 0;
              for (int r = 0; r < per; r++) if (u_sched.rec_busy[per*k+r]) busy = 1;
              if (k != c && busy) begin
                halts_beside_jobs++;
                break;
              end
            end
            halts++;
            halt_due[c] = 0;
            halted[c] = 1;
            reenable_at[c] = cycle + $urandom_range(10, 300);
            ctrl_enable[c] <= 1'b0;
          end
        end
      end
    end
  end

  // Copies from the store slowed by the descriptor beats of another context
  always @(posedge clk) begin
    if (rst_n && u_sched.copy_busy && u_sched.beat_write && !u_sched.copy_ctx[u_sched.fetch_ctx])
      copy_beat_steals++;
  end

  // Every copy takes 9 to 17 cycles from the pick, as the store's port allows
  longint load_start[SLOTS];
  logic [2:0] state_prev[SLOTS];
  int copy_longest;
  always @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (rst_n && u_sched.slot_state[k] == 3'd1 && state_prev[k] != 3'd1) load_start[k] = cycle;
      if (rst_n && u_sched.slot_state[k] == 3'd2 && state_prev[k] == 3'd1) begin
        if (cycle - load_start[k] < 9 || cycle - load_start[k] > 17)
          fail($sformatf("entry %0d copied in %0d cycles", k, cycle - load_start[k]));
        if (cycle - load_start[k] > copy_longest) copy_longest = int'(cycle - load_start[k]);
      end
      state_prev[k] = rst_n ? u_sched.slot_state[k] : 3'd0;
    end
  end

  // Post, consume and abort per context
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      for (int c = 0; c < C; c++) begin
        int size, room;
        size = 1 << desc_log2[c];
        // Post a burst of descriptors when the ring has room
        room = (size - 1) - ((sw_prod[c] - int'(desc_cons[16*c+:16]) + size) % size);
        if (room > 0 && posted[c] < jobs_per_ctx && $urandom_range(0, 7) == 0) begin
          int burst;
          burst = $urandom_range(1, room);
          for (int i = 0; i < burst && posted[c] < jobs_per_ctx; i++) begin
            int n;
            n = c * jobs_per_ctx + posted[c];
            jobs[n].ring_index = sw_prod[c];
            ring_job[c][sw_prod[c]] = n;
            posted[c]++;
            sw_prod[c] = (sw_prod[c] + 1) % size;
          end
          desc_prod[16*c+:16] <= 16'(sw_prod[c]);
        end
        // Consume records some time after they land, unless the ring is held
        if (int'(cpl_prod[16*c+:16]) != cpl_sw_cons[c] && cycle >= hold_until[c] &&
            $urandom_range(0, 3) == 0) begin
          cpl_sw_cons[c] = int'(cpl_prod[16*c+:16]);
          cpl_cons[16*c+:16] <= 16'(cpl_sw_cons[c]);
        end
        // Re-enable after a descriptor read halt; the failed entry is fetched again
        if (halted[c] && cycle >= reenable_at[c]) begin
          halted[c] = 0;
          ctrl_enable[c] <= 1'b1;
        end
        // Re-enable after an abort
        if (abort_req[c] && !ctrl_abort[c] && !abort_done[c] && cycle > abort_start[c] + 2) begin
          abort_req[c] = 0;
          aborts_done++;
          if (!sched_idle[c] || sched_busy[c]) fail($sformatf("context %0d not idle after abort", c));
          ctrl_enable[c] <= 1'b1;
        end
      end
    end
  end

  // Abort one context at a time; the write-back option waits for another context's last slice
  task automatic start_abort(input int c);
    abort_req[c] = 1;
    abort_start[c] = cycle;
    ctrl_abort[c] <= 1'b1;
    $display("abort of context %0d at cycle %0d: entries %0d %0d %0d", c, cycle,
             u_sched.slot_state[0], u_sched.slot_state[1], u_sched.slot_state[2]);
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor read port
  // ---------------------------------------------------------------------------

  int fetch_queue[$];
  int beat_index;
  int beat_gap;
  bit desc_truncate;
  bit in_reset;
  bit req_open;
  longint req_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready  <= 1'b0;
      desc_beat_valid <= 1'b0;
      fetch_queue.delete();
      beat_index = 0;
      beat_gap = 0;
    end else begin
      desc_beat_valid <= 1'b0;
      if (flush) begin
        // A fetch cut off by the drain is not counted and keeps no reservation
        foreach (fetch_queue[i]) in_flight[jobs[fetch_queue[i]].ctx]--;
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
        else if (!ring_job[c].exists(index)) fail($sformatf("context %0d fetched empty entry %0d", c, index));
        else begin
          n = ring_job[c][index];
          // The job reserved its completion entry at the request
          in_flight[c]++;
          if (in_flight[c] > free_entries(c))
            fail($sformatf("context %0d fetched with %0d jobs in flight and %0d free entries", c,
                           in_flight[c], free_entries(c)));
          if (in_flight[c] > 3) fail($sformatf("context %0d has %0d jobs in flight", c, in_flight[c]));
          jobs[n].requested = 1;
          jobs[n].req_cycle = req_start;
          jobs[n].slice_len = slice_len_of(slice_cfg[c], jobs[n].block_prbs, jobs[n].prb_count);
          jobs[n].slices = (jobs[n].slice_len == 0) ? 1 :
              (jobs[n].prb_count + jobs[n].slice_len - 1) / jobs[n].slice_len;
          fetch_queue.push_back(n);
        end
        beat_gap = $urandom_range(0, 12);
      end
      desc_req_ready <= ($urandom_range(0, 99) >= stall_pct) && !(abort && desc_truncate);

      if (fetch_queue.size() > 0) begin
        if (beat_gap > 0) beat_gap--;
        else if (abort && desc_truncate) begin
          foreach (fetch_queue[i]) in_flight[jobs[fetch_queue[i]].ctx]--;
          fetch_queue.delete();
          beat_index = 0;
        end else begin
          int n;
          n = fetch_queue[0];
          desc_beat_valid <= 1'b1;
          desc_beat_data  <= jobs[n].desc[512*beat_index+:512];
          desc_beat_last  <= beat_index == 7;
          desc_beat_err   <= beat_index == jobs[n].plan_desc_beat;
          if ($urandom_range(0, 99) < stall_pct) beat_gap = $urandom_range(1, 3);
          if (beat_index == 7) begin
            int c;
            c = jobs[n].ctx;
            beat_index = 0;
            if (jobs[n].plan_desc_beat >= 0) begin
              // A failed fetch is not counted, drops its reservation and halts the context
              jobs[n].plan_desc_beat = -1;
              jobs[n].requested = 0;
              in_flight[c]--;
              halt_due[c] = 1;
              halt_index[c] = jobs[n].ring_index;
            end else begin
              jobs[n].consumed = 1;
              record_queue[c].push_back(n);
              fetch_expect[c] = (fetch_expect[c] + 1) % (1 << desc_log2[c]);
            end
            void'(fetch_queue.pop_front());
          end else beat_index++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer and write engine
  // ---------------------------------------------------------------------------

  typedef struct {
    int     job;
    int     slot;
    int     first;
    int     prbs;
    int     index;            // slice number within the job
    bit     last;
    longint look_at;          // last channel request issued
    longint hint_at;
    longint end_at;
    int     pivots_left;
    int     pivots;
    int     responses;
    bit     rd_err_sent;
    bit     wr_err_sent;
    logic [1:0] wr_resp;
    logic [63:0] wr_addr;
    bit     hinted;
  } slice_t;

  slice_t seq_active[$];
  slice_t wr_queue[$];
  int wr_wait;
  int quiet_delay;
  int replays;
  int cancels_seen;
  int turn_ctx;
  int turn_taken;
  int turn_checks;
  int slices_run;

  function automatic int job_of_slot(int slot);
    return int'(job_desc[DESC_W*slot+:32] - TAG_BASE);
  endfunction

  // Reference of the pick rule with WEIGHT, fed the contexts that had a slice ready
  function automatic int expected_pick(input logic [C-1:0] ready);
    if (ready[turn_ctx] && turn_taken < int'(weight[4*turn_ctx+:4])) return turn_ctx;
    for (int i = 1; i <= C; i++) if (ready[(turn_ctx + i) % C]) return (turn_ctx + i) % C;
    return -1;
  endfunction

  logic [C-1:0] ready_at_decision;
  always @(posedge clk) begin
    if (!rst_n) begin
      turn_ctx = C - 1;
      turn_taken = 15;
    end else begin
      // The pick decides a cycle ahead of its commit
      if (u_sched.pick_commit) begin
        int want;
        want = expected_pick(ready_at_decision);
        turn_checks++;
        if (want != int'(u_sched.pick_ctx))
          fail($sformatf("picked context %0d, turn rule gives %0d (turn %0d taken %0d ready %b)",
                         u_sched.pick_ctx, want, turn_ctx, turn_taken, ready_at_decision));
        if (int'(u_sched.pick_ctx) == turn_ctx && turn_taken < int'(weight[4*turn_ctx+:4]))
          turn_taken++;
        else begin
          turn_ctx = u_sched.pick_ctx;
          turn_taken = 1;
        end
      end
      ready_at_decision <= u_sched.slice_ready;
    end
  end

  // Account one slice that ended for good
  task automatic slice_ended(input slice_t s, input longint bytes, input bit by_done);
    jobs[s.job].llr_bytes += bytes;
    jobs[s.job].pivots += s.pivots;
    if (by_done) jobs[s.job].slices_done++;
    // After a read error, the later slices of the job write nothing
    if (jobs[s.job].read_failed && s.first > jobs[s.job].err_first && bytes != 0)
      fail($sformatf("job %0d slice at PRB %0d wrote %0d bytes after the read error", s.job,
                     s.first, bytes));
    slices_run++;
  endtask

  // Note the first error of a job; of two in one cycle the lower first PRB wins
  task automatic note_error(input slice_t s, input int status, input int detail,
                            input logic [63:0] addr);
    job_t j;
    j = jobs[s.job];
    if (!j.failed || (j.err_cycle == cycle && s.first < j.err_first)) begin
      jobs[s.job].failed = 1;
      jobs[s.job].err_status = status;
      jobs[s.job].err_detail = detail;
      jobs[s.job].err_addr = addr;
      jobs[s.job].err_first = s.first;
      jobs[s.job].err_cycle = cycle;
      jobs[s.job].read_failed = status == `VMD_ST_READ_ERROR;
    end
  endtask

  function automatic bit stopped(input int slot);
    return job_fail[slot] || job_cancel[slot];
  endfunction

  // A read error raises job_fail of its own entry two cycles after the report
  longint fail_due[SLOTS];
  always @(posedge clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (!rst_n || flush) fail_due[k] = 0;
      else if (fail_due[k] != 0 && cycle >= fail_due[k]) begin
        if (!job_fail[k]) fail($sformatf("entry %0d without job_fail after its read error", k));
        fail_due[k] = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_start_ready   <= 1'b0;
      seq_lookahead     <= 1'b1;
      fetch_hint        <= 1'b0;
      pivot_valid       <= 1'b0;
      rd_err_valid      <= 1'b0;
      wr_job_done_valid <= 1'b0;
      wr_resp_valid     <= 1'b0;
      wr_resp_err       <= 1'b0;
      wr_llr_bytes      <= '0;
      seq_active.delete();
      wr_queue.delete();
      wr_wait = 0;
    end else begin
      bit look;
      fetch_hint        <= 1'b0;
      pivot_valid       <= 1'b0;
      rd_err_valid      <= 1'b0;
      wr_job_done_valid <= 1'b0;
      wr_resp_valid     <= 1'b0;
      wr_resp_err       <= 1'b0;

      // Flush: slices of aborting contexts and failed jobs end, the others run again
      if (flush) begin
        slice_t all[$];
        all = {wr_queue, seq_active};
        foreach (all[i]) begin
          slice_t s;
          s = all[i];
          if (ctrl_abort[jobs[s.job].ctx] || jobs[s.job].failed)
            slice_ended(s, wr_llr_bytes[32*s.slot+:32], 0);
          else begin
            replays++;
            if (s.first < jobs[s.job].next_first) jobs[s.job].next_first = s.first;
          end
        end
        seq_active.delete();
        wr_queue.delete();
        wr_llr_bytes <= '0;
      end

      // Accept a slice and check it against the slicing rule
      if (job_start_valid && job_start_ready && !flush) begin
        slice_t s;
        int n;
        logic [`VMD_SLICE_W-1:0] fields;
        n = job_of_slot(job_start_slot);
        fields = job_slice[`VMD_SLICE_W*job_start_slot+:`VMD_SLICE_W];
        if (n < 0 || n >= jobs.size() || !jobs[n].consumed) begin
          fail($sformatf("dispatch of unknown job in entry %0d", job_start_slot));
        end else begin
          job_t j;
          j = jobs[n];
          s.job = n;
          s.slot = job_start_slot;
          s.first = fields[`VMD_S_FIRST];
          s.prbs = fields[`VMD_S_PRBS];
          s.index = s.first / j.slice_len;
          s.last = s.first + s.prbs == j.prb_count;
          if (j.field != 0) fail($sformatf("invalid job %0d dispatched", n));
          // An offer made before the cancel cannot be withdrawn
          if (j.failed && cycle > j.err_cycle + 3 && !job_cancel[job_start_slot])
            fail($sformatf("job %0d dispatched after its error", n));
          if (job_desc[DESC_W*s.slot+:DESC_W] != j.desc) fail($sformatf("job %0d descriptor differs", n));
          if (s.first != j.next_first)
            fail($sformatf("job %0d slice at PRB %0d, expected %0d", n, s.first, j.next_first));
          if (s.first % j.block_prbs != 0 || s.prbs != ((j.prb_count - s.first < j.slice_len) ?
              j.prb_count - s.first : j.slice_len))
            fail($sformatf("job %0d slice %0d+%0d, slice length %0d of %0d PRBs", n, s.first,
                           s.prbs, j.slice_len, j.prb_count));
          // Jobs of a context go in descriptor order
          for (int k = 0; k < jobs.size(); k++)
            if (jobs[k].ctx == j.ctx && k < n && jobs[k].consumed && jobs[k].field == 0 &&
                !jobs[k].failed && !jobs[k].completed && jobs[k].next_first < jobs[k].prb_count && !ctrl_abort[j.ctx])
              fail($sformatf("job %0d dispatched before job %0d", n, k));
          jobs[n].next_first = s.first + s.prbs;
          s.look_at = cycle + $urandom_range(3, 60);
          s.hint_at = s.look_at + $urandom_range(0, 40);
          s.end_at = s.hint_at + $urandom_range(0, 80);
          s.pivots_left = $urandom_range(0, 2);
          s.pivots = 0;
          s.responses = 0;
          s.rd_err_sent = 0;
          s.wr_err_sent = 0;
          s.hinted = 0;
          seq_active.push_back(s);
        end
      end
      job_start_ready <= seq_active.size() < 2 && $urandom_range(0, 99) >= stall_pct;

      // Channel look-ahead of the slices in the sequencer
      look = 1;
      foreach (seq_active[i]) if (cycle < seq_active[i].look_at) look = 0;
      seq_lookahead <= look && !(job_start_valid && job_start_ready);

      // Work of the oldest slice in the sequencer
      if (!abort && seq_active.size() > 0) begin
        slice_t s;
        s = seq_active[0];
        if (cycle >= s.hint_at && !s.hinted) begin
          fetch_hint      <= 1'b1;
          fetch_hint_slot <= 2'(s.slot);
          seq_active[0].hinted = 1;
        end else if (s.pivots_left > 0 && !stopped(s.slot) && $urandom_range(0, 7) == 0) begin
          pivot_valid <= 1'b1;
          pivot_slot  <= 2'(s.slot);
          seq_active[0].pivots_left--;
          seq_active[0].pivots++;
        end else if (s.index == jobs[s.job].plan_rd_slice && !s.rd_err_sent && !stopped(s.slot) &&
                     $urandom_range(0, 7) == 0) begin
          logic [1:0] stream, resp;
          logic [63:0] addr;
          stream = $urandom_range(1, 2);
          resp = $urandom_range(2, 3);
          addr = {$urandom, $urandom};
          rd_err_valid  <= 1'b1;
          rd_err_slot   <= 2'(s.slot);
          rd_err_stream <= stream;
          rd_err_resp   <= resp;
          rd_err_addr   <= addr;
          note_error(s, `VMD_ST_READ_ERROR, {stream, resp}, {addr[63:6], 6'd0});
          seq_active[0].rd_err_sent = 1;
          fail_due[s.slot] = cycle + 2;
        end else if ((cycle >= s.end_at && s.hinted && (s.pivots_left == 0 || stopped(s.slot))) ||
                     (s.hinted && stopped(s.slot))) begin
          wr_queue.push_back(seq_active[0]);
          void'(seq_active.pop_front());
          if (wr_queue.size() == 1) wr_wait = $urandom_range(1, 30);
        end
      end

      // Write responses belong to the oldest slice not yet done; a stopped slice writes no more
      if (!flush && !(abort && wr_quiet) && (wr_queue.size() + seq_active.size()) > 0 &&
          $urandom_range(0, 5) == 0) begin
        slice_t s;
        bit from_queue;
        from_queue = wr_queue.size() > 0;
        s = from_queue ? wr_queue[0] : seq_active[0];
        if (!job_cancel[s.slot] && !(wr_job_done_valid && wr_job_done_slot == s.slot) &&
            !(abort && !from_queue)) begin
          bit bad;
          bad = s.index == jobs[s.job].plan_wr_slice && !s.wr_err_sent && s.responses == 1 && !abort;
          wr_resp_valid <= 1'b1;
          wr_resp_slot  <= 2'(s.slot);
          jobs[s.job].wrote = 1;
          jobs[s.job].resp_cycle = cycle + 1;
          if (bad) begin
            logic [1:0] code;
            logic [63:0] addr;
            code = $urandom_range(2, 3);
            addr = {$urandom, $urandom};
            wr_resp_err  <= 1'b1;
            wr_resp_code <= code;
            wr_resp_addr <= addr;
            note_error(s, `VMD_ST_WRITE_ERROR, {2'd3, code}, addr);
            if (from_queue) begin
              wr_queue[0].wr_err_sent = 1;
              wr_queue[0].wr_resp = code;
              wr_queue[0].wr_addr = addr;
            end else begin
              seq_active[0].wr_err_sent = 1;
              seq_active[0].wr_resp = code;
              seq_active[0].wr_addr = addr;
            end
          end else begin
            wr_llr_bytes[32*s.slot+:32] <= wr_llr_bytes[32*s.slot+:32] + 32'($urandom_range(1, 1536));
          end
          if (from_queue) wr_queue[0].responses++;
          else seq_active[0].responses++;
        end
      end

      // Report the end of the oldest slice once its writes are in
      if (!(abort && wr_quiet) && !flush && wr_queue.size() > 0 && !wr_job_done_valid &&
          !(wr_resp_valid && wr_resp_slot == wr_queue[0].slot)) begin
        if (wr_wait > 0) wr_wait--;
        else begin
          slice_t s;
          s = wr_queue.pop_front();
          if (job_cancel[s.slot]) cancels_seen++;
          wr_job_done_valid <= 1'b1;
          wr_job_done_slot  <= 2'(s.slot);
          wr_job_done_err   <= s.wr_err_sent;
          wr_job_err_resp   <= s.wr_resp;
          wr_job_err_addr   <= s.wr_addr;
          wr_job_llr_bytes  <= wr_llr_bytes[32*s.slot+:32];
          slice_ended(s, wr_llr_bytes[32*s.slot+:32], 1);
          wr_llr_bytes[32*s.slot+:32] <= '0;
          wr_wait = $urandom_range(1, 30);
        end
      end
    end
  end

  // Every later slice of a failed job in the table is cancelled within two cycles
  always @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < SLOTS; e++) begin
        int st, n;
        st = u_sched.slot_state[e];
        n = job_of_slot(e);
        if ((st == 2 || st == 3) && n >= 0 && n < jobs.size() && jobs[n].failed &&
            cycle >= jobs[n].err_cycle + 4 &&
            int'(job_slice[`VMD_SLICE_W*e+:9]) > jobs[n].err_first && !job_cancel[e])
          fail($sformatf("entry %0d of failed job %0d not cancelled", e, n));
      end
    end
  end

  // Quiet flags under a drain
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_quiet  <= 1'b1;
      seq_quiet <= 1'b1;
      dem_quiet <= 1'b1;
      wr_quiet  <= 1'b1;
      quiet_delay = 0;
    end else if (abort) begin
      if (quiet_delay > 0) quiet_delay--;
      rd_quiet  <= fetch_queue.size() == 0 && quiet_delay == 0;
      seq_quiet <= quiet_delay < 3;
      dem_quiet <= quiet_delay < 5;
      wr_quiet  <= quiet_delay == 0;
    end else begin
      quiet_delay = $urandom_range(0, 80);
      desc_truncate = $urandom_range(0, 1);
      rd_quiet  <= 1'b0;
      seq_quiet <= 1'b0;
      dem_quiet <= 1'b0;
      wr_quiet  <= 1'b0;
    end
    if (rst_n && flush) aborts_with_drain++;
  end

  // ---------------------------------------------------------------------------
  // Completion records against the reference
  // ---------------------------------------------------------------------------

  bit cpl_pending;
  int cpl_resp_wait;
  int pending_ctx;
  longint cpl_issue_cycle;
  bit cpl_valid_prev;
  longint cycles_worst;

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
      cpl_done_err   <= 1'b0;
      cpl_pending = 0;
    end else begin
      cpl_done_valid <= 1'b0;
      cpl_ready <= $urandom_range(0, 99) >= stall_pct;
      if (cpl_valid && cpl_ready) begin
        int c, n, exp_status, exp_detail;
        logic [63:0] exp_addr;
        longint exp_llr;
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
          if (((int'(cpl_prod[16*c+:16]) + 1) % (1 << cpl_log2[c])) == cpl_sw_cons[c])
            fail($sformatf("context %0d record written into a full ring", c));
          exp_detail = 0;
          exp_addr = 0;
          exp_llr = jobs[n].llr_bytes;
          if (jobs[n].field != 0) begin
            exp_status = `VMD_ST_DESC_INVALID;
            exp_detail = jobs[n].field;
            exp_llr = 0;
          end else if (jobs[n].failed) begin
            exp_status = jobs[n].err_status;
            exp_detail = jobs[n].err_detail;
            exp_addr = jobs[n].err_addr;
          end else if (jobs[n].slices_done == jobs[n].slices && jobs[n].next_first == jobs[n].prb_count)
            exp_status = `VMD_ST_OK;
          else exp_status = `VMD_ST_ABORTED;
          if (cpl_data[`VMD_C_TAG] != TAG_BASE + n) fail($sformatf("context %0d record tag %h, expected job %0d", c, cpl_data[`VMD_C_TAG], n));
          if (cpl_data[`VMD_C_STATUS] != exp_status || cpl_data[`VMD_C_DETAIL] != exp_detail ||
              cpl_data[`VMD_C_ERROR_ADDR] != exp_addr)
            fail($sformatf("job %0d status %0d detail %0d addr %h, expected %0d %0d %h", n,
                           cpl_data[`VMD_C_STATUS], cpl_data[`VMD_C_DETAIL], cpl_data[`VMD_C_ERROR_ADDR],
                           exp_status, exp_detail, exp_addr));
          if (cpl_data[`VMD_C_DESC_INDEX] != jobs[n].ring_index)
            fail($sformatf("job %0d ring index %0d, expected %0d", n, cpl_data[`VMD_C_DESC_INDEX], jobs[n].ring_index));
          if (cpl_data[`VMD_C_LLR_BYTES] != 32'(exp_llr))
            fail($sformatf("job %0d LLR bytes %0d, expected %0d", n, cpl_data[`VMD_C_LLR_BYTES], exp_llr));
          if (cpl_data[`VMD_C_PIVOT_BLOCKS] != jobs[n].pivots || cpl_data[`VMD_C_FLAGS] != (jobs[n].pivots != 0))
            fail($sformatf("job %0d pivots %0d, expected %0d", n, cpl_data[`VMD_C_PIVOT_BLOCKS], jobs[n].pivots));
          if (cpl_data[`VMD_C_CYCLES] == 0) fail($sformatf("job %0d CYCLES zero", n));
          // CYCLES ends at the last data write response, or at the record for a job without data
          begin
            longint expected, delta;
            expected = (jobs[n].wrote ? jobs[n].resp_cycle : cpl_valid_prev ? cpl_issue_cycle : cycle) -
                jobs[n].req_cycle;
            delta = longint'(cpl_data[`VMD_C_CYCLES]) - expected;
            if (delta < 0) delta = -delta;
            if (delta > cycles_worst) cycles_worst = delta;
            if (delta > 1)
              fail($sformatf("job %0d status %0d CYCLES %0d, expected %0d", n, exp_status,
                             cpl_data[`VMD_C_CYCLES], expected));
          end
          if (jobs[n].completed) fail($sformatf("job %0d completed twice", n));
          jobs[n].completed = 1;
          records[c]++;
          records_by_status[c][exp_status]++;
          pending_ctx = c;
        end
        cpl_pending = 1;
        cpl_resp_wait = $urandom_range(0, 20);
      end else if (cpl_pending) begin
        if (cpl_resp_wait > 0) cpl_resp_wait--;
        else begin
          cpl_done_valid <= 1'b1;
          cpl_pending = 0;
          in_flight[pending_ctx]--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------

  task automatic program_contexts();
    for (int c = 0; c < C; c++) begin
      desc_base[64*c+:64] <= desc_base_of(c);
      cpl_base[64*c+:64] <= cpl_base_of(c);
      desc_size[4*c+:4] <= 4'(desc_log2[c]);
      cpl_size[4*c+:4] <= 4'(cpl_log2[c]);
      desc_prod[16*c+:16] <= '0;
      cpl_cons[16*c+:16] <= '0;
      slice_prbs[9*c+:9] <= 9'(slice_cfg[c]);
      weight[4*c+:4] <= 4'(weight_cfg[c]);
      posted[c] = 0;
      sw_prod[c] = 0;
      fetch_expect[c] = 0;
      in_flight[c] = 0;
      cpl_sw_cons[c] = 0;
      hold_until[c] = 0;
      records[c] = 0;
      abort_req[c] = 0;
      halt_due[c] = 0;
      halted[c] = 0;
      record_queue[c].delete();
      ring_job[c].delete();
      for (int s = 0; s < 8; s++) records_by_status[c][s] = 0;
    end
  endtask

  function automatic bit abort_pending();
    for (int c = 0; c < C; c++) if (abort_req[c]) return 1;
    return 0;
  endfunction

  function automatic bit all_complete();
    foreach (jobs[n]) if (!jobs[n].completed) return 0;
    for (int c = 0; c < C; c++) if (posted[c] < jobs_per_ctx) return 0;
    return 1;
  endfunction

  // Outputs that must stay low through reset and in the cycle it is released
  task automatic check_reset_outputs(input string when);
    if (desc_req_valid || job_start_valid || cpl_valid || flush || abort || desc_cons_inc != 0 ||
        cpl_event_valid != 0 || abort_done != 0 || fatal_valid != 0 || job_fail != 0 || job_cancel != 0)
      fail($sformatf("request high %s", when));
  endtask

  task automatic start_run();
    plan_jobs();
    program_contexts();
    @(posedge clk);
    ctrl_enable <= '1;
  endtask

  initial begin
    longint next_abort, reset_at;
    errors = 0;
    replays = 0;
    cancels_seen = 0;
    turn_checks = 0;
    slices_run = 0;
    aborts_done = 0;
    aborts_with_drain = 0;
    held_progress = 0;
    cycles_worst = 0;
    in_reset = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "ctx_normal";
    void'($urandom(seed));
    jobs_per_ctx = 24;
    invalid_pct = 10;
    rd_err_pct = 0;
    wr_err_pct = 0;
    stall_pct = 20;
    max_prbs = 40;
    hold_ctx = -1;
    hold_cycles = 0;
    abort_count = 0;
    abort_at_writeback = 0;
    desc_err_pct = 0;
    halts = 0;
    halts_beside_jobs = 0;
    copy_beat_steals = 0;
    copy_longest = 0;
    reset_count = 0;
    watchdog = 600000;
    for (int c = 0; c < C; c++) begin
      desc_log2[c] = $urandom_range(2, 4);
      cpl_log2[c] = $urandom_range(2, 4);
      slice_cfg[c] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 12);
      weight_cfg[c] = $urandom_range(1, 4);
    end
    case (scenario)
      "ctx_normal": ;
      "ctx_slices": begin
        // Short jobs, slices ending on 2- and 4-PRB block edges, settings off the block grid
        max_prbs = 24;
        for (int c = 0; c < C; c++) slice_cfg[c] = $urandom_range(1, 7);
      end
      "ctx_turns": begin
        invalid_pct = 0;
        for (int c = 0; c < C; c++) begin
          weight_cfg[c] = $urandom_range(1, 6);
          slice_cfg[c] = $urandom_range(1, 4);
        end
      end
      "ctx_cpl_full": begin
        // One context's ring held full after each record while the others run at full rate
        hold_ctx = 0;
        hold_cycles = 3000;
        cpl_log2[0] = 1;
        invalid_pct = 20;
        rd_err_pct = 20;
        stall_pct = 5;
        abort_count = 4;
      end
      "ctx_errors": begin
        invalid_pct = 15;
        rd_err_pct = 25;
        wr_err_pct = 25;
        for (int c = 0; c < C; c++) slice_cfg[c] = $urandom_range(1, 6);
      end
      "ctx_abort": begin
        abort_count = 12;
        rd_err_pct = 10;
        wr_err_pct = 10;
        jobs_per_ctx = 60;
      end
      "ctx_abort_writeback": begin
        abort_count = 10;
        abort_at_writeback = 1;
        jobs_per_ctx = 60;
        for (int c = 0; c < C; c++) slice_cfg[c] = $urandom_range(2, 8);
      end
      "ctx_desc_err": begin
        // The last context halts on descriptor read errors while the others run sliced jobs
        // with write errors, and its software enables it again after each halt
        desc_err_pct = 30;
        wr_err_pct = 15;
        invalid_pct = 5;
        for (int c = 0; c < C; c++) slice_cfg[c] = $urandom_range(1, 4);
      end
      "ctx_reset": begin
        reset_count = 3;
        jobs_per_ctx = 16;
      end
      default: $fatal(1, "FAIL: unknown scenario %s", scenario);
    endcase
    $display("scenario %s seed %0d contexts %0d jobs %0d per context", scenario, seed, C, jobs_per_ctx);
    for (int c = 0; c < C; c++)
      $display("  context %0d: descriptor ring %0d, completion ring %0d, SLICE_PRBS %0d, WEIGHT %0d", c,
               1 << desc_log2[c], 1 << cpl_log2[c], slice_cfg[c], weight_cfg[c]);

    rst_n = 1'b0;
    ctrl_enable = '0;
    ctrl_abort = '0;
    desc_prod = '0;
    cpl_cons = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start_run();
    in_reset = 0;

    next_abort = cycle + $urandom_range(500, 4000);
    reset_at = $urandom_range(500, 4000);
    while (!all_complete() || (aborts_done < abort_count && abort_pending())) begin
      @(posedge clk);
      // Reset in mid-traffic, then a fresh run
      if (reset_count > 0 && cycle >= reset_at) begin
        int length;
        length = $urandom_range(8, 20);
        $display("reset at cycle %0d for %0d cycles", cycle, length);
        in_reset = 1;
        rst_n <= 1'b0;
        @(posedge clk);
        repeat (length) begin
          @(posedge clk);
          check_reset_outputs("during reset");
        end
        rst_n <= 1'b1;
        @(posedge clk);
        check_reset_outputs("in the release cycle");
        if (u_sched.rec_busy != 0 || sched_busy != 0 || sched_idle != '1)
          fail("records busy after reset");
        start_run();
        in_reset = 0;
        reset_count--;
        reset_at = cycle + $urandom_range(500, 4000);
      end
      if (aborts_done < abort_count && cycle >= next_abort) begin
        int c;
        bit go;
        c = $urandom_range(0, C - 1);
        go = !abort_req[c];
        if (abort_at_writeback) begin
          // Another context's last slice in write-back, and a slice of this one computing
          go = 0;
          if (!abort_req[c] && wr_queue.size() > 0 && wr_queue[0].last &&
              jobs[wr_queue[0].job].ctx != c)
            foreach (seq_active[i]) if (jobs[seq_active[i].job].ctx == c) go = !abort_req[c];
        end
        if (go) begin
          start_abort(c);
          next_abort = cycle + $urandom_range(200, 1500);
        end
      end
      if (cycle > watchdog) begin
        fail($sformatf("watchdog: entries %0d %0d %0d records busy %b ready %b stores %b drain %0d",
                       u_sched.slot_state[0], u_sched.slot_state[1], u_sched.slot_state[2],
                       u_sched.rec_busy, u_sched.rec_ready, u_sched.store_state,
                       u_sched.drain_state_reg));
        for (int c = 0; c < C; c++)
          $display("  context %0d: posted %0d records %0d queue %0d enable %0d abort %0d", c,
                   posted[c], records[c], record_queue[c].size(), ctrl_enable[c], ctrl_abort[c]);
        break;
      end
    end
    while (cpl_pending || abort_pending()) @(posedge clk);
    repeat (20) @(posedge clk);

    for (int c = 0; c < C; c++) begin
      $display("context %0d: records %0d: ok %0d invalid %0d read_err %0d write_err %0d aborted %0d", c,
               records[c], records_by_status[c][0], records_by_status[c][1], records_by_status[c][2],
               records_by_status[c][3], records_by_status[c][4]);
      if (!sched_idle[c] || sched_busy[c]) fail($sformatf("context %0d not idle at the end", c));
      if (in_flight[c] != 0) fail($sformatf("context %0d ends with %0d jobs in flight", c, in_flight[c]));
    end
    $display("slices run %0d, replays %0d, cancelled slices ended %0d, picks checked %0d, aborts %0d with %0d drains",
             slices_run, replays, cancels_seen, turn_checks, aborts_done, aborts_with_drain);
    $display("largest CYCLES difference from the last data response or the record: %0d, cycles %0d",
             cycles_worst, cycle);
    if (desc_err_pct > 0) begin
      $display("descriptor read halts %0d, %0d beside another context's job, copies slowed by another context's beats %0d cycles, longest copy %0d cycles",
               halts, halts_beside_jobs, copy_beat_steals, copy_longest);
      if (halts_beside_jobs == 0) fail("no descriptor read halt met another context's job");
    end
    if (hold_ctx >= 0) begin
      $display("records of other contexts while context %0d's ring was full: %0d", hold_ctx, held_progress);
      if (held_progress == 0) fail("no other context made progress while the ring was held full");
    end
    // Traffic may run out before every planned abort; half of them must have met it
    if (2 * aborts_done < abort_count) fail($sformatf("only %0d of %0d aborts ran", aborts_done, abort_count));
    if (errors == 0) $display("PASS: job_sched %s contexts %0d seed %0d", scenario, C, seed);
    else $fatal(1, "FAIL: job_sched %s contexts %0d seed %0d, %0d errors", scenario, C, seed, errors);
    $finish;
  end

`else

  localparam int SLOTS = `VMD_SLOTS;
  localparam int DESC_W = `VMD_DESC_W;
  localparam logic [31:0] TAG_BASE = 32'h7A00_0000;
  localparam logic [63:0] DESC_BASE = 64'h0000_0012_3400_0000;
  localparam logic [63:0] CPL_BASE = 64'h0000_0045_6700_0000;

  // Scenario knobs
  string       scenario;
  int          seed;
  int          job_total;
  int          desc_log2;
  int          cpl_log2;
  int          invalid_pct;
  int          rd_err_pct;
  int          wr_err_pct;
  int          pivot_pct;
  int          stall_pct;
  int          desc_err_job;
  int          cpl_err_job;
  int          abort_count;
  int          hold_permille;
  longint      watchdog;

  logic        clk;
  logic        rst_n;

  // AXI4-Lite
  logic [11:0] s_axil_awaddr;
  logic [ 2:0] s_axil_awprot;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [ 2:0] s_axil_arprot;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic        irq;

  // Register file to scheduler
  logic ctrl_enable, ctrl_abort;
  logic [63:0] desc_base, cpl_base;
  logic [3:0] desc_size, cpl_size;
  logic [15:0] desc_prod, desc_cons, cpl_prod, cpl_cons;
  logic [31:0] axi_attr;
  logic [8:0] slice_prbs;
  logic [3:0] weight;
  logic sched_idle, sched_busy, desc_cons_inc, cpl_event_valid;
  logic [31:0] cpl_event_tag, cpl_event_pivot_blocks;
  logic [7:0] cpl_event_status, cpl_event_detail;
  logic abort_done, fatal_valid;
  logic [1:0] fatal_cause;
  logic [15:0] fatal_index;

  // Scheduler environment
  logic desc_req_valid, desc_req_ready;
  logic [63:0] desc_req_addr;
  logic [15:0] desc_req_len;
  logic [1:0] desc_req_slot;
  logic desc_beat_valid, desc_beat_last, desc_beat_err;
  logic [511:0] desc_beat_data;
  logic [1:0] desc_beat_slot;
  logic rd_err_valid;
  logic [1:0] rd_err_slot, rd_err_stream, rd_err_resp;
  logic [63:0] rd_err_addr;
  logic [SLOTS*DESC_W-1:0] job_desc;
  logic [SLOTS*`VMD_SLICE_W-1:0] job_slice;
  logic [SLOTS-1:0] job_cancel;
  logic [1:0] fetch_hint_slot;
  logic job_start_valid, job_start_ready;
  logic [1:0] job_start_slot;
  logic [SLOTS-1:0] job_fail;
  logic fetch_hint, pivot_valid;
  logic [1:0] pivot_slot;
  logic wr_job_done_valid, wr_job_done_err;
  logic [1:0] wr_job_done_slot, wr_job_err_resp;
  logic [63:0] wr_job_err_addr;
  logic [31:0] wr_job_llr_bytes;
  logic wr_resp_valid;
  logic [1:0] wr_resp_slot;
  logic [SLOTS*32-1:0] wr_llr_bytes;
  logic cpl_valid, cpl_ready;
  logic [63:0] cpl_addr;
  logic [511:0] cpl_data;
  logic cpl_done_valid, cpl_done_err;
  logic abort, rd_quiet, seq_quiet, dem_quiet, wr_quiet, flush;

  vmd_regs #(
      .CONTEXTS(1)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq                   (irq),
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
      .axi_attr              (axi_attr),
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
      .fatal_index           (fatal_index)
  );

  vmd_job_sched u_sched (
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
      .desc_beat_err         (desc_beat_err),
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
      .seq_lookahead         (1'b1),
      .fetch_hint            (fetch_hint),
      .fetch_hint_slot       (fetch_hint_slot),
      .pivot_valid           (pivot_valid),
      .pivot_slot            (pivot_slot),
      .wr_job_done_valid     (wr_job_done_valid),
      .wr_job_done_slot      (wr_job_done_slot),
      .wr_job_done_err       (wr_job_done_err),
      .wr_job_err_resp       (wr_job_err_resp),
      .wr_job_err_addr       (wr_job_err_addr),
      .wr_job_llr_bytes      (wr_job_llr_bytes),
      .wr_resp_valid         (wr_resp_valid),
      .wr_resp_slot          (wr_resp_slot),
      .wr_resp_err           (1'b0),
      .wr_resp_code          (2'b00),
      .wr_resp_addr          (64'd0),
      .wr_llr_bytes          (wr_llr_bytes),
      .cpl_valid             (cpl_valid),
      .cpl_ready             (cpl_ready),
      .cpl_addr              (cpl_addr),
      .cpl_data              (cpl_data),
      .cpl_done_valid        (cpl_done_valid),
      .cpl_done_err          (cpl_done_err),
      .abort                 (abort),
      .rd_quiet              (rd_quiet),
      .seq_quiet             (seq_quiet),
      .array_quiet           (seq_quiet),
      .solver_quiet          (seq_quiet),
      .iter_quiet            (seq_quiet),
      .dem_quiet             (dem_quiet),
      .wr_quiet              (wr_quiet),
      .flush                 (flush)
  );

  `include "vmd_axil_tasks.svh"

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle;
  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  int errors;

  task automatic fail(input string message);
    $display("FAIL: cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 10) $fatal(1, "FAIL: too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // Descriptors and the reference validator
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [DESC_W-1:0] desc;
    int   field;             // expected field code from the validator
    int   ring_index;
    bit   posted;
    bit   consumed;
    bit   dispatched;
    bit   rd_err;
    logic [3:0] rd_detail;
    logic [63:0] rd_addr;
    bit   wr_done;
    bit   wr_err;
    logic [1:0] wr_resp;
    logic [63:0] wr_addr;
    logic [31:0] llr_bytes;
    int   pivots;
    bit   completed;
    longint req_cycle;       // first cycle of the descriptor fetch request
    bit   wrote;             // a data write response came for the job
    longint resp_cycle;      // the last one
    // plan
    bit   plan_rd_err;
    bit   plan_wr_err;
    int   plan_pivots;
    bit   plan_desc_err;
  } job_t;

  job_t jobs[];

  // Random valid descriptor for this build
  function automatic logic [DESC_W-1:0] make_valid(input int serial);
    logic [DESC_W-1:0] d;
    int est, layers, start, count, ue, mod_now;
    for (int w = 0; w < DESC_W / 32; w++) d[32*w+:32] = $urandom;
    d[`VMD_D_TAG] = TAG_BASE + serial;
    d[`VMD_D_MODE] = 0;
    d[`VMD_D_ITERS] = $urandom_range(0, 7);  // ignored in direct mode
    d[`VMD_D_WHITEN] = 0;
    d[`VMD_D_BLOCK] = 0;
    d[`VMD_D_TIME_MODE] = 0;
    est = $urandom_range(1, 4);
    d[`VMD_D_EST_COUNT] = est;
    d[`VMD_D_ANTENNAS] = 64;
    layers = $urandom_range(1, 16);
    d[`VMD_D_LAYERS] = layers;
    start = $urandom_range(0, 272);
    count = $urandom_range(1, 273 - start);
    d[`VMD_D_PRB_START] = start;
    d[`VMD_D_PRB_COUNT] = count;
    d[`VMD_D_SYMBOL_MASK] = $urandom_range(1, 16383);
    for (int s = 0; s < 14; s++) begin
      if (d[`VMD_D_SYMBOL_MASK] >> s & 1) d[`VMD_D_SYMBOL_CFG_LSB+16*s+:16] = $urandom_range(0, est - 1);
    end
    ue = 0;
    mod_now = $urandom_range(1, 4);
    for (int l = 0; l < layers; l++) begin
      if (l > 0 && $urandom_range(0, 2) == 0 && ue < 15) begin
        ue++;
        mod_now = $urandom_range(1, 4);
      end
      d[`VMD_D_LAYER_UE_LSB+4*l+:4] = ue;
      d[`VMD_D_LAYER_MOD_LSB+4*l+:4] = mod_now;
    end
    d[`VMD_D_SYMBOL_STRIDE] = (start + count) * 12 * 64 * 4 + $urandom_range(0, 3) * $urandom_range(0, 4096);
    return d;
  endfunction

  // Break one rule; the validator gives the code that must be reported
  function automatic logic [DESC_W-1:0] make_invalid(input int serial, input int code);
    logic [DESC_W-1:0] d;
    int layers, v;
    d = make_valid(serial);
    layers = d[`VMD_D_LAYERS];
    case (code)
      1: d[`VMD_D_MODE] = $urandom_range(2, 3);
      2: begin
        d[`VMD_D_MODE] = 1;
        v = $urandom_range(0, 3);
        d[`VMD_D_ITERS] = (v == 0) ? 0 : 4 + v;
      end
      3: d[`VMD_D_BLOCK] = 3;
      4: begin
        d[`VMD_D_TIME_MODE] = 1;
        d[`VMD_D_EST_COUNT] = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(3, 7);
      end
      5: d[`VMD_D_EST_COUNT] = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(5, 7);
      6: begin
        v = $urandom_range(0, 4);
        d[`VMD_D_ANTENNAS] = (v == 0) ? 0 : (v == 1) ? 7 : (v == 2) ? 65 : (v == 3) ? 72 : 20;
      end
      7: begin
        v = $urandom_range(0, 2);
        if (v == 0) d[`VMD_D_LAYERS] = 0;
        else if (v == 1) d[`VMD_D_LAYERS] = $urandom_range(17, 255);
        else begin
          d[`VMD_D_ANTENNAS] = 8;
          d[`VMD_D_LAYERS] = $urandom_range(9, 16);
        end
      end
      8: begin
        v = $urandom_range(0, 3);
        if (v == 0) d[`VMD_D_PRB_START] = $urandom_range(273, 511);
        else if (v == 1) d[`VMD_D_PRB_COUNT] = 0;
        else if (v == 2) d[`VMD_D_PRB_COUNT] = $urandom_range(274, 511);
        else begin
          d[`VMD_D_PRB_START] = $urandom_range(1, 272);
          d[`VMD_D_PRB_COUNT] = 274 - d[`VMD_D_PRB_START] + $urandom_range(0, 5);
        end
      end
      9: d[`VMD_D_SYMBOL_MASK] = 0;
      10: begin
        for (int s = 0; s < 14; s++) begin
          if (d[`VMD_D_SYMBOL_MASK] >> s & 1) begin
            d[`VMD_D_SYMBOL_CFG_LSB+16*s+:16] = d[`VMD_D_EST_COUNT] + $urandom_range(0, 3);
            break;
          end
        end
      end
      11: d[`VMD_D_LAYER_MOD_LSB+4*$urandom_range(0, layers-1)+:4] =
          ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(5, 15);
      12: begin
        v = $urandom_range(0, layers - 1);
        if (v == 0) d[`VMD_D_LAYER_UE_LSB+:4] = $urandom_range(1, 15);
        else d[`VMD_D_LAYER_UE_LSB+4*v+:4] = d[`VMD_D_LAYER_UE_LSB+4*(v-1)+:4] + $urandom_range(2, 5);
      end
      13: d[`VMD_D_SYMBOL_STRIDE] = (d[`VMD_D_PRB_START] + d[`VMD_D_PRB_COUNT]) * 12 * 64 * 4 -
          $urandom_range(1, 3000);
      default: begin
        v = $urandom_range(0, 4);
        if (v == 0) begin
          d[`VMD_D_MODE] = 1;
          d[`VMD_D_ITERS] = $urandom_range(1, 4);
        end else if (v == 1) begin
          d[`VMD_D_TIME_MODE] = 1;
          d[`VMD_D_EST_COUNT] = 2;
          for (int s = 0; s < 14; s++) d[`VMD_D_SYMBOL_CFG_LSB+16*s+:16] = $urandom_range(0, 32768);
        end else if (v == 2) d[`VMD_D_WHITEN] = 1;
        else if (v == 3) d[`VMD_D_BLOCK] = $urandom_range(1, 2);
        else begin
          d[`VMD_D_ANTENNAS] = 8 * $urandom_range(2, 7);
          d[`VMD_D_SYMBOL_STRIDE] = 32'hFFFF_FFFF;
        end
      end
    endcase
    return d;
  endfunction

  int code_seen[15];

  // ---------------------------------------------------------------------------
  // Descriptor read port model
  // ---------------------------------------------------------------------------

  int cpl_expect_serial[$];   // consumed jobs in ring order
  int ring_job[int];          // ring index -> job serial
  int fetch_expect;           // next ring index the block must fetch
  int fetch_queue[$];         // serials waiting for delivery
  int fetch_slot_queue[$];
  int beat_index;
  int beat_gap;
  bit sw_abort;
  bit abort_seen;
  bit desc_truncate;
  bit desc_hold;
  wire in_abort = sw_abort | abort_seen;
  // Only a drain (abort) cuts descriptor fetches short; an abort without one reads them in full
  wire desc_cut = abort_seen && desc_truncate;
  bit req_open;
  longint req_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready  <= 1'b0;
      desc_beat_valid <= 1'b0;
      fetch_queue.delete();
      fetch_slot_queue.delete();
      beat_index = 0;
      beat_gap = 0;
      req_open = 0;
    end else begin
      desc_beat_valid <= 1'b0;
      // Flush empties the read engine, including a request taken in the same cycle
      if (flush) begin
        fetch_queue.delete();
        fetch_slot_queue.delete();
        beat_index = 0;
      end
      if (desc_req_valid && !req_open) begin
        req_open = 1;
        req_start = cycle;
      end
      if ((desc_req_valid && desc_req_ready) || flush) req_open = 0;
      if (desc_req_valid && desc_req_ready && !flush) begin
        int index;
        index = int'((desc_req_addr - DESC_BASE) >> 9);
        if (ring_job.exists(index)) jobs[ring_job[index]].req_cycle = req_start;
        if (desc_req_addr[8:0] != 0 || desc_req_len != 512)
          fail($sformatf("descriptor request addr %h len %0d", desc_req_addr, desc_req_len));
        if (index != fetch_expect) fail($sformatf("fetched ring index %0d, expected %0d", index, fetch_expect));
        if (!ring_job.exists(index)) fail($sformatf("fetched empty ring entry %0d", index));
        else begin
          fetch_queue.push_back(ring_job[index]);
          fetch_slot_queue.push_back(desc_req_slot);
        end
        beat_gap = $urandom_range(0, 20);
      end
      if ($urandom_range(0, 999) < hold_permille) desc_hold = !desc_hold;
      desc_req_ready <= ($urandom_range(0, 99) >= stall_pct) && !desc_hold && !desc_cut;

      // Deliver beats; under abort the remainder may be dropped
      if (fetch_queue.size() > 0) begin
        if (beat_gap > 0) beat_gap--;
        else if (desc_cut) begin
          fetch_queue.delete();
          fetch_slot_queue.delete();
          beat_index = 0;
        end else begin
          int serial;
          serial = fetch_queue[0];
          desc_beat_valid <= 1'b1;
          desc_beat_data  <= jobs[serial].desc[512*beat_index+:512];
          desc_beat_last  <= beat_index == 7;
          desc_beat_err   <= jobs[serial].plan_desc_err && beat_index == 5;
          desc_beat_slot  <= fetch_slot_queue[0];
          if ($urandom_range(0, 99) < stall_pct) beat_gap = $urandom_range(1, 3);
          if (beat_index == 7) begin
            beat_index = 0;
            if (!jobs[serial].plan_desc_err) begin
              jobs[serial].consumed = 1;
              cpl_expect_serial.push_back(serial);
              fetch_expect = (fetch_expect + 1) % (1 << desc_log2);
            end
            void'(fetch_queue.pop_front());
            void'(fetch_slot_queue.pop_front());
          end else beat_index++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer and write engine model
  // ---------------------------------------------------------------------------

  typedef struct {
    int serial;
    int slot;
    int hint_at;
    int end_at;
    int pivots_left;
    bit rd_err_sent;
    bit hinted;
  } active_t;

  active_t seq_active[$];
  active_t wr_queue[$];
  int wr_wait;
  bit seq_hold;
  bit fail_hint_drop;         // a slice whose read error comes before its hint gives none
  int early_fetches;
  int slot_owner[SLOTS];

  function automatic int serial_of_slot(int slot);
    return int'(job_desc[DESC_W*slot+:32] - TAG_BASE);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_start_ready   <= 1'b0;
      fetch_hint        <= 1'b0;
      pivot_valid       <= 1'b0;
      rd_err_valid      <= 1'b0;
      wr_job_done_valid <= 1'b0;
      wr_resp_valid     <= 1'b0;
      wr_llr_bytes      <= '0;
      seq_active.delete();
      wr_queue.delete();
      wr_wait = 0;
    end else begin
      fetch_hint        <= 1'b0;
      pivot_valid       <= 1'b0;
      rd_err_valid      <= 1'b0;
      wr_job_done_valid <= 1'b0;
      wr_resp_valid     <= 1'b0;

      // An aborted job reports the bytes its slot counted when the flush came
      if (flush) begin
        foreach (seq_active[i])
          jobs[seq_active[i].serial].llr_bytes = wr_llr_bytes[32*seq_active[i].slot+:32];
        foreach (wr_queue[i])
          jobs[wr_queue[i].serial].llr_bytes = wr_llr_bytes[32*wr_queue[i].slot+:32];
        seq_active.delete();
        wr_queue.delete();
        wr_llr_bytes <= '0;
      end

      // Accept jobs, at most two active
      if (job_start_valid && job_start_ready) begin
        active_t a;
        a.serial = serial_of_slot(job_start_slot);
        a.slot = job_start_slot;
        if (a.serial < 0 || a.serial >= job_total || !jobs[a.serial].consumed)
          fail($sformatf("dispatch of unknown job in slot %0d", job_start_slot));
        else begin
          if (jobs[a.serial].field != 0) fail($sformatf("invalid job %0d dispatched", a.serial));
          if (jobs[a.serial].dispatched) fail($sformatf("job %0d dispatched twice", a.serial));
          if (job_desc[DESC_W*a.slot+:DESC_W] != jobs[a.serial].desc)
            fail($sformatf("job %0d descriptor differs in slot %0d", a.serial, a.slot));
          jobs[a.serial].dispatched = 1;
          a.hint_at = cycle + $urandom_range(5, 120);
          a.end_at = a.hint_at + $urandom_range(0, 150);
          a.pivots_left = jobs[a.serial].plan_pivots;
          a.rd_err_sent = 0;
          a.hinted = 0;
          if (!in_abort) seq_active.push_back(a);
        end
      end
      if ($urandom_range(0, 999) < hold_permille) seq_hold = !seq_hold;
      job_start_ready <= seq_active.size() < 2 && !seq_hold && $urandom_range(0, 99) >= stall_pct;

      if (!in_abort && seq_active.size() > 0) begin
        active_t a;
        a = seq_active[0];
        if (cycle == a.hint_at && !(fail_hint_drop && a.rd_err_sent)) begin
          fetch_hint      <= 1'b1;
          fetch_hint_slot <= 2'(a.slot);
          seq_active[0].hinted = 1;
        end
        if (a.pivots_left > 0 && $urandom_range(0, 7) == 0) begin
          pivot_valid <= 1'b1;
          pivot_slot  <= a.slot;
          jobs[a.serial].pivots++;
          seq_active[0].pivots_left--;
        end else if (jobs[a.serial].plan_rd_err && $urandom_range(0, 15) == 0 &&
                     (!a.rd_err_sent || $urandom_range(0, 3) == 0)) begin
          logic [1:0] stream, resp;
          logic [63:0] addr;
          stream = $urandom_range(1, 2);
          resp = $urandom_range(2, 3);
          addr = {$urandom, $urandom};
          rd_err_valid  <= 1'b1;
          rd_err_slot   <= a.slot;
          rd_err_stream <= stream;
          rd_err_resp   <= resp;
          rd_err_addr   <= addr;
          if (!jobs[a.serial].rd_err) begin
            jobs[a.serial].rd_err = 1;
            jobs[a.serial].rd_detail = {stream, resp};
            jobs[a.serial].rd_addr = addr;
          end
          seq_active[0].rd_err_sent = 1;
        end else if (cycle >= a.end_at && a.pivots_left == 0 &&
                     (a.rd_err_sent || !jobs[a.serial].plan_rd_err)) begin
          wr_queue.push_back(a);
          void'(seq_active.pop_front());
          if (wr_queue.size() == 1) wr_wait = $urandom_range(1, 40);
        end
      end

      // Data write responses of dispatched jobs, also under abort until the write side is quiet
      if (!flush && !(abort && wr_quiet) && seq_active.size() + wr_queue.size() > 0 &&
          $urandom_range(0, 11) == 0) begin
        active_t a;
        int pick;
        pick = $urandom_range(0, seq_active.size() + wr_queue.size() - 1);
        a = pick < seq_active.size() ? seq_active[pick] : wr_queue[pick-seq_active.size()];
        if (!(wr_job_done_valid && wr_job_done_slot == a.slot)) begin
          wr_resp_valid <= 1'b1;
          wr_resp_slot  <= a.slot;
          wr_llr_bytes[32*a.slot+:32] <= wr_llr_bytes[32*a.slot+:32] + $urandom_range(0, 1536);
        end
      end

      // Report write completion in order
      if (!in_abort && wr_queue.size() > 0 && !wr_job_done_valid) begin
        if (wr_wait > 0) wr_wait--;
        else begin
          active_t a;
          a = wr_queue.pop_front();
          // job_fail marks exactly the jobs that saw a read error
          if (job_fail[a.slot] !== jobs[a.serial].rd_err)
            fail($sformatf("job %0d job_fail %b, read error %0d", a.serial, job_fail[a.slot],
                           jobs[a.serial].rd_err));
          wr_job_done_valid <= 1'b1;
          wr_job_done_slot  <= a.slot;
          wr_job_done_err   <= jobs[a.serial].plan_wr_err;
          wr_job_err_resp   <= jobs[a.serial].plan_wr_err ? 2'($urandom_range(2, 3)) : 2'd0;
          wr_job_err_addr   <= jobs[a.serial].plan_wr_err ? {$urandom, $urandom} : 64'd0;
          wr_job_llr_bytes  <= $urandom;
          wr_llr_bytes[32*a.slot+:32] <= '0;
          wr_wait = $urandom_range(1, 40);
        end
      end
      if (wr_job_done_valid) begin
        int serial;
        serial = serial_of_slot(wr_job_done_slot);
        jobs[serial].wr_done = 1;
        jobs[serial].wr_err = wr_job_done_err;
        jobs[serial].wr_resp = wr_job_err_resp;
        jobs[serial].wr_addr = wr_job_err_addr;
        jobs[serial].llr_bytes = wr_job_llr_bytes;
      end
      if (wr_resp_valid) begin
        int serial;
        serial = serial_of_slot(wr_resp_slot);
        jobs[serial].wrote = 1;
        jobs[serial].resp_cycle = cycle;
      end
    end
  end

  // Count fetches made while a failed job without a hint still has its entry
  always @(posedge clk) begin
    if (rst_n && u_sched.fetch_alloc) begin
      bit early;
      early = 0;
      foreach (seq_active[i])
        if (jobs[seq_active[i].serial].rd_err && !seq_active[i].hinted && job_fail[seq_active[i].slot])
          early = 1;
      foreach (wr_queue[i])
        if (jobs[wr_queue[i].serial].rd_err && !wr_queue[i].hinted && job_fail[wr_queue[i].slot])
          early = 1;
      if (early) early_fetches++;
    end
  end

  // Quiet flags follow the models; each unit drains within a few cycles of abort
  int quiet_delay;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_quiet  <= 1'b1;
      seq_quiet <= 1'b1;
      dem_quiet <= 1'b1;
      wr_quiet  <= 1'b1;
      quiet_delay = 0;
    end else if (abort) begin
      if (quiet_delay > 0) quiet_delay--;
      rd_quiet  <= fetch_queue.size() == 0 && quiet_delay == 0;
      seq_quiet <= quiet_delay < 3;
      dem_quiet <= quiet_delay < 5;
      wr_quiet  <= quiet_delay == 0;
    end else begin
      quiet_delay = $urandom_range(0, 60);
      rd_quiet  <= 1'b0;
      seq_quiet <= 1'b0;
      dem_quiet <= 1'b0;
      wr_quiet  <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion record port and scoreboard
  // ---------------------------------------------------------------------------

  int cpl_index;              // completion ring producer as the testbench tracks it
  int cpl_sw_cons;
  int cpl_resp_wait;
  bit cpl_pending;
  bit cpl_pending_err;
  int records;
  int records_by_status[8];
  int pivot_total;
  logic [31:0] last_tag;
  logic [16:0] last_status;
  int fatal_expected_index;
  int fatal_expected_cause;
  bit cpl_killed;             // a record write failed; no record may follow
  longint cpl_err_cycle;
  longint cpl_issue_cycle;    // first cycle of the pending record request
  bit     cpl_valid_prev;
  longint cycles_worst;
  int     aborted_with_data;  // ABORTED records of jobs that had written data

  // Note when the record request rises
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
      cpl_killed = 0;
    end else begin
      cpl_done_valid <= 1'b0;
      cpl_ready <= $urandom_range(0, 99) >= stall_pct;
      if (cpl_valid && cpl_ready) begin
        int serial;
        int exp_status, exp_detail;
        logic [63:0] exp_addr;
        if (cpl_pending) fail("second completion record before the response");
        if (cpl_killed) fail("completion record after a failed record write");
        if (((cpl_index + 1) % (1 << cpl_log2)) == cpl_sw_cons)
          fail("completion record written into a full ring");
        if (cpl_addr != CPL_BASE + 64 * cpl_index)
          fail($sformatf("record address %h, expected %h", cpl_addr, CPL_BASE + 64 * cpl_index));
        if (cpl_expect_serial.size() == 0) begin
          fail("completion record with no job outstanding");
          serial = 0;
        end else serial = cpl_expect_serial.pop_front();

        // Expected status from the events of the job, in priority order
        exp_detail = 0;
        exp_addr = 0;
        if (jobs[serial].field != 0) begin
          exp_status = `VMD_ST_DESC_INVALID;
          exp_detail = jobs[serial].field;
        end else if (jobs[serial].rd_err) begin
          exp_status = `VMD_ST_READ_ERROR;
          exp_detail = jobs[serial].rd_detail;
          exp_addr = {jobs[serial].rd_addr[63:6], 6'd0};
        end else if (jobs[serial].wr_done && jobs[serial].wr_err) begin
          exp_status = `VMD_ST_WRITE_ERROR;
          exp_detail = {2'd3, jobs[serial].wr_resp};
          exp_addr = jobs[serial].wr_addr;
        end else if (!jobs[serial].wr_done) begin
          exp_status = `VMD_ST_ABORTED;
        end else exp_status = `VMD_ST_OK;

        if (cpl_data[`VMD_C_TAG] != TAG_BASE + serial)
          fail($sformatf("record tag %h, expected %h", cpl_data[`VMD_C_TAG], TAG_BASE + serial));
        if (cpl_data[`VMD_C_STATUS] != exp_status)
          fail($sformatf("job %0d status %0d, expected %0d", serial, cpl_data[`VMD_C_STATUS], exp_status));
        if (cpl_data[`VMD_C_DETAIL] != exp_detail)
          fail($sformatf("job %0d detail %0d, expected %0d", serial, cpl_data[`VMD_C_DETAIL], exp_detail));
        if (cpl_data[`VMD_C_ERROR_ADDR] != exp_addr)
          fail($sformatf("job %0d error address %h, expected %h", serial, cpl_data[`VMD_C_ERROR_ADDR], exp_addr));
        if (cpl_data[`VMD_C_DESC_INDEX] != jobs[serial].ring_index)
          fail($sformatf("job %0d ring index %0d, expected %0d", serial, cpl_data[`VMD_C_DESC_INDEX], jobs[serial].ring_index));
        if (cpl_data[`VMD_C_PIVOT_BLOCKS] != jobs[serial].pivots)
          fail($sformatf("job %0d pivots %0d, expected %0d", serial, cpl_data[`VMD_C_PIVOT_BLOCKS], jobs[serial].pivots));
        if (cpl_data[`VMD_C_FLAGS] != (jobs[serial].pivots != 0))
          fail($sformatf("job %0d flags %0d", serial, cpl_data[`VMD_C_FLAGS]));
        if (cpl_data[`VMD_C_LLR_BYTES] !=
            (jobs[serial].wr_done || jobs[serial].wrote ? jobs[serial].llr_bytes : 0))
          fail($sformatf("job %0d llr bytes %0d, expected %0d", serial, cpl_data[`VMD_C_LLR_BYTES],
                         jobs[serial].wr_done || jobs[serial].wrote ? jobs[serial].llr_bytes : 0));
        if (exp_status == `VMD_ST_ABORTED && jobs[serial].wrote) aborted_with_data++;
        if (cpl_data[`VMD_C_CYCLES] == 0) fail($sformatf("job %0d cycles zero", serial));
        // CYCLES ends at the last data write response, or at the record for a job without data
        begin
          longint expected, delta;
          expected = (jobs[serial].wrote ? jobs[serial].resp_cycle : cpl_issue_cycle) -
                     jobs[serial].req_cycle;
          delta = longint'(cpl_data[`VMD_C_CYCLES]) - expected;
          if (delta < 0) delta = -delta;
          if (delta > cycles_worst) cycles_worst = delta;
          if (delta > 1)
            fail($sformatf("job %0d cycles %0d, expected %0d", serial, cpl_data[`VMD_C_CYCLES],
                           expected));
        end
        if (cpl_data[511:256] != 0 || cpl_data[95:80] != 0 || cpl_data[63:56] != 0)
          fail($sformatf("job %0d reserved record bytes not zero", serial));
        if (jobs[serial].completed) fail($sformatf("job %0d completed twice", serial));
        jobs[serial].completed = 1;

        cpl_pending = 1;
        cpl_pending_err = serial == cpl_err_job;
        cpl_resp_wait = $urandom_range(0, 30);
        if (cpl_pending_err) begin
          // FATAL_INDEX names the completion ring entry, which CPL_PROD still points at
          fatal_expected_cause = `VMD_FATAL_CPL_WRITE;
          fatal_expected_index = cpl_index;
        end else begin
          records++;
          records_by_status[exp_status]++;
          pivot_total += jobs[serial].pivots;
          last_tag = TAG_BASE + serial;
          last_status = {jobs[serial].pivots != 0, 8'(exp_detail), 8'(exp_status)};
          cpl_index = (cpl_index + 1) % (1 << cpl_log2);
        end
      end else if (cpl_pending) begin
        if (cpl_resp_wait > 0) cpl_resp_wait--;
        else begin
          cpl_done_valid <= 1'b1;
          cpl_done_err   <= cpl_pending_err;
          cpl_pending = 0;
          if (cpl_pending_err) begin
            cpl_killed = 1;
            cpl_err_cycle = cycle;
          end
        end
      end
    end
  end

  // A failed record write halts the block at once
  always @(posedge clk) begin
    if (rst_n && cpl_killed && fatal_valid && fatal_cause == `VMD_FATAL_CPL_WRITE &&
        cycle - cpl_err_cycle > 2)
      fail($sformatf("halt %0d cycles after the failed record write", cycle - cpl_err_cycle));
    if (rst_n && cpl_killed && cycle - cpl_err_cycle == 3 &&
        !u_regs.gen_page[0].u_page.halted_reg)
      fail("not halted two cycles after the failed record write");
  end

  // ---------------------------------------------------------------------------
  // Job stages met by an abort, for coverage
  // ---------------------------------------------------------------------------

  // Stages: 0 free entry, 1 fetch, 2 loaded or waiting, 3 computing, 4 invalid, 5 record ready
  int abort_state_seen[6];

  function automatic string slot_states();
    return $sformatf("%0d %0d %0d", u_sched.slot_state[0], u_sched.slot_state[1],
                     u_sched.slot_state[2]);
  endfunction

  task automatic note_abort_states();
    for (int e = 0; e < SLOTS; e++) begin
      case (u_sched.slot_state[e])
        0: abort_state_seen[0]++;
        1, 2: abort_state_seen[2]++;
        3: abort_state_seen[3]++;
        default: abort_state_seen[5]++;
      endcase
    end
    if (u_sched.u_fetch.fetch_state_reg != 0) abort_state_seen[1]++;
    if (u_sched.store_state[1:0] == 2'd3) abort_state_seen[2]++;
    for (int r = 0; r < 2; r++) begin
      if (u_sched.rec_busy[r] && u_sched.rec_invalid[r]) abort_state_seen[4]++;
      else if (u_sched.rec_ready[r]) abort_state_seen[5]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Software
  // ---------------------------------------------------------------------------

  int posted;
  int sw_prod;

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(address, data, 4'hF, resp);
    if (resp != `VMD_RESP_OKAY) fail($sformatf("write %h got response %0d", address, resp));
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(address, data, resp);
    if (resp != `VMD_RESP_OKAY) fail($sformatf("read %h got response %0d", address, resp));
  endtask

  task automatic reg_expect(input logic [11:0] address, input logic [31:0] value, input string name);
    logic [31:0] data;
    reg_read(address, data);
    if (data !== value) fail($sformatf("%s reads %h, expected %h", name, data, value));
  endtask

  // Post as many descriptors as the ring has room for
  task automatic post_descriptors();
    logic [31:0] cons;
    int room;
    reg_read(`VMD_REG_DESC_CONS, cons);
    room = ((1 << desc_log2) - 1) - ((sw_prod - int'(cons) + (1 << desc_log2)) % (1 << desc_log2));
    if (room > 0 && posted < job_total) begin
      int burst;
      burst = $urandom_range(1, room);
      for (int i = 0; i < burst && posted < job_total; i++) begin
        jobs[posted].ring_index = sw_prod;
        jobs[posted].posted = 1;
        ring_job[sw_prod] = posted;
        posted++;
        sw_prod = (sw_prod + 1) % (1 << desc_log2);
      end
      reg_write(`VMD_REG_DESC_PROD, sw_prod);
    end
  endtask

  // Consume completion records some time after they appear
  task automatic consume_records();
    logic [31:0] prod;
    reg_read(`VMD_REG_CPL_PROD, prod);
    if (int'(prod) != cpl_sw_cons && $urandom_range(0, 3) != 0) begin
      cpl_sw_cons = $urandom_range(0, 1) ? int'(prod) : (cpl_sw_cons + 1) % (1 << cpl_log2);
      reg_write(`VMD_REG_CPL_CONS, cpl_sw_cons);
    end
  endtask

  task automatic run_abort();
    logic [31:0] data;
    longint start;
    note_abort_states();
    reg_write(`VMD_REG_CTRL, 32'h3);
    start = cycle;
    do begin
      consume_records();
      reg_read(`VMD_REG_CTRL, data);
      if (cycle - start > 20000) begin
        fail("abort did not complete");
        break;
      end
    end while (data[`VMD_CTRL_ABORT]);
    if (data[`VMD_CTRL_ENABLE]) fail("ENABLE still set after abort");
    reg_read(`VMD_REG_STATUS, data);
    if (!data[`VMD_STATUS_ABORT_DONE]) fail("STATUS.ABORT_DONE not set after abort");
    if (!data[`VMD_STATUS_IDLE] || data[`VMD_STATUS_BUSY]) fail($sformatf("STATUS %h after abort", data));
    reg_read(`VMD_REG_IRQ_STATUS, data);
    if (!data[`VMD_IRQ_ABORT_DONE]) fail("IRQ ABORT_DONE not set after abort");
    if (!irq) fail("irq low with ABORT_DONE enabled");
    reg_write(`VMD_REG_IRQ_STATUS, 32'h4);
    sw_abort = 0;
    reg_write(`VMD_REG_CTRL, 32'h1);
    reg_read(`VMD_REG_STATUS, data);
    if (data[`VMD_STATUS_ABORT_DONE]) fail("ABORT_DONE not cleared by ENABLE");
  endtask

  // Count flushes that withdraw a descriptor request the read engine refused
  int withdrawn;
  always @(posedge clk) begin
    if (rst_n && flush && desc_req_valid) withdrawn <= withdrawn + 1;
  end

  // Models hold still from abort until flush
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      abort_seen <= 1'b0;
    end else if (abort && !abort_seen) begin
      abort_seen    <= 1'b1;
      desc_truncate <= $urandom_range(0, 1);
    end
  end

  // Plan every job, breaking each rule in turn
  int invalid_code;

  task automatic plan_jobs();
    jobs = new[job_total];
    for (int i = 0; i < job_total; i++) begin
      if ($urandom_range(0, 99) < invalid_pct) begin
        jobs[i].desc = make_invalid(i, invalid_code);
        invalid_code = invalid_code % 14 + 1;
      end
      else jobs[i].desc = make_valid(i);
      jobs[i].field = desc_field(jobs[i].desc, 1'b0);
      code_seen[jobs[i].field]++;
      jobs[i].plan_rd_err = $urandom_range(0, 99) < rd_err_pct;
      jobs[i].plan_wr_err = $urandom_range(0, 99) < wr_err_pct;
      jobs[i].plan_pivots = ($urandom_range(0, 99) < pivot_pct) ? $urandom_range(1, 6) : 0;
      jobs[i].plan_desc_err = i == desc_err_job;
    end
  endtask

  // Scoreboard of one run between resets
  task automatic clear_scoreboard();
    fetch_expect = 0;
    cpl_index = 0;
    cpl_sw_cons = 0;
    records = 0;
    pivot_total = 0;
    posted = 0;
    sw_prod = 0;
    sw_abort = 0;
    cpl_expect_serial.delete();
    ring_job.delete();
    foreach (records_by_status[i]) records_by_status[i] = 0;
  endtask

  task automatic program_rings();
    reg_write(`VMD_REG_DESC_BASE_LO, DESC_BASE[31:0]);
    reg_write(`VMD_REG_DESC_BASE_HI, DESC_BASE[63:32]);
    reg_write(`VMD_REG_DESC_SIZE, desc_log2);
    reg_write(`VMD_REG_CPL_BASE_LO, CPL_BASE[31:0]);
    reg_write(`VMD_REG_CPL_BASE_HI, CPL_BASE[63:32]);
    reg_write(`VMD_REG_CPL_SIZE, cpl_log2);
    reg_write(`VMD_REG_IRQ_ENABLE, 32'hF);
  endtask

  // Outputs that must stay low through reset and in the cycle it is released
  task automatic check_reset_outputs(input string when);
    if (desc_req_valid || job_start_valid || cpl_valid || flush || abort || desc_cons_inc ||
        cpl_event_valid || abort_done || fatal_valid || s_axil_awready || s_axil_wready ||
        s_axil_arready || s_axil_bvalid || s_axil_rvalid || irq)
      fail($sformatf("request or ready high %s", when));
  endtask

  // Reset in mid-traffic, then check the reset values and start a fresh run
  task automatic reset_mid_traffic();
    int length;
    length = $urandom_range(8, 20);
    $display("reset at cycle %0d for %0d cycles: %0d posted, %0d records, slots %0d %0d %0d",
             cycle, length, posted, records, u_sched.slot_state[0], u_sched.slot_state[1],
             u_sched.slot_state[2]);
    rst_n <= 1'b0;
    @(posedge clk);
    repeat (length) begin
      @(posedge clk);
      check_reset_outputs("during reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);
    check_reset_outputs("in the release cycle");
    clear_scoreboard();
    reg_expect(`VMD_REG_CTRL, 32'h0, "CTRL after reset");
    reg_expect(`VMD_REG_STATUS, 32'h1, "STATUS after reset");
    reg_expect(`VMD_REG_DESC_SIZE, 32'h1, "DESC_SIZE after reset");
    reg_expect(`VMD_REG_CPL_SIZE, 32'h1, "CPL_SIZE after reset");
    reg_expect(`VMD_REG_DESC_CONS, 32'h0, "DESC_CONS after reset");
    reg_expect(`VMD_REG_CPL_PROD, 32'h0, "CPL_PROD after reset");
    reg_expect(`VMD_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    reg_expect(`VMD_REG_CNT_JOBS, 32'h0, "CNT_JOBS after reset");
    reg_expect(`VMD_REG_LAST_TAG, 32'h0, "LAST_TAG after reset");
    if (u_sched.slot_free_vec != {SLOTS{1'b1}} || u_sched.rec_busy != 0)
      fail("job table or records not empty after reset");
    plan_jobs();
    program_rings();
    reg_write(`VMD_REG_CTRL, 32'h1);
  endtask

  initial begin
    logic [31:0] data;
    longint next_abort;
    int aborts_done;
    bit fatal_seen;
    int reset_count;
    longint reset_at;

    // Testbench state starts from known values; only the design starts random
    errors = 0;
    withdrawn = 0;
    cycles_worst = 0;
    aborted_with_data = 0;
    clear_scoreboard();
    foreach (code_seen[i]) code_seen[i] = 0;
    foreach (abort_state_seen[i]) abort_state_seen[i] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "normal";
    void'($urandom(seed));
    job_total = 60;
    desc_log2 = 3;
    cpl_log2 = 2;
    invalid_pct = 25;
    rd_err_pct = 10;
    wr_err_pct = 10;
    pivot_pct = 30;
    stall_pct = 30;
    desc_err_job = -1;
    cpl_err_job = -1;
    abort_count = 0;
    reset_count = 0;
    hold_permille = 0;
    fail_hint_drop = 0;
    early_fetches = 0;
    watchdog = 400000;
    fatal_expected_cause = 0;
    if (scenario == "desc_err") desc_err_job = $urandom_range(5, 40);
    if (scenario == "cpl_err") cpl_err_job = $urandom_range(5, 40);
    if (scenario == "abort") begin
      abort_count = 16;
      job_total = 120;
      hold_permille = 20;
    end
    if (scenario == "reset") begin
      reset_count = 3;
      job_total = 50;
    end
    if (scenario == "full") begin
      cpl_log2 = 1;
      desc_log2 = 1;
      stall_pct = 50;
    end
    if (scenario == "fail_fetch") begin
      // Read errors ahead of the hint, which the sequencer then never gives
      fail_hint_drop = 1;
      rd_err_pct = 50;
      invalid_pct = 5;
      cpl_log2 = 3;
    end
    $display("scenario %s seed %0d jobs %0d", scenario, seed, job_total);

    invalid_code = $urandom_range(1, 14);
    plan_jobs();

    // Reset with random traffic-free state
    rst_n = 1'b0;
    axil_idle();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    program_rings();

    // An abort while idle completes at once
    if (scenario == "abort") begin
      sw_abort = 1;
      run_abort();
    end
    reg_write(`VMD_REG_CTRL, 32'h1);

    next_abort = cycle + $urandom_range(200, 3000);
    aborts_done = 0;
    fatal_seen = 0;
    reset_at = $urandom_range(300, 4000);
    while (1) begin
      post_descriptors();
      consume_records();
      // Reset lands while jobs are in every stage; the cycle count restarts at 0
      if (reset_count > 0 && cycle >= reset_at) begin
        reset_mid_traffic();
        reset_count--;
        reset_at = $urandom_range(300, 4000);
      end
      if (aborts_done < abort_count && cycle >= next_abort) begin
        sw_abort = 1;
        run_abort();
        aborts_done++;
        next_abort = cycle + $urandom_range(100, 4000);
      end
      reg_read(`VMD_REG_STATUS, data);
      if (data[`VMD_STATUS_HALTED]) begin
        fatal_seen = 1;
        if (desc_err_job < 0 && cpl_err_job < 0) fail($sformatf("unexpected halt, STATUS %h", data));
        if (desc_err_job >= 0) begin
          // Halt only after the jobs ahead of the failing descriptor have completed
          if (cpl_expect_serial.size() != 0) fail("halted with jobs still outstanding");
          if (data[`VMD_STATUS_FATAL_MSB:`VMD_STATUS_FATAL_LSB] != `VMD_FATAL_DESC_READ)
            fail($sformatf("fatal cause %0d", data[5:4]));
          if (data[31:16] != jobs[desc_err_job].ring_index)
            fail($sformatf("fatal index %0d, expected %0d", data[31:16], jobs[desc_err_job].ring_index));
          reg_expect(`VMD_REG_DESC_CONS, jobs[desc_err_job].ring_index, "DESC_CONS after fetch error");
          for (int i = desc_err_job; i < job_total; i++)
            if (jobs[i].completed) fail($sformatf("job %0d completed after the failed fetch", i));
        end else begin
          if (data[5:4] != `VMD_FATAL_CPL_WRITE) fail($sformatf("fatal cause %0d", data[5:4]));
          if (data[31:16] != fatal_expected_index)
            fail($sformatf("fatal index %0d, expected %0d", data[31:16], fatal_expected_index));
        end
        if (data[`VMD_STATUS_IDLE] == 0 && desc_err_job >= 0) fail("not idle after the fetch halt");
        reg_read(`VMD_REG_IRQ_STATUS, data);
        if (!data[`VMD_IRQ_FATAL]) fail("IRQ FATAL not set");
        reg_read(`VMD_REG_CTRL, data);
        if (data[`VMD_CTRL_ENABLE]) fail("ENABLE still set after halt");
        break;
      end
      if (posted == job_total && cpl_expect_serial.size() == 0 && fetch_queue.size() == 0) begin
        bit all_done;
        all_done = 1;
        for (int i = 0; i < job_total; i++) if (!jobs[i].completed) all_done = 0;
        if (all_done) break;
      end
      if (cycle > watchdog) begin
        fail($sformatf("watchdog: %0d of %0d jobs posted, %0d records, %0d outstanding", posted,
                       job_total, records, cpl_expect_serial.size()));
        $display("  entries %s fetch %0d cpl %0d drain %0d records busy %b ready %b store %0d",
                 slot_states(), u_sched.u_fetch.fetch_state_reg, u_sched.u_cpl.cpl_state_reg,
                 u_sched.drain_state_reg, u_sched.rec_busy, u_sched.rec_ready,
                 u_sched.store_state);
        $display("  seq %0d wr %0d fetch queue %0d cpl_prod %0d cpl_cons %0d sw %0d space %0d",
                 seq_active.size(), wr_queue.size(), fetch_queue.size(), cpl_prod, cpl_cons,
                 cpl_sw_cons, u_sched.cpl_space_reg);
        break;
      end
    end

    // Cpl write error: the jobs in flight drain as in an abort and get no record
    if (cpl_err_job >= 0) begin
      longint start;
      start = cycle;
      do begin
        consume_records();
        reg_read(`VMD_REG_STATUS, data);
      end while (!data[`VMD_STATUS_IDLE] && cycle - start < 50000);
      if (!data[`VMD_STATUS_IDLE]) fail("block never idle after the record error");
      repeat (20) @(posedge clk);
      $display("jobs stopped without a record: %0d", cpl_expect_serial.size());
      reg_expect(`VMD_REG_CPL_PROD, cpl_index, "CPL_PROD after record error");
      reg_expect(`VMD_REG_DESC_CONS, fetch_expect, "DESC_CONS after record error");
      reg_expect(`VMD_REG_CTRL, 0, "CTRL after record error");
      cpl_expect_serial.delete();
    end

    // Final register state once the last response has landed
    while (cpl_pending) @(posedge clk);
    repeat (20) @(posedge clk);
    reg_expect(`VMD_REG_CNT_JOBS, records, "CNT_JOBS");
    reg_expect(`VMD_REG_CNT_DESC_INV, records_by_status[`VMD_ST_DESC_INVALID], "CNT_DESC_INV");
    reg_expect(`VMD_REG_CNT_READ_ERR, records_by_status[`VMD_ST_READ_ERROR], "CNT_READ_ERR");
    reg_expect(`VMD_REG_CNT_WRITE_ERR, records_by_status[`VMD_ST_WRITE_ERROR], "CNT_WRITE_ERR");
    reg_expect(`VMD_REG_CNT_ABORTED, records_by_status[`VMD_ST_ABORTED], "CNT_ABORTED");
    reg_expect(`VMD_REG_CNT_PIVOT, pivot_total, "CNT_PIVOT");
    if (records > 0) begin
      reg_expect(`VMD_REG_LAST_TAG, last_tag, "LAST_TAG");
      reg_expect(`VMD_REG_LAST_STATUS, {15'd0, last_status}, "LAST_STATUS");
    end
    reg_expect(`VMD_REG_CPL_PROD, cpl_index, "CPL_PROD");
    reg_read(`VMD_REG_STATUS, data);
    if (!data[`VMD_STATUS_IDLE] || data[`VMD_STATUS_BUSY]) fail($sformatf("STATUS %h at the end", data));
    if ((desc_err_job >= 0 || cpl_err_job >= 0) && !fatal_seen) fail("fatal halt never seen");

    $display("largest CYCLES difference from the last data response or the record: %0d", cycles_worst);
    $display("aborted jobs that had written data: %0d", aborted_with_data);
    if (fail_hint_drop) begin
      $display("fetches while a failed job without a hint held its entry: %0d", early_fetches);
      if (early_fetches == 0) fail("no fetch came before a failed job without a hint had drained");
    end
    $display("records %0d: ok %0d invalid %0d read_err %0d write_err %0d aborted %0d, pivots %0d, cycles %0d",
             records, records_by_status[0], records_by_status[1], records_by_status[2],
             records_by_status[3], records_by_status[4], pivot_total, cycle);
    $write("field codes planned:");
    for (int c = 0; c < 15; c++) $write(" %0d:%0d", c, code_seen[c]);
    $display("");
    if (scenario == "abort") begin
      for (int st = 1; st < 6; st++)
        if (abort_state_seen[st] == 0) $display("note: no abort met a slot in state %0d", st);
      $display("descriptor requests withdrawn by flush: %0d", withdrawn);
      $display("slot states at abort: free %0d fetch %0d ready %0d run %0d invalid %0d done %0d",
               abort_state_seen[0], abort_state_seen[1], abort_state_seen[2], abort_state_seen[3],
               abort_state_seen[4], abort_state_seen[5]);
    end
    if (errors == 0) $display("PASS: job_sched %s seed %0d", scenario, seed);
    else $fatal(1, "FAIL: job_sched %s seed %0d, %0d errors", scenario, seed, errors);
    $finish;
  end

`endif

endmodule
