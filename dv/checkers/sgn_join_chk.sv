// Assertions on the joins of the job passes onto one channel.
module sgn_join_chk #(
    parameter int unsigned NUM_CLIENTS    = 2,
    parameter int unsigned REQUEST_W      = 8,
    parameter int unsigned ANSWER_COUNT_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [   NUM_CLIENTS-1:0] valid,
    input logic [   NUM_CLIENTS-1:0] ready,
    input logic [   NUM_CLIENTS-1:0] rsp_valid,
    input logic                      req_valid,
    input logic                      req_ready,
    input logic [     REQUEST_W-1:0] request,
    input logic                      channel_rsp_valid,
    input logic [ANSWER_COUNT_W-1:0] answer_count
);

  // One pass at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(valid))
  else $error("two passes drive the joined channel in one cycle");

  // An answer goes to one pass only
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid))
  else $error("one answer delivered to two passes");

  // One ready for every pass
  assert property (@(posedge clk) disable iff (!rst_n) ready == '0 || ready == '1)
  else $error("join ready differs between passes");

  // Held request
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
      request
  ))
  else $error("joined request withdrawn before it was taken");

  // Every answer has a request
  assert property (@(posedge clk) disable iff (!rst_n) channel_rsp_valid |-> answer_count != '0)
  else $error("channel answered a request the join did not send");

endmodule
