// Assertions on the apply pipeline of report and usage ingest.
module sgn_rpt_ingest_chk
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
#(
    parameter int unsigned BACKLOG_W = 6
) (
    input logic clk,
    input logic rst_n,

    // HOLD
    input logic [NUM_PORTS-1:0] job_hold,
    input logic [NUM_PORTS-1:0] job_cut,
    input logic [NUM_PORTS-1:0] commit_hold,
    input logic [NUM_PORTS-1:0] commit_cut,
    input logic [NUM_PORTS-1:0] job_busy,
    input logic [NUM_PORTS-1:0] commit_busy,

    // ENTRIES
    input logic           [      ENTRIES-1:0]             entry_valid,
    input logic           [      ENTRIES-1:0][PORT_W-1:0] entry_port,
    input ingest_record_t [      ENTRIES-1:0]             entry_record,
    input logic           [      ENTRY_W-1:0]             retire_pointer,
    input logic           [ENTRY_COUNT_W-1:0]             entry_count,
    input logic                                           alloc_take,
    input logic                                           parent_found,
    input logic           [      ENTRY_W-1:0]             parent_index,
    input logic           [       PORT_W-1:0]             alloc_port,
    input logic           [      LOCAL_W-1:0]             alloc_local,

    // CONTEXT CHANNEL
    input logic                      ctx_valid,
    input logic                      ctx_ready,
    input ctx_op_e                   ctx_op,
    input logic        [ PORT_W-1:0] ctx_port,
    input logic        [LOCAL_W-1:0] ctx_local,
    input alloc_word_t               ctx_wdata,
    input logic        [ENTRY_W-1:0] ctx_entry,
    input logic                      ctx_rsp_valid,
    input logic                      tag_pending,
    input logic                      tag_push,
    input logic                      tag_room,

    // BITMAP AND ERRORS
    input logic                                    bits_valid,
    input logic     [   PORT_W-1:0]                bits_port,
    input err_vec_t [NUM_PORTS-1:0]                err_pulse,
    input logic     [NUM_PORTS-1:0][BACKLOG_W-1:0] backlog,

    // ORPHANS
    input logic              orphan_take,
    input logic [PORT_W-1:0] orphan_port,

    input logic [NUM_PORTS-1:0] push_any,
    input logic                 clock_enable
);

  function automatic int unsigned age_of(input logic [ENTRY_W-1:0] index,
                                         input logic [ENTRY_W-1:0] oldest);
    return (int'(index) - int'(oldest) + ENTRIES) % ENTRIES;
  endfunction

  // SAME ALLOC-ID
  // A record reads its Alloc-ID only when no older record of it is still in flight. Those older
  // records hand their word on instead, and their writes leave through the request flops first.
  logic [ENTRIES-1:0] older_same;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      older_same[i] = entry_valid[i] && !entry_record[i].foreign && (entry_port[i] == ctx_port) &&
          (entry_record[i].local_index == ctx_local) &&
          (age_of(ENTRY_W'(i), retire_pointer) < age_of(ctx_entry, retire_pointer));
    end
  end

  read_never_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_valid && ctx_ready && ctx_op == CTX_READ |-> older_same == '0);

  linked_to_same_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take && parent_found |->
      entry_valid[parent_index] && !entry_record[parent_index].foreign &&
      entry_port[parent_index] == alloc_port &&
      entry_record[parent_index].local_index == alloc_local);

  only_reads_and_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_valid |-> ctx_op inside {CTX_READ, CTX_WRITE});

  // HANDSHAKES
  ctx_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_valid && !ctx_ready |=> ctx_valid && $stable(
      ctx_op
  ) && $stable(
      ctx_port
  ) && $stable(
      ctx_local
  ) && $stable(
      ctx_wdata
  ));

  ctx_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid |-> tag_pending);

  ctx_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_room);

  entries_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(entry_count) <= ENTRIES);

  entries_counted :
  assert property (@(posedge clk) disable iff (!rst_n) int'(entry_count) == $countones(
      entry_valid
  ));

  // HOLD AND BUSY
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    ctx_only_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid && ctx_port == PORT_W'(p) |-> job_busy[p] && commit_busy[p]);

    bits_only_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      bits_valid && bits_port == PORT_W'(p) |-> job_busy[p] && commit_busy[p]);

    // Once a held port is idle it stays idle until the hold drops or a new cut comes, a job cut
    // at the seal for one. Busy shows a cut from the next cycle.
    idle_while_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_hold[p] && !commit_cut[p] && !commit_busy[p] |=> !commit_busy[p] || !commit_hold[p]);

    idle_while_job :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_hold[p] && !job_cut[p] && !job_busy[p] |=> !job_busy[p] || !job_hold[p] || job_cut[p]);

    // Drops of held records are flagged when a write takes them along, whoever writes.
    errors_of_busy_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      err_pulse[p][ERR_MALFORMED] || err_pulse[p][ERR_DROPPED] |-> $past(
        job_busy[p] || commit_busy[p]
    ));
  end

  // HELD DROPS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_drops
    backlog_room :
    assert property (@(posedge clk) disable iff (!rst_n) int'(backlog[p]) <= (1 << BACKLOG_W) - 5);

    drops_clocked :
    assert property (@(posedge clk) disable iff (!rst_n) backlog[p] != '0 |-> clock_enable);
  end

  // ORPHANS
  // The take is registered, so the port was free in the cycle of the pick and the one before.
  logic [NUM_PORTS-1:0] free_1;
  logic [NUM_PORTS-1:0] free_2;

  always_ff @(posedge clk) begin
    free_1 <= ~(job_hold | commit_hold);
    free_2 <= free_1;
  end

  orphan_of_free_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    orphan_take |-> free_1[orphan_port] && free_2[orphan_port]);

  nothing_first_cycle :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> push_any == '0);

  // CLOCK GATE
  work_clocked :
  assert property (@(posedge clk)
    (|push_any) || ctx_rsp_valid || ctx_valid || !rst_n |->
      clock_enable);

endmodule
