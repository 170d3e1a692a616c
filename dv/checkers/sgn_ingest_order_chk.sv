// Assertions that a commit or job of a port starts exactly on the records taken before it.
module sgn_ingest_order_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic [NUM_PORTS-1:0] rpt_valid,
    input logic [NUM_PORTS-1:0] rpt_ready,
    input logic [NUM_PORTS-1:0] usg_valid,
    input logic [NUM_PORTS-1:0] usg_ready,

    // SEQUENCER
    input logic [NUM_PORTS-1:0] queue_push,
    input logic [NUM_PORTS-1:0] job_outstanding,
    input logic                 launch,
    input logic [   PORT_W-1:0] launch_port,
    input logic                 commit_hold,
    input logic [   PORT_W-1:0] serve_port,
    input logic                 commit_valid,
    input logic [   PORT_W-1:0] commit_port,

    // INGEST
    input logic              put_valid,
    input logic [PORT_W-1:0] put_port,
    input logic              retire_go,
    input logic [PORT_W-1:0] retire_port,
    input logic              retire_flush,
    input logic              write_valid,
    input logic [PORT_W-1:0] write_port,
    input logic              bits_valid,
    input logic [PORT_W-1:0] bits_port
);

  // RECORD COUNTS
  // A record is applied once it sits in the report buffer, or once its entry has retired and its
  // word write and bitmap update have left the ingest.
  int unsigned taken_q[NUM_PORTS];  // taken before this cycle
  int unsigned taken_prev_q[NUM_PORTS];  // taken before the last cycle
  int unsigned applied_q[NUM_PORTS];
  int unsigned job_mark_q[NUM_PORTS];
  int unsigned commit_mark_q[NUM_PORTS];
  logic commit_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_hold_q <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        taken_q[p] <= 0;
        taken_prev_q[p] <= 0;
        applied_q[p] <= 0;
        job_mark_q[p] <= 0;
        commit_mark_q[p] <= 0;
      end
    end else begin
      commit_hold_q <= commit_hold;
      for (int p = 0; p < NUM_PORTS; p++) begin
        taken_q[p] <= taken_q[p] + int'(rpt_valid[p] && rpt_ready[p]) +
            int'(usg_valid[p] && usg_ready[p]);
        taken_prev_q[p] <= taken_q[p];
        applied_q[p] <= applied_q[p] + int'(put_valid && (put_port == PORT_W'(p))) +
            int'(retire_go && !retire_flush && (retire_port == PORT_W'(p)));
        if (queue_push[p]) job_mark_q[p] <= taken_q[p];
        if (commit_hold && !commit_hold_q && (serve_port == PORT_W'(p)))
          commit_mark_q[p] <= taken_prev_q[p];
      end
    end
  end

  // A commit is picked the cycle before its hold rises, and that cycle is its start. Its first
  // access can come in the first cycle of the hold.
  function automatic int unsigned commit_mark(input int unsigned port);
    int unsigned mark;
    if (commit_hold && !commit_hold_q) mark = taken_prev_q[port];
    else mark = commit_mark_q[port];
    if (job_outstanding[port] && (int'(job_mark_q[port] - mark) < 0)) return job_mark_q[port];
    return mark;
  endfunction

  function automatic logic port_quiet(input int unsigned port);
    return !(write_valid && (write_port == PORT_W'(port))) &&
        !(bits_valid && (bits_port == PORT_W'(port)));
  endfunction

  // START ON EVERY EARLIER RECORD
  launch_after_records :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch |-> applied_q[launch_port] == job_mark_q[launch_port] && port_quiet(
      launch_port
  ));

  commit_after_records :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> applied_q[commit_port] == commit_mark(
      commit_port
  ) && port_quiet(
      commit_port
  ));

  // NO LATER RECORD BEFORE THE SEAL OR THE COMMIT END
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    job_freezes_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_outstanding[p] && !queue_push[p] |-> int'(job_mark_q[p] - applied_q[p]) >= 0);

    commit_freezes_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_hold && commit_hold_q && serve_port == PORT_W'(p) |->
        int'(commit_mark_q[p] - applied_q[p]) >= 0);
  end

endmodule
