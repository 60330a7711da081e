// AXI4 read master checker

module vmd_axi_rd_checker #(
    parameter BURST_BEATS = 16,
    parameter MAX_OUTSTANDING = 32
) (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arlock,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_rid,
    input logic [511:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);

  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire [81:0] ar_payload = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot
  };

  // Bursts issued and not yet finished, with their lengths
  int outstanding;
  int burst_beats[$];
  int beat_in_burst;
  logic past_rst_n;
  logic primed = 1'b0;

  always @(posedge clk) begin
    past_rst_n <= rst_n;
    primed <= 1'b1;
    if (!rst_n) begin
      outstanding = 0;
      burst_beats.delete();
      beat_in_burst = 0;
    end else begin
      if (ar_take) begin
        burst_beats.push_back(m_axi_arlen + 1);
        outstanding++;
      end
      if (r_take && burst_beats.size() > 0) begin
        if (beat_in_burst == burst_beats[0] - 1) begin
          void'(burst_beats.pop_front());
          beat_in_burst = 0;
          outstanding--;
        end else begin
          beat_in_burst++;
        end
      end
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) primed && !past_rst_n |-> !m_axi_arvalid && !m_axi_rready);

  // Address channel
  a_arvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axi_arvalid));
  a_ar_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !$isunknown(ar_payload));
  a_arvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
      ar_payload
  ));
  a_arlen :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < BURST_BEATS);
  a_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + ({5'b0, m_axi_arlen} + 13'd1) * 13'd64 <= 13'd4096);
  a_ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid == 4'd0 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
      !m_axi_arlock && m_axi_araddr[5:0] == 6'd0);

  // Outstanding bursts
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING);

  // Data channel
  a_rready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axi_rready));
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> burst_beats.size() > 0);
  a_rlast_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && burst_beats.size() > 0 |-> m_axi_rlast == (beat_in_burst == burst_beats[0] - 1));
  a_rid :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> m_axi_rid == 4'd0);

  c_full_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == MAX_OUTSTANDING);

endmodule
