// Loop indices, cycle counts and byte sums are plain ints whose upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
module tb_pred;
  import sgn_pkg::*;
  import sgn_unit_pkg::fail;
  import sgn_unit_pkg::seed_random;

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned WAIT_LIMIT = 20_000;
  localparam int unsigned LEDGER_LATENCY = 3;
  localparam int unsigned ELAPSED_MAX = 15;

  typedef struct {
    int unsigned local_index;
    int unsigned onu;
    int unsigned profile;
    int unsigned bytes;
  } grant_t;

  // DESIGN
  logic clk;
  logic rst_n;

  sgn_cfg_if cfg ();
  sgn_job_if job ();
  sgn_note_if note ();
  sgn_ctx_if ctx ();
  sgn_alloc_if alloc ();
  sgn_colorless_if updates ();

  sgn_pred u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.user),
      .job  (job.colorless),
      .note (note.sink),
      .ctx      (ctx.client),
      .alloc    (alloc.client),
      .colorless(updates.colorless)
  );

  port_cfg_t port_cfg[NUM_PORTS];
  assign cfg.port_cfg = port_cfg;
  assign cfg.init_done = 1'b1;
  assign cfg.sn_restart = '0;
  assign cfg.ranging_restart = '0;

  /* verilator lint_off PINCONNECTEMPTY */  // the cycle count is not used here
  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TABLES OF THE RUNNING JOB
  context_t contexts[ALLOCS_PER_PORT];
  request_t requests[ALLOCS_PER_PORT];
  int unsigned job_port;
  bit [FRAME_W-1:0] job_frame;

  // EXPECTATIONS
  int unsigned reads_due[$];  // companions in note order
  grant_t grants_due[$];
  longint edge_count;
  longint answer_edge[$];
  int unsigned answer_local[$];
  int unsigned ledger_due[LEDGER_LATENCY];
  int unsigned asked_local[$];  // Alloc-IDs of the requests waiting for their answers
  int unsigned tally_local[$];  // word updates due, in answer order
  int unsigned tally_bytes[$];
  bit updated[ALLOCS_PER_PORT];  // words a colorless grant updated in this job
  bit in_pass;

  int unsigned seed;
  int unsigned reset_epoch;
  int unsigned ctx_ready_percent;
  int unsigned alloc_ready_percent;
  int unsigned note_gap_percent;

  // Results
  longint jobs_run;
  longint notes_sent;
  longint reads_seen;
  longint grants_seen;
  longint tallies_seen;
  int unsigned pass_of_512;
  int unsigned updates_of_512;

  // MODEL
  // The colorless grant of one note, or none, as the specification sizes it.
  function automatic bit colorless(note_t item, int unsigned granule_log, output grant_t grant);
    context_t companion;
    int unsigned elapsed;
    longint product;
    longint smaller;
    companion = contexts[item.companion];
    grant = '{default: 0};
    if (!companion.active || companion.onu_id != item.onu_id) return 0;
    elapsed = int'(16'(job_frame - item.last_report_frame));
    if (elapsed == 0) elapsed = 1;
    if (elapsed > ELAPSED_MAX) elapsed = ELAPSED_MAX;
    product = longint'(requests[item.companion].rate) * longint'(elapsed);
    smaller = (product < longint'(item.pred_cap)) ? product : longint'(item.pred_cap);
    grant.bytes = int'((smaller >> granule_log) << granule_log);
    grant.local_index = int'(item.companion);
    grant.onu = int'(companion.onu_id);
    grant.profile = int'(companion.profile);
    return grant.bytes != 0;
  endfunction

  // BACKPRESSURE
  always @(posedge clk) begin
    ctx.req_ready   <= rst_n && ($urandom_range(99) < ctx_ready_percent);
    alloc.req_ready <= rst_n && ($urandom_range(99) < alloc_ready_percent);
  end

  // CONTEXT AND LEDGER RESPONDERS
  // Each context read is answered exactly CTX_RSP_LATENCY edges after the edge that took it.
  initial
    forever begin
      @(posedge clk);
      edge_count++;
      check_edge();
    end

  task automatic check_edge();
    if (rst_n !== 1'b1) begin
      answer_edge.delete();
      answer_local.delete();
      asked_local.delete();
      tally_local.delete();
      tally_bytes.delete();
      ledger_due = '{default: 0};
      ctx.rsp_valid   <= 1'b0;
      alloc.rsp_valid <= 1'b0;
      if (ctx.req_valid !== 1'b0 || alloc.req_valid !== 1'b0) fail("request in reset");
      if (note.ready !== 1'b0) fail("note ready in reset");
      if (job.colorless_done !== 1'b0) fail("colorless_done in reset");
      return;
    end

    // Context reads and word updates
    if (ctx.req_valid === 1'b1 && !in_pass) fail("context access outside the colorless pass");
    if (ctx.req_valid === 1'b1 && ctx.req_ready === 1'b1 && ctx.req_op == CTX_MERGE) begin
      tally_t expected_tally;
      if (tally_local.size() == 0) fail($sformatf("word update of %0d not due", ctx.req_local));
      expected_tally = '0;
      expected_tally.granted = BYTES_W'(tally_bytes[0]);
      if (int'(ctx.req_port) != job_port || int'(ctx.req_local) != tally_local[0] ||
          ctx.req_mask != '0 || ctx.req_tally != expected_tally)
        fail($sformatf(
             "word update port %0d local %0d granted %0d, expected local %0d granted %0d of port %0d",
             ctx.req_port,
             ctx.req_local,
             ctx.req_tally.granted,
             tally_local[0],
             tally_bytes[0],
             job_port
             ));
      void'(tally_local.pop_front());
      void'(tally_bytes.pop_front());
      answer_edge.push_back(edge_count + longint'(CTX_RSP_LATENCY));
      answer_local.push_back(int'(ctx.req_local));
      tallies_seen++;
    end else if (ctx.req_valid === 1'b1 && ctx.req_ready === 1'b1) begin
      int unsigned expected;
      if (reads_due.size() == 0) fail($sformatf("context read of %0d not due", ctx.req_local));
      expected = reads_due.pop_front();
      if (ctx.req_op != CTX_READ || int'(ctx.req_port) != job_port || int'(ctx.req_local) != expected)
        fail($sformatf(
             "context read op %0d port %0d local %0d, expected the companion %0d of port %0d",
             ctx.req_op,
             ctx.req_port,
             ctx.req_local,
             expected,
             job_port
             ));
      answer_edge.push_back(edge_count + longint'(CTX_RSP_LATENCY));
      answer_local.push_back(expected);
      reads_seen++;
    end
    if (answer_edge.size() > 0 && answer_edge[0] == edge_count + 1) begin
      int unsigned local_index;
      alloc_word_t word;
      void'(answer_edge.pop_front());
      local_index = answer_local.pop_front();
      word = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      word.context_word = contexts[local_index];
      word.request_word = requests[local_index];
      ctx.rsp_valid <= 1'b1;
      ctx.rsp_word  <= word;
    end else begin
      ctx.rsp_valid <= !in_pass && $urandom_range(7) == 0;
      ctx.rsp_word  <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end

    // Ledger requests, answered after the ledger latency. Outside the pass both channels also
    // carry the responses of other passes.
    alloc.rsp_valid   <= ledger_due[LEDGER_LATENCY-1] != 0 || (!in_pass && $urandom_range(7) == 0);
    alloc.rsp_granted <= 1'($urandom);
    begin
      int unsigned bytes;
      bytes = ($urandom_range(3) == 0) ? 0 : $urandom_range((1 << BYTES_W) - 1);
      alloc.rsp_bytes <= BYTES_W'(bytes);
      if (ledger_due[LEDGER_LATENCY-1] != 0) begin
        int unsigned local_index;
        local_index = asked_local.pop_front();
        if (bytes != 0) begin
          tally_local.push_back(local_index);
          tally_bytes.push_back(bytes);
          updated[local_index] = 1'b1;
        end
      end
    end
    for (int stage = LEDGER_LATENCY - 1; stage > 0; stage--)
      ledger_due[stage] = ledger_due[stage-1];
    ledger_due[0] = 0;
    if (alloc.req_valid === 1'b1 && !in_pass) fail("ledger request outside the colorless pass");
    if (alloc.req_valid === 1'b1 && alloc.req_ready === 1'b1) begin
      grant_t expected;
      if (grants_due.size() == 0)
        fail($sformatf("grant of %0d bytes to %0d not due", alloc.bytes, alloc.local_index));
      expected = grants_due.pop_front();
      if (alloc.kind != REC_DATA || alloc.report !== 1'b0 || alloc.whole !== 1'b0 ||
          int'(alloc.local_index) != expected.local_index || int'(alloc.onu_id) != expected.onu ||
          int'(alloc.profile) != expected.profile || int'(alloc.bytes) != expected.bytes)
        fail($sformatf(
             "grant kind %0d local %0d onu %0d profile %0d bytes %0d report %b whole %b, expected local %0d onu %0d profile %0d bytes %0d",
             alloc.kind,
             alloc.local_index,
             alloc.onu_id,
             alloc.profile,
             alloc.bytes,
             alloc.report,
             alloc.whole,
             expected.local_index,
             expected.onu,
             expected.profile,
             expected.bytes
             ));
      ledger_due[0] = 1;
      asked_local.push_back(int'(alloc.local_index));
      grants_seen++;
    end
  endtask

  // DRIVERS
  task automatic idle_job();
    job.start <= 1'b0;
    job.active <= 1'b0;
    job.demand_done <= 1'b0;
    job.port <= PORT_W'($urandom);
    job.list_frame <= FRAME_W'($urandom);
    note.valid <= 1'b0;
    note.entry <= note_t'({$urandom, $urandom});
  endtask

  task automatic wait_edges(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // One job: start, notes as the demand pass hands them over, then the colorless pass.
  task automatic run_job(int unsigned port, bit [FRAME_W-1:0] frame, note_t notes[$],
                         output int unsigned pass_cycles);
    int unsigned epoch;
    int unsigned waited;
    int unsigned granule_log;
    epoch = reset_epoch;
    pass_cycles = 0;
    job_port = port;
    job_frame = frame;
    granule_log = int'(port_cfg[port].granule_log);
    job.start <= 1'b1;
    job.active <= 1'b1;
    job.port <= PORT_W'(port);
    job.list_frame <= frame;
    @(posedge clk);
    job.start <= 1'b0;
    if (epoch != reset_epoch) return;

    // Notes
    reads_due.delete();
    grants_due.delete();
    foreach (updated[a]) updated[a] = 1'b0;
    foreach (notes[i]) begin
      grant_t grant;
      while ($urandom_range(
          99
      ) < note_gap_percent) begin
        note.valid <= 1'b0;
        @(posedge clk);
        if (epoch != reset_epoch) return;
      end
      note.valid <= 1'b1;
      note.entry <= notes[i];
      waited = 0;
      do begin
        @(posedge clk);
        if (epoch != reset_epoch) return;
        if (++waited > WAIT_LIMIT) fail("note never taken");
      end while (note.ready !== 1'b1);
      notes_sent++;
      if (port_cfg[port].loop_delay == '0) continue;
      reads_due.push_back(int'(notes[i].companion));
      if (colorless(notes[i], granule_log, grant)) grants_due.push_back(grant);
    end
    note.valid <= 1'b0;
    note.entry <= note_t'({$urandom, $urandom});
    wait_edges($urandom_range(3));
    if (epoch != reset_epoch) return;

    // Colorless pass
    in_pass = 1;
    job.demand_done <= 1'b1;
    @(posedge clk);
    job.demand_done <= 1'b0;
    waited = 0;
    while (job.colorless_done !== 1'b1) begin
      @(posedge clk);
      if (epoch != reset_epoch) return;
      pass_cycles++;
      if (++waited > WAIT_LIMIT) fail($sformatf("port %0d: colorless_done never came", port));
    end
    if (reads_due.size() != 0 || grants_due.size() != 0)
      fail($sformatf(
           "port %0d: %0d reads and %0d grants missing at colorless_done",
           port,
           reads_due.size(),
           grants_due.size()
           ));
    if (ledger_due.sum() != 0 || alloc.rsp_valid === 1'b1)
      fail("colorless_done before every ledger answer");
    if (tally_local.size() != 0)
      fail($sformatf("port %0d: %0d word updates missing at colorless_done", port, tally_local.size()));

    // The updated words are looked up by the surplus write-back after the pass. Each answer comes
    // at the edge after its query.
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      updates.query_local = LOCAL_W'(a);
      @(posedge clk);
      #(1ps);
      if (epoch != reset_epoch) return;
      if (a == 0 && job.colorless_done === 1'b1) fail("colorless_done longer than one cycle");
      if (updates.query_hit !== updated[a])
        fail($sformatf("port %0d alloc %0d: updated flag %b, expected %b", port, a, updates.query_hit,
                       updated[a]));
    end
    in_pass = 0;
    @(posedge clk);
    job.active <= 1'b0;
    jobs_run++;
    wait_edges($urandom_range(3));
  endtask

  task automatic reset_design(int unsigned cycles);
    rst_n <= 1'b0;
    reset_epoch++;
    idle_job();
    wait_edges(cycles);
    reads_due.delete();
    grants_due.delete();
    in_pass = 0;
    rst_n <= 1'b1;
  endtask

  // SETTINGS AND TABLES
  function automatic port_cfg_t make_cfg(int unsigned loop_delay, int unsigned granule_log);
    port_cfg_t value;
    value = port_cfg_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    value.loop_delay = LOOP_DELAY_W'(loop_delay);
    value.granule_log = GRANULE_LOG_W'(granule_log);
    return value;
  endfunction

  function automatic context_t make_context(bit active, int unsigned onu, int unsigned profile);
    context_t value;
    value = context_t'({$urandom, $urandom, $urandom, $urandom});
    value.active = active;
    value.onu_id = ONU_W'(onu);
    value.profile = PROFILE_W'(profile);
    return value;
  endfunction

  function automatic request_t make_request(int unsigned rate);
    request_t value;
    value = request_t'({$urandom, $urandom, $urandom});
    value.rate = BYTES_W'(rate);
    return value;
  endfunction

  function automatic note_t make_note(int unsigned local_index, int unsigned companion,
                                      int unsigned onu, int unsigned cap, int unsigned last_report);
    note_t value;
    value.local_index = LOCAL_W'(local_index);
    value.companion = LOCAL_W'(companion);
    value.onu_id = ONU_W'(onu);
    value.pred_cap = BYTES_W'(cap);
    value.last_report_frame = FRAME_W'(last_report);
    return value;
  endfunction

  // Random tables: most companions active on the noted ONU, rates of every size.
  task automatic random_tables(ref note_t notes[$], input int unsigned count,
                               input bit [FRAME_W-1:0] frame);
    int unsigned pool[$];
    notes.delete();
    for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) pool.push_back(i);
    pool.shuffle();
    for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) begin
      int unsigned rate;
      case ($urandom_range(
          5
      ))
        0: rate = 0;
        1: rate = (1 << BYTES_W) - 1;
        2: rate = $urandom_range(64);
        default: rate = $urandom_range(20_000);
      endcase
      contexts[i] = make_context($urandom_range(9) != 0, $urandom_range(40),
                                 $urandom_range(NUM_PROFILES - 1));
      requests[i] = make_request(rate);
    end
    for (int unsigned i = 0; i < count && i < ALLOCS_PER_PORT; i++) begin
      int unsigned companion;
      int unsigned onu;
      int unsigned cap;
      int unsigned age;
      companion = $urandom_range(ALLOCS_PER_PORT - 1);
      onu = ($urandom_range(9) < 7) ? int'(contexts[companion].onu_id) : $urandom_range(40);
      cap = ($urandom_range(4) == 0) ? (1 << BYTES_W) - 1 : $urandom_range(60_000);
      case ($urandom_range(
          5
      ))
        0: age = 0;
        1: age = $urandom_range(65_535);
        default: age = $urandom_range(17);
      endcase
      notes.push_back(make_note(pool[i], companion, onu, cap, int'(16'(frame - FRAME_W'(age)))));
    end
  endtask

  // PHASES
  // Hand-worked grants on port 3, list frame 100, granule 4 bytes.
  task automatic phase_hand();
    note_t notes[$];
    int unsigned pass_cycles;
    port_cfg[3] = make_cfg(2, 2);
    foreach (contexts[i]) contexts[i] = make_context(0, 0, 0);
    contexts[1] = make_context(1, 7, 2);
    contexts[2] = make_context(0, 7, 1);
    contexts[3] = make_context(1, 8, 3);
    requests[1] = make_request(1_000);
    requests[2] = make_request(500);
    requests[3] = make_request(3);
    notes = '{
        make_note(0, 1, 7, 2_500, 97),  // E 3, min(2,500, 3,000)
        make_note(0, 1, 7, 60_000, 100),  // E 0 counts as 1
        make_note(0, 2, 7, 60_000, 99),  // companion inactive
        make_note(0, 1, 8, 60_000, 99),  // companion on another ONU
        make_note(0, 3, 8, 60_000, 99),  // 3 bytes round down to nothing
        make_note(0, 1, 7, 60_000, 50),  // E 50 clamped to 15
        make_note(0, 3, 8, 60_000, 65_500)  // E 136 across the wrap, clamped to 15, 45 rounds to 44
    };
    grants_due.delete();
    run_job(3, 100, notes, pass_cycles);
    if (grants_seen != 4)
      fail($sformatf("hand-worked job made %0d grants, 4 expected", grants_seen));

    // Granule 16 and the wrap of the frame number
    port_cfg[4] = make_cfg(8, 4);
    requests[1] = make_request(77);
    notes = '{make_note(0, 1, 7, 60_000, 65_533), make_note(0, 1, 7, 100, 0)};
    run_job(4, 5, notes, pass_cycles);
    if (grants_seen != 6)
      fail($sformatf("wrap job made %0d grants in all, 6 expected", grants_seen));
  endtask

  // The model's sizes for the hand-worked notes, checked against the numbers above.
  task automatic check_hand_model();
    grant_t grant;
    job_frame   = 100;
    contexts[1] = make_context(1, 7, 2);
    requests[1] = make_request(1_000);
    if (!colorless(make_note(0, 1, 7, 2_500, 97), 2, grant) || grant.bytes != 2_500)
      fail("model: capped grant");
    if (!colorless(make_note(0, 1, 7, 60_000, 100), 2, grant) || grant.bytes != 1_000)
      fail("model: E of 0");
    if (!colorless(make_note(0, 1, 7, 60_000, 50), 2, grant) || grant.bytes != 15_000)
      fail("model: E clamp");
    requests[1] = make_request(77);
    job_frame   = 5;
    if (!colorless(make_note(0, 1, 7, 60_000, 65_533), 4, grant) || grant.bytes != 608)
      fail("model: wrap");
  endtask

  task automatic phase_random(int unsigned jobs);
    note_t notes[$];
    int unsigned pass_cycles;
    for (int unsigned j = 0; j < jobs; j++) begin
      int unsigned port;
      bit [FRAME_W-1:0] frame;
      if (j % 20 == 0) begin
        ctx_ready_percent = $urandom_range(100, 20);
        alloc_ready_percent = $urandom_range(100, 10);
        note_gap_percent = $urandom_range(60);
      end
      port = $urandom_range(NUM_PORTS - 1);
      frame = FRAME_W'($urandom);
      port_cfg[port] = make_cfg(($urandom_range(4) == 0) ? 0 : $urandom_range(15, 1),
                                $urandom_range(MAX_GRANULE_LOG));
      random_tables(notes, ($urandom_range(5) == 0) ? ALLOCS_PER_PORT : $urandom_range(40), frame);
      run_job(port, frame, notes, pass_cycles);
    end
  endtask

  // Every Alloc-ID of a port noted, at full speed
  task automatic phase_full();
    note_t notes[$];
    ctx_ready_percent = 100;
    alloc_ready_percent = 100;
    note_gap_percent = 0;
    port_cfg[6] = make_cfg(4, 0);
    random_tables(notes, ALLOCS_PER_PORT, 1_000);
    updates_of_512 = int'(tallies_seen);
    run_job(6, 1_000, notes, pass_of_512);
    updates_of_512 = int'(tallies_seen) - updates_of_512;
    $display("tb_pred: colorless pass of %0d notes with %0d word updates took %0d cycles",
             ALLOCS_PER_PORT, updates_of_512, pass_of_512);
  endtask

  // Reset while notes arrive and in the pass, then a job in the first cycle after reset
  task automatic phase_reset();
    note_t notes[$];
    int unsigned pass_cycles;
    for (int unsigned round = 0; round < 4; round++) begin
      port_cfg[round] = make_cfg(3, 1);
      random_tables(notes, 200, 40);
      fork
        run_job(round, 40, notes, pass_cycles);
        begin
          wait_edges((round % 2 == 0) ? $urandom_range(150, 5) : $urandom_range(500, 250));
          reset_design($urandom_range(3, 1));
        end
      join
      random_tables(notes, 30, 41);
      run_job(round, 41, notes, pass_cycles);
    end
  endtask

  // MAIN
  initial begin
    seed = seed_random();
    edge_count = 0;
    reset_epoch = 0;
    jobs_run = 0;
    notes_sent = 0;
    reads_seen = 0;
    grants_seen = 0;
    tallies_seen = 0;
    in_pass = 0;
    ctx_ready_percent = 100;
    alloc_ready_percent = 100;
    note_gap_percent = 20;
    foreach (port_cfg[port]) port_cfg[port] = make_cfg(0, 0);
    ledger_due = '{default: 0};

    // Reset from random state
    rst_n = 1'b0;
    idle_job();
    wait_edges(5);
    rst_n <= 1'b1;
    @(posedge clk);

    check_hand_model();
    phase_hand();
    phase_full();
    phase_random(600);
    phase_reset();

    // A word update is a read and a write of the bank, on top of the 512 reads.
    if (ALLOCS_PER_PORT == 512 && pass_of_512 > 600 + 2 * updates_of_512)
      fail($sformatf("colorless pass of 512 notes took %0d cycles", pass_of_512));
    $display("tb_pred: %0d jobs, %0d notes, %0d context reads, %0d colorless grants, %0d word updates",
             jobs_run, notes_sent, reads_seen, grants_seen, tallies_seen);
    if (tallies_seen < 100) fail($sformatf("only %0d word updates", tallies_seen));
    $display("TEST PASSED: tb_pred");
    $finish;
  end

endmodule
