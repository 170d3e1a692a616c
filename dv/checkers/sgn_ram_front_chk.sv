// Assertions on a one-port RAM behind a flop front.
module sgn_ram_front_chk (
    input logic clk,
    input logic rst_n,
    input logic ram_read,
    input logic ram_write
);

  // The one-port RAM takes the write and drops a read of the same cycle.
  one_access_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(ram_read && ram_write));

endmodule
