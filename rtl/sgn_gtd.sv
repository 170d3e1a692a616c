// Fixed pass of the guaranteed phase, one due Alloc-ID per cycle.
module sgn_gtd
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sgn_cfg_if.user cfg,
    sgn_job_if.engine job,
    sgn_ffs_if.scanner ffs,
    sgn_bitmap_if.source bits,
    sgn_ctx_if.client ctx,
    sgn_alloc_if.client alloc,
    sgn_insert_if.source insert
);

  // SIZES
  localparam int unsigned HIT_DEPTH = 4;
  localparam int unsigned HIT_INDEX_W = $clog2(HIT_DEPTH);
  localparam int unsigned HIT_COUNT_W = HIT_INDEX_W + 1;

  // The post queue holds an Alloc-ID from its context read until its insert is taken. Its depth
  // covers the context latency, the field stages and the ledger round trip at one entry per cycle.
  localparam int unsigned POST_DEPTH = 32;
  localparam int unsigned POST_INDEX_W = $clog2(POST_DEPTH);
  localparam int unsigned POST_POINTER_W = POST_INDEX_W + 1;
  localparam int unsigned POST_COUNT_W = POST_INDEX_W + 1;
  localparam int unsigned EXTRA_W = OVERHEAD_W + 1;

  localparam map_mask_t CARRY_MAPS = map_mask_t'(1) << MAP_DUE_CARRY;
  localparam map_mask_t FIXED_MAPS = map_mask_t'(1) << MAP_DUE_FIXED;

  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_CARRY,
    PASS_FIXED,
    PASS_DRAIN
  } pass_state_e;

  // Context fields that travel with an Alloc-ID to its insert
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic reporting;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] si_min;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
  } service_t;

  typedef struct packed {
    service_t service;
    logic [BYTES_W-1:0] bytes;
    logic [BYTES_W-1:0] booking;
  } post_entry_t;

  // CLOCK GATE
  pass_state_e pass_state;
  logic gate_enable;
  logic gated_clk;

  assign gate_enable = job.start || job.active || (pass_state != PASS_IDLE);

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (gate_enable),
      .gated_clk(gated_clk)
  );

  // JOB PARAMETERS
  logic job_accept;
  logic [PORT_W-1:0] job_port;
  logic [FRAME_W-1:0] job_frame;
  logic [GRANULE_LOG_W-1:0] granule_log;
  logic [BYTES_W-1:0] min_grant;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;

  assign job_accept = job.start && (pass_state == PASS_IDLE);

  always_ff @(posedge gated_clk) begin
    if (job_accept) begin
      job_port     <= job.port;
      job_frame    <= job.list_frame;
      granule_log  <= cfg.port_cfg[job.port].granule_log;
      min_grant    <= cfg.port_cfg[job.port].min_grant;
      report_bytes <= cfg.port_cfg[job.port].report_bytes;
      overhead     <= cfg.port_cfg[job.port].overhead;
    end
  end

  // PASS CONTROL
  logic scan_start;
  logic scan_accept;
  logic hit_accept;
  logic hit_push;
  logic last_accept;
  logic passes_done;
  logic [HIT_COUNT_W-1:0] hit_count;
  logic [POST_COUNT_W-1:0] reserved_count;

  assign scan_accept = ffs.start_valid && ffs.start_ready;
  assign hit_accept = ffs.hit_valid && ffs.hit_ready;
  assign hit_push = hit_accept && ffs.hit_found;
  assign last_accept = hit_accept && ffs.hit_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_state  <= PASS_IDLE;
      scan_start  <= 1'b0;
      passes_done <= 1'b0;
    end else begin
      passes_done <= 1'b0;
      if (scan_accept) scan_start <= 1'b0;

      case (pass_state)
        PASS_IDLE: begin
          if (job_accept) begin
            pass_state <= PASS_CARRY;
            scan_start <= 1'b1;
          end
        end
        PASS_CARRY: begin
          if (last_accept) begin
            pass_state <= PASS_FIXED;
            scan_start <= 1'b1;
          end
        end
        PASS_FIXED: begin
          if (last_accept) pass_state <= PASS_DRAIN;
        end
        PASS_DRAIN: begin
          if (hit_count == '0 && reserved_count == '0) begin
            passes_done <= 1'b1;
            pass_state  <= PASS_IDLE;
          end
        end
        default: pass_state <= PASS_IDLE;
      endcase
    end
  end

  assign job.passes_done = passes_done;

  // SCAN REQUESTS
  assign ffs.start_valid = scan_start;
  assign ffs.port = job_port;
  assign ffs.maps = (pass_state == PASS_FIXED) ? FIXED_MAPS : CARRY_MAPS;
  assign ffs.demand = 1'b0;
  assign ffs.from_index = '0;
  assign ffs.hit_ready = rst_n && (hit_count != HIT_COUNT_W'(HIT_DEPTH));

  // BIT CLEAR
  logic clear_valid;
  logic [LOCAL_W-1:0] clear_local;
  map_mask_t clear_maps;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_valid <= 1'b0;
    else clear_valid <= hit_push;
  end

  always_ff @(posedge gated_clk) begin
    if (hit_push) begin
      clear_local <= ffs.hit_local;
      clear_maps  <= ffs.hit_maps;
    end
  end

  assign bits.valid = clear_valid;
  assign bits.set = 1'b0;
  assign bits.port = job_port;
  assign bits.local_index = clear_local;
  assign bits.maps = clear_maps;

  // HIT FIFO
  // Decouples the scanner from context bank stalls, so hit_ready never depends on ctx.req_ready.
  logic [LOCAL_W-1:0] hit_fifo[HIT_DEPTH];
  logic [HIT_INDEX_W-1:0] hit_write_index;
  logic [HIT_INDEX_W-1:0] hit_read_index;
  logic ctx_issue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_write_index <= '0;
      hit_read_index <= '0;
      hit_count <= '0;
    end else begin
      if (hit_push) hit_write_index <= hit_write_index + 1'b1;
      if (ctx_issue) hit_read_index <= hit_read_index + 1'b1;
      hit_count <= hit_count + HIT_COUNT_W'(hit_push) - HIT_COUNT_W'(ctx_issue);
    end
  end

  always_ff @(posedge gated_clk) begin
    if (hit_push) hit_fifo[hit_write_index] <= ffs.hit_local;
  end

  // CONTEXT READ
  // A read is issued only with a post queue entry reserved for it, because neither the context
  // response nor the field stages behind it can stall.
  assign ctx.req_valid = (hit_count != '0) && (reserved_count != POST_COUNT_W'(POST_DEPTH));
  assign ctx.req_op = CTX_READ;
  assign ctx.req_ram = CTX_RAM_CONTEXT;
  assign ctx.req_port = job_port;
  assign ctx.req_local = hit_fifo[hit_read_index];
  assign ctx.req_wdata = '0;
  assign ctx.req_mask = '0;
  assign ctx_issue = ctx.req_valid && ctx.req_ready;

  // Alloc-ID of every read in flight, aligned with its response
  logic [LOCAL_W-1:0] read_local[CTX_RSP_LATENCY];

  always_ff @(posedge gated_clk) begin
    read_local[0] <= ctx.req_local;
    for (int stage = 1; stage < int'(CTX_RSP_LATENCY); stage++) begin
      read_local[stage] <= read_local[stage-1];
    end
  end

  // RESPONSE CAPTURE
  context_t rsp_context;
  logic response_valid;
  logic response_active;
  logic response_reporting;
  logic [LOCAL_W-1:0] response_local;
  logic [ONU_W-1:0] response_onu;
  logic [PROFILE_W-1:0] response_profile;
  logic [BYTES_W-1:0] response_ab_min;
  logic [SI_W-1:0] response_si_max;
  logic [SI_W-1:0] response_si_min;
  logic [SI_W-1:0] response_offset;
  logic [RANGE_W-1:0] response_range;

  assign rsp_context = context_t'(ctx.rsp_rdata[CONTEXT_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) response_valid <= 1'b0;
    else response_valid <= ctx.rsp_valid;
  end

  always_ff @(posedge gated_clk) begin
    response_active    <= rsp_context.active;
    response_reporting <= rsp_context.reporting;
    response_local     <= read_local[CTX_RSP_LATENCY-1];
    response_onu       <= rsp_context.onu_id;
    response_profile   <= rsp_context.profile;
    response_ab_min    <= rsp_context.ab_min;
    response_si_max    <= rsp_context.si_max;
    response_si_min    <= rsp_context.si_min;
    response_offset    <= rsp_context.offset;
    response_range     <= rsp_context.range;
  end

  // Inputs this pass has no use for. Whole requests are granted in full, so the granted byte
  // count is among them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.init_done,
    job.late,
    alloc.rsp_bytes,
    rsp_context.service,
    rsp_context.predictive,
    rsp_context.ab_sur,
    rsp_context.weight,
    rsp_context.pred_cap,
    rsp_context.companion
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // FLOOR STAGE
  logic drop;
  logic floor_valid;
  service_t floor_service;
  logic [BYTES_W-1:0] floor_bytes;
  logic [EXTRA_W-1:0] floor_extra;

  assign drop = response_valid && !response_active;

  always_ff @(posedge clk) begin
    if (!rst_n) floor_valid <= 1'b0;
    else floor_valid <= response_valid && response_active;
  end

  always_ff @(posedge gated_clk) begin
    floor_service.local_index <= response_local;
    floor_service.onu_id <= response_onu;
    floor_service.profile <= response_profile;
    floor_service.reporting <= response_reporting;
    floor_service.si_max <= response_si_max;
    floor_service.si_min <= response_si_min;
    floor_service.offset <= response_offset;
    floor_service.range <= response_range;
    floor_bytes <= (response_ab_min > min_grant) ? response_ab_min : min_grant;
    floor_extra <= EXTRA_W'(overhead[response_profile]) +
        EXTRA_W'(response_reporting ? report_bytes : '0);
  end

  // ROUND STAGE
  logic round_valid;
  service_t round_service;
  logic [BYTES_W-1:0] round_bytes;
  logic [EXTRA_W-1:0] round_extra;

  always_ff @(posedge clk) begin
    if (!rst_n) round_valid <= 1'b0;
    else round_valid <= floor_valid;
  end

  always_ff @(posedge gated_clk) begin
    round_service <= floor_service;
    round_bytes   <= round_up_granule(floor_bytes, granule_log);
    round_extra   <= floor_extra;
  end

  // POST QUEUE
  // One ring with four pointers: written, sent to the ledger, answered, and inserted.
  post_entry_t post_queue[POST_DEPTH];
  logic [POST_DEPTH-1:0] post_granted;
  logic [POST_POINTER_W-1:0] post_write_pointer;
  logic [POST_POINTER_W-1:0] post_request_pointer;
  logic [POST_POINTER_W-1:0] post_response_pointer;
  logic [POST_POINTER_W-1:0] post_read_pointer;
  logic [POST_INDEX_W-1:0] post_write_index;
  logic [POST_INDEX_W-1:0] post_request_index;
  logic [POST_INDEX_W-1:0] post_response_index;
  logic [POST_INDEX_W-1:0] post_read_index;
  logic alloc_accept;
  logic insert_accept;

  assign post_write_index = post_write_pointer[POST_INDEX_W-1:0];
  assign post_request_index = post_request_pointer[POST_INDEX_W-1:0];
  assign post_response_index = post_response_pointer[POST_INDEX_W-1:0];
  assign post_read_index = post_read_pointer[POST_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_write_pointer <= '0;
      post_request_pointer <= '0;
      post_response_pointer <= '0;
      post_read_pointer <= '0;
      reserved_count <= '0;
    end else begin
      if (round_valid) post_write_pointer <= post_write_pointer + 1'b1;
      if (alloc_accept) post_request_pointer <= post_request_pointer + 1'b1;
      if (alloc.rsp_valid) post_response_pointer <= post_response_pointer + 1'b1;
      if (insert_accept) post_read_pointer <= post_read_pointer + 1'b1;
      reserved_count <= reserved_count + POST_COUNT_W'(ctx_issue) - POST_COUNT_W'(drop) -
          POST_COUNT_W'(insert_accept);
    end
  end

  always_ff @(posedge gated_clk) begin
    if (round_valid) begin
      post_queue[post_write_index].service <= round_service;
      post_queue[post_write_index].bytes   <= round_bytes;
      post_queue[post_write_index].booking <= round_bytes + BYTES_W'(round_extra);
    end
    if (alloc.rsp_valid) post_granted[post_response_index] <= alloc.rsp_granted;
  end

  // LEDGER REQUEST
  assign alloc.req_valid = post_request_pointer != post_write_pointer;
  assign alloc.kind = REC_DATA;
  assign alloc.local_index = post_queue[post_request_index].service.local_index;
  assign alloc.onu_id = post_queue[post_request_index].service.onu_id;
  assign alloc.profile = post_queue[post_request_index].service.profile;
  assign alloc.bytes = post_queue[post_request_index].bytes;
  assign alloc.report = post_queue[post_request_index].service.reporting;
  assign alloc.whole = 1'b1;
  assign alloc_accept = alloc.req_valid && alloc.req_ready;

  // CALENDAR INSERT
  assign insert.valid = post_read_pointer != post_response_pointer;
  assign insert.kind = post_granted[post_read_index] ? INSERT_SERVED : INSERT_CARRY;
  assign insert.port = job_port;
  assign insert.local_index = post_queue[post_read_index].service.local_index;
  assign insert.service = SVC_FIXED;
  assign insert.list_frame = job_frame;
  assign insert.si_max = post_queue[post_read_index].service.si_max;
  assign insert.si_min = post_queue[post_read_index].service.si_min;
  assign insert.offset = post_queue[post_read_index].service.offset;
  assign insert.range = post_queue[post_read_index].service.range;
  assign insert.booking = post_queue[post_read_index].booking;
  assign insert_accept = insert.valid && insert.ready;

endmodule
