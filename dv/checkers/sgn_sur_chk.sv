// Assertions on the job, ledger, context, insert and bitmap channels of sgn_sur.
module sgn_sur_chk
  import sgn_pkg::*;
  import sgn_sur_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input logic job_start,
    input logic colorless_done,
    input logic grants_done,
    input logic passes_done,
    input logic idle,
    input logic collecting,
    input logic passing,
    input logic clock_enable,

    // VISITS
    input logic               visit_valid,
    input logic               visit_ready,
    input logic [COUNT_W-1:0] visit_count,

    // LEDGER
    input logic               alloc_req_valid,
    input logic               alloc_req_ready,
    input logic [LOCAL_W-1:0] alloc_local,
    input logic [BYTES_W-1:0] alloc_bytes,
    input logic               alloc_report,
    input logic               alloc_whole,
    input logic               alloc_rsp_valid,

    // CONTEXT WRITES
    input logic                      ctx_req_valid,
    input logic                      ctx_req_ready,
    input ctx_op_e                   ctx_req_op,
    input logic        [LOCAL_W-1:0] ctx_req_local,
    input alloc_word_t               ctx_req_wdata,

    // INSERTS
    input logic                       insert_valid,
    input logic                       insert_ready,
    input insert_kind_e               insert_kind,
    input logic         [LOCAL_W-1:0] insert_local,
    input service_e                   insert_service,

    // QUEUES
    input logic [4:0] queue_push,
    input logic [4:0] queue_room,
    input logic       merge_direct,
    input logic       merge_landed,

    // BITMAPS
    input logic bits_valid,
    input logic pass_clears,
    input logic write_ops,

    // TIERS
    input tier_e                                             tier,
    input logic                                              overloaded_na,
    input logic                                              search_done,
    input logic  [  TOTAL_W-1:0]                             ceiling_total,
    input logic  [  BYTES_W-1:0]                             room,
    input logic                                              pointer_valid,
    input logic  [  LOCAL_W-1:0]                             pointer,
    input logic  [NUM_PORTS-1:0][NUM_TIERS-1:0][LOCAL_W-1:0] pointers
);

  localparam int unsigned UNANSWERED_W = LOCAL_W + 2;

  // JOB TRACKING
  // The ledger channel also carries the answers of the earlier passes, so only answers in the
  // surplus passes are counted.
  logic job_open;
  logic colorless_seen;
  logic grants_seen;
  logic alloc_accept;
  logic [UNANSWERED_W-1:0] outstanding;  // sent to the ledger, not answered

  assign alloc_accept = alloc_req_valid && alloc_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      colorless_seen <= 1'b0;
      grants_seen <= 1'b0;
      outstanding <= '0;
    end else begin
      if (job_start) begin
        job_open <= 1'b1;
        colorless_seen <= 1'b0;
        grants_seen <= 1'b0;
      end else if (passes_done) begin
        job_open <= 1'b0;
      end
      if (colorless_done && job_open) colorless_seen <= 1'b1;
      if (grants_done) grants_seen <= 1'b1;
      outstanding <= outstanding + UNANSWERED_W'(alloc_accept) -
          UNANSWERED_W'(alloc_rsp_valid && passing);
    end
  end

  // WAITING TRANSFERS
  // A transfer that waits keeps its valid and its payload until it is taken.
  localparam int unsigned NUM_CHANNELS = 3;
  localparam int unsigned PAYLOAD_W = ALLOC_WORD_W + LOCAL_W;

  logic [NUM_CHANNELS-1:0] channel_valid;
  logic [NUM_CHANNELS-1:0] channel_ready;
  logic [NUM_CHANNELS-1:0] channel_waiting;
  logic [NUM_CHANNELS-1:0][PAYLOAD_W-1:0] channel_payload;
  logic [NUM_CHANNELS-1:0][PAYLOAD_W-1:0] payload_held;

  assign channel_valid = {ctx_req_valid, alloc_req_valid, insert_valid};
  assign channel_ready = {ctx_req_ready, alloc_req_ready, insert_ready};
  assign channel_payload[2] = PAYLOAD_W'({ctx_req_local, ctx_req_wdata});
  assign channel_payload[1] = PAYLOAD_W'({alloc_local, alloc_bytes, alloc_report});
  assign channel_payload[0] = PAYLOAD_W'({insert_kind, insert_local, insert_service});

  always_ff @(posedge clk) begin
    channel_waiting <= rst_n ? channel_valid & ~channel_ready : '0;
    payload_held <= channel_payload;
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    transfer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      channel_waiting[channel] |->
        channel_valid[channel] && channel_payload[channel] == payload_held[channel]);
  end

  // JOB HANDSHAKE
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_open && idle);

  // The seal starts on grants_done, so no request may follow it until the next job.
  grants_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    grants_done |-> job_open && colorless_seen && !grants_seen && !job_start);

  grants_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
    grants_done |-> outstanding == '0 && !alloc_req_valid);

  no_request_after_grants :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req_valid |-> !grants_seen);

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    passes_done |-> job_open && colorless_seen && !job_start && (grants_seen || grants_done));

  done_after_everything :
  assert property (@(posedge clk) disable iff (!rst_n)
    passes_done |->
      outstanding == '0 && !alloc_req_valid && !ctx_req_valid && !insert_valid && !bits_valid);

  work_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_req_valid || ctx_req_valid || insert_valid || bits_valid |-> job_open);

  // VISITS
  visits_in_collect :
  assert property (@(posedge clk) disable iff (!rst_n) visit_ready |-> collecting);

  visits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    visit_valid && visit_ready |-> visit_count < COUNT_W'(ALLOCS_PER_PORT));

  // LEDGER
  alloc_partial_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_req_valid |-> !alloc_whole && alloc_bytes != '0 && passing);

  // A response may come in the cycle of its request.
  alloc_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_rsp_valid && passing |-> outstanding != '0 || alloc_accept);

  // A ceiling is never taken whose total exceeds the room of its tier.
  total_within_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    search_done |-> ceiling_total <= TOTAL_W'(room));

  best_effort_after_overload :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_req_valid && tier == TIER_BE |-> !overloaded_na);

  // CONTEXT AND INSERTS
  ctx_request_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_req_valid |-> ctx_req_op inside {CTX_WRITE, CTX_MERGE});

  insert_si_min :
  assert property (@(posedge clk) disable iff (!rst_n)
    insert_valid |->
      insert_kind == INSERT_SI_MIN && insert_service inside {SVC_NON_ASSURED, SVC_BEST_EFFORT});

  // QUEUES
  // Reads and requests go out only with room reserved behind them, so no push ever waits.
  pushes_find_room :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push & ~queue_room) == '0);

  // A head taken with no queued colorless answer is the record whose answer arrives now.
  merge_answer_arriving :
  assert property (@(posedge clk) disable iff (!rst_n) merge_direct |-> merge_landed);

  // BITMAPS
  bits_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass_clears && write_ops));

  // POINTERS
  pointer_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    pointer_valid |-> int'(pointer) < int'(ALLOCS_PER_PORT) && passing);

  pointers_move_with_leftover :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      pointer_valid
  ) && $past(
      rst_n
  ) |-> pointers == $past(
      pointers
  ));

  // CLOCK GATE
  work_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start || visit_valid || colorless_done || passing || grants_done || passes_done |-> clock_enable);

endmodule
