// Assertions on the join of the job passes onto the engine client of the word banks.
module sgn_ctx_mux_chk
  import sgn_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_CLIENTS-1:0] req_valid,
    input ctx_op_e [NUM_CLIENTS-1:0] req_op,
    input logic [NUM_CLIENTS-1:0] answered,
    input logic [NUM_CLIENTS-1:0] stat_valid
);

  // The passes read no statistics.
  no_statistics_answer :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid == '0);

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    answered_unless_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[client] |-> answered[client] == !(req_op[client] inside {CTX_WRITE, CTX_NODE_BYTES}));
  end

endmodule
