bind sgn_ctx sgn_ctx_chk #(
    .NUM_CLIENTS(NUM_CLIENTS),
    .INDIRECT   (int'(CLIENT_INDIRECT)),
    .WAIT_LIMIT (INDIRECT_WAIT_LIMIT)
) u_ctx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_done   (init_done),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_op      (req_op),
    .req_port    (req_port),
    .req_local   (req_local),
    .req_wdata   (req_wdata),
    .req_mask    (req_mask),
    .req_tally   (req_tally),
    .rsp_valid   (rsp_valid),
    .sweeping    (sweeping),
    .clock_enable(clock_enable),
    .bank_grant  (bank_grant),
    .ram_read    (ram_read),
    .ram_write   (ram_write),
    .event_full  (event_full),
    .event_push  (bank_event_valid),
    .event_room  (event_room)
);
