// The wrapper has no reset port, so the checker is bound into each caller of a one-port front and
// takes the caller's reset, with the RAM's own clock and enables.
bind sgn_sur sgn_ram_front_chk u_record_ram_chk (
    .clk      (u_record_ram.clk),
    .rst_n    (rst_n),
    .ram_read (u_record_ram.ram_read),
    .ram_write(u_record_ram.ram_write)
);
