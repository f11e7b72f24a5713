bind ond_smp_top ond_smp_props #(
    .MinLogDim   (MinLogDim),
    .RotateSelect(1'b1)
) u_stream_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_ready_i  (in_ready_o),
    .in_share0_i (in_share0_i),
    .in_share1_i (in_share1_i),
    .in_last_i   (in_last_i),
    .out_valid_i (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_share0_i(out_share0_o),
    .out_share1_i(out_share1_o),
    .out_last_i  (out_last_o),
    .out_error_i (out_error_o),
    .cfg_i       (cfg_q),
    .abort_i     (abort),
    .select_i    ('0)
);
