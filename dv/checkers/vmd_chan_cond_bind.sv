// Channel conditioner checker bind

bind vmd_chan_cond vmd_chan_cond_checker u_chan_cond_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hload_valid(hload_valid),
    .hload_ready(hload_ready),
    .hload_slot(hload_slot),
    .hload_block_slot(hload_block_slot),
    .hload_est0(hload_est0),
    .hload_est1(hload_est1),
    .hload_weight(hload_weight),
    .hload_hreg(hload_hreg),
    .hload_release(hload_release),
    .hload_done_valid(hload_done_valid),
    .block_free_valid(block_free_valid),
    .buf_wr_valid(in_valid_reg),
    .buf_wr_block(fill_block_reg),
    .buf_rd_valid(sweep_active_reg),
    .buf_rd_block(sweep_block_reg),
    .block_ready(block_ready_reg),
    .lane_pop(lane_pop),
    .lane_emit(lane_pop_tag[`VMD_LPT_EMIT]),
    .lane_valid(lane_valid),
    .scan_start(u_peak.scan_start),
    .scan_job(u_peak.next_job),
    .job_ready(job_ready),
    .job_weights(job_weights)
);
