// Assertions on the ledger channel, the seal and the grant streams of sgn_grant.
module sgn_grant_chk
  import sgn_pkg::*;
#(
    parameter int unsigned LATENCY = 3  // ledger cycles from accepted request to response
) (
    input logic clk,
    input logic rst_n,
    input port_cfg_t port_cfg[NUM_PORTS],

    // JOB
    input logic               job_start,
    input logic               job_grants_done,
    input logic               job_passes_done,
    input logic               job_sealed,
    input logic [ PORT_W-1:0] job_port,
    input logic [FRAME_W-1:0] job_frame,
    input logic               job_late,
    input logic               idle,
    input logic               open,

    // LEDGER
    input logic                            req_valid,
    input logic                            req_ready,
    input record_kind_e                    req_kind,
    input logic         [       ONU_W-1:0] req_onu,
    input logic         [     BYTES_W-1:0] req_bytes,
    input logic                            req_whole,
    input logic                            rsp_valid,
    input logic                            rsp_granted,
    input logic         [     BYTES_W-1:0] rsp_bytes,
    input logic         [     BYTES_W-1:0] room,
    input logic         [     BYTES_W-1:0] used,
    input logic         [RECORD_CNT_W-1:0] record_count,

    // SEAL
    input logic [   PORT_W-1:0]      seal_port,
    input logic [  BYTES_W-1:0]      frame_end,
    input logic [NUM_PORTS-1:0][1:0] buffer_full,
    input logic [NUM_PORTS-1:0]      fill_buffer,
    input logic [NUM_PORTS-1:0]      stream_write,

    // STREAMS
    input logic [NUM_PORTS-1:0]                    gnt_tvalid,
    input logic [NUM_PORTS-1:0]                    gnt_tready,
    input logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata,
    input logic [NUM_PORTS-1:0]                    gnt_tlast,
    input logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser
);

  localparam grant_record_t EMPTY_RECORD = '{kind: REC_EMPTY, default: '0};
  localparam int unsigned SPAN_W = BYTES_W + 2;

  // Settings of one list, as the job saw them at its start
  typedef struct packed {
    logic [GRANT_TUSER_W-1:0] user;
    logic [RECORD_CNT_W-1:0] count;
    logic [BYTES_W-1:0] capacity;
    logic [REPORT_BYTES_W-1:0] report_bytes;
    logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;
  } list_t;

  logic accepted;
  logic [LATENCY-1:0] whole_delay;
  logic [LATENCY-1:0][BYTES_W-1:0] bytes_delay;
  logic [BYTES_W-1:0] job_capacity;
  logic [FRAME_W-1:0] list_frame;
  logic [REPORT_BYTES_W-1:0] job_report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] job_overhead;
  list_t job_list;

  assign accepted = req_valid && req_ready;

  // Request as it was when the present response was asked for
  always_ff @(posedge clk) begin
    whole_delay <= {whole_delay[LATENCY-2:0], req_whole};
    bytes_delay <= {bytes_delay[LATENCY-2:0], req_bytes};
  end

  // JOB
  always_ff @(posedge clk) begin
    if (job_start && idle) begin
      job_capacity     <= port_cfg[job_port].capacity;
      list_frame       <= job_frame;
      job_report_bytes <= port_cfg[job_port].report_bytes;
      job_overhead     <= port_cfg[job_port].overhead;
    end
  end

  assign job_list = '{
          user: {job_late, list_frame},
          count: record_count,
          capacity: job_capacity,
          report_bytes: job_report_bytes,
          overhead: job_overhead
      };

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> idle);

  // HAND-OVER
  // The seal starts on grants_done and the list is published once passes_done has come too, in
  // whichever order the seal and the write-back end.
  logic job_open;
  logic grants_seen;
  logic passes_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open    <= 1'b0;
      grants_seen <= 1'b0;
      passes_seen <= 1'b0;
    end else if (job_start && idle) begin
      job_open    <= 1'b1;
      grants_seen <= 1'b0;
      passes_seen <= 1'b0;
    end else begin
      if (job_sealed) job_open <= 1'b0;
      if (job_grants_done) grants_seen <= 1'b1;
      if (job_passes_done) passes_seen <= 1'b1;
    end
  end

  grants_done_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) job_grants_done |-> open && !grants_seen);

  passes_done_after_grants :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_passes_done |-> job_open && (grants_seen || job_grants_done) && !passes_seen && !job_sealed);

  sealed_after_both :
  assert property (@(posedge clk) disable iff (!rst_n) job_sealed |-> job_open && grants_seen && passes_seen);

  sealed_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_sealed |=> !job_sealed);

  // LEDGER CHANNEL
  // Ready lasts a cycle past the open phase, so a request must come in that phase alone.
  ready_only_open :
  assert property (@(posedge clk) req_ready |-> rst_n && (open || $past(open)));

  request_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> open);

  request_kind :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> req_kind != REC_EMPTY);

  request_onu_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> int'(req_onu) < int'(NUM_ONUS));

  answered_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> ##LATENCY rsp_valid);

  answer_was_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(accepted, LATENCY));

  refusal_is_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_granted |-> rsp_bytes == '0);

  whole_or_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp_granted && whole_delay[LATENCY-1] |-> rsp_bytes == bytes_delay[LATENCY-1]);

  part_within_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && rsp_granted |-> rsp_bytes <= bytes_delay[LATENCY-1]);

  used_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) !idle |-> room <= job_capacity);

  // The exported used count must follow the room exactly
  used_beside_room :
  assert property (@(posedge clk) disable iff (!rst_n) !idle |-> used + room == job_capacity);

  records_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) record_count <= RECORD_CNT_W'(MAX_RECORDS));

  // SEAL
  // The seal must lay out exactly the bytes that the ledger charged, and send one event per data
  // record.
  seal_matches_ledger :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_sealed |-> frame_end == job_capacity - room);

  // STREAMS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    list_t lists[2];
    logic [1:0] queued;
    logic put;
    logic put_slot;
    logic get;
    logic taken;
    logic [RECORD_CNT_W-1:0] beats;
    logic [SPAN_W-1:0] stream_end;
    logic [ONU_W-1:0] last_onu;
    logic data_seen;  // windows come before every data record of a list
    logic window;
    grant_record_t record;
    list_t current;
    logic [SPAN_W-1:0] lead;
    logic [SPAN_W-1:0] record_end;

    assign record = grant_record_t'(gnt_tdata[port]);
    assign taken = gnt_tvalid[port] && gnt_tready[port];
    assign put = job_sealed && seal_port == PORT_W'(port);
    assign get = taken && gnt_tlast[port];
    assign put_slot = queued == 2'd2 || (queued == 2'd1 && !get);
    assign current = lists[0];

    // Sealed lists of this port, oldest first
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        queued <= '0;
      end else begin
        if (get) begin
          lists[0] <= lists[1];
        end
        if (put) begin
          lists[put_slot] <= job_list;
        end
        queued <= queued + 2'(put) - 2'(get);
      end
    end

    assign window = record.kind == REC_SN_WINDOW || record.kind == REC_RANGING_WINDOW;
    assign lead = (!window && (!data_seen || record.onu_id != last_onu))
        ? SPAN_W'(current.overhead[record.profile]) : '0;
    assign record_end = SPAN_W'(record.start) + SPAN_W'(record.size)
        + SPAN_W'(record.report ? current.report_bytes : '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beats      <= '0;
        stream_end <= '0;
        data_seen  <= 1'b0;
      end else if (taken) begin
        beats      <= gnt_tlast[port] ? '0 : beats + 1'b1;
        stream_end <= gnt_tlast[port] ? '0 : record_end;
        data_seen  <= !gnt_tlast[port] && (data_seen || !window);
        last_onu   <= record.onu_id;
      end
    end

    // A list write reaches the stream one cycle after the seal, and the publish must follow it
    write_before_publish :
    assert property (@(posedge clk) disable iff (!rst_n) put |-> !stream_write[port]);

    write_into_free_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
      stream_write[port] || put |-> !buffer_full[port][fill_buffer[port]]);

    quiet_in_reset :
    assert property (@(posedge clk) !rst_n |-> !gnt_tvalid[port]);

    beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      gnt_tvalid[port] && !gnt_tready[port] |=> gnt_tvalid[port] && $stable(
        gnt_tdata[port]
    ) && $stable(
        gnt_tlast[port]
    ) && $stable(
        gnt_tuser[port]
    ));

    beat_of_sealed_list :
    assert property (@(posedge clk) disable iff (!rst_n) gnt_tvalid[port] |-> queued != '0);

    at_most_two_lists :
    assert property (@(posedge clk) disable iff (!rst_n) queued <= 2'd2);

    last_closes_list :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> gnt_tlast[port] == (current.count == '0 || beats + 1'b1 == current.count));

    list_user :
    assert property (@(posedge clk) disable iff (!rst_n) taken |-> gnt_tuser[port] == current.user);

    empty_list_marker :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken && current.count == '0 |-> record == EMPTY_RECORD);

    data_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken && current.count != '0 && !window |-> record.kind == REC_DATA && record.spare == 1'b0
        && record.alloc_id[ALLOC_W-1:LOCAL_W] == (ALLOC_W - LOCAL_W)'(port));

    window_record :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken && current.count != '0 && window |-> !data_seen && record.spare == 1'b0
        && record.alloc_id == '0 && record.onu_id == '0 && record.profile == '0 && !record.report);

    // Each record starts after the one before it, and an ONU change leaves room for a burst
    // overhead in front of the new burst.
    no_overlap :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken && current.count != '0 |-> SPAN_W'(record.start) >= stream_end + lead);

    within_capacity :
    assert property (@(posedge clk) disable iff (!rst_n)
      taken && current.count != '0 |-> record_end <= SPAN_W'(current.capacity));
  end

endmodule
