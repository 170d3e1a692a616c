// Loop indices, cycle counts and settings are plain ints whose upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
module tb_gtd;
  import sgn_pkg::*;
  import sgn_unit_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned WAIT_LIMIT = 20_000;
  localparam int unsigned LEDGER_LATENCY = 3;
  localparam int unsigned BANK_LATENCY = 6;  // join and bank pipeline, before any stall

  // DESIGN
  logic   clk;
  logic   rst_n;
  longint cycle;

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

  sgn_gtd u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.user),
      .job   (job.guaranteed),
      .ffs   (ffs.scanner),
      .bits  (bits.source),
      .ctx   (ctx.client),
      .alloc (alloc.client),
      .insert(insert.source),
      .node  (node.client),
      .visit (visit.source),
      .note  (note.source)
  );

  port_cfg_t port_cfg[NUM_PORTS];

  assign cfg.port_cfg = port_cfg;
  assign cfg.init_done = 1'b1;
  assign cfg.sn_restart = '0;
  assign cfg.ranging_restart = '0;

  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // MODEL STATE
  // The word bank of every port, the walked nodes of the running job and the due maps.
  alloc_word_t bank[NUM_PORTS][ALLOCS_PER_PORT];
  bit node_held[ALLOCS_PER_PORT];
  logic [NODE_BYTES_W-1:0] node_bytes[ALLOCS_PER_PORT];
  localparam int unsigned NODE_FULL = 3 << 18;
  bit in_carry[ALLOCS_PER_PORT];
  bit in_fixed[ALLOCS_PER_PORT];

  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic [BYTES_W-1:0] bytes;
    logic report;
  } ask_t;

  typedef struct packed {
    ctx_op_e op;
    logic [LOCAL_W-1:0] local_index;
    logic [BYTES_W-1:0] bytes;
    alloc_word_t word;  // CTX_WRITE only
  } update_t;

  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    map_mask_t maps;
  } clear_t;

  // Insert fields, with SImin left out where the word was not read, because a served or carry
  // event does not use it
  typedef struct packed {
    insert_kind_e kind;
    logic [LOCAL_W-1:0] local_index;
    service_e service;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] si_min;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
    logic [BYTES_W-1:0] booking;
    node_service_t fixed_service;
  } posted_t;

  // One visit as the specification gives it
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic from_node;
    logic held;  // the lookup found the node, so its bytes are known
    logic [NODE_BYTES_W-1:0] node_bytes;
    logic [BYTES_W-1:0] bytes;
    logic [BYTES_W-1:0] booking;
    logic lower;
    alloc_word_t word;
  } plan_t;

  ask_t expected_asks[$];
  plan_t planned[$];
  logic [LOCAL_W-1:0] expected_reads[$];
  clear_t expected_clears[$];
  update_t expected_updates[$];
  note_t expected_notes[$];
  posted_t expected_inserts[$];
  logic expected_insert_from_node[$];
  logic expected_insert_moves[$];
  alloc_word_t expected_final[ALLOCS_PER_PORT];
  bit visited[ALLOCS_PER_PORT];

  int unsigned job_port;
  logic [FRAME_W-1:0] job_frame;
  int unsigned ctx_ready_percent;
  int unsigned alloc_ready_percent;
  int unsigned sink_ready_percent;
  int unsigned hit_percent;
  int unsigned grant_percent;
  int unsigned stall_percent;

  // Results
  longint jobs_run;
  longint word_visits;
  longint node_grants;  // grants served from the node, with no word access
  longint moves_seen;  // write-backs that took node bytes into the word
  longint moves_held;  // cycles a move waited for a statistics read
  longint writes_seen;
  longint refusals;
  longint words_kept;  // answers of the bank that arrived behind a node visit
  int unsigned worst_rate_milli;
  longint resets_done;
  bit job_waiting;  // the next job starts in the current cycle

  // INDEPENDENT CALCULATION
  function automatic int unsigned round_up(int unsigned bytes, int unsigned granule_log);
    int unsigned granule;
    granule = 1 << granule_log;
    return ((bytes + granule - 1) / granule) * granule;
  endfunction

  function automatic bit fixed_like(context_t context_word);
    return context_word.service == SVC_FIXED || !context_word.reporting;
  endfunction

  function automatic node_service_t service_copy(context_t context_word);
    node_service_t copy;
    // A reporting fixed Alloc-ID keeps its request across a modify, so only non-reporting ones
    // are served from the node.
    copy.served = context_word.active && !context_word.reporting && !context_word.predictive;
    copy.reporting = context_word.reporting;
    copy.onu_id = context_word.onu_id;
    copy.profile = context_word.profile;
    copy.ab_min = context_word.ab_min;
    copy.granted = '0;
    copy.keep_granted = 1'b0;
    return copy;
  endfunction

  // The guaranteed request and booking of a fixed-pass visit, and the lowered request
  function automatic plan_t plan_visit(int unsigned local_index, alloc_word_t word);
    plan_t plan;
    context_t context_word;
    int unsigned min_grant;
    int unsigned granule_log;
    int unsigned base;
    int unsigned request;
    int unsigned booking;
    bit sized;
    context_word = word.context_word;
    min_grant = port_cfg[job_port].min_grant;
    granule_log = port_cfg[job_port].granule_log;
    request = word.request_word.request;
    base =
        round_up((context_word.ab_min > min_grant) ? context_word.ab_min : min_grant, granule_log);
    sized = context_word.reporting &&
        (context_word.service == SVC_ASSURED || context_word.service == SVC_NON_ASSURED);
    plan = '0;
    plan.local_index = LOCAL_W'(local_index);
    plan.held = node_held[local_index];
    plan.node_bytes = node_held[local_index] ? node_bytes[local_index] : '0;
    plan.from_node = node_held[local_index] && service_copy(context_word).served &&
        (int'(node_bytes[local_index]) < NODE_FULL);
    plan.word = word;
    if (!sized) begin
      plan.bytes = BYTES_W'(base);
    end else if (request == 0) begin
      plan.bytes = '0;
    end else begin
      int unsigned clipped;
      clipped = (request < context_word.ab_min) ? request : context_word.ab_min;
      plan.bytes = BYTES_W'(round_up((clipped > min_grant) ? clipped : min_grant, granule_log));
    end
    booking = base + port_cfg[job_port].overhead[context_word.profile] +
        (context_word.reporting ? port_cfg[job_port].report_bytes : 0);
    plan.booking = BYTES_W'(booking);
    plan.lower = context_word.reporting && plan.bytes != 0 && request != 0;
    return plan;
  endfunction

  // JOB SET-UP
  // Fresh words for the due Alloc-IDs of the job. The carry map takes any service type, the fixed
  // map fixed-like ones only, and a held node copies the context as it stands.
  function automatic alloc_word_t random_word(bit fixed_map);
    alloc_word_t word;
    context_t context_word;
    word = '0;
    word.outstanding = OUTSTANDING_W'($urandom_range(100_000));
    word.delta.granted = DELTA_W'($urandom_range(50_000));
    word.delta.used = DELTA_W'($urandom_range(50_000));
    word.delta.idle = DELTA_W'($urandom_range(50_000));
    word.request_word.activation_frame = FRAME_W'($urandom);
    word.request_word.guard = 1'($urandom);
    word.request_word.eligible = 1'($urandom);
    word.request_word.rate = BYTES_W'($urandom_range(5_000));
    word.request_word.last_report_frame = FRAME_W'($urandom);

    context_word = '0;
    context_word.active = $urandom_range(19) != 0;
    context_word.reporting = 1'($urandom);
    if (fixed_map && context_word.reporting) context_word.service = SVC_FIXED;
    else context_word.service = service_e'($urandom_range(3));
    context_word.predictive = $urandom_range(7) == 0;
    context_word.onu_id = ONU_W'($urandom);
    context_word.profile = PROFILE_W'($urandom);
    context_word.ab_min = ($urandom_range(9) == 0) ? '0 : BYTES_W'($urandom_range(4_000, 1));
    context_word.ab_sur = BYTES_W'($urandom_range(8_000));
    context_word.si_max = SI_W'($urandom_range(1_024, 1));
    context_word.si_min = SI_W'($urandom_range(1_024, 1));
    context_word.offset = SI_W'($urandom_range(1_024, 1));
    context_word.range = RANGE_W'($urandom);
    context_word.weight = WEIGHT_W'($urandom);
    context_word.pred_cap = BYTES_W'($urandom_range(10_000));
    context_word.companion = LOCAL_W'($urandom);
    word.context_word = context_word;

    // Reports of a fixed or non-reporting Alloc-ID never reach the request of a reporting one,
    // so a reporting fixed-like Alloc-ID asks for nothing.
    if (context_word.reporting && fixed_like(context_word)) word.request_word.request = '0;
    else if ($urandom_range(3) == 0) word.request_word.request = '0;
    else word.request_word.request = REPORT_W'($urandom_range(6_000, 1));
    return word;
  endfunction

  function automatic void set_up_job(int unsigned due_count, bit fixed_only);
    in_carry  = '{default: 0};
    in_fixed  = '{default: 0};
    node_held = '{default: 0};
    visited   = '{default: 0};
    for (int unsigned count = 0; count < due_count; count++) begin
      int unsigned local_index;
      bit carry;
      local_index = $urandom_range(ALLOCS_PER_PORT - 1);
      if (in_carry[local_index] || in_fixed[local_index]) continue;
      carry = !fixed_only && $urandom_range(2) == 0;
      if (carry) in_carry[local_index] = 1;
      else in_fixed[local_index] = 1;
      bank[job_port][local_index] = random_word(!carry);
      // Only a node served from owns bytes. A few stand near the top of their field.
      node_held[local_index] = $urandom_range(99) < hit_percent;
      node_bytes[local_index] = '0;
      if (service_copy(bank[job_port][local_index].context_word).served) begin
        case ($urandom_range(7))
          0, 1: node_bytes[local_index] = '0;
          2: node_bytes[local_index] = NODE_BYTES_W'($urandom_range((1 << NODE_BYTES_W) - 1, NODE_FULL));
          3: node_bytes[local_index] = NODE_BYTES_W'($urandom_range(NODE_FULL - 1, NODE_FULL - 300));
          default: node_bytes[local_index] = NODE_BYTES_W'($urandom_range(100_000, 1));
        endcase
      end
    end

    // The visits in scan order, carry map first
    planned.delete();
    expected_asks.delete();
    expected_reads.delete();
    expected_clears.delete();
    for (int unsigned pass = 0; pass < 2; pass++) begin
      for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
        alloc_word_t word;
        plan_t plan;
        if (!((pass == 0) ? in_carry[local_index] : in_fixed[local_index])) continue;
        word = bank[job_port][local_index];
        expected_final[local_index] = word;
        visited[local_index] = 1;
        expected_clears.push_back(
            '{local_index: LOCAL_W'(local_index),
            maps: map_mask_t'(1) << ((pass == 0) ? MAP_DUE_CARRY : MAP_DUE_FIXED)});
        plan = plan_visit(local_index, word);
        if (!plan.from_node) expected_reads.push_back(LOCAL_W'(local_index));
        if (!word.context_word.active) continue;
        planned.push_back(plan);
        expected_asks.push_back('{local_index: LOCAL_W'(local_index),
                                onu_id: word.context_word.onu_id,
                                profile: word.context_word.profile, bytes: plan.bytes,
                                report: word.context_word.reporting});
      end
    end
  endfunction

  // What one ledger answer leads to
  // The node keeps its bytes on a carry. A grant from the node adds to them, a write-back of a
  // held node takes them into the word, and a word read of a node not held leaves them in place.
  function automatic void answer_visit(bit granted);
    plan_t plan;
    context_t context_word;
    node_service_t posted_service;
    bit moves;
    plan = planned.pop_front();
    context_word = plan.word.context_word;
    posted_service = service_copy(context_word);
    moves = granted && !plan.from_node && plan.held && (plan.bytes != 0) && (plan.node_bytes != 0);
    if (granted) begin
      if (plan.from_node) posted_service.granted = plan.node_bytes + NODE_BYTES_W'(plan.bytes);
      else if (!plan.held) posted_service.keep_granted = 1'b1;
      else if (plan.bytes == 0) posted_service.granted = plan.node_bytes;
    end
    expected_inserts.push_back('{kind: granted ? INSERT_SERVED : INSERT_CARRY,
                               local_index: plan.local_index, service: context_word.service,
                               si_max: context_word.si_max,
                               si_min: plan.from_node ? SI_W'(0) : context_word.si_min,
                               offset: context_word.offset, range: context_word.range,
                               booking: plan.booking, fixed_service: posted_service});
    expected_insert_from_node.push_back(plan.from_node);
    expected_insert_moves.push_back(moves);
    if (!granted) begin
      refusals++;
      return;
    end
    if (context_word.predictive && context_word.reporting)
      expected_notes.push_back('{local_index: plan.local_index, companion: context_word.companion,
                               onu_id: context_word.onu_id, pred_cap: context_word.pred_cap,
                               last_report_frame: plan.word.request_word.last_report_frame});
    if (plan.from_node) begin
      node_grants++;
    end else if (plan.bytes != 0) begin
      alloc_word_t written;
      written = plan.word;
      if (plan.lower) begin
        int request;
        request = int'(plan.word.request_word.request) - int'(plan.bytes);
        written.request_word.request = REPORT_W'((request < 0) ? 0 : request);
      end
      written.outstanding += OUTSTANDING_W'(plan.node_bytes);
      written.delta.granted += DELTA_W'(plan.node_bytes);
      expected_updates.push_back('{op: CTX_WRITE, local_index: plan.local_index,
                                 bytes: plan.bytes, word: written});
      expected_final[plan.local_index] = written;
      expected_final[plan.local_index].outstanding += OUTSTANDING_W'(plan.bytes);
      expected_final[plan.local_index].delta.granted += DELTA_W'(plan.bytes);
      if (moves) moves_seen++;
    end
  endfunction

  // SCANNER
  // A fixed-pass scan returns the set bits of one map in ascending order, and a demand scan
  // returns nothing, so the job's visits all belong to the fixed pass.
  logic [LOCAL_W-1:0] scan_list[$];
  map_mask_t scan_maps;
  bit scanning;

  task automatic scanner_edge();
    if (rst_n !== 1'b1) begin
      scanning = 0;
      ffs.start_ready <= 1'b0;
      ffs.hit_valid   <= 1'b0;
      return;
    end
    if (ffs.hit_valid === 1'b1 && ffs.hit_ready === 1'b1) begin
      if (ffs.hit_last) scanning = 0;
      else void'(scan_list.pop_front());
    end
    if (ffs.start_valid === 1'b1 && ffs.start_ready === 1'b1) begin
      if (scanning) fail("scan started while one runs");
      if (ffs.port != PORT_W'(job_port)) fail($sformatf("scan of port %0d", ffs.port));
      scanning = 1;
      scan_list.delete();
      scan_maps = ffs.maps;
      if (!ffs.demand) begin
        for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
          if ((ffs.maps[MAP_DUE_CARRY] && in_carry[local_index]) ||
              (ffs.maps[MAP_DUE_FIXED] && in_fixed[local_index]))
            scan_list.push_back(LOCAL_W'(local_index));
        end
      end
    end
    ffs.start_ready <= $urandom_range(3) != 0;

    // A beat once offered stays until taken
    if (scanning && !(ffs.hit_valid === 1'b1 && ffs.hit_ready !== 1'b1)) begin
      bit offer;
      offer = (stall_percent == 0) || $urandom_range(99) >= stall_percent;
      ffs.hit_valid <= offer;
      ffs.hit_found <= scan_list.size() != 0;
      ffs.hit_last  <= scan_list.size() == 0;
      ffs.hit_local <= (scan_list.size() != 0) ? scan_list[0] : LOCAL_W'($urandom);
      ffs.hit_maps  <= (scan_list.size() != 0) ? scan_maps : '0;
    end else if (!scanning) begin
      ffs.hit_valid <= 1'b0;
    end
  endtask

  // NODE SERVER
  // Every lookup is answered NODE_RSP_LATENCY cycles later. A miss comes with random fields,
  // which the pass must not use.
  logic [LOCAL_W:0] lookup_pipe[NODE_RSP_LATENCY-1];
  longint lookups;

  // A statistics read holds the node bytes now and then, for up to 30 cycles.
  int unsigned hold_percent;
  int unsigned hold_left;
  bit insert_offered;  // in the cycle before, and not taken
  bit hold_seen;  // the hold of the cycle before, which the unit acts on
  bit hold_now;

  task automatic node_edge();
    logic [LOCAL_W:0] answer;
    if (rst_n !== 1'b1) begin
      foreach (lookup_pipe[stage]) lookup_pipe[stage] = '0;
      node.rsp_valid <= 1'b0;
      node.hold_moves <= 1'b0;
      hold_left = 0;
      hold_seen = 0;
      hold_now = 0;
      return;
    end
    hold_seen = hold_now;
    hold_now = node.hold_moves === 1'b1;
    if (hold_seen && u_dut.u_post.answered && u_dut.u_post.moves) moves_held++;
    if (hold_left != 0) hold_left--;
    else if ($urandom_range(999) < hold_percent) hold_left = $urandom_range(30, 1);
    node.hold_moves <= hold_left != 0;
    answer = lookup_pipe[NODE_RSP_LATENCY-2];
    for (int stage = NODE_RSP_LATENCY - 2; stage > 0; stage--)
      lookup_pipe[stage] = lookup_pipe[stage-1];
    lookup_pipe[0] = {node.req_valid === 1'b1, node.req_local};
    if (node.req_valid === 1'b1) begin
      lookups++;
      if (node.req_port != PORT_W'(job_port)) fail($sformatf("lookup on port %0d", node.req_port));
    end

    node.rsp_valid <= answer[LOCAL_W];
    if (answer[LOCAL_W] && node_held[answer[LOCAL_W-1:0]]) begin
      context_t context_word;
      context_word = bank[job_port][answer[LOCAL_W-1:0]].context_word;
      node.rsp_hit <= 1'b1;
      node.rsp_fixed_service <= service_copy(context_word);
      node.rsp_fixed_service.granted <= node_bytes[answer[LOCAL_W-1:0]];
      node.rsp_service <= context_word.service;
      node.rsp_si_max <= context_word.si_max;
      node.rsp_offset <= context_word.offset;
      node.rsp_range <= context_word.range;
    end else begin
      node.rsp_hit <= 1'b0;
      node.rsp_fixed_service <= node_service_t'($urandom);
      node.rsp_service <= service_e'($urandom);
      node.rsp_si_max <= SI_W'($urandom);
      node.rsp_offset <= SI_W'($urandom);
      node.rsp_range <= RANGE_W'($urandom);
    end
  endtask

  // WORD BANK
  // Accesses apply in the order taken. Reads are answered in order after the pipeline latency,
  // now and then after a stall, so that later answers bunch up behind it.
  alloc_word_t answer_words[$];
  longint answer_times[$];
  longint last_answer;

  task automatic bank_edge();
    if (rst_n !== 1'b1) begin
      answer_words.delete();
      answer_times.delete();
      ctx.req_ready <= 1'b0;
      ctx.rsp_valid <= 1'b0;
      return;
    end
    if (ctx.req_valid === 1'b1 && ctx.req_ready === 1'b1) begin
      int unsigned local_index;
      local_index = ctx.req_local;
      if (ctx.req_port != PORT_W'(job_port)) fail($sformatf("access on port %0d", ctx.req_port));
      case (ctx.req_op)
        CTX_READ: begin
          longint due;
          if (expected_reads.size() == 0 || expected_reads[0] != ctx.req_local)
            fail($sformatf(
                 "read of %0d, expected %0d",
                 ctx.req_local,
                 (expected_reads.size() != 0) ? int'(expected_reads[0]) : -1
                 ));
          void'(expected_reads.pop_front());
          due = cycle + BANK_LATENCY;
          if (stall_percent != 0 && $urandom_range(99) < stall_percent)
            due += $urandom_range(12, 1);
          if (due <= last_answer) due = last_answer + 1;
          last_answer = due;
          answer_words.push_back(bank[job_port][local_index]);
          answer_times.push_back(due);
          word_visits++;
        end
        CTX_WRITE: begin
          update_t update;
          if (expected_updates.size() == 0)
            fail($sformatf("op %0d of %0d with no grant to write", ctx.req_op, ctx.req_local));
          update = expected_updates.pop_front();
          if (ctx.req_op != update.op || ctx.req_local != update.local_index ||
              ctx.req_tally.granted != update.bytes || ctx.req_tally.used != '0 ||
              ctx.req_tally.idle != '0)
            fail($sformatf(
                 "op %0d of %0d with %0d bytes, expected op %0d of %0d with %0d bytes",
                 ctx.req_op,
                 ctx.req_local,
                 ctx.req_tally.granted,
                 update.op,
                 update.local_index,
                 update.bytes
                 ));
          if (ctx.req_wdata != update.word)
            fail($sformatf("write-back of %0d differs from the word read", ctx.req_local));
          bank[job_port][local_index] = add_tally(ctx.req_wdata, ctx.req_tally);
          writes_seen++;
        end
        default: fail($sformatf("op %0d from the guaranteed phase", ctx.req_op));
      endcase
    end
    ctx.req_ready <= $urandom_range(99) < ctx_ready_percent;

    if (answer_times.size() != 0 && answer_times[0] <= cycle) begin
      ctx.rsp_valid <= 1'b1;
      ctx.rsp_word  <= answer_words.pop_front();
      void'(answer_times.pop_front());
    end else begin
      ctx.rsp_valid <= 1'b0;
      ctx.rsp_word  <= alloc_word_t'({10{$urandom}});
    end
  endtask

  // LEDGER
  logic [LEDGER_LATENCY-1:0] ledger_due;
  bit ledger_granted[$];
  logic [BYTES_W-1:0] ledger_bytes[$];

  task automatic ledger_edge();
    if (rst_n !== 1'b1) begin
      ledger_due = '0;
      ledger_granted.delete();
      ledger_bytes.delete();
      alloc.req_ready <= 1'b0;
      alloc.rsp_valid <= 1'b0;
      return;
    end
    alloc.rsp_valid <= ledger_due[LEDGER_LATENCY-1];
    if (ledger_due[LEDGER_LATENCY-1]) begin
      bit granted;
      granted = ledger_granted.pop_front();
      alloc.rsp_granted <= granted;
      alloc.rsp_bytes   <= granted ? ledger_bytes.pop_front() : '0;
      if (!granted) void'(ledger_bytes.pop_front());
    end
    ledger_due = {ledger_due[LEDGER_LATENCY-2:0], 1'b0};

    if (alloc.req_valid === 1'b1 && alloc.req_ready === 1'b1) begin
      ask_t ask;
      bit   granted;
      if (expected_asks.size() == 0) fail($sformatf("request of %0d not due", alloc.local_index));
      ask = expected_asks.pop_front();
      if (alloc.kind != REC_DATA || !alloc.whole || alloc.local_index != ask.local_index ||
          alloc.bytes != ask.bytes || alloc.report != ask.report || alloc.onu_id != ask.onu_id ||
          alloc.profile != ask.profile)
        fail($sformatf(
             "request of %0d for %0d bytes, report %0d, expected %0d for %0d bytes, report %0d",
             alloc.local_index,
             alloc.bytes,
             alloc.report,
             ask.local_index,
             ask.bytes,
             ask.report
             ));
      granted = $urandom_range(99) < grant_percent;
      ledger_granted.push_back(granted);
      ledger_bytes.push_back(alloc.bytes);
      ledger_due[0] = 1'b1;
      answer_visit(granted);
    end
    alloc.req_ready <= $urandom_range(99) < alloc_ready_percent;
  endtask

  // SINKS
  task automatic sink_edge();
    if (rst_n !== 1'b1) begin
      insert.ready <= 1'b0;
      visit.ready  <= 1'b0;
      note.ready   <= 1'b0;
      return;
    end
    if (bits.valid === 1'b1) begin
      clear_t clear;
      if (expected_clears.size() == 0) fail($sformatf("clear of %0d not due", bits.local_index));
      clear = expected_clears.pop_front();
      if (bits.set || bits.port != PORT_W'(job_port) || bits.local_index != clear.local_index ||
          bits.maps != clear.maps)
        fail($sformatf(
             "clear of %0d maps 0x%0h, expected %0d maps 0x%0h",
             bits.local_index,
             bits.maps,
             clear.local_index,
             clear.maps
             ));
    end
    if (insert.valid === 1'b1 && insert.ready === 1'b1) begin
      logic from_node;
      posted_t posted;
      if (expected_inserts.size() == 0)
        fail($sformatf("insert of %0d not due", insert.local_index));
      from_node = expected_insert_from_node.pop_front();
      // A move starts only once the unit has seen no statistics read waiting in the cycle before,
      // and an insert once offered stays.
      if (expected_insert_moves.pop_front() && hold_seen && !insert_offered)
        fail($sformatf("insert of %0d moves node bytes while a statistics read waits",
                       insert.local_index));
      posted = '{
          kind: insert.kind,
          local_index: insert.local_index,
          service: insert.service,
          si_max: insert.si_max,
          si_min: from_node ? SI_W'(0) : insert.si_min,
          offset: insert.offset,
          range: insert.range,
          booking: insert.booking,
          fixed_service: insert.fixed_service
      };
      if (posted != expected_inserts[0] ||
          insert.port != PORT_W'(job_port) || insert.list_frame != job_frame)
        fail($sformatf(
             "insert of %0d (kind %0d, booking %0d) differs from the expected one",
             insert.local_index,
             insert.kind,
             insert.booking
             ));
      void'(expected_inserts.pop_front());
    end
    insert_offered = (insert.valid === 1'b1) && (insert.ready !== 1'b1);
    if (note.valid === 1'b1 && note.ready === 1'b1) begin
      if (expected_notes.size() == 0 || note.entry != expected_notes[0])
        fail($sformatf("note of %0d not expected", note.entry.local_index));
      void'(expected_notes.pop_front());
    end
    if (visit.valid === 1'b1) fail("visit from a job with no demand hit");
    insert.ready <= $urandom_range(99) < sink_ready_percent;
    visit.ready  <= $urandom_range(99) < sink_ready_percent;
    note.ready   <= $urandom_range(99) < sink_ready_percent;
  endtask

  // Words that arrive while a node visit is still ahead of their own visit
  always @(posedge clk) begin
    if (rst_n === 1'b1 && ctx.rsp_valid && !u_dut.word_bypass) words_kept++;
  end

  // From the second cycle of reset on, the unit offers nothing on any channel.
  int unsigned reset_edges;

  task automatic quiet_edge();
    if (rst_n === 1'b1) begin
      reset_edges = 0;
      return;
    end
    reset_edges++;
    if (reset_edges >= 2 && (ffs.start_valid !== 1'b0 || node.req_valid !== 1'b0 ||
        ctx.req_valid !== 1'b0 || alloc.req_valid !== 1'b0 || insert.valid !== 1'b0 ||
        bits.valid !== 1'b0 || visit.valid !== 1'b0 || note.valid !== 1'b0 ||
        job.fixed_done !== 1'b0 || job.demand_done !== 1'b0))
      fail("offer during reset");
  endtask

  initial
    forever begin
      @(posedge clk);
      quiet_edge();
      scanner_edge();
      node_edge();
      bank_edge();
      ledger_edge();
      sink_edge();
    end

  // JOB DRIVER
  // Waits for the done pulse of the fixed pass or of the demand pass.
  task automatic wait_done(bit demand);
    int unsigned waited;
    waited = 0;
    while ((demand ? job.demand_done : job.fixed_done) !== 1'b1) begin
      @(posedge clk);
      if (++waited > WAIT_LIMIT) begin
        fail($sformatf("port %0d: %s never came", job_port, demand ? "demand_done" : "fixed_done"));
      end
    end
  endtask

  // One job: the fixed pass over the due maps, the windows at once, and an empty demand pass.
  // Returns the cycles from the start to fixed_done.
  task automatic start_job(int unsigned due_count, bit fixed_only);
    job_port  = $urandom_range(NUM_PORTS - 1);
    job_frame = FRAME_W'($urandom);
    set_up_job(due_count, fixed_only);
    job.start = 1'b1;
    job.active = 1'b1;
    job.port = PORT_W'(job_port);
    job.list_frame = job_frame;
  endtask

  task automatic run_job(int unsigned due_count, bit fixed_only, output int unsigned pass_cycles);
    longint started;
    job_port  = $urandom_range(NUM_PORTS - 1);
    job_frame = FRAME_W'($urandom);
    set_up_job(due_count, fixed_only);
    if (!job_waiting) @(negedge clk);
    job_waiting = 0;
    job.start = 1'b1;
    job.active = 1'b1;
    job.port = PORT_W'(job_port);
    job.list_frame = job_frame;
    @(posedge clk);
    started = cycle;
    @(negedge clk);
    job.start = 1'b0;

    wait_done(1'b0);
    pass_cycles = int'(cycle - started);
    if (expected_reads.size() != 0 || expected_asks.size() != 0 || planned.size() != 0 ||
        expected_clears.size() != 0)
      fail($sformatf(
           "port %0d: fixed_done with %0d reads, %0d requests, %0d clears to come",
           job_port,
           expected_reads.size(),
           expected_asks.size(),
           expected_clears.size()
           ));
    if (expected_updates.size() != 0 || expected_inserts.size() != 0 || expected_notes.size() != 0)
      fail($sformatf(
           "port %0d: fixed_done with %0d grant updates, %0d inserts, %0d notes to come",
           job_port,
           expected_updates.size(),
           expected_inserts.size(),
           expected_notes.size()
           ));

    repeat ($urandom_range(4)) @(posedge clk);
    @(negedge clk);
    job.windows_done = 1'b1;
    @(negedge clk);
    job.windows_done = 1'b0;
    wait_done(1'b1);
    @(negedge clk);
    job.active = 1'b0;

    for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
      if (visited[local_index] && bank[job_port][local_index] != expected_final[local_index])
        fail($sformatf(
             "port %0d: word of %0d after the job differs from the expected one",
             job_port,
             local_index
             ));
    end
    jobs_run++;
  endtask

  task automatic set_rates(int unsigned ready, int unsigned stall);
    ctx_ready_percent = ready;
    alloc_ready_percent = ready;
    sink_ready_percent = ready;
    stall_percent = stall;
  endtask

  // PHASES
  // Random jobs under backpressure and bank stalls
  task automatic phase_random(int unsigned jobs);
    int unsigned pass_cycles;
    for (int unsigned count = 0; count < jobs; count++) begin
      if (count % 20 == 0) begin
        set_rates($urandom_range(100, 30), $urandom_range(3) * 10);
        hit_percent   = $urandom_range(100);
        grant_percent = $urandom_range(100, 50);
        hold_percent  = $urandom_range(40);
      end
      run_job($urandom_range(120), 0, pass_cycles);
    end
  endtask

  // Throughput: about 500 due fixed-like Alloc-IDs, all granted, no backpressure, with hits and
  // misses mixed. The context channel takes one access per cycle, so a miss costs its read and
  // its write-back there, and a hit costs a cycle of its own. The pass must stay within an eighth of the
  // channel's time, which a write-back that goes ahead of a read costs in a mix.
  task automatic phase_rate();
    int unsigned pass_cycles;
    int unsigned due;
    longint accesses;
    set_rates(100, 0);
    grant_percent = 100;
    hold_percent = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      hit_percent = (round == 0) ? 0 : (round == 1) ? 100 : 50;
      // A visit served from the node costs no access, but it still takes its cycle of the pass,
      // as it did when its grant was an access of its own.
      accesses = word_visits + writes_seen + node_grants;
      run_job(4 * ALLOCS_PER_PORT, 1, pass_cycles);
      accesses = word_visits + writes_seen + node_grants - accesses;
      due = 0;
      foreach (in_fixed[local_index]) due += in_fixed[local_index];
      if (1000 * pass_cycles / due > worst_rate_milli) worst_rate_milli = 1000 * pass_cycles / due;
      $display(
          "tb_gtd: %0d due Alloc-IDs, %0d%% node hits, %0d context accesses, fixed pass in %0d cycles",
          due, hit_percent, accesses, pass_cycles);
      if (longint'(pass_cycles) > accesses + accesses / 8 + 40)
        fail($sformatf(
             "fixed pass of %0d Alloc-IDs and %0d accesses took %0d cycles",
             due,
             accesses,
             pass_cycles
             ));
    end
  endtask

  // Reset in the middle of a fixed pass, then a job in the first cycle after reset
  task automatic phase_reset(int unsigned rounds);
    int unsigned pass_cycles;
    for (int unsigned round = 0; round < rounds; round++) begin
      set_rates($urandom_range(100, 30), $urandom_range(3) * 10);
      hit_percent   = $urandom_range(100);
      grant_percent = 80;
      @(negedge clk);
      start_job($urandom_range(80, 20), 0);
      @(negedge clk);
      job.start = 1'b0;
      repeat ($urandom_range(60, 2)) @(negedge clk);
      rst_n = 1'b0;
      job.active = 1'b0;
      job.windows_done = 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      expected_asks.delete();
      planned.delete();
      expected_reads.delete();
      expected_clears.delete();
      expected_updates.delete();
      expected_notes.delete();
      expected_inserts.delete();
      expected_insert_from_node.delete();
      expected_insert_moves.delete();
      rst_n = 1'b1;
      resets_done++;
      job_waiting = 1;
      run_job($urandom_range(80), 0, pass_cycles);
    end
  endtask

  // MAIN
  initial begin
    void'(seed_random());
    jobs_run = 0;
    word_visits = 0;
    node_grants = 0;
    moves_seen = 0;
    moves_held = 0;
    writes_seen = 0;
    refusals = 0;
    words_kept = 0;
    lookups = 0;
    reset_edges = 0;
    worst_rate_milli = 0;
    resets_done = 0;
    job_waiting = 0;
    last_answer = 0;
    set_rates(100, 0);
    hit_percent   = 50;
    hold_percent  = 0;
    hold_left     = 0;
    grant_percent = 80;
    foreach (port_cfg[port]) begin
      port_cfg[port] = make_cfg(
          MAX_CAPACITY,
          $urandom_range(
              300, 1
          ),
          $urandom_range(
              MAX_GRANULE_LOG
          ),
          $urandom_range(
              15
          ),
          $urandom_range(
              4_095
          ),
          $urandom_range(
              4_095
          ),
          $urandom_range(
              4_095
          ),
          $urandom_range(
              4_095)
      );
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
        bank[port][local_index] = '0;
      end
    end

    // Reset from random state
    rst_n = 1'b0;
    job.start = 1'b0;
    job.active = 1'b0;
    job.port = '0;
    job.list_frame = '0;
    job.late = 1'b0;
    job.windows_done = 1'b0;
    ctx.stat_valid = 1'b0;
    ctx.stat_word = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    phase_rate();
    phase_random(400);
    phase_reset(20);

    if (node_grants == 0 || writes_seen == 0 || moves_seen == 0 || moves_held == 0 ||
        refusals == 0 || words_kept == 0 || resets_done == 0)
      fail($sformatf(
           "coverage: %0d node grants, %0d write-backs, %0d moves, %0d held, %0d refusals, %0d words kept",
           node_grants,
           writes_seen,
           moves_seen,
           moves_held,
           refusals,
           words_kept
           ));
    $display(
        "tb_gtd: %0d jobs, %0d lookups, %0d reads, %0d node grants, %0d write-backs, %0d moves (%0d cycles held), %0d refusals, %0d words kept, %0d resets, worst %0d.%03d cycles per due Alloc-ID",
        jobs_run, lookups, word_visits, node_grants, writes_seen, moves_seen, moves_held, refusals,
        words_kept, resets_done, worst_rate_milli / 1000, worst_rate_milli % 1000);
    $display("TEST PASSED: tb_gtd");
    $finish;
  end

endmodule
