bind sgn_ctx sgn_ctx_chk #(
    .NUM_CLIENTS(NUM_CLIENTS),
    .INDIRECT   (int'(CLIENT_INDIRECT)),
    .WAIT_LIMIT (INDIRECT_WAIT_LIMIT)
) u_ctx_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_op       (req_op),
    .req_ram      (req_ram),
    .req_port     (req_port),
    .req_local    (req_local),
    .req_wdata    (req_wdata),
    .req_mask     (req_mask),
    .rsp_valid    (rsp_valid),
    .sweeping     (sweeping),
    .clock_enable (clock_enable),
    .bank_grant   (bank_grant),
    .context_read (context_read),
    .context_write(context_write),
    .request_read (request_read),
    .request_write(request_write)
);
