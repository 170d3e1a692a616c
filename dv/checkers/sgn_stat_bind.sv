bind sgn_stat sgn_stat_chk #(
    .NUM_SOURCES  (NUM_SOURCES),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_stat_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .valid      ({cal_port.valid, ctx_port.valid}),
    .ready      ({cal_port.ready, ctx_port.ready}),
    .held       (held_q),
    .kind       ({cal_port.kind, ctx_port.kind}),
    .port       ({cal_port.port, ctx_port.port}),
    .local_index({cal_port.local_index, ctx_port.local_index}),
    .delta      ({cal_port.delta, ctx_port.delta}),
    .rsp_valid  ({cal_port.rsp_valid, ctx_port.rsp_valid}),
    .push       (push),
    .queue_room (queue_room),
    .queue_count(queue_count),
    .head_valid (head_valid),
    .issue      (issue),
    .issue_read (head_read),
    .bank_busy  (bank_busy),
    .gate_enable(gate_enable)
);
