// AXI4-Lite master driver
//
// Tasks write(address, data, strobe, resp) and read(address, data, resp)
// run one access each, with random valid and ready delays of 0 to
// max_delay cycles from a seeded generator. A clocked engine drives the
// bus, because Verilator 5.052 resumes a task after @(posedge clk) with the
// edge's nonblocking updates already applied, so a task cannot sample a
// handshake itself. An access asked for while rst_n is low starts at the
// first edge that sees rst_n high, so with max_delay 0 its valid is high in
// the first cycle after reset. An access cut off by reset sets lost, and
// one that waits past timeout cycles prints a FAIL line.

module vmd_axil_master #(
    parameter int SEED = 1
) (
    input logic clk,
    input logic rst_n,

    output logic [11:0] m_axil_awaddr,
    output logic [ 2:0] m_axil_awprot,
    output logic        m_axil_awvalid,
    input  logic        m_axil_awready,
    output logic [31:0] m_axil_wdata,
    output logic [ 3:0] m_axil_wstrb,
    output logic        m_axil_wvalid,
    input  logic        m_axil_wready,
    input  logic [ 1:0] m_axil_bresp,
    input  logic        m_axil_bvalid,
    output logic        m_axil_bready,
    output logic [11:0] m_axil_araddr,
    output logic [ 2:0] m_axil_arprot,
    output logic        m_axil_arvalid,
    input  logic        m_axil_arready,
    input  logic [31:0] m_axil_rdata,
    input  logic [ 1:0] m_axil_rresp,
    input  logic        m_axil_rvalid,
    output logic        m_axil_rready
);

  import vmd_tb_pkg::*;

  int                  max_delay = 3;
  int                  timeout = 10000;
  random_source        rng = new(SEED);
  int                  accesses = 0;
  bit                  lost = 0;

  // Request from the tasks to the engine
  bit                  pending = 0;
  bit                  active = 0;
  bit                  done = 0;
  bit                  is_write;
  logic         [11:0] request_address;
  logic         [31:0] request_data;
  logic         [ 3:0] request_strobe;
  logic         [31:0] result_data;
  logic         [ 1:0] result_resp;

  // Engine state
  int                  address_wait;
  int                  data_wait;
  int                  response_wait;
  bit                  address_done;
  bit                  data_done;
  int                  waited;

  initial begin
    m_axil_awaddr  = '0;
    m_axil_awprot  = '0;
    m_axil_awvalid = 0;
    m_axil_wdata   = '0;
    m_axil_wstrb   = '0;
    m_axil_wvalid  = 0;
    m_axil_bready  = 0;
    m_axil_araddr  = '0;
    m_axil_arprot  = '0;
    m_axil_arvalid = 0;
    m_axil_rready  = 0;
  end

  function automatic void reseed(longint unsigned seed);
    rng = new(seed);
  endfunction

  function automatic void finish(bit cut_off);
    lost = cut_off;
    pending = 0;
    active = 0;
    done = 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (active) finish(1);
      m_axil_awvalid <= 0;
      m_axil_wvalid  <= 0;
      m_axil_bready  <= 0;
      m_axil_arvalid <= 0;
      m_axil_rready  <= 0;
    end else begin
      // Start a new access
      if (pending && !active) begin
        active = 1;
        address_wait = rng.range(0, max_delay);
        data_wait = is_write ? rng.range(0, max_delay) : 0;
        response_wait = rng.range(0, max_delay);
        address_done = 0;
        data_done = !is_write;
        waited = 0;
      end else if (active) begin
        // Take the handshakes of this edge
        if (m_axil_awvalid && m_axil_awready) address_done = 1;
        if (m_axil_arvalid && m_axil_arready) address_done = 1;
        if (m_axil_wvalid && m_axil_wready) data_done = 1;
        if (m_axil_bvalid && m_axil_bready) begin
          if (!(address_done && data_done))
            $display("FAIL: AXI4-Lite B response at %h before its address and data",
                     request_address);
          result_resp = m_axil_bresp;
          finish(0);
        end
        if (m_axil_rvalid && m_axil_rready) begin
          if (!address_done)
            $display("FAIL: AXI4-Lite R data at %h before its address", request_address);
          result_data = m_axil_rdata;
          result_resp = m_axil_rresp;
          finish(0);
        end
        if (address_wait > 0) address_wait--;
        if (data_wait > 0) data_wait--;
        if (response_wait > 0) response_wait--;
        waited++;
        if (active && waited == timeout) begin
          $display("FAIL: AXI4-Lite access to %h not answered in %0d cycles", request_address,
                   timeout);
          finish(1);
        end
      end

      // Drive the bus for the next cycle
      m_axil_awaddr  <= request_address;
      m_axil_araddr  <= request_address;
      m_axil_wdata   <= request_data;
      m_axil_wstrb   <= request_strobe;
      m_axil_awvalid <= active && is_write && !address_done && address_wait == 0;
      m_axil_wvalid  <= active && is_write && !data_done && data_wait == 0;
      m_axil_bready  <= active && is_write && response_wait == 0;
      m_axil_arvalid <= active && !is_write && !address_done && address_wait == 0;
      m_axil_rready  <= active && !is_write && response_wait == 0;
    end
  end

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobe, output logic [1:0] resp);
    wait (!pending);
    is_write = 1;
    request_address = address;
    request_data = data;
    request_strobe = strobe;
    done = 0;
    pending = 1;
    accesses++;
    wait (done);
    resp = result_resp;
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      output logic [1:0] resp);
    wait (!pending);
    is_write = 0;
    request_address = address;
    request_strobe = '0;
    done = 0;
    pending = 1;
    accesses++;
    wait (done);
    data = result_data;
    resp = result_resp;
  endtask

endmodule
