// WINDOW SETTING
typedef struct {
  bit [FRAME_W-1:0] from;  // first list frame whose job counts after the restart
  int unsigned size;
  int unsigned period;
} window_setting_t;

// SHARED STEPS OF THE WINDOW TESTS
virtual class sgn_window_test extends sgn_ingest_test;
  localparam int unsigned SN = 0;
  localparam int unsigned RANGING = 1;

  port_cfg_t cfg[NUM_PORTS];
  window_setting_t settings[NUM_PORTS][2][$];
  bit skipped[NUM_PORTS][bit [FRAME_W-1:0]];  // list frames whose job was skipped

  function new(string name, sgn_env env);
    super.new(name, env);
    period = 30_000;
  endfunction

  // Window registers are written after a tick and well before its cutoff, so the restart counts from the
  // job of that tick. A forced window is restarted by writing its unchanged period again.
  task set_windows(int unsigned port, int unsigned sn_size, int unsigned sn_period, int unsigned ranging_size,
                   int unsigned ranging_period, bit force_sn = 0, bit force_ranging = 0);
    port_cfg_t value;
    bit changed[2];
    bit [FRAME_W-1:0] from;
    value = cfg[port];
    value.sn_window_size = BYTES_W'(sn_size);
    value.sn_window_period = FRAME_W'(sn_period);
    value.ranging_window_size = BYTES_W'(ranging_size);
    value.ranging_window_period = FRAME_W'(ranging_period);
    changed[SN] = value.sn_window_size != cfg[port].sn_window_size ||
        value.sn_window_period != cfg[port].sn_window_period;
    changed[RANGING] = value.ranging_window_size != cfg[port].ranging_window_size ||
        value.ranging_window_period != cfg[port].ranging_window_period;

    wait_after_tick(port, env.tick_guard_after);
    from = env.framer[port].last_frame + 1'b1;
    env.write_port_cfg(port, value);
    if (force_sn && !changed[SN]) begin
      env.write_reg(port_reg(port, PREG_SN_PERIOD), 32'(sn_period));
      env.model.restart_windows(port, 1, 0, env.now());
    end
    if (force_ranging && !changed[RANGING]) begin
      env.write_reg(port_reg(port, PREG_RANGING_PERIOD), 32'(ranging_period));
      env.model.restart_windows(port, 0, 1, env.now());
    end
    if (env.now() + 500 > env.framer[port].last_tick_cycle + value.cutoff)
      fail($sformatf("port %0d: window registers written at cycle %0d, too close to the cutoff", port, env.now()));
    cfg[port] = value;

    if (changed[SN] || force_sn) settings[port][SN].push_back('{from: from, size: sn_size, period: sn_period});
    if (changed[RANGING] || force_ranging)
      settings[port][RANGING].push_back('{from: from, size: ranging_size, period: ranging_period});
    $display("INFO: port %0d from list frame %0d: serial-number %0d bytes every %0d jobs, ranging %0d bytes every %0d jobs%s%s",
             port, from, sn_size, sn_period, ranging_size, ranging_period, (changed[SN] || force_sn) ? ", SN restarted" : "",
             (changed[RANGING] || force_ranging) ? ", ranging restarted" : "");
  endtask

  // First list frame whose job counts after the last restart of the window.
  function bit [FRAME_W-1:0] last_restart(int unsigned port, int unsigned which);
    return settings[port][which][$].from;
  endfunction

  // Frames that never gave a list, once the test has drained.
  function void note_skips();
    foreach (skipped[p]) begin
      skipped[p].delete();
      foreach (env.scoreboard.skipped_frames[p][i]) skipped[p][env.scoreboard.skipped_frames[p][i]] = 1;
    end
  endfunction

  // Jobs run from one list frame to another, both included. A skipped job touches no window counter.
  function int unsigned jobs_between(int unsigned port, bit [FRAME_W-1:0] from, bit [FRAME_W-1:0] frame);
    int unsigned jobs;
    jobs = 0;
    for (bit [FRAME_W-1:0] f = from; f != frame + 1'b1; f++) if (!skipped[port].exists(f)) jobs++;
    return jobs;
  endfunction

  // Windows due in a frame when every window fits: the job counter reaches the period in every
  // period-th job after a restart, and a granted window starts counting again.
  function void due_windows(int unsigned port, bit [FRAME_W-1:0] frame, ref record_kind_e kinds[$],
                            ref int unsigned sizes[$]);
    kinds.delete();
    sizes.delete();
    for (int unsigned which = 0; which < 2; which++) begin
      window_setting_t setting;
      bit found;
      int unsigned jobs;
      found = 0;
      for (int i = settings[port][which].size() - 1; i >= 0 && !found; i--)
        if (frame_at_or_before(settings[port][which][i].from, frame)) begin
          setting = settings[port][which][i];
          found = 1;
        end
      if (!found || setting.size == 0 || setting.period == 0) continue;
      jobs = jobs_between(port, setting.from, frame);
      if (jobs % setting.period != 0) continue;
      kinds.push_back((which == SN) ? REC_SN_WINDOW : REC_RANGING_WINDOW);
      sizes.push_back(setting.size);
    end
  endfunction

  // The list leads with exactly these windows, back to back from byte 0, with every other field 0.
  function void expect_windows(int unsigned port, bit [FRAME_W-1:0] frame, record_kind_e kinds[$],
                               int unsigned sizes[$]);
    sgn_grant_list list;
    int unsigned seen;
    int unsigned running;
    string wanted;
    list = list_of(port, frame);
    if (list == null) return;
    seen = 0;
    if (!list.empty_marker)
      foreach (list.records[i]) if (list.records[i].kind inside {REC_SN_WINDOW, REC_RANGING_WINDOW}) seen++;
    wanted = "";
    foreach (kinds[i]) wanted = {wanted, $sformatf(" %s %0d", kinds[i].name(), sizes[i])};
    if (seen != kinds.size()) begin
      fail($sformatf("port %0d frame %0d: %0d windows, expected %0d:%s", port, frame, seen, kinds.size(), wanted));
      return;
    end
    running = 0;
    foreach (kinds[i]) begin
      grant_record_t expected;
      expected = '0;
      expected.kind = kinds[i];
      expected.start = BYTES_W'(running);
      expected.size = BYTES_W'(sizes[i]);
      if (list.records[i] != expected)
        fail($sformatf("port %0d frame %0d record %0d: expected %s, seen %s", port, frame, i, record_text(expected),
                       record_text(list.records[i])));
      running += sizes[i];
    end
  endfunction

  function void expect_no_window(int unsigned port, bit [FRAME_W-1:0] frame);
    record_kind_e kinds[$];
    int unsigned sizes[$];
    expect_windows(port, frame, kinds, sizes);
  endfunction

  function void expect_one_window(int unsigned port, bit [FRAME_W-1:0] frame, record_kind_e kind, int unsigned size);
    record_kind_e kinds[$];
    int unsigned sizes[$];
    kinds.push_back(kind);
    sizes.push_back(size);
    expect_windows(port, frame, kinds, sizes);
  endfunction

  // ERR_WINDOW pulses of a window refused in every job since its restart.
  function int unsigned flags_after(int unsigned jobs, int unsigned window_period);
    if (window_period == 0 || jobs < window_period) return 0;
    return (jobs - window_period + 1) / window_period;
  endfunction

  task wait_list(int unsigned port, bit [FRAME_W-1:0] frame);
    longint unsigned give_up;
    give_up = env.now() + longint'(int'(FRAME_W'(frame - env.framer[port].last_frame)) + 4) * period + 100_000;
    while (!env.scoreboard.history[port].exists(frame)) begin
      if (env.now() > give_up) begin
        fail($sformatf("port %0d frame %0d: list never came", port, frame));
        return;
      end
      @(env.ctrl.cb);
    end
  endtask

  task expect_error_count(int unsigned port, err_cause_e cause, int unsigned expected, string when);
    int unsigned count;
    read_error_count(port, cause, count);
    if (count != expected)
      fail($sformatf("port %0d %s: %s count %0d, expected %0d", port, when, cause.name(), count, expected));
  endtask

  // Every strictly periodic fixed Alloc-ID with SImax 1 has its base grant in the list.
  function void expect_fixed_served(int unsigned port, bit [FRAME_W-1:0] frame, sgn_alloc_spec specs[$]);
    foreach (specs[i])
      if (specs[i].ctx.si_max == 1)
        expect_grant(port, frame, specs[i], int'(fixed_request_bytes(specs[i].ctx, cfg[port])), "fixed grant beside a window");
  endfunction
endclass

// WINDOW_SIZES
// Serial-number and ranging windows of several sizes and periods on all eight ports, over light fixed load so
// that every due window fits. Three rounds of register writes turn windows on and off, change one field, or
// rewrite an unchanged value, and each list is checked against a schedule counted in jobs from the restarts.
// One port stops draining its grant stream for a few frames in the second round, and its skipped jobs must
// leave the window counters alone.
class sgn_test_window_sizes extends sgn_window_test;
  int unsigned phase_frames = 24;
  int unsigned stalled = 1;  // its framer stops draining in the second round, so jobs are skipped
  int unsigned stall_frames = 4;
  sgn_alloc_spec specs[NUM_PORTS][$];

  // Serial-number size and period, ranging size and period, per round and port
  int unsigned plan_table[3][NUM_PORTS][4] = '{
      '{'{1, 1, 64, 2}, '{1_000, 3, 4_000, 5}, '{16, 7, 500, 0}, '{0, 5, 12_000, 4}, '{2_500, 2, 2_500, 2},
        '{300, 13, 7_000, 16}, '{4_095, 1, 1, 1}, '{20_000, 6, 9_000, 9}},
      '{'{1, 4, 64, 2}, '{1_000, 3, 4_000, 5}, '{0, 7, 500, 3}, '{50, 2, 100, 4}, '{2_500, 2, 2_500, 2},
        '{300, 1, 7_000, 16}, '{0, 1, 0, 1}, '{30_000, 2, 9_000, 0}},
      '{'{2, 1, 65, 1}, '{1_001, 3, 4_000, 5}, '{16, 7, 500, 3}, '{50, 2, 100, 4}, '{2_500, 5, 2_500, 2},
        '{300, 2, 7_000, 16}, '{700, 3, 1, 1}, '{30_000, 2, 9_000, 9}}
  };
  bit force_table[3][NUM_PORTS][2] = '{
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{1, 1}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
      '{'{0, 0}, '{0, 0}, '{0, 0}, '{0, 1}, '{0, 0}, '{1, 0}, '{0, 0}, '{0, 0}}
  };

  function new(sgn_env env);
    super.new("window_sizes", env);
    cycle_limit = longint'(3 * phase_frames + 30) * period + 2_000_000;
  endfunction

  // Sizes of 1,000 bytes and more move by up to 255 bytes with the seed.
  function void jitter_sizes();
    int unsigned shift[NUM_PORTS][2];
    foreach (shift[p, w]) shift[p][w] = $urandom_range(255);
    foreach (plan_table[r, p, f])
      if ((f == 0 || f == 2) && plan_table[r][p][f] >= 1_000) plan_table[r][p][f] += shift[p][f/2];
  endfunction

  function int unsigned largest_windows(int unsigned port);
    int unsigned most;
    most = 0;
    for (int unsigned r = 0; r < 3; r++)
      if (plan_table[r][port][0] + plan_table[r][port][2] > most) most = plan_table[r][port][0] + plan_table[r][port][2];
    return most;
  endfunction

  function void light_load(int unsigned port);
    specs[port].delete();
    for (int unsigned i = 0; i < 8; i++) begin
      sgn_alloc_spec spec;
      int unsigned si_max;
      int unsigned onu;
      si_max = (i % 2 == 0) ? 1 : $urandom_range(4, 2);
      onu = 40 + i / 2;
      spec = sgn_alloc_spec::fixed(port, 10 + 7 * i, onu, onu % NUM_PROFILES, $urandom_range(400, 64), si_max, si_max,
                                   0, 0);
      specs[port].push_back(spec);
    end
  endfunction

  // Stops in the middle of a list, so both list buffers fill and the jobs behind them are skipped.
  task stall(int unsigned port);
    wait_ticks(port, 3);
    while (!(env.framer[port].in_list() && env.framer[port].current.records.size() > 0)) @(env.ctrl.cb);
    env.framer[port].stopped = 1;
    wait_ticks(port, stall_frames);
    env.wait_until(env.framer[port].last_tick_cycle + 500);
    env.framer[port].stopped = 0;
  endtask

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [FRAME_W-1:0] start_frame[NUM_PORTS];
    bit [FRAME_W-1:0] end_frame[NUM_PORTS];
    int unsigned granted[NUM_PORTS][2];
    int unsigned capacities[4] = '{MAX_CAPACITY, 77_760, 58_320, 40_000};

    env.start();
    env.scoreboard.keep_history = 1;
    jitter_sizes();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cfg[p] = plain_cfg(12_000, 20_000);
      cfg[p].capacity = BYTES_W'((p == 7) ? MAX_CAPACITY : capacities[$urandom_range(3)]);
      cfg[p].granule_log = GRANULE_LOG_W'($urandom_range(MAX_GRANULE_LOG));
      cfg[p].min_grant = BYTES_W'($urandom_range(64, 16));
      foreach (cfg[p].overhead[i]) cfg[p].overhead[i] = OVERHEAD_W'($urandom_range(160));
      cfg[p].gtd_budget = BYTES_W'(cfg[p].capacity - largest_windows(p));
      env.write_port_cfg(p, cfg[p], 1);
      light_load(p);
      env.scoreboard.miss_target_zero[p] = (p != stalled);
      env.scoreboard.allow_skip[p] = (p == stalled);
      first[p] = FRAME_W'($urandom);
    end
    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);

    // Three rounds of writes, each followed by phase_frames lists on every port
    for (int unsigned r = 0; r < 3; r++) begin
      fork
        begin
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            automatic int unsigned port = p;
            automatic int unsigned round = r;
            fork
              begin
                set_windows(port, plan_table[round][port][0], plan_table[round][port][1], plan_table[round][port][2],
                            plan_table[round][port][3], force_table[round][port][SN],
                            force_table[round][port][RANGING]);
                if (round == 0) start_frame[port] = env.framer[port].last_frame + 1'b1;
                end_frame[port] = env.framer[port].last_frame + FRAME_W'(phase_frames);
                if (round == 1 && port == stalled) stall(port);
                wait_list(port, end_frame[port]);
              end
            join_none
          end
          wait fork;
        end
      join
    end
    env.finish(16);
    note_skips();
    if (skipped[stalled].size() == 0) fail($sformatf("port %0d: no job skipped while the stream was stopped", stalled));

    // Each list against the schedule counted from the restarts
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      granted[p] = '{0, 0};
      for (bit [FRAME_W-1:0] frame = start_frame[p]; frame != end_frame[p] + 1'b1; frame++) begin
        record_kind_e kinds[$];
        int unsigned sizes[$];
        if (skipped[p].exists(frame)) continue;
        due_windows(p, frame, kinds, sizes);
        expect_windows(p, frame, kinds, sizes);
        foreach (kinds[i]) granted[p][(kinds[i] == REC_SN_WINDOW) ? SN : RANGING]++;
        expect_fixed_served(p, frame, specs[p]);
      end
      $display("INFO: windows port %0d: %0d serial-number and %0d ranging windows in list frames %0d to %0d, %0d jobs skipped, capacity %0d, granule %0d",
               p, granted[p][SN], granted[p][RANGING], start_frame[p], end_frame[p], skipped[p].size(),
               cfg[p].capacity, 1 << cfg[p].granule_log);
      if (granted[p][SN] == 0 && p != 3) fail($sformatf("port %0d: no serial-number window", p));
      if (granted[p][RANGING] == 0) fail($sformatf("port %0d: no ranging window", p));
      expect_error_count(p, ERR_WINDOW, 0, "with room for every window");
      if (p != stalled) expect_error_count(p, ERR_MISS, 0, "at the end");
    end
  endtask
endclass

// WINDOW_FULL_FRAME
// Quiet windows requested in frames already full of fixed grants. Every port carries one case:
//   0  one byte too little left, ERR_WINDOW and the interrupt followed list by list
//   1  exactly enough left for the serial-number window, so the ranging window waits one job
//   2  512 fixed records and bytes to spare, so the record limit refuses both windows
//   3  a serial-number window larger than the capacity beside a ranging window that fits
//   4  both windows refused, with periods 3 and 4, so their ERR_WINDOW pulses meet in one job
//   5  a rewrite of the period restarts the count one job before ERR_WINDOW was due
//   6  period 1, so every refused job flags
//   7  the serial-number window takes the last byte in every job and the ranging window never fits
// Room is then made on ports 0, 2, 4 and 6 by deactivating fixed Alloc-IDs.
class sgn_test_window_full_frame extends sgn_window_test;
  int unsigned span = 24;  // jobs counted from the first window write
  int unsigned after_room = 12;
  sgn_alloc_spec specs[NUM_PORTS][$];
  bit [FRAME_W-1:0] counted_from[NUM_PORTS];
  bit [FRAME_W-1:0] restarted;  // port 5
  bit [FRAME_W-1:0] room[NUM_PORTS];

  int unsigned window_table[NUM_PORTS][4] = '{
      '{1_401, 4, 0, 0}, '{1_400, 4, 1, 4}, '{100, 2, 200, 3}, '{19_441, 3, 500, 2}, '{1_500, 3, 2_000, 4},
      '{1_401, 5, 0, 0}, '{1_401, 1, 0, 0}, '{1_400, 1, 1, 1}
  };

  function new(sgn_env env);
    super.new("window_full_frame", env);
    cycle_limit = longint'(2 * ALLOCS_PER_PORT / SHADOW_DEPTH + span + after_room + 40) * period + 2_000_000;
  endfunction

  // Thirty fixed Alloc-IDs of 520 bytes each on its own ONU with 100 bytes of overhead leave 1,400 of 20,000
  // bytes in every frame.
  function void thirty_fixed(int unsigned port);
    cfg[port] = plain_cfg(12_000, 20_000);
    cfg[port].capacity = 20_000;
    cfg[port].granule_log = 0;
    cfg[port].min_grant = 16;
    foreach (cfg[port].overhead[i]) cfg[port].overhead[i] = 100;
    for (int unsigned a = 0; a < 30; a++) specs[port].push_back(sgn_alloc_spec::fixed(port, a, 500 + a, 0, 520, 1, 1, 0, 0));
  endfunction

  // Expected ERR_WINDOW count after the given number of jobs since the first window write, with the
  // frames still full.
  function int unsigned full_count(int unsigned port, int unsigned jobs);
    case (port)
      0, 6: return flags_after(jobs, window_table[port][1]);
      1: return 0;
      2, 4: return flags_after(jobs, window_table[port][1]) + flags_after(jobs, window_table[port][3]);
      3: return flags_after(jobs, window_table[port][1]);
      5: return (jobs <= 8) ? flags_after(jobs, 5) : flags_after(jobs - 8, 5);
      default: return jobs;  // port 7, the ranging window
    endcase
  endfunction

  task follow_port(int unsigned port);
    bit [AXI_DATA_W-1:0] data;
    set_windows(port, window_table[port][0], window_table[port][1], window_table[port][2], window_table[port][3]);
    counted_from[port] = last_restart(port, SN);
    for (int unsigned jobs = 1; jobs <= span; jobs++) begin
      int unsigned expected;
      wait_list(port, counted_from[port] + FRAME_W'(jobs - 1));
      expected = full_count(port, jobs);
      if (port == 0 || port == 5 || jobs == span)
        expect_error_count(port, ERR_WINDOW, expected, $sformatf("after %0d jobs in full frames", jobs));

      // The interrupt rises with the first ERR_WINDOW of port 0, the only cause enabled. The fixed
      // grants that fill the frame book their slots above GTD_BUDGET, so ERR_BUDGET is left to the
      // closing count against the model.
      if (port == 0) begin
        env.read_reg(port_reg(0, PREG_ERR_STATUS), data);
        data[ERR_BUDGET] = 1'b0;
        if (data[NUM_ERRS-1:0] != (NUM_ERRS'(expected > 0) << ERR_WINDOW))
          fail($sformatf("port 0 after %0d jobs: ERR_STATUS 0x%03h, expected ERR_WINDOW %0b alone", jobs,
                         data[NUM_ERRS-1:0], expected > 0));
        env.read_reg(REG_IRQ_STATUS, data);
        if (data[NUM_PORTS-1:0] != NUM_PORTS'(expected > 0))
          fail($sformatf("port 0 after %0d jobs: IRQ_STATUS 0x%02h, expected 0x%02h", jobs, data[NUM_PORTS-1:0],
                         expected > 0));
        if (env.ctrl.irq !== (expected > 0))
          fail($sformatf("port 0 after %0d jobs: irq %b with %0d ERR_WINDOW", jobs, env.ctrl.irq, expected));
      end

      // One job before ERR_WINDOW would come, a rewrite of the unchanged period restarts the count
      if (port == 5 && jobs == 8) begin
        set_windows(5, window_table[5][0], window_table[5][1], 0, 0, 1, 0);
        restarted = last_restart(5, SN);
        if (restarted != FRAME_W'(counted_from[5] + 8))
          fail($sformatf("port 5: restart counted from list frame %0d, expected %0d", restarted, counted_from[5] + 8));
      end
    end
  endtask

  task make_room(int unsigned port, int unsigned count);
    for (int unsigned i = 0; i < count; i++) env.deactivate(specs[port][i].alloc_id(), 2);
    room[port] = env.model.last_target[port];
    if (count > 1 && room[port] != env.model.shadow[port][0].target)
      $display("INFO: port %0d: deactivations spread over two frames", port);
    wait_list(port, room[port] + FRAME_W'(after_room));
  endtask

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned room_count[NUM_PORTS] = '{1, 0, 1, 0, 3, 0, 1, 0};

    env.start();
    env.scoreboard.keep_history = 1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      case (p)
        2: begin
          cfg[p] = plain_cfg(12_000, 20_000);
          cfg[p].min_grant = 16;
          for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) specs[p].push_back(sgn_alloc_spec::fixed(p, a, a, 0, 16, 1, 1, 0, 0));
        end
        3: begin
          cfg[p] = plain_cfg(12_000, 20_000);
          cfg[p].capacity = 19_440;
          foreach (cfg[p].overhead[i]) cfg[p].overhead[i] = 100;
          for (int unsigned a = 0; a < 4; a++) specs[p].push_back(sgn_alloc_spec::fixed(p, 20 + a, 20 + a, 0, 200, 2, 2, 0, 0));
        end
        default: thirty_fixed(p);
      endcase
      cfg[p].gtd_budget = BYTES_W'((window_table[p][0] + window_table[p][2] < cfg[p].capacity) ?
                                   cfg[p].capacity - window_table[p][0] - window_table[p][2] : 0);
      env.write_port_cfg(p, cfg[p], 1);
      env.scoreboard.miss_target_zero[p] = 1;
      first[p] = FRAME_W'($urandom);
    end
    env.write_reg(port_reg(0, PREG_ERR_ENABLE), 32'(1) << ERR_WINDOW);
    env.write_reg(REG_IRQ_ENABLE, 32'h1);
    start_ports('1, period / NUM_PORTS, first);
    provision_ports('1, specs);

    // Full frames, then room on some ports
    fork
      begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          automatic int unsigned port = p;
          fork
            begin
              follow_port(port);
              if (room_count[port] > 0) make_room(port, room_count[port]);
              else wait_list(port, counted_from[port] + FRAME_W'(span + after_room));
            end
          join_none
        end
        wait fork;
      end
    join

    // Windows of the full frames
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned jobs = 1; jobs <= span; jobs++) begin
        bit [FRAME_W-1:0] frame;
        frame = counted_from[p] + FRAME_W'(jobs - 1);
        expect_fixed_served(p, frame, specs[p]);
        case (p)
          1: begin
            record_kind_e kinds[$];
            int unsigned sizes[$];
            if (jobs % 4 == 0) begin
              kinds.push_back(REC_SN_WINDOW);
              sizes.push_back(1_400);
            end
            if (jobs >= 5 && jobs % 4 == 1) begin
              kinds.push_back(REC_RANGING_WINDOW);
              sizes.push_back(1);
            end
            expect_windows(p, frame, kinds, sizes);
          end
          3: begin
            if (jobs % 2 == 0) expect_one_window(p, frame, REC_RANGING_WINDOW, 500);
            else expect_no_window(p, frame);
          end
          7: expect_one_window(p, frame, REC_SN_WINDOW, 1_400);
          default: expect_no_window(p, frame);
        endcase
      end
    end

    // With room the deferred window goes out in the first job, then once a period
    for (int unsigned p = 0; p < NUM_PORTS; p += 6) begin
      int unsigned full_jobs;
      full_jobs = int'(FRAME_W'(room[p] - counted_from[p]));
      expect_no_window(p, room[p] - 1'b1);
      for (int unsigned k = 0; k <= after_room; k++) begin
        if (k % window_table[p][1] == 0) expect_one_window(p, room[p] + FRAME_W'(k), REC_SN_WINDOW, window_table[p][0]);
        else expect_no_window(p, room[p] + FRAME_W'(k));
      end
      expect_error_count(p, ERR_WINDOW, full_count(p, full_jobs), $sformatf("%0d jobs after room was made", after_room));
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) expect_error_count(p, ERR_MISS, 0, "before the end");
    for (int unsigned p = 0; p < NUM_PORTS; p++)
      $display("INFO: full frame port %0d: windows counted from list frame %0d, %0d windows in %0d lists, ERR_WINDOW in the model %0d, room from %0d",
               p, counted_from[p], env.scoreboard.windows_seen[p], env.scoreboard.lists[p],
               env.model.err_count[p][ERR_WINDOW], room[p]);
    env.finish(16);
  endtask
endclass

// DISPATCH
function automatic sgn_test make_window_test(string name, sgn_env env);
  case (name)
    "window_sizes": begin
      sgn_test_window_sizes chosen = new(env);
      return chosen;
    end
    "window_full_frame": begin
      sgn_test_window_full_frame chosen = new(env);
      return chosen;
    end
    default: return make_surplus_test(name, env);
  endcase
endfunction
