// Assertions that the surplus passes leave reset idle and write only what they were asked to.
module sgn_sur_idle_chk (
    input logic clk,
    input logic rst_n,
    input logic busy,  // the checked pass holds work
    input logic cause  // the event that may start the work one cycle later
);

  logic reset_seen;

  always_ff @(posedge clk) reset_seen <= !rst_n;

  // Leaves reset idle
  assert property (@(posedge clk) reset_seen && rst_n |-> !busy)
  else $error("surplus pass busy in the first cycle after reset");

  // Work only behind its cause
  assert property (@(posedge clk) disable iff (!rst_n) $rose(busy) |-> $past(cause))
  else $error("surplus pass started without its cause");

endmodule
