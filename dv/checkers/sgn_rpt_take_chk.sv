// Assertions on the pick of the shared take stage of report ingest.
module sgn_rpt_take_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] job_hold,
    input logic [NUM_PORTS-1:0] commit_hold,
    input logic [NUM_PORTS-1:0] job_fenced,
    input logic [NUM_PORTS-1:0] commit_fenced,
    input logic [NUM_PORTS-1:0] head_open,
    input logic                 take_advance,
    input logic [NUM_PORTS-1:0] pop
);

  // A port is urgent while a hold waits for the records fenced in its FIFO
  logic [NUM_PORTS-1:0] urgent_open;

  assign urgent_open = head_open & ((job_hold & job_fenced) | (commit_hold & commit_fenced));

  // URGENT FIRST
  // An orphan flush in flight is registered and blocks no pick, so there is no exception.
  urgent_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_advance && (urgent_open != '0) |-> (pop & urgent_open) != '0);

  // ONE RECORD A CYCLE
  one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));

endmodule
