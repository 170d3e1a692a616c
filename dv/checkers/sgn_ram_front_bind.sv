// The wrapper has no reset port, so the checker is bound into each caller of a one-port front and
// takes the caller's reset, with the RAM's own clock and enables.
bind sgn_grant_ledger sgn_ram_front_chk u_order_ram_chk (
    .clk      (u_order_ram.clk),
    .rst_n    (rst_n),
    .ram_read (u_order_ram.ram_read),
    .ram_write(u_order_ram.ram_write)
);

bind sgn_sur sgn_ram_front_chk u_record_ram_chk (
    .clk      (u_record_ram.clk),
    .rst_n    (rst_n),
    .ram_read (u_record_ram.ram_read),
    .ram_write(u_record_ram.ram_write)
);
