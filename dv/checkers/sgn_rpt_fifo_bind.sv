bind sgn_rpt_fifo sgn_rpt_fifo_chk u_rpt_fifo_chk (
    .clk          (gated_clk),
    .rst_n        (rst_n),
    .accepting    (accepting),
    .usg_valid    (usg_valid),
    .usg_ready    (usg_ready),
    .rpt_valid    (rpt_valid),
    .rpt_ready    (rpt_ready),
    .usage_record (usage_record),
    .report_record(report_record),
    .pop          (pop),
    .head_valid   (head_valid),
    .head         (head),
    .count        (count_q),
    .job_hold     (job_hold),
    .commit_hold  (commit_hold),
    .job_left     (job_left_q),
    .commit_left  (commit_left_q)
);
