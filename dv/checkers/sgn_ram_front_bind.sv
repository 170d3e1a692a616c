// The wrapper has no reset port, so the checker is bound into each caller of a front and takes the
// caller's reset, with the RAM's own clock and enables.
bind sgn_sur sgn_ram_front_chk #(
    .ONE_PORT(1'b1)
) u_record_ram_chk (
    .clk         (u_record_ram.clk),
    .rst_n       (rst_n),
    .read_enable (u_record_ram.read_enable),
    .write_enable(u_record_ram.write_enable),
    .same_address(u_record_ram.read_addr == u_record_ram.write_addr),
    .ram_read    (u_record_ram.ram_read),
    .ram_write   (u_record_ram.ram_write)
);

bind sgn_grant_stream sgn_ram_front_chk #(
    .ONE_PORT(1'b0)
) u_list_ram_chk (
    .clk         (u_list_ram.clk),
    .rst_n       (rst_n),
    .read_enable (u_list_ram.read_enable),
    .write_enable(u_list_ram.write_enable),
    .same_address(u_list_ram.read_addr == u_list_ram.write_addr),
    .ram_read    (u_list_ram.ram_read),
    .ram_write   (u_list_ram.ram_write)
);
