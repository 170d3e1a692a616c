// SHARED STEPS OF THE INGEST TESTS
virtual class sgn_ingest_test extends sgn_fixed_test;
  int unsigned frames;

  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  // Waits for the port's list of the frame as the framer saw it
  task wait_list(int unsigned port, bit [FRAME_W-1:0] frame);
    longint unsigned give_up;
    give_up = env.now() + 4 * period;
    while (!(env.framer[port].list_seen_valid && env.framer[port].list_seen == frame)) begin
      if (env.now() > give_up) begin
        fail($sformatf("port %0d: list %0d not seen within four frames", port, frame));
        return;
      end
      @(env.ctrl.cb);
    end
  endtask

  // Regression runs are short. A longer run takes +FRAMES=n.
  function void frames_from_plusarg(int unsigned regression_frames);
    if (!$value$plusargs("FRAMES=%d", frames)) frames = regression_frames;
  endfunction

  function sgn_alloc_spec make_spec(int unsigned port, int unsigned local_index, int unsigned onu_id, service_e service,
                                    bit reporting, int unsigned ab_min, int unsigned si_max,
                                    int unsigned ab_sur = 0, int unsigned si_min = 1);
    sgn_alloc_spec spec;
    spec = sgn_alloc_spec::fixed(port, local_index, onu_id, 0, ab_min, si_max, si_max, 0, reporting);
    spec.ctx.service = service;
    spec.ctx.ab_sur = BYTES_W'(ab_sur);
    spec.ctx.si_min = SI_W'(si_min);
    spec.ctx.weight = 1;
    spec.ctx.pred_cap = BYTES_W'(2_000);
    return spec;
  endfunction

  // One ONU per ONU-ID among the specs, each keeping the queues of its Alloc-IDs.
  function void attach_specs(int unsigned port, sgn_alloc_spec specs[$]);
    sgn_onu by_id[int unsigned];
    foreach (specs[i]) begin
      int unsigned id;
      id = specs[i].ctx.onu_id;
      if (!by_id.exists(id)) begin
        by_id[id] = new(port, id);
        by_id[id].profile = specs[i].ctx.profile;
      end
      by_id[id].add(specs[i]);
    end
    foreach (by_id[id]) env.framer[port].attach(by_id[id]);
  endfunction

  function void attach_plan(int unsigned port, sgn_provisioner plan);
    foreach (plan.onus[i]) env.framer[port].attach(plan.onus[i]);
  endfunction

  function void loop_on(int unsigned port, int unsigned delay);
    env.framer[port].usage_enable = 1;
    env.framer[port].report_enable = 1;
    env.framer[port].loop_delay = delay;
  endfunction

  // A block that takes no records fails here rather than passing on fixed grants alone.
  function void expect_ingest(int unsigned port, bit usage, bit reports);
    if (usage && env.framer[port].usage_taken == 0)
      fail($sformatf("port %0d: no usage record taken (%0d offered)", port, env.framer[port].usage_offered));
    if (reports && env.framer[port].reports_taken == 0)
      fail($sformatf("port %0d: no report taken (%0d offered)", port, env.framer[port].reports_offered));
    if (reports && env.model.reports_accepted[port] == 0)
      fail($sformatf("port %0d: reports taken but none accepted by the model", port));
  endfunction

  function ingest_record_t report_record(bit [ALLOC_W-1:0] alloc_id, int unsigned bytes, bit [FRAME_W-1:0] frame);
    ingest_record_t record;
    record = '{usage: 0, alloc_id: alloc_id, frame: frame, default: 0};
    record.bytes = REPORT_W'(bytes);
    return record;
  endfunction

  function ingest_record_t usage_record(bit [ALLOC_W-1:0] alloc_id, int unsigned used, int unsigned idle,
                                        bit [FRAME_W-1:0] frame);
    ingest_record_t record;
    record = '{usage: 1, alloc_id: alloc_id, frame: frame, default: 0};
    record.used = BYTES_W'(used);
    record.idle = BYTES_W'(idle);
    return record;
  endfunction

  // Offers the record so that it reaches the block at about the given cycle.
  task inject_at(int unsigned port, longint unsigned cycle, ingest_record_t record);
    if (cycle > env.now() + 1) env.wait_until(cycle - 1);
    env.framer[port].inject(record);
  endtask

  task wait_taken(int unsigned port, int unsigned limit = 4_000);
    longint unsigned give_up;
    give_up = env.now() + limit;
    while (env.framer[port].waiting() > 0 || env.framer[port].usage_valid || env.framer[port].report_valid) begin
      if (env.now() > give_up) begin
        fail($sformatf("port %0d: %0d records still waiting after %0d cycles", port, env.framer[port].waiting(),
                       limit));
        return;
      end
      @(env.ctrl.cb);
    end
  endtask

  task read_error_count(int unsigned port, err_cause_e cause, output int unsigned count);
    bit [AXI_DATA_W-1:0] data;
    env.read_reg(port_reg(port, PREG_ERR_COUNT0 + 8'(4 * cause)), data);
    count = data[ERR_COUNT_W-1:0];
  endtask

  // Random ports of the eight-port tests: peak admission on the low half, average on the high half.
  function sgn_provisioner mixed_plan(int unsigned port, port_cfg_t cfg, int unsigned max_allocs);
    sgn_provisioner plan;
    plan = new(port, cfg);
    plan.max_allocs = max_allocs;
    plan.reporting_class_percent = 40;
    plan.other_class_percent = 15;
    plan.predictive_percent = 25;
    plan.reporting_percent = 30;
    if (port < NUM_PORTS / 2) begin
      plan.admission = ADMIT_PEAK;
      plan.max_ab_min = 300;
    end else begin
      plan.admission = ADMIT_AVERAGE;
      plan.max_ab_min = 3_000;
      plan.max_rate = 1_000.0;
      plan.si_weight = '{20, 50, 24, 4, 2};
    end
    plan.build();

    // Short SImin, so surplus comes round often enough to see
    foreach (plan.allocs[i])
      if (plan.allocs[i].ctx.service != SVC_FIXED) plan.allocs[i].ctx.si_min = SI_W'($urandom_range(8, 1));
    return plan;
  endfunction

  function void report_loop(int unsigned port);
    $display("INFO: port %0d loop delay %0d, offer %0d%%, ready %0d%%, usage %0d/%0d taken, reports %0d/%0d taken",
             port, env.framer[port].loop_delay, env.framer[port].offer_percent, env.framer[port].ready_percent,
             env.framer[port].usage_taken, env.framer[port].usage_offered, env.framer[port].reports_taken,
             env.framer[port].reports_offered);
  endfunction
endclass

// INGEST_EIGHT_PORTS
class sgn_test_ingest_eight_ports extends sgn_ingest_test;
  sgn_provisioner plan[NUM_PORTS];
  sgn_alloc_spec live[NUM_PORTS][$];
  sgn_alloc_spec parked[NUM_PORTS][$];
  int unsigned churn_count[string];

  function new(sgn_env env);
    super.new("ingest_eight_ports", env);
    period = 30_000;
    frames_from_plusarg(60);
    cycle_limit = longint'(frames + 60) * period + 2_000_000;
  endfunction

  function int delta_in_order(int unsigned port, int wanted);
    int pending;
    if (env.model.shadow[port].size() == 0) return wanted;
    pending = int'(FRAME_W'(env.model.last_target[port] - env.model.list_frame[port]));
    return (pending > wanted) ? pending : wanted;
  endfunction

  // Service and reporting stay, because a record meeting such a modify is judged by either context.
  task churn_once(int unsigned port);
    int unsigned draw;
    int unsigned index;
    sgn_alloc_spec spec;
    draw = $urandom_range(99);
    if (draw < 15 && live[port].size() > 8) begin
      index = $urandom_range(live[port].size() - 1);
      spec = live[port][index];
      live[port].delete(index);
      parked[port].push_back(spec);
      env.deactivate(spec.alloc_id(), delta_in_order(port, $urandom_range(2, 1)));
      churn_count["deactivate"]++;
    end else if (draw < 30 && parked[port].size() > 0) begin
      index = $urandom_range(parked[port].size() - 1);
      spec = parked[port][index];
      parked[port].delete(index);
      live[port].push_back(spec);
      env.activate(spec, delta_in_order(port, $urandom_range(2, 1)));
      churn_count["reactivate"]++;
    end else if (draw < 50) begin
      spec = live[port][$urandom_range(live[port].size() - 1)];
      spec.ctx.ab_sur = BYTES_W'($urandom_range(plan[port].max_ab_sur));
      spec.ctx.weight = WEIGHT_W'($urandom_range(255, 1));
      spec.ctx.si_min = SI_W'($urandom_range(16, 1));
      spec.ctx.pred_cap = BYTES_W'($urandom_range(4_000, 64));
      env.modify(spec, delta_in_order(port, $urandom_range(2, 1)));
      churn_count["modify surplus"]++;
    end
  endtask

  task churn(int unsigned last_tick);
    int unsigned port;
    port = 0;
    while (env.framer[0].ticks_sent < last_tick) begin
      wait_after_tick(port, env.tick_guard_after + $urandom_range(2_000));
      churn_once(port);
      port = (port + 1) % NUM_PORTS;
    end
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned start_tick;

    env.start();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      cfg = random_cfg(12_000, 20_000);
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));
      env.write_port_cfg(p, cfg, 1);
      plan[p] = mixed_plan(p, cfg, $urandom_range(200, 80));
      specs[p] = plan[p].allocs;
      foreach (specs[p][i]) live[p].push_back(specs[p][i]);
      report_provisioning(p, plan[p]);
      attach_plan(p, plan[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].offer_percent = $urandom_range(100, 40);
      env.framer[p].ready_percent = $urandom_range(100, 40);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end

    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);
    start_tick = env.framer[0].ticks_sent;
    $display("INFO: provisioning done at port 0 tick %0d", start_tick);
    churn(start_tick + frames - 8);
    while (env.framer[0].ticks_sent < start_tick + frames) @(env.ctrl.cb);
    env.finish(48);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      expect_ingest(p, 1, 1);
      report_loop(p);
    end
    foreach (churn_count[kind]) $display("INFO: churn %s %0d", kind, churn_count[kind]);
    $display("INFO: %0d frames per port after provisioning", frames);
  endtask
endclass

// INGEST_GUARANTEE
// Reporting assured Alloc-IDs carry most of a guaranteed load admitted by the admission rule
// (sgn_admission) at 90% of the port's capacity, with reports, usage records and churn on top. No SImax
// miss and no over-budget placement are allowed.
class sgn_test_ingest_guarantee extends sgn_ingest_test;
  int unsigned port;
  port_cfg_t cfg;
  sgn_provisioner plan;
  sgn_alloc_spec live[$];
  sgn_alloc_spec parked[$];
  real load;
  real load_limit;
  real load_start;
  real load_low;
  real load_high;
  real load_sum;
  int unsigned load_samples;
  bit churning;
  int unsigned churn_count[string];
  int unsigned onu_choices[$];
  sgn_restart_gaps gaps = new();

  function new(sgn_env env);
    super.new("ingest_guarantee", env);
    period = 4_000;
    frames_from_plusarg(2_000);
    cycle_limit = longint'(frames + 80) * period + 2_000_000;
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

  // New timing and ABmin for an activation. ABmin is cut to the room left, because a draw kept only when
  // it fits would let the load sink below the limit over the run.
  function bit redraw(sgn_alloc_spec spec);
    context_t old;
    real old_cost;
    old = spec.ctx;
    old_cost = cost_of(old);
    repeat (8) begin
      int unsigned ab_min;
      int unsigned fit;
      sgn_admission::draw_timing(spec, plan.pick_si_max());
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
      load += cost_of(spec.ctx);
      if (redraw(spec)) begin
        parked.delete(index);
        live.push_back(spec);
        env.activate(spec, delta_in_order($urandom_range(2, 1)));
        churn_count["reactivate"]++;
      end else begin
        load -= cost_of(spec.ctx);
      end
    end else if (draw < 70) begin
      real old_cost;
      spec = live[$urandom_range(live.size() - 1)];
      old_cost = cost_of(spec.ctx);
      sgn_admission::draw_modify(spec, onu_choices);
      load += cost_of(spec.ctx) - old_cost;
      env.modify(spec, delta_in_order($urandom_range(2, 1)));
      churn_count["modify"]++;
    end
  endtask

  // Raises the ABmin of a few live Alloc-IDs until the load is back at the limit, so a deactivation or a
  // smaller redraw does not leave the port below 90% for long. A modify may not raise k, so each raise is
  // an activation in place.
  task top_up();
    for (int unsigned i = 0; i < 3 && load_limit - load > 0.002 * real'(cfg.capacity); i++) begin
      sgn_alloc_spec spec;
      real old_cost;
      int unsigned fit;
      spec = live[$urandom_range(live.size() - 1)];
      old_cost = cost_of(spec.ctx);
      fit = sgn_admission::fitting_ab_min(spec.ctx, cfg, load_limit - load + old_cost);
      if (fit > plan.max_ab_min) fit = plan.max_ab_min;
      if (fit <= spec.ctx.ab_min) continue;
      spec.ctx.ab_min = BYTES_W'(fit);
      load += cost_of(spec.ctx) - old_cost;
      env.activate(spec, delta_in_order($urandom_range(2, 1)));
      gaps.note(spec.local_index, env.model.last_target[port], spec.ctx.si_max, spec.ctx.si_max);
      churn_count["top-up activation"]++;
    end
  endtask

  function void sample_load();
    if (load < load_low) load_low = load;
    if (load > load_high) load_high = load;
    load_sum += load;
    load_samples++;
  endfunction

  task churn();
    while (churning) begin
      wait_after_tick(port, env.tick_guard_after + $urandom_range(period - env.tick_guard_after - 1_000));
      sample_load();
      if (!churning) break;
      churn_once();
      top_up();
    end
  endtask

  // The plan is drawn against the largest capacity, and the capacity is then cut so that the admitted
  // load is 90% of it. Each cut tightens the largest k the rule allows, so the cut is repeated until the
  // load settles.
  function void cut_capacity();
    int unsigned capacity;
    capacity = MAX_CAPACITY;
    repeat (8) begin
      cfg.capacity = BYTES_W'(capacity);
      load = sgn_admission::conform(plan.allocs, cfg);
      capacity = int'($ceil(load * 100.0 / real'(sgn_admission::LOAD_PERCENT)));
      if (capacity > MAX_CAPACITY) capacity = MAX_CAPACITY;
    end
    cfg.capacity = BYTES_W'(capacity);
    cfg.gtd_budget = BYTES_W'(sgn_admission::budget(cfg));
    load = sgn_admission::conform(plan.allocs, cfg);
    plan.cfg = cfg;
    load_limit = sgn_admission::limit(cfg);
  endfunction

  function void show_misses();
    foreach (env.model.miss_log[port][i]) begin
      miss_event_t miss;
      miss = env.model.miss_log[port][i];
      if (i < 16)
        $display("INFO: port %0d frame %0d alloc 0x%03h: SImax miss, activated at %0d, %s%s SImax %0d offset %0d range %0d booking %0d of capacity %0d",
                 port, miss.frame, alloc_id_of(PORT_W'(port), LOCAL_W'(miss.local_index)), miss.activation_frame,
                 miss.ctx.service.name(), miss.ctx.reporting ? " reporting" : "", miss.ctx.si_max, miss.ctx.offset,
                 miss.ctx.range, booking_amount(miss.ctx, cfg), cfg.capacity);
    end
  endfunction

  function void show_budget();
    foreach (env.model.budget_log[port][i]) begin
      budget_event_t over;
      over = env.model.budget_log[port][i];
      if (i < 16)
        $display("INFO: port %0d list %0d alloc 0x%03h: %s placement with RANGE %0d booked slot %0d at %0d of budget %0d",
                 port, over.frame, alloc_id_of(PORT_W'(port), LOCAL_W'(over.local_index)), over.kind.name(), over.range,
                 over.slot, over.booked, cfg.gtd_budget);
    end
  endfunction

  // Misses in the statistics words of every Alloc-ID the port has used.
  task read_stat_misses(output int unsigned misses);
    misses = 0;
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      bit [IND_WORDS*AXI_DATA_W-1:0] value;
      stat_word_t stat;
      if (!env.scoreboard.track[port][a].ever_active) continue;
      env.read_indirect(IND_STATISTICS, alloc_id_of(PORT_W'(port), LOCAL_W'(a)), (STAT_W + 31) / 32, value);
      stat = stat_word_t'(value[STAT_W-1:0]);
      misses += stat.misses;
    end
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned start_tick;
    int unsigned assured;
    real assured_load;
    int unsigned model_misses;
    int unsigned register_misses;
    int unsigned stat_misses;
    int unsigned model_over_budget;
    int unsigned register_over_budget;

    env.start();
    port = $urandom_range(NUM_PORTS - 1);
    cfg = random_cfg(1_600, 3_600);
    cfg.capacity = BYTES_W'(MAX_CAPACITY);
    cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));

    // Reporting assured Alloc-IDs carry most of the guaranteed load
    plan = new(port, cfg);
    plan.admission = ADMIT_AVERAGE;
    plan.max_allocs = 300;
    plan.max_ab_min = 6_000;
    plan.max_rate = 1_500.0;
    plan.si_weight = '{10, 45, 27, 10, 8};
    plan.reporting_class_percent = 60;
    plan.other_class_percent = 10;
    plan.reporting_percent = 30;
    plan.strict_percent = 0;
    plan.build();
    assured = 0;
    assured_load = 0.0;
    foreach (plan.allocs[i]) begin
      if (plan.allocs[i].ctx.reporting && plan.allocs[i].ctx.service != SVC_FIXED)
        plan.allocs[i].ctx.service = SVC_ASSURED;
      live.push_back(plan.allocs[i]);
    end
    foreach (plan.onus[i]) onu_choices.push_back(plan.onus[i].onu_id);
    cut_capacity();
    foreach (plan.allocs[i]) begin
      if (plan.allocs[i].ctx.service != SVC_ASSURED) continue;
      assured++;
      assured_load += cost_of(plan.allocs[i].ctx);
    end
    env.write_port_cfg(port, cfg, 1);
    load_start = load;
    load_low = load;
    load_high = load;
    specs[port] = plan.allocs;
    report_provisioning(port, plan);
    attach_plan(port, plan);
    loop_on(port, cfg.loop_delay);
    env.framer[port].offer_percent = $urandom_range(100, 60);
    env.framer[port].ready_percent = $urandom_range(100, 50);
    env.scoreboard.miss_target_zero[port] = 1;
    env.scoreboard.max_failures = 100;
    env.scoreboard.keep_history = 1;
    first = '{default: 0};
    first[port] = FRAME_W'($urandom);

    start_ports(NUM_PORTS'(1) << port, 0, first);
    provision_ports(NUM_PORTS'(1) << port, specs);
    start_tick = env.framer[port].ticks_sent;
    $display("INFO: port %0d provisioned by list %0d, capacity %0d, GTD_BUDGET %0d, admitted load %0.1f%% of it, %0d reporting assured of %0d Alloc-IDs carrying %0.1f%%, loop delay %0d",
             port, env.model.list_frame[port], cfg.capacity, cfg.gtd_budget, percent(load), assured, plan.allocs.size(),
             percent(assured_load), cfg.loop_delay);

    churning = 1;
    fork
      churn();
    join_none
    while (env.framer[port].ticks_sent < start_tick + frames - 4) @(env.framer[port].tick_sent);
    churning = 0;
    wait_ticks(port, 4);
    env.finish(ALLOCS_PER_PORT);

    // Misses counted by the model, ERR_MISS and the statistics
    model_misses = env.model.err_count[port][ERR_MISS];
    read_error_count(port, ERR_MISS, register_misses);
    read_stat_misses(stat_misses);
    show_misses();
    if (model_misses != 0) fail($sformatf("port %0d: %0d SImax misses counted by the model", port, model_misses));
    if (register_misses != 0) fail($sformatf("port %0d: ERR_MISS count %0d", port, register_misses));
    if (stat_misses != 0) fail($sformatf("port %0d: %0d SImax misses in the statistics words", port, stat_misses));

    // Over-budget placements, none allowed under the rule
    model_over_budget = env.model.err_count[port][ERR_BUDGET];
    read_error_count(port, ERR_BUDGET, register_over_budget);
    show_budget();
    if (model_over_budget != 0)
      fail($sformatf("port %0d: %0d over-budget placements counted by the model", port, model_over_budget));
    if (register_over_budget != 0) fail($sformatf("port %0d: ERR_BUDGET count %0d", port, register_over_budget));

    expect_ingest(port, 1, 1);
    report_loop(port);
    if (env.scoreboard.lists[port] < frames)
      fail($sformatf("port %0d: %0d lists checked, fewer than %0d frames", port, env.scoreboard.lists[port], frames));
    foreach (churn_count[kind]) $display("INFO: churn %s %0d", kind, churn_count[kind]);
    gaps.report(env.scoreboard, port);
    $display("INFO: port %0d admitted load in %% of capacity %0d: %0.1f at the start, %0.1f mean, %0.1f lowest, %0.1f highest, %0.1f at the end",
             port, cfg.capacity, percent(load_start), percent(load_sum / real'((load_samples > 0) ? load_samples : 1)),
             percent(load_low), percent(load_high), percent(load));
    $display("INFO: SImax misses %0d by the model, %0d by ERR_MISS, %0d in the statistics (window check %0d), over-budget placements %0d, over %0d lists",
             model_misses, register_misses, stat_misses, env.scoreboard.window_misses[port], model_over_budget,
             env.scoreboard.lists[port]);
    $display("RESULT: ingest_guarantee port %0d frames %0d lists %0d misses %0d over-budget placements %0d load %0.1f%% of capacity at the start, %0.1f%% mean, loop delay %0d",
             port, frames, env.scoreboard.lists[port], model_misses, model_over_budget, percent(load_start),
             percent(load_sum / real'((load_samples > 0) ? load_samples : 1)), cfg.loop_delay);
  endtask
endclass

// NONREPORT_FULL_SHORT
// Non-reporting Alloc-IDs polled every frame: a queue fed faster than its grant, one fed exactly its grant
// and one fed a byte less.
class sgn_test_nonreport_full_short extends sgn_ingest_test;
  localparam int unsigned GRANT = 200;

  function new(sgn_env env);
    super.new("nonreport_full_short", env);
    period = 16_000;
    frames_from_plusarg(40);
    cycle_limit = longint'(frames + 40) * period + 1_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    service_e services[3];
    real rates[3];
    int unsigned start_tick;
    bit [IND_WORDS*AXI_DATA_W-1:0] value;

    env.start();
    cfg = plain_cfg();
    cfg.loop_delay = 2;
    cfg.granule_log = 0;
    cfg.min_grant = 16;
    env.write_port_cfg(0, cfg, 1);
    services = '{SVC_ASSURED, SVC_NON_ASSURED, SVC_BEST_EFFORT};
    rates = '{real'(3 * GRANT), real'(GRANT), real'(GRANT - 1)};
    foreach (services[s]) begin
      foreach (rates[r]) begin
        sgn_alloc_spec spec;
        sgn_traffic_cbr source;
        spec = make_spec(0, 3 * s + r, 3 * s + r, services[s], 0, GRANT, 1, 400, 1);
        source = new(rates[r]);
        spec.source = source;
        specs[0].push_back(spec);
      end
    end
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);

    // Bytes that arrived before the first poll would keep the short queue full for hundreds of frames
    foreach (env.framer[0].onus[i])
      foreach (env.framer[0].onus[i].allocs[j]) env.framer[0].onus[i].set_queue(env.framer[0].onus[i].allocs[j].local_index, 0);
    start_tick = env.framer[0].ticks_sent;
    while (env.framer[0].ticks_sent < start_tick + frames) @(env.ctrl.cb);
    env.finish(16);
    expect_ingest(0, 1, 0);

    // Assured ones get no surplus, so their last poll decides the queue state
    for (int unsigned r = 0; r < 3; r++) begin
      request_t seen;
      bit [REPORT_W-1:0] wanted_request;
      bit wanted_empty;
      env.read_indirect(IND_REQUEST, specs[0][r].alloc_id(), (REQUEST_W + 31) / 32, value);
      seen = request_t'(value[REQUEST_W-1:0]);
      wanted_empty = (r == 2);
      wanted_request = wanted_empty ? '0 : '1;
      $display("INFO: alloc 0x%03h fed %0.0f bytes per frame for a grant of %0d: request %0d, queue empty %0b",
               specs[0][r].alloc_id(), rates[r], GRANT, seen.request, seen.queue_empty);
      if (seen.request != wanted_request || seen.queue_empty != wanted_empty)
        fail($sformatf("alloc 0x%03h: request %0d queue empty %0b, expected %0d and %0b", specs[0][r].alloc_id(),
                       seen.request, seen.queue_empty, wanted_request, wanted_empty));
    end
  endtask
endclass

// DEACTIVATE_RACE
// Deactivations meet reports taken before the commit's tick, in the cycles around the commit and later in
// the same frame, while every Alloc-ID has an SImax event in each slot.
class sgn_test_deactivate_race extends sgn_ingest_test;
  localparam int unsigned BEFORE = 5;  // reports taken before the tick
  localparam int unsigned AROUND = 6;  // reports from the tick on, one per cycle
  localparam int unsigned AFTER = 5;  // reports later in the frame
  localparam int unsigned SWEEP = 16;  // cycles covered from the tick
  int unsigned rounds = 4;

  function new(sgn_env env);
    super.new("deactivate_race", env);
    period = 16_000;
    cycle_limit = 6_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec racing[$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;

    env.start();
    cfg = plain_cfg();
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < BEFORE + AROUND + AFTER; i++) begin
      sgn_alloc_spec spec;
      spec = make_spec(0, i, i, (i % 2 == 1) ? SVC_NON_ASSURED : SVC_ASSURED, 1, 100, 1, 2_000, 1);
      specs[0].push_back(spec);
      racing.push_back(spec);
    end

    // Bystanders keep the list busy
    for (int unsigned i = 0; i < 8; i++) specs[0].push_back(make_spec(0, 100 + i, 100 + i, SVC_FIXED, 0, 300, 2));
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);

    for (int unsigned round = 0; round < rounds; round++) begin
      bit [FRAME_W-1:0] target;
      longint unsigned commit_tick;
      int unsigned shift;

      // Reports that make every racing Alloc-ID ask for bytes
      wait_after_tick(0, 800);
      foreach (racing[i])
        env.framer[0].inject(report_record(racing[i].alloc_id(), $urandom_range(5_000, 500), env.framer[0].last_frame));
      wait_taken(0);

      // Deactivation two lists out; its tick is the one after next
      wait_after_tick(0, 800);
      foreach (racing[i]) env.deactivate(racing[i].alloc_id(), 2);
      target = env.model.last_target[0];
      wait_ticks(0, 1);
      commit_tick = env.framer[0].next_tick_cycle;
      shift = round % 3;

      // Taken before the tick: the report waits in the FIFO while the commit is applied
      for (int unsigned i = 0; i < BEFORE; i++)
        inject_at(0, commit_tick - BEFORE - 8 + i,
                  report_record(racing[i].alloc_id(), 4_000, FRAME_W'(env.framer[0].last_frame)));

      // One report per cycle from the tick on, so one of them meets the commit itself
      for (int unsigned i = 0; i < SWEEP; i++)
        inject_at(0, commit_tick + shift + i,
                  report_record(racing[BEFORE + (i + round) % AROUND].alloc_id(), 4_000, FRAME_W'(target - 1'b1)));

      // Later in the commit's frame
      for (int unsigned i = 0; i < AFTER; i++)
        inject_at(0, commit_tick + 2_000 + i,
                  report_record(racing[BEFORE + AROUND + i].alloc_id(), 4_000, FRAME_W'(target - 1'b1)));
      wait_taken(0);
      $display("INFO: round %0d deactivation at list %0d, tick at cycle %0d, reports from %0d cycles before to %0d after",
               round, target, commit_tick, BEFORE + 8, 2_000 + AFTER);

      // Back for the next round
      wait_after_tick(0, 800);
      foreach (racing[i]) env.activate(racing[i], 2);
      wait_ticks(0, 3);
    end
    wait_ticks(0, 3);
    env.finish(64);
    expect_ingest(0, 0, 1);
    $display("INFO: ERR_DROPPED expected %0d with %0d records racing a commit", env.model.err_count[0][ERR_DROPPED],
             env.model.dropped_slack[0]);
  endtask
endclass

// FRAME_WRAP
// Starts just below the 16-bit frame wrap, then moves the frame number on by more than half its range in two
// jumps, so the Alloc-IDs stay active for longer than the activation-frame compare can see.
class sgn_test_frame_wrap extends sgn_ingest_test;
  function new(sgn_env env);
    super.new("frame_wrap", env);
    period = 16_000;
    cycle_limit = 8_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec late_spec[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    bit [FRAME_W-1:0] activation;
    int unsigned reports_before;

    env.start();
    cfg = plain_cfg();
    cfg.loop_delay = 3;
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < 24; i++) begin
      sgn_alloc_spec spec;
      sgn_traffic_cbr source;
      spec = make_spec(0, i, i / 2, service_e'(1 + i % 3), 1, 200, 4, 1_500, 2);
      source = new(real'($urandom_range(600, 50)));
      spec.source = source;
      specs[0].push_back(spec);
    end
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    first = '{default: 0};
    first[0] = 16'hFFE8;
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    activation = env.model.list_frame[0];
    $display("INFO: activated by list %0d", activation);

    // Across the wrap
    while (env.framer[0].next_frame != 16'd24) @(env.framer[0].tick_sent);

    // Two jumps of 0x4400 frames with traffic between them. The jumps count tick errors and SImax misses.
    repeat (2) begin
      wait_after_tick(0, 800);
      env.framer[0].next_frame = env.framer[0].next_frame + 16'h4400;
      $display("INFO: port 0 jumps to frame %0d", env.framer[0].next_frame);
      wait_ticks(0, 12);
    end
    $display("INFO: frame %0d is %0d frames past the activation", env.framer[0].last_frame,
             FRAME_W'(env.framer[0].last_frame - activation));
    reports_before = env.framer[0].reports_taken;

    // A new Alloc-ID after the jumps, and a stale usage record of an earlier instance ahead of its first
    late_spec[0].push_back(make_spec(0, 200, 200, SVC_BEST_EFFORT, 1, 100, 2, 500, 1));
    provision_ports(NUM_PORTS'(1), late_spec);
    activation = env.model.last_target[0];
    wait_after_tick(0, 800);
    env.framer[0].inject(usage_record(late_spec[0][0].alloc_id(), 100, 0, FRAME_W'(activation - 2'd2)));
    env.framer[0].inject(report_record(late_spec[0][0].alloc_id(), 3_000, FRAME_W'(activation - 1'b1)));
    wait_ticks(0, 20);
    env.finish(32);
    expect_ingest(0, 1, 1);
    if (env.framer[0].reports_taken == reports_before) fail("no report taken after the jumps");
    $display("INFO: ERR_TICK %0d ERR_MISS %0d ERR_DROPPED %0d, reports accepted %0d of %0d", env.model.err_count[0][ERR_TICK],
             env.model.err_count[0][ERR_MISS], env.model.err_count[0][ERR_DROPPED], env.model.reports_accepted[0],
             env.framer[0].reports_taken);
  endtask
endclass

// SMALL_REQUEST
// Reporting assured and non-assured Alloc-IDs whose queues stay below the minimum grant.
class sgn_test_small_request extends sgn_ingest_test;
  function new(sgn_env env);
    super.new("small_request", env);
    period = 16_000;
    frames_from_plusarg(80);
    cycle_limit = longint'(frames + 40) * period + 1_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    int unsigned start_tick;
    longint unsigned backlog;

    env.start();
    cfg = plain_cfg();
    cfg.loop_delay = 2;
    cfg.min_grant = 60;
    cfg.granule_log = 3;
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < 16; i++) begin
      sgn_alloc_spec spec;
      sgn_traffic_cbr source;
      int unsigned si_max;
      si_max = $urandom_range(8, 2);
      spec = make_spec(0, i, i, (i % 4 == 3) ? SVC_NON_ASSURED : SVC_ASSURED, 1, 500, si_max, 0, 1);
      spec.ctx.offset = SI_W'($urandom_range(si_max, 1));
      spec.ctx.range = RANGE_W'((si_max - spec.ctx.offset > 7) ? 7 : si_max - spec.ctx.offset);
      source = new(real'($urandom_range(20, 1)) / 2.0);
      spec.source = source;
      specs[0].push_back(spec);
    end
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    start_tick = env.framer[0].ticks_sent;
    while (env.framer[0].ticks_sent < start_tick + frames) @(env.ctrl.cb);
    env.finish(16);
    expect_ingest(0, 1, 1);

    // Nothing stays silenced: every queue keeps draining
    backlog = 0;
    foreach (env.framer[0].onus[i]) begin
      sgn_onu onu;
      onu = env.framer[0].onus[i];
      foreach (onu.queue[a]) begin
        if (onu.queue[a] > backlog) backlog = onu.queue[a];
        if (onu.sent[a] == 0)
          fail($sformatf("alloc 0x%03h: nothing sent of %0d bytes arrived", alloc_id_of(0, LOCAL_W'(a)),
                         onu.arrived[a]));
      end
    end
    if (env.model.raised_to_min[0] == 0) fail("no guaranteed request was raised to the minimum grant");
    $display("INFO: %0d guaranteed requests raised to the minimum grant %0d, largest queue left %0d bytes",
             env.model.raised_to_min[0], cfg.min_grant, backlog);
  endtask
endclass

// INGEST_DROPS
// Every drop cause once or more, with its counter and the interrupt it raises on its own.
class sgn_test_ingest_drops extends sgn_ingest_test;
  int unsigned expected_malformed;
  int unsigned expected_dropped;

  function new(sgn_env env);
    super.new("ingest_drops", env);
    period = 16_000;
    cycle_limit = 4_000_000;
  endfunction

  // Sends one record and checks the two counters of the port and the interrupt.
  task send_and_check(int unsigned port, ingest_record_t record, int unsigned malformed, int unsigned dropped,
                      string what);
    int unsigned seen_malformed;
    int unsigned seen_dropped;
    bit irq_wanted;
    wait_after_tick(port, 800);
    env.framer[port].inject(record);
    wait_taken(port);

    // A record that can be held flags its drop only when a write takes it along, at the latest in the
    // port's next job. The counters are read once the list of that job has been seen.
    if (malformed == 0) begin
      wait_ticks(port, 1);
      wait_list(port, FRAME_W'(env.framer[port].last_frame + 1'b1));
    end
    env.wait_cycles(40);
    expected_malformed += malformed;
    expected_dropped += dropped;
    read_error_count(port, ERR_MALFORMED, seen_malformed);
    read_error_count(port, ERR_DROPPED, seen_dropped);
    irq_wanted = (malformed + dropped) > 0;
    $display("INFO: %s: ERR_MALFORMED %0d ERR_DROPPED %0d irq %b", what, seen_malformed, seen_dropped, env.ctrl.irq);
    if (seen_malformed != expected_malformed || seen_dropped != expected_dropped)
      fail($sformatf("%s: ERR_MALFORMED %0d ERR_DROPPED %0d, expected %0d and %0d", what, seen_malformed,
                     seen_dropped, expected_malformed, expected_dropped));
    if (env.ctrl.irq !== irq_wanted) fail($sformatf("%s: irq %b, expected %b", what, env.ctrl.irq, irq_wanted));

    // Clear the two status bits so the next cause raises the interrupt again
    env.write_reg(port_reg(port, PREG_ERR_STATUS), (1 << ERR_MALFORMED) | (1 << ERR_DROPPED));
    env.wait_cycles(4);
    if (env.ctrl.irq !== 1'b0) fail($sformatf("%s: irq still set after ERR_STATUS was cleared", what));
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec fresh[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    bit [FRAME_W-1:0] frame;
    sgn_alloc_spec assured;
    sgn_alloc_spec fixed;
    sgn_alloc_spec silent;
    sgn_alloc_spec late;

    env.start();
    cfg = plain_cfg();
    env.write_port_cfg(0, cfg, 1);
    assured = make_spec(0, 10, 10, SVC_ASSURED, 1, 200, 4, 0, 1);
    fixed = make_spec(0, 11, 11, SVC_FIXED, 1, 200, 4);
    silent = make_spec(0, 12, 12, SVC_ASSURED, 0, 200, 4);
    specs[0] = '{assured, fixed, silent};
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);

    // Only the two ingest causes raise the interrupt
    env.write_reg(port_reg(0, PREG_ERR_ENABLE), (1 << ERR_MALFORMED) | (1 << ERR_DROPPED));
    env.write_reg(REG_IRQ_ENABLE, 32'h1);
    frame = env.framer[0].last_frame;

    send_and_check(0, report_record(alloc_id_of(3, 10), 500, frame), 1, 0, "report for port 3 on port 0");
    send_and_check(0, usage_record(alloc_id_of(5, 10), 100, 0, frame), 1, 0, "usage for port 5 on port 0");
    send_and_check(0, report_record(alloc_id_of(0, 300), 500, frame), 0, 1, "report for an inactive Alloc-ID");
    send_and_check(0, report_record(fixed.alloc_id(), 500, frame), 0, 1, "report for a fixed Alloc-ID");
    send_and_check(0, report_record(silent.alloc_id(), 500, frame), 0, 1, "report for a non-reporting Alloc-ID");
    send_and_check(0, usage_record(alloc_id_of(0, 301), 120, 8, frame), 0, 0, "usage for an inactive Alloc-ID");
    send_and_check(0, report_record(assured.alloc_id(), 500, env.framer[0].last_frame), 0, 0,
                   "report for a reporting assured Alloc-ID");

    // Framed before the activation while the guard is set
    late = make_spec(0, 20, 20, SVC_BEST_EFFORT, 1, 200, 8, 1_000, 1);
    fresh[0].push_back(late);
    provision_ports(NUM_PORTS'(1), fresh);
    frame = env.model.last_target[0];
    send_and_check(0, report_record(late.alloc_id(), 500, frame - 1'b1), 0, 1, "report framed before the activation");
    send_and_check(0, usage_record(late.alloc_id(), 100, 0, frame - 2'd2), 0, 1, "usage framed before the activation");

    // The first accepted usage record clears the guard, so an older frame passes afterwards
    send_and_check(0, usage_record(late.alloc_id(), 0, 0, frame), 0, 0, "usage of the activation frame");
    send_and_check(0, report_record(late.alloc_id(), 500, frame - 2'd3), 0, 0, "report framed before, guard clear");

    // Both status bits set again, as the closing check expects from nonzero counters
    wait_after_tick(0, 800);
    env.framer[0].inject(report_record(alloc_id_of(1, 0), 500, frame));
    env.framer[0].inject(report_record(alloc_id_of(0, 302), 500, frame));
    wait_taken(0);
    expected_malformed++;
    expected_dropped++;
    wait_ticks(0, 4);
    env.finish(16);
    if (env.framer[0].reports_taken == 0) fail("no report taken");
    $display("INFO: ERR_MALFORMED %0d ERR_DROPPED %0d expected by the test", expected_malformed, expected_dropped);
  endtask
endclass

// INGEST_BACKTOBACK
// Every port offers usage records and reports on both streams in every cycle it can, first with no gaps and
// the grant streams always ready, then with gaps on both sides.
class sgn_test_ingest_backtoback extends sgn_ingest_test;
  function new(sgn_env env);
    super.new("ingest_backtoback", env);
    period = 30_000;
    frames_from_plusarg(24);
    cycle_limit = longint'(frames + 40) * period + 2_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned start_tick;

    env.start();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      cfg = plain_cfg(12_000, 20_000);
      cfg.loop_delay = 2;
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < 160; i++) begin
        sgn_alloc_spec spec;
        sgn_traffic_cbr source;
        spec = make_spec(p, i, i / 2, (i % 4 == 0) ? SVC_FIXED : SVC_ASSURED, 1, 200, 1 + i % 3, 0, 1);
        source = new(real'($urandom_range(400, 20)));
        spec.source = source;
        specs[p].push_back(spec);
      end
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].report_lag = 1;
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end
    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);
    start_tick = env.framer[0].ticks_sent;

    while (env.framer[0].ticks_sent < start_tick + frames / 2) @(env.ctrl.cb);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.framer[p].offer_percent = $urandom_range(70, 30);
      env.framer[p].ready_percent = $urandom_range(80, 30);
    end
    $display("INFO: gaps on from port 0 tick %0d", env.framer[0].ticks_sent);
    while (env.framer[0].ticks_sent < start_tick + frames) @(env.ctrl.cb);
    env.finish(16);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      expect_ingest(p, 1, 1);
      report_loop(p);
      if (env.framer[p].both_taken == 0) fail($sformatf("port %0d: never took a usage record and a report together", p));
    end
  endtask
endclass

// INGEST_RESET
// A reset while records are on the streams, a record offered in the first cycle after reset and one in the
// first cycle after the initialisation sweep.
class sgn_test_ingest_reset extends sgn_ingest_test;
  function new(sgn_env env);
    super.new("ingest_reset", env);
    period = 16_000;
    cycle_limit = 6_000_000;
  endfunction

  task traffic(int unsigned round, output sgn_alloc_spec specs[NUM_PORTS][$]);
    bit [FRAME_W-1:0] first[NUM_PORTS];
    for (int unsigned p = 0; p < 2; p++) begin
      port_cfg_t cfg;
      cfg = plain_cfg(4_000 + 6_000 * p, 12_000 + 2_000 * p);
      cfg.loop_delay = 2;
      env.write_port_cfg(p, cfg, 1);
      specs[p].delete();
      for (int unsigned i = 0; i < 40; i++) begin
        sgn_alloc_spec spec;
        sgn_traffic_cbr source;
        spec = make_spec(p, i, i, (i % 3 == 0) ? SVC_FIXED : SVC_ASSURED, 1, 150, 1 + i % 2, 0, 1);
        source = new(real'($urandom_range(300, 20)));
        spec.source = source;
        specs[p].push_back(spec);
      end
      env.framer[p].onus.delete();
      foreach (env.framer[p].owner[a]) env.framer[p].owner[a] = null;
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].offer_percent = 60;
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end
    start_ports(NUM_PORTS'(3), 0, first);
    provision_ports(NUM_PORTS'(3), specs);
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    longint unsigned released;
    longint unsigned init_seen;
    longint unsigned ready_seen;
    bit [AXI_DATA_W-1:0] status;
    ingest_record_t early;

    env.start();
    traffic(0, specs);
    wait_ticks(0, 6);

    // Reset while records are offered on port 0
    while (!(env.framer[0].usage_valid || env.framer[0].report_valid)) @(env.ctrl.cb);
    $display("INFO: reset at cycle %0d with %0d records waiting on port 0", env.now(), env.framer[0].waiting());
    env.ctrl.rst_n <= 1'b0;
    foreach (env.framer[p]) env.framer[p].reset();
    @(env.ctrl.cb);
    #1;
    foreach (env.framer[p]) env.framer[p].reset();
    repeat (7) @(env.ctrl.cb);
    env.model.reset();
    env.scoreboard.reset();
    env.enabled = '0;

    // Offered in the same cycle that reset ends: nothing may be taken before the sweep has ended
    early = report_record(alloc_id_of(0, 5), 1_000, 16'd0);
    env.framer[0].inject(early);
    env.framer[0].inject(usage_record(alloc_id_of(0, 5), 100, 0, 16'd0));
    env.ctrl.rst_n <= 1'b1;
    @(env.ctrl.cb);
    released = env.now();
    init_seen = 0;
    ready_seen = 0;
    fork
      begin
        do begin
          env.read_reg(REG_STATUS, status);
        end while (!status[0]);
        init_seen = env.now();
      end
      begin
        while (init_seen == 0) begin
          if (ready_seen == 0 && (env.port_vif[0].cb.rpt_ready === 1'b1 || env.port_vif[0].cb.usg_ready === 1'b1))
            ready_seen = env.now();
          @(env.ctrl.cb);
        end
      end
    join

    // The first read that saw INIT_DONE can trail the sweep by one AXI read
    if (ready_seen != 0 && ready_seen + 16 < init_seen)
      fail($sformatf("ready high at cycle %0d, %0d cycles before INIT_DONE was read", ready_seen, init_seen - ready_seen));
    if (env.framer[0].first_take_cycle != 0 && env.framer[0].first_take_cycle < released + 2)
      fail($sformatf("record taken at cycle %0d, in the first cycles after reset", env.framer[0].first_take_cycle));
    wait_taken(0);
    $display("INFO: reset released at cycle %0d, INIT_DONE read at %0d, first record taken at %0d",
             released, init_seen, env.framer[0].first_take_cycle);

    // Right after the sweep, a report for an Alloc-ID the sweep cleared
    env.framer[1].inject(report_record(alloc_id_of(1, 7), 800, 16'd0));
    wait_taken(1);

    // Traffic again on the cleared block
    traffic(1, specs);
    wait_ticks(0, 10);
    env.finish(16);
    expect_ingest(0, 1, 1);
    expect_ingest(1, 1, 1);
  endtask
endclass

// ALLOC-ID WORD ACCESSES BY CAUSE
// Filled by the cause probes of sgn_tb_probes.sv. An op of a job pass is classified where the pass
// issues it and queued per bank, and the bank probe counts its RAM cycles when the op reaches them.
class sgn_word_causes;
  typedef enum int unsigned {
    CAUSE_NONE,
    CAUSE_VISIT_READ,
    CAUSE_VISIT_WRITE,
    CAUSE_VISIT_MERGE,
    CAUSE_LEFTOVER_WRITE,
    CAUSE_FORCED_READ,
    CAUSE_FORCED_WRITE,
    CAUSE_FIXED_READ,
    CAUSE_FIXED_WRITE,
    CAUSE_MISS_READ,
    CAUSE_MISS_WRITE,
    CAUSE_ABSENT_READ,
    CAUSE_ABSENT_WRITE,
    CAUSE_AT_ONCE,
    CAUSE_COLORLESS,
    CAUSE_COMMIT,
    CAUSE_INDIRECT,
    CAUSE_UNMATCHED,
    CAUSE_COUNT
  } cause_e;

  typedef struct {
    cause_e cause;
    ctx_op_e op;
  } engine_op_t;

  // What the walked-node table held for a fixed-pass lookup
  typedef enum int unsigned {
    LOOK_SERVED,
    LOOK_NOT_SERVED,
    LOOK_REFUSED,
    LOOK_ABSENT
  } look_e;

  static longint unsigned accesses[CAUSE_COUNT];
  static engine_op_t engine_ops[NUM_PORTS][$];
  static int unsigned job_serial;
  static int unsigned written[int unsigned];  // job serial + 1 of the last write-back
  static int unsigned forced[int unsigned];  // job serial + 1 of a visit forced by held records
  static cause_e missed[int unsigned];  // write cause of a fixed-pass read that fell back
  static look_e lookups[$];  // in lookup order
  static bit refused[int unsigned];  // served kind of a node whose fill was refused

  static longint unsigned flushes;
  static longint unsigned fills;
  static longint unsigned refused_fills;
  static longint unsigned dropped_unused;
  static int unsigned table_peak;
  static int unsigned table_peak_ports;
  static int unsigned table_depth;

  static function int unsigned key(int unsigned port, int unsigned local_index);
    return port * ALLOCS_PER_PORT + local_index;
  endfunction

  static function void clear();
    foreach (accesses[i]) accesses[i] = 0;
    flushes = 0;
    fills = 0;
    refused_fills = 0;
    dropped_unused = 0;
    table_peak = 0;
    table_peak_ports = 0;
  endfunction

  static function void add(cause_e cause);
    if (sgn_activity_counter::counting) accesses[cause]++;
  endfunction

  static function string label(cause_e cause);
    case (cause)
      CAUSE_VISIT_READ: return "visit read, due or requesting";
      CAUSE_VISIT_WRITE: return "visit write-back";
      CAUSE_VISIT_MERGE: return "visit write-back merged with a colorless grant";
      CAUSE_LEFTOVER_WRITE: return "second write of a leftover recipient";
      CAUSE_FORCED_READ: return "visit forced by a held record, read";
      CAUSE_FORCED_WRITE: return "visit forced by a held record, write-back";
      CAUSE_FIXED_READ: return "fixed-pass word read, Alloc-ID not served from its node";
      CAUSE_FIXED_WRITE: return "fixed-pass word write, Alloc-ID not served from its node";
      CAUSE_MISS_READ: return "fallback, node refused by a full walked-node table, word read";
      CAUSE_MISS_WRITE: return "fallback, node refused by a full walked-node table, word write";
      CAUSE_ABSENT_READ: return "fallback, node not in the walked-node table otherwise, word read";
      CAUSE_ABSENT_WRITE: return "fallback, node not in the walked-node table otherwise, word write";
      CAUSE_AT_ONCE: return "record applied at once, or held records written after the seal";
      CAUSE_COLORLESS: return "colorless pass, companion read and tally";
      CAUSE_COMMIT: return "commit, node bytes merged by a modify included";
      CAUSE_INDIRECT: return "indirect read";
      CAUSE_UNMATCHED: return "unmatched engine op";
      default: return "none";
    endcase
  endfunction

  // Prints the table and returns the word accesses it accounts for
  static function longint unsigned report(string name, int unsigned frames);
    longint unsigned total;
    real per;
    total = 0;
    for (int cause = CAUSE_VISIT_READ; cause < CAUSE_COUNT; cause++) total += accesses[cause];
    for (int cause = CAUSE_VISIT_READ; cause < CAUSE_COUNT; cause++) begin
      if (accesses[cause] == 0 && cause == CAUSE_UNMATCHED) continue;
      per = real'(accesses[cause]) / real'((frames == 0) ? 1 : frames);
      $display("CAUSE: %s word accesses, %s: %0d, %0.2f per port frame", name, label(cause_e'(cause)),
               accesses[cause], per);
    end
    $display("CAUSE: %s word accesses, all causes: %0d, %0.2f per port frame", name, total,
             real'(total) / real'((frames == 0) ? 1 : frames));
    $display("CAUSE: %s delta flushes %0d (statistics accesses)", name, flushes);
    $display("CAUSE: %s walked-node table of %0d entries: highest occupancy %0d (%0d ports), fills %0d, refused fills %0d, entries dropped untaken %0d",
             name, table_depth, table_peak, table_peak_ports, fills, refused_fills, dropped_unused);
    return total;
  endfunction
endclass

// ACTIVITY_SPARSE
// Every port full of provisioned Alloc-IDs with their SImax events running and 5% of them reporting. SRAM
// accesses are compared in total with 4 per due or reporting Alloc-ID plus 64 per port and frame, and the
// engine clock enables with 85% off. The fixed Alloc-IDs have SImax spread from 16 to 512 frames, or all
// the same SImax when one is given.
class sgn_test_activity_sparse extends sgn_ingest_test;
  localparam int unsigned REPORTING = 26;  // 5% of 512
  localparam int unsigned FRAME_ALLOWANCE = 64;
  localparam int unsigned ALLOC_ALLOWANCE = 4;
  int unsigned allocs_per_port = ALLOCS_PER_PORT;
  int unsigned fixed_si_max;
  int unsigned measured_frames;

  function new(sgn_env env, string name = "activity_sparse", int unsigned fixed_si_max = 0);
    super.new(name, env);
    this.fixed_si_max = fixed_si_max;
    period = 60_000;
    frames_from_plusarg(8);
    measured_frames = frames;
    cycle_limit = longint'(frames + 48) * period + 2_000_000;
  endfunction

  // Instance path with its bank and port indices dropped, so each RAM of an engine is one line.
  static function string ram_kind(string path);
    string kind;
    bit inside_index;
    kind = "";
    inside_index = 0;
    for (int c = 0; c < path.len(); c++) begin
      if (path[c] == "[") inside_index = 1;
      else if (path[c] == "]") inside_index = 0;
      else if (!inside_index) kind = {kind, string'(path[c])};
    end
    return kind;
  endfunction

  static function real per_frame(longint unsigned count, int unsigned frames);
    return real'(count) / real'((frames == 0) ? 1 : frames);
  endfunction

  static function void add_frame(ref frame_activity_t sum, input frame_activity_t item);
    sum.due_or_reporting += item.due_or_reporting;
    sum.due += item.due;
    sum.reports += item.reports;
    sum.standing += item.standing;
    sum.reports_applied += item.reports_applied;
    sum.usage_applied += item.usage_applied;
    sum.visits += item.visits;
    sum.fixed_services += item.fixed_services;
    sum.simax_inserts += item.simax_inserts;
    sum.simin_walked += item.simin_walked;
    sum.simin_inserts += item.simin_inserts;
    sum.surplus_grants += item.surplus_grants;
    sum.records += item.records;
    sum.insert_runs += item.insert_runs;
    sum.flushes += item.flushes;
    sum.allocs_granted += item.allocs_granted;
    sum.bursts += item.bursts;
  endfunction

  static function string frame_text(frame_activity_t item);
    return $sformatf({"due %0d, reports accepted %0d, nonzero requests %0d, due or reporting %0d, ",
                      "reports %0d, usage %0d, visits %0d, fixed services %0d, SImax events %0d, ",
                      "SImin events %0d walked %0d posted, insert runs %0d, surplus grants %0d, records %0d, ",
                      "flushes %0d, job of %0d Alloc-IDs in %0d bursts"},
                     item.due, item.reports, item.standing, item.due_or_reporting, item.reports_applied,
                     item.usage_applied, item.visits, item.fixed_services, item.simax_inserts, item.simin_walked,
                     item.simin_inserts, item.insert_runs, item.surplus_grants, item.records, item.flushes,
                     item.allocs_granted, item.bursts);
  endfunction

  static function string frame_average(frame_activity_t sum, int unsigned frames);
    return $sformatf({"due %0.1f, reports accepted %0.1f, nonzero requests %0.1f, due or reporting %0.1f, ",
                      "reports %0.1f, usage %0.1f, visits %0.1f, fixed services %0.1f, SImax events %0.1f, ",
                      "SImin events %0.1f walked %0.1f posted, insert runs %0.1f, surplus grants %0.1f, ",
                      "records %0.1f, flushes %0.2f, job of %0.1f Alloc-IDs in %0.1f bursts"},
                     per_frame(sum.due, frames), per_frame(sum.reports, frames), per_frame(sum.standing, frames),
                     per_frame(sum.due_or_reporting, frames), per_frame(sum.reports_applied, frames),
                     per_frame(sum.usage_applied, frames), per_frame(sum.visits, frames),
                     per_frame(sum.fixed_services, frames), per_frame(sum.simax_inserts, frames),
                     per_frame(sum.simin_walked, frames), per_frame(sum.simin_inserts, frames),
                     per_frame(sum.insert_runs, frames), per_frame(sum.surplus_grants, frames),
                     per_frame(sum.records, frames), per_frame(sum.flushes, frames),
                     per_frame(sum.allocs_granted, frames), per_frame(sum.bursts, frames));
  endfunction

  function sgn_alloc_spec fixed_spec(int unsigned port, int unsigned local_index);
    int unsigned si_max;
    si_max = (fixed_si_max != 0) ? fixed_si_max : $urandom_range(512, 16);
    return make_spec(port, local_index, local_index / 2, SVC_FIXED, 0, 64, si_max);
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    longint unsigned window_start;
    longint unsigned window_end;
    longint unsigned accesses;
    longint unsigned allowance;
    int unsigned frames_counted;
    int unsigned most_allocs;
    int unsigned most_bursts;
    frame_activity_t sum;
    real worst_off;
    string worst_gate;
    longint unsigned per_unit[string];
    longint unsigned per_ram[string];
    string ram;
    int unsigned loop_delay;
    int unsigned cutoff;
    int unsigned deadline;
    longint unsigned word_accesses;
    longint unsigned caused;

    // Loop delay and cutoff of the specification's mix unless given
    if (!$value$plusargs("LOOP_DELAY=%d", loop_delay)) loop_delay = 4;
    if (!$value$plusargs("CUTOFF=%d", cutoff)) cutoff = 12_000;
    deadline = (cutoff + 8_000 > 20_000) ? cutoff + 8_000 : 20_000;
    if (loop_delay < 2 || loop_delay > 8) fail($sformatf("LOOP_DELAY %0d outside 2 to 8", loop_delay));
    if (deadline >= period) fail($sformatf("CUTOFF %0d leaves no deadline within the frame", cutoff));
    $display("INFO: %s at LOOP_DELAY %0d, CUTOFF %0d, DEADLINE %0d", name, loop_delay, cutoff, deadline);

    env.start();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      cfg = plain_cfg(cutoff, deadline);
      cfg.loop_delay = LOOP_DELAY_W'(loop_delay);
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < allocs_per_port; i++) begin
        sgn_alloc_spec spec;
        if (i < REPORTING) begin
          sgn_traffic_cbr source;
          spec = make_spec(p, i, i / 2, service_e'(1 + i % 3), 1, 100, $urandom_range(16, 4), 300, 4);
          source = new(real'($urandom_range(200, 10)));
          spec.source = source;
        end else begin
          spec = fixed_spec(p, i);
        end
        specs[p].push_back(spec);
      end
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end
    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);
    wait_ticks(0, 4);

    // Measurement window of whole frames on port 0
    wait_ticks(0, 1);
    window_start = env.framer[0].last_tick_cycle;
    sgn_activity_counter::clear();
    sgn_word_causes::clear();
    sgn_activity_counter::counting = 1;
    wait_ticks(0, measured_frames);
    sgn_activity_counter::counting = 0;
    window_end = env.framer[0].last_tick_cycle;
    env.finish(16);

    // Allowance over the frames whose tick fell in the window
    allowance = 0;
    frames_counted = 0;
    most_allocs = 0;
    most_bursts = 0;
    sum = '{default: 0};
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      foreach (env.model.activity[p][i]) begin
        frame_activity_t item;
        int unsigned frame_allowance;
        item = env.model.activity[p][i];
        if (item.tick_cycle < window_start || item.tick_cycle >= window_end) continue;
        frame_allowance = ALLOC_ALLOWANCE * item.due_or_reporting + FRAME_ALLOWANCE;
        allowance += frame_allowance;
        add_frame(sum, item);
        frames_counted++;
        if (item.allocs_granted > most_allocs) most_allocs = item.allocs_granted;
        if (item.bursts > most_bursts) most_bursts = item.bursts;
        $display("INFO: port %0d list %0d: %s, allowance %0d", p, item.list_frame, frame_text(item),
                 frame_allowance);
      end
    end

    // Accesses per RAM instance, per kind of RAM and per unit
    accesses = 0;
    word_accesses = 0;
    foreach (sgn_activity_counter::rams[i]) begin
      string path;
      string unit;
      sgn_activity_counter counter;
      counter = sgn_activity_counter::rams[i];
      accesses += counter.count;
      path = counter.path;
      if (ram_kind(path) == "tb_top.u_dut.u_ctx.g_bank.u_word_ram.u_activity_probe") word_accesses += counter.count;
      unit = path.substr(0, path.len() - 1);
      for (int c = 13; c < path.len(); c++) begin
        if (path[c] == ".") begin
          unit = path.substr(0, c - 1);
          break;
        end
      end
      if (per_unit.exists(unit)) per_unit[unit] += counter.count;
      else per_unit[unit] = counter.count;
      ram = ram_kind(path.substr(0, path.len() - 18));
      if (per_ram.exists(ram)) per_ram[ram] += counter.count;
      else per_ram[ram] = counter.count;
      if (counter.count != 0)
        $display("INFO: RAM instance %s accesses %0d, %0.2f per port frame", path.substr(0, path.len() - 18),
                 counter.count, per_frame(counter.count, frames_counted));
    end
    foreach (per_ram[ram])
      if (per_ram[ram] != 0)
        $display("INFO: RAM %s accesses %0d, %0.1f per port frame", ram, per_ram[ram],
                 per_frame(per_ram[ram], frames_counted));
    foreach (per_unit[unit])
      $display("INFO: RAM accesses in %s %0d, %0.1f per port frame", unit, per_unit[unit],
               per_frame(per_unit[unit], frames_counted));
    caused = sgn_word_causes::report(name, frames_counted);
    $display("CAUSE: %s word RAM accesses seen by the RAM probes %0d, %0d not accounted for by a cause", name,
             word_accesses, longint'(word_accesses) - longint'(caused));
    $display("INFO: total over %0d port frames: %s", frames_counted, frame_text(sum));
    $display("INFO: per port frame: %s", frame_average(sum, frames_counted));
    $display("INFO: job size: Alloc-IDs granted worst %0d mean %0.1f, bursts worst %0d mean %0.1f", most_allocs,
             per_frame(sum.allocs_granted, frames_counted), most_bursts, per_frame(sum.bursts, frames_counted));
    $display("RESULT: %s SRAM accesses %0d (%0.1f per port frame) in %0d cycles over %0d port frames, allowance %0d (%0.1f per port frame) from %0d due or reporting Alloc-IDs (%0.1f per port frame)",
             name, accesses, per_frame(accesses, frames_counted), sgn_activity_counter::cycles, frames_counted,
             allowance, per_frame(allowance, frames_counted), sum.due_or_reporting,
             per_frame(sum.due_or_reporting, frames_counted));
    if (sgn_activity_counter::rams.size() == 0) fail("no RAM probe bound");
    if (frames_counted < NUM_PORTS * (measured_frames - 1))
      fail($sformatf("%0d port frames in the window, expected about %0d", frames_counted, NUM_PORTS * measured_frames));
    if (sum.reports == 0 || sum.due == 0) fail("the window holds no accepted report or no due Alloc-ID");
    if (word_accesses == 0) fail("no access of the Alloc-ID word RAMs seen");
    if (sgn_word_causes::accesses[sgn_word_causes::CAUSE_UNMATCHED] != 0)
      fail("an engine op reached its bank out of the order the cause probes saw");
    if (accesses >= allowance)
      fail($sformatf("SRAM accesses %0d, not under the allowance %0d", accesses, allowance));

    // Clock enables over the same window
    worst_off = 100.0;
    worst_gate = "";
    foreach (sgn_activity_counter::gates[i]) begin
      real off;
      string path;
      path = sgn_activity_counter::gates[i].path;
      off = 100.0 * (1.0 - real'(sgn_activity_counter::gates[i].count) / real'(sgn_activity_counter::cycles));
      $display("INFO: clock enable of %s off %0.1f%% of %0d cycles", path.substr(0, path.len() - 16), off,
               sgn_activity_counter::cycles);
      if (off < worst_off) begin
        worst_off = off;
        worst_gate = path;
      end
    end
    if (sgn_activity_counter::gates.size() == 0) fail("no clock-gate probe bound");
    if (worst_off < 85.0) fail($sformatf("clock enable of %s off only %0.1f%% of cycles", worst_gate, worst_off));
    for (int unsigned p = 0; p < NUM_PORTS; p++) expect_ingest(p, 1, 1);
  endtask
endclass

// ACTIVITY_FIXED8
// The same mix with every fixed SImax at 8, which gives about 60 fixed services per port frame.
class sgn_test_activity_fixed8 extends sgn_test_activity_sparse;
  function new(sgn_env env);
    super.new(env, "activity_fixed8", 8);
  endfunction
endclass

// COLORLESS_COMPANION
// A predictive Alloc-ID whose companion is deactivated, reactivated on another ONU and moved back.
class sgn_test_colorless_companion extends sgn_ingest_test;
  function new(sgn_env env);
    super.new("colorless_companion", env);
    period = 16_000;
    cycle_limit = 4_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec predictive;
    sgn_alloc_spec companion;
    sgn_alloc_spec stranger;
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    sgn_traffic_cbr source;
    int unsigned earlier;

    env.start();
    cfg = plain_cfg();
    cfg.loop_delay = 3;
    cfg.granule_log = 2;
    env.write_port_cfg(0, cfg, 1);

    // The companion fills every grant, so its rate estimate climbs to its cap
    predictive = make_spec(0, 1, 1, SVC_ASSURED, 1, 200, 2);
    predictive.ctx.predictive = 1;
    predictive.ctx.companion = 2;
    predictive.ctx.pred_cap = 3_000;
    source = new(150.0);
    predictive.source = source;
    companion = make_spec(0, 2, 1, SVC_FIXED, 0, 100, 1);
    companion.ctx.pred_cap = 1_200;
    source = new(5_000.0);
    companion.source = source;

    // A second predictive Alloc-ID names a companion on another ONU
    stranger = make_spec(0, 3, 3, SVC_ASSURED, 1, 200, 2);
    stranger.ctx.predictive = 1;
    stranger.ctx.companion = 4;
    stranger.ctx.pred_cap = 3_000;
    source = new(150.0);
    stranger.source = source;
    specs[0] = '{predictive, companion, stranger, make_spec(0, 4, 4, SVC_FIXED, 0, 100, 1)};
    specs[0][3].ctx.pred_cap = 1_200;
    source = new(5_000.0);
    specs[0][3].source = source;
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    wait_ticks(0, 12);
    earlier = env.model.colorless_grants[0];

    // Companion gone while the predictive Alloc-ID goes on
    wait_after_tick(0, 800);
    env.deactivate(companion.alloc_id(), 2);
    wait_ticks(0, 8);

    // Back on another ONU: no colorless grant may land inside the predictive Alloc-ID's burst
    wait_after_tick(0, 800);
    companion.ctx.onu_id = 9;
    env.activate(companion, 2);
    wait_ticks(0, 8);

    // Back on the same ONU
    wait_after_tick(0, 800);
    companion.ctx.onu_id = 1;
    env.modify(companion, 2);
    wait_ticks(0, 10);
    env.finish(16);
    expect_ingest(0, 1, 1);
    if (earlier == 0) fail("no colorless grant before the companion was deactivated");
    $display("INFO: colorless grants %0d, %0d of them before the deactivation", env.model.colorless_grants[0], earlier);
  endtask
endclass
