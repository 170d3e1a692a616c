// SHARED STEPS OF THE CHECKER CASE TESTS
virtual class sgn_checker_case_test extends sgn_ingest_test;
  bit reporting_on;

  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  // Port 0 alone with the whole capacity as its booking budget, ticks numbered from first_frame.
  task start_port0(int unsigned cutoff, int unsigned deadline, bit [FRAME_W-1:0] first_frame);
    port_cfg_t cfg;
    bit [FRAME_W-1:0] first[NUM_PORTS];
    env.start();
    cfg = plain_cfg(cutoff, deadline);
    cfg.gtd_budget = BYTES_W'(MAX_CAPACITY);
    env.write_port_cfg(0, cfg, 1);
    env.scoreboard.keep_history = 1;
    env.framer[0].ungated = 1;
    first = '{default: 0};
    first[0] = first_frame;
    start_ports(NUM_PORTS'(1), 0, first);
  endtask

  // A report of the Alloc-ID a few cycles after every tick, carrying the tick's number.
  task report_after_ticks(bit [ALLOC_W-1:0] alloc_id, int unsigned bytes, int unsigned delay);
    reporting_on = 1;
    while (reporting_on) begin
      @(env.framer[0].tick_sent);
      if (!reporting_on) break;
      inject_at(0, env.framer[0].last_tick_cycle + delay, report_record(alloc_id, bytes, env.framer[0].last_frame));
    end
  endtask

  // Waits for the tick that carries the frame number.
  task wait_tick_number(bit [FRAME_W-1:0] number);
    do @(env.framer[0].tick_sent); while (env.framer[0].last_frame != number);
  endtask

  function int unsigned model_errors(err_cause_e cause);
    return env.model.err_count[0][cause];
  endfunction
endclass

// TICK_BEHIND_RELINK
// A best-effort Alloc-ID takes surplus in list 102 under SI_MIN 3 (the report of frame 100 precedes
// its activation and is dropped), so its SImin event is wanted at 105. The tick after list 104
// carries 102, and its walk of the whole wheel finds the event while frame 105 is still ahead, so
// the event is linked again in the slot being walked. Lists 103 and 104 then give no surplus, list
// 105 does, and every list follows the model.
class sgn_test_tick_behind_relink extends sgn_checker_case_test;
  function new(sgn_env env);
    super.new("tick_behind_relink", env);
    period = 25_000;
    cycle_limit = 700_000;
  endfunction

  virtual task run();
    sgn_alloc_spec best_effort;
    sgn_alloc_spec fixed;

    start_port0(300, 20_000, 16'd100);
    best_effort = make_spec(0, 1, 3, SVC_BEST_EFFORT, 1, 100, 4, 2_000, 3);
    best_effort.ctx.offset = 2;
    best_effort.ctx.weight = 10;
    fixed = sgn_alloc_spec::fixed(0, 2, 4, 0, 200, 5, 3, 1);
    env.activate(best_effort, 1);
    env.activate(fixed, 1);
    fork
      report_after_ticks(best_effort.alloc_id(), 50_000, 20);
    join_none

    // Ticks 100 to 103, then 102
    wait_tick_number(16'd103);
    env.framer[0].next_frame = 16'd102;
    if (granted_in(0, 16'd102, best_effort.alloc_id()) < 2_000) fail("test setup: no surplus in list 102");
    wait_tick_number(16'd102);
    wait_ticks(0, 14);
    reporting_on = 0;
    env.finish(ALLOCS_PER_PORT);

    for (bit [FRAME_W-1:0] frame = 103; frame < 105; frame++)
      if (granted_in(0, frame, best_effort.alloc_id()) >= 2_000)
        fail($sformatf("list %0d: surplus before the relinked SImin event fired", frame));
    if (granted_in(0, 16'd105, best_effort.alloc_id()) < 2_000)
      fail("list 105: no surplus where the relinked SImin event fires");
    if (model_errors(ERR_TICK) != 1)
      fail($sformatf("test setup: %0d tick errors, one meant", model_errors(ERR_TICK)));
    $display("RESULT: tick_behind_relink %0d lists, %0d surplus grants", env.scoreboard.lists[0],
             env.scoreboard.surplus_grants[0]);
  endtask
endclass

// STALL_REACTIVATE
// An assured Alloc-ID is activated again as a fixed one with SI_MAX 1 while its framer stops taking
// beats, so lists 5 and 6, built by the earlier instance, stream after the activation for list 7 and
// the jobs of lists 7 to 9 are skipped. A second stall then meets a CAPACITY lowered below GTD_BUDGET
// and the two grants, so the fixed Alloc-ID with SI_MAX 4 is refused until it misses.
class sgn_test_stall_reactivate extends sgn_checker_case_test;
  localparam int unsigned STALL_CYCLES = 10_000;
  localparam int unsigned LOW_CAPACITY = 450;

  function new(sgn_env env);
    super.new("stall_reactivate", env);
    period = 2_000;
    cycle_limit = 300_000;
  endfunction

  task stall(bit [FRAME_W-1:0] tick_number, bit lower_capacity);
    longint unsigned stall_start;
    wait_tick_number(tick_number);
    stall_start = env.framer[0].last_tick_cycle;
    env.framer[0].stopped = 1;

    // Both buffers are full by the third tick, so no job runs when the register changes
    if (lower_capacity) begin
      port_cfg_t cfg;
      wait_ticks(0, 3);
      env.wait_until(env.framer[0].last_tick_cycle + 1_000);
      cfg = env.model.cfg_now[0];
      cfg.capacity = BYTES_W'(LOW_CAPACITY);
      env.write_port_cfg(0, cfg);
    end
    env.wait_until(stall_start + STALL_CYCLES);
    env.framer[0].stopped = 0;
  endtask

  virtual task run();
    sgn_alloc_spec fixed;
    sgn_alloc_spec assured;
    sgn_alloc_spec again;
    bit [FRAME_W-1:0] skipped[$];

    start_port0(300, 1_500, 16'd0);
    env.scoreboard.allow_skip[0] = 1;
    fixed = sgn_alloc_spec::fixed(0, 1, 1, 0, 300, 4, 1, 0);
    assured = make_spec(0, 0, 2, SVC_ASSURED, 1, 200, 2);
    env.activate(fixed, 1);
    env.activate(assured, 1);

    // After the tick of list 3, the new instance for list 7
    wait_tick_number(16'd2);
    again = sgn_alloc_spec::fixed(0, 0, 2, 0, 200, 1, 1, 0);
    env.activate(again, 7 - int'(env.model.list_frame[0]));
    stall(16'd4, 0);

    // Second stall with the lowered capacity
    wait_tick_number(16'd14);
    stall(16'd16, 1);
    wait_ticks(0, 10);
    env.finish(ALLOCS_PER_PORT);

    // Independent outcomes
    expect_grant(0, 16'd5, assured, 0, "poll of the earlier instance");
    for (bit [FRAME_W-1:0] frame = 10; frame < 16; frame++) expect_grant(0, frame, again, 200, "new instance");
    skipped = '{16'd7, 16'd8, 16'd9};
    foreach (env.scoreboard.skipped_frames[0][i])
      if (i < 3 && env.scoreboard.skipped_frames[0][i] != skipped[i])
        fail($sformatf("skipped frames %p, the first three meant to be %p", env.scoreboard.skipped_frames[0], skipped));
    if (env.scoreboard.skipped_frames[0].size() < 6)
      fail($sformatf("skipped frames %p, both stalls meant to skip three jobs", env.scoreboard.skipped_frames[0]));
    if (model_errors(ERR_MISS) == 0) fail("test setup: the lowered capacity caused no miss");
    $display("RESULT: stall_reactivate %0d lists, skipped %p, %0d misses", env.scoreboard.lists[0],
             env.scoreboard.skipped_frames[0], model_errors(ERR_MISS));
  endtask
endclass

// TICK_JUMP_WHEEL
// A non-assured Alloc-ID polled in list 101 has its next event in frame 105. The tick after list 102
// jumps WHEEL_SLOTS + 2 frames ahead, so the catch-up walk skips frame 105 and the event is found
// only in the walk of the new list L, whose slot it shares. List L polls the Alloc-ID and one miss is
// counted.
class sgn_test_tick_jump_wheel extends sgn_checker_case_test;
  function new(sgn_env env);
    super.new("tick_jump_wheel", env);
    period = 25_000;
    cycle_limit = 500_000;
  endfunction

  virtual task run();
    sgn_alloc_spec polled;
    bit [FRAME_W-1:0] jump_list;

    start_port0(300, 20_000, 16'd100);
    polled = make_spec(0, 1, 3, SVC_NON_ASSURED, 1, 300, (WHEEL_SLOTS > 8) ? 9 : 8, 256, 1);
    polled.ctx.offset = 4;
    polled.ctx.range = 3;
    polled.ctx.profile = 3;
    polled.ctx.weight = 123;
    env.activate(polled, 1);

    wait_tick_number(16'd101);
    env.framer[0].next_frame = env.framer[0].next_frame + FRAME_W'(WHEEL_SLOTS + 2);
    jump_list = env.framer[0].next_frame + 1'b1;
    wait_ticks(0, 6);
    env.finish(ALLOCS_PER_PORT);

    expect_grant(0, 16'd101, polled, 0, "first poll");
    expect_grant(0, jump_list, polled, 0, "poll of the event walked with the new list");
    if (slot_of(jump_list) != slot_of(16'd105)) fail("test setup: the new list does not share slot 105");
    if (model_errors(ERR_MISS) != 1)
      fail($sformatf("%0d misses counted by the model, one meant", model_errors(ERR_MISS)));
    $display("RESULT: tick_jump_wheel list %0d polls the Alloc-ID, %0d miss", jump_list, model_errors(ERR_MISS));
  endtask
endclass

// DISPATCH
function automatic sgn_test make_checker_case_test(string name, sgn_env env);
  case (name)
    "tick_behind_relink": begin
      sgn_test_tick_behind_relink chosen = new(env);
      return chosen;
    end
    "stall_reactivate": begin
      sgn_test_stall_reactivate chosen = new(env);
      return chosen;
    end
    "tick_jump_wheel": begin
      sgn_test_tick_jump_wheel chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
