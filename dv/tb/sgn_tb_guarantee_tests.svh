// SHARED STEPS OF THE GUARANTEE CONDITION TESTS
virtual class sgn_guarantee_test extends sgn_checker_case_test;
  localparam int unsigned STALL_CYCLES = 10_000;

  function new(string name, sgn_env env);
    super.new(name, env);
    period = 2_000;
    cycle_limit = 200_000;
  endfunction

  // Stops the grant stream from the tick that carries the number for five frames. One thousand
  // cycles into the stall, after the seal of the first stalled list and before the next cutoff, the
  // port registers are changed to the given set.
  task stall_and_write(bit [FRAME_W-1:0] tick_number, port_cfg_t cfg);
    longint unsigned stall_start;
    wait_tick_number(tick_number);
    stall_start = env.framer[0].last_tick_cycle;
    env.framer[0].stopped = 1;
    env.wait_until(stall_start + 1_000);
    env.write_port_cfg(0, cfg);
    env.wait_until(stall_start + STALL_CYCLES);
    env.framer[0].stopped = 0;
  endtask

  // Changes the registers between the job of the list after the numbered tick and the next cutoff.
  task write_between_jobs(bit [FRAME_W-1:0] tick_number, port_cfg_t cfg);
    wait_tick_number(tick_number);
    env.wait_until(env.framer[0].last_tick_cycle + 1_000);
    env.write_port_cfg(0, cfg);
  endtask

  function void expect_skipped(bit [FRAME_W-1:0] first, int unsigned count);
    if (env.scoreboard.skipped_frames[0].size() != count)
      fail($sformatf("skipped frames %p, %0d from %0d meant", env.scoreboard.skipped_frames[0], count, first));
    foreach (env.scoreboard.skipped_frames[0][i])
      if (env.scoreboard.skipped_frames[0][i] != FRAME_W'(first + i))
        fail($sformatf("skipped frames %p, %0d from %0d meant", env.scoreboard.skipped_frames[0], count, first));
  endfunction

  function void expect_misses(int unsigned count);
    if (model_errors(ERR_MISS) != count)
      fail($sformatf("%0d misses counted by the model, %0d meant", model_errors(ERR_MISS), count));
  endfunction
endclass

// CAPACITY_STALL
// A fixed Alloc-ID with SI_MAX 1 is granted 300 bytes in list 5, which stalls in its buffer. Before
// the cutoff of list 6 CAPACITY drops to 200, below GTD_BUDGET, so the job of list 6 refuses it and
// grants only a second fixed Alloc-ID of 100 bytes. The jobs of lists 7 to 9 are skipped, lists 5
// and 6 then stream, and the refusals go on until CAPACITY is restored before list 15.
class sgn_test_capacity_stall extends sgn_guarantee_test;
  localparam int unsigned LOW_CAPACITY = 200;

  function new(sgn_env env);
    super.new("capacity_stall", env);
  endfunction

  virtual task run();
    sgn_alloc_spec heavy;
    sgn_alloc_spec light;
    port_cfg_t cfg;

    start_port0(300, 1_500, 16'd0);
    env.scoreboard.allow_skip[0] = 1;
    heavy = sgn_alloc_spec::fixed(0, 1, 1, 0, 300, 1, 1, 0);
    light = sgn_alloc_spec::fixed(0, 2, 2, 0, 100, 3, 1, 2);
    env.activate(heavy, 1);
    env.activate(light, 1);

    cfg = env.model.cfg_now[0];
    cfg.capacity = BYTES_W'(LOW_CAPACITY);
    stall_and_write(16'd4, cfg);
    cfg.capacity = BYTES_W'(MAX_CAPACITY);
    write_between_jobs(16'd13, cfg);
    wait_ticks(0, 10);
    env.finish(ALLOCS_PER_PORT);

    // Worked by hand
    for (bit [FRAME_W-1:0] frame = 1; frame <= 24; frame++) begin
      if (frame >= 7 && frame <= 9) continue;
      expect_grant(0, frame, heavy, (frame >= 6 && frame <= 14) ? -1 : 300, "heavy Alloc-ID");
      expect_grant(0, frame, light, 100, "light Alloc-ID");
    end
    expect_skipped(16'd7, 3);

    // The heavy one misses once in list 6, the light one once for the skipped jobs
    expect_misses(2);
    $display("RESULT: capacity_stall %0d lists, skipped %p, %0d misses", env.scoreboard.lists[0],
             env.scoreboard.skipped_frames[0], model_errors(ERR_MISS));
  endtask
endclass

// OVERHEAD_STALL
// Two fixed Alloc-IDs with SI_MAX 1 on profile 1 fill 1,900 of a CAPACITY and GTD_BUDGET of 2,000
// bytes. While list 5 stalls in its buffer, OVERHEAD1 is raised to 100 over the bookings made with
// 0, so from list 6 the second no longer fits beside the first and is refused until OVERHEAD1 is
// written back before list 15.
class sgn_test_overhead_stall extends sgn_guarantee_test;
  localparam int unsigned BUDGET = 2_000;
  localparam int unsigned RAISED_OVERHEAD = 100;

  function new(sgn_env env);
    super.new("overhead_stall", env);
  endfunction

  virtual task run();
    sgn_alloc_spec first;
    sgn_alloc_spec second;
    port_cfg_t cfg;

    start_port0(300, 1_500, 16'd0);
    env.scoreboard.allow_skip[0] = 1;
    cfg = env.model.cfg_now[0];
    cfg.capacity = BYTES_W'(BUDGET);
    cfg.gtd_budget = BYTES_W'(BUDGET);
    env.write_port_cfg(0, cfg);
    first = sgn_alloc_spec::fixed(0, 1, 1, 1, 1_000, 1, 1, 0);
    second = sgn_alloc_spec::fixed(0, 2, 2, 1, 900, 1, 1, 0);
    env.activate(first, 1);
    env.activate(second, 1);

    cfg.overhead[1] = OVERHEAD_W'(RAISED_OVERHEAD);
    stall_and_write(16'd4, cfg);
    cfg.overhead[1] = '0;
    write_between_jobs(16'd13, cfg);
    wait_ticks(0, 10);
    env.finish(ALLOCS_PER_PORT);

    // Worked by hand
    for (bit [FRAME_W-1:0] frame = 1; frame <= 24; frame++) begin
      if (frame >= 7 && frame <= 9) continue;
      expect_grant(0, frame, first, 1_000, "first Alloc-ID");
      expect_grant(0, frame, second, (frame >= 6 && frame <= 14) ? -1 : 900, "second Alloc-ID");
    end
    expect_skipped(16'd7, 3);

    // The second misses once in list 6, the first once for the skipped jobs
    expect_misses(2);
    if (model_errors(ERR_BUDGET) != 0)
      fail($sformatf("%0d placements over budget in the model, none meant", model_errors(ERR_BUDGET)));
    $display("RESULT: overhead_stall %0d lists, skipped %p, %0d misses", env.scoreboard.lists[0],
             env.scoreboard.skipped_frames[0], model_errors(ERR_MISS));
  endtask
endclass

// RECORDS_WINDOWS
// 511 Alloc-IDs are active on port 0 with both quiet windows due in every job, one more than
// MAX_RECORDS less the two windows. They are activated sixteen per list, each with SI_MAX and
// OFFSET set so that its second event falls in one frame F, 508 fixed ones with RANGE 0 and three
// assured ones with RANGE 2. Local index 0 stays inactive, because window records carry Alloc-ID 0.
// List F holds the 508 fixed grants, both windows and polls of the first two assured Alloc-IDs,
// which fill it, and the third is polled in list F + 1.
class sgn_test_records_windows extends sgn_guarantee_test;
  localparam int unsigned ASSURED = 3;
  localparam int unsigned WINDOW_BYTES = 100;
  localparam int unsigned SPREAD = 45;  // frames from the first activation to F

  function new(sgn_env env);
    super.new("records_windows", env);
    period = 5_000;
    cycle_limit = 600_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec specs[$];
    bit [FRAME_W-1:0] full_frame;
    bit [FRAME_W-1:0] target;
    int unsigned order[$];
    sgn_grant_list list;
    int unsigned windows;
    int unsigned fixed_seen;

    start_port0(2_000, 4_500, 16'd0);
    cfg = env.model.cfg_now[0];
    cfg.gtd_budget = BYTES_W'(MAX_CAPACITY - 2 * WINDOW_BYTES);
    cfg.sn_window_size = BYTES_W'(WINDOW_BYTES);
    cfg.sn_window_period = 1;
    cfg.ranging_window_size = BYTES_W'(WINDOW_BYTES);
    cfg.ranging_window_period = 1;
    env.write_port_cfg(0, cfg);
    wait_ticks(0, 1);
    full_frame = env.model.list_frame[0] + FRAME_W'(SPREAD);

    // Sixteen activations per list, the assured ones last
    for (int unsigned local_index = ASSURED + 1; local_index < ALLOCS_PER_PORT; local_index++)
      order.push_back(local_index);
    for (int unsigned local_index = 1; local_index <= ASSURED; local_index++) order.push_back(local_index);
    while (order.size() > 0) begin
      target = env.model.list_frame[0] + 1'b1;
      if (!frame_before(target, full_frame - 2'd2)) fail("test setup: provisioning reached frame F");
      for (int unsigned n = 0; n < SHADOW_DEPTH && order.size() > 0; n++) begin
        sgn_alloc_spec spec;
        bit accepted;
        int unsigned interval;
        int unsigned local_index;
        interval = int'(FRAME_W'(full_frame - target));
        local_index = order.pop_front();
        if (local_index > ASSURED) begin
          spec = sgn_alloc_spec::fixed(0, local_index, local_index + 1, 0, 16, interval, interval, 0);
        end else begin
          spec = make_spec(0, local_index, local_index + 1, SVC_ASSURED, 1, 16, interval + 2);
          spec.ctx.offset = SI_W'(interval);
          spec.ctx.range = 2;
        end
        env.stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, 0, accepted, 1, target);
        specs.push_back(spec);
      end
      wait_after_tick(0, env.tick_guard_after);
    end

    do wait_ticks(0, 1); while (frame_before(env.model.list_frame[0], full_frame + 2'd2));
    env.finish(ALLOCS_PER_PORT);

    // List F
    list = list_of(0, full_frame);
    if (list != null) begin
      windows = 0;
      foreach (list.records[i])
        if (list.records[i].kind == REC_SN_WINDOW || list.records[i].kind == REC_RANGING_WINDOW) windows++;
      if (windows != 2 || list.records.size() != MAX_RECORDS)
        fail($sformatf("list %0d: %0d records with %0d windows, %0d with 2 meant", full_frame, list.records.size(),
                       windows, MAX_RECORDS));
    end
    fixed_seen = 0;
    foreach (specs[i]) begin
      if (specs[i].ctx.service == SVC_FIXED) begin
        if (granted_in(0, full_frame, specs[i].alloc_id()) == 16) fixed_seen++;
      end else begin
        bit last;
        last = specs[i].local_index == ASSURED;
        expect_grant(0, full_frame, specs[i], last ? -1 : 0, "assured Alloc-ID in frame F");
        if (last) expect_grant(0, full_frame + 1'b1, specs[i], 0, "assured Alloc-ID refused in frame F");
      end
    end
    if (fixed_seen != ALLOCS_PER_PORT - ASSURED - 1)
      fail($sformatf("list %0d: %0d fixed grants of 16 bytes, %0d meant", full_frame, fixed_seen,
                     ALLOCS_PER_PORT - ASSURED - 1));
    expect_misses(0);
    $display("RESULT: records_windows %0d Alloc-IDs active, list %0d full", specs.size(), full_frame);
  endtask
endclass

// DISPATCH
function automatic sgn_test make_guarantee_test(string name, sgn_env env);
  case (name)
    "capacity_stall": begin
      sgn_test_capacity_stall chosen = new(env);
      return chosen;
    end
    "overhead_stall": begin
      sgn_test_overhead_stall chosen = new(env);
      return chosen;
    end
    "records_windows": begin
      sgn_test_records_windows chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
