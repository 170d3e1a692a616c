// Assertions on the job, scan, context, ledger and insert channels of sgn_gtd.
module sgn_gtd_chk
  import sgn_pkg::*;
#(
    parameter int unsigned HIT_DEPTH = 4,
    parameter int unsigned POST_DEPTH = 32,
    localparam int unsigned HIT_COUNT_W = $clog2(HIT_DEPTH) + 1,
    localparam int unsigned POST_COUNT_W = $clog2(POST_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input logic job_start,
    input logic job_active,
    input logic passes_done,

    // SCAN AND BIT CLEAR
    input logic start_valid,
    input logic start_ready,
    input logic [PORT_W-1:0] scan_port,
    input map_mask_t scan_maps,
    input logic hit_valid,
    input logic hit_ready,
    input logic hit_found,
    input logic bits_valid,
    input logic bits_set,

    // CONTEXT READS
    input logic ctx_req_valid,
    input logic ctx_req_ready,
    input ctx_op_e ctx_req_op,
    input logic [LOCAL_W-1:0] ctx_req_local,
    input logic ctx_rsp_valid,

    // LEDGER
    input logic alloc_req_valid,
    input logic alloc_req_ready,
    input logic [LOCAL_W-1:0] alloc_local,
    input logic [BYTES_W-1:0] alloc_bytes,
    input logic alloc_whole,
    input logic alloc_rsp_valid,

    // INSERTS
    input logic insert_valid,
    input logic insert_ready,
    input insert_kind_e insert_kind,
    input logic [LOCAL_W-1:0] insert_local,
    input logic [BYTES_W-1:0] insert_booking,

    // QUEUES
    input logic [HIT_COUNT_W-1:0] hit_count,
    input logic [POST_COUNT_W-1:0] reserved_count,
    input logic clock_enable
);

  localparam int unsigned OUTSTANDING_W = POST_COUNT_W + 1;
  localparam logic [HIT_COUNT_W-1:0] HIT_FULL = HIT_COUNT_W'(HIT_DEPTH);
  localparam logic [POST_COUNT_W-1:0] POST_FULL = POST_COUNT_W'(POST_DEPTH);

  // JOB TRACKING
  logic job_open;
  logic ctx_issue;
  logic alloc_accept;
  logic insert_accept;
  logic [OUTSTANDING_W-1:0] outstanding;  // sent to the ledger, not answered
  logic [OUTSTANDING_W-1:0] answered;  // answered, insert not taken
  logic [CTX_RSP_LATENCY-1:0] read_due;

  assign ctx_issue = ctx_req_valid && ctx_req_ready;
  assign alloc_accept = alloc_req_valid && alloc_req_ready;
  assign insert_accept = insert_valid && insert_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      outstanding <= '0;
      answered <= '0;
      read_due <= '0;
    end else begin
      if (job_start) job_open <= 1'b1;
      else if (passes_done) job_open <= 1'b0;
      outstanding <= outstanding + OUTSTANDING_W'(alloc_accept) - OUTSTANDING_W'(alloc_rsp_valid);
      answered <= answered + OUTSTANDING_W'(alloc_rsp_valid) - OUTSTANDING_W'(insert_accept);
      read_due <= {read_due[CTX_RSP_LATENCY-2:0], ctx_issue};
    end
  end

  // WAITING TRANSFERS
  // A transfer that waits keeps its valid and its payload until it is taken.
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned PAYLOAD_W = 64;

  logic [NUM_CHANNELS-1:0] channel_valid;
  logic [NUM_CHANNELS-1:0] channel_ready;
  logic [NUM_CHANNELS-1:0] channel_waiting;
  logic [NUM_CHANNELS-1:0][PAYLOAD_W-1:0] channel_payload;
  logic [NUM_CHANNELS-1:0][PAYLOAD_W-1:0] payload_held;

  assign channel_valid = {start_valid, ctx_req_valid, alloc_req_valid, insert_valid};
  assign channel_ready = {start_ready, ctx_req_ready, alloc_req_ready, insert_ready};
  assign channel_payload[3] = PAYLOAD_W'({scan_port, scan_maps});
  assign channel_payload[2] = PAYLOAD_W'(ctx_req_local);
  assign channel_payload[1] = PAYLOAD_W'({alloc_local, alloc_bytes});
  assign channel_payload[0] = PAYLOAD_W'({insert_kind, insert_local, insert_booking});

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
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_open);

  done_once :
  assert property (@(posedge clk) disable iff (!rst_n) passes_done |-> job_open && !job_start);

  done_after_everything :
  assert property (@(posedge clk) disable iff (!rst_n)
    passes_done |->
      outstanding == '0 && answered == '0 && read_due == '0 && hit_count == '0 &&
      reserved_count == '0 && !alloc_req_valid && !insert_valid && !ctx_req_valid);

  work_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid || hit_ready && hit_valid || bits_valid || ctx_req_valid || alloc_req_valid ||
      insert_valid |-> job_open && job_active);

  // SCAN
  clear_only :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid |-> !bits_set);

  // CONTEXT
  ctx_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_req_valid |-> ctx_req_op == CTX_READ);

  ctx_response_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_rsp_valid == read_due[CTX_RSP_LATENCY-1]);

  // LEDGER
  alloc_whole_only :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req_valid |-> alloc_whole);

  // A response may come in the cycle of its request.
  alloc_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_rsp_valid |-> outstanding != '0 || alloc_accept);

  alloc_closed_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> outstanding == '0);

  // INSERTS
  insert_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> answered != '0);

  insert_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    insert_valid |-> insert_kind inside {INSERT_SERVED, INSERT_CARRY});

  // QUEUES
  hit_fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) hit_count <= HIT_FULL);

  hit_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    hit_count == HIT_FULL |-> !(hit_valid && hit_ready && hit_found));

  post_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_count <= POST_FULL);

  post_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_count == POST_FULL |-> !ctx_issue);

  // CLOCK GATE
  work_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) job_open || job_start |-> clock_enable);

endmodule
