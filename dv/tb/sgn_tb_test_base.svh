// TEST BASE
virtual class sgn_test;
  string name;
  sgn_env env;
  longint unsigned cycle_limit = 2_000_000;

  function new(string name, sgn_env env);
    this.name = name;
    this.env = env;
  endfunction

  pure virtual task run();

  function void fail(string text);
    env.fail(text);
  endfunction
endclass

// SHARED STEPS OF THE FIXED-GRANT TESTS
virtual class sgn_fixed_test extends sgn_test;
  int unsigned period = 16_000;
  sgn_alloc_spec provisioned[NUM_PORTS][$];

  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  // One port set up with plain registers: no overhead surprises, reset cutoff unless given.
  function port_cfg_t plain_cfg(int unsigned cutoff = 4_000, int unsigned deadline = 12_000);
    port_cfg_t cfg;
    cfg = default_port_cfg();
    cfg.cutoff = CYCLE_W'(cutoff);
    cfg.deadline = CYCLE_W'(deadline);
    return cfg;
  endfunction

  function port_cfg_t random_cfg(int unsigned cutoff = 4_000, int unsigned deadline = 12_000);
    sgn_port_setup setup;
    setup = new();
    setup.cutoff = CYCLE_W'(cutoff);
    setup.deadline = CYCLE_W'(deadline);
    if (setup.randomize() == 0) fail("port register set did not randomize");
    return setup.cfg();
  endfunction

  // Ticks start a few thousand cycles out, port p offset by p * spacing.
  task start_ports(bit [NUM_PORTS-1:0] mask, int unsigned spacing, bit [FRAME_W-1:0] first_frame[NUM_PORTS]);
    longint unsigned base;
    env.enable_ports(mask);
    base = env.now() + 2_000;
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      if (mask[p]) env.framer[p].start_ticks(base + p * spacing, first_frame[p], period);
  endtask

  task wait_ticks(int unsigned port, int unsigned count);
    int unsigned target;
    target = env.framer[port].ticks_sent + env.framer[port].ticks_dropped + count;
    while (env.framer[port].ticks_sent + env.framer[port].ticks_dropped < target) @(env.framer[port].tick_sent);
  endtask

  // Waits until the given number of cycles after the port's last tick.
  task wait_after_tick(int unsigned port, longint unsigned cycles);
    wait_ticks(port, 1);
    env.wait_until(env.framer[port].last_tick_cycle + cycles);
  endtask

  // Stages activations, at most one shadow FIFO of them per frame, each for the next list. Returns once
  // the last of them has been committed, with the shadow FIFO empty.
  task provision(int unsigned port, sgn_alloc_spec specs[$]);
    int unsigned index;
    index = 0;
    while (index < specs.size()) begin
      for (int unsigned n = 0; n < SHADOW_DEPTH && index < specs.size(); n++) begin
        env.activate(specs[index], 1);
        provisioned[port].push_back(specs[index]);
        index++;
      end
      wait_after_tick(port, env.tick_guard_after);
    end
  endtask

  // Fills every port of the mask at once.
  // The outer fork keeps wait fork from waiting on the framer threads as well.
  task provision_ports(bit [NUM_PORTS-1:0] mask, sgn_alloc_spec specs[NUM_PORTS][$]);
    fork
      begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          automatic int unsigned port = p;
          if (mask[port])
            fork
              provision(port, specs[port]);
            join_none
        end
        wait fork;
      end
    join
  endtask

  // A list kept by the scoreboard, or null with a failure when it never came.
  function sgn_grant_list list_of(int unsigned port, bit [FRAME_W-1:0] frame);
    if (!env.scoreboard.history[port].exists(frame)) begin
      fail($sformatf("port %0d frame %0d: no list kept", port, frame));
      return null;
    end
    return env.scoreboard.history[port][frame];
  endfunction

  // Size granted to an Alloc-ID in a kept list, -1 when it has no record there.
  function int granted_in(int unsigned port, bit [FRAME_W-1:0] frame, bit [ALLOC_W-1:0] alloc_id);
    sgn_grant_list list;
    list = list_of(port, frame);
    if (list == null || list.empty_marker) return -1;
    foreach (list.records[i]) if (list.records[i].alloc_id == alloc_id) return int'(list.records[i].size);
    return -1;
  endfunction

  function void expect_grant(int unsigned port, bit [FRAME_W-1:0] frame, sgn_alloc_spec spec, int bytes,
                             string what);
    int seen;
    seen = granted_in(port, frame, spec.alloc_id());
    if (seen != bytes)
      fail($sformatf("%s: port %0d frame %0d alloc 0x%03h expected %0s, seen %0s", what, port, frame,
                     spec.alloc_id(), (bytes < 0) ? "no record" : $sformatf("%0d bytes", bytes),
                     (seen < 0) ? "no record" : $sformatf("%0d bytes", seen)));
  endfunction

  function void report_provisioning(int unsigned port, sgn_provisioner plan);
    int unsigned per_kind[string];
    string text;
    foreach (plan.allocs[i]) per_kind[plan.allocs[i].source.kind]++;
    text = "";
    foreach (per_kind[kind]) text = {text, $sformatf(" %s %0d", kind, per_kind[kind])};
    $display("INFO: port %0d provisioned %0d Alloc-IDs on %0d ONUs, %s load %0.0f of limit %0.0f, sources:%s",
             port, plan.allocs.size(), plan.onus.size(), plan.admission.name(), plan.admitted, plan.load_limit,
             text);
  endfunction
endclass
