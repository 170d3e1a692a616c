// Ledger and seal checks of the service chain: fitting requests are granted, and every grant is listed.
module sgn_formal_service_grant_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input port_cfg_t port_cfg[NUM_PORTS],

    // JOBS
    input logic              job_start,
    input logic [PORT_W-1:0] job_port,
    input logic              job_sealed,

    // ALLOCATION CHANNEL
    input logic                         req_valid,
    input logic                         req_ready,
    input record_kind_e                 req_kind,
    input logic         [  LOCAL_W-1:0] req_local,
    input logic         [PROFILE_W-1:0] req_profile,
    input logic         [  BYTES_W-1:0] req_bytes,
    input logic                         req_report,
    input logic                         req_whole,
    input logic                         rsp_valid,
    input logic                         rsp_granted,
    input logic         [  BYTES_W-1:0] rsp_bytes,

    // GRANT STREAMS
    input logic [NUM_PORTS-1:0]                    gnt_tvalid,
    input logic [NUM_PORTS-1:0]                    gnt_tready,
    input logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata,
    input logic [NUM_PORTS-1:0]                    gnt_tlast
);

  // SIZES
  localparam int unsigned FLIGHT_DEPTH = 8;  // requests taken and not yet answered
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_DEPTH);
  localparam int unsigned FIT_W = RECORD_CNT_W;
  localparam int unsigned COST_W = BYTES_W + 2;
  localparam int unsigned LISTS_PER_PORT = 2;  // sealed lists waiting to stream

  // JOB SETTINGS
  logic [PORT_W-1:0] port;
  logic [BYTES_W-1:0] capacity;
  logic [BYTES_W-1:0] min_grant;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;

  always_ff @(posedge clk) begin
    if (job_start) begin
      port         <= job_port;
      capacity     <= port_cfg[job_port].capacity;
      min_grant    <= port_cfg[job_port].min_grant;
      report_bytes <= port_cfg[job_port].report_bytes;
      overhead     <= port_cfg[job_port].overhead;
    end
  end

  // FITTING PREFIX
  // A request fits when it and every request of the job before it are whole data requests whose
  // worst costs sum to at most CAPACITY and whose number is at most MAX_RECORDS. The worst cost
  // charges a poll the minimum grant, because a poll that opens a burst needs that room too.
  logic request_accept;
  logic [COST_W-1:0] request_cost;
  logic [COST_W-1:0] spent;
  logic [FIT_W-1:0] fit_count;
  logic fitting;
  logic request_fits;
  logic [BYTES_W-1:0] fit_bytes[MAX_RECORDS];

  assign request_accept = req_valid && req_ready;
  assign request_cost = COST_W'((req_bytes > min_grant) ? req_bytes : min_grant) + COST_W'(overhead[req_profile])
      + (req_report ? COST_W'(report_bytes) : '0);
  assign request_fits = fitting && req_kind == REC_DATA && req_whole
      && (req_bytes == '0 || req_bytes >= min_grant)
      && 32'(spent) + 32'(request_cost) <= 32'(capacity) && 32'(fit_count) < MAX_RECORDS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fitting   <= 1'b0;
      spent     <= '0;
      fit_count <= '0;
    end else if (job_start) begin
      fitting   <= 1'b1;
      spent     <= '0;
      fit_count <= '0;
    end else if (request_accept) begin
      if (request_fits) begin
        spent <= spent + request_cost;
        fit_count <= fit_count + 1'b1;
        fit_bytes[fit_count[RECORD_IDX_W-1:0]] <= req_bytes;
      end else begin
        fitting <= 1'b0;
      end
    end
  end

  // RESPONSES
  logic [FIT_W-1:0] answered;
  logic [FLIGHT_W:0] in_flight;
  logic [FLIGHT_W-1:0] request_slot;
  logic [FLIGHT_W-1:0] answer_slot;
  logic [LOCAL_W-1:0] flight_local[FLIGHT_DEPTH];
  logic [FLIGHT_DEPTH-1:0] flight_data;  // windows have no Alloc-ID
  logic [ALLOCS_PER_PORT-1:0] granted;
  logic grant_expected;
  logic grant_ok;

  assign grant_expected = rsp_valid && answered < fit_count;
  assign grant_ok = rsp_granted && rsp_bytes == fit_bytes[answered[RECORD_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered     <= '0;
      in_flight    <= '0;
      request_slot <= '0;
      answer_slot  <= '0;
      granted      <= '0;
    end else begin
      if (job_start) begin
        answered <= '0;
        granted  <= '0;
      end else if (rsp_valid && answered != '1) begin
        answered <= answered + 1'b1;
      end

      if (request_accept) begin
        flight_local[request_slot] <= req_local;
        flight_data[request_slot] <= req_kind == REC_DATA;
        request_slot <= request_slot + 1'b1;
      end
      if (rsp_valid) begin
        answer_slot <= answer_slot + 1'b1;
        if (rsp_granted && flight_data[answer_slot]) granted[flight_local[answer_slot]] <= 1'b1;
      end
      in_flight <= in_flight + (FLIGHT_W + 1)'(request_accept) - (FLIGHT_W + 1)'(rsp_valid);
    end
  end

  // SEALED LISTS
  // Each port streams its lists in seal order, so the sets granted wait in a short queue per port.
  logic [NUM_PORTS-1:0][LISTS_PER_PORT-1:0][ALLOCS_PER_PORT-1:0] expected;
  logic [NUM_PORTS-1:0][1:0] waiting;
  logic [NUM_PORTS-1:0] head;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] seen;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] seen_now;
  logic [NUM_PORTS-1:0] list_end;
  logic [NUM_PORTS-1:0] listed_ok;
  grant_record_t [NUM_PORTS-1:0] record;

  always_comb begin
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      record[index] = grant_record_t'(gnt_tdata[index]);
      list_end[index] = gnt_tvalid[index] && gnt_tready[index] && gnt_tlast[index];
      seen_now[index] = seen[index];
      if (gnt_tvalid[index] && gnt_tready[index] && record[index].kind == REC_DATA) begin
        seen_now[index][record[index].alloc_id[LOCAL_W-1:0]] = 1'b1;
      end
      listed_ok[index] = waiting[index] != '0 && (expected[index][head[index]] & ~seen_now[index]) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      head    <= '0;
      seen    <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_PORTS; index++) begin
        seen[index] <= list_end[index] ? '0 : seen_now[index];
        if (list_end[index]) head[index] <= !head[index];
        if (job_sealed && port == PORT_W'(index)) begin
          expected[index][head[index] ^ waiting[index][0]] <= granted;
        end
        waiting[index] <= waiting[index] + 2'(job_sealed && port == PORT_W'(index))
            - 2'(list_end[index] && waiting[index] != '0);
      end
    end
  end

  // PROPERTIES
  // The formal harness states the same properties as single expressions.
`ifndef FORMAL
  service_grant_fits :
  assert property (@(posedge clk) disable iff (!rst_n) grant_expected |-> grant_ok);

  service_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) < FLIGHT_DEPTH);

  for (genvar index = 0; index < NUM_PORTS; index++) begin : g_port
    service_grant_listed :
    assert property (@(posedge clk) disable iff (!rst_n) list_end[index] |-> listed_ok[index]);
  end
`endif

endmodule
