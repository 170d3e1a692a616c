// SHARED STEPS OF THE REPORT BUFFER TESTS
virtual class sgn_buffer_test extends sgn_ingest_test;
  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  // Ticks of the masked ports start at base plus their own offsets, each from a random frame.
  task start_staggered(bit [NUM_PORTS-1:0] mask, int unsigned offsets[NUM_PORTS]);
    longint unsigned base;
    env.enable_ports(mask);
    base = env.now() + 2_000;
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      if (mask[p]) env.framer[p].start_ticks(base + offsets[p], FRAME_W'($urandom), period);
  endtask

  function sgn_alloc_spec traffic_spec(int unsigned port, int unsigned local_index, int unsigned onu_id,
                                       service_e service, bit reporting, int unsigned si_max, real rate);
    sgn_alloc_spec spec;
    int unsigned offset;
    spec = make_spec(port, local_index, onu_id, service, reporting, $urandom_range(300, 80), si_max,
                     $urandom_range(1_500, 200), $urandom_range(3, 1));
    offset = $urandom_range(si_max, 1);
    spec.ctx.offset = SI_W'(offset);
    spec.ctx.range = RANGE_W'($urandom_range((si_max - offset > 7) ? 7 : si_max - offset, 0));
    spec.ctx.weight = WEIGHT_W'($urandom_range(8, 1));
    spec.source = make_traffic(rate);
    return spec;
  endfunction

  // Three in eight are reporting assured with short SImax, so nearly every Alloc-ID has records in every
  // frame, and the rest cover the other types, non-reporting ones and fixed ones with and without a report.
  function sgn_alloc_spec mixed_spec(int unsigned port, int unsigned local_index, int unsigned onu_id);
    real rate;
    rate = real'($urandom_range(600, 20));
    case (local_index % 8)
      0, 1, 2: return traffic_spec(port, local_index, onu_id, SVC_ASSURED, 1, $urandom_range(2, 1), rate);
      3: return traffic_spec(port, local_index, onu_id, SVC_NON_ASSURED, 1, $urandom_range(4, 1), rate);
      4: return traffic_spec(port, local_index, onu_id, SVC_BEST_EFFORT, 1, $urandom_range(4, 1), rate);
      5: return traffic_spec(port, local_index, onu_id, SVC_NON_ASSURED, 0, $urandom_range(4, 1), rate);
      6: return traffic_spec(port, local_index, onu_id, SVC_BEST_EFFORT, 0, $urandom_range(4, 1), rate);
      default: return traffic_spec(port, local_index, onu_id, SVC_FIXED, 1'($urandom_range(1)), $urandom_range(3, 1),
                                   rate);
    endcase
  endfunction

  // Stops new records on the port and waits until the block has taken those on the streams.
  task hold_records(int unsigned port);
    env.framer[port].hold = 1;
    while (env.framer[port].usage_valid || env.framer[port].report_valid) @(env.ctrl.cb);
  endtask

  // Holds the port's records until a job has run after the last of them, so that none waits in the block,
  // and brings the model to the same point.
  task settle(int unsigned port);
    hold_records(port);
    wait_ticks(port, 1);
    wait_list(port, FRAME_W'(env.framer[port].last_frame + 1'b1));
    env.model.apply_records(port);
  endtask

  // Context, request word and statistics of the given Alloc-IDs once no record waits in the block. The
  // reads must end before the port's next cutoff, because that job writes the words again.
  task check_settled(int unsigned port, sgn_alloc_spec specs[$]);
    longint unsigned next_cutoff;
    settle(port);
    next_cutoff = env.framer[port].last_tick_cycle + env.framer[port].period + env.model.cfg_now[port].cutoff;
    foreach (specs[i]) env.check_alloc_state(port, specs[i].local_index);
    if (env.now() >= next_cutoff)
      fail($sformatf("port %0d: state reads ran to cycle %0d, past the next cutoff at %0d", port, env.now(),
                     next_cutoff));
    env.framer[port].hold = 0;
  endtask

  // The same reads while the block may still hold the records: a usage record and a report of each
  // Alloc-ID taken after the port's list, read before the next tick.
  task check_held(int unsigned port, sgn_alloc_spec specs[$]);
    longint unsigned next_tick;
    wait_list(port, FRAME_W'(env.framer[port].last_frame + 1'b1));
    send_frame_records(port, specs, env.framer[port].last_frame);
    hold_records(port);
    env.wait_cycles(64);
    env.model.apply_records(port);
    next_tick = env.framer[port].next_tick_cycle;
    foreach (specs[i]) env.check_alloc_state(port, specs[i].local_index);
    if (env.now() >= next_tick)
      fail($sformatf("port %0d: reads with records held ran to cycle %0d, past the tick at %0d", port, env.now(),
                     next_tick));
    env.framer[port].hold = 0;
  endtask

  task check_dropped(int unsigned port, string where);
    int unsigned seen;
    read_error_count(port, ERR_DROPPED, seen);
    if (env.model.dropped_slack[port] == 0 && seen != env.model.err_count[port][ERR_DROPPED])
      fail($sformatf("port %0d %s: ERR_DROPPED count %0d, expected %0d", port, where, seen,
                     env.model.err_count[port][ERR_DROPPED]));
  endtask

  // Waits until the block has taken the test's own records, whatever the loop still holds back.
  task wait_early_taken(int unsigned port, int unsigned limit = 4_000);
    longint unsigned give_up;
    sgn_framer framer;
    framer = env.framer[port];
    give_up = env.now() + limit;
    while (framer.early_usage.size() > 0 || framer.early_reports.size() > 0 ||
           (framer.usage_valid && framer.usage_early) || (framer.report_valid && framer.report_early)) begin
      if (env.now() > give_up) begin
        fail($sformatf("port %0d: %0d records of the test still waiting after %0d cycles", port,
                       framer.early_usage.size() + framer.early_reports.size(), limit));
        return;
      end
      @(env.ctrl.cb);
    end
  endtask

  // Usage records of one frame for the Alloc-IDs, then their reports, as the framer sends them.
  task send_frame_records(int unsigned port, sgn_alloc_spec specs[$], bit [FRAME_W-1:0] frame);
    foreach (specs[i]) begin
      int unsigned used;
      int unsigned idle;
      used = $urandom_range(400);
      idle = ($urandom_range(1) == 0) ? 0 : $urandom_range(60, 1);
      env.framer[port].inject_early(usage_record(specs[i].alloc_id(), used, idle, frame));
    end
    foreach (specs[i])
      if (specs[i].ctx.reporting)
        env.framer[port].inject_early(report_record(specs[i].alloc_id(), $urandom_range(6_000), frame));
    wait_early_taken(port);
  endtask

  function void report_spans(int unsigned port);
    $display("INFO: port %0d at most %0d Alloc-IDs with records for one job, %0d jobs past %0d of them, %0d records of a new Alloc-ID and %0d later records of a held one past that point",
             port, env.framer[port].max_span_allocs, env.framer[port].spans_past_limit, env.framer[port].span_limit,
             env.framer[port].past_limit_new, env.framer[port].past_limit_repeat);
  endfunction
endclass

// REPORT_BUFFER_FULL
// Two ports with 72 Alloc-IDs each, nearly all of them with a usage record and one or two reports in every
// frame, so that more than 32 Alloc-IDs have records for one job and later records meet a full buffer.
class sgn_test_report_buffer_full extends sgn_buffer_test;
  localparam int unsigned ALLOCS = 72;
  localparam bit [NUM_PORTS-1:0] PORTS = NUM_PORTS'(3);

  function new(sgn_env env);
    super.new("report_buffer_full", env);
    period = 16_000;
    frames_from_plusarg(24);
    cycle_limit = longint'(frames + 40) * period + 2_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    int unsigned start_tick;

    env.start();
    offsets = '{default: 0};
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      if (!PORTS[p]) continue;
      cfg = random_cfg(4_000, 12_000);
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < ALLOCS; i++) specs[p].push_back(mixed_spec(p, i, i / 3));
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].second_report_percent = 50;
      env.scoreboard.miss_target_zero[p] = 1;
      offsets[p] = p * period / 2;
    end
    start_staggered(PORTS, offsets);
    provision_ports(PORTS, specs);
    start_tick = env.framer[0].ticks_sent;

    // Halfway, every Alloc-ID read back, on port 0 with records held and on port 1 once they are applied
    while (env.framer[0].ticks_sent < start_tick + frames / 2) @(env.ctrl.cb);
    check_held(0, specs[0]);
    check_settled(1, specs[1]);
    while (env.framer[0].ticks_sent < start_tick + frames) @(env.ctrl.cb);
    env.finish(ALLOCS);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!PORTS[p]) continue;
      expect_ingest(p, 1, 1);
      report_loop(p);
      report_spans(p);
      if (env.framer[p].spans_past_limit == 0 || env.framer[p].past_limit_new == 0 ||
          env.framer[p].past_limit_repeat == 0)
        fail($sformatf("port %0d: no job had records of more than %0d Alloc-IDs with later records of held ones",
                       p, env.framer[p].span_limit));
    end
  endtask
endclass

// REPORT_DURING_JOB
// Four ports whose cutoffs come 150 cycles apart, so each job but the first waits in the queue behind the
// others. The ticks stay 2,000 cycles apart, because commits and walks of ports that tick close together
// queue behind each other and would reject the provisioning. The framers offer records slowly and go on
// through the cutoff, so records are taken while the port's job is queued and while it runs.
class sgn_test_report_during_job extends sgn_buffer_test;
  localparam int unsigned PORT_COUNT = 4;
  localparam int unsigned ALLOCS = 56;
  localparam int unsigned LONG_JOB = 160;  // fixed Alloc-IDs of port 0 due in every list
  localparam int unsigned TICK_STAGGER = 2_000;
  localparam int unsigned CUTOFF_STAGGER = 150;
  localparam int unsigned OPEN_AFTER = 16;  // cycles after the cutoff before records flow again
  longint unsigned list_starts[NUM_PORTS][$];
  bit stop_watch;

  function new(sgn_env env);
    super.new("report_during_job", env);
    period = 16_000;
    frames_from_plusarg(16);
    cycle_limit = longint'(frames + 40) * period + 2_000_000;
  endfunction

  task watch_lists();
    bit streaming[NUM_PORTS];
    streaming = '{default: 0};
    while (!stop_watch) begin
      @(env.ctrl.cb);
      for (int unsigned p = 0; p < PORT_COUNT; p++) begin
        if (env.framer[p].in_list() && !streaming[p]) list_starts[p].push_back(env.framer[p].current.first_valid_cycle);
        streaming[p] = env.framer[p].in_list();
      end
    end
  endtask

  function bit started_within(int unsigned port, longint unsigned cycle);
    foreach (list_starts[port][i])
      if (list_starts[port][i] <= cycle && cycle - list_starts[port][i] < period / 2) return 1;
    return 0;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    bit [NUM_PORTS-1:0] mask;
    int unsigned start_tick;
    int unsigned queued[NUM_PORTS];
    int unsigned running[NUM_PORTS];
    int unsigned both;

    env.start();
    offsets = '{default: 0};
    mask = '0;
    for (int unsigned p = 0; p < PORT_COUNT; p++) begin
      port_cfg_t cfg;
      cfg = random_cfg(9_000 - p * (TICK_STAGGER - CUTOFF_STAGGER), 15_000 - p * (TICK_STAGGER - CUTOFF_STAGGER));
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < ALLOCS; i++) specs[p].push_back(mixed_spec(p, i, i / 2));

      // Port 0 has the longest job, so the second port's job is queued too
      if (p == 0)
        for (int unsigned i = 0; i < LONG_JOB; i++)
          specs[p].push_back(make_spec(p, 256 + i, 128 + i / 4, SVC_FIXED, 0, $urandom_range(120, 40), 1));
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].open_after_cutoff = OPEN_AFTER;
      env.framer[p].second_report_percent = 30;
      env.scoreboard.miss_target_zero[p] = 1;
      offsets[p] = p * TICK_STAGGER;
      mask[p] = 1;
    end
    start_staggered(mask, offsets);
    fork
      watch_lists();
    join_none
    provision_ports(mask, specs);
    wait_ticks(0, 2);

    // Slow offers leave records for the cutoff on every port
    start_tick = env.framer[0].ticks_sent;
    while (env.framer[0].ticks_sent < start_tick + frames) begin
      wait_ticks(0, 1);
      for (int unsigned p = 0; p < PORT_COUNT; p++) env.framer[p].offer_percent = $urandom_range(4, 1);
    end
    for (int unsigned p = 0; p < PORT_COUNT; p++) env.framer[p].offer_percent = 100;
    env.finish(ALLOCS);
    stop_watch = 1;

    // A job starts when the job of the port before it seals, so the list start of that port separates the
    // records taken while queued from those taken while running.
    both = 0;
    for (int unsigned p = 0; p < PORT_COUNT; p++) begin
      queued[p] = 0;
      running[p] = 0;
      foreach (env.framer[p].in_job_cycles[i]) begin
        longint unsigned taken;
        taken = env.framer[p].in_job_cycles[i];
        if (started_within(p, taken)) continue;
        if (p == 0 || started_within(p - 1, taken)) running[p]++;
        else queued[p]++;
      end
      report_loop(p);
      report_spans(p);
      $display("RESULT: report_during_job port %0d: %0d records taken while its job was queued, %0d while it ran",
               p, queued[p], running[p]);
      if (queued[p] > 0 && running[p] > 0) both++;
      expect_ingest(p, 1, 1);
    end
    if (both < 3) fail($sformatf("records met a queued and a running job on %0d ports, fewer than 3", both));
  endtask
endclass

// REPORT_DEACTIVATE_PENDING
// Records of twelve Alloc-IDs are taken after a job and before the tick that commits their deactivation or
// a parameter change, so they are still held when the commit is applied. Late records of the old instance
// follow the commit and the reactivation after it, and records held at the reactivation commit too.
class sgn_test_report_deactivate_pending extends sgn_buffer_test;
  localparam int unsigned RACING = 12;
  localparam int unsigned BYSTANDERS = 12;
  int unsigned rounds = 4;

  function new(sgn_env env);
    super.new("report_deactivate_pending", env);
    period = 16_000;
    cycle_limit = 10_000_000;
  endfunction

  function sgn_alloc_spec changed(sgn_alloc_spec old);
    sgn_alloc_spec spec;
    int unsigned si_max;
    spec = new(old.port, old.local_index);
    spec.ctx = old.ctx;
    spec.source = old.source;
    si_max = $urandom_range(3, old.ctx.si_max);
    spec.ctx.ab_min = BYTES_W'($urandom_range(300, 80));
    spec.ctx.ab_sur = BYTES_W'($urandom_range(1_500, 200));
    spec.ctx.si_max = SI_W'(si_max);
    spec.ctx.offset = SI_W'($urandom_range(si_max, 1));
    spec.ctx.range = '0;
    spec.ctx.si_min = SI_W'($urandom_range(3, 1));
    return spec;
  endfunction

  // Waits for the tick that commits the list frame, then past the window in which a record may meet it.
  task after_commit(bit [FRAME_W-1:0] target);
    while (FRAME_W'(env.framer[0].last_frame + 1'b1) != target) wait_ticks(0, 1);
    env.wait_until(env.framer[0].last_tick_cycle + 1_600);
  endtask

  // Records for the Alloc-IDs between the seal of the list before the target and the target's tick.
  task send_before_commit(sgn_alloc_spec racing[$], bit [FRAME_W-1:0] target);
    wait_list(0, FRAME_W'(target - 1'b1));
    send_frame_records(0, racing, FRAME_W'(target - 2'd2));
    send_frame_records(0, racing, FRAME_W'(target - 1'b1));
    if (env.now() + 1_000 > env.framer[0].next_tick_cycle)
      fail($sformatf("records for list %0d taken at cycle %0d, too close to its tick at %0d", target, env.now(),
                     env.framer[0].next_tick_cycle));
  endtask

  // The words with those records held, read before the tick that commits the change.
  task read_before_commit(sgn_alloc_spec racing[$]);
    hold_records(0);
    env.wait_cycles(64);
    env.model.apply_records(0);
    foreach (racing[i]) env.check_alloc_state(0, racing[i].local_index);
    if (env.now() + 200 >= env.framer[0].next_tick_cycle)
      fail($sformatf("reads with records held ran to cycle %0d, too close to the tick at %0d", env.now(),
                     env.framer[0].next_tick_cycle));
    env.framer[0].hold = 0;
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec racing[$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;

    env.start();
    cfg = random_cfg(4_000, 12_000);
    cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));
    env.write_port_cfg(0, cfg, 1);

    // Reporting ones of every type and non-reporting ones, all with traffic, and bystanders
    for (int unsigned i = 0; i < RACING; i++) begin
      sgn_alloc_spec spec;
      if (i < RACING - 4)
        spec = traffic_spec(0, i, i / 2, service_e'(1 + i % 3), 1, $urandom_range(2, 1), real'($urandom_range(500, 50)));
      else
        spec = traffic_spec(0, i, i / 2, service_e'(2 + i % 2), 0, $urandom_range(2, 1), real'($urandom_range(500, 50)));
      specs[0].push_back(spec);
      racing.push_back(spec);
    end
    for (int unsigned i = 0; i < BYSTANDERS; i++) specs[0].push_back(mixed_spec(0, 100 + i, 50 + i / 2));
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);

    // The loop's records of a tick come after the window in which they may meet its commit
    env.framer[0].loop_offset = 1_200;
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    wait_ticks(0, 2 * cfg.loop_delay);

    for (int unsigned round = 0; round < rounds; round++) begin
      bit [FRAME_W-1:0] target;
      bit modify_round;
      string change;
      modify_round = (round % 2 == 1);
      if (modify_round) change = "modify";
      else change = "deactivation";

      // The change commits two lists out
      wait_after_tick(0, 800);
      foreach (racing[i]) begin
        if (modify_round) begin
          racing[i] = changed(racing[i]);
          env.modify(racing[i], 2);
        end else env.deactivate(racing[i].alloc_id(), 2);
      end
      target = env.model.last_target[0];
      send_before_commit(racing, target);
      read_before_commit(racing);

      // Late records of the instance, then every word read back
      after_commit(target);
      send_frame_records(0, racing, FRAME_W'(target - 1'b1));
      check_settled(0, racing);
      check_dropped(0, $sformatf("after the commit of list %0d", target));
      $display("INFO: round %0d %s at list %0d with records held", round, change, target);
      if (modify_round) continue;

      // Reactivation with records of the old instance held at its commit, and late ones after it
      wait_after_tick(0, 800);
      foreach (racing[i]) env.activate(racing[i], 2);
      target = env.model.last_target[0];
      send_before_commit(racing, target);
      read_before_commit(racing);
      after_commit(target);
      send_frame_records(0, racing, FRAME_W'(target - 1'b1));
      send_frame_records(0, racing, target);
      check_settled(0, racing);
      check_dropped(0, $sformatf("after the activation of list %0d", target));
      $display("INFO: round %0d reactivation at list %0d with records held", round, target);
      wait_ticks(0, cfg.loop_delay + 2);
    end
    env.finish(RACING + BYSTANDERS);
    expect_ingest(0, 1, 1);
    report_loop(0);
    report_spans(0);
    $display("INFO: ERR_DROPPED expected %0d, with %0d records close to a commit", env.model.err_count[0][ERR_DROPPED],
             env.model.dropped_slack[0]);
  endtask
endclass

// REPORT_RESET_FULL
// A reset while more than 32 Alloc-IDs of port 0 have records waiting for the next job, an indirect read
// and a record in the first cycle after the reset, then the same Alloc-IDs provisioned again with traffic.
class sgn_test_report_reset_full extends sgn_buffer_test;
  localparam int unsigned ALLOCS = 56;
  localparam bit [NUM_PORTS-1:0] PORTS = NUM_PORTS'(3);

  function new(sgn_env env);
    super.new("report_reset_full", env);
    period = 16_000;
    cycle_limit = 10_000_000;
  endfunction

  task traffic(output sgn_alloc_spec specs[NUM_PORTS][$]);
    int unsigned offsets[NUM_PORTS];
    offsets = '{default: 0};
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      if (!PORTS[p]) continue;
      cfg = random_cfg(4_000, 12_000);
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));
      env.write_port_cfg(p, cfg, 1);
      specs[p].delete();
      for (int unsigned i = 0; i < ALLOCS; i++) specs[p].push_back(mixed_spec(p, i, i / 2));
      env.framer[p].onus.delete();
      foreach (env.framer[p].owner[a]) env.framer[p].owner[a] = null;
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].second_report_percent = 50;
      env.scoreboard.miss_target_zero[p] = 1;
      offsets[p] = p * period / 2;
    end
    start_staggered(PORTS, offsets);
    provision_ports(PORTS, specs);
  endtask

  // Waits for a moment before port 0's cutoff at which more than 32 Alloc-IDs have records for its job.
  task wait_full();
    longint unsigned give_up;
    give_up = env.now() + 8 * period;
    forever begin
      sgn_framer framer;
      framer = env.framer[0];
      if (framer.span_open && framer.span_list == FRAME_W'(framer.last_frame + 1'b1) &&
          framer.span_order.size() > framer.span_limit &&
          env.now() + 800 < framer.last_tick_cycle + env.model.cfg_now[0].cutoff)
        return;
      if (env.now() > give_up) begin
        fail("port 0 never had records of more than 32 Alloc-IDs waiting for one job");
        return;
      end
      @(env.ctrl.cb);
    end
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [ALLOC_W-1:0] held;
    bit [IND_WORDS*AXI_DATA_W-1:0] request_value;
    bit [IND_WORDS*AXI_DATA_W-1:0] context_value;
    bit [AXI_DATA_W-1:0] id;
    bit [AXI_DATA_W-1:0] status;
    longint unsigned released;
    longint unsigned init_seen;
    longint unsigned ready_seen;
    int unsigned delays[5];

    env.start();
    traffic(specs);
    wait_ticks(0, 8);
    wait_full();
    held = specs[0][0].alloc_id();
    $display("INFO: reset at cycle %0d with records of %0d Alloc-IDs waiting for port 0's job of list %0d", env.now(),
             env.framer[0].span_order.size(), env.framer[0].span_list);

    // Reset, with the framers cleared on both sides of the first edge as in the environment's reset
    env.ctrl.rst_n <= 1'b0;
    foreach (env.framer[p]) env.framer[p].reset();
    @(env.ctrl.cb);
    #1;
    foreach (env.framer[p]) env.framer[p].reset();
    repeat (7) @(env.ctrl.cb);
    env.model.reset();
    env.scoreboard.reset();
    env.enabled = '0;

    // An indirect read, a register read and a record from the first cycle after reset
    delays = '{env.axi.max_delay_aw, env.axi.max_delay_w, env.axi.max_delay_b, env.axi.max_delay_ar,
               env.axi.max_delay_r};
    env.axi.max_delay_aw = 0;
    env.axi.max_delay_w = 0;
    env.axi.max_delay_ar = 0;
    env.framer[0].ungated = 1;
    env.framer[0].inject_early(usage_record(held, 120, 8, 16'd0));
    env.framer[0].inject_early(report_record(held, 900, 16'd0));
    env.ctrl.rst_n <= 1'b1;
    released = env.now() + 1;
    init_seen = 0;
    ready_seen = 0;
    fork
      env.read_indirect(IND_REQUEST, held, (REQUEST_W + 31) / 32, request_value);
      env.read_reg(REG_ID, id);
      begin
        while (init_seen == 0) begin
          if (ready_seen == 0 && (env.port_vif[0].cb.rpt_ready === 1'b1 || env.port_vif[0].cb.usg_ready === 1'b1))
            ready_seen = env.now();
          @(env.ctrl.cb);
        end
      end
      begin
        do begin
          env.read_reg(REG_STATUS, status);
        end while (!status[0]);
        init_seen = env.now();
      end
    join
    env.axi.max_delay_aw = delays[0];
    env.axi.max_delay_w = delays[1];
    env.axi.max_delay_ar = delays[3];

    if (id != BLOCK_ID) fail($sformatf("ID read in the first cycle after reset: 0x%08h", id));
    if (request_t'(request_value[REQUEST_W-1:0]) != env.model.request[0][held[LOCAL_W-1:0]])
      fail($sformatf("alloc 0x%03h: request word 0x%0h after the reset, expected 0x%0h", held,
                     request_t'(request_value[REQUEST_W-1:0]), env.model.request[0][held[LOCAL_W-1:0]]));
    if (ready_seen != 0 && ready_seen + 16 < init_seen)
      fail($sformatf("ready high at cycle %0d, %0d cycles before INIT_DONE was read", ready_seen, init_seen - ready_seen));
    if (env.framer[0].first_take_cycle != 0 && env.framer[0].first_take_cycle < released + 1)
      fail($sformatf("record taken at cycle %0d, in the first cycle after reset", env.framer[0].first_take_cycle));
    wait_early_taken(0);
    env.framer[0].ungated = 0;
    env.read_indirect(IND_CONTEXT, held, (CONTEXT_W + 31) / 32, context_value);
    if (context_t'(context_value[CONTEXT_W-1:0]) != '0)
      fail($sformatf("alloc 0x%03h: context 0x%0h after the reset", held, context_t'(context_value[CONTEXT_W-1:0])));
    $display("INFO: reset released at cycle %0d, INIT_DONE read at %0d, first record taken at %0d", released, init_seen,
             env.framer[0].first_take_cycle);

    // The same Alloc-IDs again: a record kept across the reset would show in their words and lists
    traffic(specs);
    wait_ticks(0, 12);
    env.finish(ALLOCS);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!PORTS[p]) continue;
      expect_ingest(p, 1, 1);
      report_spans(p);
    end
  endtask
endclass

// INGEST_RANDOM
// Random ONUs of the three traffic shapes on four ports, with backpressure on every stream, reports that
// must be dropped mixed in, and a tenth of each port deactivated a third of the way in and reactivated at
// two thirds.
class sgn_test_ingest_random extends sgn_buffer_test;
  localparam int unsigned PORT_COUNT = 4;
  sgn_provisioner plan[NUM_PORTS];
  sgn_alloc_spec parked[NUM_PORTS][$];
  int unsigned unused[NUM_PORTS][$];
  int unsigned strays[string];
  bit straying;

  function new(sgn_env env);
    super.new("ingest_random", env);
    period = 16_000;
    frames_from_plusarg(200);
    cycle_limit = longint'(frames + 60) * period + 4_000_000;
  endfunction

  function sgn_alloc_spec pick(int unsigned port, bit want_fixed);
    sgn_alloc_spec found[$];
    foreach (plan[port].allocs[i])
      if ((plan[port].allocs[i].ctx.service == SVC_FIXED) == want_fixed && (want_fixed || !plan[port].allocs[i].ctx.reporting))
        found.push_back(plan[port].allocs[i]);
    return (found.size() == 0) ? null : found[$urandom_range(found.size() - 1)];
  endfunction

  // One record that the block must drop or only count: a report of a fixed, non-reporting or never
  // provisioned Alloc-ID, usage of a never provisioned one, or now and then a report of another port.
  function bit stray_record(int unsigned port, output ingest_record_t record, output string kind);
    sgn_alloc_spec spec;
    bit [FRAME_W-1:0] frame;
    frame = env.framer[port].last_frame;
    case ($urandom_range(9))
      0, 1, 2: begin
        spec = pick(port, 1);
        if (spec == null) return 0;
        record = report_record(spec.alloc_id(), $urandom_range(8_000), frame);
        kind = "report of a fixed Alloc-ID";
      end
      3, 4, 5: begin
        spec = pick(port, 0);
        if (spec == null) return 0;
        record = report_record(spec.alloc_id(), $urandom_range(8_000), frame);
        kind = "report of a non-reporting Alloc-ID";
      end
      6, 7: begin
        record = report_record(alloc_id_of(PORT_W'(port), LOCAL_W'(unused[port][$urandom_range(unused[port].size() - 1)])),
                               $urandom_range(8_000), frame);
        kind = "report of an inactive Alloc-ID";
      end
      8: begin
        record = usage_record(alloc_id_of(PORT_W'(port), LOCAL_W'(unused[port][$urandom_range(unused[port].size() - 1)])),
                              $urandom_range(300), $urandom_range(40), frame);
        kind = "usage of an inactive Alloc-ID";
      end
      default: begin
        record = report_record(alloc_id_of(PORT_W'((port + 1) % NUM_PORTS), LOCAL_W'($urandom_range(ALLOCS_PER_PORT - 1))),
                               $urandom_range(8_000), frame);
        kind = "report of another port";
      end
    endcase
    return 1;
  endfunction

  // Early in a frame, so the strays are taken well before the cutoff.
  task stray();
    while (straying) begin
      int unsigned port;
      port = $urandom_range(PORT_COUNT - 1);
      wait_after_tick(port, 1_200 + $urandom_range(1_000));
      repeat ($urandom_range(3, 1)) begin
        ingest_record_t record;
        string kind;
        if (!stray_record(port, record, kind)) continue;
        env.framer[port].inject_early(record);
        strays[kind]++;
      end
    end
  endtask

  task deactivate_some(int unsigned port);
    sgn_alloc_spec live[$];
    int unsigned count;
    live = plan[port].allocs;
    live.shuffle();
    count = (live.size() + 9) / 10;
    if (count > SHADOW_DEPTH - 4) count = SHADOW_DEPTH - 4;
    wait_after_tick(port, 800);
    for (int unsigned i = 0; i < count; i++) begin
      env.deactivate(live[i].alloc_id(), 2);
      parked[port].push_back(live[i]);
    end
  endtask

  task reactivate_all(int unsigned port);
    wait_after_tick(port, 800);
    foreach (parked[port][i]) env.activate(parked[port][i], 2);
    parked[port].delete();
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [NUM_PORTS-1:0] mask;
    int unsigned start_tick;
    int unsigned deactivated;

    env.start();
    mask = '0;
    first = '{default: 0};
    for (int unsigned p = 0; p < PORT_COUNT; p++) begin
      port_cfg_t cfg;
      bit provisioned[ALLOCS_PER_PORT];
      cfg = random_cfg(4_000, 12_000);
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));
      env.write_port_cfg(p, cfg, 1);
      plan[p] = mixed_plan(p, cfg, $urandom_range(160, 64));
      specs[p] = plan[p].allocs;
      provisioned = '{default: 0};
      foreach (specs[p][i]) provisioned[specs[p][i].local_index] = 1;
      foreach (provisioned[a]) if (!provisioned[a]) unused[p].push_back(a);
      report_provisioning(p, plan[p]);
      attach_plan(p, plan[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].report_lag = $urandom_range(1);
      env.framer[p].second_report_percent = $urandom_range(50);
      env.framer[p].offer_percent = $urandom_range(100, 30);
      env.framer[p].ready_percent = $urandom_range(100, 40);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
      mask[p] = 1;
    end
    start_ports(mask, period / PORT_COUNT, first);
    provision_ports(mask, specs);
    start_tick = env.framer[0].ticks_sent;
    $display("INFO: provisioning done at port 0 tick %0d", start_tick);

    straying = 1;
    fork
      stray();
    join_none

    // A tenth of each port leaves a third of the way in and comes back at two thirds
    while (env.framer[0].ticks_sent < start_tick + frames / 3) @(env.ctrl.cb);
    for (int unsigned p = 0; p < PORT_COUNT; p++) deactivate_some(p);
    deactivated = 0;
    foreach (parked[p]) deactivated += parked[p].size();
    while (env.framer[0].ticks_sent < start_tick + 2 * frames / 3) @(env.ctrl.cb);
    for (int unsigned p = 0; p < PORT_COUNT; p++) reactivate_all(p);
    while (env.framer[0].ticks_sent < start_tick + frames) @(env.ctrl.cb);
    straying = 0;
    env.finish(48);

    for (int unsigned p = 0; p < PORT_COUNT; p++) begin
      expect_ingest(p, 1, 1);
      report_loop(p);
      report_spans(p);
    end
    foreach (strays[kind]) $display("INFO: stray %s %0d", kind, strays[kind]);
    $display("INFO: %0d Alloc-IDs deactivated and reactivated, %0d frames per port after provisioning", deactivated,
             frames);
  endtask
endclass

function automatic sgn_test make_buffer_test(string name, sgn_env env);
  case (name)
    "report_buffer_full": begin
      sgn_test_report_buffer_full chosen = new(env);
      return chosen;
    end
    "report_during_job": begin
      sgn_test_report_during_job chosen = new(env);
      return chosen;
    end
    "report_deactivate_pending": begin
      sgn_test_report_deactivate_pending chosen = new(env);
      return chosen;
    end
    "report_reset_full": begin
      sgn_test_report_reset_full chosen = new(env);
      return chosen;
    end
    "ingest_random": begin
      sgn_test_ingest_random chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
