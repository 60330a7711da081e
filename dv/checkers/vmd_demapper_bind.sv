// Soft demapper checker and monitor binds

bind vmd_demapper vmd_demapper_checker u_demapper_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .grp_valid      (grp_valid),
    .grp_ready      (grp_ready),
    .grp_job_end    (grp_job_end),
    .grp_payload    ({grp_slot, grp_prb_index, grp_symbol_index, grp_item_first, grp_drop,
                      grp_job_end, grp_pivot, 1'b0}),
    .item_valid     (item_valid),
    .item_ready     (item_ready),
    .item_payload   ({item_pivot, item_sinr, item_llr_scale, item_unbias}),
    .iter_item_valid(iter_item_valid),
    .iter_item_ready(iter_item_ready),
    .iter_item_payload({iter_item_pivot, iter_item_sinr, iter_item_llr_scale, iter_item_unbias}),
    .direct_full    (direct_full_reg),
    .iter_full      (iter_full_reg),
    .item_offered   (next_item_valid),
    .est_valid      (est_valid),
    .est_layer      (est_layer),
    .est_last       (est_last),
    .llr_valid      (llr_valid),
    .llr_ready      (llr_ready),
    .llr_meta       ({llr_slot, llr_prb_index, llr_symbol_index, llr_re, llr_layer0, llr_layers,
                      llr_group_last, llr_job_end, 1'b0}),
    .llr_data       (llr_data),
    .group_full     (group_full),
    .fill_buf       (est_fifo.fill_buf_reg),
    .drain_buf      (drain_buf),
    .rd_en          (read_fire),
    .take_item      (take_item),
    .head_item_first(cmd_item_first),
    .pipe_valid     (pipe_valid),
    .out_in_ready   (out_in_ready),
    .reserved       (reserved_reg)
);

bind vmd_demapper vmd_demapper_monitor u_demapper_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_desc   (job_desc),
    .read_valid (read_valid_reg),
    .read_meta  (read_meta_reg),
    .read_data  (read_data)
);
