// RANDOM TRAFFIC ON THE SMALL BUILD
class sgn_gate_traffic_test extends sgn_fixed_test;
  int unsigned frames;
  sgn_provisioner plan[NUM_PORTS];

  // Frames are short, because the netlist runs far slower than the RTL, and their cutoffs are half a
  // frame apart, more than JOB_BUDGET, so that no spacing error is flagged.
  function new(sgn_env env);
    super.new("tb_gate_traffic", env);
    period = 8_000;
    if (!$value$plusargs("FRAMES=%d", frames)) frames = 16;
    cycle_limit = longint'(frames + 24) * period + 200_000;
  endfunction

  // Every service type on four Alloc-IDs, with SImax 1 or the wheel length, and reporting demand
  // well above a small capacity, so that the surplus phase divides it.
  function sgn_provisioner small_plan(int unsigned port, port_cfg_t cfg);
    sgn_provisioner provisioner;
    provisioner = new(port, cfg);
    provisioner.max_allocs = ALLOCS_PER_PORT;
    provisioner.max_allocs_per_onu = 2;
    provisioner.min_rate = 100.0;
    provisioner.max_rate = 3_000.0;
    provisioner.max_ab_min = 400;
    provisioner.max_ab_sur = 1_500;
    provisioner.reporting_class_percent = 60;
    provisioner.other_class_percent = 15;
    provisioner.predictive_percent = 30;
    provisioner.reporting_percent = 50;
    provisioner.si_weight = '{1, 0, 0, 0, 1};
    provisioner.build();
    return provisioner;
  endfunction

  // One surplus modify, and a deactivation with its reactivation two frames later.
  task churn(int unsigned port);
    sgn_alloc_spec spec;
    spec = plan[port].allocs[$urandom_range(plan[port].allocs.size() - 1)];
    wait_after_tick(port, env.tick_guard_after + $urandom_range(1_000));
    spec.ctx.ab_sur = BYTES_W'($urandom_range(plan[port].max_ab_sur));
    spec.ctx.weight = WEIGHT_W'($urandom_range(255, 1));
    spec.ctx.si_min = SI_W'($urandom_range(WHEEL_SLOTS, 1));
    env.modify(spec);

    spec = plan[port].allocs[$urandom_range(plan[port].allocs.size() - 1)];
    wait_after_tick(port, env.tick_guard_after + $urandom_range(1_000));
    env.deactivate(spec.alloc_id());
    wait_ticks(port, 2);
    wait_after_tick(port, env.tick_guard_after);
    env.activate(spec);
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned start_tick;

    env.start();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      cfg = random_cfg(2_000, 6_000);
      cfg.capacity = BYTES_W'($urandom_range(8_000, 3_000));
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(4, 2));
      env.write_port_cfg(p, cfg, 1);
      plan[p] = small_plan(p, cfg);
      specs[p] = plan[p].allocs;
      report_provisioning(p, plan[p]);
      foreach (plan[p].onus[i]) env.framer[p].attach(plan[p].onus[i]);
      env.framer[p].usage_enable = 1;
      env.framer[p].report_enable = 1;
      env.framer[p].loop_delay = cfg.loop_delay;
      env.framer[p].offer_percent = $urandom_range(100, 50);
      env.framer[p].ready_percent = $urandom_range(100, 50);
      first[p] = FRAME_W'(16'hFFFF - $urandom_range(frames / 2));
    end

    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);
    start_tick = env.framer[0].ticks_sent;
    fork
      begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          automatic int unsigned port = p;
          fork
            churn(port);
          join_none
        end
        wait fork;
      end
    join
    while (env.framer[0].ticks_sent < start_tick + frames) @(env.ctrl.cb);
    env.finish(ALLOCS_PER_PORT);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (env.scoreboard.records[p] == 0) fail($sformatf("port %0d: no grant record compared", p));
      if (env.framer[p].reports_taken == 0 || env.model.reports_accepted[p] == 0)
        fail($sformatf("port %0d: no report taken and accepted", p));
      if (env.framer[p].usage_taken == 0) fail($sformatf("port %0d: no usage record taken", p));
      $display("RESULT: tb_gate_traffic port %0d: %0d lists and %0d grant records compared, %0d reports and %0d usage records taken",
               p, env.scoreboard.lists[p], env.scoreboard.records[p], env.framer[p].reports_taken,
               env.framer[p].usage_taken);
    end
    $display("RESULT: tb_gate_traffic %0d AXI4-Lite writes and %0d reads", env.axi.writes, env.axi.reads);
  endtask
endclass
