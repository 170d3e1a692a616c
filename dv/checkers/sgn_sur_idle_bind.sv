bind sgn_sur_pass sgn_sur_idle_chk u_received_idle_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (received_write),
    .cause(consume)
);

bind sgn_sur_write sgn_sur_idle_chk u_clearing_idle_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .busy (clearing),
    .cause(clear_start)
);
