// Assertions on the post, pending and answer queues of the guaranteed phase.
module sgn_gtd_post_chk
  import sgn_pkg::*;
#(
    parameter  int unsigned POST_DEPTH      = 14,
    parameter  int unsigned PENDING_DEPTH   = 8,
    parameter  int unsigned HEAD_DEPTH      = 2,
    localparam int unsigned POST_COUNT_W    = $clog2(POST_DEPTH + 1),
    localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1),
    localparam int unsigned HEAD_COUNT_W    = $clog2(HEAD_DEPTH + 1),
    localparam int unsigned ANSWER_COUNT_W  = $clog2(PENDING_DEPTH + HEAD_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic push_valid,
    input logic push_ready,
    input logic answer_push,
    input logic answer_ready,
    input logic [1:0][POST_COUNT_W-1:0] post_lane_count,
    input logic [POST_COUNT_W-1:0] post_count,
    input logic [1:0][PENDING_COUNT_W-1:0] pending_lane_count,
    input logic [PENDING_COUNT_W-1:0] pending_count,
    input logic [HEAD_COUNT_W-1:0] head_count,
    input logic [ANSWER_COUNT_W-1:0] answer_count,
    input logic resolved,
    input logic finish,
    input logic want_note,
    input logic granted,
    input logic predictive,
    input logic reporting,
    input logic demand_pass,
    input logic lower_valid,
    input logic lower_ready,
    input logic [BYTES_W-1:0] lower_bytes
);

  // QUEUES
  // Room in the post queue was reserved at the context read, and every answer has a pending
  // visit waiting for it.
  post_room_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

  answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_ready);

  answers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(answer_count) <= 32'(pending_count) + 32'(head_count));

  // The moves are decided from copies of the lanes' fill, which must follow the lanes exactly.
  post_copy_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    post_lane_count[0] == post_count && post_lane_count[1] == post_count);

  pending_copy_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_lane_count[0] == pending_count && pending_lane_count[1] == pending_count);

  finish_resolved :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> resolved);

  // NOTES
  note_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    resolved && want_note |-> predictive && reporting && granted);

  // FIXED-PASS GRANTS
  lower_after_fixed_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    lower_valid |-> resolved && granted && !demand_pass && lower_bytes != '0);

  lower_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lower_valid && !lower_ready |=> lower_valid && $stable(lower_bytes));

endmodule
