// Assertions on the job hand-over, the note, context and ledger channels of sgn_pred.
module sgn_pred_chk
  import sgn_pkg::*;
#(
    parameter int unsigned NOTE_CNT_W = LOCAL_W + 1
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input logic job_start,
    input logic demand_done,
    input logic colorless_done,
    input logic predicting,
    input logic collecting,

    // NOTES
    input logic                   note_valid,
    input logic                   note_ready,
    input note_t                  note_entry,
    input logic  [NOTE_CNT_W-1:0] note_count,

    // CONTEXT READS
    input logic                  ctx_req_valid,
    input logic                  ctx_req_ready,
    input ctx_op_e               ctx_req_op,
    input logic    [LOCAL_W-1:0] ctx_req_local,
    input logic                  ctx_rsp_valid,
    input logic                  answer_valid,
    input logic                  merge_answer,

    // LEDGER
    input logic                       alloc_req_valid,
    input logic                       alloc_req_ready,
    input record_kind_e               alloc_kind,
    input logic         [LOCAL_W-1:0] alloc_local,
    input logic         [BYTES_W-1:0] alloc_bytes,
    input logic                       alloc_report,
    input logic                       alloc_whole,
    input logic                       alloc_rsp_valid,

    // QUEUES
    input logic note_push,
    input logic note_room,
    input logic grant_push,
    input logic grant_room,
    input logic asked_push,
    input logic asked_room,
    input logic tally_push,
    input logic tally_room,
    input logic clock_enable
);

  logic in_pass;  // from demand_done to colorless_done
  logic done_this_job;
  logic [LOCAL_W:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pass       <= 1'b0;
      done_this_job <= 1'b0;
      outstanding   <= '0;
    end else begin
      if (demand_done) in_pass <= 1'b1;
      if (colorless_done) in_pass <= 1'b0;
      if (job_start) done_this_job <= 1'b0;
      if (colorless_done) done_this_job <= 1'b1;
      outstanding <= outstanding + (LOCAL_W + 1)'(alloc_req_valid && alloc_req_ready)
          - (LOCAL_W + 1)'(alloc_rsp_valid && outstanding != '0);
    end
  end

  // JOB HAND-OVER
  one_pass_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) demand_done |-> !in_pass);

  done_after_demand :
  assert property (@(posedge clk) disable iff (!rst_n) colorless_done |-> in_pass);

  one_done_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) colorless_done |-> !done_this_job);

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) colorless_done |=> !colorless_done);

  done_with_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    colorless_done |-> outstanding == '0 && !alloc_req_valid && !ctx_req_valid);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctx_req_valid && !alloc_req_valid && !note_ready
    && !colorless_done);

  // NOTES
  notes_before_pass :
  assert property (@(posedge clk) disable iff (!rst_n) note_valid |-> !in_pass && note_ready);

  note_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    note_valid && !note_ready |=> note_valid && $stable(
      note_entry
  ));

  notes_within_port :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(note_count) <= ALLOCS_PER_PORT);

  // CONTEXT READS
  read_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_req_valid |-> in_pass && predicting);

  read_or_tally :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_req_valid |-> ctx_req_op inside {CTX_READ, CTX_MERGE});

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_req_valid && !ctx_req_ready |=> ctx_req_valid && $stable(
      ctx_req_local
  ));

  // The context answers after a fixed latency, so the note carried beside each read lines up
  answers_line_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    !collecting |-> ctx_rsp_valid == (answer_valid || merge_answer));

  updates_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_req_valid && ctx_req_op == CTX_MERGE |-> in_pass);

  // LEDGER
  grant_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req_valid |-> in_pass && predicting);

  grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_req_valid && !alloc_req_ready |=> alloc_req_valid && $stable(
      alloc_local
  ) && $stable(
      alloc_bytes
  ));

  colorless_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_req_valid |-> alloc_kind == REC_DATA && !alloc_report && !alloc_whole && alloc_bytes != '0);

  // QUEUES
  note_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) note_push |-> note_room);

  grant_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_push |-> grant_room);

  asked_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) asked_push |-> asked_room);

  tally_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) tally_push |-> tally_room);

  clock_on_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass || note_valid || demand_done |-> clock_enable);

endmodule
