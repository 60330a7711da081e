// Checker binds for the read engine and the sample buffer

bind vmd_rd_engine vmd_axi_rd_checker #(
    .BURST_BEATS    (BURST_BEATS),
    .MAX_OUTSTANDING(BURST_SLOTS)
) u_axi_rd_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);

bind vmd_rd_engine vmd_rd_engine_checker #(
    .READ_BEATS(READ_BEATS)
) u_rd_engine_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .abort        (abort),
    .req_valid    ({data_req_valid, chan_req_valid, desc_req_valid}),
    .req_ready    ({data_req_ready, chan_req_ready, desc_req_ready}),
    .req_addr     ({data_req_addr, chan_req_addr, desc_req_addr}),
    .req_len      ({data_req_len, chan_req_len, desc_req_len}),
    .req_slot     ({data_req_slot, chan_req_slot, desc_req_slot}),
    .beat_valid   ({data_beat_valid, chan_beat_valid, desc_beat_valid}),
    .beat_last    ({data_beat_last, chan_beat_last, desc_beat_last}),
    .beat_slot    ({data_beat_slot, chan_beat_slot, desc_beat_slot}),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .arlen        (m_axi_arlen),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .rd_err_valid (rd_err_valid),
    .rd_err_stream(rd_err_stream),
    .rd_quiet     (rd_quiet)
);

bind vmd_rd_realign vmd_rd_realign_checker u_rd_realign_checker (
    .clk       (clk),
    .rst_n     (rst_n && !flush),
    .queue_full(next_valid_reg),
    .push_two  (push_count_two),
    .push_one  (push_count_one)
);

bind vmd_sample_buf vmd_sample_buf_checker #(
    .DEPTH(DEPTH)
) u_sample_buf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .data_beat_valid(data_beat_valid),
    .sb_rd_en(sb_rd_en),
    .sb_count(sb_count),
    .deferred_valid({g_bank[1].deferred_valid_reg, g_bank[0].deferred_valid_reg}),
    .defer({g_bank[1].defer, g_bank[0].defer}),
    .read_here({g_bank[1].read_here, g_bank[0].read_here}),
    .read_matches_deferred({
      g_bank[1].deferred_addr_reg == rd_ptr_reg[$clog2(DEPTH)-1:1],
      g_bank[0].deferred_addr_reg == rd_ptr_reg[$clog2(DEPTH)-1:1]
    })
);
