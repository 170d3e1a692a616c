// Assertions on the post, pending and answer queues of the guaranteed phase.
module sgn_gtd_post_chk
  import sgn_pkg::*;
#(
    parameter  int unsigned PENDING_DEPTH   = 8,
    localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic push_valid,
    input logic push_ready,
    input logic answer_push,
    input logic answer_ready,
    input logic [PENDING_COUNT_W-1:0] pending_count,
    input logic [PENDING_COUNT_W-1:0] answer_count,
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
  assert property (@(posedge clk) disable iff (!rst_n) answer_count <= pending_count);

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
