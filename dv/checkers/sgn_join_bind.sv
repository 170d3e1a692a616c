bind sgn_alloc_mux sgn_join_chk #(
    .NUM_CLIENTS(4)
) u_alloc_join_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    ({surplus.req_valid, colorless.req_valid, windows.req_valid, guaranteed.req_valid}),
    .rsp_valid({surplus.rsp_valid, colorless.rsp_valid, windows.rsp_valid, guaranteed.rsp_valid})
);

bind sgn_ctx_mux sgn_join_chk #(
    .NUM_CLIENTS(3)
) u_ctx_join_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    ({surplus.req_valid, colorless.req_valid, guaranteed.req_valid}),
    .rsp_valid({surplus.rsp_valid, colorless.rsp_valid, guaranteed.rsp_valid})
);
