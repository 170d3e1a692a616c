// SHARED STEPS OF THE WRAP TESTS
virtual class sgn_wrap_test extends sgn_cutoff_test;
  localparam int unsigned CUTOFF = 300;
  localparam int unsigned DEADLINE = 4_900;
  localparam int unsigned JUMP_PERIOD = 5_000;  // room for a catch-up walk of the whole wheel
  localparam bit [FRAME_W-1:0] FIRST_TICK = 100;
  localparam int unsigned SURPLUS = 2_000;

  function new(string name, sgn_env env);
    super.new(name, env);
    period = 2_000;
  endfunction

  // Port 0 alone, with the whole capacity as its booking budget
  task setup_port0(int unsigned capacity = MAX_CAPACITY);
    port_cfg_t cfg;
    env.start();
    cfg = plain_cfg(CUTOFF, DEADLINE);
    cfg.capacity = BYTES_W'(capacity);
    cfg.gtd_budget = BYTES_W'(MAX_CAPACITY);
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;
    env.framer[0].ungated = 1;
  endtask

  task start_ticks();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    first = '{default: 0};
    first[0] = FIRST_TICK;
    start_ports(NUM_PORTS'(1), 0, first);
  endtask

  task stage_at(commit_op_e op, sgn_alloc_spec spec, bit [FRAME_W-1:0] target);
    bit accepted;
    env.stage(op, spec.alloc_id(), spec.ctx, 0, accepted, 1, target, 4'hF, op != COMMIT_DEACTIVATE);
    if (!accepted) fail($sformatf("test setup: staging op %0d of alloc 0x%03h for list %0d refused", op,
                                  spec.alloc_id(), target));
  endtask

  // Called just after a tick. The next tick starts the given list, and the one after it comes
  // JUMP_PERIOD later.
  task tick_to(bit [FRAME_W-1:0] list);
    env.framer[0].next_frame = list - 1'b1;
    env.framer[0].period = JUMP_PERIOD;
    wait_ticks(0, 1);
    env.framer[0].period = period;
  endtask

  // Jumps of the given size, each walking the whole wheel
  task jump(int unsigned count, int unsigned size);
    repeat (count) tick_to(env.model.list_frame[0] + FRAME_W'(size));
  endtask

  // A jump of WHEEL_SLOTS to 2 * WHEEL_SLOTS - 1 frames to a list in the given slot
  task jump_to_slot(int unsigned slot);
    bit [FRAME_W-1:0] last;
    last = env.model.list_frame[0];
    tick_to(last + FRAME_W'(WHEEL_SLOTS + (slot + WHEEL_SLOTS - slot_of(last)) % WHEEL_SLOTS));
  endtask

  task wait_seen(bit [FRAME_W-1:0] list);
    wait_list_tick(0, list + 1'b1);
    wait_list(0, list);
  endtask

  function bit has_surplus(bit [FRAME_W-1:0] frame, sgn_alloc_spec spec);
    return granted_in(0, frame, spec.alloc_id()) >= int'(SURPLUS);
  endfunction

  function void expect_surplus(bit [FRAME_W-1:0] frame, sgn_alloc_spec spec, bit wanted, string what);
    if (has_surplus(frame, spec) != wanted)
      fail($sformatf("%s: list %0d alloc 0x%03h expected %0s surplus, seen %0d bytes", what, frame, spec.alloc_id(),
                     wanted ? "its" : "no", granted_in(0, frame, spec.alloc_id())));
  endfunction

  task read_misses(sgn_alloc_spec spec, output int unsigned misses);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    stat_word_t stat;
    env.read_indirect(IND_STATISTICS, spec.alloc_id(), (STAT_W + 31) / 32, value);
    stat = stat_word_t'(value[STAT_W-1:0]);
    misses = stat.misses;
  endtask
endclass

// SIMAX_SKIPPED_WRAP
// The framer stops taking beats from list 115, so lists 115 and 116 fill both buffers and every later
// job is skipped. Five Alloc-IDs are walked due in lists 117 to 122, urgent, fixed and demand-served
// ones among them. Thirty-four tick jumps then walk 34,816 slots. One due Alloc-ID is modified and
// another deactivated while still due, the latter in the commit that activates a new Alloc-ID into
// the slot it was walked from. Once the stream resumes, the first job serves every due event, each
// returns on its own interval, and a later modify and deactivation leave the wheel sound.
class sgn_test_simax_skipped_wrap extends sgn_wrap_test;
  localparam int unsigned JUMPS = 34;

  function new(sgn_env env);
    super.new("simax_skipped_wrap", env);
    cycle_limit = 60 * period + JUMPS * JUMP_PERIOD + 200_000;
  endfunction

  virtual task run();
    sgn_alloc_spec urgent;
    sgn_alloc_spec modified;
    sgn_alloc_spec dropped;
    sgn_alloc_spec joined;
    sgn_alloc_spec demand;
    sgn_alloc_spec waiting;
    bit [FRAME_W-1:0] landed;
    bit [FRAME_W-1:0] resumed;

    setup_port0();
    env.scoreboard.allow_skip[0] = 1;
    urgent = sgn_alloc_spec::fixed(0, 1, 1, 0, 200, 8, 8, 0);
    modified = sgn_alloc_spec::fixed(0, 2, 2, 0, 100, 8, 8, 0);
    dropped = make_spec(0, 3, 3, SVC_ASSURED, 1, 300, 8);
    joined = sgn_alloc_spec::fixed(0, 4, 4, 0, 150, 8, 8, 0);
    demand = make_spec(0, 5, 5, SVC_ASSURED, 1, 300, 8);
    demand.ctx.offset = 6;
    demand.ctx.range = 2;
    waiting = sgn_alloc_spec::fixed(0, 6, 6, 0, 120, 8, 4, 2);
    stage_at(COMMIT_ACTIVATE, urgent, 101);
    stage_at(COMMIT_ACTIVATE, modified, 102);
    stage_at(COMMIT_ACTIVATE, dropped, 103);
    stage_at(COMMIT_ACTIVATE, demand, 104);
    stage_at(COMMIT_ACTIVATE, waiting, 105);
    start_ticks();

    // Stall from list 115
    wait_list_tick(0, 115);
    env.framer[0].stopped = 1;
    wait_list_tick(0, 120);

    // Jumps, the last into slot 117
    jump(JUMPS - 1, WHEEL_SLOTS + 1);
    jump_to_slot(117);
    landed = env.model.list_frame[0];
    modified.ctx.ab_min = 120;
    modified.ctx.si_max = 12;
    modified.ctx.offset = 10;
    stage_at(COMMIT_MODIFY, modified, landed + 1'b1);
    stage_at(COMMIT_ACTIVATE, joined, landed + 2'd2);
    stage_at(COMMIT_DEACTIVATE, dropped, landed + 2'd2);

    // Resume
    resumed = landed + 2'd3;
    wait_list_tick(0, resumed);
    env.framer[0].stopped = 0;
    urgent.ctx.ab_min = 250;
    urgent.ctx.si_max = 6;
    urgent.ctx.offset = 5;
    stage_at(COMMIT_MODIFY, urgent, resumed + 2'd3);
    stage_at(COMMIT_DEACTIVATE, joined, resumed + 3'd6);
    wait_seen(resumed + 5'd21);
    env.finish(ALLOCS_PER_PORT);

    // Before the stall
    expect_grant(0, 16'd109, urgent, 200, "test setup");
    expect_grant(0, 16'd116, demand, 0, "test setup");
    if (env.scoreboard.skipped_frames[0].size() == 0 || env.scoreboard.skipped_frames[0][0] != 117)
      fail($sformatf("test setup: skipped frames %p, the first meant to be 117", env.scoreboard.skipped_frames[0]));

    // First job after the stall
    expect_grant(0, resumed, urgent, 200, "due urgent event");
    expect_grant(0, resumed, modified, 120, "due event modified while due");
    expect_grant(0, resumed, joined, 150, "activation beside the deactivated due event");
    expect_grant(0, resumed, waiting, 120, "due event that could wait");
    expect_grant(0, resumed, demand, 0, "due event of the demand pass");
    expect_grant(0, resumed, dropped, -1, "due event deactivated");

    // Intervals after it
    for (int unsigned step = 1; step <= 21; step++) begin
      bit [FRAME_W-1:0] frame;
      frame = resumed + FRAME_W'(step);
      expect_grant(0, frame, urgent, (step >= 5 && step % 5 == 0) ? 250 : -1, "modified event");
      expect_grant(0, frame, modified, (step % 10 == 0) ? 120 : -1, "interval of the modified event");
      expect_grant(0, frame, waiting, (step % 4 == 0) ? 120 : -1, "interval of the event that could wait");
      expect_grant(0, frame, demand, (step % 6 == 0) ? 0 : -1, "interval of the demand-served event");
      if (step >= 6) expect_grant(0, frame, joined, -1, "deactivated event");
    end
    $display("RESULT: simax_skipped_wrap stalled from list 117 to %0d, %0d skipped, %0d tick errors, %0d misses",
             resumed, env.scoreboard.skipped_frames[0].size(), model_errors(ERR_TICK), model_errors(ERR_MISS));
  endtask

  function int unsigned model_errors(err_cause_e cause);
    return env.model.err_count[0][cause];
  endfunction
endclass

// TICK_JUMP_COMMIT
// Three fixed Alloc-IDs served in list X are linked in that order at X + 8. The tick after list X + 1
// starts list L = X + 8 + WHEEL_SLOTS, so its catch-up walk passes every slot but that of L, and its
// commit deactivates, activates again or modifies the middle one while its event is still linked
// there. The walk of L then serves the others, and the middle one follows its commit. This is done
// three times, once for each operation, and a last jump walks the wheel once more.
class sgn_test_tick_jump_commit extends sgn_wrap_test;
  function new(sgn_env env);
    super.new("tick_jump_commit", env);
    cycle_limit = 60 * period + 4 * JUMP_PERIOD + 200_000;
  endfunction

  task phase(commit_op_e op, int unsigned first_local);
    sgn_alloc_spec group[3];
    sgn_alloc_spec after;
    bit [FRAME_W-1:0] served;
    bit [FRAME_W-1:0] list;
    int unsigned interval;
    string what;

    foreach (group[i]) group[i] = sgn_alloc_spec::fixed(0, first_local + i, first_local + i, 0, 100, 8, 8, 0);
    served = env.model.list_frame[0] + 2'd2;
    foreach (group[i]) stage_at(COMMIT_ACTIVATE, group[i], served);
    wait_list_tick(0, served + 1'b1);

    // The jump and its commit
    list = served + FRAME_W'(8 + WHEEL_SLOTS);
    after = new(0, first_local + 1);
    after.ctx = group[1].ctx;
    case (op)
      COMMIT_ACTIVATE: begin
        after.ctx.ab_min = 180;
        after.ctx.si_max = 6;
        after.ctx.offset = 3;
        interval = 3;
      end
      COMMIT_MODIFY: begin
        after.ctx.ab_min = 160;
        after.ctx.si_max = 6;
        after.ctx.offset = 4;
        interval = 4;
      end
      default: interval = 0;
    endcase
    stage_at(op, after, list);
    tick_to(list);
    foreach (group[i]) stage_at(COMMIT_DEACTIVATE, group[i], list + 4'd10);
    wait_seen(list + 4'd9);

    expect_grant(0, served, group[1], 100, "test setup");
    what = $sformatf("%s at the jump", op.name());
    for (int unsigned step = 0; step <= 9; step++) begin
      bit [FRAME_W-1:0] frame;
      frame = list + FRAME_W'(step);
      expect_grant(0, frame, group[0], (step % 8 == 0) ? 100 : -1, {what, ", first neighbour"});
      expect_grant(0, frame, group[2], (step % 8 == 0) ? 100 : -1, {what, ", last neighbour"});
      expect_grant(0, frame, group[1], (interval != 0 && step % interval == 0) ? int'(after.ctx.ab_min) : -1, what);
    end
  endtask

  virtual task run();
    int unsigned misses;
    setup_port0();
    start_ticks();
    wait_list_tick(0, FIRST_TICK + 1'b1);
    phase(COMMIT_DEACTIVATE, 1);
    phase(COMMIT_ACTIVATE, 4);
    phase(COMMIT_MODIFY, 7);

    // Once more round the wheel
    jump(1, WHEEL_SLOTS + 3);
    wait_seen(env.model.list_frame[0] + 2'd3);
    env.finish(ALLOCS_PER_PORT);

    // Neighbours late at every jump, and the modified event once
    misses = env.model.err_count[0][ERR_MISS];
    if (misses != 7) fail($sformatf("%0d misses counted by the model, 7 worked by hand", misses));
    $display("RESULT: tick_jump_commit %0d lists, %0d tick errors, %0d misses", env.scoreboard.lists[0],
             env.model.err_count[0][ERR_TICK], misses);
  endtask
endclass

// TICK_BEHIND_SIMIN
// A best-effort Alloc-ID with SI_MIN 3 takes surplus in list P, so its SImin event is linked at
// W = P + 3. The tick that would start list W starts list f + j instead, where f = W - 1,024 m is
// the frame at which the catch-up walk reads slot W, so the tick lies about 32,768 frames behind.
// In the last two trials the Alloc-ID is first activated again with another SI_MIN and takes
// surplus in P + 2, which gives the linked event a wanted frame off its slot, 32,767 or 32,769
// frames after f. An event whose wanted frame is still ahead of f is linked again, and any other
// fires. The Alloc-ID is then activated again for the next list and takes surplus, which gives its
// one SImin event a new wanted frame. A jump ahead then walks the whole wheel, which finds the
// event passed wherever it is. Each trial has its own Alloc-ID.
class sgn_test_tick_behind_simin extends sgn_wrap_test;
  localparam int unsigned TRIALS = 8;
  localparam int unsigned TURNS[TRIALS] = '{31, 31, 31, 32, 32, 33, 31, 32};
  localparam int unsigned LEADS[TRIALS] = '{1_015, 1_023, 0, 1_023, 0, 0, 1_000, 1_000};
  localparam int unsigned MOVED_SI_MIN[TRIALS] = '{0, 0, 0, 0, 0, 0, 1_024, 2};  // 0 for no move
  sgn_alloc_spec reported;

  function new(sgn_env env);
    super.new("tick_behind_simin", env);
    cycle_limit = TRIALS * (24 * period + 2 * JUMP_PERIOD) + 200_000;
  endfunction

  task report_every_tick();
    forever begin
      wait_ticks(0, 1);
      if (reported != null)
        inject_at(0, env.framer[0].last_tick_cycle + 100, report_record(reported.alloc_id(), 200_000,
                                                                          env.framer[0].last_frame));
    end
  endtask

  // Surplus in each of the 13 lists from the tick and the 4 from the jump, worked from the Calendar rules
  function void expect_trial(int unsigned trial, bit [FRAME_W-1:0] list, bit [FRAME_W-1:0] ahead,
                             bit [FRAME_W-1:0] behind, sgn_alloc_spec spec);
    string pattern;
    if (TURNS[trial] >= 32) pattern = "1010010010010";
    else if (MOVED_SI_MIN[trial] == 0 && LEADS[trial] == 1_023) pattern = "0010010010010";
    else if (MOVED_SI_MIN[trial] == 0 && LEADS[trial] == 1_015) pattern = "0010000001001";
    else pattern = "0010000000000";
    for (int unsigned step = 0; step < 13; step++)
      expect_surplus(list + FRAME_W'(step), spec, pattern[step] == "1",
                     $sformatf("trial %0d, tick %0d frames behind", trial, behind));
    for (int unsigned step = 0; step < 4; step++)
      expect_surplus(ahead + FRAME_W'(step), spec, step % 3 == 0, $sformatf("trial %0d, jump after it", trial));
  endfunction

  virtual task run();
    sgn_alloc_spec specs[TRIALS];
    bit [FRAME_W-1:0] lists[TRIALS];
    bit [FRAME_W-1:0] jumps[TRIALS];
    bit [FRAME_W-1:0] behind[TRIALS];
    bit [FRAME_W-1:0] start;
    setup_port0();
    start_ticks();
    fork
      report_every_tick();
    join_none
    wait_list_tick(0, FIRST_TICK + 1'b1);

    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      bit [FRAME_W-1:0] surplus_list;
      bit [FRAME_W-1:0] wanted;
      specs[trial] = contender(0, trial + 1, trial + 3, 0, SVC_BEST_EFFORT, 1, 64, 8, SURPLUS, 10, 3);

      // Activation and surplus in P
      start = env.model.list_frame[0] + 2'd2;
      if (trial > 0) stage_at(COMMIT_DEACTIVATE, specs[trial-1], start);
      stage_at(COMMIT_ACTIVATE, specs[trial], start);
      wait_list_tick(0, start);
      reported = specs[trial];
      surplus_list = start + 1'b1;
      wait_list_tick(0, surplus_list);
      wanted = surplus_list + FRAME_W'(specs[trial].ctx.si_min);

      // New wanted frame off the slot
      if (MOVED_SI_MIN[trial] != 0) begin
        sgn_alloc_spec moved;
        moved = new(0, trial + 1);
        moved.ctx = specs[trial].ctx;
        moved.ctx.si_min = SI_W'(MOVED_SI_MIN[trial]);
        stage_at(COMMIT_ACTIVATE, moved, surplus_list + 1'b1);
        wait_list_tick(0, surplus_list + 2'd2);
      end

      // The tick behind, then the activation for the next list
      lists[trial] = wanted - FRAME_W'(WHEEL_SLOTS * TURNS[trial]) + FRAME_W'(LEADS[trial]);
      behind[trial] = env.model.list_frame[0] - lists[trial];
      tick_to(lists[trial]);
      stage_at(COMMIT_ACTIVATE, specs[trial], lists[trial] + 1'b1);
      wait_seen(lists[trial] + 4'd12);
      expect_surplus(surplus_list, specs[trial], 1, "test setup");
      if (MOVED_SI_MIN[trial] != 0) expect_surplus(surplus_list + 2'd2, specs[trial], 1, "test setup");

      // Round the wheel
      jumps[trial] = env.model.list_frame[0] + FRAME_W'(WHEEL_SLOTS + 2);
      tick_to(jumps[trial]);
      wait_seen(jumps[trial] + 2'd3);
    end
    reported = null;
    env.finish(ALLOCS_PER_PORT);

    for (int unsigned trial = 0; trial < TRIALS; trial++)
      expect_trial(trial, lists[trial], jumps[trial], behind[trial], specs[trial]);
    $display("RESULT: tick_behind_simin %0d trials, %0d lists, %0d surplus grants", TRIALS, env.scoreboard.lists[0],
             env.scoreboard.surplus_grants[0]);
  endtask
endclass

// MODIFY_CARRIED_WRAP
// A fixed Alloc-ID asks for 2,000 bytes of a CAPACITY of 1,000, so every job carries its SImax event.
// Thirty-four jumps of WHEEL_SLOTS frames carry it in one job each, so its last service lies more
// than 32,768 frames back. A modify then lowers AB_MIN and sets OFFSET to the distance from that
// service to its list modulo WHEEL_SLOTS, so the event moves to the slot of that list under either
// order of the two frames, and it must be served there and every OFFSET frames after.
class sgn_test_modify_carried_wrap extends sgn_wrap_test;
  localparam int unsigned JUMPS = 34;
  localparam int unsigned CAPACITY = 1_000;
  localparam int unsigned NEW_OFFSET = 6;

  function new(sgn_env env);
    super.new("modify_carried_wrap", env);
    cycle_limit = 40 * period + JUMPS * JUMP_PERIOD + 200_000;
  endfunction

  virtual task run();
    sgn_alloc_spec carried;
    sgn_alloc_spec steady;
    bit [FRAME_W-1:0] last_service;
    bit [FRAME_W-1:0] modified;
    int unsigned misses;

    setup_port0(CAPACITY);
    carried = sgn_alloc_spec::fixed(0, 1, 1, 0, 2 * CAPACITY, 8, 4, 0);
    steady = sgn_alloc_spec::fixed(0, 2, 2, 0, 100, 4, 4, 0);
    stage_at(COMMIT_ACTIVATE, carried, FIRST_TICK + 1'b1);
    stage_at(COMMIT_ACTIVATE, steady, FIRST_TICK + 1'b1);
    start_ticks();
    last_service = FIRST_TICK + 1'b1 - FRAME_W'(carried.ctx.offset);

    // Carried through the jumps, the last landing NEW_OFFSET - 2 slots after the last service
    wait_list_tick(0, FIRST_TICK + 3'd6);
    jump(JUMPS - 1, WHEEL_SLOTS);
    jump_to_slot(slot_of(last_service + FRAME_W'(NEW_OFFSET - 2)));
    modified = env.model.list_frame[0] + 2'd2;
    carried.ctx.ab_min = BYTES_W'(CAPACITY / 2);
    carried.ctx.offset = SI_W'(NEW_OFFSET);
    carried.ctx.si_max = SI_W'(NEW_OFFSET + 4);
    stage_at(COMMIT_MODIFY, carried, modified);
    wait_seen(modified + 4'd13);
    read_misses(carried, misses);
    env.finish(ALLOCS_PER_PORT);

    if (FRAME_W'(modified - last_service) < 2 ** (FRAME_W - 1))
      fail($sformatf("test setup: list %0d is only %0d frames after the last service", modified,
                     FRAME_W'(modified - last_service)));
    for (bit [FRAME_W-1:0] frame = FIRST_TICK + 1'b1; frame < FIRST_TICK + 3'd7; frame++)
      expect_grant(0, frame, carried, -1, "test setup, refused");
    for (int unsigned step = 0; step <= 13; step++)
      expect_grant(0, modified + FRAME_W'(step), carried, (step % NEW_OFFSET == 0) ? int'(CAPACITY / 2) : -1,
                   "modified carried event");
    if (misses != 1) fail($sformatf("carried Alloc-ID: %0d misses read, one worked by hand", misses));
    $display("RESULT: modify_carried_wrap served in list %0d, %0d frames after its last service, %0d carries",
             modified, FRAME_W'(modified - last_service), env.model.carries[0]);
  endtask
endclass

// DISPATCH
function automatic sgn_test make_wrap_test(string name, sgn_env env);
  case (name)
    "simax_skipped_wrap": begin
      sgn_test_simax_skipped_wrap chosen = new(env);
      return chosen;
    end
    "tick_jump_commit": begin
      sgn_test_tick_jump_commit chosen = new(env);
      return chosen;
    end
    "tick_behind_simin": begin
      sgn_test_tick_behind_simin chosen = new(env);
      return chosen;
    end
    "modify_carried_wrap": begin
      sgn_test_modify_carried_wrap chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
