// Assertions on the joins of the job passes onto one channel.
module sgn_join_chk #(
    parameter int unsigned NUM_CLIENTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CLIENTS-1:0] valid,
    input logic [NUM_CLIENTS-1:0] rsp_valid
);

  // One pass at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(valid))
  else $error("two passes drive the joined channel in one cycle");

  // An answer goes to one pass only
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid))
  else $error("one answer delivered to two passes");

endmodule
