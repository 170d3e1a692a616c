// HEADROOM_PORTS
// The headroom_simin load on all eight ports, with the cutoffs exactly JOB_BUDGET apart, so that each job
// follows the one of the port before it. Every Alloc-ID reports once a frame from 5 cycles after its port's
// tick, and the usage records of each list follow once it has streamed. Every list from the first with
// reports must seal within the job budget, with no late list and no insert waiting for room in the calendar
// queue. Provisioning runs in 30,000-cycle frames, and the ticks then move to the frame under test, which is
// 30,000 cycles in headroom_ports and the rated 60,000 in headroom_ports_rated.
class sgn_test_headroom_ports extends sgn_late_test;
  localparam int unsigned RING_PERIOD = NUM_PORTS * JOB_BUDGET;  // provisioning frame
  int unsigned frame_cycles;

  function new(sgn_env env, string name = "headroom_ports", int unsigned frame_cycles = RING_PERIOD);
    super.new(name, env);
    this.frame_cycles = frame_cycles;
    ports = '1;
    measured = '1;
    period = RING_PERIOD;
    report_frames = 3;
    env.scoreboard.max_failures = 100;
    void'($value$plusargs("FRAMES=%d", report_frames));
    cycle_limit = 40 * longint'(RING_PERIOD) + longint'(report_frames + 4) * frame_cycles;
  endfunction

  virtual function longint unsigned usage_from(int unsigned port, sgn_grant_list list);
    return list.last_cycle + 1;
  endfunction

  virtual function void offer_reports(int unsigned port);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
      env.framer[port].offer_at(frame_report(port, a), env.framer[port].last_tick_cycle + EARLY_AFTER);
  endfunction

  // Moves the ticks to the frame under test, port 0 one such frame after its last tick and every other port
  // p * JOB_BUDGET after port 0. The last port has just ticked, so no tick is due for 2,750 cycles.
  task retime_ticks();
    longint unsigned base;
    wait_after_tick(NUM_PORTS - 1, 1_000);
    base = env.framer[0].next_tick_cycle + (frame_cycles - RING_PERIOD);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.framer[p].next_tick_cycle = base + p * JOB_BUDGET;
      env.framer[p].period = frame_cycles;
    end
    period = frame_cycles;
    $display("INFO: %s: port 0 ticks at cycle %0d and every %0d cycles, the other ports %0d cycles apart", name, base,
             frame_cycles, JOB_BUDGET);
  endtask

  // Every list with reports streamed without the late flag, and neither ERR_LATE nor ERR_QUEUE counted.
  task check_ports();
    string text;
    text = "";
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int unsigned late_lists;
      int unsigned late;
      int unsigned waits;
      int unsigned spacing;
      read_error_count(p, ERR_SPACING, spacing);
      read_error_count(p, ERR_LATE, late);
      read_error_count(p, ERR_QUEUE, waits);
      late_lists = 0;
      for (int unsigned k = 0; k < report_frames; k++) begin
        sgn_grant_list list;
        list = list_of(p, first_list[p] + FRAME_W'(k));
        if (list != null && list.late) late_lists++;
      end
      if (spacing != 0) fail($sformatf("test setup: port %0d: ERR_SPACING %0d", p, spacing));
      text = {text, $sformatf(" port %0d %0d/%0d/%0d,", p, late_lists, late, waits)};
      if (late_lists != 0 || late != 0 || waits != 0)
        fail($sformatf("port %0d: %0d of %0d lists with reports late, ERR_LATE %0d, ERR_QUEUE %0d", p, late_lists,
                       report_frames, late, waits));
    end
    $display("INFO: %s late lists, ERR_LATE and ERR_QUEUE:%s", name, text);
  endtask

  virtual task run();
    int unsigned offsets[NUM_PORTS];
    foreach (offsets[p]) offsets[p] = p * JOB_BUDGET;
    provision_load(offsets);
    retime_ticks();
    reporting = 1;
    foreach (report_ticks[p]) wait (report_ticks[p] == report_frames);

    // The last reports go in before the records stop
    foreach (env.framer[p])
      while (env.framer[p].timed_reports.size() > 0 || env.framer[p].report_valid) @(env.ctrl.cb);
    env.finish(64);
    check_ports();
    check_budget();
  endtask
endclass

function automatic sgn_test make_ports_test(string name, sgn_env env);
  case (name)
    "headroom_ports": begin
      sgn_test_headroom_ports chosen = new(env);
      return chosen;
    end
    "headroom_ports_rated": begin
      sgn_test_headroom_ports chosen = new(env, "headroom_ports_rated", 60_000);
      return chosen;
    end
    default: return null;
  endcase
endfunction
