bind sgn_cal sgn_plan_cover u_plan_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .insert_valid (insert.valid),
    .insert_ready (insert.ready),
    .insert_kind  (insert.kind),
    .insert_si_max(insert.si_max),
    .insert_offset(insert.offset),
    .commit_done  (u_commit.done),
    .commit_op    (u_commit.op),
    .commit_frame (u_commit.list_frame),
    .commit_node  (u_commit.node)
);
