// Behavioral AXI4 memory
//
// Parameters: READ_LATENCY (cycles from the AR handshake to the first R
// beat, 300), WRITE_LATENCY (cycles from WLAST to BVALID, 300, or the
// plusarg +wr_latency), MAX_READS (bursts accepted and not yet answered, 64),
// MAX_WRITES (64), BACKPRESSURE (percent of cycles each channel stalls, 0)
// and SEED. After the latency a burst returns one beat per cycle, and bursts
// are fully pipelined.
//
// Tasks and functions: load(path) and dump(path) for the hex image format,
// set_read_latency, set_write_latency, set_backpressure, reseed,
// set_channel_stall(channel, percent) to stall one of AR, R, AW, W and B at
// its own rate, set_stall_run(channel, cycles) to hold each stall of a
// channel for a run of cycles (1 by default),
// inject_rresp(address, resp) and inject_bresp(address, resp)
// for the beat holding that byte, clear_written and byte_written for the
// record of every byte written. Bytes of bursts answered with an error are
// also kept in failed_written, and first_failed_write holds the first data
// byte of the first such burst in response order. The image is the public
// object "image", and "written" holds one strobe mask per beat.
//
// Protocol faults (4 KB crossing, WLAST position, size and burst type,
// unaligned address, valid dropped or payload changed before ready) print
// a FAIL line and count in protocol_errors. A test that provokes them on
// purpose clears fail_on_error first. While rst_n is low every transaction
// in flight is dropped and the memory contents stay.

module vmd_axi_mem #(
    parameter int READ_LATENCY  = 300,
    parameter int WRITE_LATENCY = 300,
    parameter int MAX_READS     = 64,
    parameter int MAX_WRITES    = 64,
    parameter int BACKPRESSURE  = 0,
    parameter int SEED          = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [ 3:0] s_axi_arid,
    input  logic [63:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,

    output logic [  3:0] s_axi_rid,
    output logic [511:0] s_axi_rdata,
    output logic [  1:0] s_axi_rresp,
    output logic         s_axi_rlast,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready,

    input  logic [ 3:0] s_axi_awid,
    input  logic [63:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,

    input  logic [511:0] s_axi_wdata,
    input  logic [ 63:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,

    output logic [3:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic       s_axi_bvalid,
    input  logic       s_axi_bready
);

  import vmd_tb_pkg::*;

  localparam logic [2:0] SIZE_BEAT = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int W_QUEUE_DEPTH = 64;

  typedef struct {
    logic [3:0]      id;
    longint unsigned address;
    int              beats;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strobe;
    logic         last;
  } write_beat_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
  } response_t;

  hex_image                image = new();
  beat_mask_t              written                       [longint unsigned];
  logic            [  1:0] rresp_inject                  [longint unsigned];
  logic            [  1:0] bresp_inject                  [longint unsigned];

  int                      read_latency = READ_LATENCY;
  int                      write_latency = WRITE_LATENCY;
  int                      backpressure = BACKPRESSURE;
  int                      ar_stall = -1;
  int                      r_stall = -1;
  int                      aw_stall = -1;
  int                      w_stall = -1;
  int                      b_stall = -1;
  int                      stall_run                     [5] = '{1, 1, 1, 1, 1};
  int                      stall_left                    [5] = '{0, 0, 0, 0, 0};
  beat_mask_t              failed_written                [longint unsigned];
  longint                  first_failed_write = -1;
  bit                      fail_on_error = 1;
  int                      protocol_errors = 0;

  // Statistics for the testbench
  int                      reads_outstanding = 0;
  int                      max_reads_outstanding = 0;
  longint unsigned         read_bursts = 0;
  longint unsigned         read_beats = 0;
  longint unsigned         write_bursts = 0;
  longint unsigned         write_beats = 0;
  longint unsigned         cycle = 0;

  burst_t                  read_queue                    [$];
  int                      read_beat = 0;
  burst_t                  write_queue                   [$];
  int                      write_beat = 0;
  logic            [  1:0] write_resp = RESP_OKAY;
  longint unsigned         burst_index                   [$];
  logic            [ 63:0] burst_strobe                  [$];
  write_beat_t             data_queue                    [$];
  response_t               response_queue                [$];
  random_source            rng = new(SEED);

  // Previous-cycle stall state for the stability checks
  logic                    ar_held = 0;
  logic            [ 79:0] ar_payload = '0;
  logic                    aw_held = 0;
  logic            [ 79:0] aw_payload = '0;
  logic                    w_held = 0;
  logic            [576:0] w_payload = '0;

  // Take the write latency from the command line
  initial begin
    int cycles;
    if ($value$plusargs("wr_latency=%d", cycles)) write_latency = cycles;
    $display("vmd_axi_mem: read latency %0d, write latency %0d cycles", read_latency,
             write_latency);
  end

  // Load and dump the image
  function automatic int load(string path);
    return image.load(path);
  endfunction

  function automatic void dump(string path);
    image.dump(path);
  endfunction

  // Change timing and randomness
  function automatic void set_read_latency(int cycles);
    read_latency = cycles;
  endfunction

  function automatic void set_write_latency(int cycles);
    write_latency = cycles;
  endfunction

  function automatic void set_backpressure(int percent);
    backpressure = percent;
  endfunction

  // A negative percent returns the channel to the common figure
  function automatic void set_channel_stall(string channel, int percent);
    case (channel)
      "ar": ar_stall = percent;
      "r": r_stall = percent;
      "aw": aw_stall = percent;
      "w": w_stall = percent;
      "b": b_stall = percent;
      default: protocol_error($sformatf("no channel %s to stall", channel));
    endcase
  endfunction

  function automatic int stall(int channel_percent);
    return channel_percent < 0 ? backpressure : channel_percent;
  endfunction

  // Channel index of the stall runs: AR, R, AW, W, B
  function automatic int channel_index(string channel);
    case (channel)
      "ar": return 0;
      "r": return 1;
      "aw": return 2;
      "w": return 3;
      "b": return 4;
      default: return -1;
    endcase
  endfunction

  // A run of 1 draws every cycle afresh, which is the default behaviour
  function automatic void set_stall_run(string channel, int cycles);
    if (channel_index(channel) < 0 || cycles < 1)
      protocol_error($sformatf("no stall run of %0d cycles on channel %s", cycles, channel));
    else stall_run[channel_index(channel)] = cycles;
  endfunction

  // Draw a stall, or continue the run of one already drawn
  function automatic bit stalled(int channel, int channel_percent);
    if (stall_left[channel] > 0) begin
      stall_left[channel]--;
      return 1;
    end
    if (!rng.chance(stall(channel_percent))) return 0;
    stall_left[channel] = stall_run[channel] - 1;
    return 1;
  endfunction

  function automatic void reseed(longint unsigned seed);
    rng = new(seed);
  endfunction

  // Inject a response on the beat holding a byte
  function automatic void inject_rresp(longint unsigned address, logic [1:0] resp);
    rresp_inject[address>>6] = resp;
  endfunction

  function automatic void inject_bresp(longint unsigned address, logic [1:0] resp);
    bresp_inject[address>>6] = resp;
  endfunction

  // Query the write record
  function automatic void clear_written();
    written.delete();
    failed_written.delete();
    first_failed_write = -1;
  endfunction

  function automatic bit byte_written(longint unsigned address);
    if (!written.exists(address >> 6)) return 0;
    return written[address>>6][address[5:0]];
  endfunction

  function automatic void protocol_error(string message);
    protocol_errors++;
    if (fail_on_error) $display("FAIL: vmd_axi_mem at cycle %0d: %s", cycle, message);
    else $display("vmd_axi_mem at cycle %0d: expected fault: %s", cycle, message);
  endfunction

  // Check one address request
  function automatic void check_request(string channel, longint unsigned address, int beats,
                                        logic [2:0] size, logic [1:0] burst);
    if (size != SIZE_BEAT) protocol_error($sformatf("%s size %0d, expected 6", channel, size));
    if (burst != BURST_INCR)
      protocol_error($sformatf("%s burst type %0d, expected INCR", channel, burst));
    if (address[5:0] != 0)
      protocol_error($sformatf("%s address %h not 64-byte aligned", channel, address));
    if ((address & 64'hFFF) + beats * BEAT_BYTES > 4096)
      protocol_error($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, address,
                               beats));
  endfunction

  // Keep the bytes of a burst answered with an error
  function automatic void record_failed_burst();
    foreach (burst_index[i]) begin
      if (!failed_written.exists(burst_index[i])) failed_written[burst_index[i]] = '0;
      failed_written[burst_index[i]] |= burst_strobe[i];
      if (first_failed_write < 0 && burst_strobe[i] != 0) begin
        for (int b = BEAT_BYTES - 1; b >= 0; b--)
          if (burst_strobe[i][b]) first_failed_write = (burst_index[i] << 6) + b;
      end
    end
  endfunction

  function automatic bit byte_failed(longint unsigned address);
    if (!failed_written.exists(address >> 6)) return 0;
    return failed_written[address>>6][address[5:0]];
  endfunction

  // Apply the W beats that have their AW
  function automatic void apply_writes();
    burst_t          burst;
    write_beat_t     beat;
    longint unsigned index;
    beat_t           stored;

    while (write_queue.size() != 0 && data_queue.size() != 0) begin
      burst  = write_queue[0];
      beat   = data_queue.pop_front();
      index  = (burst.address >> 6) + write_beat;
      stored = image.get_beat(index);
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (beat.strobe[b]) stored[8*b+:8] = beat.data[8*b+:8];
      end
      image.beats[index] = stored;
      if (!written.exists(index)) written[index] = '0;
      written[index] |= beat.strobe;
      if (bresp_inject.exists(index) && write_resp == RESP_OKAY) write_resp = bresp_inject[index];
      burst_index.push_back(index);
      burst_strobe.push_back(beat.strobe);
      write_beats++;

      if (beat.last != (write_beat == burst.beats - 1))
        protocol_error($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at %h", beat.last,
                                 write_beat, burst.beats, burst.address));

      // Close the burst on its counted length
      if (write_beat == burst.beats - 1) begin
        response_queue.push_back('{id: burst.id, resp: write_resp, due: cycle + write_latency});
        if (write_resp != RESP_OKAY) record_failed_burst();
        burst_index.delete();
        burst_strobe.delete();
        void'(write_queue.pop_front());
        write_beat = 0;
        write_resp = RESP_OKAY;
      end else begin
        write_beat++;
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Drop everything in flight
      read_queue.delete();
      write_queue.delete();
      data_queue.delete();
      response_queue.delete();
      read_beat = 0;
      write_beat = 0;
      write_resp = RESP_OKAY;
      burst_index.delete();
      burst_strobe.delete();
      reads_outstanding = 0;
      foreach (stall_left[i]) stall_left[i] = 0;
      ar_held = 0;
      aw_held = 0;
      w_held = 0;
      s_axi_arready <= 0;
      s_axi_awready <= 0;
      s_axi_wready <= 0;
      s_axi_rvalid <= 0;
      s_axi_bvalid <= 0;
      s_axi_rlast <= 0;
      s_axi_rresp <= RESP_OKAY;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_bid <= '0;
      s_axi_bresp <= RESP_OKAY;
    end else begin
      // Check payload stability while stalled
      if (ar_held && (!s_axi_arvalid || ar_payload != {s_axi_arid, s_axi_araddr, s_axi_arlen,
                                                       s_axi_arsize, s_axi_arburst}))
        protocol_error("AR valid dropped or payload changed before ready");
      if (aw_held && (!s_axi_awvalid || aw_payload != {s_axi_awid, s_axi_awaddr, s_axi_awlen,
                                                       s_axi_awsize, s_axi_awburst}))
        protocol_error("AW valid dropped or payload changed before ready");
      if (w_held && (!s_axi_wvalid || w_payload != {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
        protocol_error("W valid dropped or payload changed before ready");
      ar_held = s_axi_arvalid && !s_axi_arready;
      ar_payload = {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst};
      aw_held = s_axi_awvalid && !s_axi_awready;
      aw_payload = {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst};
      w_held = s_axi_wvalid && !s_axi_wready;
      w_payload = {s_axi_wdata, s_axi_wstrb, s_axi_wlast};

      // Accept read and write requests
      if (s_axi_arvalid && s_axi_arready) begin
        check_request("AR", s_axi_araddr, s_axi_arlen + 1, s_axi_arsize, s_axi_arburst);
        read_queue.push_back('{id: s_axi_arid, address: s_axi_araddr, beats: s_axi_arlen + 1,
                             due: cycle + read_latency});
        read_bursts++;
      end
      if (s_axi_awvalid && s_axi_awready) begin
        check_request("AW", s_axi_awaddr, s_axi_awlen + 1, s_axi_awsize, s_axi_awburst);
        write_queue.push_back('{id: s_axi_awid, address: s_axi_awaddr, beats: s_axi_awlen + 1,
                              due: 0});
        write_bursts++;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        data_queue.push_back('{data: s_axi_wdata, strobe: s_axi_wstrb, last: s_axi_wlast});
      end

      // Retire the R and B beats taken at this edge
      if (s_axi_rvalid && s_axi_rready) begin
        read_beats++;
        if (s_axi_rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (s_axi_bvalid && s_axi_bready) void'(response_queue.pop_front());

      apply_writes();
      reads_outstanding = read_queue.size();
      if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;

      // Present the next R beat
      if (!s_axi_rvalid || s_axi_rready) begin
        if (read_queue.size() != 0 && cycle >= read_queue[0].due &&
            !stalled(1, r_stall)) begin
          longint unsigned index;
          index = (read_queue[0].address >> 6) + read_beat;
          s_axi_rvalid <= 1;
          s_axi_rid <= read_queue[0].id;
          s_axi_rdata <= image.get_beat(index);
          s_axi_rresp <= rresp_inject.exists(index) ? rresp_inject[index] : RESP_OKAY;
          s_axi_rlast <= read_beat == read_queue[0].beats - 1;
        end else begin
          s_axi_rvalid <= 0;
        end
      end

      // Present the next B response
      if (!s_axi_bvalid || s_axi_bready) begin
        if (response_queue.size() != 0 && cycle >= response_queue[0].due && !stalled(
                4, b_stall
            )) begin
          s_axi_bvalid <= 1;
          s_axi_bid <= response_queue[0].id;
          s_axi_bresp <= response_queue[0].resp;
        end else begin
          s_axi_bvalid <= 0;
        end
      end

      // Offer ready for the next cycle
      s_axi_arready <= read_queue.size() < MAX_READS && !stalled(0, ar_stall);
      s_axi_awready <= write_queue.size() < MAX_WRITES && !stalled(2, aw_stall);
      s_axi_wready  <= data_queue.size() < W_QUEUE_DEPTH && !stalled(3, w_stall);
    end
  end

endmodule
