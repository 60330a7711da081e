// Top-level wiring checker bind

bind vmd_top vmd_top_checker u_top_checker (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .array_est_valid(array_est_valid),
    .array_est_last (array_est_last),
    .iter_est_valid (iter_est_valid),
    .iter_est_last  (iter_est_last),
    .iter_busy      (iter_busy),
    .pass_valid     (pass_valid),
    .pass_ready     (pass_ready),
    .pass_type      (pass_type)
);
