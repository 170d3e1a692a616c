module sgn_formal_service_gtd
  import sgn_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic                      job_offer,
    input logic     [    PORT_W-1:0] job_port,
    input logic     [   FRAME_W-1:0] job_frame,
    input logic                      job_late,
    input logic                      windows_offer,
    input logic [ALLOCS_PER_PORT-1:0] scan_mask,
    input logic                      hit_offer,
    input logic                      last_early,
    input map_mask_t                 demand_maps,
    input logic                      ctx_ready,
    input logic                      ctx_answer,
    input context_t                  next_context,
    input logic     [           7:0] next_ab_min,
    input logic     [   LOCAL_W-1:0] next_local,
    input request_t                  rsp_request,
    input logic     [           7:0] rsp_bytes,
    input logic [OUTSTANDING_W-1:0]  rsp_outstanding,
    input delta_t                    rsp_delta,
    input logic                      node_hit,
    input logic                      alloc_ready,
    input logic                      alloc_answer,
    input logic                      alloc_granted,
    input logic     [   BYTES_W-1:0] alloc_bytes,
    input logic                      insert_ready,
    input logic                      visit_ready,
    input logic                      note_ready
);

  // RESET
  // The block is reset in the first cycle only and starts from an unknown state.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // CHANNELS
  sgn_cfg_if cfg ();
  sgn_job_if job ();
  sgn_ffs_if ffs ();
  sgn_bitmap_if bits ();
  sgn_ctx_if ctx ();
  sgn_alloc_if alloc ();
  sgn_insert_if insert ();
  sgn_node_if node ();
  sgn_visit_if visit ();
  sgn_note_if note ();

  sgn_gtd u_gtd (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .job   (job),
      .ffs   (ffs),
      .bits  (bits),
      .ctx   (ctx),
      .alloc (alloc),
      .insert(insert),
      .node  (node),
      .visit (visit),
      .note  (note)
  );

  // CONFIGURATION
  // Held registers without reset give every port an arbitrary constant set of registers. The
  // minimum grant is held below 2^6 bytes, the base grants and requests below 2^8, by tying their
  // upper bits to 0, which keeps the solver off the top bits of every sum.
  port_cfg_t [NUM_PORTS-1:0] port_cfg;
  logic [NUM_PORTS-1:0][5:0] min_grant;

  always_ff @(posedge clk) begin
    port_cfg  <= port_cfg;
    min_grant <= min_grant;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cfg
    always_comb begin
      cfg.port_cfg[port] = port_cfg[port];
      cfg.port_cfg[port].min_grant = BYTES_W'(min_grant[port]);
    end
  end

  assign cfg.init_done = 1'b1;
  assign cfg.sn_restart = '0;
  assign cfg.ranging_restart = '0;

  // JOBS
  // One job at a time. The windows of a job end at any cycle after its fixed pass.
  logic job_running;
  logic fixed_seen;
  logic windows_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_running  <= 1'b0;
      fixed_seen   <= 1'b0;
      windows_sent <= 1'b0;
    end else if (job.start) begin
      job_running  <= 1'b1;
      fixed_seen   <= 1'b0;
      windows_sent <= 1'b0;
    end else begin
      if (job.demand_done) job_running <= 1'b0;
      if (job.fixed_done) fixed_seen <= 1'b1;
      if (job.windows_done) windows_sent <= 1'b1;
    end
  end

  assign job.start = rst_n && job_offer && !job_running;
  assign job.active = job_running;
  assign job.port = job_port;
  assign job.list_frame = job_frame;
  assign job.late = job_late;
  assign job.windows_done = job_running && fixed_seen && !windows_sent && windows_offer;
  assign job.colorless_done = 1'b0;
  assign job.grants_done = 1'b0;
  assign job.passes_done = 1'b0;
  assign job.sealed = 1'b0;
  assign job.buffer_free = '1;

  // SCANNER
  // Each scan returns the set bits of a snapshot in ascending order, then a done beat, or marks
  // its last hit as the last beat.
  logic scanning;
  logic scan_demand;
  map_mask_t scan_maps;
  logic [ALLOCS_PER_PORT-1:0] left;
  logic [LOCAL_W-1:0] lowest;
  logic single;

  always_comb begin
    lowest = '0;
    for (int index = ALLOCS_PER_PORT - 1; index >= 0; index--) begin
      if (left[index]) lowest = LOCAL_W'(index);
    end
  end

  assign single = left != '0 && (left & (left - 1'b1)) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning <= 1'b0;
    end else if (ffs.start_valid && ffs.start_ready) begin
      scanning    <= 1'b1;
      left        <= scan_mask;
      scan_maps   <= ffs.maps;
      scan_demand <= ffs.demand;
    end else if (ffs.hit_valid && ffs.hit_ready) begin
      if (ffs.hit_found) left[lowest] <= 1'b0;
      if (ffs.hit_last) scanning <= 1'b0;
    end
  end

  assign ffs.start_ready = !scanning;
  assign ffs.hit_valid = scanning && hit_offer;
  assign ffs.hit_found = left != '0;
  assign ffs.hit_last = left == '0 || (single && last_early);
  assign ffs.hit_local = lowest;
  assign ffs.hit_maps = scan_demand ? demand_maps : scan_maps;

  // CONTEXT BANK
  // Contexts change only between jobs, as commits never run beside a job. The request word,
  // outstanding bytes and deltas are free at every read. Writes and held grants are not answered.
  // Other accesses come back in order, no earlier than CTX_RSP_LATENCY cycles after the access
  // and then after any further delay. At most six accesses are left open, fewer than the nine
  // that the join allows, because the solver does not reach the end of a fixed pass with more.
  localparam int unsigned BANK_DEPTH = 6;
  localparam int unsigned BANK_STAGES = CTX_RSP_LATENCY - 1;

  context_t contexts[ALLOCS_PER_PORT];
  logic [BANK_STAGES-1:0] bank_line;
  logic [LOCAL_W-1:0] line_local[BANK_STAGES];
  logic [2:0] bank_count;  // answerable accesses
  logic [2:0] open_count;  // all accesses not yet answered
  logic [LOCAL_W-1:0] bank_local[BANK_DEPTH];
  logic bank_take;
  logic bank_push;
  logic bank_pop;
  logic [2:0] bank_slot;

  always_ff @(posedge clk) begin
    if (!job_running && !job.start) begin
      contexts[next_local] <= next_context;
      contexts[next_local].ab_min <= BYTES_W'(next_ab_min);
    end
  end

  assign bank_take = ctx.req_valid && ctx.req_ready && ctx.req_op != CTX_WRITE &&
      ctx.req_op != CTX_NODE_BYTES;
  assign bank_push = bank_line[BANK_STAGES-1];
  assign bank_pop = ctx.rsp_valid;
  assign bank_slot = bank_count - 3'(bank_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_line  <= '0;
      bank_count <= '0;
      open_count <= '0;
    end else begin
      bank_line  <= {bank_line[BANK_STAGES-2:0], bank_take};
      bank_count <= bank_count + 3'(bank_push) - 3'(bank_pop);
      open_count <= open_count + 3'(bank_take) - 3'(bank_pop);
    end
    line_local[0] <= ctx.req_local;
    for (int stage = 1; stage < int'(BANK_STAGES); stage++) line_local[stage] <= line_local[stage-1];
    if (bank_pop) begin
      for (int slot = 0; slot < int'(BANK_DEPTH) - 1; slot++) bank_local[slot] <= bank_local[slot+1];
    end
    if (bank_push) bank_local[bank_slot] <= line_local[BANK_STAGES-1];
  end

  assign ctx.req_ready = ctx_ready && open_count < 3'(BANK_DEPTH);
  assign ctx.rsp_valid = bank_count != '0 && ctx_answer;
  assign ctx.stat_valid = 1'b0;
  assign ctx.stat_word = '0;

  always_comb begin
    ctx.rsp_word = '0;
    ctx.rsp_word.request_word = rsp_request;
    ctx.rsp_word.request_word.request = REPORT_W'(rsp_bytes);
    ctx.rsp_word.outstanding = rsp_outstanding;
    ctx.rsp_word.delta = rsp_delta;
    ctx.rsp_word.context_word = contexts[bank_local[0]];
  end

  // NODE LOOKUP
  // A lookup is answered on time. A served Alloc-ID may hit or miss, and a hit carries the fields
  // of its context, as a node copy does between commits.
  logic [NODE_RSP_LATENCY-1:0] node_pending;
  logic [LOCAL_W-1:0] node_local[NODE_RSP_LATENCY];
  context_t node_context;
  node_service_t node_service;

  always_ff @(posedge clk) begin
    if (!rst_n) node_pending <= '0;
    else node_pending <= {node_pending[NODE_RSP_LATENCY-2:0], node.req_valid};
    node_local[0] <= node.req_local;
    for (int stage = 1; stage < int'(NODE_RSP_LATENCY); stage++) begin
      node_local[stage] <= node_local[stage-1];
    end
  end

  assign node_context = contexts[node_local[NODE_RSP_LATENCY-1]];
  assign node_service = node_service_of(node_context);

  assign node.rsp_valid = node_pending[NODE_RSP_LATENCY-1];
  assign node.rsp_hit = node_hit && node_service.served;
  assign node.rsp_fixed_service = node_service;
  assign node.rsp_service = node_context.service;
  assign node.rsp_si_max = node_context.si_max;
  assign node.rsp_offset = node_context.offset;
  assign node.rsp_range = node_context.range;
  assign node.hold_moves = 1'b0;

  // LEDGER
  // Answers in request order at any later cycle, with at most four requests open.
  logic [2:0] open_requests;

  always_ff @(posedge clk) begin
    if (!rst_n) open_requests <= '0;
    else open_requests <= open_requests + 3'(alloc.req_valid && alloc.req_ready) - 3'(alloc.rsp_valid);
  end

  assign alloc.req_ready = alloc_ready && open_requests < 3'd4;
  assign alloc.rsp_valid = open_requests != '0 && alloc_answer;
  assign alloc.rsp_granted = alloc_granted;
  assign alloc.rsp_bytes = alloc_bytes;

  assign insert.ready = insert_ready;
  assign visit.ready = visit_ready;
  assign note.ready = note_ready;

  // LEGAL INPUTS
  always_comb begin
    assume (next_ab_min != '0);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      assume (32'(port_cfg[port].granule_log) <= MAX_GRANULE_LOG);
    end
  end

  // PROPERTIES
`ifndef REACH
  always_comb begin
    if (rst_n) begin
      service_urgent_first : assert (!(u_gtd.u_formal_service_gtd_chk.request_accept
          && u_gtd.u_formal_service_gtd_chk.fixed_part) || u_gtd.u_formal_service_gtd_chk.first_ok);
      service_urgent_outcome : assert (!job.fixed_done || u_gtd.u_formal_service_gtd_chk.outcome_ok);
      service_due_settled : assert (!job.demand_done || u_gtd.u_formal_service_gtd_chk.settled_ok);
      service_access_order : assert (u_gtd.u_formal_service_gtd_chk.access_ok);
      service_urgent_sized : assert (!(u_gtd.u_formal_service_gtd_chk.request_accept
          && u_gtd.u_formal_service_gtd_chk.fixed_part && u_gtd.u_formal_service_gtd_chk.urgent_request)
          || u_gtd.u_formal_service_gtd_chk.size_ok);
    end
  end
`else
  // REACH
  // The reach task expects this to fail, which shows that within the proof depth a fixed pass
  // ends after an urgent Alloc-ID was granted and its served insert was posted.
  always_comb begin
    if (rst_n) begin
      service_urgent_served : assert (!(job.fixed_done
          && (u_gtd.u_formal_service_gtd_chk.urgent & u_gtd.u_formal_service_gtd_chk.served_posted) != '0));
    end
  end
`endif

endmodule
