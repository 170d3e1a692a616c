// Assertions on one input FIFO of report and usage ingest: room, order and readiness.
module sgn_rpt_fifo_chk
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accepting,

    input logic usg_valid,
    input logic usg_ready,
    input logic rpt_valid,
    input logic rpt_ready,
    input ingest_record_t usage_record,
    input ingest_record_t report_record,

    input logic                                pop,
    input logic                                head_valid,
    input ingest_record_t                      head,
    input logic           [INGEST_COUNT_W-1:0] count,

    input logic                      job_hold,
    input logic                      commit_hold,
    input logic [INGEST_COUNT_W-1:0] job_left,
    input logic [INGEST_COUNT_W-1:0] commit_left
);

  logic usage_push;
  logic report_push;
  ingest_record_t expected[$];

  assign usage_push  = usg_valid && usg_ready;
  assign report_push = rpt_valid && rpt_ready;

  // ORDER
  // Usage goes ahead of a report taken in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      if (usage_push) expected.push_back(usage_record);
      if (report_push) expected.push_back(report_record);
    end
  end

  head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop |-> expected.size() != 0 && head == expected[0]);

  count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == expected.size());

  // ROOM
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(count) + int'(usage_push) + int'(report_push) - int'(pop) <= INGEST_DEPTH);

  no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid && count != '0);

  // FENCES
  // A fence is drained before its hold drops, so no count is left over to delay a later start.
  job_fence_within_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !job_hold |-> job_left == '0);

  commit_fence_within_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_hold |-> commit_left == '0);

  fence_within_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) job_left <= count && commit_left <= count);

  // READINESS
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !usg_ready && !rpt_ready);

  ready_only_accepting :
  assert property (@(posedge clk) !accepting |-> !usg_ready && !rpt_ready);

  ready_low_when_full :
  assert property (@(posedge clk) int'(count) == INGEST_DEPTH |-> !usg_ready && !rpt_ready);

endmodule
