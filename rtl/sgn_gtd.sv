// Guaranteed phase with the fixed pass and the demand pass, one Alloc-ID per cycle.
module sgn_gtd
  import sgn_pkg::*;
  import sgn_gtd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sgn_cfg_if.user cfg,
    sgn_job_if.guaranteed job,
    sgn_ffs_if.scanner ffs,
    sgn_bitmap_if.source bits,
    sgn_ctx_if.client ctx,
    sgn_alloc_if.client alloc,
    sgn_insert_if.source insert,
    sgn_node_if.client node,
    sgn_visit_if.source visit,
    sgn_note_if.source note
);

  // SIZES
  localparam int unsigned HIT_DEPTH = 4;
  localparam int unsigned HIT_COUNT_W = $clog2(HIT_DEPTH + 1);

  // A context read is issued only with a post queue entry reserved for it, because neither the
  // context response nor the stages behind it can stall. Fourteen entries cover the read latency
  // and the six stages at one Alloc-ID per cycle, and keep the queue under the 4,096-bit memory
  // limit of the synthesis flow.
  localparam int unsigned POST_DEPTH = 14;
  localparam int unsigned POST_COUNT_W = $clog2(POST_DEPTH + 1);
  localparam int unsigned PENDING_DEPTH = 8;
  localparam int unsigned LOWER_DEPTH = 2;
  localparam int unsigned LOWER_COUNT_W = $clog2(LOWER_DEPTH + 1);
  localparam int unsigned ANSWER_DEPTH = NODE_RSP_LATENCY + 2;
  localparam int unsigned ANSWER_COUNT_W = $clog2(ANSWER_DEPTH + 1);

  // Reads issued and not yet handed on. Ten cover the read latency at one Alloc-ID per cycle and
  // bound the words kept behind node hits.
  localparam int unsigned READ_DEPTH = 10;
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);

  localparam map_mask_t CARRY_MAPS = map_mask_t'(1) << MAP_DUE_CARRY;
  localparam map_mask_t FIXED_MAPS = map_mask_t'(1) << MAP_DUE_FIXED;
  localparam map_mask_t DUE_OTHER_MAPS = map_mask_t'(1) << MAP_DUE_OTHER;
  localparam map_mask_t DEMAND_MAPS = DUE_OTHER_MAPS | (map_mask_t'(1) << MAP_NONZERO_NA) |
      (map_mask_t'(1) << MAP_NONZERO_BE) | (map_mask_t'(1) << MAP_ELIGIBLE_NA) |
      (map_mask_t'(1) << MAP_ELIGIBLE_BE);

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_CARRY,
    PASS_FIXED,
    PASS_FIXED_DRAIN,
    PASS_WINDOWS,
    PASS_DEMAND,
    PASS_DEMAND_DRAIN
  } pass_state_e;

  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    map_mask_t maps;
  } hit_t;

  // HELPERS
  // An eligible Alloc-ID contends when its demand reaches the minimum grant.
  function automatic standing_t standing(input logic eligible, input logic [BYTES_W-1:0] demand,
                                         input logic [BYTES_W-1:0] floor);
    standing_t result;
    result.contender = eligible && (demand >= floor);
    result.demand = result.contender ? demand : '0;
    return result;
  endfunction

  // CLOCK GATE
  // The gate also runs through reset, so the synchronous resets of the gated flops take effect.
  pass_state_e pass_state;
  logic job_accept;
  logic working;
  logic gate_enable;
  logic gated_clk;

  assign job_accept = job.start && (pass_state == PASS_IDLE);
  assign working = (pass_state != PASS_IDLE) && (pass_state != PASS_WINDOWS);
  assign gate_enable = !rst_n || job_accept || working;

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (gate_enable),
      .gated_clk(gated_clk)
  );

  // JOB PARAMETERS
  logic [PORT_W-1:0] job_port;
  logic [FRAME_W-1:0] job_frame;
  logic [GRANULE_LOG_W-1:0] granule_log;
  logic [BYTES_W-1:0] min_grant;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;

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
  logic last_accept;
  logic drained;
  logic fixed_done;
  logic demand_done;
  logic demand_pass;

  assign scan_accept = ffs.start_valid && ffs.start_ready;
  assign hit_accept  = ffs.hit_valid && ffs.hit_ready;
  assign last_accept = hit_accept && ffs.hit_last;
  assign demand_pass = (pass_state == PASS_DEMAND) || (pass_state == PASS_DEMAND_DRAIN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_state  <= PASS_IDLE;
      scan_start  <= 1'b0;
      fixed_done  <= 1'b0;
      demand_done <= 1'b0;
    end else begin
      fixed_done  <= 1'b0;
      demand_done <= 1'b0;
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
          if (last_accept) pass_state <= PASS_FIXED_DRAIN;
        end
        PASS_FIXED_DRAIN: begin
          if (drained) begin
            fixed_done <= 1'b1;
            pass_state <= PASS_WINDOWS;
          end
        end
        PASS_WINDOWS: begin
          if (job.windows_done) begin
            pass_state <= PASS_DEMAND;
            scan_start <= 1'b1;
          end
        end
        PASS_DEMAND: begin
          if (last_accept) pass_state <= PASS_DEMAND_DRAIN;
        end
        PASS_DEMAND_DRAIN: begin
          if (drained) begin
            demand_done <= 1'b1;
            pass_state  <= PASS_IDLE;
          end
        end
        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default: pass_state <= PASS_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  assign job.fixed_done  = fixed_done;
  assign job.demand_done = demand_done;

  // SCAN REQUESTS
  // A demand scan ignores the maps. DUE_OTHER is named anyway, so a scanner without the demand
  // union still serves every due Alloc-ID.
  map_mask_t scan_maps;

  always_comb begin
    case (pass_state)
      PASS_CARRY: scan_maps = CARRY_MAPS;
      PASS_FIXED: scan_maps = FIXED_MAPS;
      default:    scan_maps = DUE_OTHER_MAPS;
    endcase
  end

  assign ffs.start_valid = scan_start;
  assign ffs.port = job_port;
  assign ffs.maps = scan_maps;
  assign ffs.demand = pass_state == PASS_DEMAND;

  // HIT FIFO
  // Decouples the scanner from context bank stalls, so hit_ready never depends on ctx.req_ready.
  logic hit_ready;
  logic hit_valid;
  logic hit_pop;
  logic [$bits(hit_t)-1:0] hit_data;
  logic [HIT_COUNT_W-1:0] hit_count;
  hit_t hit_head;

  sgn_fifo #(
      .DEPTH(HIT_DEPTH),
      .WIDTH($bits(hit_t))
  ) u_hit_fifo (
      .clk       (gated_clk),
      .rst_n     (rst_n),
      .push_valid(ffs.hit_valid && ffs.hit_found),
      .push_ready(hit_ready),
      .push_data ({ffs.hit_local, ffs.hit_maps}),
      .pop_valid (hit_valid),
      .pop_ready (hit_pop),
      .pop_data  (hit_data),
      .count     (hit_count)
  );

  assign ffs.hit_ready = hit_ready;
  assign hit_head = hit_t'(hit_data);

  // FIXED-PASS GRANTS
  // Word updates of fixed-pass grants wait here for the bank, so the hand-over never waits on it.
  logic lower_push_valid;
  logic lower_push_ready;
  logic lower_valid;
  logic lower_issue;
  lower_t lower_push_entry;
  logic [LOWER_W-1:0] lower_data;
  logic [LOWER_COUNT_W-1:0] lower_count;
  lower_t lower_head;
  tally_t lower_tally;

  sgn_fifo #(
      .DEPTH(LOWER_DEPTH),
      .WIDTH(LOWER_W)
  ) u_lower_fifo (
      .clk       (gated_clk),
      .rst_n     (rst_n),
      .push_valid(lower_push_valid),
      .push_ready(lower_push_ready),
      .push_data (lower_push_entry),
      .pop_valid (lower_valid),
      .pop_ready (lower_issue),
      .pop_data  (lower_data),
      .count     (lower_count)
  );

  assign lower_head = lower_t'(lower_data);

  always_comb begin
    lower_tally = '0;
    lower_tally.granted = lower_head.bytes;
  end

  // NODE LOOKUP
  // Every fixed-pass hit is looked up first. The answer comes back a fixed delay later and cannot
  // wait, so a lookup is made only with a place kept for its answer. The post queue place is
  // taken later, as the answer moves on, to keep the lookup delay out of the reservation loop.
  logic [POST_COUNT_W-1:0] reserved_count;
  logic post_room;
  logic answer_room;
  logic lookup_issue;
  logic [NODE_RSP_LATENCY-1:0] lookup_valid;
  hit_t lookup_hit[NODE_RSP_LATENCY];
  logic [ANSWER_COUNT_W-1:0] lookups_open;
  logic [ANSWER_COUNT_W-1:0] answer_count;
  looked_t answer_push_entry;

  assign post_room = reserved_count != POST_COUNT_W'(POST_DEPTH);

  always_comb begin
    lookups_open = '0;
    for (int unsigned stage = 0; stage < NODE_RSP_LATENCY; stage++) begin
      lookups_open += ANSWER_COUNT_W'(lookup_valid[stage]);
    end
  end

  assign answer_room = (answer_count + lookups_open) < ANSWER_COUNT_W'(ANSWER_DEPTH);
  assign lookup_issue = !demand_pass && hit_valid && answer_room;

  assign node.req_valid = lookup_issue;
  assign node.req_port = job_port;
  assign node.req_local = hit_head.local_index;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) lookup_valid <= '0;
    else lookup_valid <= {lookup_valid[NODE_RSP_LATENCY-2:0], lookup_issue};
  end

  always_ff @(posedge gated_clk) begin
    lookup_hit[0] <= hit_head;
    for (int unsigned stage = 1; stage < NODE_RSP_LATENCY; stage++) begin
      lookup_hit[stage] <= lookup_hit[stage-1];
    end
  end

  // A hit whose node is not marked served is read from the word like a miss, and so is a node
  // whose bytes are near the top of their field, which moves them into the word.
  logic node_serves;

  assign node_serves = node.rsp_hit && node.rsp_fixed_service.served && !node_bytes_full(
      node.rsp_fixed_service.granted
  );

  assign answer_push_entry = '{
          local_index: lookup_hit[NODE_RSP_LATENCY-1].local_index,
          maps: lookup_hit[NODE_RSP_LATENCY-1].maps,
          held: node.rsp_hit,
          served: node_serves,
          node: '{
              fixed_service: node.rsp_fixed_service,
              service: node.rsp_service,
              si_max: node.rsp_si_max,
              offset: node.rsp_offset,
              range: node.rsp_range
          }
      };

  // ANSWERS IN SCAN ORDER
  logic answer_valid;
  logic answer_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic answer_push_ready;  // always set, because a lookup keeps its place
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOOKED_W-1:0] answer_data;
  looked_t answer_head;

  sgn_fifo #(
      .DEPTH(ANSWER_DEPTH),
      .WIDTH(LOOKED_W)
  ) u_answer_fifo (
      .clk       (gated_clk),
      .rst_n     (rst_n),
      .push_valid(lookup_valid[NODE_RSP_LATENCY-1]),
      .push_ready(answer_push_ready),
      .push_data (answer_push_entry),
      .pop_valid (answer_valid),
      .pop_ready (answer_pop),
      .pop_data  (answer_data),
      .count     (answer_count)
  );

  assign answer_head = looked_t'(answer_data);

  // CONTEXT ACCESS
  // A miss of the fixed pass and every demand hit read the whole word in one access, and a node
  // hit goes on without one. A write-back goes ahead of the next read. A request left waiting by
  // the bank is offered again unchanged.
  logic [READ_COUNT_W-1:0] reads_open;
  logic read_room;
  logic read_valid;
  logic read_issue;
  logic node_pass;
  logic reserve;
  logic choose_lower;
  logic ctx_waiting;
  logic waiting_lower;
  logic [LOCAL_W-1:0] read_local;

  assign read_room = reads_open != READ_COUNT_W'(READ_DEPTH);
  assign read_valid = read_room && post_room && (demand_pass ? hit_valid :
      answer_valid && !answer_head.served);
  assign read_local = demand_pass ? hit_head.local_index : answer_head.local_index;
  assign node_pass = !demand_pass && answer_valid && answer_head.served && post_room;
  assign choose_lower = ctx_waiting ? waiting_lower : lower_valid;

  assign ctx.req_valid = choose_lower || read_valid;
  assign ctx.req_op = choose_lower ? CTX_WRITE : CTX_READ;
  assign ctx.req_port = job_port;
  assign ctx.req_local = choose_lower ? lower_head.local_index : read_local;
  assign ctx.req_wdata = choose_lower ? lower_head.word : '0;
  assign ctx.req_mask = '0;
  assign ctx.req_tally = choose_lower ? lower_tally : '0;
  assign read_issue = read_valid && !choose_lower && ctx.req_ready;
  assign lower_issue = choose_lower && ctx.req_ready;

  assign hit_pop = lookup_issue || (demand_pass && read_issue);
  assign answer_pop = node_pass || (!demand_pass && read_issue);
  assign reserve = read_issue || node_pass;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      ctx_waiting   <= 1'b0;
      waiting_lower <= 1'b0;
    end else begin
      ctx_waiting   <= ctx.req_valid && !ctx.req_ready;
      waiting_lower <= choose_lower;
    end
  end

  // VISITS IN FLIGHT
  // Every visit waits here in scan order, a read until its word arrives and a node hit until the
  // visits ahead of it have gone. The reservation bounds the queue to the post queue depth.
  logic flight_valid;
  logic flight_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic flight_room;  // always set, because every visit in flight holds a reservation
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOOKED_W-1:0] flight_data;
  logic [POST_COUNT_W-1:0] flight_count;
  looked_t flight_push_entry;
  looked_t flight_head;

  always_comb begin
    flight_push_entry = answer_head;
    if (demand_pass) begin
      flight_push_entry = '0;
      flight_push_entry.local_index = hit_head.local_index;
      flight_push_entry.maps = hit_head.maps;
    end
  end

  sgn_fifo #(
      .DEPTH(POST_DEPTH),
      .WIDTH(LOOKED_W)
  ) u_flight_fifo (
      .clk       (gated_clk),
      .rst_n     (rst_n),
      .push_valid(read_issue || node_pass),
      .push_ready(flight_room),
      .push_data (flight_push_entry),
      .pop_valid (flight_valid),
      .pop_ready (flight_pop),
      .pop_data  (flight_data),
      .count     (flight_count)
  );

  assign flight_head = looked_t'(flight_data);

  // WORDS WAITING
  // Answers of the bank cannot wait, so a word that arrives behind a node hit still in flight is
  // kept here. The queue is laid out apart, so its pushes and pops never depend on its own outputs
  // within a cycle. Every answer is pushed, the kept words are counted here, and a word that goes
  // straight on in the cycle it arrives is popped unused in the cycle after.
  logic word_wanted;
  logic word_valid;
  logic word_take;
  logic word_bypass;
  logic word_discard;
  logic [READ_COUNT_W-1:0] word_held;
  /* verilator lint_off UNUSEDSIGNAL */
  logic word_room;  // always set, because the reads open are bounded by READ_DEPTH
  logic word_present;  // follows word_held or word_discard
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ALLOC_WORD_W-1:0] word_data;
  logic [READ_COUNT_W-1:0] word_count;
  logic node_take;

  assign node_take   = flight_valid && flight_head.served;
  assign word_wanted = flight_valid && !flight_head.served;
  assign word_valid  = word_held != '0;
  assign word_take   = word_wanted && (word_valid || ctx.rsp_valid);
  assign word_bypass = word_wanted && !word_valid && ctx.rsp_valid;
  assign flight_pop  = node_take || word_take;

  sgn_fifo #(
      .DEPTH(READ_DEPTH),
      .WIDTH(ALLOC_WORD_W)
  ) u_word_fifo (
      .clk       (gated_clk),
      .rst_n     (rst_n),
      .push_valid(ctx.rsp_valid),
      .push_ready(word_room),
      .push_data (ctx.rsp_word),
      .pop_valid (word_present),
      .pop_ready (word_discard || (word_wanted && word_valid)),
      .pop_data  (word_data),
      .count     (word_count)
  );

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      word_held    <= '0;
      word_discard <= 1'b0;
    end else begin
      word_held <= word_held + READ_COUNT_W'(ctx.rsp_valid && !word_bypass) -
          READ_COUNT_W'(word_wanted && word_valid);
      word_discard <= word_bypass;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) reads_open <= '0;
    else reads_open <= reads_open + READ_COUNT_W'(read_issue) - READ_COUNT_W'(word_take);
  end

  // RESPONSE STAGE
  logic response_valid;
  alloc_word_t response_word;
  context_t response_context;
  logic [REPORT_W-1:0] requested;
  hit_t response_hit;
  logic response_node;
  logic response_held;
  logic [NODE_BYTES_W-1:0] response_bytes;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) response_valid <= 1'b0;
    else response_valid <= flight_pop;
  end

  always_ff @(posedge gated_clk) begin
    if (node_take) response_word <= node_word(flight_head.node);
    else if (word_valid) response_word <= alloc_word_t'(word_data);
    else response_word <= ctx.rsp_word;
    response_hit   <= '{local_index: flight_head.local_index, maps: flight_head.maps};
    response_node  <= node_take;
    response_held  <= flight_head.held;
    response_bytes <= flight_head.held ? flight_head.node.fixed_service.granted : '0;
  end

  assign response_context = response_word.context_word;
  assign requested = response_word.request_word.request;

  // Inputs this unit has no use for. Whole requests are granted in full, so the granted byte
  // count is among them, and node answers come at a fixed delay, so their valid is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{cfg.init_done, job.active, job.late, alloc.rsp_bytes, node.rsp_valid};
  /* verilator lint_on UNUSEDSIGNAL */

  // Visit decode
  logic active;
  logic drop;
  logic due;
  logic sized;
  logic tier_eligible;
  map_mask_t clear_maps;
  visited_t response_visited;

  assign active = response_context.active;
  assign drop = response_valid && !active;
  assign due = !demand_pass || response_hit.maps[MAP_DUE_OTHER];

  // A reporting assured or non-assured Alloc-ID asks for what it reported, within ABmin, in
  // either pass.
  assign sized = due && response_context.reporting &&
      (response_context.service inside {SVC_ASSURED, SVC_NON_ASSURED});

  assign tier_eligible = demand_pass &&
      (((response_context.service == SVC_NON_ASSURED) && response_hit.maps[MAP_ELIGIBLE_NA]) ||
       ((response_context.service == SVC_BEST_EFFORT) && response_hit.maps[MAP_ELIGIBLE_BE]));

  always_comb begin
    if (!demand_pass) clear_maps = response_hit.maps;
    else if (active) clear_maps = response_hit.maps & DUE_OTHER_MAPS;
    else clear_maps = response_hit.maps & DEMAND_MAPS;
  end

  assign response_visited = '{
          local_index: response_hit.local_index,
          service: response_context.service,
          reporting: response_context.reporting,
          predictive: response_context.predictive,
          onu_id: response_context.onu_id,
          profile: response_context.profile,
          weight: response_context.weight,
          si_max: response_context.si_max,
          si_min: response_context.si_min,
          offset: response_context.offset,
          range: response_context.range,
          companion: response_context.companion,
          pred_cap: response_context.pred_cap,
          fixed_service: node_service_of(response_context),
          from_node: response_node,
          node_held: response_held,
          node_bytes: response_bytes,
          word: response_word
      };

  // BIT CLEAR
  logic clear_valid;
  logic [LOCAL_W-1:0] clear_local;
  map_mask_t clear_mask;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) clear_valid <= 1'b0;
    else clear_valid <= response_valid && (clear_maps != '0);
  end

  always_ff @(posedge gated_clk) begin
    clear_local <= response_hit.local_index;
    clear_mask  <= clear_maps;
  end

  assign bits.valid = clear_valid;
  assign bits.set = 1'b0;
  assign bits.port = job_port;
  assign bits.local_index = clear_local;
  assign bits.maps = clear_mask;

  // CLIP STAGE
  logic clip_valid;
  visited_t clip_visited;
  logic clip_due;
  logic clip_poll;
  logic clip_eligible;
  logic [BYTES_W-1:0] clip_bytes;
  logic [BYTES_W-1:0] clip_ab_min;
  logic [BYTES_W-1:0] clip_ab_sur;
  logic [BYTES_W-1:0] clip_surplus;  // min(ABsur, request), the surplus cap after a refusal
  logic [EXTRA_W-1:0] clip_extra;
  logic request_below_ab_min;
  logic request_below_ab_sur;

  assign request_below_ab_min = requested < REPORT_W'(response_context.ab_min);
  assign request_below_ab_sur = requested < REPORT_W'(response_context.ab_sur);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) clip_valid <= 1'b0;
    else clip_valid <= response_valid && active;
  end

  always_ff @(posedge gated_clk) begin
    clip_visited <= response_visited;
    clip_due <= due;
    clip_poll <= sized && (requested == '0);
    clip_eligible <= tier_eligible;
    clip_bytes <= (sized && request_below_ab_min) ? BYTES_W'(requested) : response_context.ab_min;
    clip_ab_min <= response_context.ab_min;
    clip_ab_sur <= response_context.ab_sur;
    clip_surplus <= request_below_ab_sur ? BYTES_W'(requested) : response_context.ab_sur;
    clip_extra    <= EXTRA_W'(overhead[response_context.profile]) +
        EXTRA_W'(response_context.reporting ? report_bytes : '0);
  end

  // FLOOR STAGE
  logic floor_valid;
  visited_t floor_visited;
  logic floor_due;
  logic floor_poll;
  logic floor_eligible;
  logic [BYTES_W-1:0] floor_bytes;
  logic [BYTES_W-1:0] floor_base;
  logic [BYTES_W-1:0] floor_ab_sur;
  logic [EXTRA_W-1:0] floor_extra;
  standing_t floor_refused;
  logic [BYTES_W-1:0] refused_demand;

  assign refused_demand = round_down_granule(clip_surplus, granule_log);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) floor_valid <= 1'b0;
    else floor_valid <= clip_valid;
  end

  always_ff @(posedge gated_clk) begin
    floor_visited  <= clip_visited;
    floor_due      <= clip_due;
    floor_poll     <= clip_poll;
    floor_eligible <= clip_eligible;
    floor_bytes    <= (clip_bytes > min_grant) ? clip_bytes : min_grant;
    floor_base     <= (clip_ab_min > min_grant) ? clip_ab_min : min_grant;
    floor_ab_sur   <= clip_ab_sur;
    floor_extra    <= clip_extra;
    floor_refused  <= standing(clip_eligible, refused_demand, min_grant);
  end

  // ROUND STAGE
  logic round_valid;
  visited_t round_visited;
  logic round_due;
  logic round_eligible;
  logic [BYTES_W-1:0] round_bytes;
  logic [BYTES_W-1:0] round_base;
  logic [BYTES_W-1:0] round_ab_sur;
  logic [EXTRA_W-1:0] round_extra;
  standing_t round_refused;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) round_valid <= 1'b0;
    else round_valid <= floor_valid;
  end

  always_ff @(posedge gated_clk) begin
    round_visited  <= floor_visited;
    round_due      <= floor_due;
    round_eligible <= floor_eligible;
    round_bytes    <= floor_poll ? '0 : round_up_granule(floor_bytes, granule_log);
    round_base     <= round_up_granule(floor_base, granule_log);
    round_ab_sur   <= floor_ab_sur;
    round_extra    <= floor_extra;
    round_refused  <= floor_refused;
  end

  // LEFT STAGE
  logic left_valid;
  visited_t left_visited;
  logic left_due;
  logic left_eligible;
  logic [BYTES_W-1:0] left_bytes;
  logic [BYTES_W-1:0] left_booking;
  logic [BYTES_W-1:0] left_ab_sur;
  logic [REPORT_W-1:0] left_granted;
  standing_t left_refused;
  logic [REPORT_W:0] left_difference;

  assign left_difference = {1'b0, round_visited.word.request_word.request} -
      (REPORT_W + 1)'(round_bytes);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) left_valid <= 1'b0;
    else left_valid <= round_valid;
  end

  always_ff @(posedge gated_clk) begin
    left_visited  <= round_visited;
    left_due      <= round_due;
    left_eligible <= round_eligible;
    left_bytes    <= round_bytes;
    left_booking  <= round_base + BYTES_W'(round_extra);
    left_ab_sur   <= round_ab_sur;
    left_granted  <= left_difference[REPORT_W] ? '0 : left_difference[REPORT_W-1:0];
    left_refused  <= round_refused;
  end

  // SURPLUS STAGE
  logic surplus_valid;
  post_entry_t surplus_entry;
  logic [BYTES_W-1:0] granted_cap;
  logic [BYTES_W-1:0] granted_demand;

  assign granted_cap = (left_granted < REPORT_W'(left_ab_sur)) ? BYTES_W'(left_granted) : left_ab_sur;
  assign granted_demand = round_down_granule(granted_cap, granule_log);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) surplus_valid <= 1'b0;
    else surplus_valid <= left_valid;
  end

  always_ff @(posedge gated_clk) begin
    surplus_entry <= '{
        visited: left_visited,
        demand_pass: demand_pass,
        due: left_due,
        lower:
        !
        demand_pass
        &&
        left_visited.reporting
        && (
        left_bytes != '0
        ) && (
        left_visited.word.request_word.request != '0
        ),
        bytes: left_bytes,
        booking: left_booking,
        left_granted: left_granted,
        granted: standing(left_eligible, granted_demand, min_grant),
        refused: left_refused
    };
  end

  // POST QUEUE AND OUTPUTS
  logic post_pop;
  logic moving;
  logic moves_held;  // hold_moves of the cycle before
  logic pending_empty;

  sgn_gtd_post #(
      .POST_DEPTH   (POST_DEPTH),
      .PENDING_DEPTH(PENDING_DEPTH)
  ) u_post (
      .clk          (gated_clk),
      .rst_n        (rst_n),
      .job_port     (job_port),
      .job_frame    (job_frame),
      .push_valid   (surplus_valid),
      .push_entry   (surplus_entry),
      .pop          (post_pop),
      .pending_empty(pending_empty),
      .hold_moves   (moves_held),
      .moving       (moving),
      .lower_valid  (lower_push_valid),
      .lower_ready  (lower_push_ready),
      .lower_entry  (lower_push_entry),
      .alloc        (alloc),
      .insert       (insert),
      .visit        (visit),
      .note         (note)
  );

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      reserved_count <= '0;
    end else begin
      reserved_count <= reserved_count + POST_COUNT_W'(reserve) - POST_COUNT_W'(drop) -
          POST_COUNT_W'(post_pop);
    end
  end

  // A statistics read waits for the fixed-pass writes still on their way to the bank. Registered,
  // because a move offered in the cycle before a read starts is already counted here. The hold is
  // registered too, which keeps it off the output handshakes, so the words stay open in the first
  // cycle of a hold, when a move can still start.
  logic words_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moves_held <= 1'b0;
      words_open <= 1'b0;
    end else begin
      moves_held <= node.hold_moves;
      words_open <= (lower_count != '0) || moving || !node.hold_moves;
    end
  end

  assign node.words_open = words_open;

  // Every visit is counted in reserved_count from its read or node answer until it leaves the
  // post queue, so together with the lookups, the answers and the pending queue this covers
  // everything from the hit to the last output. A fixed-pass write-back taken by the join is
  // seen by every later read of the bank, so the demand pass waits only until the
  // last one is taken.
  assign drained = (hit_count == '0) && (reserved_count == '0) && pending_empty &&
      !clear_valid && (lower_count == '0) && (lookup_valid == '0) && (answer_count == '0) &&
      (flight_count == '0) && (word_count == '0);

endmodule
