bind sgn_seq sgn_seq_chk #(
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_start        (job.start),
    .job_active       (job.active),
    .job_sealed       (job.sealed),
    .job_port         (job.port),
    .job_list_frame   (job.list_frame),
    .job_outstanding  (job_outstanding_q),
    .job_walked       (job_walked_q),
    .commit_valid     (tick.commit_valid),
    .commit_ready     (tick.commit_ready),
    .commit_port      (tick.commit_port),
    .commit_list_frame(tick.commit_list_frame),
    .walk_valid       (walk.valid),
    .walk_ready       (walk.ready),
    .walk_port        (walk.port),
    .walk_first_frame (walk.first_frame),
    .walk_count       (walk.count),
    .serve_busy       (serve_state_q != SERVE_IDLE),
    .serve_port       (serve_port_q),
    .work_pending     (work_pending_q),
    .queue_count      (queue_count_q),
    .queue_push       (queue_now),
    .queue_pop        (launch)
);
