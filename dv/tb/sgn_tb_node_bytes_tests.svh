// SHARED STEPS OF THE NODE BYTES TESTS
virtual class sgn_node_bytes_test extends sgn_node_test;
  int unsigned context_reads;
  int unsigned request_reads;

  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  function void quick_axi();
    env.axi.max_delay_aw = 0;
    env.axi.max_delay_w = 0;
    env.axi.max_delay_b = 0;
    env.axi.max_delay_ar = 0;
    env.axi.max_delay_r = 0;
  endfunction

  task read_context(int unsigned port, int unsigned local_index, output context_t value);
    bit [IND_WORDS*AXI_DATA_W-1:0] words;
    env.read_indirect(IND_CONTEXT, alloc_id_of(PORT_W'(port), LOCAL_W'(local_index)), (CONTEXT_W + 31) / 32, words);
    value = context_t'(words[CONTEXT_W-1:0]);
    context_reads++;
  endtask

  task read_request(int unsigned port, int unsigned local_index, output request_t value);
    bit [IND_WORDS*AXI_DATA_W-1:0] words;
    env.read_indirect(IND_REQUEST, alloc_id_of(PORT_W'(port), LOCAL_W'(local_index)), (REQUEST_W + 31) / 32, words);
    value = request_t'(words[REQUEST_W-1:0]);
    request_reads++;
  endtask

  task read_stat(int unsigned port, int unsigned local_index, output stat_word_t value);
    bit [IND_WORDS*AXI_DATA_W-1:0] words;
    env.read_indirect(IND_STATISTICS, alloc_id_of(PORT_W'(port), LOCAL_W'(local_index)), (STAT_W + 31) / 32, words);
    value = stat_word_t'(words[STAT_W-1:0]);
  endtask

  // Fixed-like, non-predictive and non-reporting, so the fixed pass serves it from its node.
  function sgn_alloc_spec node_spec(int unsigned port, int unsigned local_index, int unsigned onu_id, service_e service,
                                    int unsigned ab_min, int unsigned si_max, real rate);
    return fed_spec(port, local_index, onu_id, service, 0, ab_min, si_max, rate, $urandom_range(900, 200),
                    $urandom_range(3, 1));
  endfunction

  // An offset below SImax, so the event fires before its deadline slot and is not urgent, and the fixed
  // pass finds it in MAP_DUE_FIXED behind the urgent ones.
  function void early_offset(sgn_alloc_spec spec);
    int unsigned offset;
    if (spec.ctx.si_max < 2) return;
    offset = $urandom_range(spec.ctx.si_max - 1, 1);
    spec.ctx.offset = SI_W'(offset);
    spec.ctx.range = RANGE_W'($urandom_range(spec.ctx.si_max - offset - 1));
  endfunction

  task wait_early_usage(int unsigned port, longint unsigned limit);
    longint unsigned give_up;
    give_up = env.now() + limit;
    while (env.framer[port].early_usage.size() > 0 ||
           (env.framer[port].usage_valid && env.framer[port].usage_early)) begin
      if (env.now() > give_up) begin
        fail($sformatf("port %0d: %0d usage records of the test still waiting after %0d cycles", port,
                       env.framer[port].early_usage.size(), limit));
        return;
      end
      @(env.ctrl.cb);
    end
  endtask

  function context_t with_active(context_t value, bit active);
    value.active = active;
    return value;
  endfunction
endclass

// NODE_BYTES_READS
// Port 0 serves about 100 node-served Alloc-IDs per list, most of them every other list, and its records stop
// for twelve frames, so the bytes of several services collect in the nodes of more than 128 Alloc-IDs with
// no usage record of theirs in between. Port 1 grants one Alloc-ID 150,000 bytes twice a port 0 frame with
// no usage stream, so the bytes in its node pass 3 x 2^18 every six lists and its granted delta reaches
// the flush point. Context, request and statistics words are read throughout, at random times and against
// the ticks, the cutoffs and the first beats of both ports.
class sgn_test_node_bytes_reads extends sgn_node_bytes_test;
  localparam int unsigned ALLOCS = 200;
  localparam int unsigned BIG = 7;  // port 1 Alloc-ID of 150,000 bytes per list
  localparam int unsigned SMALL = 9;
  localparam int unsigned MODES = 5;
  int unsigned phase_frames[3];
  bit stop_reads;
  bit reader_done;
  bit request_exact;  // records held and applied, so stable request words must equal the model
  bit quiet_phase;
  int unsigned reads_per_mode[MODES];
  int unsigned quiet_reads;
  int unsigned exact_requests;

  function new(sgn_env env);
    super.new("node_bytes_reads", env);
    period = 16_000;
    frames_from_plusarg(12);
    phase_frames = '{4, frames, frames};
    cycle_limit = longint'(phase_frames[0] + phase_frames[1] + phase_frames[2] + 40) * period + 3_000_000;
  endfunction

  function bit stable_request(int unsigned port, int unsigned local_index);
    context_t value;
    value = env.model.ctx[port][local_index];
    return !value.reporting && (value.service == SVC_FIXED || value.service == SVC_ASSURED);
  endfunction

  task next_cutoff(int unsigned port);
    longint unsigned cutoff;
    cutoff = env.framer[port].last_tick_cycle + env.model.cfg_now[port].cutoff;
    if (cutoff < env.now()) cutoff += env.framer[port].period;
    env.wait_until(cutoff);
  endtask

  task read_one(int unsigned port, int unsigned local_index, string mode_name);
    int unsigned space;
    bit exact;
    request_t seen_request;
    context_t seen_context;
    space = $urandom_range(3);
    if (space >= 2 || (port == 1 && space == 1)) begin
      timed_read(port, local_index, mode_name);
      if (quiet_phase) quiet_reads++;
    end else if (space == 1) begin
      exact = request_exact && stable_request(port, local_index);
      read_request(port, local_index, seen_request);
      if (exact && request_exact) begin
        exact_requests++;
        if (seen_request != env.model.request[port][local_index])
          fail($sformatf("port %0d alloc 0x%03h %0s: request word 0x%0h, expected 0x%0h", port,
                         alloc_id_of(PORT_W'(port), LOCAL_W'(local_index)), mode_name, seen_request,
                         env.model.request[port][local_index]));
      end
    end else begin
      read_context(port, local_index, seen_context);
      if (seen_context != env.model.ctx[port][local_index])
        fail($sformatf("port %0d alloc 0x%03h %0s: context 0x%0h, expected 0x%0h", port,
                       alloc_id_of(PORT_W'(port), LOCAL_W'(local_index)), mode_name, seen_context,
                       env.model.ctx[port][local_index]));
    end
  endtask

  task reader();
    string mode_name[MODES] = '{"random", "cutoff 0", "cutoff 1", "tick 0", "beat 0"};
    while (!stop_reads) begin
      int unsigned mode;
      int unsigned count;
      string name;
      mode = $urandom_range(MODES + 1);
      if (mode >= MODES) mode -= MODES - 1;
      name = mode_name[mode];
      count = $urandom_range(16, 4);
      case (mode)
        0: env.wait_cycles($urandom_range(400, 1));
        1: begin
          next_cutoff(0);
          env.wait_cycles($urandom_range(120));
        end
        2: begin
          next_cutoff(1);
          env.wait_cycles($urandom_range(120));
        end
        3: begin
          wait_ticks(0, 1);
          env.wait_cycles($urandom_range(300));
        end
        default: begin
          while (!env.framer[0].in_list()) @(env.ctrl.cb);
          env.wait_cycles($urandom_range(30));
        end
      endcase
      // The name goes through a local, because an array element passed straight into this task call
      // crashed the simulation with an invalid free.
      for (int unsigned i = 0; i < count && !stop_reads; i++) begin
        if ((mode == 2) ? ($urandom_range(1) == 0) : ($urandom_range(3) == 0))
          read_one(1, ($urandom_range(3) == 0) ? SMALL : BIG, name);
        else read_one(0, $urandom_range(ALLOCS - 1), name);
        reads_per_mode[mode]++;
      end
    end
    reader_done = 1;
  endtask

  // Waits for the next list of port 0 and brings the model level with the block, records stopped.
  task settle_port0();
    wait_ticks(0, 1);
    wait_list(0, env.model.list_frame[0]);
    quiet_port(0);
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    port_cfg_t cfg;
    longint unsigned base;
    int unsigned in_job;
    int unsigned near_usage;
    int unsigned quiet_lists;

    env.start();
    quick_axi();

    // Port 0 mostly served from the node. Every tenth Alloc-ID is read by the pass, because it is fixed
    // with the report flag or predictive.
    cfg = node_cfg(2);
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < ALLOCS; i++) begin
      sgn_alloc_spec spec;
      service_e service;
      int unsigned kind;
      kind = i % 10;
      service = (kind < 6) ? SVC_FIXED : (kind == 9) ? SVC_FIXED : service_e'(kind - 5);
      spec = node_spec(0, i, i / 5, service, $urandom_range(400, 40), (i % 7 == 3) ? 1 : (i % 3 == 1) ? 4 : 2,
                       ($urandom_range(3) == 0) ? 0.0 : real'($urandom_range(500, 20)));
      if (spec.ctx.si_max == 4) early_offset(spec);
      if (kind == 9) begin
        if (i % 20 == 9) spec.ctx.reporting = 1;
        else spec.ctx.predictive = 1;
      end
      specs[0].push_back(spec);
    end
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;

    // Port 1 without usage stream, ticking every half frame with cutoffs midway between port 0's
    cfg = node_cfg(0, 2_000, 6_000);
    cfg.granule_log = 0;
    cfg.gtd_budget = 155_000;
    env.write_port_cfg(1, cfg, 1);
    specs[1].push_back(make_spec(1, BIG, 3, SVC_FIXED, 0, 150_000, 1));
    specs[1].push_back(make_spec(1, SMALL, 4, SVC_FIXED, 0, 1_000, 2));
    env.scoreboard.miss_target_zero[1] = 1;

    start_logs(NUM_PORTS'(3));
    env.enable_ports(NUM_PORTS'(3));
    base = env.now() + 2_000;
    env.framer[0].start_ticks(base, FRAME_W'($urandom), period);
    env.framer[1].start_ticks(base + period / 4 + 2_000, FRAME_W'($urandom), period / 2);
    provision_ports(NUM_PORTS'(3), specs);
    wait_ticks(0, 2);

    fork
      reader();
    join_none
    wait_ticks(0, phase_frames[0]);

    // Records stop, so the node-served grants pile up in the nodes
    settle_port0();
    request_exact = 1;
    quiet_phase = 1;
    quiet_lists = env.scoreboard.lists[0];
    wait_ticks(0, phase_frames[1]);
    settle_port0();
    quiet_lists = env.scoreboard.lists[0] - quiet_lists;
    request_exact = 0;
    quiet_phase = 0;
    release_port(0);
    $display("INFO: port 0 took no records for %0d lists, %0d usage records waiting at the release", quiet_lists,
             env.framer[0].usage_queue.size());

    // The backlog of usage records drains while reads go on
    wait_ticks(0, phase_frames[2]);
    stop_reads = 1;
    wait (reader_done);
    env.finish(ALLOCS);
    stop_logging = 1;

    check_final_stat(1, BIG);
    check_final_stat(1, SMALL);
    for (int unsigned i = 0; i < 24; i++) check_final_stat(0, $urandom_range(ALLOCS - 1));
    check_timed_reads(in_job, near_usage);
    $display("RESULT: node_bytes_reads %0d statistics reads (%0d while records were held, %0d during a job, %0d near a usage record), %0d context reads, %0d request reads (%0d exact), by mode random %0d cutoff 0 %0d cutoff 1 %0d tick 0 %0d beat 0 %0d, %0d lists of port 1",
             timed_reads.size(), quiet_reads, in_job, near_usage, context_reads, request_reads, exact_requests,
             reads_per_mode[0], reads_per_mode[1], reads_per_mode[2], reads_per_mode[3], reads_per_mode[4],
             env.scoreboard.lists[1]);
    if (quiet_lists < phase_frames[1]) fail($sformatf("records were held for only %0d lists", quiet_lists));
    if (quiet_reads < 60) fail($sformatf("only %0d statistics reads while records were held", quiet_reads));
    if (in_job < 20) fail($sformatf("only %0d statistics reads met a job of their port", in_job));
    if (exact_requests < 10) fail($sformatf("only %0d request words were compared exactly", exact_requests));
    if (env.scoreboard.lists[1] < 2 * (phase_frames[0] + phase_frames[1] + phase_frames[2]))
      fail($sformatf("port 1 streamed only %0d lists", env.scoreboard.lists[1]));
    expect_ingest(0, 1, 0);
  endtask
endclass

// COMMIT CASE
// One Alloc-ID's commits of a round and the words they pass through, the word before them first.
class sgn_commit_case;
  int unsigned local_index;
  int unsigned kind;
  context_t contexts[$];
  stat_word_t stats[$];
endclass

// NODE_BYTES_COMMITS
// Node-served Alloc-IDs with a report loop of 4 frames, so the bytes of the last lists are still in their
// nodes at every commit. Each round stops the records, stages four commits for the next list and reads the context and
// statistics words of their Alloc-IDs through the commit: a modify, a deactivation, a deactivation and
// activation at one tick, an activation over the active instance, an activation and deactivation at one
// tick, or the return of a deactivated Alloc-ID. Every word read must be one the commit passes through.
// Usage records of each Alloc-ID then arrive after the commit in the same frame, or in half the rounds
// also before it. Four predictive Alloc-IDs have their colorless companions among the targets, so
// colorless grants meet the node bytes and the commits. Every list and the words read after each
// round's list follow the model.
class sgn_test_node_bytes_commits extends sgn_node_bytes_test;
  localparam int unsigned TARGETS = 32;
  localparam int unsigned PER_ROUND = 4;
  localparam int unsigned KINDS = 6;
  localparam int unsigned PAIRS = 4;
  localparam int unsigned READ_SPAN = 700;  // cycles after the tick with reads of the targets
  int unsigned rounds;
  sgn_alloc_spec current[TARGETS];
  int unsigned kind_count[KINDS];
  int unsigned window_reads;
  int unsigned moved_reads;  // reads that saw a word other than the one before the commit
  int unsigned early_rounds;

  function new(sgn_env env);
    super.new("node_bytes_commits", env);
    period = 16_000;
    frames_from_plusarg(10);
    rounds = frames;
    cycle_limit = longint'(rounds * 3 + 30) * period + 2_000_000;
  endfunction

  function sgn_alloc_spec copy_spec(sgn_alloc_spec old);
    sgn_alloc_spec spec;
    spec = new(old.port, old.local_index);
    spec.ctx = old.ctx;
    spec.source = old.source;
    return spec;
  endfunction

  // A new instance on another ONU, and now and then a change between fixed-like and reporting assured.
  function sgn_alloc_spec changed(sgn_alloc_spec old, bit new_instance);
    sgn_alloc_spec spec;
    int unsigned si_max;
    spec = copy_spec(old);
    spec.ctx.ab_min = BYTES_W'($urandom_range(500, 30));
    if (new_instance) spec.ctx.onu_id = ONU_W'((old.ctx.onu_id + $urandom_range(7, 1)) % 8);
    case ($urandom_range(4))
      0: spec.ctx.profile = PROFILE_W'(old.ctx.profile + 1'b1);
      1: begin
        si_max = $urandom_range(4, 2);
        spec.ctx.si_max = SI_W'(si_max);
        spec.ctx.offset = SI_W'(si_max);
        spec.ctx.range = '0;
        if ($urandom_range(1) == 0) early_offset(spec);
      end
      2: begin
        if (fixed_like(old.ctx)) begin
          spec.ctx.service = SVC_ASSURED;
          spec.ctx.reporting = 1;
        end else spec.ctx.reporting = 0;
      end
      3: spec.ctx.service = service_e'((old.ctx.service + $urandom_range(3, 1)) % 4);
      default: ;
    endcase
    if (spec.ctx.service == SVC_FIXED) spec.ctx.reporting = 0;
    return spec;
  endfunction

  function bit context_allowed(sgn_commit_case item, context_t seen);
    foreach (item.contexts[i]) if (seen == item.contexts[i]) return 1;
    return 0;
  endfunction

  function bit stat_allowed(sgn_commit_case item, stat_word_t seen);
    foreach (item.stats[i]) if (seen == item.stats[i]) return 1;
    return 0;
  endfunction

  // Reads the words of the round's Alloc-IDs from the tick until READ_SPAN cycles after it.
  task read_through(sgn_commit_case cases[$], longint unsigned tick_cycle);
    string kind_name[KINDS] = '{"modify", "deactivate", "deactivate and activate", "activate over",
                                "activate and deactivate", "return"};
    env.wait_until(tick_cycle + $urandom_range(12));
    while (env.now() < tick_cycle + READ_SPAN) begin
      int unsigned pick;
      sgn_commit_case item;
      context_t seen_context;
      stat_word_t seen_stat;
      pick = $urandom_range(cases.size() - 1);
      item = cases[pick];
      if ($urandom_range(1) == 0) begin
        read_context(0, item.local_index, seen_context);
        if (!context_allowed(item, seen_context))
          fail($sformatf("alloc 0x%03h %0s at tick cycle %0d + %0d: context 0x%0h is none of the words the commit passes through (before 0x%0h)",
                         alloc_id_of(PORT_W'(0), LOCAL_W'(item.local_index)), kind_name[item.kind], tick_cycle,
                         env.now() - tick_cycle, seen_context, item.contexts[0]));
        else if (seen_context != item.contexts[0]) moved_reads++;
      end else begin
        read_stat(0, item.local_index, seen_stat);
        if (!stat_allowed(item, seen_stat))
          fail($sformatf("alloc 0x%03h %0s at tick cycle %0d + %0d: statistics granted %0d used %0d idle %0d misses %0d, before the commit %0d %0d %0d %0d",
                         alloc_id_of(PORT_W'(0), LOCAL_W'(item.local_index)), kind_name[item.kind], tick_cycle,
                         env.now() - tick_cycle, seen_stat.granted, seen_stat.used, seen_stat.idle, seen_stat.misses,
                         item.stats[0].granted, item.stats[0].used, item.stats[0].idle, item.stats[0].misses));
        else if (seen_stat != item.stats[0]) moved_reads++;
      end
      window_reads++;
    end
  endtask

  // Picks an Alloc-ID of the kind's pool that is not yet in the round, or returns 0.
  function bit pick_target(int unsigned kind, sgn_commit_case cases[$], output int unsigned local_index);
    int unsigned pool[$];
    for (int unsigned i = 0; i < TARGETS; i++) begin
      bit taken;
      bit active;
      taken = 0;
      foreach (cases[c]) if (cases[c].local_index == i) taken = 1;
      active = env.model.ctx[0][i].active;
      if (taken) continue;
      if ((kind == 5) ? !active : (kind == 4 || active)) pool.push_back(i);
    end
    if (pool.size() == 0) return 0;
    local_index = pool[$urandom_range(pool.size() - 1)];
    return 1;
  endfunction

  // Stages the commits of one case for the list frame and fills in the words it may pass through.
  task stage_case(sgn_commit_case item, input bit [FRAME_W-1:0] target);
    context_t old;
    stat_word_t earlier;
    stat_word_t cleared;
    sgn_alloc_spec spec;
    bit accepted;
    bit [ALLOC_W-1:0] alloc_id;
    alloc_id = alloc_id_of(PORT_W'(0), LOCAL_W'(item.local_index));
    old = env.model.ctx[0][item.local_index];
    earlier = stat_word_t'(env.model.stat_word(0, item.local_index));
    cleared = '0;
    spec = changed(current[item.local_index], item.kind != 0);
    item.contexts.push_back(old);
    item.stats.push_back(earlier);
    case (item.kind)
      0: begin
        stat_word_t missed;
        env.stage(COMMIT_MODIFY, alloc_id, spec.ctx, 0, accepted, 1, target);
        item.contexts.push_back(with_active(spec.ctx, 1));
        missed = earlier;
        missed.misses++;
        item.stats.push_back(missed);
      end
      1: begin
        env.stage(COMMIT_DEACTIVATE, alloc_id, '0, 0, accepted, 1, target, 4'hF, 0);
        item.contexts.push_back(with_active(old, 0));
      end
      2, 3: begin
        if (item.kind == 2) env.stage(COMMIT_DEACTIVATE, alloc_id, '0, 0, accepted, 1, target, 4'hF, 0);
        env.stage(COMMIT_ACTIVATE, alloc_id, spec.ctx, 0, accepted, 1, target);
        item.contexts.push_back(with_active(old, 0));
        item.contexts.push_back(with_active(spec.ctx, 1));
        item.stats.push_back(cleared);
      end
      4: begin
        env.stage(COMMIT_ACTIVATE, alloc_id, spec.ctx, 0, accepted, 1, target);
        env.stage(COMMIT_DEACTIVATE, alloc_id, '0, 0, accepted, 1, target, 4'hF, 0);
        item.contexts.push_back(with_active(old, 0));
        item.contexts.push_back(with_active(spec.ctx, 1));
        item.contexts.push_back(with_active(spec.ctx, 0));
        item.stats.push_back(cleared);
      end
      default: begin
        env.stage(COMMIT_ACTIVATE, alloc_id, spec.ctx, 0, accepted, 1, target);
        item.contexts.push_back(with_active(spec.ctx, 1));
        item.stats.push_back(cleared);
      end
    endcase
    if (item.kind != 1) current[item.local_index] = spec;
    kind_count[item.kind]++;
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    int unsigned checked;

    env.start();
    quick_axi();
    cfg = node_cfg(4);
    env.write_port_cfg(0, cfg, 1);
    for (int unsigned i = 0; i < TARGETS; i++) begin
      current[i] = node_spec(0, i, i % 8, (i % 4 == 0) ? SVC_FIXED : service_e'(i % 4), $urandom_range(500, 30),
                             $urandom_range(3, 1), real'($urandom_range(700, 50)));
      if (i % 2 == 1) early_offset(current[i]);
      specs[0].push_back(current[i]);
    end
    for (int unsigned i = TARGETS; i < TARGETS + 8; i++)
      specs[0].push_back(node_spec(0, i, i % 8, SVC_FIXED, $urandom_range(300, 30), $urandom_range(3, 1),
                                   real'($urandom_range(400, 0))));

    // Predictive reporting Alloc-IDs whose companions are targets on their ONU
    for (int unsigned k = 0; k < PAIRS; k++) begin
      sgn_alloc_spec spec;
      int unsigned companion;
      companion = 8 * k + 1 + k % 2;
      spec = fed_spec(0, TARGETS + 8 + k, current[companion].ctx.onu_id, SVC_ASSURED, 1, 200, 2,
                      real'($urandom_range(600, 100)));
      spec.ctx.predictive = 1;
      spec.ctx.companion = LOCAL_W'(companion);
      spec.ctx.pred_cap = BYTES_W'($urandom_range(3_000, 800));
      specs[0].push_back(spec);
    end
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
    wait_ticks(0, 6);

    for (int unsigned round = 0; round < rounds; round++) begin
      bit [FRAME_W-1:0] listed;
      longint unsigned tick_cycle;
      sgn_commit_case cases[$];
      sgn_alloc_spec step[$];
      bit early;

      // Records stop once the list is seen, so the model stands where the block does
      wait_ticks(0, 1);
      listed = env.model.list_frame[0];
      wait_list(0, listed);
      quiet_port(0);
      for (int unsigned k = 0; k < PER_ROUND; k++) begin
        sgn_commit_case item;
        item = new();
        item.kind = (round * PER_ROUND + k + round / 3) % KINDS;
        if (!pick_target(item.kind, cases, item.local_index)) begin
          item.kind = 0;
          if (!pick_target(0, cases, item.local_index)) continue;
        end
        cases.push_back(item);
      end

      // In early rounds the records run again until shortly before the tick, so some apply ahead of the
      // commit. The words before the commit are taken once they have.
      early = (round % 2 == 1);
      tick_cycle = env.framer[0].next_tick_cycle;
      if (early) begin
        early_rounds++;
        release_port(0);
        env.wait_until(tick_cycle - 1_500);
        quiet_port(0);
      end
      foreach (cases[c]) stage_case(cases[c], listed + 1'b1);
      if (env.now() + 300 > tick_cycle) fail($sformatf("round %0d staged too close to the tick", round));
      read_through(cases, tick_cycle);

      // A usage record of every case in the same frame, after its commit
      foreach (cases[c])
        env.framer[0].inject_early(usage_record(alloc_id_of(PORT_W'(0), LOCAL_W'(cases[c].local_index)),
                                                $urandom_range(400), $urandom_range(200), listed));
      release_port(0);
      wait_early_usage(0, env.model.cfg_now[0].cutoff - READ_SPAN - 400);

      // Words once the list built after the commit has sealed
      wait_list(0, listed + 1'b1);
      quiet_port(0);
      foreach (cases[c]) step.push_back(current[cases[c].local_index]);
      for (int unsigned k = 0; k < PAIRS; k++) step.push_back(specs[0][TARGETS + 8 + k]);
      check_specs(0, step);
      release_port(0);
      checked += step.size();
    end
    wait_ticks(0, 6);
    env.finish(TARGETS + 8 + PAIRS);
    $display("RESULT: node_bytes_commits %0d rounds (%0d with records before the commit), commits: modify %0d, deactivate %0d, deactivate and activate %0d, activate over %0d, activate and deactivate %0d, return %0d, %0d reads through the commits (%0d after a change), %0d words checked after the lists, %0d colorless grants, %0d records dropped",
             rounds, early_rounds, kind_count[0], kind_count[1], kind_count[2], kind_count[3], kind_count[4],
             kind_count[5], window_reads, moved_reads, checked, env.model.colorless_grants[0],
             env.model.err_count[0][ERR_DROPPED]);
    foreach (kind_count[k]) if (kind_count[k] == 0) fail($sformatf("no commit of kind %0d was staged", k));
    if (moved_reads == 0) fail("no read saw a word changed by its commit");
    if (env.model.colorless_grants[0] == 0) fail("no colorless grant reached a target");
    expect_ingest(0, 1, 1);
  endtask
endclass

// NODE_BYTES_RESET
// 160 node-served Alloc-IDs on port 0 whose records stop for three lists, so every one of them has the
// bytes of several services in its node. A reset comes during the fixed pass of the next job, with a
// statistics read offered in the first cycle after it. Every statistics word must then read 0, usage
// records of Alloc-IDs that stay inactive must add only their own bytes, and half of the Alloc-IDs are
// provisioned again with traffic, so a grant kept across the reset would show in a word or a list.
class sgn_test_node_bytes_reset extends sgn_node_bytes_test;
  localparam int unsigned ALLOCS = 160;
  localparam int unsigned RETURNED = 80;
  localparam int unsigned STAYING = 16;  // inactive Alloc-IDs given usage records after the reset

  function new(sgn_env env);
    super.new("node_bytes_reset", env);
    period = 16_000;
    cycle_limit = 6_000_000;
  endfunction

  task traffic(input int unsigned count, output sgn_alloc_spec specs[NUM_PORTS][$]);
    bit [FRAME_W-1:0] first[NUM_PORTS];
    port_cfg_t cfg;
    cfg = node_cfg(3);
    env.write_port_cfg(0, cfg, 1);
    specs[0].delete();
    for (int unsigned i = 0; i < count; i++)
      specs[0].push_back(node_spec(0, i, i / 4, (i % 5 == 4) ? SVC_ASSURED : SVC_FIXED, $urandom_range(400, 40),
                                   (i % 3 == 0) ? 1 : (i % 3 == 1) ? 2 : 3, real'($urandom_range(500, 0))));
    foreach (specs[0][i]) if (i % 3 == 2) early_offset(specs[0][i]);
    env.framer[0].onus.delete();
    foreach (env.framer[0].owner[a]) env.framer[0].owner[a] = null;
    attach_specs(0, specs[0]);
    loop_on(0, cfg.loop_delay);
    env.scoreboard.miss_target_zero[0] = 1;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1), 0, first);
    provision_ports(NUM_PORTS'(1), specs);
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    stat_word_t first_read;
    bit [AXI_DATA_W-1:0] status;
    int unsigned first_target;
    int unsigned nonzero;
    longint unsigned reset_after;

    env.start();
    quick_axi();
    traffic(ALLOCS, specs);
    wait_ticks(0, 3);

    // Records stop for three lists, then the reset meets the fixed pass of the next job
    env.framer[0].hold = 1;
    wait_ticks(0, 4);
    env.wait_until(env.framer[0].last_tick_cycle + env.model.cfg_now[0].cutoff + $urandom_range(300, 10));
    first_target = $urandom_range(ALLOCS - 1);
    reset_after = env.now() - (env.framer[0].last_tick_cycle + env.model.cfg_now[0].cutoff);

    env.ctrl.rst_n <= 1'b0;
    foreach (env.framer[p]) env.framer[p].reset();
    @(env.ctrl.cb);
    #1;
    foreach (env.framer[p]) env.framer[p].reset();
    repeat (7) @(env.ctrl.cb);
    env.model.reset();
    env.scoreboard.reset();
    env.enabled = '0;
    env.framer[0].hold = 0;
    env.ctrl.rst_n <= 1'b1;
    fork
      read_stat(0, first_target, first_read);
      begin
        do begin
          env.read_reg(REG_STATUS, status);
        end while (!status[0]);
      end
    join
    if (first_read != '0)
      fail($sformatf("alloc 0x%03h: statistics read from the first cycle after reset gave granted %0d used %0d idle %0d misses %0d",
                     alloc_id_of(PORT_W'(0), LOCAL_W'(first_target)), first_read.granted, first_read.used, first_read.idle,
                     first_read.misses));

    // Every word of the swept bank reads zero
    nonzero = 0;
    for (int unsigned i = 0; i < ALLOCS; i++) begin
      stat_word_t seen;
      read_stat(0, i, seen);
      if (seen != '0) begin
        nonzero++;
        fail($sformatf("alloc 0x%03h: statistics after the reset granted %0d used %0d idle %0d misses %0d",
                       alloc_id_of(PORT_W'(0), LOCAL_W'(i)), seen.granted, seen.used, seen.idle, seen.misses));
      end
    end

    // Usage records of inactive Alloc-IDs add their bytes and nothing else
    env.framer[0].ungated = 1;
    for (int unsigned i = RETURNED; i < RETURNED + STAYING; i++)
      env.framer[0].inject_early(usage_record(alloc_id_of(PORT_W'(0), LOCAL_W'(i)), $urandom_range(900, 1),
                                              $urandom_range(300), 16'd0));
    wait_early_usage(0, 4_000);
    env.wait_cycles(200);
    env.framer[0].ungated = 0;
    env.model.apply_records(0);
    for (int unsigned i = RETURNED; i < RETURNED + STAYING; i++) env.check_alloc_state(0, i);

    // Half of them again, with traffic
    traffic(RETURNED, specs);
    wait_ticks(0, 8);
    env.finish(RETURNED);
    for (int unsigned i = RETURNED; i < RETURNED + STAYING; i++) env.check_alloc_state(0, i);
    $display("RESULT: node_bytes_reset reset %0d cycles after a cutoff of port 0, %0d statistics words nonzero after it, %0d Alloc-IDs provisioned again",
             reset_after, nonzero, RETURNED);
    expect_ingest(0, 1, 0);
  endtask
endclass

// BACKLOG SET-UP
// Port 0 is the watched port, with node-served Alloc-IDs due every one to four lists and reporting ones
// visited by the demand pass. Ports 1 and 2 each have fixed Alloc-IDs due in every list and tick a few cycles
// ahead of port 0 with the same cutoff, so their jobs run first and post their inserts ahead of port 0's.
// The inserts of port 0's job are then still in the insert queue when its list begins.
virtual class sgn_node_backlog_test extends sgn_node_bytes_test;
  localparam int unsigned WATCHED = 0;
  localparam int unsigned NODE_SERVED = 120;  // local indices below this
  localparam int unsigned REPORTING = 24;  // local indices from NODE_SERVED on
  localparam int unsigned CUTOFF = 3_000;
  localparam int unsigned DEADLINE = 7_500;
  localparam bit [NUM_PORTS-1:0] PORTS = NUM_PORTS'(7);
  int unsigned heavy = 256;  // Alloc-IDs of ports 1 and 2
  sgn_alloc_spec specs[NUM_PORTS][$];

  function new(string name, sgn_env env);
    super.new(name, env);
    period = 8_000;
  endfunction

  function longint unsigned cutoff_cycle();
    return env.framer[WATCHED].last_tick_cycle + CUTOFF;
  endfunction

  task setup(int unsigned loop_delay);
    int unsigned offsets[NUM_PORTS];
    port_cfg_t cfg;

    // Watched port
    cfg = node_cfg(loop_delay, CUTOFF, DEADLINE);
    env.write_port_cfg(WATCHED, cfg, 1);
    specs[WATCHED].delete();
    for (int unsigned i = 0; i < NODE_SERVED; i++) begin
      sgn_alloc_spec spec;
      spec = node_spec(WATCHED, i, i / 4, (i % 5 == 4) ? SVC_ASSURED : SVC_FIXED, $urandom_range(400, 40), 1 + i % 4,
                       ($urandom_range(3) == 0) ? 0.0 : real'($urandom_range(500, 20)));
      if (i % 8 >= 6) early_offset(spec);
      specs[WATCHED].push_back(spec);
    end
    for (int unsigned i = NODE_SERVED; i < NODE_SERVED + REPORTING; i++)
      specs[WATCHED].push_back(fed_spec(WATCHED, i, 40 + i % 8, (i % 2 == 0) ? SVC_ASSURED : SVC_NON_ASSURED, 1, 200,
                                        2, real'($urandom_range(900, 300)), 600, 1));
    env.framer[WATCHED].onus.delete();
    foreach (env.framer[WATCHED].owner[a]) env.framer[WATCHED].owner[a] = null;
    attach_specs(WATCHED, specs[WATCHED]);
    loop_on(WATCHED, loop_delay);
    env.scoreboard.miss_target_zero[WATCHED] = 1;

    // Ports whose jobs run first
    cfg = plain_cfg(CUTOFF, DEADLINE);
    for (int unsigned p = 1; p < 3; p++) begin
      env.write_port_cfg(p, cfg, 1);
      specs[p].delete();
      for (int unsigned i = 0; i < heavy; i++) specs[p].push_back(make_spec(p, i, i / 2, SVC_FIXED, 0, 64, 1));
      env.scoreboard.miss_target_zero[p] = 1;
      env.queue_expected[p] = -1;
    end
    env.queue_expected[WATCHED] = -1;

    // The commits of three ports at one time wait for each other's commits and walks, so a shadow FIFO
    // may still hold the last batch well after its tick.
    offsets = '{default: 0};
    offsets[2] = 4;
    offsets[WATCHED] = 12;
    env.tick_guard_after = 3_000;
    start_ports_at(PORTS, offsets);
    provision_ports(PORTS, specs);
    env.tick_guard_after = 1_500;
  endtask

  // Node-served Alloc-IDs of the watched port with bytes granted, whose event is linked for the frame or not.
  // The model stands at the last list seen. The ones posted last come first.
  function void node_targets(bit [FRAME_W-1:0] frame, bit due, output int unsigned picked[$]);
    picked.delete();
    for (int i = int'(NODE_SERVED) - 1; i >= 0; i--) begin
      if (!env.model.ctx[WATCHED][i].active || env.model.granted[WATCHED][i] == 0) continue;
      if (env.model.node[WATCHED][i].state != NODE_LINKED) continue;
      if ((env.model.node[WATCHED][i].slot == slot_of(frame)) != due) continue;
      picked.push_back(i);
    end
  endfunction

  task wait_first_beat(int unsigned port, longint unsigned limit);
    longint unsigned give_up;
    give_up = env.now() + limit;
    while (!env.framer[port].in_list()) begin
      if (env.now() > give_up) begin
        fail($sformatf("port %0d: no list began within %0d cycles", port, limit));
        return;
      end
      @(env.ctrl.cb);
    end
  endtask
endclass

// NODE_BYTES_STAT_WINDOWS
// Statistics reads on the backlog set-up, each timed against a frame of port 0. Reads of Alloc-IDs not due in
// the list find their bytes in the node, reads of due ones just before the cutoff and while the job waits
// behind ports 1 and 2 find them walked, and reads of the due ones right after the first beat of port 0's
// list find their re-inserts still queued, in some frames behind a catch-up walk of port 2 after a tick whose
// number jumps. Reporting Alloc-IDs, and node-served ones with a usage record taken in the frame, are read
// while the job of their port runs, so a read falls between the demand pass reading their word and the
// write-back. Every read is checked against the lists and the records taken, every third list the words of
// the Alloc-IDs read are compared with the model, and the reads after the traffic has drained equal the
// model.
class sgn_test_node_bytes_stat_windows extends sgn_node_backlog_test;
  localparam int unsigned MODES = 5;
  localparam int unsigned CATCH_UP = 40;  // frames skipped by a jump of port 2
  int unsigned reads_per_mode[MODES];
  longint unsigned slowest[MODES];
  int unsigned exact_words;
  int unsigned job_span = 200;  // cycles from the first beat of port 2 to that of port 0, last frame
  int unsigned catch_ups;

  function new(sgn_env env);
    super.new("node_bytes_stat_windows", env);
    frames_from_plusarg(12);
    cycle_limit = longint'(frames + 40) * period + 2_000_000;
  endfunction

  // Node-served Alloc-IDs with a usage record taken since the tick, which the job visits to apply it.
  function void used_since(longint unsigned tick_cycle, output int unsigned picked[$]);
    bit seen[int unsigned];
    picked.delete();
    for (int i = env.framer[WATCHED].taken_log.size() - 1; i >= 0; i--) begin
      taken_record_t taken;
      int unsigned local_index;
      taken = env.framer[WATCHED].taken_log[i];
      if (taken.cycle < tick_cycle) break;
      local_index = taken.record.alloc_id[LOCAL_W-1:0];
      if (!taken.record.usage || local_index >= NODE_SERVED || seen.exists(local_index)) continue;
      seen[local_index] = 1;
      picked.push_back(local_index);
    end
    picked.shuffle();
  endfunction

  task read_batch(int unsigned mode, int unsigned picked[$], int unsigned count);
    string mode_name[MODES] = '{"node", "walked", "job queued", "visit", "queued insert"};
    string name;
    name = mode_name[mode];
    for (int unsigned i = 0; i < count && i < picked.size(); i++) begin
      longint unsigned started;
      started = env.now();
      timed_read(WATCHED, picked[i], name);
      if (env.now() - started > slowest[mode]) slowest[mode] = env.now() - started;
      reads_per_mode[mode]++;
    end
  endtask

  virtual task run();
    int unsigned in_job;
    int unsigned near_usage;

    env.start();
    quick_axi();
    start_logs(NUM_PORTS'(1 << WATCHED));
    setup(2);
    env.scoreboard.miss_target_zero[2] = 0;

    // Walked-node table probe, for the INFO line only
    sgn_word_causes::clear();
    sgn_activity_counter::counting = 1;

    wait_ticks(WATCHED, 3);

    for (int unsigned frame = 0; frame < frames; frame++) begin
      bit [FRAME_W-1:0] listed;
      longint unsigned tick_cycle;
      int unsigned due[$];
      int unsigned waiting[$];
      int unsigned visited[$];
      int unsigned shuffled[$];
      longint unsigned second_beat;
      longint unsigned scheduled;
      bit jump;
      port_cfg_t early;

      wait_ticks(WATCHED, 1);
      listed = env.model.list_frame[WATCHED];
      tick_cycle = env.framer[WATCHED].last_tick_cycle;
      node_targets(listed, 1, due);
      node_targets(listed, 0, waiting);
      waiting.shuffle();
      for (int unsigned i = NODE_SERVED; i < NODE_SERVED + REPORTING; i++) visited.push_back(i);
      visited.shuffle();

      // Bytes in the nodes of Alloc-IDs not due in this list
      env.wait_until(tick_cycle + $urandom_range(CUTOFF - 1_200, 100));
      read_batch(0, waiting, 4);

      // Due nodes walked, before the cutoff and while the job waits for ports 1 and 2
      env.wait_until(cutoff_cycle() - $urandom_range(150, 20));
      shuffled = due;
      shuffled.shuffle();
      read_batch(1, shuffled, 2);
      env.wait_until(cutoff_cycle() + $urandom_range(200, 1));
      shuffled.reverse();
      read_batch(2, shuffled, 2);

      // The job of port 0 starts once the list of port 2 has sealed, and its demand pass comes after the
      // fixed pass, so the reads aim at the middle of the span measured before. A read may wait for the
      // port's inserts, so the visit reads and the queued reads take turns by frame.
      wait_first_beat(2, 3 * JOB_BUDGET);
      second_beat = env.now();
      if (frame % 2 == 0) begin
        env.wait_cycles($urandom_range(job_span / 2, job_span / 5));
        read_batch(3, visited, 2);
        used_since(tick_cycle, shuffled);
        read_batch(3, shuffled, 2);
      end

      // Inserts of port 0's job, the last posted first. Every fourth frame port 2 ticks at that point with a
      // number that jumps, so its catch-up walk holds the calendar while they wait.
      if (!(env.framer[WATCHED].list_seen_valid && env.framer[WATCHED].list_seen == listed)) begin
        wait_first_beat(WATCHED, 3 * JOB_BUDGET);
        if (env.framer[WATCHED].in_list() && env.framer[WATCHED].current.first_valid_cycle > second_beat + 10)
          job_span = int'(env.framer[WATCHED].current.first_valid_cycle - second_beat);
        jump = (frame % 4 == 1);
        if (jump) begin
          scheduled = env.framer[2].next_tick_cycle;
          early = env.model.cfg_now[2];
          early.cutoff = CYCLE_W'(CUTOFF / 2);
          env.write_port_cfg(2, early);
          env.framer[2].next_frame += FRAME_W'(CATCH_UP);
          env.framer[2].next_tick_cycle = env.now() + 4;
          catch_ups++;
        end
        env.wait_cycles($urandom_range(40, 5));
        read_batch(4, due, 4);

        // The extra tick cuts off early, so its job seals before the port's next tick on the old schedule
        if (jump) begin
          early.cutoff = CYCLE_W'(CUTOFF);
          env.write_port_cfg(2, early);
          env.framer[2].next_tick_cycle = scheduled;
        end
      end

      if (frame % 3 == 2 && env.model.list_frame[WATCHED] == listed) begin
        wait_list(WATCHED, listed);
        quiet_port(WATCHED);
        for (int unsigned i = 0; i < 3 && i < due.size(); i++) env.check_alloc_state(WATCHED, due[i]);
        for (int unsigned i = 0; i < 3; i++) env.check_alloc_state(WATCHED, visited[i]);
        exact_words += 3 + ((due.size() < 3) ? due.size() : 3);
        release_port(WATCHED);
      end
    end
    wait_ticks(WATCHED, 2);
    env.finish(64);
    stop_logging = 1;

    for (int unsigned i = 0; i < NODE_SERVED + REPORTING; i += 7) check_final_stat(WATCHED, i);
    check_timed_reads(in_job, near_usage);
    $display("RESULT: node_bytes_stat_windows %0d statistics reads (node %0d, walked %0d, job queued %0d, visit %0d, queued insert %0d), %0d during a job, %0d near a usage record, %0d words compared, longest read in cycles by mode %0d %0d %0d %0d %0d",
             timed_reads.size(), reads_per_mode[0], reads_per_mode[1], reads_per_mode[2], reads_per_mode[3],
             reads_per_mode[4], in_job, near_usage, exact_words, slowest[0], slowest[1], slowest[2], slowest[3],
             slowest[4]);
    $display("INFO: port 0 list began %0d cycles after that of port 2 in the last frame, %0d catch-up walks of port 2 at its first beat",
             job_span, catch_ups);
    $display("INFO: walked-node table %0d fills, %0d refused, highest occupancy %0d (testbench probe)",
             sgn_word_causes::fills, sgn_word_causes::refused_fills, sgn_word_causes::table_peak);
    foreach (reads_per_mode[m])
      if (reads_per_mode[m] < frames) fail($sformatf("only %0d reads in mode %0d", reads_per_mode[m], m));
    if (in_job < frames) fail($sformatf("only %0d reads met a job of their port", in_job));
    expect_ingest(WATCHED, 1, 1);
  endtask
endclass

// COMMIT TARGET
// One Alloc-ID committed in a round of node_bytes_commit_windows and the words read around its commit.
class sgn_commit_target;
  int unsigned local_index;
  int unsigned kind;  // deactivate, modify, deactivate and activate, activate over
  context_t old_context;
  context_t new_context;
  bit seen_after;
  longint unsigned applied;  // cycles from the tick to the read that saw the committed context
  stat_word_t during[$];  // read before the committed context was seen
  stat_word_t settled;  // read right after it was seen
endclass

// NODE_BYTES_COMMIT_WINDOWS
// Commits of node-served Alloc-IDs on the backlog set-up: a deactivation, a modify of ABmin, ONU-ID and
// profile, a deactivation and activation at one tick, and an activation over the active instance, each with
// granted bytes of earlier services. In the node round the events are linked for a later frame. In the
// walked round port 0 stops taking beats, so the job of the list after next is skipped and the commit of the
// following tick meets events walked and still due. In the queued round the tick is moved up to the first
// beat of port 0's list, while the inserts of its job wait behind those of ports 1 and 2, so the commit meets
// them in the insert queue. Records stop around each commit. Statistics and context read through the commit
// must be the words before or after it, the statistics after it are kept by a deactivation or a modify and
// zero after an activation, and the words after the next list and every list follow the model.
class sgn_test_node_bytes_commit_windows extends sgn_node_backlog_test;
  localparam int unsigned KINDS = 4;
  localparam int unsigned WINDOWS = 3;
  localparam longint unsigned FOLLOW_LIMIT = 6_000;  // cycles after the tick to see every commit applied
  int unsigned rounds;
  longint unsigned slowest[WINDOWS];
  int unsigned during_reads[WINDOWS];
  int unsigned targets_done[WINDOWS];
  int unsigned changed_reads;

  function new(sgn_env env);
    super.new("node_bytes_commit_windows", env);
    frames_from_plusarg(2);
    rounds = frames;
    cycle_limit = longint'(rounds * 20 + 60) * period + 2_000_000;
  endfunction

  function sgn_alloc_spec changed(int unsigned local_index);
    sgn_alloc_spec spec;
    context_t old;
    old = env.model.ctx[WATCHED][local_index];
    spec = new(WATCHED, local_index);
    spec.ctx = old;
    spec.source = specs[WATCHED][local_index].source;
    spec.ctx.ab_min = BYTES_W'($urandom_range(500, 30));
    spec.ctx.onu_id = ONU_W'(60 + (old.onu_id + $urandom_range(7, 1)) % 16);
    spec.ctx.profile = PROFILE_W'(old.profile + 1'b1);
    return spec;
  endfunction

  // Stages one commit of each kind for the list frame, on the first targets picked.
  task stage_round(int unsigned picked[$], bit [FRAME_W-1:0] target, output sgn_commit_target items[$]);
    items.delete();
    for (int unsigned k = 0; k < KINDS && k < picked.size(); k++) begin
      sgn_commit_target item;
      sgn_alloc_spec spec;
      bit [ALLOC_W-1:0] alloc_id;
      bit accepted;
      item = new();
      item.local_index = picked[k];
      item.kind = k;
      item.old_context = env.model.ctx[WATCHED][picked[k]];
      alloc_id = alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(picked[k]));
      spec = changed(picked[k]);
      case (k)
        0: begin
          env.stage(COMMIT_DEACTIVATE, alloc_id, '0, 0, accepted, 1, target, 4'hF, 0);
          item.new_context = with_active(item.old_context, 0);
        end
        1: begin
          env.stage(COMMIT_MODIFY, alloc_id, spec.ctx, 0, accepted, 1, target);
          item.new_context = with_active(spec.ctx, 1);
        end
        2: begin
          env.stage(COMMIT_DEACTIVATE, alloc_id, '0, 0, accepted, 1, target, 4'hF, 0);
          env.stage(COMMIT_ACTIVATE, alloc_id, spec.ctx, 0, accepted, 1, target);
          item.new_context = with_active(spec.ctx, 1);
        end
        default: begin
          env.stage(COMMIT_ACTIVATE, alloc_id, spec.ctx, 0, accepted, 1, target);
          item.new_context = with_active(spec.ctx, 1);
        end
      endcase
      if (!accepted) fail($sformatf("alloc 0x%03h: commit of kind %0d for list %0d refused", alloc_id, k, target));
      items.push_back(item);
    end
  endtask

  // Reads context and statistics of every target in turn from the tick until each shows its commit.
  task follow(sgn_commit_target items[$], longint unsigned tick_cycle, longint unsigned limit);
    int unsigned left;
    left = items.size();
    while (left > 0 && env.now() < tick_cycle + limit) begin
      foreach (items[t]) begin
        context_t seen_context;
        stat_word_t seen_stat;
        if (items[t].seen_after) continue;
        read_context(WATCHED, items[t].local_index, seen_context);
        read_stat(WATCHED, items[t].local_index, seen_stat);
        if (seen_context == items[t].new_context) begin
          items[t].seen_after = 1;
          items[t].applied = env.now() - tick_cycle;
          items[t].settled = seen_stat;
          left--;
        end else items[t].during.push_back(seen_stat);
      end
    end
    foreach (items[t])
      if (!items[t].seen_after)
        fail($sformatf("alloc 0x%03h: commit of kind %0d not seen %0d cycles after the tick",
                       alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(items[t].local_index)), items[t].kind, limit));
  endtask

  // The statistics before the commit are the model's once the list before the tick has been seen with
  // records stopped. A deactivation and a modify keep them, and an activation clears them.
  function void judge(sgn_commit_target items[$], stat_word_t earlier[$], int unsigned window, string window_name);
    string kind_name[KINDS] = '{"deactivate", "modify", "deactivate and activate", "activate over"};
    foreach (items[t]) begin
      stat_word_t expected;
      string name;
      name = $sformatf("%s round, alloc 0x%03h %s", window_name,
                       alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(items[t].local_index)), kind_name[items[t].kind]);
      expected = (items[t].kind >= 2) ? stat_word_t'('0) : earlier[t];
      if (items[t].seen_after && items[t].settled != expected)
        fail($sformatf("%s: statistics after the commit granted %0d used %0d idle %0d misses %0d, expected %0d %0d %0d %0d",
                       name, items[t].settled.granted, items[t].settled.used, items[t].settled.idle,
                       items[t].settled.misses, expected.granted, expected.used, expected.idle, expected.misses));
      foreach (items[t].during[i]) begin
        if (items[t].during[i] != earlier[t] && items[t].during[i] != expected)
          fail($sformatf("%s: statistics read through the commit granted %0d used %0d idle %0d misses %0d, before it %0d %0d %0d %0d",
                         name, items[t].during[i].granted, items[t].during[i].used, items[t].during[i].idle,
                         items[t].during[i].misses, earlier[t].granted, earlier[t].used, earlier[t].idle,
                         earlier[t].misses));
        else if (items[t].during[i] != earlier[t]) changed_reads++;
      end
      if (earlier[t].granted == 0) fail($sformatf("%s: no bytes granted before the commit", name));
      during_reads[window] += items[t].during.size();
      if (items[t].applied > slowest[window]) slowest[window] = items[t].applied;
      targets_done[window]++;
    end
  endfunction

  function void take_before(sgn_commit_target items[$], output stat_word_t earlier[$]);
    earlier.delete();
    foreach (items[t]) earlier.push_back(stat_word_t'(env.model.stat_word(WATCHED, items[t].local_index)));
  endfunction

  task check_targets(sgn_commit_target items[$]);
    foreach (items[t]) env.check_alloc_state(WATCHED, items[t].local_index);
  endtask

  // Events linked for a later frame than the next two lists.
  task node_round();
    bit [FRAME_W-1:0] listed;
    int unsigned picked[$];
    int unsigned later[$];
    sgn_commit_target items[$];
    stat_word_t earlier[$];
    wait_ticks(WATCHED, 1);
    listed = env.model.list_frame[WATCHED];
    node_targets(listed, 0, picked);
    foreach (picked[i])
      if (env.model.node[WATCHED][picked[i]].slot != slot_of(listed + 1'b1)) later.push_back(picked[i]);
    later.shuffle();
    stage_round(later, listed + 1'b1, items);
    env.wait_until(cutoff_cycle() - 500);
    quiet_port(WATCHED);
    wait_list(WATCHED, listed);
    take_before(items, earlier);
    wait_ticks(WATCHED, 1);
    follow(items, env.framer[WATCHED].last_tick_cycle, FOLLOW_LIMIT);
    judge(items, earlier, 0, "node");
    wait_list(WATCHED, listed + 1'b1);
    quiet_port(WATCHED);
    check_targets(items);
    release_port(WATCHED);
  endtask

  // Events walked for a list whose job is skipped, so they are still due at the next commit.
  task walked_round();
    bit [FRAME_W-1:0] streaming;
    bit [FRAME_W-1:0] skipped;
    int unsigned picked[$];
    sgn_commit_target items[$];
    stat_word_t earlier[$];
    longint unsigned tick_cycle;
    wait_ticks(WATCHED, 1);
    streaming = env.model.list_frame[WATCHED];
    env.wait_until(cutoff_cycle() - 500);
    quiet_port(WATCHED);
    wait_first_beat(WATCHED, 3 * JOB_BUDGET);
    env.framer[WATCHED].stopped = 1;
    wait_ticks(WATCHED, 2);
    skipped = env.model.list_frame[WATCHED];

    // Strictly periodic Alloc-IDs with SImax 1 are due in every list, whatever the model has seen so far
    for (int i = int'(NODE_SERVED) - 1; i >= 0; i--)
      if (env.model.ctx[WATCHED][i].active && env.model.ctx[WATCHED][i].si_max == 1 &&
          env.model.granted[WATCHED][i] != 0)
        picked.push_back(i);
    picked.shuffle();
    stage_round(picked, skipped + 1'b1, items);
    wait_ticks(WATCHED, 1);
    tick_cycle = env.framer[WATCHED].last_tick_cycle;
    follow(items, tick_cycle, CUTOFF - 800);
    env.framer[WATCHED].stopped = 0;
    wait_list(WATCHED, skipped - 1'b1);
    take_before(items, earlier);
    judge(items, earlier, 1, "walked");
    wait_list(WATCHED, skipped + 1'b1);
    quiet_port(WATCHED);
    check_targets(items);
    release_port(WATCHED);
    if (streaming + 2'd2 != skipped) fail($sformatf("walked round: list %0d streaming, %0d skipped", streaming, skipped));
  endtask

  // The tick comes at the first beat of the list, with the inserts of its job still queued.
  task queued_round();
    bit [FRAME_W-1:0] listed;
    int unsigned picked[$];
    sgn_commit_target items[$];
    stat_word_t earlier[$];
    longint unsigned scheduled;
    longint unsigned tick_cycle;
    wait_ticks(WATCHED, 1);
    listed = env.model.list_frame[WATCHED];
    node_targets(listed, 1, picked);
    stage_round(picked, listed + 1'b1, items);
    env.wait_until(cutoff_cycle() - 500);
    quiet_port(WATCHED);
    wait_first_beat(WATCHED, 3 * JOB_BUDGET);
    scheduled = env.framer[WATCHED].next_tick_cycle;
    env.framer[WATCHED].next_tick_cycle = env.now() + 3;
    wait_ticks(WATCHED, 1);
    tick_cycle = env.framer[WATCHED].last_tick_cycle;
    env.framer[WATCHED].next_tick_cycle = scheduled + period;
    fork
      follow(items, tick_cycle, FOLLOW_LIMIT);
      begin
        wait_list(WATCHED, listed);
        take_before(items, earlier);
      end
    join
    judge(items, earlier, 2, "queued");
    wait_list(WATCHED, listed + 1'b1);
    quiet_port(WATCHED);
    check_targets(items);
    release_port(WATCHED);
  endtask

  virtual task run();
    env.start();
    quick_axi();
    setup(2);
    env.scoreboard.miss_target_zero[WATCHED] = 0;
    env.scoreboard.allow_skip[WATCHED] = 1;

    // Walked-node table probe, for the INFO line only
    sgn_word_causes::clear();
    sgn_activity_counter::counting = 1;

    wait_ticks(WATCHED, 4);
    for (int unsigned round = 0; round < rounds; round++) begin
      node_round();
      wait_ticks(WATCHED, 2);
      walked_round();
      wait_ticks(WATCHED, 3);
      queued_round();
      wait_ticks(WATCHED, 2);
    end
    wait_ticks(WATCHED, 3);
    env.finish(64);
    $display("RESULT: node_bytes_commit_windows %0d rounds, targets node %0d walked %0d queued %0d, reads through the commits node %0d walked %0d queued %0d (%0d saw the committed statistics first), latest commit seen after node %0d walked %0d queued %0d cycles, %0d jobs skipped, %0d SImax misses",
             rounds, targets_done[0], targets_done[1], targets_done[2], during_reads[0], during_reads[1],
             during_reads[2], changed_reads, slowest[0], slowest[1], slowest[2],
             env.scoreboard.skipped_frames[WATCHED].size(), env.model.err_count[WATCHED][ERR_MISS]);
    $display("INFO: walked-node table %0d fills, %0d refused, highest occupancy %0d (testbench probe)",
             sgn_word_causes::fills, sgn_word_causes::refused_fills, sgn_word_causes::table_peak);
    foreach (targets_done[w])
      if (targets_done[w] != KINDS * rounds)
        fail($sformatf("window %0d: %0d commits judged, expected %0d", w, targets_done[w], KINDS * rounds));
    if (env.scoreboard.skipped_frames[WATCHED].size() < rounds) fail("the walked round skipped no job");
    expect_ingest(WATCHED, 1, 1);
  endtask
endclass

// NODE_BYTES_RESET_WINDOWS
// Resets on the backlog set-up, one while port 0's Alloc-IDs have granted bytes in their nodes in the middle
// of a frame, one while its job waits behind ports 1 and 2 with its due events walked, and one at the first
// beat of its list with the inserts of its job queued. A statistics read is offered in the first cycle after
// each reset, and every word read after it must be zero. The set-up is provisioned again after each reset,
// and the lists and words of the last one follow the model.
class sgn_test_node_bytes_reset_windows extends sgn_node_backlog_test;
  localparam int unsigned WINDOWS = 3;
  longint unsigned reset_offset[WINDOWS];

  function new(sgn_env env);
    super.new("node_bytes_reset_windows", env);
    heavy = 128;
    cycle_limit = 60 * longint'(period) + 2_000_000;
  endfunction

  task reset_now();
    env.ctrl.rst_n <= 1'b0;
    foreach (env.framer[p]) env.framer[p].reset();
    @(env.ctrl.cb);
    #1;
    foreach (env.framer[p]) env.framer[p].reset();
    repeat (7) @(env.ctrl.cb);
    env.model.reset();
    env.scoreboard.reset();
    env.enabled = '0;
    env.ctrl.rst_n <= 1'b1;
  endtask

  task check_cleared(int unsigned window);
    stat_word_t first_read;
    bit [AXI_DATA_W-1:0] status;
    int unsigned first_target;
    string window_name[WINDOWS] = '{"node", "walked", "queued"};
    string name;
    name = window_name[window];
    first_target = $urandom_range(NODE_SERVED - 1);
    fork
      read_stat(WATCHED, first_target, first_read);
      begin
        do begin
          env.read_reg(REG_STATUS, status);
        end while (!status[0]);
      end
    join
    if (first_read != '0)
      fail($sformatf("%s reset: alloc 0x%03h read from the first cycle after it gave granted %0d used %0d idle %0d misses %0d",
                     name, alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(first_target)), first_read.granted, first_read.used,
                     first_read.idle, first_read.misses));
    for (int unsigned p = 0; p < 3; p++)
      for (int unsigned i = p; i < ((p == WATCHED) ? NODE_SERVED + REPORTING : heavy); i += (p == WATCHED) ? 5 : 17) begin
        stat_word_t seen;
        read_stat(p, i, seen);
        if (seen != '0)
          fail($sformatf("%s reset: alloc 0x%03h statistics granted %0d used %0d idle %0d misses %0d", name,
                         alloc_id_of(PORT_W'(p), LOCAL_W'(i)), seen.granted, seen.used, seen.idle, seen.misses));
      end
  endtask

  virtual task run();
    env.start();
    quick_axi();

    // Walked-node table probe, for the INFO line only
    sgn_word_causes::clear();
    sgn_activity_counter::counting = 1;
    for (int unsigned window = 0; window < WINDOWS; window++) begin
      setup(2);
      wait_ticks(WATCHED, 3);
      wait_ticks(WATCHED, 1);
      case (window)
        0: env.wait_until(env.framer[WATCHED].last_tick_cycle + $urandom_range(CUTOFF - 800, 800));
        1: env.wait_until(cutoff_cycle() + $urandom_range(200, 20));
        default: begin
          wait_first_beat(WATCHED, 3 * JOB_BUDGET);
          env.wait_cycles($urandom_range(40, 1));
        end
      endcase
      reset_offset[window] = env.now() - env.framer[WATCHED].last_tick_cycle;
      reset_now();
      check_cleared(window);
    end

    // Once more with traffic, so bytes kept across a reset would show in a list or a word
    setup(2);
    wait_ticks(WATCHED, 6);
    env.finish(64);
    $display("RESULT: node_bytes_reset_windows resets %0d, %0d and %0d cycles after a tick of port 0 (cutoff at %0d)",
             reset_offset[0], reset_offset[1], reset_offset[2], CUTOFF);
    $display("INFO: walked-node table %0d fills, %0d refused, highest occupancy %0d (testbench probe)",
             sgn_word_causes::fills, sgn_word_causes::refused_fills, sgn_word_causes::table_peak);
    expect_ingest(WATCHED, 1, 1);
  endtask
endclass

// MATRIX COMMIT
// One commit of node_bytes_matrix and the statistics read around it.
class sgn_matrix_commit;
  int unsigned local_index;
  int unsigned kind;  // deactivate, modify, deactivate and activate, activate over, return
  longint unsigned bytes;  // node bytes the commit meets
  context_t old_context;
  context_t new_context;
  bit seen_after;
  stat_word_t earlier;
  stat_word_t during[$];
  longint unsigned during_cycle[$];
  stat_word_t settled;
  longint unsigned settled_cycle;
endclass

// NODE_BYTES_MATRIX
// Every operation meets the bytes of node-served grants in each place they can be, and each meeting is
// counted only when the timeline puts the bytes there:
// * node RAM, before the walk of the list or with the event linked for a later list,
// * walked-node table, from the latest end of the walk to the cutoff, or after a skipped job until
//   the port walks again,
// * insert queue, from the first beat of the list while port 2 holds the calendar with a catch-up
//   walk that began before the job, until the drain can have linked the insert.
// Port 0 has fewer Alloc-IDs than the table has entries, so every walked node is held. Statistics
// reads are also made during the job while the demand pass visits the Alloc-ID read. Reads, lists and
// words follow the model, and a cell that no operation reached fails the test.
class sgn_test_node_bytes_matrix extends sgn_node_backlog_test;
  localparam int unsigned OPS = 5;
  localparam int unsigned PLACES = 3;
  localparam int unsigned OP_READ = 0;
  localparam int unsigned OP_DEACTIVATE = 1;
  localparam int unsigned OP_MODIFY = 2;
  localparam int unsigned OP_REACTIVATE = 3;
  localparam int unsigned OP_RESET = 4;
  localparam int unsigned IN_NODE = 0;
  localparam int unsigned IN_TABLE = 1;
  localparam int unsigned IN_QUEUE = 2;
  localparam int unsigned HOLDER = 2;  // port whose catch-up walks hold the calendar
  localparam int unsigned HOLDER_CUTOFF = 4_000;
  localparam int unsigned HOLD_LEAD = 40;  // holder tick this many cycles before the watched cutoff
  localparam int unsigned CATCH_UP = 800;  // frames skipped by a holder tick
  localparam int unsigned TABLE_ENTRIES = 160;
  localparam longint unsigned WALK_LEAD = JOB_BUDGET / 2;
  localparam longint unsigned WALK_LONGEST = 1_150;
  localparam longint unsigned DRAIN_CYCLES = 3;  // per linked insert at most

  typedef struct {
    int unsigned local_index;
    int unsigned place;
    bit visit;
    bit due;  // event in the slot of the list when read
    int timed;  // index in timed_reads
    bit [FRAME_W-1:0] list_frame;
  } planned_read_t;

  int unsigned rounds;
  int unsigned reached[OPS][PLACES];
  int unsigned aimed[OPS][PLACES];
  int unsigned visit_reads;
  int unsigned visit_aimed;
  int unsigned stat_frames;
  longint unsigned job_span = 150;  // cutoff to first beat of the watched port, last stat frame
  longint unsigned hold_seen;  // longest wait of a read aimed at the insert queue
  planned_read_t planned[$];
  int unsigned returned_pool[$];  // deactivated Alloc-IDs with bytes left in their idle node

  function new(sgn_env env);
    super.new("node_bytes_matrix", env);
    period = 8_000;
    frames_from_plusarg(2);
    rounds = frames;
    cycle_limit = longint'(rounds * 24 + 40) * period + 2_000_000;
  endfunction

  // Names come from functions, because string arrays in this class crashed the simulation with an
  // invalid free.
  function string op_name(int unsigned op);
    case (op)
      OP_READ: return "statistics read";
      OP_DEACTIVATE: return "deactivation";
      OP_MODIFY: return "modify";
      OP_REACTIVATE: return "reactivation";
      default: return "reset";
    endcase
  endfunction

  function string place_name(int unsigned place);
    case (place)
      IN_NODE: return "node RAM";
      IN_TABLE: return "walked-node table";
      default: return "insert queue";
    endcase
  endfunction

  function string kind_name(int unsigned kind);
    case (kind)
      0: return "deactivate";
      1: return "modify";
      2: return "deactivate and activate";
      3: return "activate over";
      default: return "return";
    endcase
  endfunction

  // Port 0 as in the backlog set-up, and port 2 with no Alloc-IDs, ticking HOLD_LEAD cycles before port 0's
  // cutoff with its own cutoff spaced a job budget from both of port 0's.
  task matrix_setup();
    int unsigned offsets[NUM_PORTS];
    port_cfg_t cfg;
    cfg = node_cfg(2, CUTOFF, DEADLINE);
    env.write_port_cfg(WATCHED, cfg, 1);
    specs[WATCHED].delete();
    for (int unsigned i = 0; i < NODE_SERVED; i++) begin
      sgn_alloc_spec spec;
      spec = node_spec(WATCHED, i, i / 4, (i % 5 == 4) ? SVC_ASSURED : SVC_FIXED, $urandom_range(400, 40), 1 + i % 4,
                       ($urandom_range(3) == 0) ? 0.0 : real'($urandom_range(500, 20)));
      if (i % 8 >= 6) early_offset(spec);
      specs[WATCHED].push_back(spec);
    end
    for (int unsigned i = NODE_SERVED; i < NODE_SERVED + REPORTING; i++)
      specs[WATCHED].push_back(fed_spec(WATCHED, i, 40 + i % 8, (i % 2 == 0) ? SVC_ASSURED : SVC_NON_ASSURED, 1, 200,
                                        2, real'($urandom_range(900, 300)), 600, 1));
    if (specs[WATCHED].size() > TABLE_ENTRIES) fail("more Alloc-IDs than walked-node table entries");
    env.framer[WATCHED].onus.delete();
    foreach (env.framer[WATCHED].owner[a]) env.framer[WATCHED].owner[a] = null;
    attach_specs(WATCHED, specs[WATCHED]);
    loop_on(WATCHED, 2);
    env.queue_expected[WATCHED] = -1;
    env.queue_expected[HOLDER] = -1;
    env.write_port_cfg(HOLDER, plain_cfg(HOLDER_CUTOFF, DEADLINE), 1);
    specs[HOLDER].delete();
    env.scoreboard.allow_skip[WATCHED] = 1;
    offsets = '{default: 0};
    offsets[HOLDER] = CUTOFF - HOLD_LEAD;
    env.tick_guard_after = 3_000;
    start_ports_at(NUM_PORTS'((1 << WATCHED) | (1 << HOLDER)), offsets);
    provision_ports(NUM_PORTS'(1 << WATCHED), specs);
    env.tick_guard_after = 1_500;
  endtask

  // The next holder tick skips CATCH_UP - 1 frames, so its catch-up walk holds the calendar from just
  // before port 0's cutoff. Armed right after port 0's tick.
  function bit [FRAME_W-1:0] arm_hold();
    env.framer[HOLDER].next_frame += FRAME_W'(CATCH_UP - 1);
    return env.framer[HOLDER].next_frame;
  endfunction

  task wait_hold(bit [FRAME_W-1:0] jumped, output longint unsigned holder_tick);
    longint unsigned give_up;
    give_up = env.now() + period;
    while (!(env.framer[HOLDER].ticks_sent > 0 && env.framer[HOLDER].last_frame == jumped) && env.now() < give_up)
      @(env.ctrl.cb);
    holder_tick = env.framer[HOLDER].last_tick_cycle;
    if (env.framer[HOLDER].last_frame != jumped) fail("the holder tick did not carry the jump");
    else if (holder_tick + HOLD_LEAD != cutoff_cycle()) fail("the holder tick is not just before the cutoff");
  endtask

  // Cycle before which the drain cannot have linked the insert of the given rank, with the calendar held
  // from the holder tick for one cycle per skipped slot at least.
  function longint unsigned linked_after(longint unsigned holder_tick, int unsigned rank);
    return holder_tick + CATCH_UP - 1 + DRAIN_CYCLES * (rank + 1);
  endfunction

  function int insert_rank(int unsigned local_index);
    foreach (env.model.job_inserts[WATCHED][i]) if (env.model.job_inserts[WATCHED][i] == local_index) return i;
    return -1;
  endfunction

  function bit has_bytes(int unsigned local_index);
    return env.model.ctx[WATCHED][local_index].active && env.model.node_bytes[WATCHED][local_index] > 0;
  endfunction

  // Node-served Alloc-IDs with bytes in their node, due in the list or linked for a list after the next
  // one. The model stands at the last list seen.
  function void bytes_targets(bit [FRAME_W-1:0] frame, bit due, output int unsigned picked[$]);
    picked.delete();
    for (int i = int'(NODE_SERVED) - 1; i >= 0; i--) begin
      cal_node_t node;
      node = env.model.node[WATCHED][i];
      if (!has_bytes(i) || node.state != NODE_LINKED || node.carry) continue;
      if (due ? (node.slot != slot_of(frame)) :
                (node.slot == slot_of(frame) || node.slot == slot_of(frame + 1'b1) ||
                 !frame_before(node.prev_service, frame - 1'b1)))
        continue;
      picked.push_back(i);
    end
  endfunction

  task plan_read(int unsigned local_index, int unsigned place, bit visit, bit [FRAME_W-1:0] frame);
    planned_read_t item;
    string name;
    name = visit ? "visit" : place_name(place);
    item.due = env.model.node[WATCHED][local_index].state == NODE_LINKED &&
        env.model.node[WATCHED][local_index].slot == slot_of(frame);
    timed_read(WATCHED, local_index, name);
    item.local_index = local_index;
    item.place = place;
    item.visit = visit;
    item.timed = timed_reads.size() - 1;
    item.list_frame = frame;
    planned.push_back(item);
    if (visit) visit_aimed++;
    else aimed[OP_READ][place]++;
  endtask

  // STATISTICS READS
  // Reads of the frame's list are judged once the model has built it.
  task stat_frame(bit hold);
    bit [FRAME_W-1:0] listed;
    longint unsigned tick_cycle;
    longint unsigned cutoff;
    longint unsigned holder_tick;
    longint unsigned first_beat;
    bit [FRAME_W-1:0] jumped;
    int unsigned due[$];
    int unsigned last_posted[$];
    int unsigned later[$];
    int unsigned visited[$];
    int first_planned;

    wait_ticks(WATCHED, 1);
    if (hold) jumped = arm_hold();
    listed = env.model.list_frame[WATCHED];
    tick_cycle = env.framer[WATCHED].last_tick_cycle;
    cutoff = tick_cycle + CUTOFF;
    first_planned = planned.size();
    bytes_targets(listed, 1, due);
    bytes_targets(listed, 0, later);
    last_posted = due;
    due.shuffle();
    later.shuffle();

    // Reporting non-assured Alloc-IDs with a request are visited by the demand pass as contenders. The
    // assured ones are urgent at every event and go to the fixed pass.
    for (int unsigned i = NODE_SERVED; i < NODE_SERVED + REPORTING; i++)
      if (env.model.ctx[WATCHED][i].service == SVC_NON_ASSURED && env.model.request[WATCHED][i].request != 0)
        visited.push_back(i);
    visited.shuffle();

    // Node RAM, both kinds of event, once the last job's inserts are linked by the sizing rule
    env.wait_until(tick_cycle + $urandom_range(900, 650));
    for (int unsigned i = 0; i < 2 && i < due.size(); i++) plan_read(due[i], IN_NODE, 0, listed);
    for (int unsigned i = 0; i < 2 && i < later.size(); i++) plan_read(later[i], IN_NODE, 0, listed);

    // Walked-node table, from the latest end of the walk
    env.wait_until(tick_cycle + CUTOFF - WALK_LEAD + WALK_LONGEST + $urandom_range(300, 20));
    for (int unsigned i = 2; i < 5 && i < due.size(); i++) plan_read(due[i], IN_TABLE, 0, listed);

    // A read of a visited Alloc-ID aimed at the middle of the job, or the insert queue behind a hold
    if (!hold) begin
      env.wait_until(cutoff + job_span / 3 + $urandom_range(int'(job_span / 6)));
      for (int unsigned i = 0; i < 2 && i < visited.size(); i++) plan_read(visited[i], IN_NODE, 1, listed);
    end else begin
      wait_hold(jumped, holder_tick);
      wait_first_beat(WATCHED, 3 * JOB_BUDGET);
      first_beat = env.now();
      env.wait_cycles($urandom_range(8, 1));
      for (int unsigned i = 0; i < 4 && i < last_posted.size(); i++) begin
        plan_read(last_posted[i], IN_QUEUE, 0, listed);
        if (timed_reads[$].done - timed_reads[$].issued > hold_seen) hold_seen = timed_reads[$].done - timed_reads[$].issued;
      end
    end

    // The reads against the job the model built
    wait_list(WATCHED, listed);
    if (!hold) job_span = env.scoreboard.history[WATCHED][listed].first_valid_cycle - cutoff;
    for (int i = first_planned; i < planned.size(); i++) begin
      planned_read_t item;
      timed_read_t read;
      bit hit;
      item = planned[i];
      read = timed_reads[item.timed];
      if (item.visit) begin
        longint unsigned first_valid;
        hit = 0;
        foreach (env.model.demand_visits[WATCHED][v]) if (env.model.demand_visits[WATCHED][v] == item.local_index) hit = 1;
        first_valid = env.scoreboard.history[WATCHED][listed].first_valid_cycle;
        if (hit && read.issued >= cutoff && read.issued < first_valid) visit_reads++;
        $display("INFO: list %0d visit read of alloc 0x%03h issued %0d cycles after the cutoff, done %0d after it, first beat %0d after it, %0s by the demand pass",
                 listed, alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(item.local_index)), longint'(read.issued) - longint'(cutoff),
                 longint'(read.done) - longint'(cutoff), longint'(first_valid) - longint'(cutoff), hit ? "visited" : "not visited");
        continue;
      end
      case (item.place)
        IN_NODE: hit = !item.due || read.done < cutoff - WALK_LEAD;
        IN_TABLE: hit = read.issued >= cutoff - WALK_LEAD + WALK_LONGEST && read.done < cutoff;
        default: begin
          int rank;
          rank = insert_rank(item.local_index);
          hit = rank >= 0 && env.model.node_served[WATCHED][item.local_index] &&
              first_beat < holder_tick + CATCH_UP - 1 && read.issued >= first_beat &&
              read.issued < linked_after(holder_tick, rank);
        end
      endcase
      if (hit) reached[OP_READ][item.place]++;
    end
    stat_frames++;
  endtask

  // COMMITS
  function sgn_alloc_spec changed(int unsigned local_index);
    sgn_alloc_spec spec;
    context_t old;
    old = env.model.ctx[WATCHED][local_index];
    spec = new(WATCHED, local_index);
    spec.ctx = old;
    spec.source = specs[WATCHED][local_index].source;
    spec.ctx.ab_min = BYTES_W'($urandom_range(500, 30));
    spec.ctx.onu_id = ONU_W'(60 + (old.onu_id + $urandom_range(7, 1)) % 16);
    spec.ctx.profile = PROFILE_W'(old.profile + 1'b1);
    return spec;
  endfunction

  // One commit of each kind on the targets in turn, a return only on an Alloc-ID of the pool. The
  // model stands at the last list seen, so the node bytes are those the commit meets.
  task stage_matrix(int unsigned picked[$], bit with_return, bit [FRAME_W-1:0] target,
                    output sgn_matrix_commit items[$]);
    int unsigned kinds[$];
    items.delete();
    kinds = '{0, 1, 2, 3};
    if (with_return && returned_pool.size() > 0) kinds.push_back(4);
    foreach (kinds[k]) begin
      sgn_matrix_commit item;
      sgn_alloc_spec spec;
      bit [ALLOC_W-1:0] alloc_id;
      bit accepted;
      item = new();
      if (kinds[k] == 4) item.local_index = returned_pool.pop_front();
      else if (k < picked.size()) item.local_index = picked[k];
      else continue;
      item.kind = kinds[k];
      item.bytes = env.model.node_bytes[WATCHED][item.local_index];
      item.old_context = env.model.ctx[WATCHED][item.local_index];
      alloc_id = alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(item.local_index));
      spec = changed(item.local_index);
      case (item.kind)
        0: begin
          env.stage(COMMIT_DEACTIVATE, alloc_id, '0, 0, accepted, 1, target, 4'hF, 0);
          item.new_context = with_active(item.old_context, 0);
          returned_pool.push_back(item.local_index);
        end
        1: begin
          env.stage(COMMIT_MODIFY, alloc_id, spec.ctx, 0, accepted, 1, target);
          item.new_context = with_active(spec.ctx, 1);
        end
        2: begin
          env.stage(COMMIT_DEACTIVATE, alloc_id, '0, 0, accepted, 1, target, 4'hF, 0);
          env.stage(COMMIT_ACTIVATE, alloc_id, spec.ctx, 0, accepted, 1, target);
          item.new_context = with_active(spec.ctx, 1);
        end
        default: begin
          env.stage(COMMIT_ACTIVATE, alloc_id, spec.ctx, 0, accepted, 1, target);
          item.new_context = with_active(spec.ctx, 1);
        end
      endcase
      if (!accepted) fail($sformatf("alloc 0x%03h: commit of kind %0d for list %0d refused", alloc_id, item.kind, target));
      items.push_back(item);
    end
  endtask

  // Reads context and statistics of every target from the tick until each shows its commit.
  task follow_matrix(sgn_matrix_commit items[$], longint unsigned tick_cycle, longint unsigned limit);
    int unsigned left;
    left = items.size();
    while (left > 0 && env.now() < tick_cycle + limit) begin
      foreach (items[t]) begin
        context_t seen_context;
        stat_word_t seen_stat;
        longint unsigned issued;
        if (items[t].seen_after) continue;
        read_context(WATCHED, items[t].local_index, seen_context);
        issued = env.now();
        read_stat(WATCHED, items[t].local_index, seen_stat);
        if (seen_context == items[t].new_context) begin
          items[t].seen_after = 1;
          items[t].settled = seen_stat;
          items[t].settled_cycle = issued;
          left--;
        end else begin
          items[t].during.push_back(seen_stat);
          items[t].during_cycle.push_back(issued);
        end
      end
    end
    foreach (items[t])
      if (!items[t].seen_after)
        fail($sformatf("alloc 0x%03h: commit of kind %0d not seen %0d cycles after the tick",
                       alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(items[t].local_index)), items[t].kind, limit));
  endtask

  // The statistics before the commit are the model's once the list before the tick has been seen with
  // records stopped. A deactivation and a modify keep them, and an activation clears them. A read from the
  // cutoff of the committed list on may hold part of that list, which the words after it settle.
  function void judge_matrix(sgn_matrix_commit items[$], int unsigned place, bit timed_right,
                             longint unsigned cutoff);
    foreach (items[t]) begin
      stat_word_t expected;
      string name;
      int unsigned op;
      name = $sformatf("%s, alloc 0x%03h %s", place_name(place),
                       alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(items[t].local_index)), kind_name(items[t].kind));
      expected = (items[t].kind >= 2) ? stat_word_t'('0) : items[t].earlier;
      if (items[t].seen_after && items[t].settled_cycle < cutoff && items[t].settled != expected)
        fail($sformatf("%s: statistics after the commit granted %0d used %0d idle %0d misses %0d, expected %0d %0d %0d %0d",
                       name, items[t].settled.granted, items[t].settled.used, items[t].settled.idle,
                       items[t].settled.misses, expected.granted, expected.used, expected.idle, expected.misses));
      foreach (items[t].during[i])
        if (items[t].during_cycle[i] < cutoff && items[t].during[i] != items[t].earlier &&
            items[t].during[i] != expected)
          fail($sformatf("%s: statistics read through the commit granted %0d used %0d idle %0d misses %0d, before it %0d %0d %0d %0d",
                         name, items[t].during[i].granted, items[t].during[i].used, items[t].during[i].idle,
                         items[t].during[i].misses, items[t].earlier.granted, items[t].earlier.used,
                         items[t].earlier.idle, items[t].earlier.misses));
      op = (items[t].kind == 0) ? OP_DEACTIVATE : (items[t].kind == 1) ? OP_MODIFY : OP_REACTIVATE;
      aimed[op][(items[t].kind == 4) ? IN_NODE : place]++;
      if (items[t].bytes > 0 && (timed_right || items[t].kind == 4)) reached[op][(items[t].kind == 4) ? IN_NODE : place]++;
    end
  endfunction

  function void take_earlier(sgn_matrix_commit items[$]);
    foreach (items[t]) items[t].earlier = stat_word_t'(env.model.stat_word(WATCHED, items[t].local_index));
  endfunction

  task check_items(sgn_matrix_commit items[$]);
    foreach (items[t]) env.check_alloc_state(WATCHED, items[t].local_index);
  endtask

  // Events linked for a list after the next one, committed at the next tick after a job that ran.
  task node_round();
    bit [FRAME_W-1:0] listed;
    int unsigned picked[$];
    sgn_matrix_commit items[$];
    wait_ticks(WATCHED, 1);
    listed = env.model.list_frame[WATCHED];
    bytes_targets(listed, 0, picked);
    picked.shuffle();
    stage_matrix(picked, 1, listed + 1'b1, items);
    env.wait_until(cutoff_cycle() - 500);
    quiet_port(WATCHED);
    wait_list(WATCHED, listed);
    take_earlier(items);
    wait_ticks(WATCHED, 1);
    follow_matrix(items, env.framer[WATCHED].last_tick_cycle, 6_000);
    judge_matrix(items, IN_NODE, env.model.skipped[WATCHED].size() == 0 ||
                 env.model.skipped[WATCHED][$] != listed, cutoff_cycle());
    wait_list(WATCHED, listed + 1'b1);
    quiet_port(WATCHED);
    check_items(items);
    release_port(WATCHED);
  endtask

  // Events walked for a list whose job is skipped, so the table still holds them at the next commit.
  task walked_round();
    bit [FRAME_W-1:0] skipped;
    longint unsigned tick_cycle;
    int unsigned picked[$];
    sgn_matrix_commit items[$];
    wait_ticks(WATCHED, 1);
    env.wait_until(cutoff_cycle() - 500);
    quiet_port(WATCHED);
    wait_first_beat(WATCHED, 3 * JOB_BUDGET);
    env.framer[WATCHED].stopped = 1;
    wait_ticks(WATCHED, 2);
    skipped = env.model.list_frame[WATCHED];

    // Strictly periodic Alloc-IDs with SImax 1 are due in every list
    for (int i = int'(NODE_SERVED) - 1; i >= 0; i--)
      if (has_bytes(i) && env.model.ctx[WATCHED][i].si_max == 1) picked.push_back(i);
    picked.shuffle();
    stage_matrix(picked, 0, skipped + 1'b1, items);
    wait_ticks(WATCHED, 1);
    tick_cycle = env.framer[WATCHED].last_tick_cycle;
    follow_matrix(items, tick_cycle, CUTOFF - 800);
    env.framer[WATCHED].stopped = 0;
    wait_list(WATCHED, skipped - 1'b1);
    foreach (items[t]) items[t].bytes = env.model.node_bytes[WATCHED][items[t].local_index];
    take_earlier(items);
    wait_list(WATCHED, skipped + 1'b1);
    judge_matrix(items, IN_TABLE, env.model.skipped[WATCHED].size() > 0 && env.model.skipped[WATCHED][$] == skipped,
                 tick_cycle + CUTOFF);
    quiet_port(WATCHED);
    check_items(items);
    release_port(WATCHED);
  endtask

  // The tick comes at the first beat of the list, while the holder keeps the job's inserts queued.
  task queued_round();
    bit [FRAME_W-1:0] listed;
    int unsigned picked[$];
    sgn_matrix_commit items[$];
    longint unsigned scheduled;
    longint unsigned tick_cycle;
    longint unsigned holder_tick;
    bit [FRAME_W-1:0] jumped;
    bit in_window[$];
    wait_ticks(WATCHED, 1);
    jumped = arm_hold();
    listed = env.model.list_frame[WATCHED];
    bytes_targets(listed, 1, picked);
    stage_matrix(picked, 0, listed + 1'b1, items);
    env.wait_until(cutoff_cycle() - 500);
    quiet_port(WATCHED);
    wait_hold(jumped, holder_tick);
    wait_first_beat(WATCHED, 3 * JOB_BUDGET);
    scheduled = env.framer[WATCHED].next_tick_cycle;
    env.framer[WATCHED].next_tick_cycle = env.now() + 3;
    wait_ticks(WATCHED, 1);
    tick_cycle = env.framer[WATCHED].last_tick_cycle;
    env.framer[WATCHED].next_tick_cycle = scheduled + period;
    fork
      follow_matrix(items, tick_cycle, 8_000);
      begin
        wait_list(WATCHED, listed);
        take_earlier(items);
        foreach (items[t]) begin
          int rank;
          rank = insert_rank(items[t].local_index);
          in_window.push_back(rank >= 0 && env.model.node_served[WATCHED][items[t].local_index] &&
                              tick_cycle < linked_after(holder_tick, rank));
          items[t].bytes = env.model.node_bytes[WATCHED][items[t].local_index];
        end
      end
    join
    foreach (items[t]) begin
      sgn_matrix_commit one[$];
      one.push_back(items[t]);
      judge_matrix(one, IN_QUEUE, in_window[t], tick_cycle + CUTOFF);
    end
    wait_list(WATCHED, listed + 1'b1);
    quiet_port(WATCHED);
    check_items(items);
    release_port(WATCHED);
  endtask

  // RESETS
  task reset_now();
    env.ctrl.rst_n <= 1'b0;
    foreach (env.framer[p]) env.framer[p].reset();
    @(env.ctrl.cb);
    #1;
    foreach (env.framer[p]) env.framer[p].reset();
    repeat (7) @(env.ctrl.cb);
    env.model.reset();
    env.scoreboard.reset();
    env.enabled = '0;
    env.ctrl.rst_n <= 1'b1;
  endtask

  // A read offered in the first cycle after the reset and a sweep of port 0 must give zeros.
  task check_cleared(int unsigned place);
    stat_word_t first_read;
    bit [AXI_DATA_W-1:0] status;
    int unsigned first_target;
    first_target = $urandom_range(NODE_SERVED - 1);
    fork
      read_stat(WATCHED, first_target, first_read);
      begin
        do begin
          env.read_reg(REG_STATUS, status);
        end while (!status[0]);
      end
    join
    if (first_read != '0)
      fail($sformatf("%s reset: alloc 0x%03h read from the first cycle after it gave granted %0d used %0d idle %0d misses %0d",
                     place_name(place), alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(first_target)), first_read.granted,
                     first_read.used, first_read.idle, first_read.misses));
    for (int unsigned i = 0; i < NODE_SERVED + REPORTING; i += 3) begin
      stat_word_t seen;
      read_stat(WATCHED, i, seen);
      if (seen != '0)
        fail($sformatf("%s reset: alloc 0x%03h statistics granted %0d used %0d idle %0d misses %0d", place_name(place),
                       alloc_id_of(PORT_W'(WATCHED), LOCAL_W'(i)), seen.granted, seen.used, seen.idle, seen.misses));
    end
  endtask

  // Fixed-pass order of the due Alloc-IDs, urgent ones first, for the rank of each insert.
  function void fixed_order(bit [FRAME_W-1:0] frame, output int unsigned order[$]);
    order.delete();
    for (int pass = 0; pass < 2; pass++)
      for (int unsigned i = 0; i < NODE_SERVED + REPORTING; i++) begin
        cal_node_t node;
        bit urgent;
        node = env.model.node[WATCHED][i];
        if (!env.model.ctx[WATCHED][i].active || node.state != NODE_LINKED || node.slot != slot_of(frame)) continue;
        urgent = node.missed || (int'(node.deadline) % WHEEL_SLOTS == node.slot);
        if (urgent == (pass == 0) && (urgent || fixed_like(env.model.ctx[WATCHED][i]))) order.push_back(i);
      end
  endfunction

  task reset_round(int unsigned place);
    bit [FRAME_W-1:0] listed;
    longint unsigned tick_cycle;
    longint unsigned holder_tick;
    bit [FRAME_W-1:0] jumped;
    int unsigned order[$];
    int unsigned found;
    wait_ticks(WATCHED, 4);
    if (place == IN_QUEUE) jumped = arm_hold();
    listed = env.model.list_frame[WATCHED];
    tick_cycle = env.framer[WATCHED].last_tick_cycle;
    found = 0;
    case (place)
      IN_NODE: begin
        env.wait_until(tick_cycle + $urandom_range(int'(CUTOFF - WALK_LEAD) - 200, 700));
        for (int unsigned i = 0; i < NODE_SERVED; i++) if (has_bytes(i)) found++;
      end
      IN_TABLE: begin
        env.wait_until(tick_cycle + CUTOFF - WALK_LEAD + WALK_LONGEST + $urandom_range(500, 20));
        for (int unsigned i = 0; i < NODE_SERVED; i++)
          if (has_bytes(i) && env.model.node[WATCHED][i].state == NODE_LINKED &&
              env.model.node[WATCHED][i].slot == slot_of(listed))
            found++;
      end
      default: begin
        fixed_order(listed, order);
        wait_hold(jumped, holder_tick);
        wait_first_beat(WATCHED, 3 * JOB_BUDGET);
        env.wait_cycles($urandom_range(20, 1));
        foreach (order[r])
          if (order[r] < NODE_SERVED && has_bytes(order[r]) && env.now() < linked_after(holder_tick, r)) found++;
      end
    endcase
    aimed[OP_RESET][place]++;
    if (found > 0) reached[OP_RESET][place]++;
    $display("INFO: %s reset %0d cycles after a tick of port 0, %0d Alloc-IDs with node bytes there", place_name(place),
             env.now() - tick_cycle, found);
    reset_now();
    check_cleared(place);
    matrix_setup();
  endtask

  virtual task run();
    int unsigned in_job;
    int unsigned near_usage;
    env.start();
    quick_axi();
    start_logs(NUM_PORTS'(1 << WATCHED));
    matrix_setup();

    // Walked-node table probe, for the INFO line only
    sgn_word_causes::clear();
    sgn_activity_counter::counting = 1;

    env.scoreboard.miss_target_zero[WATCHED] = 0;
    wait_ticks(WATCHED, 4);
    // Statistics reads come first, because the commits clear statistics and the skipped job of the
    // walked round counts misses, which the bounds on timed reads do not follow.
    for (int unsigned frame = 0; frame < 4 * rounds; frame++) stat_frame(frame % 2 == 1);
    wait_ticks(WATCHED, 1);
    wait_list(WATCHED, env.model.list_frame[WATCHED]);
    quiet_port(WATCHED);
    for (int unsigned i = 0; i < NODE_SERVED + REPORTING; i += 9) check_final_stat(WATCHED, i);
    stop_logging = 1;
    check_timed_reads(in_job, near_usage);
    release_port(WATCHED);

    for (int unsigned round = 0; round < rounds; round++) begin
      node_round();
      wait_ticks(WATCHED, 1);
      queued_round();
      wait_ticks(WATCHED, 1);
      walked_round();
      wait_ticks(WATCHED, 2);
    end

    // Each reset is followed by the set-up again, so bytes kept across the last one show in the lists
    for (int unsigned place = 0; place < PLACES; place++) reset_round(place);
    wait_ticks(WATCHED, 6);
    env.finish(64);

    $display("RESULT: node_bytes_matrix %0d rounds, %0d statistics frames, %0d statistics reads (%0d during a job), %0d visit reads reached of %0d, longest read aimed at the insert queue %0d cycles",
             rounds, stat_frames, timed_reads.size(), in_job, visit_reads, visit_aimed, hold_seen);
    $display("INFO: walked-node table %0d fills, %0d refused, highest occupancy %0d (testbench probe)",
             sgn_word_causes::fills, sgn_word_causes::refused_fills, sgn_word_causes::table_peak);
    for (int unsigned op = 0; op < OPS; op++)
      $display("RESULT: node_bytes_matrix %-16s node RAM %0d of %0d, walked-node table %0d of %0d, insert queue %0d of %0d",
               op_name(op), reached[op][IN_NODE], aimed[op][IN_NODE], reached[op][IN_TABLE], aimed[op][IN_TABLE],
               reached[op][IN_QUEUE], aimed[op][IN_QUEUE]);
    for (int unsigned op = 0; op < OPS; op++)
      for (int unsigned place = 0; place < PLACES; place++)
        if (reached[op][place] == 0)
          fail($sformatf("no %s met node bytes in the %s", op_name(op), place_name(place)));
    if (visit_reads == 0) fail("no statistics read was made during a demand visit of its Alloc-ID");
    expect_ingest(WATCHED, 1, 1);
  endtask
endclass

function automatic sgn_test make_node_bytes_test(string name, sgn_env env);
  case (name)
    "node_bytes_reads": begin
      sgn_test_node_bytes_reads chosen = new(env);
      return chosen;
    end
    "node_bytes_commits": begin
      sgn_test_node_bytes_commits chosen = new(env);
      return chosen;
    end
    "node_bytes_reset": begin
      sgn_test_node_bytes_reset chosen = new(env);
      return chosen;
    end
    "node_bytes_stat_windows": begin
      sgn_test_node_bytes_stat_windows chosen = new(env);
      return chosen;
    end
    "node_bytes_commit_windows": begin
      sgn_test_node_bytes_commit_windows chosen = new(env);
      return chosen;
    end
    "node_bytes_reset_windows": begin
      sgn_test_node_bytes_reset_windows chosen = new(env);
      return chosen;
    end
    "node_bytes_matrix": begin
      sgn_test_node_bytes_matrix chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
