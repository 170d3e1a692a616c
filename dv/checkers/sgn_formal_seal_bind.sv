bind sgn_grant sgn_formal_seal_chk u_formal_seal_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_cfg   (cfg.port_cfg),
    .job_start  (job_start),
    .job_port   (job.port),
    .job_sealed (job.sealed),
    .list_write (list_write),
    .list_record(list_record)
);
