// SHARED STEPS OF THE SURPLUS TESTS
virtual class sgn_surplus_test extends sgn_ingest_test;
  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  function sgn_alloc_spec contender(int unsigned port, int unsigned local_index, int unsigned onu_id,
                                    int unsigned profile, service_e service, bit reporting, int unsigned ab_min,
                                    int unsigned si_max, int unsigned ab_sur, int unsigned weight,
                                    int unsigned si_min);
    sgn_alloc_spec spec;
    spec = make_spec(port, local_index, onu_id, service, reporting, ab_min, si_max, ab_sur, si_min);
    spec.ctx.profile = PROFILE_W'(profile);
    spec.ctx.weight = WEIGHT_W'(weight);
    return spec;
  endfunction

  function port_cfg_t surplus_cfg(int unsigned capacity, int unsigned granule_log, int unsigned min_grant,
                                  int unsigned overhead, int unsigned cutoff, int unsigned deadline);
    port_cfg_t cfg;
    cfg = plain_cfg(cutoff, deadline);
    cfg.capacity = BYTES_W'(capacity);
    cfg.granule_log = GRANULE_LOG_W'(granule_log);
    cfg.min_grant = BYTES_W'(min_grant);
    foreach (cfg.overhead[i]) cfg.overhead[i] = OVERHEAD_W'(overhead);
    cfg.loop_delay = 2;
    return cfg;
  endfunction

  // Bytes of an Alloc-ID in a list, 0 when it has no record there.
  function int unsigned bytes_in(sgn_grant_list list, int unsigned local_index);
    if (list == null || list.empty_marker) return 0;
    foreach (list.records[i])
      if (list.records[i].kind == REC_DATA && list.records[i].alloc_id[LOCAL_W-1:0] == local_index)
        return list.records[i].size;
    return 0;
  endfunction

  function int onu_in(sgn_grant_list list, int unsigned local_index);
    if (list == null || list.empty_marker) return -1;
    foreach (list.records[i])
      if (list.records[i].kind == REC_DATA && list.records[i].alloc_id[LOCAL_W-1:0] == local_index)
        return int'(list.records[i].onu_id);
    return -1;
  endfunction

  // Capacity that the list leaves unused.
  function int unsigned unassigned(sgn_grant_list list, port_cfg_t cfg);
    int unsigned end_byte;
    end_byte = 0;
    if (!list.empty_marker)
      foreach (list.records[i]) begin
        int unsigned stop;
        stop = list.records[i].start + list.records[i].size + (list.records[i].report ? cfg.report_bytes : 0);
        if (stop > end_byte) end_byte = stop;
      end
    return int'(cfg.capacity) - end_byte;
  endfunction

  function int unsigned base_grant(sgn_alloc_spec spec, port_cfg_t cfg);
    return fixed_request_bytes(spec.ctx, cfg);
  endfunction

  // A strictly periodic Alloc-ID (offset = SImax, range 0) that is never refused is polled in its activation
  // list frame and every SImax frames after it.
  function bit polled_in(int unsigned port, sgn_alloc_spec spec, bit [FRAME_W-1:0] frame);
    bit [FRAME_W-1:0] since;
    since = frame - env.model.request[port][spec.local_index].activation_frame;
    return int'(since) % int'(spec.ctx.si_max) == 0;
  endfunction

  // Waits for the list of the given frame.
  task wait_list(int unsigned port, bit [FRAME_W-1:0] frame);
    longint unsigned give_up;
    give_up = env.now() + 4 * period + 100_000;
    while (!env.scoreboard.history[port].exists(frame)) begin
      if (env.now() > give_up) begin
        fail($sformatf("port %0d frame %0d: list never came", port, frame));
        return;
      end
      @(env.ctrl.cb);
    end
  endtask
endclass

// SURPLUS_HEADROOM
// 512 reporting Alloc-IDs per port, due every frame, so every list holds 512 records and every phase of the
// job is as long as it gets.
class sgn_test_surplus_headroom extends sgn_surplus_test;
  int unsigned full_frames = 8;

  function new(sgn_env env);
    super.new("surplus_headroom", env);
    period = 30_000;
    cycle_limit = 6_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] full_from[NUM_PORTS];
    int unsigned worst_register[NUM_PORTS];

    env.start();
    env.scoreboard.keep_history = 1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      int unsigned onus[$];
      cfg = surplus_cfg(MAX_CAPACITY, $urandom_range(2), 16, $urandom_range(80, 20), 6_000, 6_000 + JOB_BUDGET);
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(4, 2));
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned o = 0; o < NUM_ONUS; o++) onus.push_back(o);
      onus.shuffle();
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
        sgn_alloc_spec spec;
        sgn_traffic_cbr source;
        service_e service;
        service = service_e'(1 + a % 3);
        spec = contender(p, a, onus[a / 8], (a / 8) % NUM_PROFILES, service, 1, 32, 1, 400, $urandom_range(8, 1), 1);
        source = new(real'($urandom_range(500, 150)));
        spec.source = source;
        specs[p].push_back(spec);
      end
      specs[p].shuffle();
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end

    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);
    for (int unsigned p = 0; p < NUM_PORTS; p++) full_from[p] = env.model.list_frame[p] + 6;
    wait_ticks(0, full_frames + 8);
    env.finish(64);

    // Every port, its slowest job
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      bit [AXI_DATA_W-1:0] job_cycles;
      int unsigned full;
      env.read_reg(port_reg(p, PREG_JOB_CYCLES), job_cycles);
      worst_register[p] = job_cycles[31:16];
      full = 0;
      for (bit [FRAME_W-1:0] frame = full_from[p]; frame != full_from[p] + FRAME_W'(full_frames); frame++) begin
        sgn_grant_list list;
        list = list_of(p, frame);
        if (list == null) continue;
        if (list.records.size() != MAX_RECORDS)
          fail($sformatf("port %0d frame %0d: %0d records, expected %0d", p, frame, list.records.size(), MAX_RECORDS));
        else full++;
      end
      $display("INFO: headroom port %0d: worst JOB_CYCLES %0d (register, upper half), worst cutoff to first beat %0d (testbench count), %0d full lists of %0d records, budget %0d",
               p, worst_register[p], env.scoreboard.max_seal_bound[p], full, MAX_RECORDS, JOB_BUDGET);
      if (worst_register[p] > JOB_BUDGET)
        fail($sformatf("port %0d: worst job %0d cycles from cutoff to seal, budget %0d", p, worst_register[p],
                       JOB_BUDGET));
      if (worst_register[p] == 0) fail($sformatf("port %0d: JOB_CYCLES reads 0", p));
      expect_ingest(p, 1, 1);
    end
  endtask
endclass

// SURPLUS_SATURATION
// Every class at once with more demand than capacity. The ledger remainder left after the leftover pass is
// the figure of interest.
class sgn_test_surplus_saturation extends sgn_surplus_test;
  int unsigned steady_frames = 200;

  function new(sgn_env env);
    super.new("surplus_saturation", env);
    period = 8_000;
    cycle_limit = longint'(steady_frames + 80) * period + 2_000_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] steady_from;
    int unsigned onu_profile[int unsigned];
    int unsigned bound;
    int unsigned worst;
    longint unsigned sum;
    int unsigned counted;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = surplus_cfg(40_000, 3, 32, 0, 2_500, 7_000);
    cfg.overhead[0] = 48;
    cfg.overhead[1] = 96;
    cfg.overhead[2] = 160;
    cfg.overhead[3] = 256;
    cfg.report_bytes = 4;
    env.write_port_cfg(0, cfg, 1);

    // 80 Alloc-IDs on 20 ONUs: fixed, assured, and both surplus tiers reporting and not
    for (int unsigned a = 0; a < 80; a++) begin
      sgn_alloc_spec spec;
      sgn_traffic_cbr source;
      int unsigned onu;
      onu = 300 + a % 20;
      if (!onu_profile.exists(onu)) onu_profile[onu] = $urandom_range(NUM_PROFILES - 1);
      case (a % 5)
        0: begin
          spec = sgn_alloc_spec::fixed(0, a, onu, onu_profile[onu], $urandom_range(300, 40), 4, 4, 0, 0);
        end
        1: spec = contender(0, a, onu, onu_profile[onu], SVC_ASSURED, 1, 200, 2, 0, 1, 1);
        2: spec = contender(0, a, onu, onu_profile[onu], SVC_NON_ASSURED, 1'(a % 2), 100, 2, $urandom_range(6_000, 1_000),
                            $urandom_range(16, 1), 1);
        default:
        spec = contender(0, a, onu, onu_profile[onu], SVC_BEST_EFFORT, 1'(a % 2), 64, 4, $urandom_range(6_000, 1_000),
                         $urandom_range(16, 1), 1);
      endcase
      source = new(2_000.0);
      spec.source = source;
      specs[0].push_back(spec);
    end
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    steady_from = env.model.list_frame[0] + 8;
    wait_ticks(0, steady_frames + 10);
    env.finish(80);

    bound = 0;
    foreach (onu_profile[onu]) if (cfg.overhead[onu_profile[onu]] > bound) bound = cfg.overhead[onu_profile[onu]];
    bound += cfg.min_grant;
    worst = 0;
    sum = 0;
    counted = 0;
    for (bit [FRAME_W-1:0] frame = steady_from; frame != steady_from + FRAME_W'(steady_frames); frame++) begin
      sgn_grant_list list;
      int unsigned left;
      list = list_of(0, frame);
      if (list == null) continue;
      left = unassigned(list, cfg);
      if (left >= bound)
        fail($sformatf("port 0 frame %0d: %0d bytes unassigned at saturation, limit %0d", frame, left, bound));
      if (left > worst) worst = left;
      sum += left;
      counted++;
    end
    if (counted == 0) fail("no saturated list was checked");
    else
      $display("INFO: saturation port 0: unassigned bytes per frame worst %0d mean %0.1f over %0d frames, limit %0d (largest overhead in use plus the minimum grant)",
               worst, real'(sum) / real'(counted), counted, bound);
    expect_ingest(0, 1, 1);
  endtask
endclass

// SURPLUS_FAIRNESS
// 64 saturated best-effort Alloc-IDs of equal weight, four per ONU over 16 ONUs. They are polled every
// fourth frame, so in most frames the ONU overheads are settled in the surplus tier itself.
class sgn_test_surplus_fairness extends sgn_surplus_test;
  int unsigned measured_frames;

  function new(sgn_env env);
    super.new("surplus_fairness", env);
    period = 4_000;
    if (!$value$plusargs("FRAMES=%d", measured_frames)) measured_frames = 1_000;
    cycle_limit = longint'(measured_frames + 60) * period + 2_000_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] from;
    longint unsigned total[ALLOCS_PER_PORT];
    longint unsigned fewest;
    longint unsigned most;
    real mean;
    real spread;
    int unsigned base;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = surplus_cfg(MAX_CAPACITY, 2, 16, 100, 1_500, 3_800);
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned a = 0; a < 64; a++)
      specs[0].push_back(contender(0, 2 * a + 1, 40 + a / 4, 0, SVC_BEST_EFFORT, 0, 64, 4, 8_000, 3, 1));
    base = base_grant(specs[0][0], cfg);

    // No ONU keeps their queues, so every usage record comes back full and each stays backlogged
    env.framer[0].usage_enable = 1;
    env.framer[0].loop_delay = cfg.loop_delay;
    env.scoreboard.miss_target_zero[0] = 1;

    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    from = env.model.list_frame[0] + 8;
    wait_ticks(0, measured_frames + 12);
    env.finish(64);

    // Surplus is what a list gives beyond the base grant of a poll
    foreach (total[a]) total[a] = 0;
    for (bit [FRAME_W-1:0] frame = from; frame != from + FRAME_W'(measured_frames); frame++) begin
      sgn_grant_list list;
      list = list_of(0, frame);
      if (list == null) continue;
      foreach (specs[0][i]) begin
        int unsigned bytes;
        bytes = bytes_in(list, specs[0][i].local_index);
        if (polled_in(0, specs[0][i], frame)) begin
          if (bytes < base) fail($sformatf("port 0 frame %0d alloc %0d: poll of %0d bytes, base grant %0d", frame,
                                           specs[0][i].local_index, bytes, base));
          else bytes -= base;
        end
        total[specs[0][i].local_index] += bytes;
      end
    end
    fewest = '1;
    most = 0;
    mean = 0.0;
    foreach (specs[0][i]) begin
      longint unsigned surplus;
      surplus = total[specs[0][i].local_index];
      if (surplus < fewest) fewest = surplus;
      if (surplus > most) most = surplus;
      mean += real'(surplus) / 64.0;
    end
    spread = (fewest == 0) ? 100.0 : 100.0 * real'(most - fewest) / real'(fewest);
    $display("INFO: fairness port 0: 64 best-effort Alloc-IDs over %0d frames received %0d to %0d surplus bytes, mean %0.0f, spread %0.3f%% of the smallest",
             measured_frames, fewest, most, mean, spread);
    if (spread > 1.0) fail($sformatf("surplus of equal best-effort Alloc-IDs spreads %0.3f%%, limit 1%%", spread));
    if (most == 0) fail("no surplus was granted");
  endtask
endclass

// SURPLUS_WEIGHTED
// Port 0: an overloaded non-assured tier with weights 1 to 64 and a best-effort tier that must get nothing.
// Port 1: a small non-assured tier that fits, then an overloaded best-effort tier with weights. Each share is
// checked against the ceiling of the model, and that ceiling against the remainder seen in the list.
class sgn_test_surplus_weighted extends sgn_surplus_test;
  int unsigned measured_frames = 60;
  int unsigned weights[12] = '{1, 2, 3, 4, 6, 8, 12, 16, 24, 32, 48, 64};
  sgn_alloc_spec specs[NUM_PORTS][$];
  port_cfg_t cfg[NUM_PORTS];
  int unsigned frames_checked[NUM_PORTS];
  real worst_deviation[NUM_PORTS];  // share over weight against the ceiling, in granules

  function new(sgn_env env);
    super.new("surplus_weighted", env);
    period = 8_000;
    cycle_limit = longint'(measured_frames + 60) * period + 2_000_000;
  endfunction

  function int unsigned share(port_cfg_t value, sgn_alloc_spec spec, longint unsigned ceiling);
    longint unsigned part;
    int unsigned rounded;
    part = ceiling * spec.ctx.weight;
    if (part > spec.ctx.ab_sur) part = spec.ctx.ab_sur;
    rounded = int'(round_down_granule(BYTES_W'(part), value.granule_log));
    return (rounded < value.min_grant) ? 0 : rounded;
  endfunction

  // One list: surplus of each contender is its bytes less its base grant, every ONU is already open.
  function void check_list(int unsigned port, bit [FRAME_W-1:0] frame, int unsigned tier);
    sgn_grant_list list;
    longint unsigned ceiling;
    longint unsigned total_at;
    longint unsigned total_above;
    int unsigned before_surplus;
    int unsigned room;
    int unsigned extra;
    list = list_of(port, frame);
    if (list == null) return;
    ceiling = env.model.surplus_model[port].ceiling[tier];
    if (!env.model.surplus_model[port].overloaded[tier]) begin
      fail($sformatf("port %0d frame %0d: tier %0d not in overload", port, frame, tier));
      return;
    end

    // Remainder at the tier start as the list shows it: burst overheads, base grants, and for the
    // best-effort tier the non-assured surplus, which fits whole
    begin
      int unsigned onus_seen[int unsigned];
      foreach (list.records[i]) onus_seen[list.records[i].onu_id] = 1;
      before_surplus = onus_seen.size() * cfg[port].overhead[0];
    end
    foreach (specs[port][i]) begin
      before_surplus += base_grant(specs[port][i], cfg[port]);
      if (tier == 1 && specs[port][i].ctx.service == SVC_NON_ASSURED)
        before_surplus += bytes_in(list, specs[port][i].local_index) - base_grant(specs[port][i], cfg[port]);
    end
    room = cfg[port].capacity - before_surplus;

    // Shares at the ceiling, then what the leftover pass added
    total_at = 0;
    total_above = 0;
    extra = 0;
    foreach (specs[port][i]) begin
      sgn_alloc_spec spec;
      int unsigned got;
      int unsigned expected;
      spec = specs[port][i];
      got = bytes_in(list, spec.local_index) - base_grant(spec, cfg[port]);
      if (spec.ctx.service == SVC_BEST_EFFORT && tier == 0) begin
        if (got != 0)
          fail($sformatf("port %0d frame %0d alloc %0d: %0d best-effort surplus bytes with the non-assured tier in overload",
                         port, frame, spec.local_index, got));
        continue;
      end
      if (spec.ctx.service != ((tier == 0) ? SVC_NON_ASSURED : SVC_BEST_EFFORT)) continue;
      expected = share(cfg[port], spec, ceiling);
      total_at += expected;
      total_above += share(cfg[port], spec, ceiling + 1);
      if (got < expected)
        fail($sformatf("port %0d frame %0d alloc %0d weight %0d: %0d surplus bytes, under the share %0d at ceiling %0d",
                       port, frame, spec.local_index, spec.ctx.weight, got, expected, ceiling));
      else begin
        extra += got - expected;
        if (got == expected) begin
          real deviation;
          deviation = (real'(ceiling) * real'(spec.ctx.weight) - real'(got)) / real'(1 << cfg[port].granule_log);
          if (deviation < 0.0) deviation = -deviation;
          if (deviation > worst_deviation[port]) worst_deviation[port] = deviation;
        end
      end
    end
    if (total_at > room || total_above <= room)
      fail($sformatf("port %0d frame %0d: ceiling %0d gives %0d bytes and %0d one above, remainder %0d", port, frame,
                     ceiling, total_at, total_above, room));
    if (total_at + extra > room)
      fail($sformatf("port %0d frame %0d: %0d surplus bytes granted, remainder %0d", port, frame, total_at + extra,
                     room));
    frames_checked[port]++;
  endfunction

  // Follows the lists as they come, because the ceiling of the model is that of the last job.
  task follow(int unsigned port, int unsigned tier, bit [FRAME_W-1:0] from);
    for (bit [FRAME_W-1:0] frame = from; frame != from + FRAME_W'(measured_frames); frame++) begin
      wait_list(port, frame);
      check_list(port, frame, tier);
    end
  endtask

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] from[NUM_PORTS];

    env.start();
    env.scoreboard.keep_history = 1;
    cfg[0] = surplus_cfg(30_000, 2, 16, 60, 2_000, 7_000);
    cfg[1] = surplus_cfg(24_000, 0, 24, 60, 2_000, 7_000);
    for (int unsigned p = 0; p < 2; p++) begin
      env.write_port_cfg(p, cfg[p], 1);
      worst_deviation[p] = 0.0;
      frames_checked[p] = 0;
    end

    // One ONU per Alloc-ID, each polled every frame, so contenders carry no overhead
    foreach (weights[i]) begin
      specs[0].push_back(contender(0, 10 + i, 100 + i, 0, SVC_NON_ASSURED, 0, 32, 1, 20_000, weights[i], 1));
      specs[1].push_back(contender(1, 10 + i, 100 + i, 0, SVC_BEST_EFFORT, 0, 32, 1, 20_000, weights[i], 1));
    end
    for (int unsigned i = 0; i < 4; i++) begin
      specs[0].push_back(contender(0, 40 + i, 140 + i, 0, SVC_BEST_EFFORT, 0, 32, 1, 5_000, 1 + i, 1));
      specs[1].push_back(contender(1, 40 + i, 140 + i, 0, SVC_NON_ASSURED, 0, 32, 1, 200, 1 + i, 1));
    end
    for (int unsigned p = 0; p < 2; p++) begin
      env.framer[p].usage_enable = 1;
      env.framer[p].loop_delay = cfg[p].loop_delay;
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end
    start_ports(8'h03, 4_000, first);
    provision_ports(8'h03, specs);
    for (int unsigned p = 0; p < 2; p++) from[p] = env.model.list_frame[p] + 8;
    fork
      follow(0, 0, from[0]);
      follow(1, 1, from[1]);
    join
    env.finish(32);

    for (int unsigned p = 0; p < 2; p++) begin
      $display("INFO: weighted port %0d (%s tier in overload): %0d lists checked, last ceiling %0d, worst share off the ceiling times weight by %0.2f granules",
               p, (p == 0) ? "non-assured" : "best-effort", frames_checked[p],
               env.model.surplus_model[p].ceiling[p], worst_deviation[p]);
      if (frames_checked[p] != measured_frames)
        fail($sformatf("port %0d: %0d of %0d lists checked", p, frames_checked[p], measured_frames));
    end
  endtask
endclass

// SURPLUS_SIMIN
// Saturated best-effort Alloc-IDs in an underloaded port, so each gets surplus exactly when it is eligible.
class sgn_test_surplus_simin extends sgn_surplus_test;
  int unsigned measured_frames = WHEEL_SLOTS + 80;

  function new(sgn_env env);
    super.new("surplus_simin", env);
    period = 2_500;
    cycle_limit = longint'(measured_frames + 60) * period + 2_000_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec cases[$];
    string names[$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] from;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = surplus_cfg(MAX_CAPACITY, 0, 16, 40, 1_000, 2_400);
    env.write_port_cfg(0, cfg, 1);

    // SImax and SImin pairs
    cases.push_back(contender(0, 1, 11, 0, SVC_BEST_EFFORT, 0, 40, 1, 300, 1, 1));
    names.push_back("SImin 1");
    cases.push_back(contender(0, 2, 12, 0, SVC_BEST_EFFORT, 0, 40, 8, 300, 1, 8));
    names.push_back("SImin = SImax = 8");
    cases.push_back(contender(0, 3, 13, 0, SVC_BEST_EFFORT, 0, 40, 1, 300, 1, WHEEL_SLOTS));
    names.push_back("SImin = wheel length");
    cases.push_back(contender(0, 4, 14, 0, SVC_BEST_EFFORT, 0, 40, WHEEL_SLOTS, 300, 1, 1));
    names.push_back("SImax = wheel length");
    cases.push_back(contender(0, 5, 15, 0, SVC_NON_ASSURED, 0, 40, 3, 300, 1, 5));
    names.push_back("non-assured SImin 5 above SImax 3");
    cases.push_back(contender(0, 6, 16, 0, SVC_NON_ASSURED, 0, 40, WHEEL_SLOTS, 300, 1, WHEEL_SLOTS));
    names.push_back("SImin = SImax = wheel length");
    cases.push_back(contender(0, 7, 17, 0, SVC_NON_ASSURED, 0, 40, 8, 300, 1, 8));
    names.push_back("non-assured SImin = SImax = 8");
    cases.push_back(contender(0, 8, 18, 0, SVC_BEST_EFFORT, 0, 40, 3, 300, 1, 5));
    names.push_back("best-effort SImin 5 above SImax 3");
    cases.push_back(contender(0, 9, 19, 0, SVC_NON_ASSURED, 0, 40, 1, 300, 1, 1));
    names.push_back("non-assured SImin 1");
    specs[0] = cases;

    env.framer[0].usage_enable = 1;
    env.framer[0].loop_delay = cfg.loop_delay;
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(8'h01, 0, first);
    provision_ports(8'h01, specs);
    from = env.model.list_frame[0];
    wait_ticks(0, measured_frames + 4);
    env.finish(16);

    // Surplus frames of each, found from the lists alone
    foreach (cases[c]) begin
      sgn_alloc_spec spec;
      bit [FRAME_W-1:0] got_at[$];
      int unsigned polls;
      int unsigned shortest;
      int unsigned wanted;
      spec = cases[c];
      polls = 0;
      for (bit [FRAME_W-1:0] frame = from; frame != from + FRAME_W'(measured_frames); frame++) begin
        sgn_grant_list list;
        int unsigned bytes;
        list = list_of(0, frame);
        if (list == null) continue;
        bytes = bytes_in(list, spec.local_index);
        if (polled_in(0, spec, frame)) begin
          polls++;
          if (bytes < base_grant(spec, cfg))
            fail($sformatf("%s: frame %0d poll of %0d bytes, base grant %0d", names[c], frame, bytes,
                           base_grant(spec, cfg)));
          bytes -= base_grant(spec, cfg);
        end
        if (bytes > 0) got_at.push_back(frame);
      end
      shortest = '1;
      for (int unsigned i = 1; i < got_at.size(); i++)
        if (int'(FRAME_W'(got_at[i] - got_at[i-1])) < shortest) shortest = FRAME_W'(got_at[i] - got_at[i-1]);

      // Underloaded and backlogged: every gap is exactly SImin
      wanted = spec.ctx.si_min;
      for (int unsigned i = 1; i < got_at.size(); i++)
        if (int'(FRAME_W'(got_at[i] - got_at[i-1])) != wanted)
          fail($sformatf("%s: surplus in frames %0d and %0d, %0d apart, SImin %0d", names[c], got_at[i-1], got_at[i],
                         FRAME_W'(got_at[i] - got_at[i-1]), wanted));
      if (got_at.size() < 2) fail($sformatf("%s: surplus in %0d frames only", names[c], got_at.size()));
      if (spec.ctx.si_max == WHEEL_SLOTS && polls != 1 + (measured_frames - 1) / WHEEL_SLOTS &&
          polls != (measured_frames - 1) / WHEEL_SLOTS)
        fail($sformatf("%s: %0d polls in %0d frames", names[c], polls, measured_frames));
      $display("INFO: SImin %s: surplus in %0d of %0d frames, shortest gap %0d, %0d polls",
               names[c], got_at.size(), measured_frames, (got_at.size() < 2) ? 0 : shortest, polls);
    end
  endtask
endclass

// SURPLUS_COLORLESS
// A predictive assured Alloc-ID and its companion on each of three ports with loop delays 2, 5 and 8. The
// companion is fixed and polled every 16 frames, so any other bytes of it are colorless. On port 0 the
// companion is deactivated and later comes back on another ONU, on port 1 a modify moves it.
class sgn_test_surplus_colorless extends sgn_surplus_test;
  int unsigned phase_frames = 40;
  int unsigned delays[3] = '{2, 5, 8};
  int unsigned caps[3] = '{600, 1_500, 4_000};
  sgn_alloc_spec predictive[3];
  sgn_alloc_spec companion[3];
  sgn_alloc_spec slow_predictive[3];
  sgn_alloc_spec slow_companion[3];
  port_cfg_t cfg[3];

  function new(sgn_env env);
    super.new("surplus_colorless", env);
    period = 12_000;
    cycle_limit = longint'(4 * phase_frames + 80) * period + 3_000_000;
  endfunction

  // Colorless bytes of a companion in one list: all of its bytes outside its own polls, which fall every
  // SImax frames from the list frame that activated it.
  function int unsigned colorless_in(int unsigned port, sgn_alloc_spec spec, bit [FRAME_W-1:0] activated,
                                     bit [FRAME_W-1:0] frame);
    int unsigned bytes;
    bytes = bytes_in(list_of(port, frame), spec.local_index);
    if (int'(FRAME_W'(frame - activated)) % int'(spec.ctx.si_max) == 0)
      bytes = (bytes > base_grant(spec, cfg[port])) ? bytes - base_grant(spec, cfg[port]) : 0;
    return bytes;
  endfunction

  // Counts colorless grants and checks the cap over a run of frames.
  function int unsigned count_colorless(int unsigned port, sgn_alloc_spec spec, bit [FRAME_W-1:0] activated,
                                        int unsigned cap, bit [FRAME_W-1:0] from, int unsigned count,
                                        output int unsigned most);
    int unsigned grants;
    grants = 0;
    most = 0;
    for (bit [FRAME_W-1:0] frame = from; frame != from + FRAME_W'(count); frame++) begin
      int unsigned bytes;
      if (!env.scoreboard.history[port].exists(frame)) continue;
      bytes = colorless_in(port, spec, activated, frame);
      if (bytes > cap)
        fail($sformatf("port %0d frame %0d alloc %0d: %0d colorless bytes over PRED_CAP %0d", port, frame,
                       spec.local_index, bytes, cap));
      if (bytes > 0) grants++;
      if (bytes > most) most = bytes;
    end
    return grants;
  endfunction

  task wait_list_frame(int unsigned port, bit [FRAME_W-1:0] frame);
    while (frame_before(env.model.list_frame[port], frame)) wait_after_tick(port, env.tick_guard_after);
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] steady[3];
    bit [FRAME_W-1:0] changed;
    bit [FRAME_W-1:0] moved;
    bit [FRAME_W-1:0] activated[3];
    bit [FRAME_W-1:0] reactivated;
    int unsigned grants;
    int unsigned most;

    env.start();
    env.scoreboard.keep_history = 1;
    for (int unsigned p = 0; p < 3; p++) begin
      sgn_traffic_cbr source;
      cfg[p] = surplus_cfg(MAX_CAPACITY, 2, 16, 64, 3_000, 11_000);
      cfg[p].loop_delay = LOOP_DELAY_W'(delays[p]);
      env.write_port_cfg(p, cfg[p], 1);

      // Fast companion: its usage fills every allocation, so its rate climbs to its own cap
      predictive[p] = contender(p, 20, 50, 1, SVC_ASSURED, 1, 64, 1, 0, 1, 1);
      predictive[p].ctx.predictive = 1'b1;
      predictive[p].ctx.pred_cap = BYTES_W'(caps[p]);
      predictive[p].ctx.companion = LOCAL_W'(21);
      source = new(300.0);
      predictive[p].source = source;
      companion[p] = sgn_alloc_spec::fixed(p, 21, 50, 1, 48, 16, 16, 0, 0);
      companion[p].ctx.pred_cap = BYTES_W'(8_000);
      source = new(2_500.0);
      companion[p].source = source;

      // Slow companion: its usage comes back short, so its rate follows what arrived
      slow_predictive[p] = contender(p, 30, 60, 2, SVC_NON_ASSURED, 1, 64, 1, 500, 1, 1);
      slow_predictive[p].ctx.predictive = 1'b1;
      slow_predictive[p].ctx.pred_cap = BYTES_W'(caps[p]);
      slow_predictive[p].ctx.companion = LOCAL_W'(31);
      source = new(200.0);
      slow_predictive[p].source = source;
      slow_companion[p] = sgn_alloc_spec::fixed(p, 31, 60, 2, 48, 16, 16, 0, 0);
      slow_companion[p].ctx.pred_cap = BYTES_W'(8_000);
      source = new(40.0);
      slow_companion[p].source = source;

      specs[p] = '{predictive[p], companion[p], slow_predictive[p], slow_companion[p]};
      attach_specs(p, specs[p]);
      loop_on(p, cfg[p].loop_delay);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end
    start_ports(8'h07, 4_000, first);
    provision_ports(8'h07, specs);
    for (int unsigned p = 0; p < 3; p++) begin
      activated[p] = env.model.last_target[p];
      steady[p] = env.model.list_frame[p] + 30;
    end
    wait_list_frame(0, steady[0] + FRAME_W'(phase_frames));

    // S3: the companion goes while the predictive Alloc-ID stays
    env.deactivate(companion[0].alloc_id(), 2);
    changed = env.model.last_target[0];
    companion[1].ctx.onu_id = ONU_W'(70);
    env.modify(companion[1], 2);
    moved = env.model.last_target[1];
    wait_list_frame(0, changed + FRAME_W'(phase_frames));

    // The companion comes back on another ONU
    companion[0].ctx.onu_id = ONU_W'(71);
    env.activate(companion[0], 2);
    reactivated = env.model.last_target[0];
    wait_list_frame(0, changed + FRAME_W'(2 * phase_frames + 4));
    env.finish(16);

    // Before the change, on every port
    for (int unsigned p = 0; p < 3; p++) begin
      int unsigned slow_grants;
      int unsigned slow_most;
      grants = count_colorless(p, companion[p], activated[p], caps[p], steady[p], phase_frames, most);
      slow_grants = count_colorless(p, slow_companion[p], activated[p], caps[p], steady[p], phase_frames, slow_most);
      $display("INFO: colorless port %0d loop delay %0d: fast companion %0d grants of at most %0d bytes, slow companion %0d grants of at most %0d bytes, PRED_CAP %0d",
               p, delays[p], grants, most, slow_grants, slow_most, caps[p]);
      if (grants < phase_frames / 2)
        fail($sformatf("port %0d: %0d colorless grants to the fast companion in %0d frames", p, grants, phase_frames));
      if (most != round_down_granule(BYTES_W'(caps[p]), cfg[p].granule_log))
        fail($sformatf("port %0d: largest colorless grant %0d, the saturated rate should reach PRED_CAP %0d", p,
                       most, caps[p]));
      if (slow_grants == 0) fail($sformatf("port %0d: no colorless grant to the slow companion", p));
    end

    // After the change: nothing for the deactivated companion, nothing colorless for a moved one
    for (bit [FRAME_W-1:0] frame = changed; frame != changed + FRAME_W'(2 * phase_frames); frame++) begin
      sgn_grant_list list;
      list = list_of(0, frame);
      if (list == null) continue;
      if (frame_before(frame, changed + FRAME_W'(phase_frames + 2)) && bytes_in(list, companion[0].local_index) != 0)
        fail($sformatf("port 0 frame %0d: %0d bytes for the deactivated companion", frame,
                       bytes_in(list, companion[0].local_index)));
      if (onu_in(list, companion[0].local_index) == 50)
        fail($sformatf("port 0 frame %0d: companion granted inside the burst of its old ONU", frame));
    end
    grants = count_colorless(0, companion[0], reactivated, caps[0], changed + FRAME_W'(phase_frames + 4), phase_frames,
                             most);
    if (grants != 0) fail($sformatf("port 0: %0d colorless grants to a companion reactivated on another ONU", grants));
    grants = count_colorless(1, companion[1], activated[1], caps[1], moved, 2 * phase_frames, most);
    if (grants != 0) fail($sformatf("port 1: %0d colorless grants to a companion moved to another ONU", grants));
    for (bit [FRAME_W-1:0] frame = moved; frame != moved + FRAME_W'(2 * phase_frames); frame++)
      if (env.scoreboard.history[1].exists(frame) && onu_in(env.scoreboard.history[1][frame], companion[1].local_index) == 50)
        fail($sformatf("port 1 frame %0d: moved companion granted on its old ONU", frame));
    $display("INFO: colorless companion deactivated at frame %0d on port 0 and moved at frame %0d on port 1: no colorless grant after either",
             changed, moved);
    for (int unsigned p = 0; p < 3; p++) expect_ingest(p, 1, 1);
  endtask
endclass

// SURPLUS_WINDOWS
// Serial-number and ranging windows of several sizes and periods on every port, over reported and surplus
// traffic. Port 7 is full of fixed grants, so its window is deferred until some of them go.
class sgn_test_surplus_windows extends sgn_surplus_test;
  int unsigned frames_per_phase = 30;

  function new(sgn_env env);
    super.new("surplus_windows", env);
    period = 30_000;
    cycle_limit = longint'(2 * frames_per_phase + 60) * period + 3_000_000;
  endfunction

  virtual task run();
    sgn_provisioner plan[NUM_PORTS];
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec full[$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg[NUM_PORTS];
    bit [FRAME_W-1:0] freed;
    bit [FRAME_W-1:0] settled;
    int unsigned fixed_bytes;
    int unsigned flagged;
    int unsigned windows_before;
    int unsigned windows_after;

    env.start();
    env.scoreboard.keep_history = 1;
    for (int unsigned p = 0; p < NUM_PORTS - 1; p++) begin
      cfg[p] = random_cfg(12_000, 20_000);
      cfg[p].loop_delay = LOOP_DELAY_W'($urandom_range(6, 2));
      cfg[p].sn_window_size = BYTES_W'($urandom_range(3_000, 200));
      cfg[p].sn_window_period = FRAME_W'($urandom_range(12, 1));
      if (p % 4 != 3) begin
        cfg[p].ranging_window_size = BYTES_W'($urandom_range(8_000, 500));
        cfg[p].ranging_window_period = FRAME_W'($urandom_range(30, 2));
      end
      cfg[p].gtd_budget = BYTES_W'(cfg[p].capacity - cfg[p].sn_window_size - cfg[p].ranging_window_size);
      env.write_port_cfg(p, cfg[p], 1);
      plan[p] = mixed_plan(p, cfg[p], $urandom_range(120, 40));
      specs[p] = plan[p].allocs;
      report_provisioning(p, plan[p]);
      attach_plan(p, plan[p]);
      loop_on(p, cfg[p].loop_delay);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
      $display("INFO: windows port %0d: serial-number %0d bytes every %0d jobs, ranging %0d bytes every %0d jobs", p,
               cfg[p].sn_window_size, cfg[p].sn_window_period, cfg[p].ranging_window_size,
               cfg[p].ranging_window_period);
    end

    // Port 7: fixed grants leave less than the window
    cfg[7] = surplus_cfg(20_000, 0, 16, 100, 12_000, 20_000);
    env.write_port_cfg(7, cfg[7], 1);
    fixed_bytes = 0;
    for (int unsigned a = 0; a < 30; a++) begin
      sgn_alloc_spec spec;
      spec = sgn_alloc_spec::fixed(7, a, 500 + a, 0, 520, 1, 1, 0, 0);
      full.push_back(spec);
      fixed_bytes += 520 + 100;
    end
    specs[7] = full;
    env.scoreboard.miss_target_zero[7] = 1;
    first[7] = FRAME_W'($urandom);

    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);

    // Window due every third job on port 7, with 1,400 bytes left by the fixed grants
    cfg[7].sn_window_size = BYTES_W'(cfg[7].capacity - fixed_bytes + 600);
    cfg[7].sn_window_period = 3;
    wait_after_tick(7, env.tick_guard_after);
    env.write_port_cfg(7, cfg[7]);
    wait_ticks(7, frames_per_phase);
    windows_before = env.scoreboard.windows_seen[7];

    // Two fixed Alloc-IDs go, which makes room
    freed = env.model.list_frame[7] + 2;
    env.deactivate(full[0].alloc_id(), 2);
    env.deactivate(full[1].alloc_id(), 2);
    wait_ticks(7, frames_per_phase);
    settled = env.model.list_frame[7];
    env.finish(48);

    flagged = env.model.err_count[7][ERR_WINDOW];
    windows_after = env.scoreboard.windows_seen[7] - windows_before;
    $display("INFO: windows port 7: %0d-byte window with %0d bytes left by fixed grants, %0d windows granted, ERR_WINDOW %0d, SImax misses %0d; after two fixed Alloc-IDs left at frame %0d, %0d windows granted",
             cfg[7].sn_window_size, cfg[7].capacity - fixed_bytes, windows_before, flagged,
             env.model.err_count[7][ERR_MISS], freed, windows_after);
    if (windows_before != 0) fail($sformatf("port 7: %0d windows granted in frames full of fixed grants", windows_before));
    if (flagged < frames_per_phase / 6) fail($sformatf("port 7: ERR_WINDOW counted %0d times in the model", flagged));
    if (windows_after < frames_per_phase / 3 - 1)
      fail($sformatf("port 7: %0d windows granted in %0d frames once there was room", windows_after, frames_per_phase));
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      $display("INFO: windows port %0d: %0d windows in %0d lists, window deferrals %0d, SImax misses %0d", p,
               env.scoreboard.windows_seen[p], env.scoreboard.lists[p],
               env.model.window_model[p].deferred[0] + env.model.window_model[p].deferred[1],
               env.model.err_count[p][ERR_MISS]);
      if (p < NUM_PORTS - 1 && env.scoreboard.windows_seen[p] == 0) fail($sformatf("port %0d: no window granted", p));
      if (p < NUM_PORTS - 1) expect_ingest(p, 1, 1);
    end
  endtask
endclass

// SURPLUS_RANDOM
// Every phase on all eight ports at 90% admitted guaranteed load with surplus traffic on top, and one reset
// in mid-traffic. A shorter run takes +FRAMES=n.
class sgn_test_surplus_random extends sgn_surplus_test;
  sgn_provisioner plan[NUM_PORTS];

  function new(sgn_env env);
    super.new("surplus_random", env);
    period = 30_000;
    frames_from_plusarg(2_000);
    cycle_limit = longint'(frames + 120) * period + 4_000_000;
  endfunction

  // The plan is drawn against the full frame, and the capacity is then cut so that the admitted load
  // is 90% of it. The windows share the last tenth, so GTD_BUDGET plus both windows fits the capacity.
  task traffic(output sgn_alloc_spec specs[NUM_PORTS][$]);
    bit [FRAME_W-1:0] first[NUM_PORTS];
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      int unsigned capacity;
      int unsigned spare;
      cfg = random_cfg(12_000, 20_000);
      cfg.loop_delay = LOOP_DELAY_W'($urandom_range(8, 2));
      plan[p] = mixed_plan(p, cfg, $urandom_range(300, 100));

      // Capacity at the admitted load
      capacity = int'($ceil(plan[p].admitted / 0.9));
      foreach (plan[p].allocs[i])
        if (booking_amount(plan[p].allocs[i].ctx, cfg) > capacity / 2)
          capacity = 2 * booking_amount(plan[p].allocs[i].ctx, cfg);
      if (capacity > MAX_CAPACITY) capacity = MAX_CAPACITY;
      cfg.capacity = BYTES_W'(capacity);
      spare = capacity / 10;
      if ($urandom_range(1) == 1) begin
        cfg.sn_window_size = BYTES_W'($urandom_range(spare / 2, 1));
        cfg.sn_window_period = FRAME_W'($urandom_range(40, 1));
      end
      if ($urandom_range(1) == 1) begin
        cfg.ranging_window_size = BYTES_W'($urandom_range(spare / 2, 1));
        cfg.ranging_window_period = FRAME_W'($urandom_range(80, 2));
      end
      cfg.gtd_budget = BYTES_W'(cfg.capacity - cfg.sn_window_size - cfg.ranging_window_size);
      plan[p].cfg = cfg;
      env.write_port_cfg(p, cfg, 1);
      specs[p] = plan[p].allocs;
      report_provisioning(p, plan[p]);
      $display("INFO: random port %0d: capacity %0d, admitted load %0.1f%% of it, windows %0d and %0d bytes", p,
               capacity, 100.0 * plan[p].admitted / real'(capacity), cfg.sn_window_size, cfg.ranging_window_size);
      env.framer[p].onus.delete();
      foreach (env.framer[p].owner[a]) env.framer[p].owner[a] = null;
      attach_plan(p, plan[p]);
      loop_on(p, cfg.loop_delay);
      env.framer[p].offer_percent = $urandom_range(100, 50);
      env.framer[p].ready_percent = $urandom_range(100, 50);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end
    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);
  endtask

  // Misses the model counted since the last reset, a few per port.
  function void show_misses();
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      foreach (env.model.miss_log[p][i]) begin
        miss_event_t miss;
        miss = env.model.miss_log[p][i];
        if (i < 8)
          $display("INFO: port %0d frame %0d alloc 0x%03h: SImax miss, activated at %0d, %s%s SImax %0d offset %0d range %0d booking %0d of capacity %0d",
                   p, miss.frame, alloc_id_of(PORT_W'(p), LOCAL_W'(miss.local_index)), miss.activation_frame,
                   miss.ctx.service.name(), miss.ctx.reporting ? " reporting" : "", miss.ctx.si_max, miss.ctx.offset,
                   miss.ctx.range, booking_amount(miss.ctx, plan[p].cfg), plan[p].cfg.capacity);
      end
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned start_tick;
    int unsigned half;
    int unsigned lists_before[NUM_PORTS];
    int unsigned misses_before[NUM_PORTS];
    int unsigned budget_before[NUM_PORTS];

    env.start();
    traffic(specs);
    start_tick = env.framer[0].ticks_sent;
    half = frames / 2;
    while (env.framer[0].ticks_sent < start_tick + half) @(env.ctrl.cb);
    show_misses();
    foreach (lists_before[p]) begin
      lists_before[p] = env.scoreboard.lists[p];
      misses_before[p] = env.model.err_count[p][ERR_MISS];
      budget_before[p] = env.model.err_count[p][ERR_BUDGET];
    end

    // Reset in mid-traffic, then the same load again on the cleared block
    $display("INFO: random: reset at cycle %0d after %0d frames on port 0", env.now(), half);
    env.reset_dut($urandom_range(8, 2));
    env.wait_init();
    traffic(specs);
    start_tick = env.framer[0].ticks_sent;
    while (env.framer[0].ticks_sent < start_tick + frames - half) @(env.ctrl.cb);
    env.finish(48);
    show_misses();

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      $display("INFO: random port %0d: %0d lists before the reset and %0d after, %0d surplus grants, %0d windows, SImax misses %0d, over-budget placements %0d",
               p, lists_before[p], env.scoreboard.lists[p] - lists_before[p], env.scoreboard.surplus_grants[p],
               env.scoreboard.windows_seen[p], misses_before[p] + env.model.err_count[p][ERR_MISS],
               budget_before[p] + env.model.err_count[p][ERR_BUDGET]);
      if (misses_before[p] + env.model.err_count[p][ERR_MISS] != 0)
        fail($sformatf("port %0d: %0d SImax misses counted by the model", p,
                       misses_before[p] + env.model.err_count[p][ERR_MISS]));
      if (env.scoreboard.surplus_grants[p] == 0) fail($sformatf("port %0d: no surplus granted", p));
      expect_ingest(p, 1, 1);
      report_loop(p);
    end
    $display("INFO: random: %0d frames in all on port 0, reset after %0d", frames, half);
  endtask
endclass

// DISPATCH
function automatic sgn_test make_surplus_test(string name, sgn_env env);
  case (name)
    "surplus_headroom": begin
      sgn_test_surplus_headroom chosen = new(env);
      return chosen;
    end
    "surplus_saturation": begin
      sgn_test_surplus_saturation chosen = new(env);
      return chosen;
    end
    "surplus_fairness": begin
      sgn_test_surplus_fairness chosen = new(env);
      return chosen;
    end
    "surplus_weighted": begin
      sgn_test_surplus_weighted chosen = new(env);
      return chosen;
    end
    "surplus_simin": begin
      sgn_test_surplus_simin chosen = new(env);
      return chosen;
    end
    "surplus_colorless": begin
      sgn_test_surplus_colorless chosen = new(env);
      return chosen;
    end
    "surplus_windows": begin
      sgn_test_surplus_windows chosen = new(env);
      return chosen;
    end
    "surplus_random": begin
      sgn_test_surplus_random chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
