// Reciprocal square root checker bind

bind vmd_rsqrt vmd_rsqrt_checker #(
    .LATENCY(LATENCY)
) u_rsqrt_checker (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_value(in_value),
    .out_valid(out_valid)
);
