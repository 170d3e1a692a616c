// SHARED STEPS OF THE MEMORY REVIEW TESTS
virtual class sgn_review_test extends sgn_ingest_test;
  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  // Ticks of the given ports start at base plus their own offsets.
  task start_ports_at(bit [NUM_PORTS-1:0] mask, int unsigned offsets[NUM_PORTS]);
    longint unsigned base;
    env.enable_ports(mask);
    base = env.now() + 2_000;
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      if (mask[p]) env.framer[p].start_ticks(base + offsets[p], FRAME_W'($urandom), period);
  endtask

  // Stops the port's records, lets the block apply those it took and brings the model to the same point.
  task quiet_port(int unsigned port);
    env.framer[port].hold = 1;
    while (env.framer[port].usage_valid || env.framer[port].report_valid) @(env.ctrl.cb);
    env.wait_cycles(200);
    env.model.apply_records(port);
  endtask

  function void release_port(int unsigned port);
    env.framer[port].hold = 0;
  endfunction

  task check_specs(int unsigned port, sgn_alloc_spec specs[$]);
    foreach (specs[i]) env.check_alloc_state(port, specs[i].local_index);
  endtask

  function sgn_alloc_spec reporting_spec(int unsigned port, int unsigned local_index, service_e service,
                                         int unsigned si_max, int unsigned si_min, real rate);
    sgn_alloc_spec spec;
    sgn_traffic_cbr source;
    spec = make_spec(port, local_index, local_index / 2, service, 1, $urandom_range(300, 100), si_max,
                     $urandom_range(900, 300), si_min);
    spec.ctx.weight = WEIGHT_W'($urandom_range(4, 1));
    source = new(rate);
    spec.source = source;
    return spec;
  endfunction
endclass

// USAGE_DURING_JOB
// Port 1 seals a long list just ahead of port 0, so port 0's job is queued and then runs while its framer
// keeps offering usage records and reports of the Alloc-IDs in that job. Those records wait in the input
// FIFO until the seal, so outstanding bytes and the next lists follow the model.
class sgn_test_usage_during_job extends sgn_review_test;
  localparam int unsigned AHEAD = 150;  // cycles from port 1's tick to port 0's
  localparam int unsigned OPEN_AFTER = 16;  // cycles after the cutoff before records flow again
  longint unsigned port1_starts[$];
  bit stop_watch;

  function new(sgn_env env);
    super.new("usage_during_job", env);
    period = 16_000;
    frames_from_plusarg(16);
    cycle_limit = longint'(frames + 24) * period + 1_000_000;
  endfunction

  task watch_port1();
    bit streaming;
    streaming = 0;
    while (!stop_watch) begin
      @(env.ctrl.cb);
      if (env.framer[1].in_list() && !streaming) port1_starts.push_back(env.framer[1].current.first_valid_cycle);
      streaming = env.framer[1].in_list();
    end
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    int unsigned queued;
    int unsigned running;
    int unsigned start_tick;
    port_cfg_t cfg;

    env.start();
    cfg = plain_cfg(3_000, 15_000);
    cfg.loop_delay = 2;
    env.write_port_cfg(0, cfg, 1);
    env.write_port_cfg(1, cfg, 1);

    // Port 0: reporting Alloc-IDs of every type, visited in most jobs, and fixed bystanders
    for (int unsigned i = 0; i < 48; i++)
      specs[0].push_back(reporting_spec(0, i, service_e'(1 + i % 3), $urandom_range(3, 1), $urandom_range(2, 1),
                                        real'($urandom_range(900, 100))));
    for (int unsigned i = 48; i < 96; i++)
      specs[0].push_back(make_spec(0, i, i / 2, SVC_FIXED, 0, $urandom_range(300, 50), $urandom_range(4, 1)));

    // Port 1: a full fixed list every frame
    for (int unsigned i = 0; i < 160; i++) specs[1].push_back(make_spec(1, i, i / 2, SVC_FIXED, 0, 80, 1));
    attach_specs(0, specs[0]);
    attach_specs(1, specs[1]);
    loop_on(0, cfg.loop_delay);
    loop_on(1, cfg.loop_delay);
    env.framer[0].open_after_cutoff = OPEN_AFTER;
    env.scoreboard.miss_target_zero[0] = 1;
    env.scoreboard.miss_target_zero[1] = 1;

    offsets = '{default: 0};
    offsets[0] = AHEAD;
    start_ports_at(NUM_PORTS'(3), offsets);
    fork
      watch_port1();
    join_none
    provision_ports(NUM_PORTS'(3), specs);
    wait_ticks(0, 2);

    // Slow offers leave records for the cutoff, some taken while queued and some while running
    start_tick = env.framer[0].ticks_sent;
    while (env.framer[0].ticks_sent < start_tick + frames) begin
      wait_ticks(0, 1);
      env.framer[0].offer_percent = $urandom_range(3, 1);
    end
    env.framer[0].offer_percent = 100;
    env.finish(96);
    stop_watch = 1;

    // A record taken after port 1's list began streaming met port 0's job running
    queued = 0;
    running = 0;
    foreach (env.framer[0].in_job_cycles[i]) begin
      longint unsigned taken;
      bit after_seal;
      taken = env.framer[0].in_job_cycles[i];
      after_seal = 0;
      foreach (port1_starts[j])
        if (port1_starts[j] <= taken && taken - port1_starts[j] < period / 2) after_seal = 1;
      if (after_seal) running++;
      else queued++;
    end
    report_loop(0);
    $display("RESULT: usage_during_job %0d records of port 0 taken while its job was queued, %0d while it ran",
             queued, running);
    if (queued == 0) fail("no record of port 0 was taken while its job was queued");
    if (running == 0) fail("no record of port 0 was taken while its job was running");
    expect_ingest(0, 1, 1);
  endtask
endclass

// MODIFY_KEEPS_STATE
// Parameter changes of Alloc-IDs that have a standing request, bytes outstanding and statistics. The request
// word and the statistics read back after the commit, and every later list, follow the model.
class sgn_test_modify_keeps_state extends sgn_review_test;
  int unsigned rounds = 8;
  localparam int unsigned PER_ROUND = 3;

  function new(sgn_env env);
    super.new("modify_keeps_state", env);
    period = 16_000;
    cycle_limit = 6_000_000;
  endfunction

  function sgn_alloc_spec changed(sgn_alloc_spec old);
    sgn_alloc_spec spec;
    int unsigned si_max;
    int unsigned offset;
    spec = new(old.port, old.local_index);
    spec.ctx = old.ctx;
    spec.source = old.source;
    si_max = $urandom_range(8, 1);
    offset = $urandom_range(si_max, 1);
    spec.ctx.ab_min = BYTES_W'($urandom_range(400, 80));
    spec.ctx.ab_sur = BYTES_W'($urandom_range(1_200, 200));
    spec.ctx.weight = WEIGHT_W'($urandom_range(4, 1));
    spec.ctx.si_min = SI_W'($urandom_range(3, 1));
    spec.ctx.si_max = SI_W'(si_max);
    spec.ctx.offset = SI_W'(offset);
    spec.ctx.range = RANGE_W'($urandom_range((si_max - offset > 7) ? 7 : si_max - offset, 0));
    return spec;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec reporting[$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned full_state;
    port_cfg_t cfg;

    env.start();
    cfg = plain_cfg();
    cfg.loop_delay = 4;
    env.write_port_cfg(0, cfg, 1);

    // Arrivals above ABmin plus ABsur keep requests standing, and the loop delay keeps bytes outstanding
    for (int unsigned i = 0; i < 24; i++) begin
      sgn_alloc_spec spec;
      spec = reporting_spec(0, i, service_e'(1 + i % 3), 2, $urandom_range(2, 1), real'($urandom_range(2_000, 1_200)));
      specs[0].push_back(spec);
      reporting.push_back(spec);
    end
    for (int unsigned i = 24; i < 40; i++)
      specs[0].push_back(make_spec(0, i, i / 2, SVC_FIXED, 0, $urandom_range(300, 50), $urandom_range(4, 1)));
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    wait_ticks(0, 8);

    for (int unsigned round = 0; round < rounds; round++) begin
      sgn_alloc_spec picked[$];
      bit [FRAME_W-1:0] target;
      reporting.shuffle();
      for (int unsigned i = 0; i < PER_ROUND; i++) begin
        sgn_alloc_spec spec;
        spec = changed(reporting[i]);
        env.modify(spec, 2);
        picked.push_back(spec);
        foreach (specs[0][j]) if (specs[0][j].local_index == spec.local_index) specs[0][j] = spec;
        foreach (reporting[j]) if (reporting[j].local_index == spec.local_index) reporting[j] = spec;
      end
      target = env.model.last_target[0];

      // Readback once the list built with the new parameters has sealed
      wait_list(0, target);
      quiet_port(0);
      check_specs(0, picked);
      release_port(0);
      $display("INFO: round %0d modified %0d Alloc-IDs at list %0d", round, PER_ROUND, target);
      wait_ticks(0, 2);
    end
    wait_ticks(0, 4);
    env.finish(64);

    full_state = 0;
    foreach (env.model.modify_log[0][i]) begin
      modify_point_t point;
      point = env.model.modify_log[0][i];
      if (point.request != 0 && point.outstanding != 0 && point.granted != 0) full_state++;
    end
    $display("RESULT: modify_keeps_state %0d modifies, %0d with a request, outstanding bytes and granted bytes",
             env.model.modify_log[0].size(), full_state);
    if (env.model.modify_log[0].size() != rounds * PER_ROUND)
      fail($sformatf("%0d modifies applied, expected %0d", env.model.modify_log[0].size(), rounds * PER_ROUND));
    if (full_state < rounds) fail($sformatf("only %0d modifies met a request, outstanding and granted bytes", full_state));
    expect_ingest(0, 1, 1);
  endtask
endclass

// STAT_READ_ORDER
// Indirect statistics reads issued back to back on a few Alloc-IDs while they are granted every frame and
// their usage records stream in. Each read must equal the counters after one update of that Alloc-ID, or
// lie inside the grants of the list being built, never one earlier than the read before it, and the final
// reads must equal the model.
class sgn_test_stat_read_order extends sgn_review_test;
  localparam int unsigned WATCHED = 8;
  int unsigned steady_frames = 12;
  int unsigned watched[$];

  typedef struct {
    int unsigned local_index;
    stat_word_t seen;
    longint unsigned issued;
  } stat_read_t;
  stat_read_t reads[$];
  bit stop_reads;
  bit reader_done;

  function new(sgn_env env);
    super.new("stat_read_order", env);
    period = 16_000;
    cycle_limit = 3_000_000;
  endfunction

  task read_stat(int unsigned local_index, output stat_word_t seen);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    env.read_indirect(IND_STATISTICS, alloc_id_of(PORT_W'(0), LOCAL_W'(local_index)), (STAT_W + 31) / 32, value);
    seen = stat_word_t'(value[STAT_W-1:0]);
  endtask

  task reader();
    int unsigned next;
    next = 0;
    while (!stop_reads) begin
      stat_read_t item;
      item.local_index = watched[($urandom_range(3) == 0) ? $urandom_range(WATCHED - 1) : next];
      next = (next + 1) % WATCHED;
      item.issued = env.now();
      read_stat(item.local_index, item.seen);
      reads.push_back(item);
    end
    reader_done = 1;
  endtask

  // Position of a read in its Alloc-ID's history, searched from the position of the read before it.
  // A job adds the grants of its list as it writes each word back, so a read during the job may see
  // part of them. Such a read takes the position before the list's grant point.
  function int find_point(int unsigned local_index, stat_word_t seen, int from);
    for (int j = from; j < env.model.stat_history[0][local_index].size(); j++) begin
      stat_point_t point;
      stat_point_t previous;
      point = env.model.stat_history[0][local_index][j];
      if (seen.granted == COUNTER_W'(point.granted) && seen.used == COUNTER_W'(point.used) &&
          seen.idle == COUNTER_W'(point.idle))
        return j;
      if (j == 0) continue;
      previous = env.model.stat_history[0][local_index][j-1];
      if (point.used == previous.used && point.idle == previous.idle && seen.used == COUNTER_W'(point.used) &&
          seen.idle == COUNTER_W'(point.idle) && seen.granted > COUNTER_W'(previous.granted) &&
          seen.granted < COUNTER_W'(point.granted) && j - 1 >= from)
        return j - 1;
    end
    return -1;
  endfunction

  function void check_reads();
    int position[int unsigned];
    int unsigned misses_seen[int unsigned];
    int unsigned moved;
    moved = 0;
    foreach (watched[i]) begin
      position[watched[i]] = 0;
      misses_seen[watched[i]] = 0;
    end
    foreach (reads[r]) begin
      stat_read_t item;
      int found;
      int earlier;
      item = reads[r];
      found = find_point(item.local_index, item.seen, position[item.local_index]);
      if (found < 0) begin
        earlier = find_point(item.local_index, item.seen, 0);
        fail($sformatf("alloc 0x%03h read at cycle %0d: granted %0d used %0d idle %0d %s", alloc_id_of(PORT_W'(0), LOCAL_W'(
                       item.local_index)), item.issued, item.seen.granted, item.seen.used, item.seen.idle,
                       (earlier >= 0) ? $sformatf("went back to update %0d from update %0d", earlier,
                                                  position[item.local_index]) :
                                        "matches no point of its updates"));
        continue;
      end
      if (found != position[item.local_index]) moved++;
      position[item.local_index] = found;
      if (item.seen.misses < misses_seen[item.local_index])
        fail($sformatf("alloc 0x%03h read at cycle %0d: misses went back from %0d to %0d", alloc_id_of(PORT_W'(0), LOCAL_W'(
                       item.local_index)), item.issued, misses_seen[item.local_index], item.seen.misses));
      misses_seen[item.local_index] = item.seen.misses;
    end
    $display("RESULT: stat_read_order %0d statistics reads on %0d Alloc-IDs, %0d saw a newer update than the read before",
             reads.size(), WATCHED, moved);
    if (moved < 4 * WATCHED) fail($sformatf("only %0d reads saw the counters move", moved));
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    port_cfg_t cfg;

    env.start();
    env.axi.max_delay_aw = 0;
    env.axi.max_delay_w = 0;
    env.axi.max_delay_b = 0;
    env.axi.max_delay_ar = 0;
    env.axi.max_delay_r = 0;
    cfg = plain_cfg();
    cfg.loop_delay = 1;
    env.write_port_cfg(0, cfg, 1);
    env.write_port_cfg(1, cfg, 1);

    // Port 0 grants every watched Alloc-ID in every list, port 1 adds traffic of its own
    for (int unsigned i = 0; i < 40; i++)
      specs[0].push_back(reporting_spec(0, i, service_e'(1 + i % 3), 1, 1, real'($urandom_range(1_500, 200))));
    for (int unsigned i = 40; i < 200; i++)
      specs[0].push_back(make_spec(0, i, i / 2, SVC_FIXED, 0, $urandom_range(400, 100), 1));
    for (int unsigned i = 0; i < 80; i++) specs[1].push_back(make_spec(1, i, i / 2, SVC_FIXED, 0, 200, 1));
    for (int unsigned i = 0; i < WATCHED; i++) begin
      int unsigned local_index;
      local_index = (i < WATCHED / 2) ? i : 40 + 7 * i;
      watched.push_back(local_index);
      env.model.stat_watch[0][local_index] = 1;
    end
    attach_specs(0, specs[0]);
    attach_specs(1, specs[1]);
    loop_on(0, cfg.loop_delay);
    loop_on(1, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;
    offsets = '{default: 0};
    offsets[1] = period / 2;
    start_ports_at(NUM_PORTS'(3), offsets);
    provision_ports(NUM_PORTS'(3), specs);
    wait_ticks(0, 2);

    fork
      reader();
    join_none
    wait_ticks(0, steady_frames);
    stop_reads = 1;
    wait (reader_done);
    env.finish(64);

    // Once everything has drained the reads are exact
    foreach (watched[i]) begin
      stat_read_t item;
      stat_word_t expected;
      item.local_index = watched[i];
      item.issued = env.now();
      read_stat(item.local_index, item.seen);
      reads.push_back(item);
      expected = stat_word_t'(env.model.stat_word(0, item.local_index));
      if (item.seen != expected)
        fail($sformatf("alloc 0x%03h final read: granted %0d used %0d idle %0d misses %0d, expected %0d %0d %0d %0d",
                       alloc_id_of(PORT_W'(0), LOCAL_W'(item.local_index)), item.seen.granted, item.seen.used, item.seen.idle,
                       item.seen.misses, expected.granted, expected.used, expected.idle, expected.misses));
    end
    check_reads();
    expect_ingest(0, 1, 1);
  endtask
endclass

// INSERT_QUEUE_FULL
// Four ports with 512 Alloc-IDs each, every one due in every list and granted surplus under SImin, so each
// job posts up to 1,024 calendar inserts. Their cutoffs fall within a few cycles, so the jobs run back to back
// and each posts its inserts while those of the jobs before it are still draining. The queue fills, which is
// counted as ERR_QUEUE, and every list still follows the model.
class sgn_test_insert_queue_full extends sgn_review_test;
  localparam int unsigned PROVISION_PERIOD = 16_000;
  localparam int unsigned STRESS_PERIOD = 30_000;
  int unsigned ports = 4;
  int unsigned stress_frames;
  int unsigned stress_start[NUM_PORTS][4];  // surplus-only visits, notes, contenders, colorless grants
  int unsigned stress_end[NUM_PORTS][4];

  function new(sgn_env env, string name = "insert_queue_full");
    super.new(name, env);
    period = PROVISION_PERIOD;
    if (!$value$plusargs("FRAMES=%d", stress_frames)) stress_frames = 6;
    cycle_limit = 64 * longint'(PROVISION_PERIOD) + longint'(stress_frames + 6) * STRESS_PERIOD;
  endfunction

  virtual function sgn_alloc_spec stress_spec(int unsigned port, int unsigned local_index);
    sgn_alloc_spec spec;
    sgn_traffic_cbr source;
    spec = make_spec(port, local_index, local_index / 8, SVC_NON_ASSURED, 1, 32, 1, 96, 2 + local_index % 8);
    source = new(1_000.0);
    spec.source = source;
    return spec;
  endfunction

  // Model figures at the first stress list and after the last
  function void stress_mark(int unsigned frame);
    for (int unsigned p = 0; p < ports; p++) begin
      int unsigned figures[4];
      figures = '{env.model.surplus_only_visits[p], env.model.notes[p], env.model.contenders[p],
                  env.model.colorless_grants[p]};
      if (frame == 0) stress_start[p] = figures;
      stress_end[p] = figures;
    end
  endfunction

  function int unsigned in_stress(int unsigned port, int unsigned figure);
    return stress_end[port][figure] - stress_start[port][figure];
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    int unsigned offsets[NUM_PORTS];
    bit [NUM_PORTS-1:0] mask;
    longint unsigned base;
    int unsigned total;
    port_cfg_t cfg;

    env.start();
    mask = NUM_PORTS'((1 << ports) - 1);
    cfg = plain_cfg(2_500, 15_000);
    cfg.loop_delay = 1;
    for (int unsigned p = 0; p < ports; p++) begin
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) specs[p].push_back(stress_spec(p, i));
      attach_specs(p, specs[p]);
      env.scoreboard.miss_target_zero[p] = 1;
      env.queue_expected[p] = -1;
      offsets[p] = p * (PROVISION_PERIOD / ports);
    end

    // Provisioning with the cutoffs spread over the frame
    start_ports_at(mask, offsets);
    provision_ports(mask, specs);
    wait_ticks(ports - 1, 2);

    // Every port ticks within a few cycles of the others, with traffic on
    wait_after_tick(ports - 1, 1_000);
    cfg.deadline = CYCLE_W'(STRESS_PERIOD - 1_000);
    base = env.framer[ports - 1].next_tick_cycle + PROVISION_PERIOD;
    for (int unsigned p = 0; p < ports; p++) begin
      env.write_port_cfg(p, cfg);
      loop_on(p, cfg.loop_delay);
      env.framer[p].period = STRESS_PERIOD;
    end
    wait_until_ticks_done(mask);
    for (int unsigned p = 0; p < ports; p++) env.framer[p].next_tick_cycle = base + 4 * p;

    // Port 0's job is the first of each group, so its own cycles are those of a lone job
    for (int unsigned frame = 0; frame < stress_frames; frame++) begin
      bit [AXI_DATA_W-1:0] job_cycles;
      int unsigned waits[$];
      stress_mark(frame);
      wait_ticks(ports - 1, 1);
      wait_list(ports - 1, env.framer[ports-1].last_frame + 1'b1);
      env.read_reg(port_reg(0, PREG_JOB_CYCLES), job_cycles);
      for (int unsigned p = 0; p < ports; p++) begin
        int unsigned count;
        read_error_count(p, ERR_QUEUE, count);
        waits.push_back(count);
      end
      $display("INFO: stress list %0d: port 0 job %0d cycles from cutoff to seal, ERR_QUEUE so far %p", frame,
               job_cycles[15:0], waits);
    end
    stress_mark(stress_frames);
    wait_ticks(0, 1);
    env.finish(32);

    total = 0;
    for (int unsigned p = 0; p < ports; p++) begin
      int unsigned count;
      read_error_count(p, ERR_QUEUE, count);
      total += count;
      $display("INFO: port %0d ERR_QUEUE %0d, in the stress lists %0d visits only for surplus, %0d colorless notes, %0d contenders, %0d colorless grants",
               p, count, in_stress(p, 0), in_stress(p, 1), in_stress(p, 2), in_stress(p, 3));
    end
    $display("RESULT: %s %0d inserts waited for room over %0d ports", name, total, ports);
    if (total == 0) fail("the calendar insert queue never filled");
    for (int unsigned p = 0; p < ports; p++) expect_ingest(p, 1, 1);
  endtask

  // Waits until every port of the mask has taken its next tick at the old spacing.
  task wait_until_ticks_done(bit [NUM_PORTS-1:0] mask);
    for (int unsigned p = 0; p < ports; p++) if (mask[p]) wait_ticks(p, 1);
  endtask
endclass

// HEADROOM_SIMIN
// One port of 512 reporting non-assured Alloc-IDs due in every list, each granted surplus under an SImin of
// 2 to 9, so every job also posts its SImin events. Reports start once all of them are active, so the first
// list with requests grants surplus to all 512 at once. Each job runs alone and must seal within the job
// budget.
class sgn_test_headroom_simin extends sgn_review_test;
  int unsigned full_frames = 10;

  function new(sgn_env env);
    super.new("headroom_simin", env);
    period = 16_000;
    cycle_limit = 4_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned worst;
    int unsigned over;
    int unsigned surplus_before;
    port_cfg_t cfg;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = plain_cfg(6_000, 6_000 + JOB_BUDGET);
    cfg.loop_delay = 2;
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) begin
      sgn_alloc_spec spec;
      sgn_traffic_cbr source;
      spec = make_spec(0, i, i / 8, SVC_NON_ASSURED, 1, 32, 1, 96, 2 + i % 8);
      source = new(1_000.0);
      spec.source = source;
      specs[0].push_back(spec);
    end
    attach_specs(0, specs[0]);
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    wait_after_tick(0, 1_000);
    loop_on(0, cfg.loop_delay);

    worst = 0;
    over = 0;
    surplus_before = env.scoreboard.surplus_grants[0];
    for (int unsigned frame = 0; frame < full_frames; frame++) begin
      bit [AXI_DATA_W-1:0] job_cycles;
      bit [FRAME_W-1:0] list_frame;
      sgn_grant_list list;
      wait_ticks(0, 1);
      list_frame = env.framer[0].last_frame + 1'b1;
      wait_list(0, list_frame);
      env.read_reg(port_reg(0, PREG_JOB_CYCLES), job_cycles);
      list = list_of(0, list_frame);
      $display("INFO: list %0d: %0d records, %0d surplus grants, job %0d cycles from cutoff to seal", list_frame,
               (list == null) ? 0 : list.records.size(), env.scoreboard.surplus_grants[0] - surplus_before,
               job_cycles[15:0]);
      surplus_before = env.scoreboard.surplus_grants[0];
      if (job_cycles[15:0] > worst) worst = job_cycles[15:0];
      if (job_cycles[15:0] > JOB_BUDGET) over++;
    end
    env.finish(64);
    $display("RESULT: headroom_simin worst job %0d cycles from cutoff to seal, %0d of %0d jobs over the budget %0d",
             worst, over, full_frames, JOB_BUDGET);
    if (env.scoreboard.max_records[0] != MAX_RECORDS)
      fail($sformatf("longest list %0d records, expected %0d", env.scoreboard.max_records[0], MAX_RECORDS));
    if (over > 0) fail($sformatf("%0d jobs sealed later than %0d cycles after the cutoff, worst %0d", over, JOB_BUDGET, worst));
    expect_ingest(0, 1, 1);
  endtask
endclass

// INSERT_QUEUE_DEMAND
// The insert_queue_full load on six ports, with the demand pass serving most Alloc-IDs, so that it posts
// inserts, contender entries and colorless notes while the insert queue is full. SImax 1 events are always
// at their deadline and go to the fixed pass, so the demand-pass Alloc-IDs take SImax 2 with OFFSET 1. In
// every eight local indexes, from 32 up:
//
//   0  non-assured, predictive, SImax 2, SImin 2 to 9     insert, contender and note
//   1  non-assured, SImax 2, SImin 2 to 9                 insert and contender, companion of 0
//   2  non-assured, SImax 2, SImin 2 to 9                 insert and contender
//   3  assured, predictive, SImax 2                       insert and note
//   4  best effort, SImax 2, SImin 2 to 9                 insert and contender, companion of 3 and 6
//   5  non-assured, SImax 2, SImin 2 to 9                 insert and contender
//   6  best effort, predictive, SImax 2, SImin 2 to 9     insert, contender and note
//   7  non-assured, SImax 4, OFFSET 3, RANGE 1, SImin 1   mostly contender only
//
// Below 32, fixed Alloc-IDs due every list post their inserts in the fixed pass, and the even ones of 16 to 31
// are reporting and predictive, so the fixed pass notes them too.
class sgn_test_insert_queue_demand extends sgn_test_insert_queue_full;
  localparam int unsigned FIXED_BELOW = 32;

  function new(sgn_env env);
    super.new(env, "insert_queue_demand");
    ports = 6;
  endfunction

  virtual function sgn_alloc_spec stress_spec(int unsigned port, int unsigned local_index);
    sgn_alloc_spec spec;
    sgn_traffic_cbr source;
    int unsigned onu;
    int unsigned simin;
    onu = local_index / 8;
    simin = 2 + (local_index / 8) % 8;
    if (local_index < FIXED_BELOW) begin
      bit predictive;
      predictive = local_index >= FIXED_BELOW / 2 && local_index % 2 == 0;
      spec = make_spec(port, local_index, onu, SVC_FIXED, predictive, 32, 1);
      spec.ctx.predictive = predictive;
      if (predictive) spec.ctx.companion = LOCAL_W'(local_index + 1);
    end else begin
      case (local_index % 8)
        3: spec = make_spec(port, local_index, onu, SVC_ASSURED, 1, 32, 1);
        4, 6: spec = make_spec(port, local_index, onu, SVC_BEST_EFFORT, 1, 32, 1, 96, simin);
        7: begin
          // Poll every three or four frames, so the reports come back during the stress lists and the
          // lists between events see a request. A long SImax polls only at the activation, before the
          // report loop is on.
          spec = make_spec(port, local_index, onu, SVC_NON_ASSURED, 1, 32, 4, 96, 1);
          spec.ctx.offset = 3;
          spec.ctx.range = 1;
        end
        default: spec = make_spec(port, local_index, onu, SVC_NON_ASSURED, 1, 32, 1, 96, simin);
      endcase
      // Colorless grants raise a companion's outstanding bytes past its reports, so the surplus-only
      // Alloc-IDs of index 7 are nobody's companion
      if (local_index % 8 inside {0, 3, 6}) begin
        spec.ctx.predictive = 1;
        spec.ctx.companion = LOCAL_W'((local_index % 8 == 6) ? local_index - 2 : local_index + 1);
      end

      // An event placed one frame ahead of a deadline two frames out is due without being urgent, so the
      // demand pass serves it and posts its insert
      if (spec.ctx.si_max == 1) begin
        spec.ctx.si_max = 2;
        spec.ctx.offset = 1;
      end
    end

    // A backlog on every queue keeps the rate estimates of the companions at the cap
    spec.ctx.pred_cap = 128;
    source = new(1_000.0);
    spec.source = source;
    return spec;
  endfunction

  virtual task run();
    super.run();
    for (int unsigned p = 0; p < ports; p++) begin
      if (in_stress(p, 0) == 0) fail($sformatf("port %0d: no visit only for surplus in the stress lists", p));
      if (in_stress(p, 1) == 0) fail($sformatf("port %0d: no colorless note in the stress lists", p));
      if (in_stress(p, 3) == 0) fail($sformatf("port %0d: no colorless grant in the stress lists", p));
    end
  endtask
endclass

function automatic sgn_test make_review_test(string name, sgn_env env);
  case (name)
    "usage_during_job": begin
      sgn_test_usage_during_job chosen = new(env);
      return chosen;
    end
    "modify_keeps_state": begin
      sgn_test_modify_keeps_state chosen = new(env);
      return chosen;
    end
    "stat_read_order": begin
      sgn_test_stat_read_order chosen = new(env);
      return chosen;
    end
    "headroom_simin": begin
      sgn_test_headroom_simin chosen = new(env);
      return chosen;
    end
    "insert_queue_full": begin
      sgn_test_insert_queue_full chosen = new(env);
      return chosen;
    end
    "insert_queue_demand": begin
      sgn_test_insert_queue_demand chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
