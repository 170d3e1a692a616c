// Assertions on the statistics sources, the event queue and the bank pipeline.
module sgn_stat_chk
  import sgn_pkg::*;
#(
    parameter int unsigned NUM_SOURCES   = 2,
    parameter int unsigned QUEUE_COUNT_W = $clog2(STAT_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // SOURCES
    input logic       [NUM_SOURCES-1:0]              valid,
    input logic       [NUM_SOURCES-1:0]              ready,
    input logic       [NUM_SOURCES-1:0]              held,
    input stat_kind_e [NUM_SOURCES-1:0]              kind,
    input logic       [NUM_SOURCES-1:0][ PORT_W-1:0] port,
    input logic       [NUM_SOURCES-1:0][LOCAL_W-1:0] local_index,
    input delta_t     [NUM_SOURCES-1:0]              delta,
    input logic       [NUM_SOURCES-1:0]              rsp_valid,

    // QUEUE AND PIPELINE
    input logic                     push,
    input logic                     queue_room,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic                     head_valid,
    input logic                     issue,
    input logic                     issue_read,
    input logic                     bank_busy,
    input logic                     gate_enable
);

  localparam int unsigned PENDING_W = 16;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    logic accepted_read;
    logic [PENDING_W-1:0] reads_pending;

    assign accepted_read = valid[source] && ready[source] && (kind[source] == STAT_READ);

    always_ff @(posedge clk) begin
      if (!rst_n) reads_pending <= '0;
      else
        reads_pending <= reads_pending + PENDING_W'(accepted_read) - PENDING_W'(rsp_valid[source]);
    end

    event_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid[source] && !ready[source] |=>
        valid[source] && $stable(
        kind[source]
    ) && $stable(
        port[source]
    ) && $stable(
        local_index[source]
    ) && $stable(
        delta[source]
    ));

    ready_after_init :
    assert property (@(posedge clk) disable iff (!rst_n) ready[source] |-> init_done);

    response_follows_read :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[source] |-> reads_pending != '0);
  end

  // Misses come from the calendar, and every other event from the Alloc-ID word banks.
  calendar_misses_only :
  assert property (@(posedge clk) disable iff (!rst_n) valid[1] |-> kind[1] == STAT_MISS);

  banks_send_no_misses :
  assert property (@(posedge clk) disable iff (!rst_n) valid[0] |-> kind[0] != STAT_MISS);

  // QUEUE
  push_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> queue_room);

  // Every event taken waits in its source's flop until it is pushed, one per cycle.
  logic [PENDING_W-1:0] taken_count;
  logic [PENDING_W-1:0] pushed_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count  <= '0;
      pushed_count <= '0;
    end else begin
      taken_count  <= taken_count + PENDING_W'($countones(valid & ready));
      pushed_count <= pushed_count + PENDING_W'(push);
    end
  end

  push_from_held :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> held != '0);

  taken_held_or_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken_count - pushed_count == PENDING_W'($countones(held)));

  // PIPELINE
  issue_only_when_staged :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> head_valid);

  no_read_into_a_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && issue_read && bank_busy));

  clock_on_with_work :
  assert property (@(posedge clk) disable iff (!rst_n)
    push || (queue_count != '0) || !init_done |-> gate_enable);

endmodule
