module sgn_plan_cover
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     insert_valid,
    input logic                     insert_ready,
    input insert_kind_e             insert_kind,
    input logic         [SI_W-1:0]  insert_si_max,
    input logic         [SI_W-1:0]  insert_offset,

    input logic                       commit_done,
    input commit_op_e                 commit_op,
    input logic         [FRAME_W-1:0] commit_frame,
    /* verilator lint_off UNUSEDSIGNAL */
    input node_t                      commit_node
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Test plan cover points, counted in the coverage data by their labels.
  plan_simax_wheel :
  cover property (@(posedge clk) disable iff (!rst_n)
    insert_valid && insert_ready && insert_kind == INSERT_SERVED
      && 32'(insert_si_max) == WHEEL_SLOTS && 32'(insert_offset) == WHEEL_SLOTS);

  plan_commit_in_firing_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_done && commit_op == COMMIT_MODIFY && commit_node.state == NODE_LINKED
      && commit_node.slot == slot_of(commit_frame));

  plan_deactivate_pending_event :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_done && commit_op == COMMIT_DEACTIVATE && commit_node.state != NODE_IDLE);

  plan_deactivate_due_event :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_done && commit_op == COMMIT_DEACTIVATE && commit_node.state == NODE_DUE);

endmodule
