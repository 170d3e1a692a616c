bind sgn_req_mux sgn_join_chk #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_join_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (client_valid),
    .rsp_valid(client_rsp_valid)
);
