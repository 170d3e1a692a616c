// FIXED_EIGHT_PORTS
class sgn_test_fixed_eight_ports extends sgn_fixed_test;
  int unsigned frames = 202;
  int unsigned churn_until = 185;
  sgn_provisioner plan[NUM_PORTS];
  sgn_alloc_spec live[NUM_PORTS][$];
  sgn_alloc_spec parked[NUM_PORTS][$];
  int unsigned churn_count[string];

  function new(sgn_env env);
    super.new("fixed_eight_ports", env);
    period = 30_000;
    cycle_limit = 7_200_000;
  endfunction

  function bit peak_port(int unsigned port);
    return port < 6;
  endfunction

  // Smallest delta that keeps the port's staged targets in order.
  function int delta_in_order(int unsigned port, int wanted);
    int pending;
    if (env.model.shadow[port].size() == 0) return wanted;
    pending = int'(FRAME_W'(env.model.last_target[port] - env.model.list_frame[port]));
    return (pending > wanted) ? pending : wanted;
  endfunction

  // A parameter change that keeps the port within its admission rule. Returns 0 when none was found.
  function bit reshape(int unsigned port, sgn_alloc_spec spec);
    context_t old;
    int unsigned worst;
    real cost;
    old = spec.ctx;
    if (peak_port(port)) begin
      spec.ctx.ab_min = BYTES_W'($urandom_range(spec.ctx.ab_min, 1));
      plan[port].fill_timing(spec, $urandom_range(WHEEL_SLOTS, spec.ctx.si_max));
      return 1;
    end
    if (port == 7) begin
      spec.ctx.ab_min = BYTES_W'($urandom_range(plan[port].max_ab_min, 1));
      spec.ctx.profile = PROFILE_W'($urandom_range(NUM_PROFILES - 1));
      plan[port].fill_timing(spec, plan[port].pick_si_max());
      return 1;
    end

    // Average rule: the new cost may not exceed the old one
    worst = 0;
    foreach (plan[port].cfg.overhead[i]) if (plan[port].cfg.overhead[i] > worst) worst = plan[port].cfg.overhead[i];
    cost = plan[port].admission_cost(spec, worst);
    repeat (8) begin
      plan[port].fill_timing(spec, plan[port].pick_si_max());
      spec.ctx.ab_min = BYTES_W'($urandom_range(plan[port].max_ab_min, 1));
      if (plan[port].admission_cost(spec, worst) <= cost) return 1;
    end
    spec.ctx = old;
    return 0;
  endfunction

  task stage_invalid(int unsigned port);
    context_t bad;
    bit accepted;
    int unsigned kind;
    sgn_alloc_spec spec;
    spec = live[port][$urandom_range(live[port].size() - 1)];
    bad = spec.ctx;
    kind = $urandom_range(9);
    case (kind)
      0: env.stage(2'd3, spec.alloc_id(), bad, delta_in_order(port, 2), accepted);
      1: begin
        bad.offset = '0;
        env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, delta_in_order(port, 2), accepted);
      end
      2: begin
        bad.offset = bad.si_max;
        bad.range  = 3'd1;
        env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, delta_in_order(port, 2), accepted);
      end
      3: begin
        bad.si_max = SI_W'($urandom_range(2047, WHEEL_SLOTS + 1));
        env.stage(COMMIT_ACTIVATE, spec.alloc_id(), bad, delta_in_order(port, 2), accepted);
      end
      4: begin
        bad.ab_min = '0;
        env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, delta_in_order(port, 2), accepted);
      end
      5: begin
        bad.ab_min = BYTES_W'($urandom_range((1 << BYTES_W) - 1, MAX_CAPACITY + 1));
        env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, delta_in_order(port, 2), accepted);
      end
      6: env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, delta_in_order(port, 2), accepted, .strobe(4'h7));
      7: env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, 0, accepted);
      8: begin
        bad.si_min = '0;
        env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, delta_in_order(port, 2), accepted);
      end
      default: begin
        // An unchanged context staged three frames out, then one for an earlier frame
        env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, delta_in_order(port, 3), accepted);
        env.stage(COMMIT_MODIFY, spec.alloc_id(), bad, 2, accepted);
      end
    endcase
    churn_count[$sformatf("invalid %0d", kind)]++;
  endtask

  task churn_once(int unsigned port);
    int unsigned draw;
    int unsigned index;
    sgn_alloc_spec spec;
    draw = $urandom_range(99);
    if (draw < 12 && live[port].size() > 8) begin
      index = $urandom_range(live[port].size() - 1);
      spec = live[port][index];
      live[port].delete(index);
      parked[port].push_back(spec);
      env.deactivate(spec.alloc_id(), delta_in_order(port, $urandom_range(2, 1)));
      churn_count["deactivate"]++;
    end else if (draw < 24 && parked[port].size() > 0) begin
      index = $urandom_range(parked[port].size() - 1);
      spec = parked[port][index];
      parked[port].delete(index);
      live[port].push_back(spec);
      env.activate(spec, delta_in_order(port, $urandom_range(2, 1)));
      churn_count["reactivate"]++;
    end else if (draw < 44) begin
      spec = live[port][$urandom_range(live[port].size() - 1)];
      if (reshape(port, spec)) begin
        env.modify(spec, delta_in_order(port, $urandom_range(2, 1)));
        churn_count["modify"]++;
      end
    end else if (draw < 48) begin
      stage_invalid(port);
    end
  endtask

  task churn();
    int unsigned port;
    port = 0;
    while (env.framer[0].ticks_sent < churn_until) begin
      wait_after_tick(port, env.tick_guard_after + $urandom_range(2_000));
      churn_once(port);
      port = (port + 1) % NUM_PORTS;
    end
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    longint unsigned started_at;

    env.start();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      cfg = random_cfg(12_000, 20_000);
      if (p == 6) begin
        cfg.capacity = BYTES_W'($urandom_range(MAX_CAPACITY, 60_000));
        cfg.gtd_budget = BYTES_W'(cfg.capacity * 9 / 10);
      end
      env.write_port_cfg(p, cfg, 1);
      plan[p] = new(p, cfg);
      if (peak_port(p)) begin
        plan[p].admission = ADMIT_PEAK;
        plan[p].max_allocs = $urandom_range(340, 220);
        plan[p].max_ab_min = 200;
      end else begin
        // Short SImax and high rates so the average rule, not the Alloc-ID count, stops admission
        plan[p].admission = ADMIT_AVERAGE;
        plan[p].load_limit = ((p == 7) ? 1.3 : 0.9) * real'(cfg.capacity);
        plan[p].max_allocs = 400;
        plan[p].max_ab_min = 6_000;
        plan[p].max_rate = 1_500.0;
        plan[p].si_weight = '{20, 50, 24, 4, 2};
      end
      if (p == 5) plan[p].reporting_percent = 60;
      plan[p].build();
      specs[p] = plan[p].allocs;
      foreach (specs[p][i]) live[p].push_back(specs[p][i]);
      report_provisioning(p, plan[p]);
      env.scoreboard.miss_target_zero[p] = (p != 7);
      env.framer[p].ready_percent = $urandom_range(100, 30);
      first[p] = FRAME_W'($urandom);
    end
    first[3] = 16'hFFF0;
    env.framer[0].usage_enable = 1;
    env.framer[0].loop_delay = 3;

    started_at = env.now();
    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);
    $display("INFO: provisioning done at port 0 tick %0d", env.framer[0].ticks_sent);
    churn();
    while (env.framer[0].ticks_sent < frames) @(env.ctrl.cb);
    env.finish(48);

    foreach (churn_count[kind]) $display("INFO: churn %s %0d", kind, churn_count[kind]);
    $display("INFO: usage records offered %0d taken %0d on port 0 (loop delay %0d)", env.framer[0].usage_offered,
             env.framer[0].usage_taken, env.framer[0].loop_delay);
    $display("INFO: %0d frames per port, %0d cycles", frames, env.now() - started_at);
  endtask
endclass

// FIXED_512
class sgn_test_fixed_512 extends sgn_fixed_test;
  int unsigned full_frames = 10;

  function new(sgn_env env);
    super.new("fixed_512", env);
    cycle_limit = 1_200_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned local_order[$];
    int unsigned onu_ids[$];
    int unsigned job_max;
    bit [AXI_DATA_W-1:0] job_cycles;
    bit [FRAME_W-1:0] full_from;

    env.start();
    cfg = random_cfg();
    cfg.min_grant = 16;
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;
    env.scoreboard.miss_target_zero[0] = 1;

    // 512 Alloc-IDs due every frame over ONUs of one to eight
    for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) local_order.push_back(i);
    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_ids.push_back(i);
    local_order.shuffle();
    onu_ids.shuffle();
    while (local_order.size() > 0) begin
      int unsigned onu;
      int unsigned profile;
      int unsigned count;
      onu = onu_ids.pop_front();
      profile = $urandom_range(NUM_PROFILES - 1);
      count = $urandom_range(8, 1);
      for (int unsigned i = 0; i < count && local_order.size() > 0; i++)
        specs[0].push_back(sgn_alloc_spec::fixed(0, local_order.pop_front(), onu, profile, $urandom_range(160, 16),
                                                 1, 1, 0, $urandom_range(3) == 0));
    end

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    wait_ticks(0, 2);
    full_from = env.model.list_frame[0];

    // JOB_CYCLES after each full job
    job_max = 0;
    repeat (full_frames) begin
      wait_after_tick(0, cfg.cutoff + JOB_BUDGET + 2_000);
      env.read_reg(port_reg(0, PREG_JOB_CYCLES), job_cycles);
      $display("INFO: frame %0d JOB_CYCLES %0d", env.model.list_frame[0], job_cycles[15:0]);
      if (job_cycles[15:0] > job_max) job_max = job_cycles[15:0];
    end
    env.finish(ALLOCS_PER_PORT);

    for (bit [FRAME_W-1:0] frame = full_from; frame != full_from + FRAME_W'(full_frames); frame++) begin
      sgn_grant_list list;
      list = list_of(0, frame);
      if (list != null && list.records.size() != MAX_RECORDS)
        fail($sformatf("port 0 frame %0d: %0d records, expected %0d", frame, list.records.size(), MAX_RECORDS));
    end
    $display("RESULT: fixed_512 cutoff to seal %0d cycles (JOB_CYCLES), %0d to the first beat, budget %0d",
             job_max, env.scoreboard.max_seal_bound[0], JOB_BUDGET);
    if (job_max > JOB_BUDGET)
      fail($sformatf("port 0: a 512-record job took %0d cycles from cutoff to seal, budget %0d", job_max,
                     JOB_BUDGET));
    if (job_max == 0) fail("port 0: JOB_CYCLES reads 0 after full jobs");
  endtask
endclass

// COMMIT_RACE
class sgn_test_commit_race extends sgn_fixed_test;
  function new(sgn_env env);
    super.new("commit_race", env);
    cycle_limit = 1_200_000;
  endfunction

  task stage_at(bit [1:0] op, sgn_alloc_spec spec, bit [FRAME_W-1:0] target);
    bit accepted;
    env.stage(op, spec.alloc_id(), spec.ctx, 0, accepted, 1, target, 4'hF, op != COMMIT_DEACTIVATE);
    if (!accepted) fail($sformatf("alloc 0x%03h: staging op %0d for frame %0d refused", spec.alloc_id(), op, target));
  endtask

  task wait_list_frame(bit [FRAME_W-1:0] frame);
    while (frame_before(env.model.list_frame[0], frame)) wait_after_tick(0, env.tick_guard_after);
  endtask

  virtual task run();
    port_cfg_t cfg;
    sgn_provisioner plan;
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec race[10];
    int unsigned background_locals[$];
    int unsigned background_onus[$];
    sgn_alloc_spec changed;
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] t0;

    env.start();
    cfg = plain_cfg();
    cfg.overhead[0] = 40;
    cfg.overhead[1] = 120;
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;

    // Background load away from the raced Alloc-IDs and their ONUs
    plan = new(0, cfg);
    // Filtered by hand because find() with a clause on a member queue stops Verilator 5.052.
    foreach (plan.local_pool[i]) if (plan.local_pool[i] >= 16) background_locals.push_back(plan.local_pool[i]);
    foreach (plan.onu_pool[i]) if (plan.onu_pool[i] < 900) background_onus.push_back(plan.onu_pool[i]);
    plan.local_pool = background_locals;
    plan.onu_pool = background_onus;
    plan.max_allocs = 60;
    plan.max_ab_min = 400;
    plan.si_weight = '{10, 60, 30, 0, 0};
    plan.build();
    specs[0] = plan.allocs;
    report_provisioning(0, plan);

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);

    // Raced Alloc-IDs: fixed, ABmin 100, own ONUs, profile 0
    race[1] = sgn_alloc_spec::fixed(0, 1, 901, 0, 100, 8, 8, 0);
    race[2] = sgn_alloc_spec::fixed(0, 2, 902, 0, 100, 8, 8, 0);
    race[3] = sgn_alloc_spec::fixed(0, 3, 903, 0, 100, 6, 2, 3);
    race[4] = sgn_alloc_spec::fixed(0, 4, 904, 0, 100, 20, 20, 0);
    race[5] = sgn_alloc_spec::fixed(0, 5, 905, 0, 100, 20, 20, 0);
    race[6] = sgn_alloc_spec::fixed(0, 6, 906, 0, 100, 8, 8, 0);
    race[7] = sgn_alloc_spec::fixed(0, 7, 907, 0, 100, 8, 8, 0);
    race[8] = sgn_alloc_spec::fixed(0, 8, 908, 1, 100, 8, 8, 0);
    race[9] = sgn_alloc_spec::fixed(0, 9, 909, 0, 100, 1, 1, 0);

    t0 = env.model.list_frame[0] + 3;
    foreach (race[i]) if (race[i] != null && i != 3 && i != 9) stage_at(COMMIT_ACTIVATE, race[i], t0);
    stage_at(COMMIT_ACTIVATE, race[3], t0 + 5);  // lands on the slot walked right after its commit

    // Commits for the frame the slots fire in
    wait_list_frame(t0);
    changed = sgn_alloc_spec::fixed(0, 1, 901, 0, 300, 8, 8, 0);
    stage_at(COMMIT_MODIFY, changed, t0 + 16);  // ABmin only: the event stays
    stage_at(COMMIT_DEACTIVATE, race[2], t0 + 16);
    changed = sgn_alloc_spec::fixed(0, 6, 906, 0, 100, 4, 4, 0);
    stage_at(COMMIT_MODIFY, changed, t0 + 16);  // SImax shortened into the slot being walked
    changed = sgn_alloc_spec::fixed(0, 7, 907, 0, 250, 8, 8, 0);
    stage_at(COMMIT_MODIFY, changed, t0 + 16);
    stage_at(COMMIT_DEACTIVATE, race[7], t0 + 16);
    stage_at(COMMIT_DEACTIVATE, race[8], t0 + 16);
    changed = sgn_alloc_spec::fixed(0, 8, 908, 1, 100, 3, 3, 0);
    stage_at(COMMIT_ACTIVATE, changed, t0 + 16);
    stage_at(COMMIT_ACTIVATE, race[9], t0 + 16);

    wait_list_frame(t0 + 17);
    changed = sgn_alloc_spec::fixed(0, 5, 905, 0, 100, 10, 10, 0);
    stage_at(COMMIT_MODIFY, changed, t0 + 21);  // SImax shortened to a slot not walked yet
    changed = sgn_alloc_spec::fixed(0, 4, 904, 0, 100, 5, 5, 0);
    stage_at(COMMIT_MODIFY, changed, t0 + 29);  // SImax shortened past its deadline

    wait_list_frame(t0 + 36);
    env.finish(ALLOCS_PER_PORT);

    // Outcomes worked from the commit and calendar rules
    expect_grant(0, t0 + 8, race[1], 100, "ABmin before its change");
    expect_grant(0, t0 + 16, race[1], 300, "ABmin committed in the frame its slot fires");
    expect_grant(0, t0 + 8, race[2], 100, "service before deactivation");
    expect_grant(0, t0 + 16, race[2], -1, "deactivated in the frame its slot fires");
    expect_grant(0, t0 + 24, race[2], -1, "after deactivation");
    expect_grant(0, t0 + 5, race[3], 100, "activation landing on the walked slot");
    expect_grant(0, t0 + 7, race[3], 100, "service after the activation frame");
    expect_grant(0, t0 + 20, race[4], 100, "service before SImax shortened");
    for (int unsigned f = 21; f < 29; f++) expect_grant(0, t0 + FRAME_W'(f), race[4], -1, "waiting for its moved event");
    expect_grant(0, t0 + 29, race[4], 100, "event moved into the walked slot");
    expect_grant(0, t0 + 20, race[5], 100, "service before SImax shortened");
    for (int unsigned f = 21; f < 30; f++) expect_grant(0, t0 + FRAME_W'(f), race[5], -1, "waiting for its moved event");
    expect_grant(0, t0 + 30, race[5], 100, "event moved to previous service plus new offset");
    expect_grant(0, t0 + 16, race[6], 100, "SImax shortened in the frame its slot fires");
    expect_grant(0, t0 + 20, race[6], 100, "new SImax after the move");
    expect_grant(0, t0 + 8, race[7], 100, "service before modify and deactivate");
    expect_grant(0, t0 + 16, race[7], -1, "modify then deactivate in one tick");
    expect_grant(0, t0 + 16, race[8], 100, "deactivate then activate in one tick");
    expect_grant(0, t0 + 17, race[8], -1, "new offset after reactivation");
    expect_grant(0, t0 + 19, race[8], 100, "new SImax after reactivation");
    expect_grant(0, t0 + 16, race[9], 100, "activation with offset 1 on the walked slot");
    expect_grant(0, t0 + 17, race[9], 100, "every frame after");
    if (env.model.misses[0][4] != 1) fail($sformatf("alloc 0x004: %0d misses, expected 1", env.model.misses[0][4]));
    if (env.model.misses[0][6] != 1) fail($sformatf("alloc 0x006: %0d misses, expected 1", env.model.misses[0][6]));
    if (env.model.misses[0][5] != 0) fail($sformatf("alloc 0x005: %0d misses, expected 0", env.model.misses[0][5]));
  endtask
endclass

// STALL_PORT
class sgn_test_stall_port extends sgn_fixed_test;
  int unsigned stalled = 2;
  int unsigned stall_frames = 6;

  function new(sgn_env env);
    super.new("stall_port", env);
    cycle_limit = 1_200_000;
  endfunction

  virtual task run();
    sgn_provisioner plan[NUM_PORTS];
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    longint unsigned stall_cycle;
    bit [FRAME_W-1:0] blocked;
    bit [FRAME_W-1:0] resumed;
    bit found;
    bit [FRAME_W-1:0] expected[$];

    env.start();
    for (int unsigned p = 0; p < 4; p++) begin
      port_cfg_t cfg;
      cfg = random_cfg();
      env.write_port_cfg(p, cfg, 1);
      plan[p] = new(p, cfg);
      plan[p].max_allocs = 120;
      plan[p].max_ab_min = 300;
      plan[p].si_weight = '{20, 40, 40, 0, 0};
      plan[p].build();
      specs[p] = plan[p].allocs;
      report_provisioning(p, plan[p]);
      env.scoreboard.miss_target_zero[p] = (p != stalled);
      env.framer[p].ready_percent = $urandom_range(100, 50);
      first[p] = FRAME_W'($urandom);
    end
    env.scoreboard.allow_skip[stalled] = 1;
    env.scoreboard.keep_history = 1;
    start_ports(8'h0F, 4_000, first);
    provision_ports(8'h0F, specs);
    wait_ticks(stalled, 4);

    // Stop draining in the middle of a list
    while (!(env.framer[stalled].in_list() && env.framer[stalled].current.records.size() > 0)) @(env.ctrl.cb);
    env.framer[stalled].stopped = 1;
    stall_cycle = env.now();
    $display("INFO: port %0d stops draining at cycle %0d", stalled, stall_cycle);

    // Commits and walks go on while the port is stalled
    wait_after_tick(stalled, env.tick_guard_after);
    env.modify(specs[stalled][0], 2);
    wait_ticks(stalled, stall_frames);
    env.wait_until(env.framer[stalled].last_tick_cycle + 500);
    resumed = env.model.list_frame[stalled];
    env.framer[stalled].ready_percent = 100;
    env.framer[stalled].stopped = 0;
    $display("INFO: port %0d drains again at cycle %0d, list frame %0d", stalled, env.now(), resumed);

    wait_ticks(stalled, 6);
    env.finish(32);

    // The blocked list and the one behind it stream, the jobs in between are skipped
    found = 0;
    foreach (env.scoreboard.history[stalled][frame]) begin
      if (!found && env.scoreboard.history[stalled][frame].last_cycle > stall_cycle &&
          frame_before(frame, resumed)) begin
        blocked = frame;
        found = 1;
      end
    end
    if (!found) begin
      fail($sformatf("port %0d: no list completed after the stall", stalled));
      return;
    end
    foreach (env.scoreboard.history[stalled][frame])
      if (env.scoreboard.history[stalled][frame].last_cycle > stall_cycle && frame_before(frame, blocked))
        blocked = frame;
    for (bit [FRAME_W-1:0] frame = blocked + 2; frame != resumed; frame++) expected.push_back(frame);
    if (env.scoreboard.skipped_frames[stalled] != expected)
      fail($sformatf("port %0d: skipped frames %p, expected %p (blocked list %0d, resumed at %0d)", stalled,
                     env.scoreboard.skipped_frames[stalled], expected, blocked, resumed));
    if (!env.scoreboard.history[stalled].exists(blocked + 1))
      fail($sformatf("port %0d frame %0d: the list sealed into the second buffer never streamed", stalled,
                     blocked + 1));
    $display("RESULT: stall_port blocked list %0d, skipped %0d jobs, resumed with list %0d", blocked,
             expected.size(), resumed);
  endtask
endclass

// MIN_GRANT_EDGE
class sgn_test_min_grant_edge extends sgn_fixed_test;
  int unsigned edge_frames = 24;
  port_cfg_t cfg;
  sgn_alloc_spec specs[NUM_PORTS][$];
  int unsigned onu_profile[NUM_ONUS];
  bit onu_used[NUM_ONUS];

  function new(sgn_env env);
    super.new("min_grant_edge", env);
    cycle_limit = 1_400_000;
  endfunction

  // Bytes the ledger charges when every Alloc-ID of the port is granted in one list.
  function int unsigned full_list_bytes(port_cfg_t value);
    int unsigned total;
    total = 0;
    foreach (onu_used[o]) if (onu_used[o]) total += value.overhead[onu_profile[o]];
    foreach (specs[0][i])
      total += fixed_request_bytes(specs[0][i].ctx, value) + (specs[0][i].ctx.reporting ? value.report_bytes : 0);
    return total;
  endfunction

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned onu_ids[$];
    int unsigned next_local;
    int unsigned exact[bit [FRAME_W-1:0]];
    int unsigned short_by_one[bit [FRAME_W-1:0]];

    env.start();
    cfg = random_cfg();
    cfg.min_grant = BYTES_W'($urandom_range(48, 8));
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;

    // ONUs over consecutive Alloc-IDs, ABmin around the minimum grant
    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_ids.push_back(i);
    onu_ids.shuffle();
    next_local = 0;
    while (next_local < ALLOCS_PER_PORT) begin
      int unsigned onu;
      int unsigned count;
      onu = onu_ids.pop_front();
      onu_used[onu] = 1;
      onu_profile[onu] = $urandom_range(NUM_PROFILES - 1);
      count = $urandom_range(8, 1);
      for (int unsigned i = 0; i < count && next_local < ALLOCS_PER_PORT; i++) begin
        int ab_min;
        ab_min = int'(cfg.min_grant) + $urandom_range(6) - 3;
        specs[0].push_back(sgn_alloc_spec::fixed(0, next_local, onu, onu_profile[onu], ab_min, 1, 1, 0,
                                                 $urandom_range(9) < 3));
        next_local++;
      end
    end
    specs[0].shuffle();

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    wait_ticks(0, 2);

    // Capacity and minimum grant moved around the full-list total between jobs
    for (int unsigned i = 0; i < edge_frames; i++) begin
      port_cfg_t next;
      int unsigned total;
      int unsigned step;
      bit [FRAME_W-1:0] frame;
      wait_after_tick(0, cfg.cutoff + JOB_BUDGET + 2_000);
      next = cfg;
      if (i % 6 == 5) next.min_grant = BYTES_W'($urandom_range(48, 8));
      total = full_list_bytes(next);
      step = $urandom_range(5);
      case (step)
        0, 1: next.capacity = BYTES_W'(total);
        2: next.capacity = BYTES_W'(total - 1);
        3: next.capacity = BYTES_W'(total + 1);
        default: next.capacity = BYTES_W'(total - $urandom_range(4 * next.min_grant, 2));
      endcase
      env.write_port_cfg(0, next, 0);
      cfg = next;
      frame = env.model.list_frame[0] + 1'b1;
      if (step < 2) exact[frame] = total;
      if (step == 2) short_by_one[frame] = total;
      $display("INFO: list %0d capacity %0d, full list %0d, minimum grant %0d", frame, next.capacity, total,
               next.min_grant);
    end
    wait_ticks(0, 2);
    env.finish(ALLOCS_PER_PORT);

    // Independent edge outcomes
    foreach (exact[frame]) begin
      sgn_grant_list list;
      grant_record_t last;
      list = list_of(0, frame);
      if (list == null) continue;
      last = list.records[list.records.size()-1];
      if (list.records.size() != MAX_RECORDS ||
          last.start + last.size + (last.report ? cfg.report_bytes : 0) != exact[frame])
        fail($sformatf("port 0 frame %0d: capacity equal to the full list (%0d bytes) gave %0d records", frame,
                       exact[frame], list.records.size()));
    end
    foreach (short_by_one[frame]) begin
      sgn_grant_list list;
      list = list_of(0, frame);
      if (list != null && list.records.size() != MAX_RECORDS - 1)
        fail($sformatf("port 0 frame %0d: capacity one byte under the full list gave %0d records", frame,
                       list.records.size()));
    end
    $display("RESULT: min_grant_edge %0d lists at the exact total, %0d one byte short, %0d carried", exact.size(),
             short_by_one.size(), env.scoreboard.carried[0]);
  endtask
endclass

// TICK_JUMP
class sgn_test_tick_jump extends sgn_fixed_test;
  function new(sgn_env env);
    super.new("tick_jump", env);
    cycle_limit = 1_200_000;
  endfunction

  virtual task run();
    sgn_provisioner plan[NUM_PORTS];
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned expected_errors;

    env.start();
    for (int unsigned p = 0; p < 2; p++) begin
      port_cfg_t cfg;
      cfg = random_cfg();
      // A small booking budget on port 0 makes placements pick the least booked frame
      if (p == 0) cfg.gtd_budget = 2_000;
      env.write_port_cfg(p, cfg, 1);
      plan[p] = new(p, cfg);
      plan[p].max_allocs = 100;
      plan[p].max_ab_min = 300;
      plan[p].si_weight = '{20, 50, 30, 0, 0};
      plan[p].build();
      specs[p] = plan[p].allocs;
      report_provisioning(p, plan[p]);
      env.framer[p].ready_percent = $urandom_range(100, 50);
      first[p] = FRAME_W'($urandom);
    end
    env.scoreboard.miss_target_zero[1] = 1;
    start_ports(8'h03, period / 2, first);
    provision_ports(8'h03, specs);
    wait_ticks(0, 3);

    // A lost tick
    wait_after_tick(0, 1_000);
    env.framer[0].drop_ticks = 1;
    $display("INFO: port 0 loses the tick of frame %0d", env.framer[0].next_frame);
    wait_ticks(0, 5);

    // Framer restart with an earlier frame number
    wait_after_tick(0, 1_000);
    env.framer[0].next_frame = env.framer[0].next_frame - FRAME_W'($urandom_range(5_000, 10));
    $display("INFO: port 0 framer restarts at frame %0d", env.framer[0].next_frame);
    wait_ticks(0, 5);

    // Short and long jumps ahead
    wait_after_tick(0, 1_000);
    env.framer[0].next_frame = env.framer[0].next_frame + 3;
    $display("INFO: port 0 jumps to frame %0d", env.framer[0].next_frame);
    wait_ticks(0, 5);
    // Activations committed by the tick of a long jump, whose catch-up walk covers every slot
    wait_after_tick(0, 1_000);
    for (int unsigned i = 0; i < 8; i++) begin
      sgn_alloc_spec spec;
      spec = sgn_alloc_spec::fixed(0, plan[0].local_pool[i], plan[0].onu_pool[i], i % NUM_PROFILES, 64, 4, 1, 3);
      env.activate(spec, 1);
    end
    env.framer[0].next_frame = env.framer[0].next_frame + 2_000;
    $display("INFO: port 0 jumps to frame %0d", env.framer[0].next_frame);
    wait_ticks(0, 6);

    // A tick that repeats the last number walks nothing
    wait_after_tick(0, 1_000);
    env.framer[0].next_frame = env.framer[0].next_frame - 1'b1;
    $display("INFO: port 0 repeats frame %0d", env.framer[0].next_frame);
    wait_ticks(0, 5);

    expected_errors = 5;
    if (env.model.err_count[0][ERR_TICK] != expected_errors)
      fail($sformatf("test setup: %0d tick errors caused, %0d meant", env.model.err_count[0][ERR_TICK],
                     expected_errors));
    env.finish(ALLOCS_PER_PORT);
    $display("RESULT: tick_jump %0d tick errors, %0d lists on port 0 after %0d ticks sent", expected_errors,
             env.scoreboard.lists[0], env.framer[0].ticks_sent);
  endtask
endclass

// OVERHEAD_BOOKING
class sgn_test_overhead_booking extends sgn_fixed_test;
  int unsigned steady_frames = 40;

  function new(sgn_env env);
    super.new("overhead_booking", env);
    cycle_limit = 1_600_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned onu_ids[$];
    bit [FRAME_W-1:0] steady_from;
    int unsigned fewest;
    int unsigned most;

    env.start();
    cfg = plain_cfg();
    cfg.capacity = BYTES_W'(MAX_CAPACITY);
    cfg.gtd_budget = BYTES_W'(139_968);
    cfg.granule_log = '0;
    for (int unsigned i = 0; i < NUM_PROFILES; i++) cfg.overhead[i] = 300;
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;
    env.scoreboard.miss_target_zero[0] = 1;

    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_ids.push_back(i);
    onu_ids.shuffle();
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
      specs[0].push_back(sgn_alloc_spec::fixed(0, a, onu_ids[a], $urandom_range(NUM_PROFILES - 1), 100, 2, 1, 1));
    specs[0].shuffle();

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    wait_ticks(0, 3);
    steady_from = env.model.list_frame[0] + 1'b1;
    wait_ticks(0, steady_frames);
    env.finish(ALLOCS_PER_PORT);

    fewest = MAX_RECORDS;
    most = 0;
    for (bit [FRAME_W-1:0] frame = steady_from; frame != steady_from + FRAME_W'(steady_frames - 1); frame++) begin
      sgn_grant_list list;
      int unsigned count;
      list = list_of(0, frame);
      if (list == null) continue;
      count = list.empty_marker ? 0 : list.records.size();
      if (count < fewest) fewest = count;
      if (count > most) most = count;
    end
    if (env.model.err_count[0][ERR_MISS] != 0)
      fail($sformatf("port 0: %0d SImax misses with overheads booked", env.model.err_count[0][ERR_MISS]));
    $display("RESULT: overhead_booking %0d to %0d bursts per frame, %0d bytes at most, %0d SImax misses", fewest,
             most, env.scoreboard.max_used[0], env.model.err_count[0][ERR_MISS]);
  endtask
endclass

// CUTOFF_SPACING
class sgn_test_cutoff_spacing extends sgn_fixed_test;
  function new(sgn_env env);
    super.new("cutoff_spacing", env);
    cycle_limit = 900_000;
  endfunction

  virtual task run();
    sgn_provisioner plan[NUM_PORTS];
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    longint unsigned base;

    env.start();
    for (int unsigned p = 0; p < 3; p++) begin
      port_cfg_t cfg;
      cfg = random_cfg();
      env.write_port_cfg(p, cfg, 1);
      plan[p] = new(p, cfg);
      plan[p].max_allocs = 150;
      plan[p].max_ab_min = 300;
      plan[p].si_weight = '{20, 40, 40, 0, 0};
      plan[p].build();
      specs[p] = plan[p].allocs;
      report_provisioning(p, plan[p]);
      env.scoreboard.miss_target_zero[p] = 1;
      env.framer[p].ready_percent = $urandom_range(100, 50);
      first[p] = FRAME_W'($urandom);
    end

    // Port 1 cuts off 200 cycles after port 0, port 2 exactly one budget after port 1
    env.enable_ports(8'h07);
    base = env.now() + 2_000;
    env.framer[0].start_ticks(base, first[0], period);
    env.framer[1].start_ticks(base + 200, first[1], period);
    env.framer[2].start_ticks(base + 200 + JOB_BUDGET, first[2], period);
    provision_ports(8'h07, specs);
    wait_ticks(0, 8);
    env.finish(32);

    if (env.model.err_count[1][ERR_SPACING] != env.framer[1].ticks_taken)
      fail($sformatf("port 1: %0d spacing errors expected by the model for %0d cutoffs",
                     env.model.err_count[1][ERR_SPACING], env.framer[1].ticks_taken));
    if (env.model.err_count[0][ERR_SPACING] != 0 || env.model.err_count[2][ERR_SPACING] != 0)
      fail("ports 0 and 2: spacing errors expected by the model");
    $display("RESULT: cutoff_spacing %0d spacing errors on port 1, JOB_CYCLES bound port 0 %0d port 1 %0d",
             env.model.err_count[1][ERR_SPACING], env.scoreboard.max_seal_bound[0],
             env.scoreboard.max_seal_bound[1]);
  endtask
endclass

// OVERRUN
class sgn_test_overrun extends sgn_fixed_test;
  int unsigned overrun_frames = 10;

  function new(sgn_env env);
    super.new("overrun", env);
    cycle_limit = 1_400_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned onu_ids[$];
    int unsigned next_local;
    bit [FRAME_W-1:0] regime_from;
    bit [FRAME_W-1:0] regime_last;

    env.start();
    cfg = random_cfg();
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;

    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_ids.push_back(i);
    onu_ids.shuffle();
    next_local = 0;
    while (next_local < ALLOCS_PER_PORT) begin
      int unsigned onu;
      int unsigned profile;
      int unsigned count;
      onu = onu_ids.pop_front();
      profile = $urandom_range(NUM_PROFILES - 1);
      count = $urandom_range(4, 1);
      for (int unsigned i = 0; i < count && next_local < ALLOCS_PER_PORT; i++) begin
        specs[0].push_back(sgn_alloc_spec::fixed(0, next_local, onu, profile, $urandom_range(64, 16), 1, 1, 0));
        next_local++;
      end
    end
    specs[0].shuffle();

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    wait_ticks(0, 2);

    // Cutoff moved next to the following tick, taken from the next tick on
    wait_after_tick(0, cfg.cutoff + JOB_BUDGET + 2_000);
    cfg.cutoff = CYCLE_W'(period - 200);
    cfg.deadline = CYCLE_W'(period - 100);
    env.write_port_cfg(0, cfg, 0);
    env.tick_guard_after = 4_000;

    wait_ticks(0, 1);
    regime_from = env.model.list_frame[0];
    $display("INFO: port 0 cutoff %0d deadline %0d from list %0d", cfg.cutoff, cfg.deadline, regime_from);

    // Commits staged while jobs overrun
    wait_after_tick(0, 6_000);
    env.modify(specs[0][0], 2);
    env.deactivate(specs[0][1].alloc_id(), 2);
    wait_after_tick(0, 6_000);
    env.activate(specs[0][1], 2);
    wait_ticks(0, overrun_frames);
    regime_last = env.model.list_frame[0];
    env.overrun_expected[0] = int'(FRAME_W'(regime_last - regime_from));

    // The closing checks wait for one more tick of every ticking port, which would overrun again
    env.framer[0].ticking = 0;
    env.finish(64);

    for (bit [FRAME_W-1:0] frame = regime_from; frame != regime_last + 1'b1; frame++) begin
      sgn_grant_list list;
      list = list_of(0, frame);
      if (list != null && !list.late)
        fail($sformatf("port 0 frame %0d: sealed after its deadline but the late flag is clear", frame));
    end
    $display("RESULT: overrun %0d ticks during a running job, lists %0d to %0d late", env.overrun_expected[0],
             regime_from, regime_last);
  endtask
endclass

// FIXED_GUARANTEE
// Fixed-like load admitted by the admission rule (sgn_admission) up to 90% of a GTD_BUDGET equal to
// CAPACITY, with churn that keeps to the rule: timing changes and larger bookings go through activations,
// and a modify keeps SI_MAX and OFFSET and never raises k. No SImax miss and no over-budget placement.
class sgn_test_fixed_guarantee extends sgn_fixed_test;
  int unsigned frames;
  int unsigned port;
  port_cfg_t cfg;
  sgn_provisioner plan;
  sgn_alloc_spec live[$];
  sgn_alloc_spec parked[$];
  int unsigned onu_choices[$];
  real load;
  real load_start;
  real load_low;
  real load_high;
  real load_sum;
  int unsigned load_samples;
  real load_limit;
  int unsigned churn_count[string];
  bit churning;
  sgn_restart_gaps gaps = new();

  function new(sgn_env env);
    super.new("fixed_guarantee", env);
    period = 3_200;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 2_000;
    cycle_limit = longint'(frames + 200) * period + 1_000_000;
  endfunction

  function real cost_of(context_t ctx);
    return sgn_admission::cost(ctx, cfg);
  endfunction

  function real percent(real bytes);
    return 100.0 * bytes / real'(cfg.capacity);
  endfunction

  function int delta_in_order(int wanted);
    int pending;
    if (env.model.shadow[port].size() == 0) return wanted;
    pending = int'(FRAME_W'(env.model.last_target[port] - env.model.list_frame[port]));
    return (pending > wanted) ? pending : wanted;
  endfunction

  // Fresh timing, ABmin, profile and sometimes ONU for an activation, with ABmin cut to the room left so
  // that the load stays near the limit. Returns 0 and keeps the old context when no draw fits.
  function bit redraw(sgn_alloc_spec spec);
    context_t old;
    real old_cost;
    old = spec.ctx;
    old_cost = cost_of(old);
    repeat (8) begin
      int unsigned ab_min;
      int unsigned fit;
      sgn_admission::draw_timing(spec, plan.pick_si_max());
      if ($urandom_range(3) == 0) spec.ctx.profile = PROFILE_W'($urandom_range(NUM_PROFILES - 1));
      if ($urandom_range(4) == 0) spec.ctx.onu_id = ONU_W'(onu_choices[$urandom_range(onu_choices.size() - 1)]);
      ab_min = $urandom_range(plan.max_ab_min, 1);
      fit = sgn_admission::fitting_ab_min(spec.ctx, cfg, load_limit - load + old_cost);
      if (fit > 0 && ab_min > fit) ab_min = fit;
      if (ab_min > sgn_admission::largest_ab_min(spec.ctx, cfg)) ab_min = sgn_admission::largest_ab_min(spec.ctx, cfg);
      spec.ctx.ab_min = BYTES_W'(ab_min);
      if (load - old_cost + cost_of(spec.ctx) <= load_limit) begin
        load += cost_of(spec.ctx) - old_cost;
        return 1;
      end
    end
    spec.ctx = old;
    return 0;
  endfunction

  task churn_once();
    int unsigned draw;
    int unsigned index;
    sgn_alloc_spec spec;
    draw = $urandom_range(99);
    if (draw < 15 && live.size() > 8) begin
      index = $urandom_range(live.size() - 1);
      spec = live[index];
      live.delete(index);
      parked.push_back(spec);
      load -= cost_of(spec.ctx);
      env.deactivate(spec.alloc_id(), delta_in_order($urandom_range(2, 1)));
      churn_count["deactivate"]++;
    end else if (draw < 30 && parked.size() > 0) begin
      index = $urandom_range(parked.size() - 1);
      spec = parked[index];

      // Counted as live while redrawn, so the redraw replaces its old cost
      load += cost_of(spec.ctx);
      if (redraw(spec)) begin
        parked.delete(index);
        live.push_back(spec);
        env.activate(spec, delta_in_order($urandom_range(2, 1)));
        churn_count["reactivate"]++;
      end else begin
        load -= cost_of(spec.ctx);
      end
    end else if (draw < 40) begin
      // Activation of an active Alloc-ID starts a new instance, so its SImax may shrink
      int unsigned old_si_max;
      spec = live[$urandom_range(live.size() - 1)];
      old_si_max = spec.ctx.si_max;
      if (redraw(spec)) begin
        env.activate(spec, delta_in_order($urandom_range(2, 1)));
        gaps.note(spec.local_index, env.model.last_target[port], old_si_max, spec.ctx.si_max);
        churn_count["reactivate in place"]++;
      end
    end else if (draw < 80) begin
      real old_cost;
      spec = live[$urandom_range(live.size() - 1)];
      old_cost = cost_of(spec.ctx);
      sgn_admission::draw_modify(spec, onu_choices);
      load += cost_of(spec.ctx) - old_cost;
      env.modify(spec, delta_in_order($urandom_range(2, 1)));
      churn_count["modify"]++;
    end
  endtask

  // Room left by deactivations and smaller redraws is taken back by raising the ABmin of one live
  // Alloc-ID. A modify may not raise k, so the raise is an activation in place.
  task top_up();
    sgn_alloc_spec spec;
    real old_cost;
    int unsigned fit;
    if (load_limit - load <= 0.002 * real'(cfg.capacity)) return;
    spec = live[$urandom_range(live.size() - 1)];
    old_cost = cost_of(spec.ctx);
    fit = sgn_admission::fitting_ab_min(spec.ctx, cfg, load_limit - load + old_cost);
    if (fit > plan.max_ab_min) fit = plan.max_ab_min;
    if (fit <= spec.ctx.ab_min) return;
    spec.ctx.ab_min = BYTES_W'(fit);
    load += cost_of(spec.ctx) - old_cost;
    env.activate(spec, delta_in_order($urandom_range(2, 1)));
    gaps.note(spec.local_index, env.model.last_target[port], spec.ctx.si_max, spec.ctx.si_max);
    churn_count["top-up activation"]++;
  endtask

  function void sample_load();
    if (load < load_low) load_low = load;
    if (load > load_high) load_high = load;
    load_sum += load;
    load_samples++;
  endfunction

  task churn();
    while (churning) begin
      wait_after_tick(port, env.tick_guard_after + $urandom_range(period - env.tick_guard_after - 400));
      sample_load();
      if (!churning) break;
      churn_once();
      top_up();
    end
  endtask

  function void report_misses();
    int unsigned first_service;
    first_service = 0;
    foreach (env.model.miss_log[port][i]) begin
      miss_event_t miss;
      miss = env.model.miss_log[port][i];
      if (miss.frame == miss.activation_frame) first_service++;
      if (i < 8)
        fail($sformatf("port %0d frame %0d alloc 0x%03h: SImax miss, activated at %0d, SImax %0d offset %0d range %0d booking %0d",
                       port, miss.frame, alloc_id_of(PORT_W'(port), LOCAL_W'(miss.local_index)), miss.activation_frame,
                       miss.ctx.si_max, miss.ctx.offset, miss.ctx.range, booking_amount(miss.ctx, cfg)));
    end
    $display("INFO: %0d of %0d misses on the first service in the activation frame", first_service,
             env.model.miss_log[port].size());
  endfunction

  function void report_budget();
    foreach (env.model.budget_log[port][i]) begin
      budget_event_t over;
      over = env.model.budget_log[port][i];
      if (i < 8)
        fail($sformatf("port %0d list %0d alloc 0x%03h: %s placement with RANGE %0d booked slot %0d at %0d of budget %0d",
                       port, over.frame, alloc_id_of(PORT_W'(port), LOCAL_W'(over.local_index)), over.kind.name(),
                       over.range, over.slot, over.booked, cfg.gtd_budget));
    end
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [AXI_DATA_W-1:0] job_cycles;
    bit [AXI_DATA_W-1:0] count;
    int unsigned ticks_at_start;
    longint unsigned started_at;
    int unsigned misses;
    int unsigned over_budget;

    env.start();
    port = $urandom_range(NUM_PORTS - 1);
    cfg = random_cfg(1_300, 3_000);
    cfg.capacity = BYTES_W'($urandom_range(MAX_CAPACITY, 60_000));
    cfg.gtd_budget = BYTES_W'(sgn_admission::budget(cfg));
    env.write_port_cfg(port, cfg, 1);
    load_limit = sgn_admission::limit(cfg);

    // Short SImax and high rates, so the limit rather than the Alloc-ID count stops admission
    plan = new(port, cfg);
    plan.admission = ADMIT_AVERAGE;
    plan.load_limit = load_limit;
    plan.max_allocs = 480;
    plan.max_ab_min = 6_000;
    plan.max_rate = 1_500.0;
    plan.si_weight = '{10, 45, 27, 10, 8};
    plan.strict_percent = 0;
    plan.reporting_percent = 25;
    plan.other_class_percent = 25;
    plan.mixed_profile_percent = 15;
    plan.build();
    load = sgn_admission::conform(plan.allocs, cfg);
    load_start = load;
    load_low = load;
    load_high = load;
    specs[port] = plan.allocs;
    foreach (plan.allocs[i]) live.push_back(plan.allocs[i]);
    foreach (plan.onus[i]) onu_choices.push_back(plan.onus[i].onu_id);
    report_provisioning(port, plan);
    env.scoreboard.miss_target_zero[port] = 1;
    env.scoreboard.max_failures = 100;
    env.scoreboard.keep_history = 1;
    env.framer[port].ready_percent = $urandom_range(100, 30);
    first = '{default: 0};
    first[port] = FRAME_W'($urandom);

    started_at = env.now();
    start_ports(NUM_PORTS'(1) << port, 0, first);
    provision_ports(NUM_PORTS'(1) << port, specs);
    ticks_at_start = env.framer[port].ticks_sent;
    $display("INFO: port %0d provisioned by list %0d, load %0.0f bytes per frame (%0.1f%% of capacity %0d, GTD_BUDGET %0d), granule %0d, minimum grant %0d, ready %0d%%",
             port, env.model.list_frame[port], load, percent(load), cfg.capacity, cfg.gtd_budget,
             1 << cfg.granule_log, cfg.min_grant, env.framer[port].ready_percent);

    churning = 1;
    fork
      churn();
    join_none
    while (env.framer[port].ticks_sent < ticks_at_start + frames - 4) @(env.framer[port].tick_sent);
    churning = 0;
    wait_ticks(port, 4);
    env.finish(64);

    // Misses and over-budget placements, by the model and at the registers
    env.read_reg(port_reg(port, PREG_JOB_CYCLES), job_cycles);
    misses = env.model.err_count[port][ERR_MISS];
    over_budget = env.model.err_count[port][ERR_BUDGET];
    if (misses != 0) report_misses();
    if (over_budget != 0) begin
      report_budget();
      fail($sformatf("port %0d: %0d over-budget placements under the admission rule", port, over_budget));
    end
    env.read_reg(port_reg(port, PREG_ERR_COUNT0 + 8'(4 * ERR_MISS)), count);
    if (count[ERR_COUNT_W-1:0] != 0) fail($sformatf("port %0d: ERR_MISS count %0d", port, count[ERR_COUNT_W-1:0]));
    env.read_reg(port_reg(port, PREG_ERR_COUNT0 + 8'(4 * ERR_BUDGET)), count);
    if (count[ERR_COUNT_W-1:0] != 0) fail($sformatf("port %0d: ERR_BUDGET count %0d", port, count[ERR_COUNT_W-1:0]));
    if (env.scoreboard.lists[port] < frames)
      fail($sformatf("port %0d: %0d lists checked, fewer than %0d frames", port, env.scoreboard.lists[port], frames));
    foreach (churn_count[kind]) $display("INFO: churn %s %0d", kind, churn_count[kind]);
    gaps.report(env.scoreboard, port);
    $display("INFO: port %0d admitted load in %% of capacity %0d: %0.1f at the start, %0.1f mean, %0.1f lowest, %0.1f highest, %0.1f at the end",
             port, cfg.capacity, percent(load_start), percent(load_sum / real'((load_samples > 0) ? load_samples : 1)),
             percent(load_low), percent(load_high), percent(load));
    $display("RESULT: fixed_guarantee port %0d frames %0d lists %0d records %0d misses %0d (window check %0d) over-budget placements %0d worst JOB_CYCLES %0d late %0d carried %0d load %0.1f%% of capacity at the start, %0.1f%% mean, %0d cycles",
             port, env.framer[port].ticks_sent - ticks_at_start, env.scoreboard.lists[port],
             env.scoreboard.records[port], misses, env.scoreboard.window_misses[port], over_budget, job_cycles[31:16],
             env.scoreboard.late_lists[port], env.scoreboard.carried[port], percent(load_start),
             percent(load_sum / real'((load_samples > 0) ? load_samples : 1)), env.now() - started_at);
  endtask
endclass

// TICK_MERGE
class sgn_test_tick_merge extends sgn_fixed_test;
  localparam int unsigned LOAD_ALLOCS = 480;
  localparam int unsigned CUTOFF = 1_500;
  localparam int unsigned DEADLINE = 11_000;

  port_cfg_t cfg;
  sgn_alloc_spec specs[NUM_PORTS][$];
  int unsigned job_cycles;
  bit [FRAME_W-1:0] expected_skips[$];

  // Alloc-IDs watched through the three cases, each on an ONU of its own
  sgn_alloc_spec due_deactivated;
  sgn_alloc_spec strict_two;
  sgn_alloc_spec walk_activated;
  sgn_alloc_spec merge_activated;
  sgn_alloc_spec merge_deactivated;
  sgn_alloc_spec merge_target;

  function new(sgn_env env);
    super.new("tick_merge", env);
    period = 12_000;
    cycle_limit = 1_200_000;
  endfunction

  task stage_at(bit [1:0] op, sgn_alloc_spec spec, bit [FRAME_W-1:0] target);
    bit accepted;
    env.stage(op, spec.alloc_id(), spec.ctx, 0, accepted, 1, target, 4'hF, op != COMMIT_DEACTIVATE);
    if (!accepted) fail($sformatf("alloc 0x%03h: staging op %0d for frame %0d refused", spec.alloc_id(), op, target));
  endtask

  // The port's next tick, gap cycles after its last one
  task tick_after(longint unsigned gap);
    env.framer[0].next_tick_cycle = env.framer[0].last_tick_cycle + gap;
    wait_ticks(0, 1);
  endtask

  task set_cutoff(int unsigned cutoff, int unsigned deadline);
    cfg.cutoff = CYCLE_W'(cutoff);
    cfg.deadline = CYCLE_W'(deadline);
    env.write_port_cfg(0, cfg, 0);
  endtask

  task expect_activation_frame(sgn_alloc_spec spec, bit [FRAME_W-1:0] frame, string what);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    request_t word;
    env.read_indirect(IND_REQUEST, spec.alloc_id(), (REQUEST_W + 31) / 32, value);
    word = request_t'(value[REQUEST_W-1:0]);
    if (word.activation_frame != frame)
      fail($sformatf("%s: port 0 alloc 0x%03h activation frame expected %0d, seen %0d", what, spec.alloc_id(),
                     frame, word.activation_frame));
  endtask

  task expect_misses(sgn_alloc_spec spec, int unsigned count, string what);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    stat_word_t word;
    env.read_indirect(IND_STATISTICS, spec.alloc_id(), (STAT_W + 31) / 32, value);
    word = stat_word_t'(value[STAT_W-1:0]);
    if (word.misses != count)
      fail($sformatf("%s: port 0 alloc 0x%03h expected %0d misses, seen %0d", what, spec.alloc_id(), count,
                     word.misses));
  endtask

  function void plan_load();
    int unsigned onu;
    int unsigned next_local;
    onu = 0;
    next_local = 0;
    while (next_local < LOAD_ALLOCS) begin
      int unsigned profile;
      int unsigned count;
      profile = $urandom_range(NUM_PROFILES - 1);
      count = $urandom_range(8, 1);
      for (int unsigned i = 0; i < count && next_local < LOAD_ALLOCS; i++) begin
        specs[0].push_back(sgn_alloc_spec::fixed(0, next_local, onu, profile, $urandom_range(120, 16), 1, 1, 0,
                                                 $urandom_range(3) == 0));
        next_local++;
      end
      onu++;
    end
    due_deactivated = sgn_alloc_spec::fixed(0, 500, 1000, 0, 100, 1, 1, 0);
    strict_two = sgn_alloc_spec::fixed(0, 501, 1001, 1, 100, 2, 2, 0);
    walk_activated = sgn_alloc_spec::fixed(0, 502, 1002, 2, 100, 4, 4, 0);
    merge_activated = sgn_alloc_spec::fixed(0, 503, 1003, 3, 100, 3, 3, 0);
    merge_deactivated = sgn_alloc_spec::fixed(0, 504, 1004, 0, 100, 1, 1, 0);
    merge_target = sgn_alloc_spec::fixed(0, 505, 1005, 1, 100, 2, 1, 1);
    specs[0].push_back(due_deactivated);
    specs[0].push_back(strict_two);
    specs[0].push_back(merge_deactivated);
    specs[0].shuffle();
  endfunction

  // Waits until the job of the last tick has surely sealed.
  task settle();
    env.wait_until(env.framer[0].last_tick_cycle + CUTOFF + 2 * job_cycles + 1_000);
  endtask

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [AXI_DATA_W-1:0] data;
    bit [FRAME_W-1:0] dropped_from;
    bit [FRAME_W-1:0] walk_list;
    bit [FRAME_W-1:0] merge_first;
    longint unsigned merge_tick;
    longint unsigned base;

    env.start();
    cfg = random_cfg(CUTOFF, DEADLINE);
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;
    env.scoreboard.allow_skip[0] = 1;
    env.framer[0].ready_percent = $urandom_range(100, 50);
    plan_load();

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    wait_ticks(0, 2);
    env.wait_until(env.framer[0].last_tick_cycle + CUTOFF + 4_000);
    env.read_reg(port_reg(0, PREG_JOB_CYCLES), data);
    job_cycles = data[15:0];
    $display("INFO: %0d records a list, JOB_CYCLES %0d", specs[0].size(), job_cycles);
    if (job_cycles < 400 || job_cycles > 2 * CUTOFF - 400) begin
      fail($sformatf("test setup: JOB_CYCLES %0d leaves no room for the merge timing", job_cycles));
      return;
    end

    // CUTOFFS DROPPED BY THE NEXT TICK
    // Three ticks come before their cutoffs, with no job or commit pending. The Alloc-ID deactivated in
    // between is due from the first of them and must not be granted once jobs run again.
    dropped_from = env.model.list_frame[0] + 1'b1;
    stage_at(COMMIT_DEACTIVATE, due_deactivated, dropped_from + 1'b1);
    set_cutoff(period + 500, period + 800);
    wait_ticks(0, 3);
    env.wait_until(env.framer[0].last_tick_cycle + 1_000);
    set_cutoff(CUTOFF, DEADLINE);
    for (int unsigned i = 0; i < 3; i++) expected_skips.push_back(dropped_from + FRAME_W'(i));
    wait_ticks(0, 1);
    $display("INFO: cutoffs of lists %0d to %0d dropped", dropped_from, dropped_from + 2'd2);
    settle();

    // TICK DURING THE WALK
    // The walk of 480 due events is still running 300 cycles after the tick, so the next tick overruns and
    // drops the cutoff. Its commit and walk follow that walk, at its own list frame.
    walk_list = env.model.list_frame[0] + 2'd2;
    stage_at(COMMIT_ACTIVATE, walk_activated, walk_list);
    wait_ticks(0, 1);
    tick_after(300);
    expected_skips.push_back(walk_list - 1'b1);
    $display("INFO: tick of list %0d 300 cycles after the tick of list %0d", walk_list, walk_list - 1'b1);
    settle();

    // TICK DURING A PENDING COMMIT
    // The first extra tick finds the job running and its commit waits. The second comes while that commit
    // has not started, so both merge into one commit at the newer list frame and one walk of two slots.
    merge_first = env.model.list_frame[0] + 1'b1;
    stage_at(COMMIT_ACTIVATE, merge_activated, merge_first + 1'b1);
    stage_at(COMMIT_DEACTIVATE, merge_deactivated, merge_first + 1'b1);
    stage_at(COMMIT_ACTIVATE, merge_target, merge_first + 2'd2);
    wait_ticks(0, 1);
    base = env.framer[0].last_tick_cycle;
    tick_after(CUTOFF + job_cycles / 4);
    env.model.merge_next[0] = 1;
    env.framer[0].next_tick_cycle = base + CUTOFF + job_cycles / 2;
    wait_ticks(0, 1);
    merge_tick = env.framer[0].last_tick_cycle;
    expected_skips.push_back(merge_first + 1'b1);
    $display("INFO: ticks of lists %0d and %0d during the job of list %0d", merge_first + 1'b1, merge_first + 2'd2,
             merge_first);
    wait_ticks(0, 3);

    env.overrun_expected[0] = 3;
    env.finish(64);

    // Timeline outcomes
    if (env.scoreboard.skipped_frames[0] != expected_skips)
      fail($sformatf("port 0: lists skipped %p, expected %p", env.scoreboard.skipped_frames[0], expected_skips));
    if (env.model.err_count[0][ERR_SKIP] != expected_skips.size())
      fail($sformatf("port 0: %0d skips counted, %0d expected", env.model.err_count[0][ERR_SKIP],
                     expected_skips.size()));
    foreach (env.scoreboard.history[0][frame]) begin
      bit late;
      late = env.scoreboard.history[0][frame].late;
      if (frame == merge_first && !late) fail($sformatf("port 0 frame %0d: not sealed by the next tick but not late", frame));
      if (frame != merge_first && late) fail($sformatf("port 0 frame %0d: late flag set", frame));
    end
    if (list_of(0, merge_first) != null && list_of(0, merge_first).first_valid_cycle <= merge_tick + 8)
      fail($sformatf("test setup: list %0d offered at cycle %0d, before the merging tick at %0d", merge_first,
                     list_of(0, merge_first).first_valid_cycle, merge_tick));

    // Alloc-ID outcomes
    expect_grant(0, dropped_from + 2'd3, due_deactivated, -1, "deactivated while due");
    expect_grant(0, dropped_from + 2'd3, strict_two, fixed_request_bytes(strict_two.ctx, cfg),
                 "due through the dropped cutoffs");
    expect_grant(0, walk_list, walk_activated, fixed_request_bytes(walk_activated.ctx, cfg),
                 "activated at the tick after the overrun");
    expect_activation_frame(walk_activated, walk_list, "commit after the pending walk");
    expect_grant(0, merge_first + 2'd2, merge_activated, fixed_request_bytes(merge_activated.ctx, cfg),
                 "activation merged into the newer commit");
    expect_activation_frame(merge_activated, merge_first + 2'd2, "merged commit");
    expect_misses(merge_activated, 0, "strict activation at the merged list frame");
    expect_grant(0, merge_first + 2'd2, merge_deactivated, -1, "deactivation merged into the newer commit");
    expect_grant(0, merge_first + 2'd2, merge_target, fixed_request_bytes(merge_target.ctx, cfg),
                 "activation for the newer list frame");
    expect_activation_frame(merge_target, merge_first + 2'd2, "merged commit");
    for (int unsigned local_index = 500; local_index <= 505; local_index++) env.check_alloc_state(0, local_index);
    $display("RESULT: tick_merge %0d lists skipped, %0d overruns, %0d SImax misses, late list %0d", expected_skips.size(),
             env.overrun_expected[0], env.model.err_count[0][ERR_MISS], merge_first);
  endtask
endclass
