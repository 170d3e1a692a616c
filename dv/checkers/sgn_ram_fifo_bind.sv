bind sgn_ram_fifo sgn_ram_fifo_chk #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .HEAD_DEPTH(HEAD_DEPTH),
    .STORED_W  (STORED_W),
    .HEAD_W    (HEAD_W),
    .COUNT_W   (COUNT_W)
) u_ram_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count),
    .ram_write (ram_write),
    .fetch     (fetch),
    .fetching  (fetching),
    .head_push (head_push),
    .head_room (head_room),
    .stored    (stored),
    .head_count(head_count)
);
