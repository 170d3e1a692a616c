bind sgn_req_mux sgn_join_chk #(
    .NUM_CLIENTS   (NUM_CLIENTS),
    .REQUEST_W     (REQUEST_W),
    .ANSWER_COUNT_W(ANSWER_COUNT_W)
) u_join_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .valid            (client_valid),
    .ready            (client_ready),
    .rsp_valid        (client_rsp_valid),
    .req_valid        (req_valid),
    .req_ready        (req_ready),
    .request          (request),
    .channel_rsp_valid(rsp_valid),
    .answer_count     (answer_count)
);
