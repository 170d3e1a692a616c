// SHARED STEPS OF THE NODE SERVICE TESTS
virtual class sgn_node_test extends sgn_review_test;
  localparam longint unsigned APPLY_MARGIN = 300;  // cycles for a taken record to pass the input FIFO
  localparam longint unsigned COMMIT_ZONE = 2_000;  // cycles after a tick in which its commit may hold records

  typedef struct {
    bit [FRAME_W-1:0] list_frame;
    longint unsigned tick_cycle;
    longint unsigned cutoff_cycle;
  } tick_point_t;

  typedef struct {
    int unsigned port;
    int unsigned local_index;
    longint unsigned issued;
    longint unsigned done;
    stat_word_t seen;
    string when;
  } timed_read_t;

  tick_point_t tick_log[NUM_PORTS][$];
  timed_read_t timed_reads[$];
  bit stop_logging;

  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  task log_ticks(int unsigned port);
    while (!stop_logging) begin
      @(env.framer[port].tick_sent);
      tick_log[port].push_back('{list_frame: env.framer[port].last_frame + 1'b1,
                                 tick_cycle: env.framer[port].last_tick_cycle,
                                 cutoff_cycle: env.framer[port].last_tick_cycle + env.model.cfg_now[port].cutoff});
    end
  endtask

  function void start_logs(bit [NUM_PORTS-1:0] mask);
    env.scoreboard.keep_history = 1;
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      if (mask[p]) begin
        automatic int unsigned port = p;
        env.framer[port].keep_taken = 1;
        fork
          log_ticks(port);
        join_none
      end
  endfunction

  // Indirect statistics read with the cycles that bound the point it was taken at.
  task timed_read(int unsigned port, int unsigned local_index, string when);
    timed_read_t item;
    bit [AXI_DATA_W-1:0] data;
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    item.port = port;
    item.local_index = local_index;
    item.when = when;
    value = '0;
    item.issued = env.now();
    env.write_reg(REG_IND_CMD, {18'd0, IND_STATISTICS, alloc_id_of(PORT_W'(port), LOCAL_W'(local_index))});
    item.done = env.now();
    for (int unsigned i = 0; i < (STAT_W + 31) / 32; i++) begin
      env.read_reg(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), data);
      value[i*AXI_DATA_W+:AXI_DATA_W] = data;
    end
    item.seen = stat_word_t'(value[STAT_W-1:0]);
    timed_reads.push_back(item);
  endtask

  // A record taken at this cycle has been applied by the returned cycle at the latest. Records wait while
  // the port commits or while its job is queued or running, and a job starts only once the records taken
  // before its cutoff are applied.
  function longint unsigned applied_by(int unsigned port, longint unsigned taken);
    foreach (tick_log[port][k]) begin
      tick_point_t point;
      point = tick_log[port][k];
      if (taken >= point.tick_cycle && taken < point.tick_cycle + COMMIT_ZONE)
        return point.tick_cycle + COMMIT_ZONE + APPLY_MARGIN;
      if (taken + APPLY_MARGIN >= point.cutoff_cycle && taken < point.cutoff_cycle + 2 * JOB_BUDGET) begin
        if (!env.scoreboard.history[port].exists(point.list_frame)) return '1;
        if (taken < point.cutoff_cycle) return env.scoreboard.history[port][point.list_frame].first_valid_cycle;
        if (taken < env.scoreboard.history[port][point.list_frame].first_valid_cycle)
          return env.scoreboard.history[port][point.list_frame].first_valid_cycle + APPLY_MARGIN;
      end
    end
    return taken + APPLY_MARGIN;
  endfunction

  // Checks every timed read against the lists and the records taken for its Alloc-ID. The read returns
  // the counters at one point, so its used and idle bytes are those of a prefix of the usage records,
  // from every record already applied when it was issued to every record taken before it completed.
  // Its granted bytes hold every list streamed before it was issued and no list whose cutoff came after
  // it completed. A read during a job may hold any part of that list's grants.
  function void check_timed_reads(output int unsigned in_job, output int unsigned near_usage);
    int prefix[int unsigned];
    longint unsigned granted_before[int unsigned];
    in_job = 0;
    near_usage = 0;
    foreach (timed_reads[r]) begin
      timed_read_t item;
      int unsigned key;
      longint unsigned used_sum[$];
      longint unsigned idle_sum[$];
      longint unsigned taken_at[$];
      int unsigned must;
      int unsigned may;
      int found;
      longint unsigned granted_must;
      longint unsigned granted_may;
      bit partial;
      string name;
      item = timed_reads[r];
      key = item.port * ALLOCS_PER_PORT + item.local_index;
      if (!prefix.exists(key)) begin
        prefix[key] = 0;
        granted_before[key] = 0;
      end
      name = $sformatf("port %0d alloc 0x%03h read %0s at cycles %0d to %0d", item.port,
                       alloc_id_of(PORT_W'(item.port), LOCAL_W'(item.local_index)), item.when, item.issued,
                       item.done);

      // Usage records of the Alloc-ID in the order taken
      used_sum.push_back(0);
      idle_sum.push_back(0);
      foreach (env.framer[item.port].taken_log[i]) begin
        taken_record_t taken;
        taken = env.framer[item.port].taken_log[i];
        if (!taken.record.usage || taken.record.alloc_id != alloc_id_of(PORT_W'(item.port), LOCAL_W'(item.local_index)))
          continue;
        used_sum.push_back(used_sum[$] + taken.record.used);
        idle_sum.push_back(idle_sum[$] + taken.record.idle);
        taken_at.push_back(taken.cycle);
      end
      must = 0;
      may = 0;
      foreach (taken_at[i]) begin
        if (applied_by(item.port, taken_at[i]) < item.issued) must = i + 1;
        if (taken_at[i] <= item.done) may = i + 1;
        if (taken_at[i] + 16 >= item.issued && taken_at[i] <= item.done + 16) near_usage++;
      end
      found = -1;
      for (int n = (must > prefix[key]) ? must : prefix[key]; n <= int'(may); n++)
        if (item.seen.used == COUNTER_W'(used_sum[n]) && item.seen.idle == COUNTER_W'(idle_sum[n])) begin
          found = n;
          break;
        end
      if (found < 0) begin
        fail($sformatf("%s: used %0d idle %0d, expected the sums of %0d to %0d usage records (used %0d to %0d)",
                       name, item.seen.used, item.seen.idle, (must > prefix[key]) ? must : prefix[key], may,
                       used_sum[(must > prefix[key]) ? must : prefix[key]], used_sum[may]));
        continue;
      end
      prefix[key] = found;

      // Granted bytes from the lists
      granted_must = 0;
      granted_may = 0;
      partial = 0;
      foreach (tick_log[item.port][k]) begin
        tick_point_t point;
        sgn_grant_list list;
        int unsigned size;
        point = tick_log[item.port][k];
        if (!env.scoreboard.history[item.port].exists(point.list_frame)) continue;
        list = env.scoreboard.history[item.port][point.list_frame];
        size = 0;
        if (!list.empty_marker)
          foreach (list.records[i])
            if (list.records[i].kind == REC_DATA &&
                list.records[i].alloc_id == alloc_id_of(PORT_W'(item.port), LOCAL_W'(item.local_index)))
              size += list.records[i].size;
        if (list.first_valid_cycle < item.issued) granted_must += size;
        if (point.cutoff_cycle <= item.done) begin
          granted_may += size;
          if (list.first_valid_cycle >= item.issued) partial = 1;
        end
      end
      if (partial) in_job++;
      if (granted_before[key] > granted_must) granted_must = granted_before[key];
      if (item.seen.granted < COUNTER_W'(granted_must) || item.seen.granted > COUNTER_W'(granted_may) ||
          (!partial && item.seen.granted != COUNTER_W'(granted_must)))
        fail($sformatf("%s: granted %0d, expected %0s", name, item.seen.granted,
                       partial ? $sformatf("%0d to %0d", granted_must, granted_may) : $sformatf("%0d", granted_must)));
      granted_before[key] = item.seen.granted;
      if (item.seen.misses != 0) fail($sformatf("%s: misses %0d, expected 0", name, item.seen.misses));
    end
  endfunction

  // The counters that the lists and the records taken add up to must be the model's once traffic has drained.
  task check_final_stat(int unsigned port, int unsigned local_index);
    timed_read_t item;
    stat_word_t expected;
    timed_read(port, local_index, "final");
    item = timed_reads[$];
    expected = stat_word_t'(env.model.stat_word(port, local_index));
    if (item.seen != expected)
      fail($sformatf("port %0d alloc 0x%03h final read: granted %0d used %0d idle %0d misses %0d, model %0d %0d %0d %0d",
                     port, alloc_id_of(PORT_W'(port), LOCAL_W'(local_index)), item.seen.granted, item.seen.used,
                     item.seen.idle, item.seen.misses, expected.granted, expected.used, expected.idle,
                     expected.misses));
  endtask

  function sgn_alloc_spec fed_spec(int unsigned port, int unsigned local_index, int unsigned onu_id,
                                   service_e service, bit reporting, int unsigned ab_min, int unsigned si_max,
                                   real rate, int unsigned ab_sur = 0, int unsigned si_min = 1);
    sgn_alloc_spec spec;
    sgn_traffic_cbr source;
    spec = make_spec(port, local_index, onu_id, service, reporting, ab_min, si_max, ab_sur, si_min);
    spec.ctx.profile = PROFILE_W'($urandom_range(NUM_PROFILES - 1));
    spec.ctx.weight = WEIGHT_W'($urandom_range(4, 1));
    if (rate > 0.0) begin
      source = new(rate);
      spec.source = source;
    end
    return spec;
  endfunction

  function port_cfg_t node_cfg(int unsigned loop_delay, int unsigned cutoff = 4_000, int unsigned deadline = 12_000);
    port_cfg_t cfg;
    cfg = plain_cfg(cutoff, deadline);
    cfg.loop_delay = 4'(loop_delay);
    cfg.granule_log = 3'($urandom_range(2));
    for (int unsigned i = 0; i < NUM_PROFILES; i++) cfg.overhead[i] = 12'($urandom_range(120));
    return cfg;
  endfunction

  // Waits for a list that may be more than four frames ahead.
  task wait_list_at(int unsigned port, bit [FRAME_W-1:0] frame);
    while (frame_before(env.framer[port].last_frame + 1'b1, frame)) wait_ticks(port, 1);
    wait_list(port, frame);
  endtask

  function int unsigned fire_frame(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] after);
    int unsigned slot;
    slot = env.model.node[port][local_index].slot;
    return int'(after) + 1 + ((slot + WHEEL_SLOTS - slot_of(after + 1'b1)) % WHEEL_SLOTS);
  endfunction
endclass

// NODE_SERVICE_STATS
// Fixed and non-reporting Alloc-IDs on four ports, served in the fixed pass every one to eight frames, with
// usage records coming back after report loops of 1 to 4 frames. Statistics reads of watched Alloc-IDs are
// issued at random times, during jobs, at the first beat of a list and in the cycles around a usage record
// of the same Alloc-ID. Every read is checked against the lists and the records taken, and the reads
// after the traffic has drained against the model.
class sgn_test_node_service_stats extends sgn_node_test;
  localparam int unsigned PORTS = 4;
  localparam int unsigned MODES = 4;
  int unsigned steady_frames;
  int unsigned watched[PORTS][$];
  int unsigned reads_per_mode[MODES];
  bit stop_reads;
  bit reader_done;

  function new(sgn_env env);
    super.new("node_service_stats", env);
    period = 16_000;
    frames_from_plusarg(40);
    steady_frames = frames;
    cycle_limit = longint'(steady_frames + 40) * period + 2_000_000;
  endfunction

  task wait_first_beat(int unsigned port);
    longint unsigned give_up;
    give_up = env.now() + 2 * period;
    while (env.framer[port].in_list() && env.now() < give_up) @(env.ctrl.cb);
    while (!env.framer[port].in_list() && env.now() < give_up) @(env.ctrl.cb);
  endtask

  // Waits for a watched Alloc-ID of the port on the usage stream and returns it.
  task wait_usage(int unsigned port, inout int unsigned local_index);
    longint unsigned give_up;
    give_up = env.now() + 2 * period;
    while (env.now() < give_up) begin
      @(env.ctrl.cb);
      if (env.port_vif[port].usg_valid !== 1'b1) continue;
      foreach (watched[port][i])
        if (env.port_vif[port].usg_alloc_id == alloc_id_of(PORT_W'(port), LOCAL_W'(watched[port][i]))) begin
          local_index = watched[port][i];
          return;
        end
    end
  endtask

  // Each trigger is followed by a short run of reads on the port, the first one on the Alloc-ID that
  // triggered it when there is one.
  task reader();
    string mode_name[MODES] = '{"random", "job", "seal", "usage"};
    while (!stop_reads) begin
      int unsigned mode;
      int unsigned port;
      int unsigned local_index;
      int unsigned count;
      longint unsigned cutoff;
      mode = $urandom_range(MODES - 1);
      port = $urandom_range(PORTS - 1);
      local_index = watched[port][$urandom_range(watched[port].size() - 1)];
      count = $urandom_range(4, 1);
      case (mode)
        0: env.wait_cycles($urandom_range(800, 1));
        1: begin
          cutoff = env.framer[port].last_tick_cycle + env.model.cfg_now[port].cutoff;
          if (cutoff < env.now()) cutoff += period;
          env.wait_until(cutoff + $urandom_range(300));
        end
        2: begin
          wait_first_beat(port);
          env.wait_cycles($urandom_range(24));
        end
        default: begin
          wait_usage(port, local_index);
          env.wait_cycles($urandom_range(10));
        end
      endcase
      for (int unsigned i = 0; i < count; i++) begin
        timed_read(port, local_index, mode_name[mode]);
        reads_per_mode[mode]++;
        local_index = watched[port][$urandom_range(watched[port].size() - 1)];
      end
    end
    reader_done = 1;
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    int unsigned picks[7] = '{1, 20, 40, 61, 64, 65, 66};
    int unsigned in_job;
    int unsigned near_usage;

    env.start();
    env.axi.max_delay_aw = 0;
    env.axi.max_delay_w = 0;
    env.axi.max_delay_b = 0;
    env.axi.max_delay_ar = 0;
    env.axi.max_delay_r = 0;
    offsets = '{default: 0};
    for (int unsigned p = 0; p < PORTS; p++) begin
      port_cfg_t cfg;
      cfg = node_cfg(1 + p);
      env.write_port_cfg(p, cfg, 1);

      // Fixed, fixed with the report flag, non-reporting of the other types, and a few reporting ones
      for (int unsigned i = 0; i < 60; i++)
        specs[p].push_back(fed_spec(p, i, i / 3, SVC_FIXED, 0, $urandom_range(600, 40), $urandom_range(4, 1),
                                    ($urandom_range(3) == 0) ? 0.0 : real'($urandom_range(500, 20))));
      for (int unsigned i = 60; i < 64; i++)
        specs[p].push_back(fed_spec(p, i, i / 3, SVC_FIXED, 1, $urandom_range(300, 40), $urandom_range(3, 1),
                                    real'($urandom_range(300, 20))));
      for (int unsigned i = 64; i < 84; i++)
        specs[p].push_back(fed_spec(p, i, i / 3, service_e'(1 + i % 3), 0, $urandom_range(300, 40),
                                    $urandom_range(8, 2), real'($urandom_range(900, 20)), $urandom_range(2_000, 300),
                                    $urandom_range(3, 1)));
      for (int unsigned i = 84; i < 92; i++)
        specs[p].push_back(fed_spec(p, i, i / 3, service_e'(2 + i % 2), 1, $urandom_range(300, 40),
                                    $urandom_range(8, 2), real'($urandom_range(900, 20)), $urandom_range(2_000, 300),
                                    $urandom_range(3, 1)));

      // Watched: fixed, fixed with the report flag, and non-reporting assured, non-assured and best effort
      foreach (picks[i]) watched[p].push_back(picks[i] + ((i == 3) ? 0 : 3 * p));
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.scoreboard.miss_target_zero[p] = 1;
      offsets[p] = p * period / PORTS;
    end
    start_logs(NUM_PORTS'((1 << PORTS) - 1));
    start_ports_at(NUM_PORTS'((1 << PORTS) - 1), offsets);
    provision_ports(NUM_PORTS'((1 << PORTS) - 1), specs);
    wait_ticks(0, 3);

    fork
      reader();
    join_none
    wait_ticks(0, steady_frames);
    stop_reads = 1;
    wait (reader_done);
    env.finish(64);
    stop_logging = 1;

    for (int unsigned p = 0; p < PORTS; p++) foreach (watched[p][i]) check_final_stat(p, watched[p][i]);
    check_timed_reads(in_job, near_usage);
    $display("RESULT: node_service_stats %0d statistics reads (random %0d, job %0d, seal %0d, usage %0d), %0d during a job, %0d within 16 cycles of a usage record of their Alloc-ID",
             timed_reads.size(), reads_per_mode[0], reads_per_mode[1], reads_per_mode[2], reads_per_mode[3], in_job,
             near_usage);
    if (in_job < 10) fail($sformatf("only %0d reads met a job of their port", in_job));
    if (near_usage < 10) fail($sformatf("only %0d reads met a usage record of their Alloc-ID", near_usage));
    for (int unsigned p = 0; p < PORTS; p++) expect_ingest(p, 1, 1);
  endtask
endclass

// NODE_SERVICE_MODIFY
// Modifies of fixed-like Alloc-IDs whose events are linked, some targeting the frame their slot fires and
// some earlier, changing ABmin, ONU-ID, profile, the service type, the report flag (fixed-like to reporting
// assured and back) and the predictive flag. Reports follow the change to reporting, so the bytes still
// outstanding, fixed-pass grants included, decide the request. Every list goes through the scoreboard and
// the modified words are read back after the list built with the new parameters.
class sgn_test_node_service_modify extends sgn_node_test;
  localparam int unsigned TARGETS = 40;
  localparam int unsigned PER_ROUND = 4;
  localparam int unsigned KINDS = 6;
  int unsigned rounds;
  int unsigned in_firing_frame;
  int unsigned to_reporting;
  int unsigned to_fixed_like;
  int unsigned kind_count[KINDS];
  sgn_alloc_spec current[TARGETS];

  function new(sgn_env env);
    super.new("node_service_modify", env);
    period = 16_000;
    frames_from_plusarg(12);
    rounds = frames;
    cycle_limit = longint'(rounds * 10 + 40) * period + 2_000_000;
  endfunction

  // One field group changed on a copy of the spec.
  function sgn_alloc_spec changed(sgn_alloc_spec old, int unsigned kind);
    sgn_alloc_spec spec;
    spec = new(old.port, old.local_index);
    spec.ctx = old.ctx;
    spec.source = old.source;
    case (kind)
      0: spec.ctx.ab_min = BYTES_W'($urandom_range(900, 20));
      1: spec.ctx.onu_id = ONU_W'(100 + $urandom_range(40));
      2: spec.ctx.profile = PROFILE_W'(old.ctx.profile + $urandom_range(3, 1));
      3: begin
        // Fixed-like to reporting assured, and back to fixed or non-reporting
        if (fixed_like(old.ctx)) begin
          spec.ctx.service = SVC_ASSURED;
          spec.ctx.reporting = 1;
        end else if ($urandom_range(1) == 1) spec.ctx.service = SVC_FIXED;
        else spec.ctx.reporting = 0;
      end
      4: begin
        spec.ctx.service = service_e'((old.ctx.service + $urandom_range(3, 1)) % 4);
        if (!fixed_like(spec.ctx)) spec.ctx.reporting = 0;
      end
      default: begin
        spec.ctx.predictive = !old.ctx.predictive;
        spec.ctx.companion = LOCAL_W'(TARGETS + old.local_index % 8);
      end
    endcase
    return spec;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    int unsigned with_outstanding;
    int unsigned target_reports;

    env.start();
    cfg = node_cfg(3);
    env.write_port_cfg(0, cfg, 1);

    // Fixed-like targets on a strict period, and colorless companions of their ONUs
    for (int unsigned i = 0; i < TARGETS; i++) begin
      service_e service;
      service = (i % 4 == 0) ? SVC_FIXED : service_e'(i % 4);
      current[i] = fed_spec(0, i, i % 8, service, 0, $urandom_range(500, 30), $urandom_range(6, 2),
                            real'($urandom_range(700, 50)), $urandom_range(1_500, 200), $urandom_range(3, 1));
      current[i].ctx.pred_cap = BYTES_W'($urandom_range(3_000, 500));
      specs[0].push_back(current[i]);
    end
    for (int unsigned i = TARGETS; i < TARGETS + 8; i++)
      specs[0].push_back(fed_spec(0, i, i % 8, SVC_BEST_EFFORT, 1, 64, 4, real'($urandom_range(400, 50)), 800, 1));
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    start_logs(NUM_PORTS'(1));
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    wait_ticks(0, 6);

    for (int unsigned round = 0; round < rounds; round++) begin
      bit [FRAME_W-1:0] listed;
      int unsigned picked[$];
      int unsigned kinds[$];
      int unsigned targets[$];
      int unsigned order[$];
      sgn_alloc_spec staged[$];
      int unsigned last;

      // The model stands at the job of the list just seen, so the linked frame of each event is known.
      // A change of the report flag goes to a reporting target every other time, so both ways are taken.
      wait_ticks(0, 1);
      listed = env.model.list_frame[0];
      wait_list(0, listed);
      for (int unsigned k = 0; k < PER_ROUND; k++) begin
        int unsigned kind;
        int unsigned candidates[$];
        int unsigned preferred[$];
        kind = (round * PER_ROUND + k) % KINDS;
        for (int unsigned i = 0; i < TARGETS; i++) begin
          bit taken;
          taken = 0;
          foreach (picked[j]) if (picked[j] == i) taken = 1;
          if (taken || env.model.node[0][i].state != NODE_LINKED) continue;
          candidates.push_back(i);
          if (!fixed_like(current[i].ctx)) preferred.push_back(i);
        end
        if (kind == 3 && kind_count[3] % 2 == 1 && preferred.size() > 0) candidates = preferred;
        if (candidates.size() == 0) continue;
        picked.push_back(candidates[$urandom_range(candidates.size() - 1)]);
        kinds.push_back(kind);
      end
      foreach (picked[i]) begin
        int unsigned fire;
        fire = fire_frame(0, picked[i], listed);
        if (fire > int'(listed) + 1 && $urandom_range(1) == 0) fire = $urandom_range(fire - 1, int'(listed) + 1);
        else in_firing_frame++;
        targets.push_back(fire);
        order.push_back(i);
      end

      // Targets of one shadow FIFO must not decrease
      order.sort(i) with (targets[i]);
      last = 0;
      foreach (order[k]) begin
        int unsigned i;
        sgn_alloc_spec spec;
        bit accepted;
        i = order[k];
        spec = changed(current[picked[i]], kinds[i]);
        env.stage(COMMIT_MODIFY, spec.alloc_id(), spec.ctx, 0, accepted, 1, FRAME_W'(targets[i]));
        if (!accepted) continue;
        kind_count[kinds[i]]++;
        if (fixed_like(current[picked[i]].ctx) && !fixed_like(spec.ctx)) to_reporting++;
        if (!fixed_like(current[picked[i]].ctx) && fixed_like(spec.ctx)) to_fixed_like++;
        current[picked[i]] = spec;
        staged.push_back(spec);
        if (targets[i] > last) last = targets[i];
      end
      if (staged.size() == 0) continue;

      // Readback after the list built with the new parameters, then one more list
      wait_list_at(0, FRAME_W'(last));
      quiet_port(0);
      check_specs(0, staged);
      release_port(0);
      $display("INFO: round %0d modified %0d Alloc-IDs, last at list %0d", round, staged.size(), FRAME_W'(last));
      wait_ticks(0, 2);
    end
    wait_ticks(0, 6);
    env.finish(TARGETS + 8);

    with_outstanding = 0;
    foreach (env.model.modify_log[0][i]) if (env.model.modify_log[0][i].outstanding != 0) with_outstanding++;
    target_reports = 0;
    foreach (env.framer[0].taken_log[i])
      if (!env.framer[0].taken_log[i].record.usage && env.framer[0].taken_log[i].record.alloc_id[LOCAL_W-1:0] < TARGETS)
        target_reports++;
    $display("RESULT: node_service_modify %0d modifies (ABmin %0d, ONU %0d, profile %0d, report flag %0d, service %0d, predictive %0d), %0d in the frame the event fires, %0d to reporting and %0d back to fixed-like, %0d with bytes outstanding, %0d reports of targets taken",
             env.model.modify_log[0].size(), kind_count[0], kind_count[1], kind_count[2], kind_count[3],
             kind_count[4], kind_count[5], in_firing_frame, to_reporting, to_fixed_like, with_outstanding,
             target_reports);
    foreach (kind_count[k]) if (kind_count[k] == 0) fail($sformatf("no modify of kind %0d was applied", k));
    if (in_firing_frame < rounds) fail($sformatf("only %0d modifies targeted the frame their event fires", in_firing_frame));
    if (to_reporting == 0 || to_fixed_like == 0) fail("the report flag did not change both ways");
    if (with_outstanding < env.model.modify_log[0].size() / 2) fail("too few modifies met bytes outstanding");
    if (target_reports == 0) fail("no report of a target came after its change to reporting");
    expect_ingest(0, 1, 1);
  endtask
endclass

// NODE_SERVICE_REACTIVATE
// Fixed Alloc-IDs served every one to three frames with a report loop of 4 frames, so grants are in flight
// at every commit. Each round deactivates and reactivates one Alloc-ID at the same list, one with the
// reactivation one to three lists later, and one by an activation over the active instance, each new
// instance on another ONU. The words and statistics are read after every commit, and late usage records of
// the old instance meet the guard of the new one.
class sgn_test_node_service_reactivate extends sgn_node_test;
  localparam int unsigned FIXED = 48;
  int unsigned rounds;
  int unsigned steps;

  function new(sgn_env env);
    super.new("node_service_reactivate", env);
    period = 16_000;
    frames_from_plusarg(8);
    rounds = frames;
    cycle_limit = longint'(rounds * 10 + 40) * period + 2_000_000;
  endfunction

  function sgn_alloc_spec moved(sgn_alloc_spec old);
    sgn_alloc_spec spec;
    spec = new(old.port, old.local_index);
    spec.ctx = old.ctx;
    spec.source = old.source;
    spec.ctx.onu_id = ONU_W'((old.ctx.onu_id + $urandom_range(20, 1)) % 64);
    spec.ctx.ab_min = BYTES_W'($urandom_range(500, 30));
    return spec;
  endfunction

  // Reads back the words of the given Alloc-IDs once the list of the frame has sealed.
  task check_after(bit [FRAME_W-1:0] frame, sgn_alloc_spec specs[$]);
    wait_list_at(0, frame);
    quiet_port(0);
    check_specs(0, specs);
    release_port(0);
    steps++;
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec current[FIXED];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;

    env.start();
    cfg = node_cfg(4);
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < FIXED; i++) begin
      current[i] = fed_spec(0, i, i % 16, (i % 3 == 0) ? SVC_FIXED : service_e'(i % 4), 0, $urandom_range(500, 30),
                            $urandom_range(3, 1), real'($urandom_range(600, 0)), 600, 2);
      specs[0].push_back(current[i]);
    end
    for (int unsigned i = FIXED; i < FIXED + 8; i++)
      specs[0].push_back(fed_spec(0, i, i % 16, SVC_ASSURED, 1, 200, 2, real'($urandom_range(400, 50))));
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    wait_ticks(0, 6);

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned same;
      int unsigned later;
      int unsigned over;
      int unsigned gap;
      bit [FRAME_W-1:0] listed;
      bit accepted;
      sgn_alloc_spec spec;
      sgn_alloc_spec step[$];
      same = (3 * round) % FIXED;
      later = (3 * round + 1) % FIXED;
      over = (3 * round + 2) % FIXED;
      gap = $urandom_range(3, 1);
      wait_ticks(0, 1);
      listed = env.model.list_frame[0];
      wait_list(0, listed);

      // Same list: deactivate, then activate on another ONU. Later: deactivate now, activate after the gap.
      current[same] = moved(current[same]);
      env.stage(COMMIT_DEACTIVATE, current[same].alloc_id(), '0, 0, accepted, 1, listed + 1'b1, 4'hF, 0);
      env.stage(COMMIT_ACTIVATE, current[same].alloc_id(), current[same].ctx, 0, accepted, 1, listed + 1'b1);
      env.stage(COMMIT_DEACTIVATE, current[later].alloc_id(), '0, 0, accepted, 1, listed + 1'b1, 4'hF, 0);
      step.delete();
      step.push_back(current[same]);
      step.push_back(current[later]);
      check_after(listed + 1'b1, step);

      current[later] = moved(current[later]);
      current[over] = moved(current[over]);
      env.stage(COMMIT_ACTIVATE, current[later].alloc_id(), current[later].ctx, 0, accepted, 1,
                listed + 1'b1 + FRAME_W'(gap));
      env.stage(COMMIT_ACTIVATE, current[over].alloc_id(), current[over].ctx, 0, accepted, 1,
                listed + 1'b1 + FRAME_W'(gap));
      step.push_back(current[over]);
      step[1] = current[later];
      check_after(listed + 1'b1 + FRAME_W'(gap), step);

      // Two lists on, the late records of the old instances have met the new ones
      check_after(listed + 3'd3 + FRAME_W'(gap), step);
      $display("INFO: round %0d reactivated 0x%03h at list %0d, 0x%03h and 0x%03h at list %0d", round,
               current[same].alloc_id(), listed + 1'b1, current[later].alloc_id(), current[over].alloc_id(),
               listed + 1'b1 + FRAME_W'(gap));
    end
    wait_ticks(0, 6);
    env.finish(FIXED + 8);
    $display("RESULT: node_service_reactivate %0d rounds, %0d readbacks, %0d records dropped (ERR_DROPPED)", rounds, steps,
             env.model.err_count[0][ERR_DROPPED]);
    if (steps != 3 * rounds) fail($sformatf("%0d readbacks, expected %0d", steps, 3 * rounds));
    expect_ingest(0, 1, 1);
  endtask
endclass

// NODE_BYTES_OVERFLOW
// Port 0 serves about 100 fixed-like Alloc-IDs per frame with a report loop of 8 frames, so the node bytes
// of about 100 Alloc-IDs wait for their usage records at once, and those served every frame collect the
// bytes of several services. Port 1 has one Alloc-ID granted 140,000 bytes in every list and no usage
// stream, so the bytes granted from its node add up past 2^20 with no record of its own to take them.
// Words are read back halfway and at the end.
class sgn_test_node_bytes_overflow extends sgn_node_test;
  localparam int unsigned EVERY_FRAME = 80;
  localparam int unsigned EVERY_OTHER = 40;
  localparam int unsigned REPORTING = 16;
  int unsigned checks;

  function new(sgn_env env);
    super.new("node_bytes_overflow", env);
    period = 16_000;
    frames_from_plusarg(24);
    cycle_limit = longint'(frames + 40) * period + 2_000_000;
  endfunction

  task check_sample(int unsigned port, sgn_alloc_spec specs[$], int unsigned count);
    sgn_alloc_spec picked[$];
    bit [FRAME_W-1:0] listed;
    picked = specs;
    picked.shuffle();
    while (picked.size() > count) void'(picked.pop_back());
    wait_ticks(port, 1);
    listed = env.model.list_frame[port];
    wait_list(port, listed);
    quiet_port(port);
    check_specs(port, picked);
    release_port(port);
    checks++;
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    port_cfg_t cfg;

    env.start();
    cfg = node_cfg(8);
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < EVERY_FRAME + EVERY_OTHER; i++)
      specs[0].push_back(fed_spec(0, i, i / 4, (i % 5 == 0) ? SVC_BEST_EFFORT : SVC_FIXED, 0,
                                  $urandom_range(400, 40), (i < EVERY_FRAME) ? 1 : 2,
                                  ($urandom_range(2) == 0) ? 0.0 : real'($urandom_range(600, 20)), 400, 2));
    for (int unsigned i = 200; i < 200 + REPORTING; i++)
      specs[0].push_back(fed_spec(0, i, 60 + i % 8, service_e'(1 + i % 3), 1, 200, $urandom_range(4, 1),
                                  real'($urandom_range(800, 50)), 900, 2));
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;

    // One large grant per list and nothing coming back
    cfg = node_cfg(0);
    cfg.granule_log = 0;
    cfg.gtd_budget = 152_000;
    env.write_port_cfg(1, cfg, 1);
    specs[1].push_back(make_spec(1, 7, 3, SVC_FIXED, 0, 140_000, 1));
    specs[1].push_back(make_spec(1, 8, 4, SVC_FIXED, 0, 5_000, 1));
    env.scoreboard.miss_target_zero[1] = 1;

    offsets = '{default: 0};
    offsets[1] = period / 2;
    start_ports_at(NUM_PORTS'(3), offsets);
    provision_ports(NUM_PORTS'(3), specs);
    wait_ticks(0, frames / 2);
    check_sample(0, specs[0], 24);
    check_sample(1, specs[1], 2);
    wait_ticks(0, frames / 2);
    check_sample(1, specs[1], 2);
    env.finish(EVERY_FRAME + EVERY_OTHER + REPORTING);
    $display("RESULT: node_bytes_overflow %0d fixed services per list on port 0, %0d usage records taken, %0d lists of 140,000 bytes on port 1, %0d readbacks",
             EVERY_FRAME + EVERY_OTHER / 2, env.framer[0].usage_taken, env.scoreboard.lists[1], checks);
    if (env.scoreboard.lists[1] < 9) fail("port 1 streamed too few lists for its grants to pass 2^20 bytes");
    expect_ingest(0, 1, 1);
  endtask
endclass

// NODE_BYTES_WALKS
// Eight ports tick within 280 cycles of each other and cut off 3,790 cycles apart, so every walk has
// ended before the first job and about 320 walked fixed-like nodes wait for their jobs at once, more
// than the calendar holds. Port 3 stops taking beats for a while, so jobs are skipped, the port walks
// again with due events still unserved, and commits change Alloc-IDs whose events are due. Every list,
// and the words of every port at the end, follow the model.
class sgn_test_node_bytes_walks extends sgn_node_test;
  localparam int unsigned PER_PORT = 40;
  localparam int unsigned STALLED = 3;

  function new(sgn_env env);
    super.new("node_bytes_walks", env);
    period = 40_000;
    frames_from_plusarg(10);
    cycle_limit = longint'(frames + 30) * period + 2_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    int unsigned modified;

    env.start();

    // The commits of eight ports at one time wait for each other's commits and walks, so a port's shadow
    // FIFO may still hold the last batch well after its tick.
    env.tick_guard_after = 10_000;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      int unsigned cutoff;
      cutoff = 4_000 + p * (JOB_BUDGET + 40);
      cfg = node_cfg(2 + p % 3, cutoff, cutoff + JOB_BUDGET + 1_000);
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < PER_PORT; i++)
        specs[p].push_back(fed_spec(p, 3 * i, i / 2, (i % 4 == 1) ? SVC_NON_ASSURED : SVC_FIXED, 0,
                                    $urandom_range(400, 40), 1, real'($urandom_range(500, 0)), 500, 2));
      for (int unsigned i = 0; i < 6; i++)
        specs[p].push_back(fed_spec(p, 300 + i, 40 + i, service_e'(1 + i % 3), 1, 150, 2,
                                    real'($urandom_range(600, 50)), 700, 1));
      attach_specs(p, specs[p]);
      loop_on(p, cfg.loop_delay);
      env.scoreboard.miss_target_zero[p] = (p != STALLED);
      offsets[p] = 40 * p;
    end
    env.scoreboard.allow_skip[STALLED] = 1;
    start_ports_at('1, offsets);
    provision_ports('1, specs);
    wait_ticks(0, frames / 2);

    // Stop draining port 3. Once its jobs are skipped, its events stay due through the next commits,
    // which change the fields the fixed pass serves from.
    while (!env.framer[STALLED].in_list()) @(env.ctrl.cb);
    env.framer[STALLED].stopped = 1;
    wait_ticks(STALLED, 3);
    for (int unsigned i = 0; i < 8; i++) begin
      sgn_alloc_spec spec;
      bit accepted;
      spec = new(STALLED, specs[STALLED][i].local_index);
      spec.ctx = specs[STALLED][i].ctx;
      spec.ctx.ab_min = BYTES_W'($urandom_range(600, 40));
      spec.ctx.onu_id = ONU_W'(200 + i);
      spec.ctx.profile = PROFILE_W'(spec.ctx.profile + 1'b1);
      env.stage(COMMIT_MODIFY, spec.alloc_id(), spec.ctx, (i < 4) ? 1 : 2, accepted);
      if (accepted) modified++;
    end
    wait_ticks(STALLED, 2);
    env.framer[STALLED].stopped = 0;
    wait_ticks(0, frames / 2);
    env.finish(PER_PORT + 6);
    $display("RESULT: node_bytes_walks %0d walked fixed-like nodes per tick round, port %0d skipped %0d jobs and took %0d modifies of due Alloc-IDs",
             NUM_PORTS * PER_PORT, STALLED, env.scoreboard.skipped_frames[STALLED].size(), modified);
    if (env.scoreboard.skipped_frames[STALLED].size() < 2) fail($sformatf("port %0d skipped fewer than two jobs", STALLED));
    if (modified == 0) fail("no modify was staged while the port skipped its jobs");
    for (int unsigned p = 0; p < NUM_PORTS; p++) expect_ingest(p, 1, 1);
  endtask
endclass

function automatic sgn_test make_node_test(string name, sgn_env env);
  case (name)
    "node_service_stats": begin
      sgn_test_node_service_stats chosen = new(env);
      return chosen;
    end
    "node_service_modify": begin
      sgn_test_node_service_modify chosen = new(env);
      return chosen;
    end
    "node_service_reactivate": begin
      sgn_test_node_service_reactivate chosen = new(env);
      return chosen;
    end
    "node_bytes_overflow": begin
      sgn_test_node_bytes_overflow chosen = new(env);
      return chosen;
    end
    "node_bytes_walks": begin
      sgn_test_node_bytes_walks chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
