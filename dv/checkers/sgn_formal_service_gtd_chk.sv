// Fixed-pass checks of the service chain: every urgent Alloc-ID is asked for first, within its booking.
module sgn_formal_service_gtd_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input port_cfg_t port_cfg[NUM_PORTS],

    // JOBS
    input logic               job_start,
    input logic [ PORT_W-1:0] job_port,
    input logic [FRAME_W-1:0] job_frame,
    input logic               fixed_done,
    input logic               demand_done,

    // SCANS
    input logic                 scan_valid,
    input logic                 scan_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input map_mask_t            scan_maps,  // only the carry map
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 scan_demand,
    input logic                 hit_valid,
    input logic                 hit_ready,
    input logic                 hit_found,
    input logic                 hit_last,
    input logic   [LOCAL_W-1:0] hit_local,
    /* verilator lint_off UNUSEDSIGNAL */
    input map_mask_t            hit_maps,  // only the due maps
    /* verilator lint_on UNUSEDSIGNAL */

    // CONTEXT READS
    input logic                ctx_valid,
    input logic                ctx_ready,
    input ctx_op_e             ctx_op,
    input logic  [LOCAL_W-1:0] ctx_local,
    input logic                ctx_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input alloc_word_t         ctx_rsp_word,  // only the context word
    /* verilator lint_on UNUSEDSIGNAL */

    // NODE LOOKUPS
    input logic   [LOCAL_W-1:0] node_req_local,
    input logic                 node_rsp_valid,
    input logic                 node_rsp_hit,
    input node_service_t        node_rsp_fixed_service,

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

    // CALENDAR INSERTS
    input logic                       insert_valid,
    input logic                       insert_ready,
    input insert_kind_e               insert_kind,
    input logic         [LOCAL_W-1:0] insert_local,
    input logic         [FRAME_W-1:0] insert_frame
);

  // SIZES
  localparam int unsigned FLIGHT_DEPTH = 8;  // requests taken and not yet answered
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT_DEPTH);

  // JOB SETTINGS
  logic [FRAME_W-1:0] frame;
  logic [BYTES_W-1:0] min_grant;
  logic [GRANULE_LOG_W-1:0] granule_log;
  logic fixed_part;  // from the job start to the end of the fixed pass

  always_ff @(posedge clk) begin
    if (job_start) begin
      frame       <= job_frame;
      min_grant   <= port_cfg[job_port].min_grant;
      granule_log <= port_cfg[job_port].granule_log;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) fixed_part <= 1'b0;
    else if (job_start) fixed_part <= 1'b1;
    else if (fixed_done) fixed_part <= 1'b0;
  end

  // CONTEXT RESPONSES
  // Every access but CTX_WRITE and CTX_NODE_BYTES is answered, in order and after a varying delay, so the Alloc-ID
  // of each answer is kept in a queue of the accesses in flight. The queue is deeper than the
  // join and the bank can hold, which the overflow check below confirms.
  localparam int unsigned ACCESS_DEPTH = 16;
  localparam int unsigned ACCESS_W = $clog2(ACCESS_DEPTH);

  logic access_taken;
  logic [ACCESS_W-1:0] access_write;
  logic [ACCESS_W-1:0] access_read;
  logic [ACCESS_W:0] access_count;
  logic access_is_read[ACCESS_DEPTH];
  logic [LOCAL_W-1:0] access_local[ACCESS_DEPTH];
  logic read_answered;
  logic [LOCAL_W-1:0] answered_local;
  context_t answered_context;
  context_t known_context[ALLOCS_PER_PORT];
  logic access_ok;  // no answer without an access, and no overflow

  assign access_taken = ctx_valid && ctx_ready && ctx_op != CTX_WRITE && ctx_op != CTX_NODE_BYTES;
  assign access_ok = (!ctx_rsp_valid || access_count != '0) && 32'(access_count) <= ACCESS_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_write <= '0;
      access_read  <= '0;
      access_count <= '0;
    end else begin
      if (access_taken) access_write <= access_write + 1'b1;
      if (ctx_rsp_valid) access_read <= access_read + 1'b1;
      access_count <= access_count + (ACCESS_W + 1)'(access_taken) - (ACCESS_W + 1)'(ctx_rsp_valid);
    end
    if (access_taken) begin
      access_is_read[access_write] <= ctx_op == CTX_READ;
      access_local[access_write]   <= ctx_local;
    end
  end

  assign read_answered = ctx_rsp_valid && access_count != '0 && access_is_read[access_read];
  assign answered_local = access_local[access_read];
  assign answered_context = ctx_rsp_word.context_word;

  // NODE ANSWERS
  // A node that serves the visit stands for the context read, with the fields of the booking
  // amount taken from the node.
  logic [LOCAL_W-1:0] lookup_local[NODE_RSP_LATENCY];
  logic node_answered;
  logic [LOCAL_W-1:0] node_local;
  context_t node_context;

  always_ff @(posedge clk) begin
    lookup_local[0] <= node_req_local;
    for (int stage = 1; stage < int'(NODE_RSP_LATENCY); stage++) begin
      lookup_local[stage] <= lookup_local[stage-1];
    end
  end

  assign node_answered = node_rsp_valid && node_rsp_hit && node_rsp_fixed_service.served;
  assign node_local = lookup_local[NODE_RSP_LATENCY-1];

  always_comb begin
    node_context = '0;
    node_context.active = 1'b1;
    node_context.reporting = node_rsp_fixed_service.reporting;
    node_context.onu_id = node_rsp_fixed_service.onu_id;
    node_context.profile = node_rsp_fixed_service.profile;
    node_context.ab_min = node_rsp_fixed_service.ab_min;
  end

  // DUE AND URGENT ALLOC-IDS
  // Every hit of the fixed pass and every demand hit in MAP_DUE_OTHER is due. A hit of the scan of
  // MAP_DUE_CARRY is also urgent, and it is pending until it is asked for, or until its context
  // read shows it inactive.
  logic carry_scan;
  logic due_scan;  // any scan of the fixed pass
  logic scan_accept;
  logic hit_accept;
  logic request_accept;
  logic [ALLOCS_PER_PORT-1:0] urgent;
  logic [ALLOCS_PER_PORT-1:0] due;
  logic [ALLOCS_PER_PORT-1:0] known;
  logic [ALLOCS_PER_PORT-1:0] inactive;
  logic [ALLOCS_PER_PORT-1:0] requested;
  logic [ALLOCS_PER_PORT-1:0] pending;
  logic urgent_request;

  assign scan_accept = scan_valid && scan_ready;
  assign hit_accept = hit_valid && hit_ready;
  assign request_accept = req_valid && req_ready;
  assign pending = urgent & ~requested & ~inactive;
  assign urgent_request = urgent[req_local] && !requested[req_local];

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      carry_scan <= 1'b0;
      due_scan   <= 1'b0;
      urgent     <= '0;
      due        <= '0;
      known      <= '0;
      inactive   <= '0;
      requested  <= '0;
    end else begin
      if (scan_accept) begin
        carry_scan <= fixed_part && !scan_demand && scan_maps[MAP_DUE_CARRY];
        due_scan   <= fixed_part && !scan_demand;
      end else if (hit_accept && hit_last) begin
        carry_scan <= 1'b0;
        due_scan   <= 1'b0;
      end
      if (hit_accept && hit_found && carry_scan) urgent[hit_local] <= 1'b1;
      if (hit_accept && hit_found && (due_scan || hit_maps[MAP_DUE_OTHER])) due[hit_local] <= 1'b1;

      if (read_answered && !known[answered_local]) begin
        known[answered_local] <= 1'b1;
        known_context[answered_local] <= answered_context;
        inactive[answered_local] <= !answered_context.active;
      end
      if (node_answered && !known[node_local]) begin
        known[node_local] <= 1'b1;
        known_context[node_local] <= node_context;
      end

      if (request_accept && fixed_part) requested[req_local] <= 1'b1;
    end
  end

  // Request of an urgent Alloc-ID: whole, within its base grant, with its own profile, and with the
  // report flag only when it reports, so that it costs at most its booking amount.
  /* verilator lint_off UNUSEDSIGNAL */
  context_t request_context;  // only the fields of the booking amount
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BYTES_W-1:0] base_grant;
  logic first_ok;
  logic size_ok;

  assign request_context = known_context[req_local];
  assign base_grant = round_up_granule((request_context.ab_min > min_grant) ? request_context.ab_min : min_grant,
                                       granule_log);
  assign first_ok = urgent_request || pending == '0;
  assign size_ok = known[req_local] && req_kind == REC_DATA && req_whole
      && (req_bytes == '0 || req_bytes >= min_grant) && req_bytes <= base_grant
      && req_profile == request_context.profile && (!req_report || request_context.reporting);

  // OUTCOMES
  // Every answered request posts a calendar event of the job's list, served after a grant and a
  // carry after a refusal, so no due event is dropped.
  logic [FLIGHT_W-1:0] request_slot;
  logic [FLIGHT_W-1:0] answer_slot;
  logic [LOCAL_W-1:0] flight_local[FLIGHT_DEPTH];
  logic [ALLOCS_PER_PORT-1:0] granted;
  logic [ALLOCS_PER_PORT-1:0] refused;
  logic [ALLOCS_PER_PORT-1:0] served_posted;
  logic [ALLOCS_PER_PORT-1:0] carry_posted;
  logic insert_accept;
  logic posted_ok;
  logic outcome_ok;
  logic settled_ok;

  assign insert_accept = insert_valid && insert_ready && insert_frame == frame;
  assign posted_ok = (granted & ~served_posted) == '0 && (refused & ~carry_posted) == '0;
  assign outcome_ok = pending == '0 && posted_ok;
  assign settled_ok = posted_ok && (due & ~inactive & ~served_posted & ~carry_posted) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_slot <= '0;
      answer_slot  <= '0;
    end else begin
      if (request_accept) request_slot <= request_slot + 1'b1;
      if (rsp_valid) answer_slot <= answer_slot + 1'b1;
    end
    if (request_accept) flight_local[request_slot] <= req_local;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      granted       <= '0;
      refused       <= '0;
      served_posted <= '0;
      carry_posted  <= '0;
    end else begin
      if (rsp_valid) begin
        if (rsp_granted) granted[flight_local[answer_slot]] <= 1'b1;
        else refused[flight_local[answer_slot]] <= 1'b1;
      end
      if (insert_accept && insert_kind == INSERT_SERVED) served_posted[insert_local] <= 1'b1;
      if (insert_accept && insert_kind == INSERT_CARRY) carry_posted[insert_local] <= 1'b1;
    end
  end

  // PROPERTIES
  // The formal harness states the same properties as single expressions.
`ifndef FORMAL
  service_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n) request_accept && fixed_part |-> first_ok);

  service_urgent_sized :
  assert property (@(posedge clk) disable iff (!rst_n) request_accept && fixed_part && urgent_request |-> size_ok);

  service_urgent_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) fixed_done |-> outcome_ok);

  service_due_settled :
  assert property (@(posedge clk) disable iff (!rst_n) demand_done |-> settled_ok);

  service_access_order :
  assert property (@(posedge clk) disable iff (!rst_n) access_ok);
`endif

endmodule
