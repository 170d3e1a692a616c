bind sgn_stat sgn_stat_chk #(
    .NUM_SOURCES  (NUM_SOURCES),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_stat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .valid({rpt_port.valid, grant_port.valid, cal_port.valid, regs_port.valid}),
    .ready({rpt_port.ready, grant_port.ready, cal_port.ready, regs_port.ready}),
    .kind({rpt_port.kind, grant_port.kind, cal_port.kind, regs_port.kind}),
    .port({rpt_port.port, grant_port.port, cal_port.port, regs_port.port}),
    .local_index({
      rpt_port.local_index, grant_port.local_index, cal_port.local_index, regs_port.local_index
    }),
    .bytes({rpt_port.bytes, grant_port.bytes, cal_port.bytes, regs_port.bytes}),
    .idle_bytes({
      rpt_port.idle_bytes, grant_port.idle_bytes, cal_port.idle_bytes, regs_port.idle_bytes
    }),
    .rsp_valid({rpt_port.rsp_valid, grant_port.rsp_valid, cal_port.rsp_valid, regs_port.rsp_valid}),
    .push(push),
    .queue_room(queue_room),
    .queue_count(queue_count),
    .head_valid(head_valid),
    .issue(issue),
    .issue_read(head_read),
    .bank_busy(bank_busy),
    .gate_enable(gate_enable)
);
