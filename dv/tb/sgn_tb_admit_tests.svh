// ADMISSION RULE
// Guaranteed load admitted so that no placement goes over budget. Each Alloc-ID costs its booking amount k
// over OFFSET, and the sum stays at or below LOAD_PERCENT of GTD_BUDGET, which is the capacity left by the
// quiet windows. Every Alloc-ID keeps a window of LEAST_RANGE + 1 frames or more, and no k exceeds
// GTD_BUDGET / LARGEST_SHARE.
class sgn_admission;
  localparam int unsigned LOAD_PERCENT = 90;
  localparam int unsigned LEAST_RANGE = 2;
  localparam int unsigned LEAST_SI_MAX = LEAST_RANGE + 1;
  localparam int unsigned LARGEST_SHARE = 16;

  static function int unsigned budget(port_cfg_t cfg);
    return int'(cfg.capacity) - int'(cfg.sn_window_size) - int'(cfg.ranging_window_size);
  endfunction

  static function real limit(port_cfg_t cfg);
    return real'(LOAD_PERCENT) / 100.0 * real'(budget(cfg));
  endfunction

  static function real cost(context_t ctx, port_cfg_t cfg);
    return real'(booking_amount(ctx, cfg)) / real'(ctx.offset);
  endfunction

  // Largest ABmin whose k stays within the share of the budget
  static function int unsigned largest_ab_min(context_t ctx, port_cfg_t cfg);
    int largest;
    largest = int'(budget(cfg) / LARGEST_SHARE) - int'(cfg.overhead[ctx.profile]) -
        (ctx.reporting ? int'(cfg.report_bytes) : 0);
    largest -= largest % (1 << cfg.granule_log);
    return (largest < 1) ? 1 : largest;
  endfunction

  // Largest ABmin whose k over OFFSET fits the room, 0 when none does.
  static function int unsigned fitting_ab_min(context_t ctx, port_cfg_t cfg, real room);
    int fit;
    fit = int'($floor(room * real'(ctx.offset))) - int'(cfg.overhead[ctx.profile]) -
        (ctx.reporting ? int'(cfg.report_bytes) : 0);
    fit -= fit % (1 << cfg.granule_log);
    if (fit > int'(largest_ab_min(ctx, cfg))) fit = largest_ab_min(ctx, cfg);
    return (fit < int'(round_up_granule(cfg.min_grant, cfg.granule_log))) ? 0 : fit;
  endfunction

  static function bit timing_ok(context_t ctx);
    return ctx.si_max >= SI_W'(LEAST_SI_MAX) && ctx.range >= RANGE_W'(LEAST_RANGE);
  endfunction

  // OFFSET and RANGE for the SImax, with the window the rule asks for. A shorter SImax has no room for
  // that window, so it is raised.
  static function void draw_timing(sgn_alloc_spec spec, int unsigned si_max);
    int unsigned widest;
    int unsigned range;
    if (si_max < LEAST_SI_MAX) si_max = LEAST_SI_MAX;
    widest = (si_max - 1 < 7) ? si_max - 1 : 7;
    range = $urandom_range(widest, LEAST_RANGE);
    spec.ctx.si_max = SI_W'(si_max);
    spec.ctx.range  = RANGE_W'(range);
    spec.ctx.offset = SI_W'($urandom_range(si_max - range, 1));
  endfunction

  // Brings a drawn plan within the rule: timing first, keeping OFFSET where the window allows, then the
  // largest k, then ABmin of the costliest Alloc-IDs until the load fits. Returns the load.
  static function real conform(ref sgn_alloc_spec allocs[$], input port_cfg_t cfg);
    real load;
    foreach (allocs[i]) begin
      context_t ctx;
      ctx = allocs[i].ctx;
      if (!timing_ok(ctx)) begin
        int unsigned si_max;
        int unsigned range;
        si_max = (ctx.si_max < SI_W'(LEAST_SI_MAX)) ? LEAST_SI_MAX : int'(ctx.si_max);
        range = (ctx.range < RANGE_W'(LEAST_RANGE)) ? LEAST_RANGE : int'(ctx.range);
        ctx.si_max = SI_W'(si_max);
        ctx.range = RANGE_W'(range);
        if (int'(ctx.offset) + range > si_max) ctx.offset = SI_W'(si_max - range);
      end
      if (ctx.ab_min > largest_ab_min(ctx, cfg)) ctx.ab_min = BYTES_W'(largest_ab_min(ctx, cfg));
      allocs[i].ctx = ctx;
    end

    forever begin
      int costliest;
      real highest;
      load = 0.0;
      costliest = -1;
      highest = 0.0;
      foreach (allocs[i]) begin
        load += cost(allocs[i].ctx, cfg);
        if (allocs[i].ctx.ab_min > 1 && cost(allocs[i].ctx, cfg) > highest) begin
          highest = cost(allocs[i].ctx, cfg);
          costliest = i;
        end
      end
      if (load <= limit(cfg) || costliest < 0) break;
      allocs[costliest].ctx.ab_min = BYTES_W'(allocs[costliest].ctx.ab_min / 2);
      if (allocs[costliest].ctx.ab_min == 0) allocs[costliest].ctx.ab_min = 1;
    end
    return load;
  endfunction

  // A modify under the rule keeps SI_MAX and OFFSET, because a moved event has one candidate, and here
  // it keeps k as well, so that the guarantee tests do not depend on the re-booking that modify_rebook
  // checks. RANGE moves within the window and the ONU sometimes changes.
  static function void draw_modify(sgn_alloc_spec spec, int unsigned onu_choices[$]);
    int unsigned widest;
    widest = int'(spec.ctx.si_max) - int'(spec.ctx.offset);
    if (widest > 7) widest = 7;
    spec.ctx.range = RANGE_W'($urandom_range(widest, LEAST_RANGE));
    if (onu_choices.size() > 0 && $urandom_range(1) == 0)
      spec.ctx.onu_id = ONU_W'(onu_choices[$urandom_range(onu_choices.size() - 1)]);
  endfunction
endclass

// GAPS ACROSS AN ACTIVATION IN PLACE
// An activation of an active Alloc-ID starts a new instance, and the SImax window check starts again
// with it. The gap from the old instance's last grant to the new one's first is measured from the kept
// lists and reported, not checked.
class sgn_restart_gaps;
  typedef struct {
    int unsigned local_index;
    bit [FRAME_W-1:0] target;
    int unsigned longer_si_max;  // of the old and the new instance
  } restart_t;

  restart_t restarts[$];

  function void note(int unsigned local_index, bit [FRAME_W-1:0] target, int unsigned old_si_max,
                     int unsigned new_si_max);
    restarts.push_back('{local_index: local_index, target: target,
                         longer_si_max: (old_si_max > new_si_max) ? old_si_max : new_si_max});
  endfunction

  static function bit granted(sgn_grant_list list, bit [ALLOC_W-1:0] alloc_id);
    foreach (list.records[r]) if (list.records[r].kind == REC_DATA && list.records[r].alloc_id == alloc_id) return 1;
    return 0;
  endfunction

  // Frames from the list to the nearest kept list that grants the Alloc-ID, looking back or ahead, or -1
  static function int distance(sgn_scoreboard scoreboard, int unsigned port, bit [ALLOC_W-1:0] alloc_id,
                               bit [FRAME_W-1:0] frame, bit ahead);
    for (int d = ahead ? 0 : 1; d <= WHEEL_SLOTS; d++) begin
      bit [FRAME_W-1:0] seen;
      seen = ahead ? frame + FRAME_W'(d) : frame - FRAME_W'(d);
      if (!scoreboard.history[port].exists(seen)) return -1;
      if (granted(scoreboard.history[port][seen], alloc_id)) return d;
    end
    return -1;
  endfunction

  // The tightest gap is the one closest to, or furthest past, the larger SI_MAX of its two instances.
  function void report(sgn_scoreboard scoreboard, int unsigned port);
    int unsigned measured;
    int unsigned beyond;
    int tightest_margin;
    int tightest_gap;
    int tightest_si_max;
    measured = 0;
    beyond = 0;
    tightest_margin = WHEEL_SLOTS + 1;
    tightest_gap = 0;
    tightest_si_max = 0;
    foreach (restarts[i]) begin
      bit [ALLOC_W-1:0] alloc_id;
      int to_last;
      int to_first;
      int margin;
      alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(restarts[i].local_index));
      to_last = distance(scoreboard, port, alloc_id, restarts[i].target, 0);
      to_first = distance(scoreboard, port, alloc_id, restarts[i].target, 1);
      if (to_last < 0 || to_first < 0) continue;
      measured++;
      margin = int'(restarts[i].longer_si_max) - (to_last + to_first);
      if (margin < 0) beyond++;
      if (margin < tightest_margin) begin
        tightest_margin = margin;
        tightest_gap = to_last + to_first;
        tightest_si_max = restarts[i].longer_si_max;
      end
    end
    $display("INFO: port %0d activations in place %0d, %0d measured, %0d with a gap beyond both SI_MAX values, tightest gap %0d frames against SI_MAX %0d",
             port, restarts.size(), measured, beyond, tightest_gap, tightest_si_max);
  endfunction
endclass

// REBOOKING TESTS
// Commits staged for named lists on one port, and the ERR_BUDGET count read late in a list frame.
virtual class sgn_rebook_test extends sgn_fixed_test;
  int unsigned port;

  function new(string name, sgn_env env, int unsigned port);
    super.new(name, env);
    this.port = port;
    period = 12_000;
    cycle_limit = 40 * longint'(period) + 2_000_000;
  endfunction

  task stage_at(commit_op_e op, sgn_alloc_spec spec, bit [FRAME_W-1:0] target);
    bit accepted;
    env.stage(op, spec.alloc_id(), spec.ctx, 0, accepted, 1, target);
    if (!accepted) fail($sformatf("alloc 0x%03h: %s for list %0d refused", spec.alloc_id(), op.name(), target));
  endtask

  task read_budget_count(output int unsigned count);
    bit [AXI_DATA_W-1:0] data;
    env.read_reg(port_reg(port, PREG_ERR_COUNT0 + 8'(4 * ERR_BUDGET)), data);
    count = data[ERR_COUNT_W-1:0];
  endtask

  // Late in the frame of the list, once its commit, walk and job are done
  task wait_list_frame(bit [FRAME_W-1:0] frame);
    while (env.model.list_frame[port] != frame) wait_ticks(port, 1);
    env.wait_until(env.framer[port].last_tick_cycle + period - 2_000);
  endtask

  task expect_budget_status(int unsigned expected, string when);
    bit [AXI_DATA_W-1:0] status;
    env.read_reg(port_reg(port, PREG_ERR_STATUS), status);
    if (status[ERR_BUDGET] != (expected != 0))
      fail($sformatf("%s: ERR_STATUS bit %0d is %0b", when, ERR_BUDGET, status[ERR_BUDGET]));
  endtask

  // Over-budget placements of one kind by one Alloc-ID, as the model logged them
  function int unsigned logged(int unsigned local_index, placement_e kind);
    int unsigned count;
    count = 0;
    foreach (env.model.budget_log[port][i])
      if (env.model.budget_log[port][i].local_index == local_index && env.model.budget_log[port][i].kind == kind)
        count++;
    return count;
  endfunction
endclass

// MODIFY_REBOOK
// Four RANGE 0 fixed Alloc-IDs of k 2,250 fill slot S to 9,000 of a GTD_BUDGET of 10,000 (CAPACITY 20,000,
// no overheads). A modify raises the fourth to 2,750, which re-books S at 9,500, so a later activation of
// k 800 with window S to S + 1 finds S full and goes to S + 1. From S the four go to S + 8, where a second
// modify raises the same Alloc-ID to 3,500 and books the slot at 10,250, which flags ERR_BUDGET once, and a
// third lowers it to 2,250, which leaves 9,000 and room for an activation of k 1,000 with RANGE 0.
class sgn_test_modify_rebook extends sgn_rebook_test;
  localparam int unsigned BUDGET = 10_000;
  localparam int unsigned SPAN = 8;

  sgn_alloc_spec base[$];
  sgn_alloc_spec raised;
  sgn_alloc_spec window;
  sgn_alloc_spec filler;

  function new(sgn_env env);
    super.new("modify_rebook", env, 2);
  endfunction

  task expect_budget_count(int unsigned expected, string when);
    int unsigned count;
    read_budget_count(count);
    if (count != expected) fail($sformatf("%s: ERR_BUDGET count %0d, expected %0d", when, count, expected));
    if (env.model.err_count[port][ERR_BUDGET] != expected)
      fail($sformatf("%s: model counts %0d over-budget placements, expected %0d", when,
                     env.model.err_count[port][ERR_BUDGET], expected));
    expect_budget_status(expected, when);
  endtask

  virtual task run();
    port_cfg_t cfg;
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] heavy;
    bit [FRAME_W-1:0] start;

    env.start();
    cfg = plain_cfg();
    cfg.capacity = BYTES_W'(2 * BUDGET);
    cfg.gtd_budget = BYTES_W'(BUDGET);
    env.write_port_cfg(port, cfg, 1);
    env.scoreboard.keep_history = 1;
    env.scoreboard.miss_target_zero[port] = 1;

    for (int unsigned i = 0; i < 4; i++) base.push_back(sgn_alloc_spec::fixed(port, i, i, 0, 2_250, SPAN, SPAN, 0));
    raised = sgn_alloc_spec::fixed(port, 3, 3, 0, 2_250, SPAN, SPAN, 0);
    window = sgn_alloc_spec::fixed(port, 8, 8, 0, 800, 2 * SPAN, SPAN, 1);
    filler = sgn_alloc_spec::fixed(port, 9, 9, 0, 1_000, SPAN, SPAN, 0);

    first = '{default: 0};
    first[port] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1) << port, 0, first);
    wait_ticks(port, 2);

    // The four fire at once in list S - 8 and are placed in S
    start = env.model.list_frame[port] + FRAME_W'(3);
    heavy = start + FRAME_W'(SPAN);
    foreach (base[i]) stage_at(COMMIT_ACTIVATE, base[i], start);
    raised.ctx.ab_min = 2_750;
    stage_at(COMMIT_MODIFY, raised, heavy - FRAME_W'(4));
    stage_at(COMMIT_ACTIVATE, window, heavy);

    // Second round in S + 8
    raised.ctx.ab_min = 3_500;
    stage_at(COMMIT_MODIFY, raised, heavy + FRAME_W'(4));
    raised.ctx.ab_min = 2_250;
    stage_at(COMMIT_MODIFY, raised, heavy + FRAME_W'(6));
    stage_at(COMMIT_ACTIVATE, filler, heavy + FRAME_W'(SPAN));

    wait_list_frame(heavy + FRAME_W'(3));
    expect_budget_count(0, "before the raise to 3,500");
    wait_list_frame(heavy + FRAME_W'(4));
    expect_budget_count(1, "after the raise to 3,500");
    wait_list_frame(heavy + FRAME_W'(SPAN + 2));
    expect_budget_count(1, "at the end");
    env.finish(16);

    // Hand-worked lists
    expect_grant(port, heavy, base[3], 2_750, "raised Alloc-ID in S");
    expect_grant(port, heavy, window, -1, "window Alloc-ID in S, re-booked full");
    expect_grant(port, heavy + 1'b1, window, 800, "window Alloc-ID in S + 1");
    expect_grant(port, heavy + FRAME_W'(SPAN), base[3], 2_250, "lowered Alloc-ID in S + 8");
    expect_grant(port, heavy + FRAME_W'(SPAN), filler, 1_000, "filler in S + 8");
    if (env.model.err_count[port][ERR_MISS] != 0)
      fail($sformatf("%0d SImax misses", env.model.err_count[port][ERR_MISS]));
    $display("RESULT: modify_rebook S = %0d, over-budget placements %0d, SImax misses %0d, lists %0d", heavy,
             env.model.err_count[port][ERR_BUDGET], env.model.err_count[port][ERR_MISS], env.scoreboard.lists[port]);
  endtask
endclass

// MODIFY_FULL_SLOT
// Slots S + 6 and S + 7 are each booked exactly to a GTD_BUDGET of 10,000 (CAPACITY 20,000, no overheads)
// by four fixed Alloc-IDs of k 2,500 with OFFSET 6 and RANGE 2. For list S + 3 a modify raises the fourth
// of the first group to 2,600 and must re-book S + 6 in place, although S + 7 and S + 8 of its window are
// free, and a modify of the third that only narrows RANGE must book nothing. In the same commit a mover of
// k 1,000 with RANGE 3, linked in S + 4, takes OFFSET 5 and must go to exactly S + 7, its one candidate,
// although S + 8 to S + 10 are free. Every count, status bit and list is compared with the model, and the
// model must log both placements as over budget.
class sgn_test_modify_full_slot extends sgn_rebook_test;
  localparam int unsigned BUDGET = 10_000;
  localparam int unsigned GROUP = 4;
  localparam int unsigned MOVER = 2 * GROUP;

  sgn_alloc_spec first_group[$];
  sgn_alloc_spec second_group[$];
  sgn_alloc_spec raised;
  sgn_alloc_spec narrowed;
  sgn_alloc_spec mover;

  function new(sgn_env env);
    super.new("modify_full_slot", env, 5);
  endfunction

  task expect_model_count(string when);
    int unsigned count;
    read_budget_count(count);
    if (count != env.model.err_count[port][ERR_BUDGET])
      fail($sformatf("%s: ERR_BUDGET count %0d, model %0d", when, count, env.model.err_count[port][ERR_BUDGET]));
    expect_budget_status(env.model.err_count[port][ERR_BUDGET], when);
  endtask

  function bit [FRAME_W-1:0] frame_of_slot(bit [FRAME_W-1:0] from, int unsigned slot);
    bit [FRAME_W-1:0] frame;
    frame = from;
    while (slot_of(frame) != slot) frame++;
    return frame;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] start;
    bit [FRAME_W-1:0] change;
    bit [FRAME_W-1:0] raised_frame;
    bit [FRAME_W-1:0] mover_frame;
    int unsigned mover_size;
    int unsigned raised_size;

    env.start();
    cfg = plain_cfg();
    cfg.capacity = BYTES_W'(2 * BUDGET);
    cfg.gtd_budget = BYTES_W'(BUDGET);
    env.write_port_cfg(port, cfg, 1);
    env.scoreboard.keep_history = 1;
    env.scoreboard.miss_target_zero[port] = 1;

    for (int unsigned i = 0; i < GROUP; i++) begin
      first_group.push_back(sgn_alloc_spec::fixed(port, i, i, 0, 2_500, 8, 6, 2));
      second_group.push_back(sgn_alloc_spec::fixed(port, GROUP + i, GROUP + i, 0, 2_500, 8, 6, 2));
    end
    mover = sgn_alloc_spec::fixed(port, MOVER, MOVER, 0, 1_000, 8, 2, 3);
    raised = sgn_alloc_spec::fixed(port, GROUP - 1, GROUP - 1, 0, 2_600, 8, 6, 2);
    narrowed = sgn_alloc_spec::fixed(port, GROUP - 2, GROUP - 2, 0, 2_500, 8, 6, 1);

    first = '{default: 0};
    first[port] = FRAME_W'($urandom);
    start_ports(NUM_PORTS'(1) << port, 0, first);
    wait_ticks(port, 2);

    // Groups fill S and S + 1, then S + 6 and S + 7. The mover goes from S + 2 to S + 4.
    start = env.model.list_frame[port] + FRAME_W'(3);
    change = start + FRAME_W'(3);
    foreach (first_group[i]) stage_at(COMMIT_ACTIVATE, first_group[i], start);
    foreach (second_group[i]) stage_at(COMMIT_ACTIVATE, second_group[i], start + 1'b1);
    stage_at(COMMIT_ACTIVATE, mover, start + FRAME_W'(2));
    stage_at(COMMIT_MODIFY, raised, change);
    stage_at(COMMIT_MODIFY, narrowed, change);
    mover.ctx.offset = 5;
    stage_at(COMMIT_MODIFY, mover, change);

    wait_list_frame(change - 1'b1);
    expect_model_count("before the modifies");
    if (env.model.booked[port][slot_of(start + FRAME_W'(6))] != BUDGET ||
        env.model.booked[port][slot_of(start + FRAME_W'(7))] != BUDGET)
      fail($sformatf("slots S + 6 and S + 7 booked %0d and %0d, not the budget",
                     env.model.booked[port][slot_of(start + FRAME_W'(6))],
                     env.model.booked[port][slot_of(start + FRAME_W'(7))]));

    wait_list_frame(change);
    expect_model_count("after the modifies");
    if (logged(GROUP - 1, PLACE_REBOOK) != 1) fail("the raise was not logged as an over-budget re-booking");
    if (logged(GROUP - 2, PLACE_REBOOK) != 0) fail("the narrowed RANGE was logged as an over-budget re-booking");
    if (logged(MOVER, PLACE_MOVE) != 1) fail("the move was not logged as an over-budget placement");
    raised_frame = frame_of_slot(change, env.model.node[port][GROUP - 1].slot);
    mover_frame = frame_of_slot(change, env.model.node[port][MOVER].slot);
    raised_size = fixed_request_bytes(env.model.ctx[port][GROUP - 1], cfg);
    mover_size = fixed_request_bytes(env.model.ctx[port][MOVER], cfg);

    wait_list_frame(start + FRAME_W'(15));
    expect_model_count("two rounds later");
    env.finish(16);

    // Services at the frames the model linked
    expect_grant(port, raised_frame, raised, int'(raised_size), "raised Alloc-ID, re-booked in place");
    expect_grant(port, mover_frame, mover, int'(mover_size), "moved Alloc-ID at its one candidate");
    $display("RESULT: modify_full_slot S = %0d, raised served in S + %0d, mover in S + %0d, over-budget placements %0d, SImax misses %0d, lists %0d",
             start, FRAME_W'(raised_frame - start), FRAME_W'(mover_frame - start), env.model.err_count[port][ERR_BUDGET],
             env.model.err_count[port][ERR_MISS], env.scoreboard.lists[port]);
  endtask
endclass

// DISPATCH
function automatic sgn_test make_admit_test(string name, sgn_env env);
  case (name)
    "modify_rebook": begin
      sgn_test_modify_rebook chosen = new(env);
      return chosen;
    end
    "modify_full_slot": begin
      sgn_test_modify_full_slot chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
