// Loop indices, cycle counts and byte sums are plain ints whose upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
// Byte arithmetic mixes packed fields with int and longint sums, and the extensions are intended.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off DECLFILENAME */  // the model classes live with the testbench
module tb_sur;
  import sgn_pkg::*;
  import sgn_unit_pkg::*;

  `include "sgn_grant_model.sv"
  `include "sgn_sur_model.sv"

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 6_000_000;
  localparam int unsigned WAIT_LIMIT = 60_000;  // cycles any single wait may take
  localparam int unsigned SURPLUS_BUDGET = 2_000;  // tier sums, bisection, final and leftover passes

  typedef struct {
    longint due;
    bit granted;
    int unsigned bytes;
    int unsigned used;
    int unsigned records;
    bit [NUM_ONUS-1:0] onu_present;
    bit [ALLOCS_PER_PORT-1:0] flagged;
  } answer_t;

  typedef struct {
    longint due;
    alloc_word_t word;
  } ctx_answer_t;

  // DESIGN
  logic clk;
  logic rst_n;
  longint cycle;

  sgn_cfg_if cfg ();
  sgn_job_if job ();
  sgn_visit_if visit ();
  sgn_ledger_if ledger ();
  sgn_ctx_if ctx ();
  sgn_colorless_if colorless ();
  sgn_alloc_if alloc ();
  sgn_bitmap_if bits ();
  sgn_insert_if insert ();

  sgn_sur u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.user),
      .job   (job.surplus),
      .visit (visit.sink),
      .ledger(ledger.reader),
      .ctx      (ctx.client),
      .colorless(colorless.surplus),
      .alloc    (alloc.client),
      .bits  (bits.source),
      .insert(insert.source)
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

  // TEST STATE
  sgn_sur_model model;
  sgn_grant_model live;  // answers the design's requests
  int unsigned seed;
  int word_seed;  // own stream for word contents, so the job shapes follow the test seed alone
  int unsigned reset_epoch;
  bit [FRAME_W-1:0] next_frame;

  // Backpressure knobs
  int unsigned alloc_ready_percent;
  int unsigned alloc_latency_max;
  int unsigned ctx_ready_percent;
  int unsigned insert_ready_percent;
  bit ledger_lag;
  bit lagging;
  answer_t lagged;

  // Running job
  int unsigned phase;  // 0 idle, 1 hand-over, 2 surplus, 3 passes done
  int unsigned job_port;
  bit [FRAME_W-1:0] job_frame;
  visit_t job_visits[$];
  sgn_sur_plan plan;
  int unsigned windows[$];  // window sizes granted ahead of the next job's data
  int unsigned request_index;
  int unsigned write_index;
  int unsigned inserts_due[int unsigned];
  answer_t answers[$];
  ctx_answer_t ctx_answers[$];
  longint surplus_started;
  longint surplus_cycles;
  bit grants_seen;  // grants_done of the running job has come
  longint grants_cycle;
  longint write_cycles;  // grants_done to passes_done
  longint last_due;

  // Images kept by the responders
  bit maps[NUM_PORTS][NUM_MAPS][ALLOCS_PER_PORT];
  bit expected_maps[NUM_MAPS][ALLOCS_PER_PORT];
  context_t contexts[NUM_PORTS][ALLOCS_PER_PORT];
  alloc_word_t words[NUM_PORTS][ALLOCS_PER_PORT];
  alloc_word_t expected_words[ALLOCS_PER_PORT];
  bit colorless_updated[ALLOCS_PER_PORT];  // a colorless grant changed the word after its visit

  always_ff @(posedge clk) colorless.query_hit <= colorless_updated[colorless.query_local];

  // Results
  longint jobs_run;
  longint requests_checked;
  longint writes_checked;
  longint inserts_checked;
  longint bit_ops;
  longint grants_checked;
  longint overload_jobs[2];
  longint leftover_bytes;
  longint leftover_jobs;
  int unsigned most_cycles;

  function automatic bit aborted(int unsigned epoch);
    return epoch != reset_epoch;
  endfunction

  // MONITOR AND RESPONDERS
  // Every check reads the values that the rising edge samples, and every response is driven after it.
  initial forever begin
    @(posedge clk);
    check_edge();
  end

  task automatic forget_job();
    answers.delete();
    ctx_answers.delete();
    inserts_due.delete();
    phase = 0;
    plan = null;
    grants_seen = 0;
  endtask

  function automatic string request_text(int unsigned local_index, int unsigned onu, int unsigned profile,
                                         int unsigned bytes, bit report, bit whole);
    return $sformatf("alloc %0d onu %0d profile %0d bytes %0d report %0b whole %0b", local_index, onu, profile, bytes,
                     report, whole);
  endfunction

  task automatic check_alloc();
    if (alloc.req_valid === 1'b1 && alloc.req_ready) begin
      sur_request_t expected;
      answer_t answer;
      string seen;
      seen = request_text(alloc.local_index, alloc.onu_id, alloc.profile, alloc.bytes, alloc.report, alloc.whole);
      if (phase != 2) fail($sformatf("port %0d frame %0d: request outside the surplus phase (%s)", job_port,
                                     job_frame, seen));
      if (request_index >= plan.requests.size())
        fail($sformatf("port %0d frame %0d: request %0d beyond the %0d expected (%s)", job_port, job_frame,
                       request_index, plan.requests.size(), seen));
      expected = plan.requests[request_index];
      if (alloc.kind !== REC_DATA || int'(alloc.local_index) != expected.local_index ||
          int'(alloc.onu_id) != expected.onu || int'(alloc.profile) != expected.profile ||
          int'(alloc.bytes) != expected.bytes || alloc.report !== expected.report || alloc.whole !== 1'b0)
        fail($sformatf("port %0d frame %0d request %0d: seen %s kind %0d, expected %s", job_port, job_frame,
                       request_index, seen, alloc.kind,
                       request_text(expected.local_index, expected.onu, expected.profile, expected.bytes,
                                    expected.report, 0)));
      if (grants_seen)
        fail($sformatf("port %0d frame %0d: request after grants_done (%s)", job_port, job_frame, seen));
      request_index++;
      requests_checked++;
      answer.granted = live.request(make_request(alloc.local_index, alloc.onu_id, alloc.profile, alloc.bytes,
                                                 alloc.report, 0), answer.bytes);
      answer.used = live.used;
      answer.records = live.records;
      answer.onu_present = live.onu_present;
      answer.flagged = live.flagged;
      answer.due = cycle + $urandom_range(alloc_latency_max - 1);
      if (answer.due <= last_due) answer.due = last_due + 1;
      last_due = answer.due;
      answers.push_back(answer);
    end

    // The ledger state follows its answer in the same cycle, or one cycle later with ledger_lag set
    if (lagging) begin
      ledger.used <= BYTES_W'(lagged.used);
      ledger.records <= RECORD_CNT_W'(lagged.records);
      ledger.onu_present <= lagged.onu_present;
      ledger.alloc_flagged <= lagged.flagged;
      lagging = 0;
    end
    if (answers.size() > 0 && answers[0].due <= cycle) begin
      answer_t answer;
      answer = answers.pop_front();
      alloc.rsp_valid <= 1'b1;
      alloc.rsp_granted <= answer.granted;
      alloc.rsp_bytes <= BYTES_W'(answer.bytes);
      if (ledger_lag) begin
        lagged = answer;
        lagging = 1;
      end else begin
        ledger.used <= BYTES_W'(answer.used);
        ledger.records <= RECORD_CNT_W'(answer.records);
        ledger.onu_present <= answer.onu_present;
        ledger.alloc_flagged <= answer.flagged;
      end
    end else begin
      alloc.rsp_valid <= 1'b0;
      alloc.rsp_granted <= 1'($urandom);
      alloc.rsp_bytes <= BYTES_W'($urandom);
    end
    alloc.req_ready <= $urandom_range(99) < alloc_ready_percent;
  endtask

  // Outstanding bytes and the granted delta of a write-back, added by the bank
  function automatic alloc_word_t tallied(alloc_word_t word, tally_t tally);
    alloc_word_t result;
    result = word;
    result.outstanding = word.outstanding + OUTSTANDING_W'(tally.granted) - OUTSTANDING_W'(tally.used) -
        OUTSTANDING_W'(tally.idle);
    result.delta.granted = word.delta.granted + DELTA_W'(tally.granted);
    result.delta.used = word.delta.used + DELTA_W'(tally.used);
    result.delta.idle = word.delta.idle + DELTA_W'(tally.idle);
    return result;
  endfunction

  task automatic check_ctx();
    if (ctx.req_valid === 1'b1 && ctx.req_ready) begin
      int unsigned local_index;
      alloc_word_t stored;
      alloc_word_t written;
      alloc_word_t request_mask;
      ctx_answer_t answer;
      sur_write_t expected;
      local_index = int'(ctx.req_local);
      if (int'(ctx.req_port) != job_port || phase == 0)
        fail($sformatf("context access to port %0d alloc %0d outside the job of port %0d", ctx.req_port,
                       local_index, job_port));
      stored = words[job_port][local_index];
      request_mask = '0;
      request_mask.request_word = '1;
      answer.due = cycle + CTX_RSP_LATENCY - 1;
      answer.word = stored;
      case (ctx.req_op)
        CTX_WRITE: written = tallied(ctx.req_wdata, ctx.req_tally);
        CTX_MERGE: written = tallied((stored & ~ctx.req_mask) | (ctx.req_wdata & ctx.req_mask), ctx.req_tally);
        default: begin
          written = stored;
          fail($sformatf("port %0d alloc %0d: context op %0d", job_port, local_index, ctx.req_op));
        end
      endcase
      if (phase != 2) fail($sformatf("port %0d alloc %0d: word written outside the surplus phase", job_port,
                                     local_index));
      if (write_index >= plan.writes.size())
        fail($sformatf("port %0d frame %0d: write-back of alloc %0d beyond the %0d visited", job_port, job_frame,
                       local_index, plan.writes.size()));
      expected = plan.writes[write_index];
      if (local_index != expected.local_index)
        fail($sformatf("port %0d frame %0d write-back %0d: alloc %0d, expected alloc %0d in visit order", job_port,
                       job_frame, write_index, local_index, expected.local_index));
      if (ctx.req_op != (colorless_updated[local_index] ? CTX_MERGE : CTX_WRITE) ||
          (ctx.req_op == CTX_MERGE && ctx.req_mask != request_mask))
        fail($sformatf("port %0d frame %0d alloc %0d: op %0d for a word %s by a colorless grant", job_port,
                       job_frame, local_index, ctx.req_op, colorless_updated[local_index] ? "updated" : "untouched"));
      if (written != expected_words[local_index])
        fail($sformatf("port %0d frame %0d alloc %0d: word 0x%0h written, expected 0x%0h (request %0d, expected %0d, eligible %0b, expected %0b, outstanding %0d, expected %0d)",
                       job_port, job_frame, local_index, written, expected_words[local_index],
                       written.request_word.request, expected_words[local_index].request_word.request,
                       written.request_word.eligible, expected_words[local_index].request_word.eligible,
                       written.outstanding, expected_words[local_index].outstanding));
      words[job_port][local_index] = written;
      write_index++;
      writes_checked++;
      if (ctx.req_op != CTX_WRITE) ctx_answers.push_back(answer);
    end

    if (ctx_answers.size() > 0 && ctx_answers[0].due <= cycle) begin
      ctx_answer_t answer;
      answer = ctx_answers.pop_front();
      ctx.rsp_valid <= 1'b1;
      ctx.rsp_word  <= answer.word;
    end else begin
      ctx.rsp_valid <= 1'b0;
    end
    ctx.req_ready <= $urandom_range(99) < ctx_ready_percent;
  endtask

  task automatic check_insert();
    if (insert.valid === 1'b1 && insert.ready) begin
      int unsigned local_index;
      visit_t entry;
      bit found;
      local_index = int'(insert.local_index);
      if (phase != 2) fail($sformatf("insert of alloc %0d outside the surplus phase", local_index));
      if (!inserts_due.exists(local_index) || inserts_due[local_index] == 0)
        fail($sformatf("port %0d frame %0d: unexpected insert kind %0d for alloc %0d", job_port, job_frame,
                       insert.kind, local_index));
      found = 0;
      foreach (job_visits[i]) if (int'(job_visits[i].local_index) == local_index) begin
        entry = job_visits[i];
        found = 1;
      end
      if (!found || insert.kind != INSERT_SI_MIN || int'(insert.port) != job_port || insert.list_frame != job_frame ||
          insert.si_min != entry.si_min || insert.service != entry.service)
        fail($sformatf("port %0d frame %0d alloc %0d: insert kind %0d port %0d frame %0d SImin %0d service %0d, expected SImin event at frame %0d with SImin %0d service %0d",
                       job_port, job_frame, local_index, insert.kind, insert.port, insert.list_frame, insert.si_min,
                       insert.service, job_frame, entry.si_min, entry.service));
      inserts_due[local_index]--;
      inserts_checked++;
    end
    insert.ready <= $urandom_range(99) < insert_ready_percent;
  endtask

  task automatic check_bits();
    if (bits.valid !== 1'b1) return;
    if (phase == 0 || phase == 3 || int'(bits.port) != job_port)
      fail($sformatf("bitmap %s of alloc %0d on port %0d outside the job of port %0d", bits.set ? "set" : "clear",
                     bits.local_index, bits.port, job_port));
    for (int unsigned m = 0; m < NUM_MAPS; m++) if (bits.maps[m]) maps[bits.port][m][bits.local_index] = bits.set;
    bit_ops++;
  endtask

  // The seal starts on grants_done, so every request of the job must have been answered by then.
  task automatic check_grants();
    if (job.grants_done !== 1'b1) return;
    if (phase != 2) fail($sformatf("grants_done in phase %0d", phase));
    if (grants_seen) fail($sformatf("port %0d frame %0d: grants_done twice", job_port, job_frame));
    if (alloc.req_valid === 1'b1)
      fail($sformatf("port %0d frame %0d: request beside grants_done", job_port, job_frame));
    if (request_index != plan.requests.size())
      fail($sformatf("port %0d frame %0d: grants done after %0d of %0d requests", job_port, job_frame, request_index,
                     plan.requests.size()));
    if (answers.size() != 0) fail($sformatf("port %0d frame %0d: grants done with %0d answers still to come",
                                            job_port, job_frame, answers.size()));
    grants_seen = 1;
    grants_cycle = cycle;
    grants_checked++;
  endtask

  task automatic check_done();
    if (job.passes_done !== 1'b1) return;
    if (phase != 2) fail($sformatf("passes_done in phase %0d", phase));
    if (!grants_seen) fail($sformatf("port %0d frame %0d: passes_done before grants_done", job_port, job_frame));
    surplus_cycles = cycle - surplus_started;
    write_cycles = cycle - grants_cycle;
    if (request_index != plan.requests.size())
      fail($sformatf("port %0d frame %0d: passes done after %0d of %0d requests", job_port, job_frame, request_index,
                     plan.requests.size()));
    if (answers.size() != 0) fail($sformatf("port %0d frame %0d: passes done with %0d answers still to come", job_port,
                                            job_frame, answers.size()));
    if (write_index != plan.writes.size())
      fail($sformatf("port %0d frame %0d: passes done after %0d of %0d write-backs", job_port, job_frame, write_index,
                     plan.writes.size()));
    foreach (inserts_due[a])
      if (inserts_due[a] != 0) fail($sformatf("port %0d frame %0d alloc %0d: SImin event not posted", job_port,
                                              job_frame, a));
    for (int unsigned m = 0; m < NUM_MAPS; m++)
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
        if (maps[job_port][m][a] != expected_maps[m][a])
          fail($sformatf("port %0d frame %0d alloc %0d: %s bit %0b after the passes, expected %0b", job_port,
                         job_frame, a, map_e'(m), maps[job_port][m][a], expected_maps[m][a]));
    phase = 3;
  endtask

  task automatic check_edge();
    if (rst_n !== 1'b1) begin
      if (alloc.req_valid === 1'b1) fail("allocation request in reset");
      if (job.grants_done === 1'b1) fail("grants_done in reset");
      if (job.passes_done === 1'b1) fail("passes_done in reset");
      alloc.rsp_valid <= 1'b0;
      ctx.rsp_valid <= 1'b0;
      return;
    end
    check_alloc();
    check_ctx();
    check_insert();
    check_bits();
    check_grants();
    check_done();
  endtask

  // DRIVERS
  task automatic idle_job();
    job.start <= 1'b0;
    job.active <= 1'b0;
    job.port <= PORT_W'($urandom);
    job.list_frame <= FRAME_W'($urandom);
    job.late <= 1'b0;
    job.fixed_done <= 1'b0;
    job.windows_done <= 1'b0;
    job.demand_done <= 1'b0;
    job.colorless_done <= 1'b0;
    job.sealed <= 1'b0;
    job.buffer_free <= '1;
  endtask

  function automatic logic [159:0] word_noise();
    return {$random(word_seed), $random(word_seed), $random(word_seed), $random(word_seed), $random(word_seed)};
  endfunction

  function automatic logic [159:0] noise();
    return {$urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic idle_visit();
    logic [479:0] wide;
    wide = {noise(), noise(), noise()};
    visit.valid <= 1'b0;
    visit.entry <= wide[$bits(visit_t)-1:0];
  endtask

  task automatic wait_edges(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_design(int unsigned cycles);
    rst_n <= 1'b0;
    idle_job();
    idle_visit();
    reset_epoch++;
    forget_job();
    model.clear();
    wait_edges(cycles);
    rst_n <= 1'b1;
  endtask

  // A visited word that a colorless grant changed after the demand pass read it, as sgn_pred leaves it.
  // Every visit's word is then expected back with the planned request state and the granted bytes.
  function automatic void expect_words(int unsigned port, visit_t visits[$]);
    foreach (colorless_updated[a]) colorless_updated[a] = 1'b0;
    foreach (visits[i]) begin
      int unsigned a;
      a = visits[i].local_index;
      if (($random(word_seed) & 7) < 2) begin
        int unsigned bytes;
        bytes = 16 + ($random(word_seed) & 4095);
        colorless_updated[a] = 1'b1;
        words[port][a].outstanding += OUTSTANDING_W'(bytes);
        words[port][a].delta.granted += DELTA_W'(bytes);
      end
    end
    foreach (plan.writes[i]) begin
      int unsigned a;
      tally_t tally;
      a = plan.writes[i].local_index;
      tally = '0;
      tally.granted = BYTES_W'(visits[i].granted + plan.received[a]);
      expected_words[a] = words[port][a];
      expected_words[a].request_word = plan.writes[i].word;
      expected_words[a] = tallied(expected_words[a], tally);
    end
  endfunction

  // Expected bitmaps after the write-back of every visited Alloc-ID.
  function automatic void expect_maps(int unsigned port);
    for (int unsigned m = 0; m < NUM_MAPS; m++)
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) expected_maps[m][a] = maps[port][m][a];
    foreach (plan.writes[i]) begin
      visit_t entry;
      int unsigned a;
      bit nonzero;
      entry = job_visits[i];
      a = entry.local_index;
      nonzero = plan.writes[i].word.request != 0;
      expected_maps[MAP_NONZERO_NA][a] = 0;
      expected_maps[MAP_NONZERO_BE][a] = 0;
      if (entry.service == SVC_NON_ASSURED) begin
        expected_maps[MAP_NONZERO_NA][a] = nonzero;
        expected_maps[MAP_ELIGIBLE_BE][a] = 0;
        if (plan.received[a] > 0 && entry.si_min > 1) expected_maps[MAP_ELIGIBLE_NA][a] = 0;
      end else if (entry.service == SVC_BEST_EFFORT) begin
        expected_maps[MAP_NONZERO_BE][a] = nonzero;
        expected_maps[MAP_ELIGIBLE_NA][a] = 0;
        if (plan.received[a] > 0 && entry.si_min > 1) expected_maps[MAP_ELIGIBLE_BE][a] = 0;
      end else begin
        expected_maps[MAP_ELIGIBLE_NA][a] = 0;
        expected_maps[MAP_ELIGIBLE_BE][a] = 0;
      end
    end
  endfunction

  // A whole job seen from sgn_sur: start, hand-over of the visits, earlier grants, colorless_done, passes.
  // Earlier grants are given to the ledger in two parts, before the start and after the hand-over, so
  // costs read before the surplus phase starts come out wrong.
  task automatic run_job(int unsigned port, visit_t visits[$], sur_request_t fixed_grants[$], sur_request_t colorless_grants[$],
                         int unsigned gap_percent, output int unsigned cycles_taken);
    int unsigned epoch;
    int unsigned waited;
    int unsigned granted;
    epoch = reset_epoch;
    cycles_taken = 0;

    // Fixed and demand passes as far as the ledger sees them
    live = new();
    live.start(port, port_cfg[port]);
    foreach (windows[i]) void'(live.request(make_window(REC_SN_WINDOW, windows[i]), granted));
    windows.delete();
    foreach (fixed_grants[i])
      void'(live.request(make_request(fixed_grants[i].local_index, fixed_grants[i].onu, fixed_grants[i].profile,
                                      fixed_grants[i].bytes, fixed_grants[i].report, 1), granted));
    ledger.used <= BYTES_W'(live.used);
    ledger.records <= RECORD_CNT_W'(live.records);
    ledger.onu_present <= live.onu_present;
    ledger.alloc_flagged <= live.flagged;

    // Start
    job_port = port;
    job_frame = next_frame;
    job_visits = visits;
    request_index = 0;
    write_index = 0;
    last_due = 0;
    inserts_due.delete();
    grants_seen = 0;
    phase = 1;
    job.start <= 1'b1;
    job.active <= 1'b1;
    job.port <= PORT_W'(port);
    job.list_frame <= next_frame;
    @(posedge clk);
    if (aborted(epoch)) return;
    job.start <= 1'b0;

    // Hand-over in visit order
    foreach (visits[i]) begin
      while ($urandom_range(99) < gap_percent) begin
        idle_visit();
        @(posedge clk);
        if (aborted(epoch)) return;
      end
      visit.valid <= 1'b1;
      visit.entry <= visits[i];
      waited = 0;
      do begin
        @(posedge clk);
        if (aborted(epoch)) return;
        if (++waited > WAIT_LIMIT) fail("visit never taken");
      end while (visit.ready !== 1'b1);
    end
    idle_visit();

    // Colorless grants
    foreach (colorless_grants[i])
      void'(live.request(make_request(colorless_grants[i].local_index, colorless_grants[i].onu,
                                      colorless_grants[i].profile, colorless_grants[i].bytes,
                                      colorless_grants[i].report, 0), granted));
    ledger.used <= BYTES_W'(live.used);
    ledger.records <= RECORD_CNT_W'(live.records);
    ledger.onu_present <= live.onu_present;
    ledger.alloc_flagged <= live.flagged;
    wait_edges($urandom_range(3, 1));
    if (aborted(epoch)) return;

    // Expected surplus phase against a copy of the ledger
    plan = model.run(live.copy(), port, visits);
    if (plan.final_refusals != 0)
      fail($sformatf("port %0d frame %0d: the model's ledger cut %0d shares of the final pass", port, job_frame,
                     plan.final_refusals));
    foreach (plan.inserts[i]) inserts_due[plan.inserts[i]] = 1;
    expect_maps(port);
    expect_words(port, visits);
    if (plan.overloaded[0]) overload_jobs[0]++;
    if (plan.overloaded[1]) overload_jobs[1]++;
    leftover_bytes += plan.leftover_bytes;
    if (plan.leftover_bytes > 0) leftover_jobs++;
    if ($test$plusargs("verbose"))
      $display("tb_sur: job %0d port %0d: %0d visits, NA %0d room %0d ceiling %0d%s, BE %0d room %0d ceiling %0d%s, %0d requests, leftover %0d",
               jobs_run, port, visits.size(), plan.contenders[0], plan.room[0], plan.ceiling[0],
               plan.overloaded[0] ? " overload" : "", plan.contenders[1], plan.room[1], plan.ceiling[1],
               plan.overloaded[1] ? " overload" : "", plan.requests.size(), plan.leftover_bytes);

    // Surplus phase
    job.colorless_done <= 1'b1;
    @(posedge clk);
    if (aborted(epoch)) return;
    surplus_started = cycle;
    phase = 2;
    job.colorless_done <= 1'b0;
    waited = 0;
    while (phase != 3) begin
      @(posedge clk);
      if (aborted(epoch)) return;
      if (++waited > WAIT_LIMIT) fail($sformatf("port %0d frame %0d: passes_done never came (%0d of %0d requests)",
                                                port, job_frame, request_index, plan.requests.size()));
    end
    cycles_taken = int'(surplus_cycles);

    // Seal
    wait_edges($urandom_range(4, 1));
    if (aborted(epoch)) return;
    job.active <= 1'b0;
    @(posedge clk);
    if (aborted(epoch)) return;
    phase = 0;
    jobs_run++;
    next_frame++;
  endtask

  // JOB CONTENTS
  function automatic visit_t make_visit(int unsigned local_index, service_e service, bit contender, int unsigned demand,
                                        int unsigned weight, int unsigned onu, int unsigned profile, bit reporting,
                                        int unsigned si_min, int unsigned left);
    visit_t entry;
    logic [319:0] wide;
    wide = {word_noise(), noise()};
    entry.word = wide[ALLOC_WORD_W-1:0];
    entry.granted = ($random(word_seed) & 3) == 0 ? '0 : BYTES_W'($random(word_seed) & 2047);
    entry.local_index = LOCAL_W'(local_index);
    entry.service = service;
    entry.reporting = reporting;
    entry.contender = contender;
    entry.demand = contender ? BYTES_W'(demand) : '0;
    entry.weight = WEIGHT_W'(weight);
    entry.onu_id = ONU_W'(onu);
    entry.profile = PROFILE_W'(profile);
    entry.si_min = SI_W'(si_min);
    entry.word.request_word.request = REPORT_W'(left);
    return entry;
  endfunction

  // Shapes of a random job
  typedef struct {
    int unsigned count;  // visits
    int unsigned per_onu;  // Alloc-IDs per ONU, at most
    int unsigned contender_percent;
    int unsigned be_percent;  // of the contenders
    int unsigned weight_mode;  // 0 equal, 1 random, 2 powers of two, 3 one or two
    int unsigned demand_mode;  // 0 equal, 1 near the minimum grant, 2 wide, 3 large
    int unsigned load_percent;  // capacity left after earlier grants, against the total demand
    int unsigned report_percent;
    int unsigned si_min_percent;  // contenders with SImin above 1
  } shape_t;

  function automatic shape_t random_shape();
    shape_t shape;
    shape.count = ($urandom_range(4) == 0) ? $urandom_range(ALLOCS_PER_PORT, 300) : $urandom_range(120, 1);
    if ($urandom_range(19) == 0) shape.count = 0;
    shape.per_onu = ($urandom_range(2) == 0) ? 1 : $urandom_range(16, 2);
    shape.contender_percent = $urandom_range(100, 40);
    shape.be_percent = ($urandom_range(3) == 0) ? (($urandom_range(1) == 0) ? 0 : 100) : $urandom_range(90, 10);
    shape.weight_mode = $urandom_range(3);
    shape.demand_mode = $urandom_range(3);
    case ($urandom_range(5))
      0: shape.load_percent = $urandom_range(30, 5);
      1: shape.load_percent = $urandom_range(95, 60);
      2: shape.load_percent = $urandom_range(105, 95);
      3: shape.load_percent = $urandom_range(200, 110);
      default: shape.load_percent = $urandom_range(100, 20);
    endcase
    shape.report_percent = $urandom_range(100);
    shape.si_min_percent = $urandom_range(100);
    return shape;
  endfunction

  // Builds the visits of one job and its earlier grants, and sets the port capacity for the wanted load.
  task automatic build_job(int unsigned port, shape_t shape, output visit_t visits[$], output sur_request_t fixed_grants[$],
                           output sur_request_t colorless_grants[$]);
    int unsigned locals[$];
    int unsigned onus[$];
    int unsigned onu_of[ALLOCS_PER_PORT];
    int unsigned profile_of[ALLOCS_PER_PORT];
    int unsigned granule;
    int unsigned min_grant;
    int unsigned equal_weight;
    int unsigned equal_demand;
    longint unsigned demand_sum;
    int unsigned earlier_bytes;
    logic [159:0] bits_now;
    port_cfg_t value;

    case ($urandom_range(9))
      0: min_grant = 0;
      1: min_grant = $urandom_range(4, 1);
      default: min_grant = $urandom_range(96, 8);
    endcase
    value = make_cfg(MAX_CAPACITY, min_grant,
                     $urandom_range(MAX_GRANULE_LOG), $urandom_range(15), $urandom_range(320), $urandom_range(320),
                     $urandom_range(160), ($urandom_range(4) == 0) ? $urandom_range(4095) : $urandom_range(64));
    granule = 1 << value.granule_log;

    // Alloc-IDs over ONUs, in ascending local index as the demand scan visits them
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) locals.push_back(a);
    for (int unsigned o = 0; o < NUM_ONUS; o++) onus.push_back(o);
    locals.shuffle();
    onus.shuffle();
    while (locals.size() > shape.count) void'(locals.pop_back());
    locals.sort();
    begin
      int unsigned onu;
      int unsigned profile;
      int unsigned left_on_onu;
      left_on_onu = 0;
      foreach (locals[i]) begin
        int unsigned pick;
        if (left_on_onu == 0 || $urandom_range(3) == 0) begin
          onu = onus.pop_front();
          profile = $urandom_range(NUM_PROFILES - 1);
          left_on_onu = $urandom_range(shape.per_onu, 1);
        end
        left_on_onu--;
        pick = locals[$urandom_range(i)];
        // Some Alloc-IDs join an ONU seen earlier, so one ONU spreads over the contender list
        if (i > 0 && $urandom_range(5) == 0) begin
          onu_of[locals[i]] = onu_of[pick];
          profile_of[locals[i]] = ($urandom_range(4) == 0) ? $urandom_range(NUM_PROFILES - 1) : profile_of[pick];
        end else begin
          onu_of[locals[i]] = onu;
          profile_of[locals[i]] = ($urandom_range(9) == 0) ? $urandom_range(NUM_PROFILES - 1) : profile;
        end
      end
    end

    equal_weight = $urandom_range(255, 1);
    equal_demand = (($urandom_range(2000, min_grant) + granule - 1) / granule) * granule;
    demand_sum = 0;
    visits.delete();
    foreach (locals[i]) begin
      int unsigned a;
      service_e service;
      bit contender;
      int unsigned demand;
      int unsigned weight;
      int unsigned left;
      int unsigned lowest;
      a = locals[i];
      contender = $urandom_range(99) < shape.contender_percent;
      if (contender) service = ($urandom_range(99) < shape.be_percent) ? SVC_BEST_EFFORT : SVC_NON_ASSURED;
      else service = service_e'($urandom_range(3));
      case (shape.weight_mode)
        0: weight = equal_weight;
        1: weight = $urandom_range(255, 1);
        2: weight = 1 << $urandom_range(7);
        default: weight = $urandom_range(2, 1);
      endcase
      lowest = ((min_grant + granule - 1) / granule) * granule;
      if (lowest == 0) lowest = granule;
      case (shape.demand_mode)
        0: demand = equal_demand;
        1: demand = lowest + granule * $urandom_range(3);
        2: demand = $urandom_range(6_000, lowest);
        default: demand = $urandom_range((1 << BYTES_W) - 1, 20_000);
      endcase
      demand = (demand / granule) * granule;
      if (demand < lowest) demand = lowest;
      left = demand + (($urandom_range(2) == 0) ? 0 : $urandom_range(100_000));
      if (!contender) begin
        left = ($urandom_range(2) == 0) ? 0 : $urandom_range(3 * min_grant);
        if ($urandom_range(9) == 0) left = (1 << REPORT_W) - 1;
      end
      if (contender) demand_sum += demand;
      visits.push_back(make_visit(a, service, contender, demand, weight, onu_of[a], profile_of[a],
                                  $urandom_range(99) < shape.report_percent,
                                  ($urandom_range(99) < shape.si_min_percent) ? $urandom_range(WHEEL_SLOTS, 2) : 1,
                                  left));
    end

    // Earlier grants: guaranteed bytes and polls of some visited Alloc-IDs, fixed Alloc-IDs elsewhere
    fixed_grants.delete();
    colorless_grants.delete();
    earlier_bytes = 0;
    foreach (visits[i]) begin
      sur_request_t item;
      if ($urandom_range(3) != 0) continue;
      item.local_index = visits[i].local_index;
      item.onu = visits[i].onu_id;
      item.profile = visits[i].profile;
      item.bytes = ($urandom_range(2) == 0) ? 0 : (($urandom_range(400, min_grant) + granule - 1) / granule) * granule;
      item.report = visits[i].reporting;
      fixed_grants.push_back(item);
      earlier_bytes += item.bytes + 100;
    end
    for (int unsigned k = 0; k < $urandom_range(20); k++) begin
      sur_request_t item;
      item.local_index = $urandom_range(ALLOCS_PER_PORT - 1);
      if (visits.size() > 0 && $urandom_range(1) == 0) begin
        visit_t entry;
        entry = visits[$urandom_range(visits.size() - 1)];
        item.local_index = entry.local_index;
        item.onu = entry.onu_id;
        item.profile = entry.profile;
      end else begin
        item.onu = $urandom_range(NUM_ONUS - 1);
        item.profile = $urandom_range(NUM_PROFILES - 1);
      end
      item.bytes = (($urandom_range(1500, min_grant) + granule - 1) / granule) * granule;
      item.report = $urandom_range(1);
      if (k % 2 == 0) fixed_grants.push_back(item);
      else colorless_grants.push_back(item);
      earlier_bytes += item.bytes + 100;
    end

    // Quiet windows, which also take records, so a full list of Alloc-IDs can run out of them
    windows.delete();
    if ($urandom_range(9) == 0) begin
      repeat ($urandom_range(2, 1)) windows.push_back($urandom_range(3_000, 100));
      foreach (windows[i]) earlier_bytes += windows[i];
    end

    // Capacity for the wanted load on what the earlier grants leave
    begin
      longint unsigned wanted;
      wanted = longint'(earlier_bytes) + demand_sum * shape.load_percent / 100 + longint'(visits.size()) * 20;
      if (wanted > MAX_CAPACITY) wanted = MAX_CAPACITY;
      value.capacity = BYTES_W'(wanted);
    end
    port_cfg[port] = value;

    // Context and request images and bitmaps as the demand pass leaves them
    for (int unsigned m = 0; m < NUM_MAPS; m++)
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
        maps[port][m][a] = (m == MAP_DUE_CARRY || m == MAP_DUE_FIXED) ? 1'b0 : 1'($urandom);
    foreach (visits[i]) begin
      int unsigned a;
      context_t word;
      a = visits[i].local_index;
      maps[port][MAP_DUE_OTHER][a] = 1'b0;
      if (visits[i].contender)
        maps[port][(visits[i].service == SVC_NON_ASSURED) ? MAP_ELIGIBLE_NA : MAP_ELIGIBLE_BE][a] = 1'b1;
      bits_now = noise();
      word = bits_now[CONTEXT_W-1:0];
      word.active = 1'b1;
      word.service = visits[i].service;
      word.reporting = visits[i].reporting;
      word.onu_id = visits[i].onu_id;
      word.profile = visits[i].profile;
      word.weight = visits[i].weight;
      word.si_min = visits[i].si_min;
      contexts[port][a] = word;
      visits[i].word.context_word = word;
      words[port][a] = visits[i].word;
      words[port][a].request_word.request = visits[i].word.request_word.request + REPORT_W'($urandom_range(500));
    end
  endtask

  // HAND-WORKED JOBS
  function automatic sur_request_t made(int unsigned local_index, int unsigned onu, int unsigned profile,
                                         int unsigned bytes, bit report);
    sur_request_t item;
    item.local_index = local_index;
    item.onu = onu;
    item.profile = profile;
    item.bytes = bytes;
    item.report = report;
    return item;
  endfunction

  // Checks the model against requests and grants worked by hand, then runs the job on the design.
  task automatic hand_job(string what, int unsigned port, visit_t visits[$], sur_request_t fixed_grants[$],
                          sur_request_t hand[$], int unsigned hand_received[int unsigned]);
    sgn_sur_plan check;
    sgn_grant_model scratch;
    sgn_sur_model twin;
    int unsigned cycles_taken;
    int unsigned granted;
    twin = new();
    twin.pointer = model.pointer;
    scratch = new();
    scratch.start(port, port_cfg[port]);
    foreach (fixed_grants[i])
      void'(scratch.request(make_request(fixed_grants[i].local_index, fixed_grants[i].onu, fixed_grants[i].profile,
                                         fixed_grants[i].bytes, fixed_grants[i].report, 1), granted));
    check = twin.run(scratch, port, visits);
    if (check.requests.size() != hand.size())
      fail($sformatf("%s: model makes %0d requests, %0d worked by hand", what, check.requests.size(), hand.size()));
    foreach (hand[i])
      if (check.requests[i] != hand[i])
        fail($sformatf("%s: model request %0d is %s, by hand %s", what, i,
                       request_text(check.requests[i].local_index, check.requests[i].onu, check.requests[i].profile,
                                    check.requests[i].bytes, check.requests[i].report, 0),
                       request_text(hand[i].local_index, hand[i].onu, hand[i].profile, hand[i].bytes, hand[i].report,
                                    0)));
    foreach (hand_received[a])
      if (check.received[a] != hand_received[a])
        fail($sformatf("%s: model gives alloc %0d %0d bytes, by hand %0d", what, a, check.received[a],
                       hand_received[a]));

    foreach (visits[i]) begin
      maps[port][MAP_DUE_OTHER][visits[i].local_index] = 1'b0;
      words[port][visits[i].local_index] = visits[i].word;
    end
    run_job(port, visits, fixed_grants, '{}, 0, cycles_taken);
  endtask

  task automatic phase_hand();
    visit_t visits[$];
    int unsigned expected[int unsigned];

    // Overloaded non-assured tier, weights 1:2:1 over three ONUs of overhead 100. The total at ceiling C
    // is 4C + 300, so C = 175 fills 1,000 bytes exactly, nothing is left over and best effort gets nothing.
    port_cfg[0] = make_cfg(1000, 16, 0, 4, 100, 40, 0, 0);
    visits = '{
        make_visit(3, SVC_NON_ASSURED, 1, 500, 1, 30, 0, 0, 1, 900),
        make_visit(9, SVC_NON_ASSURED, 1, 500, 2, 31, 0, 0, 4, 500),
        make_visit(12, SVC_BEST_EFFORT, 1, 200, 1, 32, 0, 0, 1, 200),
        make_visit(20, SVC_NON_ASSURED, 1, 500, 1, 33, 0, 0, 1, 600),
        make_visit(21, SVC_ASSURED, 0, 0, 1, 33, 0, 1, 1, 70)
    };
    expected.delete();
    expected[3] = 175;
    expected[9] = 350;
    expected[12] = 0;
    expected[20] = 175;
    hand_job("overloaded non-assured tier", 0, visits, '{},
             '{made(3, 30, 0, 175, 0), made(9, 31, 0, 350, 0), made(20, 33, 0, 175, 0), made(3, 30, 0, 325, 0),
               made(9, 31, 0, 150, 0), made(20, 33, 0, 325, 0)},
             expected);

    // Two best-effort contenders share ONU 7, which a guaranteed grant already opened, and a third pays
    // the overhead of profile 1 (40) and a report field (4). Underload: every share is its demand, then the
    // leftover pass finds nothing to add. Capacity 2,000, 300 used before, demands 400, 600, 320.
    port_cfg[1] = make_cfg(2000, 16, 2, 4, 100, 40, 0, 0);
    visits = '{
        make_visit(5, SVC_BEST_EFFORT, 1, 400, 3, 7, 0, 1, 1, 400),
        make_visit(6, SVC_BEST_EFFORT, 1, 600, 1, 7, 0, 0, 8, 1000),
        make_visit(40, SVC_BEST_EFFORT, 1, 320, 5, 8, 1, 1, 1, 320)
    };
    expected.delete();
    expected[5] = 400;
    expected[6] = 600;
    expected[40] = 320;
    hand_job("underloaded best-effort tier", 1, visits, '{made(5, 7, 0, 196, 1)},
             '{made(5, 7, 0, 400, 1), made(6, 7, 0, 600, 0), made(40, 8, 1, 320, 1)}, expected);

    // Equal weights and demands with rounding left over: 1,000 bytes after a poll opened the ONU, five
    // contenders, granule 16, minimum grant 16. C = 207 gives 5 x 192 = 960, C = 208 would need 1,040. The
    // 40 bytes left go to the first contender from pointer 0 as 32 bytes, and the pointer moves to 2.
    port_cfg[2] = make_cfg(1008, 16, 4, 0, 8, 8, 8, 8);
    visits = '{
        make_visit(1, SVC_BEST_EFFORT, 1, 400, 1, 2, 0, 0, 1, 400),
        make_visit(2, SVC_BEST_EFFORT, 1, 400, 1, 2, 0, 0, 1, 400),
        make_visit(3, SVC_BEST_EFFORT, 1, 400, 1, 2, 0, 0, 1, 400),
        make_visit(4, SVC_BEST_EFFORT, 1, 400, 1, 2, 0, 0, 1, 400),
        make_visit(5, SVC_BEST_EFFORT, 1, 400, 1, 2, 0, 0, 1, 400)
    };
    expected.delete();
    expected[1] = 224;
    expected[2] = 192;
    hand_job("rounding left over", 2, visits, '{made(9, 2, 0, 0, 0)},
             '{made(1, 2, 0, 192, 0), made(2, 2, 0, 192, 0), made(3, 2, 0, 192, 0), made(4, 2, 0, 192, 0),
               made(5, 2, 0, 192, 0), made(1, 2, 0, 208, 0), made(2, 2, 0, 208, 0), made(3, 2, 0, 208, 0),
               made(4, 2, 0, 208, 0), made(5, 2, 0, 208, 0)},
             expected);
    if (model.pointer[2][1] != 2) fail($sformatf("rounding left over: best-effort pointer %0d, expected 2",
                                                 model.pointer[2][1]));

    // The first contender of a new ONU drops its share and another contender opens the burst. Capacity
    // 400, overhead 100, minimum grant 64, and a poll already opened ONU 51 for 100 bytes. Alloc-IDs 4
    // (weight 1) and 8 (weight 10) share the new ONU 50, and 15 (weight 10) is on ONU 51. The overhead
    // of ONU 50 stays in the total although the share of 4 drops, so the total is 100 + 20C below
    // C = 64 and C = 10 fills the 300 bytes left. The leftover pass finds no room.
    port_cfg[3] = make_cfg(400, 64, 0, 0, 100, 100, 100, 100);
    visits = '{
        make_visit(4, SVC_NON_ASSURED, 1, 300, 1, 50, 0, 0, 1, 300),
        make_visit(8, SVC_NON_ASSURED, 1, 300, 10, 50, 0, 0, 1, 300),
        make_visit(15, SVC_NON_ASSURED, 1, 300, 10, 51, 0, 0, 1, 300)
    };
    expected.delete();
    expected[4] = 0;
    expected[8] = 100;
    expected[15] = 100;
    hand_job("opener dropped below the minimum grant", 3, visits, '{made(30, 51, 0, 0, 0)},
             '{made(8, 50, 0, 100, 0), made(15, 51, 0, 100, 0), made(4, 50, 0, 300, 0), made(8, 50, 0, 200, 0),
               made(15, 51, 0, 200, 0)},
             expected);
  endtask

  task automatic phase_random(int unsigned jobs);
    for (int unsigned j = 0; j < jobs; j++) begin
      visit_t visits[$];
      sur_request_t fixed_grants[$];
      sur_request_t colorless_grants[$];
      int unsigned port;
      int unsigned cycles_taken;
      if (j % 16 == 0) begin
        alloc_ready_percent = $urandom_range(100, 30);
        alloc_latency_max = $urandom_range(4, 1);
        ctx_ready_percent = $urandom_range(100, 30);
        insert_ready_percent = $urandom_range(100, 20);
        ledger_lag = $urandom_range(1);
      end
      port = $urandom_range(NUM_PORTS - 1);
      build_job(port, random_shape(), visits, fixed_grants, colorless_grants);
      run_job(port, visits, fixed_grants, colorless_grants, $urandom_range(30), cycles_taken);
    end
  endtask

  // Repeated jobs of one port: equal weights and demands, overloaded, so only the leftover pass and its
  // pointer decide who gets the rounding.
  task automatic phase_ties(int unsigned jobs);
    visit_t visits[$];
    int unsigned cycles_taken;
    longint unsigned total[ALLOCS_PER_PORT];
    longint unsigned fewest;
    longint unsigned most;
    alloc_ready_percent = 100;
    alloc_latency_max = 2;
    port_cfg[5] = make_cfg(10_000, 32, 3, 0, 50, 50, 50, 50);
    for (int unsigned i = 0; i < 37; i++)
      visits.push_back(make_visit(i * 13 % ALLOCS_PER_PORT, SVC_BEST_EFFORT, 1, 4_000, 7, 100 + i % 5, 0, 0, 1,
                                  50_000));
    visits.sort() with (item.local_index);
    foreach (total[a]) total[a] = 0;
    for (int unsigned j = 0; j < jobs; j++) begin
      foreach (visits[i]) words[5][visits[i].local_index] = visits[i].word;
      run_job(5, visits, '{}, '{}, 0, cycles_taken);
      foreach (visits[i]) total[visits[i].local_index] += plan.received[visits[i].local_index];
    end
    fewest = '1;
    most = 0;
    foreach (visits[i]) begin
      if (total[visits[i].local_index] < fewest) fewest = total[visits[i].local_index];
      if (total[visits[i].local_index] > most) most = total[visits[i].local_index];
    end
    $display("tb_sur: %0d tied contenders over %0d jobs received %0d to %0d bytes", visits.size(), jobs, fewest, most);
  endtask

  // 512 visits, every one a contender, ledger answering at full rate. Times colorless_done to passes_done.
  task automatic phase_timing();
    string names[3] = '{"best effort overloaded", "non-assured overloaded", "both tiers, best effort overloaded"};
    alloc_ready_percent = 100;
    alloc_latency_max = 1;
    ctx_ready_percent = 100;
    insert_ready_percent = 100;
    most_cycles = 0;
    for (int unsigned kind = 0; kind < 3; kind++) begin
      shape_t shape;
      visit_t visits[$];
      sur_request_t fixed_grants[$];
      sur_request_t colorless_grants[$];
      int unsigned cycles_taken;
      shape = random_shape();
      shape.count = ALLOCS_PER_PORT;
      shape.contender_percent = 100;
      shape.per_onu = 4;
      shape.weight_mode = (kind == 2) ? 3 : 1;
      shape.demand_mode = (kind == 2) ? 1 : 2;
      shape.be_percent = (kind == 0) ? 100 : (kind == 1) ? 0 : 50;
      shape.load_percent = 60;
      shape.si_min_percent = 50;
      build_job(3, shape, visits, fixed_grants, colorless_grants);
      if (kind == 2) begin
        // Room for every non-assured demand with its costs and 60% of the best-effort demands with theirs
        longint unsigned room;
        fixed_grants.delete();
        colorless_grants.delete();
        port_cfg[3].report_bytes = 4;
        for (int unsigned i = 0; i < NUM_PROFILES; i++) port_cfg[3].overhead[i] = 64;
        room = 0;
        foreach (visits[i]) begin
          if (visits[i].service == SVC_NON_ASSURED) room += visits[i].demand + 68;
          else room += (visits[i].demand + 68) * 6 / 10;
        end
        port_cfg[3].capacity = BYTES_W'((room > MAX_CAPACITY) ? MAX_CAPACITY : room);
      end
      run_job(3, visits, fixed_grants, colorless_grants, 0, cycles_taken);
      $display("tb_sur: %0d contenders, %s: %0d cycles from colorless_done to passes_done, %0d requests, budget %0d",
               visits.size(), names[kind], cycles_taken, plan.requests.size(), SURPLUS_BUDGET);
      $display("tb_sur: %0d contenders, %s: write-back %0d cycles from grants_done to passes_done", visits.size(),
               names[kind], write_cycles);
      if (cycles_taken > most_cycles) most_cycles = cycles_taken;
    end
    if (most_cycles > SURPLUS_BUDGET)
      fail($sformatf("surplus phase of 512 contenders took %0d cycles, budget %0d", most_cycles, SURPLUS_BUDGET));
  endtask

  // 512 contenders behind two quiet windows: the list runs out of records before the last contenders.
  task automatic phase_records();
    shape_t shape;
    visit_t visits[$];
    sur_request_t fixed_grants[$];
    sur_request_t colorless_grants[$];
    int unsigned cycles_taken;
    shape = random_shape();
    shape.count = ALLOCS_PER_PORT;
    shape.contender_percent = 100;
    shape.demand_mode = 1;
    shape.load_percent = 150;
    build_job(6, shape, visits, fixed_grants, colorless_grants);
    fixed_grants.delete();
    colorless_grants.delete();
    for (int unsigned i = 0; i < NUM_PROFILES; i++) port_cfg[6].overhead[i] = 16;
    port_cfg[6].capacity = MAX_CAPACITY;
    windows = '{200, 300};
    run_job(6, visits, fixed_grants, colorless_grants, 0, cycles_taken);
    if (live.full_refusals == 0) fail("no request met a full list");
    $display("tb_sur: %0d requests refused for want of a record after two windows", live.full_refusals);
  endtask

  // Reset in the hand-over, in the middle of the surplus phase and in its write-back, then a job in the first
  // cycle after reset. Pointers start again from 0.
  task automatic phase_reset();
    for (int unsigned round = 0; round < 6; round++) begin
      visit_t visits[$];
      sur_request_t fixed_grants[$];
      sur_request_t colorless_grants[$];
      shape_t shape;
      int unsigned cycles_taken;
      shape = random_shape();
      shape.count = $urandom_range(200, 60);
      shape.contender_percent = 100;
      alloc_ready_percent = 70;
      alloc_latency_max = 3;
      build_job(round % NUM_PORTS, shape, visits, fixed_grants, colorless_grants);
      fork
        run_job(round % NUM_PORTS, visits, fixed_grants, colorless_grants, 10, cycles_taken);
        begin
          case (round % 3)
            0: wait_edges($urandom_range(60, 2));
            1: begin
              while (phase != 2) @(posedge clk);
              wait_edges($urandom_range(40, 1));
            end
            default: begin
              while (phase != 2 || write_index == 0) @(posedge clk);
              wait_edges($urandom_range(10));
            end
          endcase
          reset_design($urandom_range(4, 1));
        end
      join
      build_job(round % NUM_PORTS, shape, visits, fixed_grants, colorless_grants);
      run_job(round % NUM_PORTS, visits, fixed_grants, colorless_grants, 0, cycles_taken);
    end
  endtask

  // MAIN
  initial begin
    seed = seed_random();
    word_seed = int'(seed) ^ 32'h5A5A_0F0F;
    reset_epoch = 0;
    next_frame = FRAME_W'($urandom);
    model = new();
    model.clear();
    jobs_run = 0;
    requests_checked = 0;
    writes_checked = 0;
    inserts_checked = 0;
    bit_ops = 0;
    grants_checked = 0;
    grants_seen = 0;
    overload_jobs = '{0, 0};
    leftover_bytes = 0;
    leftover_jobs = 0;
    phase = 0;
    alloc_ready_percent = 100;
    alloc_latency_max = 1;
    ctx_ready_percent = 100;
    insert_ready_percent = 100;
    ledger_lag = 0;
    lagging = 0;
    foreach (port_cfg[port]) port_cfg[port] = make_cfg(MAX_CAPACITY, 16, 0, 4, 0, 0, 0, 0);
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      for (int unsigned m = 0; m < NUM_MAPS; m++)
        for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) maps[p][m][a] = 1'b0;

    // Reset from random state
    rst_n = 1'b0;
    idle_job();
    idle_visit();
    ledger.used <= '0;
    ledger.records <= '0;
    ledger.onu_present <= '0;
    ledger.alloc_flagged <= '0;
    alloc.req_ready <= 1'b0;
    alloc.rsp_valid <= 1'b0;
    ctx.req_ready <= 1'b0;
    ctx.rsp_valid <= 1'b0;
    insert.ready <= 1'b0;
    wait_edges(5);
    rst_n <= 1'b1;
    @(posedge clk);

    phase_hand();
    phase_timing();
    phase_ties(40);
    phase_records();
    phase_random(300);
    phase_reset();

    if (overload_jobs[0] == 0 || overload_jobs[1] == 0)
      fail($sformatf("overload seen in %0d non-assured and %0d best-effort tiers", overload_jobs[0], overload_jobs[1]));
    if (leftover_jobs == 0) fail("no job gave bytes in the leftover pass");
    $display("tb_sur: %0d jobs, %0d requests, %0d write-backs, %0d SImin inserts, %0d bitmap operations checked",
             jobs_run, requests_checked, writes_checked, inserts_checked, bit_ops);
    $display("tb_sur: grants_done checked in %0d jobs, once each, after the last answer", grants_checked);
    $display("tb_sur: overload in %0d non-assured and %0d best-effort tiers, %0d leftover bytes in %0d jobs",
             overload_jobs[0], overload_jobs[1], leftover_bytes, leftover_jobs);
    $display("tb_sur: surplus phase of 512 contenders at most %0d cycles, budget %0d", most_cycles, SURPLUS_BUDGET);
    $display("TEST PASSED: tb_sur");
    $finish;
  end

endmodule
