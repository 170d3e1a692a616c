// DOUBLE JUMP TRIAL
typedef struct {
  string name;
  string kind;
  int unsigned first_cutoff;  // CUTOFF taken by the first jump's tick
  int unsigned second_cutoff;  // CUTOFF taken by the second jump's tick
  int unsigned deadline;
  int unsigned gap;  // cycles from the first jump's tick to the second's, when port 0 times them alone
  int unsigned settle;  // cycles from the second jump's tick to the next
  bit merge;  // the second tick merges with the first one's commit and walk
  bit first_listed;  // the list of the first jump comes
  int unsigned overruns;
  int unsigned crowd;
  int unsigned interval;  // frames from the crowd's activation to the frame it waits for, 0 to draw it
  int unsigned second_jump;  // frames from the first jump's list to the second's
} jump_trial_t;

// SHARED STEPS OF THE DOUBLE JUMP TESTS
// A trial provisions a crowd of fixed Alloc-IDs whose events wait in one frame F and a few more
// scattered over the wheel. The first jump starts list F + WHEEL_SLOTS, so its catch-up walk passes
// over the slots from the last list to F and comes round to them, F last. The second jump follows at
// the trial's timing, and commits staged for both list frames change the crowd in F's slot.
virtual class sgn_jump_twice_test extends sgn_wrap_test;
  localparam int unsigned SHORT_DEADLINE = 20_000;
  localparam int unsigned LONG_CUTOFF = 30_000;
  localparam int unsigned LONG_DEADLINE = 34_000;
  localparam int unsigned WALK_LEAD = JOB_BUDGET / 2;
  localparam int unsigned SCATTERED = 6;
  localparam int unsigned REPORTERS = 3;
  localparam int unsigned AFTER_LISTS = 12;
  localparam int unsigned HELD_PERIOD = 10_000_000;  // port 1 ticks only when a trial drives it

  port_cfg_t cfg;
  int unsigned next_local = 1;
  sgn_alloc_spec reporters[$];
  bit [FRAME_W-1:0] expected_skips[$];
  int unsigned overruns;
  string summary[$];

  function new(string name, sgn_env env);
    super.new(name, env);
    cycle_limit = 4_000_000;
  endfunction

  task set_timing(int unsigned cutoff, int unsigned deadline);
    cfg = env.model.cfg_now[0];
    cfg.cutoff = CYCLE_W'(cutoff);
    cfg.deadline = CYCLE_W'(deadline);
    env.write_port_cfg(0, cfg);
  endtask

  function sgn_alloc_spec copy_of(sgn_alloc_spec spec);
    sgn_alloc_spec copy;
    copy = new(spec.port, spec.local_index);
    copy.ctx = spec.ctx;
    return copy;
  endfunction

  function sgn_alloc_spec next_fixed(int unsigned ab_min, int unsigned si_max);
    sgn_alloc_spec spec;
    spec = sgn_alloc_spec::fixed(0, next_local, next_local, 0, ab_min, si_max, si_max, 0);
    next_local++;
    return spec;
  endfunction

  // Fixed or non-reporting assured, with any interval, offset and range
  function sgn_alloc_spec scattered_spec();
    sgn_alloc_spec spec;
    int unsigned si_max;
    int unsigned range;
    si_max = ($urandom_range(2) == 0) ? $urandom_range(WHEEL_SLOTS, 41) : $urandom_range(40, 2);
    range = $urandom_range((si_max - 1 < 7) ? si_max - 1 : 7);
    spec = sgn_alloc_spec::fixed(0, next_local, next_local, $urandom_range(NUM_PROFILES - 1), $urandom_range(400, 24),
                                 si_max, $urandom_range(si_max - range, 1), range);
    if ($urandom_range(2) == 0) spec.ctx.service = SVC_ASSURED;
    next_local++;
    return spec;
  endfunction

  // Reporting best-effort Alloc-IDs take surplus every SI_MIN lists, so SImin events lie all over the wheel.
  task start_reporters();
    for (int unsigned i = 0; i < REPORTERS; i++) begin
      reporters.push_back(contender(0, next_local, next_local, 0, SVC_BEST_EFFORT, 1, 64, 32, SURPLUS, 1,
                                    $urandom_range(40, 3)));
      stage_at(COMMIT_ACTIVATE, reporters[i], env.model.list_frame[0] + 2'd2);
      next_local++;
    end
    wait_list_tick(0, env.model.list_frame[0] + 2'd2);
    fork
      report_every_tick();
    join_none
  endtask

  task report_every_tick();
    forever begin
      wait_ticks(0, 1);
      foreach (reporters[i])
        inject_at(0, env.framer[0].last_tick_cycle + 100 + 4 * i,
                  report_record(reporters[i].alloc_id(), 1_000_000, env.framer[0].last_frame));
    end
  endtask

  // Stages the specs for consecutive lists from the given one, a shadow FIFO of them for each.
  task stage_batches(commit_op_e op, sgn_alloc_spec specs[$], bit [FRAME_W-1:0] first);
    bit [FRAME_W-1:0] target;
    target = first;
    for (int unsigned index = 0; index < specs.size(); index += SHADOW_DEPTH) begin
      wait_list_tick(0, target - 1'b1);
      for (int unsigned n = index; n < index + SHADOW_DEPTH && n < specs.size(); n++) stage_at(op, specs[n], target);
      target++;
    end
  endtask

  // PORT 1
  // Port 1 ticks once early, so that a later jump of it walks the whole wheel, and then only when a
  // trial ticks it, jumping by the given frames.
  task start_both_ports(int unsigned port1_cutoff, int unsigned port1_period = HELD_PERIOD);
    port_cfg_t port1;
    setup_port0();
    cfg = env.model.cfg_now[0];
    port1 = plain_cfg(port1_cutoff, port1_cutoff + 8_000);
    port1.gtd_budget = BYTES_W'(MAX_CAPACITY);
    env.write_port_cfg(1, port1, 1);
    env.scoreboard.allow_skip[0] = 1;
    env.enable_ports(8'h03);
    env.framer[0].start_ticks(env.now() + 2_000, FIRST_TICK, period);
    env.framer[1].start_ticks(env.now() + 3_000, FRAME_W'($urandom), port1_period);
  endtask

  task wait_port1_list();
    while (!env.model.ticked[1]) @(env.framer[1].tick_sent);
    wait_list(1, env.model.list_frame[1]);
  endtask

  task tick_port1(longint unsigned at, int unsigned jump, int unsigned cutoff);
    port_cfg_t port1;
    port1 = env.model.cfg_now[1];
    port1.cutoff = CYCLE_W'(cutoff);
    port1.deadline = CYCLE_W'(cutoff + 8_000);
    env.write_port_cfg(1, port1);
    env.framer[1].next_frame = env.framer[1].next_frame + FRAME_W'(jump);
    env.framer[1].next_tick_cycle = at;
    fork
      begin
        wait_ticks(1, 1);
        env.framer[1].next_tick_cycle = env.framer[1].last_tick_cycle + HELD_PERIOD;
      end
    join_none
  endtask

  // JUMPS OF A TRIAL
  // Port 0 times them alone here, from the tick of the last list on.
  virtual task drive_jumps(jump_trial_t trial, bit [FRAME_W-1:0] last, bit [FRAME_W-1:0] first_list,
                           bit [FRAME_W-1:0] second_list);
    wait_list_tick(0, last);
    set_timing(trial.first_cutoff, trial.deadline);
    env.framer[0].next_frame = first_list - 1'b1;
    wait_ticks(0, 1);
    second_tick(trial, env.framer[0].last_tick_cycle + trial.gap, second_list);
  endtask

  task second_tick(jump_trial_t trial, longint unsigned at, bit [FRAME_W-1:0] second_list);
    env.framer[0].next_frame = second_list - 1'b1;
    env.framer[0].next_tick_cycle = at;
    env.model.merge_next[0] = trial.merge;
    if (trial.second_cutoff != trial.first_cutoff) set_timing(trial.second_cutoff, trial.deadline);
    if (env.now() + 2 >= at)
      fail($sformatf("test setup: %s: second tick due at cycle %0d, set up at %0d", trial.name, at, env.now()));
    wait_ticks(0, 1);
    env.framer[0].next_tick_cycle = env.framer[0].last_tick_cycle + trial.settle;
    set_timing(CUTOFF, DEADLINE);
  endtask

  task expect_activation_frame(sgn_alloc_spec spec, bit [FRAME_W-1:0] frame, string what);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    request_t word;
    env.read_indirect(IND_REQUEST, spec.alloc_id(), (REQUEST_W + 31) / 32, value);
    word = request_t'(value[REQUEST_W-1:0]);
    if (word.activation_frame != frame)
      fail($sformatf("%s: port 0 alloc 0x%03h activation frame expected %0d, seen %0d at cycle %0d", what,
                     spec.alloc_id(), frame, word.activation_frame, env.now()));
  endtask

  task run_trial(jump_trial_t trial);
    sgn_alloc_spec crowd[$];
    sgn_alloc_spec scattered[$];
    sgn_alloc_spec added[2];
    sgn_alloc_spec renewed;
    sgn_alloc_spec moved;
    sgn_alloc_spec rebooked;
    sgn_alloc_spec leaving[$];
    bit [FRAME_W-1:0] home;
    bit [FRAME_W-1:0] waiting;
    bit [FRAME_W-1:0] last;
    bit [FRAME_W-1:0] first_list;
    bit [FRAME_W-1:0] second_list;
    bit [FRAME_W-1:0] served;
    int unsigned batches;
    int unsigned lag;
    int unsigned interval;
    int unsigned misses_before;

    misses_before = env.model.err_count[0][ERR_MISS];
    batches = (trial.crowd + SHADOW_DEPTH - 1) / SHADOW_DEPTH;
    lag = $urandom_range(5, 3);
    interval = trial.interval;
    if (interval == 0)
      interval = ($urandom_range(1) == 0) ? $urandom_range(60, batches + lag + 4) :
          $urandom_range(WHEEL_SLOTS, batches + lag + 4);

    // Crowd waiting in one frame, scattered Alloc-IDs behind it
    // Batch b is activated for list home + b with SI_MAX and OFFSET of interval - b, so every member is
    // served once and then waits for frame home + interval.
    home = env.model.list_frame[0] + 2'd2;
    waiting = home + FRAME_W'(interval);
    for (int unsigned i = 0; i < trial.crowd; i++) begin
      int unsigned spacing;
      spacing = interval - i / SHADOW_DEPTH;
      crowd.push_back(sgn_alloc_spec::fixed(0, next_local, next_local, $urandom_range(NUM_PROFILES - 1),
                                            $urandom_range(400, 40), spacing, spacing, 0));
      next_local++;
    end
    for (int unsigned i = 0; i < SCATTERED; i++) scattered.push_back(scattered_spec());
    stage_batches(COMMIT_ACTIVATE, crowd, home);
    stage_batches(COMMIT_ACTIVATE, scattered, home + FRAME_W'(batches));
    last = home + FRAME_W'(batches + lag);

    // Commits at both jumped list frames
    wait_list_tick(0, home + FRAME_W'(batches));
    first_list = waiting + FRAME_W'(WHEEL_SLOTS);
    second_list = first_list + FRAME_W'(trial.second_jump);
    added[0] = sgn_alloc_spec::fixed(0, next_local, next_local, 1, 120, 5, 3, 2);
    added[1] = sgn_alloc_spec::fixed(0, next_local + 1, next_local + 1, 2, 140, 8, 8, 0);
    next_local += 2;
    stage_at(COMMIT_ACTIVATE, added[0], first_list);
    crowd[0] = copy_of(crowd[0]);
    crowd[0].ctx.ab_min += 16;
    stage_at(COMMIT_MODIFY, crowd[0], first_list);
    stage_at(COMMIT_DEACTIVATE, crowd[1], second_list);
    renewed = copy_of(crowd[2]);
    renewed.ctx.ab_min = 222;
    renewed.ctx.si_max = 6;
    renewed.ctx.offset = 3;
    renewed.ctx.range = 1;
    stage_at(COMMIT_ACTIVATE, renewed, second_list);
    moved = copy_of(crowd[3]);
    moved.ctx.si_max = 10;
    moved.ctx.offset = 7;
    stage_at(COMMIT_MODIFY, moved, second_list);
    rebooked = copy_of(crowd[4]);
    rebooked.ctx.ab_min += 32;
    stage_at(COMMIT_MODIFY, rebooked, second_list);
    stage_at(COMMIT_ACTIVATE, added[1], second_list);
    wait_list_tick(0, last - 1'b1);

    // The jumps
    $display("INFO: %s: crowd of %0d waits for frame %0d (slot %0d), lists %0d then %0d, jumps of %0d and %0d",
             trial.name, trial.crowd, waiting, slot_of(waiting), first_list, second_list,
             FRAME_W'(first_list - last), trial.second_jump);
    drive_jumps(trial, last, first_list, second_list);
    overruns += trial.overruns;
    if (!trial.first_listed) expected_skips.push_back(first_list);
    wait_seen(second_list);
    expect_activation_frame(added[0], trial.merge ? second_list : first_list, {trial.name, ", activation staged for the first list"});
    wait_seen(second_list + FRAME_W'(AFTER_LISTS));

    // Crowd served in the first list after the jumps
    served = trial.first_listed ? first_list : second_list;
    for (int unsigned i = 5; i < crowd.size(); i++)
      expect_grant(0, served, crowd[i], fixed_request_bytes(crowd[i].ctx, cfg), {trial.name, ", crowd"});
    expect_grant(0, second_list, crowd[1], -1, {trial.name, ", crowd deactivated"});
    expect_grant(0, second_list, renewed, fixed_request_bytes(renewed.ctx, cfg), {trial.name, ", crowd renewed"});
    expect_grant(0, second_list, added[1], fixed_request_bytes(added[1].ctx, cfg), {trial.name, ", added"});

    // Once more round the wheel, then every Alloc-ID of the trial leaves
    jump(1, WHEEL_SLOTS + $urandom_range(40, 1));
    wait_seen(env.model.list_frame[0] + 2'd2);
    foreach (crowd[i]) if (i != 1) leaving.push_back(crowd[i]);
    foreach (scattered[i]) leaving.push_back(scattered[i]);
    foreach (added[i]) leaving.push_back(added[i]);
    stage_batches(COMMIT_DEACTIVATE, leaving, env.model.list_frame[0] + 2'd2);
    wait_seen(env.model.list_frame[0] + 2'd2);

    summary.push_back($sformatf("%s: crowd %0d in slot %0d, jumps %0d and %0d, %0d misses", trial.name, trial.crowd,
                                slot_of(waiting), FRAME_W'(first_list - last), trial.second_jump,
                                env.model.err_count[0][ERR_MISS] - misses_before));
  endtask

  // Trials timed by port 0 alone. The catch-up walk of a whole wheel takes at least three cycles a
  // slot, and a walk of L that waits for its lead starts WALK_LEAD before the cutoff.
  function jump_trial_t timing(string kind, int unsigned second_jump, int unsigned crowd = 8);
    jump_trial_t trial;
    trial.name = $sformatf("%s, second jump %0d", kind, second_jump);
    trial.kind = kind;
    trial.second_jump = second_jump;
    trial.crowd = crowd;
    trial.interval = 0;
    trial.deadline = SHORT_DEADLINE;
    trial.settle = 12_000;
    trial.merge = 0;
    trial.first_listed = 0;
    trial.overruns = 0;
    case (kind)
      // Inside the catch-up walk, before the first list's cutoff. The walk has started, so no merge.
      "catch_up": begin
        trial.first_cutoff = CUTOFF;
        trial.second_cutoff = CUTOFF;
        trial.gap = 150;
        trial.overruns = 1;
      end
      // Inside the catch-up walk, the first list's cutoff far off
      "catch_up_long": begin
        trial.first_cutoff = LONG_CUTOFF;
        trial.second_cutoff = LONG_CUTOFF;
        trial.deadline = LONG_DEADLINE;
        trial.gap = 1_500;
        trial.settle = LONG_DEADLINE;
        trial.overruns = 1;
      end
      // The commit done and the walk of the first list waiting for its lead
      "lead_wait": begin
        trial.first_cutoff = LONG_CUTOFF;
        trial.second_cutoff = LONG_CUTOFF;
        trial.deadline = LONG_DEADLINE;
        trial.gap = 20_000;
        trial.settle = LONG_DEADLINE;
      end
      // The walk of the first list running over the crowd
      "walk_running": begin
        trial.first_cutoff = LONG_CUTOFF;
        trial.second_cutoff = LONG_CUTOFF;
        trial.deadline = LONG_DEADLINE;
        trial.gap = LONG_CUTOFF - WALK_LEAD + 40;
        trial.settle = LONG_DEADLINE;
        trial.overruns = 1;
        trial.interval = 40;
      end
      // The first list's job queued and waiting for the catch-up walk, its commit and its walk
      "queued": begin
        trial.first_cutoff = CUTOFF;
        trial.second_cutoff = 9_000;
        trial.gap = 1_500;
        trial.first_listed = 1;
        trial.overruns = 1;
      end
      // The first list sealed
      default: begin
        trial.first_cutoff = CUTOFF;
        trial.second_cutoff = CUTOFF;
        trial.gap = 9_000;
        trial.first_listed = 1;
      end
    endcase
    return trial;
  endfunction

  task start_port0_alone();
    setup_port0();
    cfg = env.model.cfg_now[0];
    env.scoreboard.allow_skip[0] = 1;
    start_ticks();
    wait_list_tick(0, FIRST_TICK + 1'b1);
  endtask

  task finish_test();
    env.framer[1].ticking = 0;
    env.overrun_expected[0] = int'(overruns);
    env.finish(ALLOCS_PER_PORT);
    if (env.scoreboard.skipped_frames[0] != expected_skips)
      fail($sformatf("port 0: lists skipped %p, expected %p", env.scoreboard.skipped_frames[0], expected_skips));
    foreach (summary[i]) $display("INFO: %s", summary[i]);
    $display("RESULT: %s %0d trials, %0d lists, %0d skipped, %0d overruns, %0d tick errors, %0d misses on port 0",
             name, summary.size(), env.scoreboard.lists[0], expected_skips.size(), overruns,
             env.model.err_count[0][ERR_TICK], env.model.err_count[0][ERR_MISS]);
  endtask
endclass

// TICK_JUMP_TWICE
// Port 0 jumps past the wheel twice within one turn. The second tick comes once the first one's commit
// is done and the walk of the first list waits for its lead or runs over the crowd, while the first
// list's job waits for the catch-up walk, and after the first list has sealed. Second jumps of one and
// two turns land on the crowd's slot again.
class sgn_test_tick_jump_twice extends sgn_jump_twice_test;
  function new(sgn_env env);
    super.new("tick_jump_twice", env);
  endfunction

  virtual task run();
    jump_trial_t trials[$];
    start_port0_alone();
    start_reporters();
    trials.push_back(timing("lead_wait", WHEEL_SLOTS));
    trials.push_back(timing("lead_wait", WHEEL_SLOTS + $urandom_range(WHEEL_SLOTS - 1, 1)));
    trials.push_back(timing("walk_running", WHEEL_SLOTS, 120));
    trials.push_back(timing("queued", WHEEL_SLOTS));
    trials.push_back(timing("queued", WHEEL_SLOTS + $urandom_range(WHEEL_SLOTS - 1, 1)));
    trials.push_back(timing("queued", $urandom_range(60, 2)));
    trials.push_back(timing("sealed", WHEEL_SLOTS));
    trials.push_back(timing("sealed", 2 * WHEEL_SLOTS));
    trials.shuffle();
    foreach (trials[i]) run_trial(trials[i]);
    finish_test();
  endtask
endclass

// TICK_JUMP_TWICE_MERGE
// The second jump comes inside the first one's catch-up walk, before the first commit, with the first
// list's cutoff near or far off. That walk has started, so the two ticks do not merge. The first
// commit and walk end before the second tick's start, and the activation staged for the first list
// keeps the first as its activation frame.
class sgn_test_tick_jump_twice_merge extends sgn_jump_twice_test;
  function new(sgn_env env);
    super.new("tick_jump_twice_merge", env);
  endfunction

  virtual task run();
    jump_trial_t trials[$];
    start_port0_alone();
    start_reporters();
    trials.push_back(timing("catch_up", WHEEL_SLOTS));
    trials.push_back(timing("catch_up", $urandom_range(60, 2)));
    trials.push_back(timing("catch_up_long", WHEEL_SLOTS));
    trials.push_back(timing("catch_up_long", 2 * WHEEL_SLOTS));
    trials.push_back(timing("catch_up_long", WHEEL_SLOTS + $urandom_range(WHEEL_SLOTS - 1, 1)));
    trials.shuffle();
    foreach (trials[i]) run_trial(trials[i]);
    finish_test();
  endtask
endclass

// TICK_JUMP_TWICE_QUEUED
// Port 1 makes port 0's work wait, and both jumps merge. Port 1's job of 300 fixed Alloc-IDs runs when
// port 0's cutoff queues the last list's job behind it, and both jumps come while that job waits. Or
// port 1's catch-up walk holds the calendar when port 0's first jump comes, so its catch-up walk has not
// started when the second comes.
class sgn_test_tick_jump_twice_queued extends sgn_jump_twice_test;
  localparam int unsigned HEAVY = 300;

  function new(sgn_env env);
    super.new("tick_jump_twice_queued", env);
  endfunction

  function jump_trial_t queued_timing(string kind, int unsigned second_jump);
    jump_trial_t trial;
    trial.name = $sformatf("%s, second jump %0d", kind, second_jump);
    trial.kind = kind;
    trial.second_jump = second_jump;
    trial.crowd = 8;
    trial.interval = 0;
    trial.first_cutoff = 20_000;
    trial.second_cutoff = 20_000;
    trial.deadline = 24_000;
    trial.settle = 24_000;
    trial.merge = 1;
    trial.first_listed = 0;
    trial.overruns = (kind == "job_behind") ? 2 : 1;
    return trial;
  endfunction

  // The jumps take long cutoffs, so that the cutoff the second tick drops lies more than JOB_BUDGET
  // from port 1's and no spacing count depends on a cutoff that never comes.
  virtual task drive_jumps(jump_trial_t trial, bit [FRAME_W-1:0] last, bit [FRAME_W-1:0] first_list,
                           bit [FRAME_W-1:0] second_list);
    longint unsigned start;
    if (trial.kind == "job_behind") begin
      // Port 1's cutoff 50 cycles ahead of port 0's for the last list
      start = env.now() + 3_000;
      tick_port1(start, 0, 2_000);
      env.framer[0].next_tick_cycle = start + 1_750;
      wait_list_tick(0, last);
      set_timing(trial.first_cutoff, trial.deadline);
      env.framer[0].next_frame = first_list - 1'b1;
      env.framer[0].next_tick_cycle = start + 2_150;
      wait_ticks(0, 1);
      second_tick(trial, start + 2_350, second_list);
    end else begin
      // Port 1's catch-up walk holds the calendar when the first jump comes
      wait_list_tick(0, last);
      set_timing(trial.first_cutoff, trial.deadline);
      start = env.framer[0].next_tick_cycle - 300;
      tick_port1(start, WHEEL_SLOTS + $urandom_range(WHEEL_SLOTS - 1, 1), 9_000);
      env.framer[0].next_frame = first_list - 1'b1;
      wait_ticks(0, 1);
      second_tick(trial, start + 900, second_list);
    end
  endtask

  virtual task run();
    sgn_alloc_spec heavy[$];
    jump_trial_t trials[$];

    // Port 1 provisioned, then held until a trial ticks it
    start_both_ports(2_000, 4_000);
    for (int unsigned i = 0; i < HEAVY; i++)
      heavy.push_back(sgn_alloc_spec::fixed(1, i, i, $urandom_range(NUM_PROFILES - 1), $urandom_range(200, 16), 1, 1,
                                            0));
    provision(1, heavy);
    wait_ticks(1, 2);
    env.framer[1].next_tick_cycle = env.framer[1].last_tick_cycle + HELD_PERIOD;
    start_reporters();

    trials.push_back(queued_timing("job_behind", WHEEL_SLOTS));
    trials.push_back(queued_timing("job_behind", WHEEL_SLOTS + $urandom_range(WHEEL_SLOTS - 1, 1)));
    trials.push_back(queued_timing("first_behind", WHEEL_SLOTS));
    trials.push_back(queued_timing("first_behind", 2 * WHEEL_SLOTS));
    trials.push_back(queued_timing("first_behind", $urandom_range(60, 2)));
    trials.shuffle();
    foreach (trials[i]) run_trial(trials[i]);
    finish_test();
  endtask
endclass

// TICK_JUMP_TWICE_BEHIND
// Port 1's catch-up walk holds the calendar when port 0 jumps past the wheel to list L1, so L1's
// catch-up walk, commit and walk wait, and L1's cutoff queues its job behind them. Port 0 then jumps
// again to L2, with a jump past the wheel on odd seeds and of exactly WHEEL_SLOTS on even ones. The
// job of L1 must see the commit of L1 and not that of L2, and the Alloc-ID activated for L1 must be
// served again within its SImax once the lists resume.
class sgn_test_tick_jump_twice_behind extends sgn_jump_twice_test;
  function new(sgn_env env);
    super.new("tick_jump_twice_behind", env);
  endfunction

  virtual task run();
    sgn_alloc_spec added[2];
    bit [FRAME_W-1:0] lists[2];
    bit [FRAME_W-1:0] last;
    longint unsigned start;
    int unsigned second_jump;

    start_both_ports(9_000);
    wait_port1_list();
    wait_list_tick(0, env.model.list_frame[0] + 1'b1);
    last = env.model.list_frame[0];
    second_jump = (env.seed % 2 == 1) ? WHEEL_SLOTS + $urandom_range(WHEEL_SLOTS - 1, 1) : WHEEL_SLOTS;
    lists[0] = last + FRAME_W'(WHEEL_SLOTS + $urandom_range(WHEEL_SLOTS - 1, 1));
    lists[1] = lists[0] + FRAME_W'(second_jump);
    foreach (added[i]) begin
      added[i] = next_fixed(100 + i, 8);
      stage_at(COMMIT_ACTIVATE, added[i], lists[i]);
    end

    // Jumps behind port 1's catch-up walk, the last list's job sealed
    start = env.framer[0].last_tick_cycle + 1_500;
    tick_port1(start, WHEEL_SLOTS + 500, 9_000);
    env.framer[0].next_frame = lists[0] - 1'b1;
    env.framer[0].next_tick_cycle = start + 100;
    wait_ticks(0, 1);
    env.framer[0].next_frame = lists[1] - 1'b1;
    env.framer[0].next_tick_cycle = start + 700;
    wait_ticks(0, 1);
    env.framer[0].next_tick_cycle = env.framer[0].last_tick_cycle + 20_000;
    $display("INFO: port 1 jumps at cycle %0d, port 0 ticks lists %0d and %0d at cycles %0d and %0d", start, lists[0],
             lists[1], start + 100, start + 700);
    wait_seen(lists[1] + 5'd20);

    // The second tick finds L1's job queued, and L2's cutoff finds it not sealed
    overruns = 1;
    expected_skips.push_back(lists[1]);
    expect_grant(0, lists[0], added[0], 100, "activated for the first list");
    expect_grant(0, lists[0], added[1], -1, "activated for the second list");
    expect_grant(0, lists[1] + 1'b1, added[0], 100, "activated for the first list, due after the second jump");
    expect_grant(0, lists[1] + 1'b1, added[1], 101, "activated for the second list");
    for (int unsigned step = 2; step <= 20; step++)
      foreach (added[i])
        expect_grant(0, lists[1] + FRAME_W'(step), added[i], (step % 8 == 1) ? 100 + i : -1, "interval after the jumps");
    summary.push_back($sformatf("jumps of %0d and %0d behind port 1", FRAME_W'(lists[0] - last), second_jump));
    finish_test();
  endtask
endclass

// TICK_WALK_WAIT
// Port 0's job of list L0 is queued while its walk waits, and the next tick takes port 0 to list L1,
// whose commit activates one Alloc-ID. On odd seeds port 1's catch-up walk holds the calendar and the
// next tick follows L0's by one frame, by WHEEL_SLOTS and by WHEEL_SLOTS + 1 in turn. On even seeds
// port 0 alone jumps past the wheel, and a second tick 150 cycles later makes L0 the list whose job waits
// behind that catch-up walk. The job of L0 must not grant the Alloc-ID activated for L1.
class sgn_test_tick_walk_wait extends sgn_jump_twice_test;
  function new(sgn_env env);
    super.new("tick_walk_wait", env);
  endfunction

  // Port 1 jumps at start, port 0 ticks L0 at start + 100 and the next list at start + 700.
  task behind_port1(int unsigned jump);
    sgn_alloc_spec added;
    bit [FRAME_W-1:0] last;
    bit [FRAME_W-1:0] next_list;
    longint unsigned start;
    last = env.model.list_frame[0] + 2'd2;
    next_list = last + FRAME_W'(jump);
    added = next_fixed(100, 8);
    stage_at(COMMIT_ACTIVATE, added, next_list);
    wait_list_tick(0, last - 1'b1);
    start = env.now() + 3_000;
    tick_port1(start, WHEEL_SLOTS + 500, 9_000);
    env.framer[0].next_tick_cycle = start + 100;
    wait_list_tick(0, last);
    env.framer[0].next_frame = next_list - 1'b1;
    env.framer[0].next_tick_cycle = start + 700;
    wait_ticks(0, 1);
    env.framer[0].next_tick_cycle = start + 12_000;
    $display("INFO: port 1 jumps at cycle %0d, port 0 ticks lists %0d and %0d at cycles %0d and %0d", start, last,
             next_list, start + 100, start + 700);
    overruns++;
    expected_skips.push_back(next_list);
    wait_seen(next_list + 3'd4);
    expect_grant(0, last, added, -1, "activated for the next list");
    expect_grant(0, next_list + 1'b1, added, 100, "activated for the next list");
    summary.push_back($sformatf("next list %0d frames on behind port 1", jump));
  endtask

  // Port 0 alone: a jump past the wheel, 150 cycles later a short one to L0, whose job waits behind
  // the catch-up walk, and 600 cycles after that a jump to L1.
  task behind_port0(int unsigned jump);
    sgn_alloc_spec added;
    bit [FRAME_W-1:0] lists[3];
    lists[0] = env.model.list_frame[0] + FRAME_W'(WHEEL_SLOTS + 100);
    lists[1] = lists[0] + 3'd5;
    lists[2] = lists[1] + FRAME_W'(jump);
    wait_list_tick(0, env.model.list_frame[0] + 1'b1);
    added = next_fixed(100, 8);
    stage_at(COMMIT_ACTIVATE, added, lists[2]);
    env.framer[0].next_frame = lists[0] - 1'b1;
    wait_ticks(0, 1);
    env.framer[0].next_frame = lists[1] - 1'b1;
    env.framer[0].next_tick_cycle = env.framer[0].last_tick_cycle + 150;
    // Inside the catch-up walk, so no merge
    wait_ticks(0, 1);
    env.framer[0].next_frame = lists[2] - 1'b1;
    env.framer[0].next_tick_cycle = env.framer[0].last_tick_cycle + 600;
    wait_ticks(0, 1);
    env.framer[0].next_tick_cycle = env.framer[0].last_tick_cycle + 20_000;
    $display("INFO: port 0 ticks lists %0d, %0d and %0d, the last at cycle %0d", lists[0], lists[1], lists[2],
             env.framer[0].last_tick_cycle);
    overruns += 2;
    expected_skips.push_back(lists[0]);
    expected_skips.push_back(lists[2]);
    wait_seen(lists[2] + 3'd4);
    expect_grant(0, lists[1], added, -1, "activated for the next list");
    expect_grant(0, lists[2] + 1'b1, added, 100, "activated for the next list");
    summary.push_back($sformatf("next list %0d frames on behind port 0's catch-up walk", jump));
  endtask

  virtual task run();
    start_both_ports(9_000);
    wait_port1_list();
    if (env.seed % 2 == 1) begin
      behind_port1(1);
      behind_port1(WHEEL_SLOTS);
      behind_port1(WHEEL_SLOTS + 1);
    end else begin
      behind_port0(WHEEL_SLOTS);
      behind_port0(WHEEL_SLOTS + 200);
    end
    finish_test();
  endtask
endclass

// DISPATCH
function automatic sgn_test make_jump_test(string name, sgn_env env);
  case (name)
    "tick_jump_twice": begin
      sgn_test_tick_jump_twice chosen = new(env);
      return chosen;
    end
    "tick_jump_twice_merge": begin
      sgn_test_tick_jump_twice_merge chosen = new(env);
      return chosen;
    end
    "tick_jump_twice_queued": begin
      sgn_test_tick_jump_twice_queued chosen = new(env);
      return chosen;
    end
    "tick_jump_twice_behind": begin
      sgn_test_tick_jump_twice_behind chosen = new(env);
      return chosen;
    end
    "tick_walk_wait": begin
      sgn_test_tick_walk_wait chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
