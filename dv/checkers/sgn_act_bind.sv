bind sgn_act sgn_act_chk #(
    .WINDOWS(WINDOWS)
) u_act_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job.start),
    .fixed_done    (job.fixed_done),
    .windows_done  (job.windows_done),
    .req_valid     (alloc.req_valid),
    .req_ready     (alloc.req_ready),
    .req_kind      (alloc.kind),
    .req_bytes     (alloc.bytes),
    .rsp_valid     (alloc.rsp_valid),
    .port_cfg      (cfg.port_cfg),
    .restart       (restart),
    .job_count     (job_count),
    .deferral_count(deferral_count),
    .clock_enable  (clock_enable)
);
