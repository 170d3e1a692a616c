bind sgn_ctx_bank sgn_ctx_bank_chk u_ctx_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s2_valid         (s2_valid),
    .s2_hit           (s2_hit),
    .s2_near          (s2_near),
    .s2_far           (s2_far),
    .s3_valid         (s3_valid),
    .s3_report_dropped(s3_report_dropped),
    .s3_usage_dropped (s3_usage_dropped),
    .look_valid       (look_valid),
    .held_hit         (held_hit)
);
