bind sgn_rpt_take sgn_rpt_take_chk u_rpt_take_chk (
    .clk          (gated_clk),
    .rst_n        (rst_n),
    .job_hold     (job_hold),
    .commit_hold  (commit_hold),
    .job_fenced   (job_fenced),
    .commit_fenced(commit_fenced),
    .head_open    (head_open),
    .take_advance (take_advance),
    .pop          (pop)
);
