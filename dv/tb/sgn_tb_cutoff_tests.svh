// SHARED STEPS OF THE CUTOFF TESTS
virtual class sgn_cutoff_test extends sgn_surplus_test;
  function new(string name, sgn_env env);
    super.new(name, env);
  endfunction

  task wait_list_tick(int unsigned port, bit [FRAME_W-1:0] frame);
    while (!(env.model.ticked[port] && env.model.list_frame[port] == frame)) @(env.framer[port].tick_sent);
  endtask

  // Reports offered back to back so that the first is taken at the given edge, with the edges they were
  // taken at. The push comes 1 ps after the framer has stepped the edge two before, so the framer drives
  // the first report after the next edge whatever the order of the threads.
  task take_reports_at(int unsigned port, longint unsigned cycle, ingest_record_t records[$],
                       output longint unsigned taken[$]);
    int unsigned logged;
    longint unsigned give_up;
    env.framer[port].keep_taken = 1;
    logged = env.framer[port].taken_log.size();
    if (cycle > env.now() + 12) env.wait_until(cycle - 10);
    while (env.ctrl.cb.cycle + 2 < cycle) @(env.ctrl.cb);
    #1;
    foreach (records[i]) env.framer[port].inject(records[i]);
    give_up = env.now() + 1_000;
    while (env.framer[port].taken_log.size() < logged + records.size() && env.now() < give_up) @(env.ctrl.cb);
    taken.delete();
    for (int unsigned i = logged; i < env.framer[port].taken_log.size(); i++)
      taken.push_back(env.framer[port].taken_log[i].cycle);
    if (taken.size() != records.size())
      fail($sformatf("port %0d: %0d of %0d reports taken within 1,000 cycles", port, taken.size(), records.size()));
  endtask

  function void expect_record(int unsigned port, bit [FRAME_W-1:0] frame, int unsigned index,
                              bit [ALLOC_W-1:0] alloc_id, int unsigned onu_id, int unsigned start,
                              int unsigned size, bit report);
    sgn_grant_list list;
    grant_record_t wanted;
    list = list_of(port, frame);
    if (list == null) return;
    wanted = '0;
    wanted.kind = REC_DATA;
    wanted.alloc_id = alloc_id;
    wanted.onu_id = ONU_W'(onu_id);
    wanted.start = BYTES_W'(start);
    wanted.size = BYTES_W'(size);
    wanted.report = report;
    if (list.empty_marker || index >= list.records.size())
      fail($sformatf("port %0d frame %0d alloc 0x%03h: expected %s as record %0d, seen %0d records", port, frame,
                     alloc_id, record_text(wanted), index, list.empty_marker ? 0 : list.records.size()));
    else if (list.records[index] != wanted)
      fail($sformatf("port %0d frame %0d alloc 0x%03h: expected %s as record %0d, seen %s", port, frame, alloc_id,
                     record_text(wanted), index, record_text(list.records[index])));
  endfunction

  function void expect_absent(int unsigned port, bit [FRAME_W-1:0] frame, bit [ALLOC_W-1:0] alloc_id);
    int seen;
    seen = granted_in(port, frame, alloc_id);
    if (seen >= 0)
      fail($sformatf("port %0d frame %0d alloc 0x%03h: expected no record, seen %0d bytes", port, frame, alloc_id,
                     seen));
  endfunction

  function void expect_count(int unsigned port, bit [FRAME_W-1:0] frame, int unsigned count);
    sgn_grant_list list;
    int unsigned seen;
    list = list_of(port, frame);
    if (list == null) return;
    seen = list.empty_marker ? 0 : list.records.size();
    if (seen != count) fail($sformatf("port %0d frame %0d: expected %0d records, seen %0d", port, frame, count, seen));
  endfunction
endclass

// CUTOFF_FIFO_COMMIT
// A report taken 10 cycles after the tick of list 104, while the commit of sixteen activations holds
// the input FIFO, must count for list 104 although it is still in the FIFO at the cutoff.
class sgn_test_cutoff_fifo_commit extends sgn_cutoff_test;
  localparam int unsigned CUTOFF = 300;
  localparam int unsigned REPORT_AFTER = 10;
  localparam bit [FRAME_W-1:0] FIRST_TICK = 100;
  localparam bit [FRAME_W-1:0] LIST = 104;

  function new(sgn_env env);
    super.new("cutoff_fifo_commit", env);
    period = 3_500;
    cycle_limit = 400_000;
  endfunction

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec reporter;
    bit [FRAME_W-1:0] first[NUM_PORTS];
    ingest_record_t report[$];
    longint unsigned taken[$];
    longint unsigned tick_cycle;
    bit accepted;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = plain_cfg(CUTOFF, 3_000);
    cfg.gtd_budget = BYTES_W'(MAX_CAPACITY);
    env.write_port_cfg(0, cfg, 1);

    // Reporting non-assured Alloc-ID with no request yet
    reporter = contender(0, ALLOCS_PER_PORT - 1, 1, 0, SVC_NON_ASSURED, 1, 100, 8, 4_000, 10, 1);
    env.stage(COMMIT_ACTIVATE, reporter.alloc_id(), reporter.ctx, 0, accepted, 1, FIRST_TICK + 2);
    first = '{default: 0};
    first[0] = FIRST_TICK;
    start_ports(8'h01, 0, first);

    // Sixteen fixed activations for list 104
    wait_list_tick(0, LIST - 1);
    for (int unsigned i = 0; i < SHADOW_DEPTH; i++) begin
      sgn_alloc_spec spec;
      spec = sgn_alloc_spec::fixed(0, i, 2, 0, 50, 8, 8, 0);
      env.stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, 0, accepted, 1, LIST);
    end

    // Report during the commit of list 104
    wait_list_tick(0, LIST);
    tick_cycle = env.framer[0].last_tick_cycle;
    report.push_back(report_record(reporter.alloc_id(), 3_000, LIST - 1));
    take_reports_at(0, tick_cycle + REPORT_AFTER, report, taken);
    if (taken.size() == 1 && taken[0] != tick_cycle + REPORT_AFTER)
      fail($sformatf("test setup: report taken %0d cycles after the tick, meant %0d", taken[0] - tick_cycle,
                     REPORT_AFTER));
    wait_list_tick(0, LIST + 3);
    wait_list(0, LIST + 2);

    // Sixteen fixed grants, then the surplus of the report
    expect_count(0, LIST, SHADOW_DEPTH + 1);
    for (int unsigned i = 0; i < SHADOW_DEPTH; i++)
      expect_record(0, LIST, i, alloc_id_of(PORT_W'(0), LOCAL_W'(i)), 2, 50 * i, 50, 0);
    expect_record(0, LIST, SHADOW_DEPTH, reporter.alloc_id(), 1, 50 * SHADOW_DEPTH, 3_000, 1);
    expect_absent(0, LIST + 1, reporter.alloc_id());
    env.finish(SHADOW_DEPTH + 1);
  endtask
endclass

// CUTOFF_FIFO_INGEST
// Two ports of reporting non-assured and best-effort Alloc-IDs, each granted its reported backlog in
// every list, send their usage records and reports in one burst that starts shortly before port 0's
// cutoff. The shared ingest lags the two bursts, so port 0's FIFO still holds records at the cutoff that
// count for the list. 40 Alloc-IDs per port is the fewest that does so on every seed tried, and 36 leave
// the FIFO empty. A quiet cutoff then takes one report a cycle before it and one in its cycle.
class sgn_test_cutoff_fifo_ingest extends sgn_cutoff_test;
  localparam int unsigned CUTOFF = 2_600;
  localparam int unsigned STAGGER = 3_750;  // port 1 ticks this long after port 0
  localparam int unsigned LEAD = 120;  // the bursts of both ports start this long before port 0's cutoff
  localparam int unsigned RATE = 300;  // bytes per frame, below AB_SUR, so every report is used up
  int unsigned allocs = 40;
  int unsigned measured = 2;
  int unsigned cutoffs_met;
  int unsigned cutoffs_seen;
  int unsigned taken_before;  // port 0 records taken within LEAD cycles before a cutoff
  bit busy;

  function new(sgn_env env);
    super.new("cutoff_fifo_ingest", env);
    period = 7_500;
    void'($value$plusargs("ALLOCS=%d", allocs));
    frames_from_plusarg(measured);
    measured = frames;
    cycle_limit = longint'(measured + allocs / SHADOW_DEPTH + 16) * period + 500_000;
  endfunction

  // A burst that is still being taken in the last cycles before the cutoff leaves records taken before
  // the cutoff in the FIFO whenever the ingest lags.
  task watch_cutoffs();
    forever begin
      longint unsigned cutoff_cycle;
      int unsigned last_cycles;
      wait_ticks(0, 1);
      cutoff_cycle = env.framer[0].last_tick_cycle + CUTOFF;
      env.wait_until(cutoff_cycle - 8);
      while (env.ctrl.cb.cycle < cutoff_cycle) @(env.ctrl.cb);
      if (!busy) continue;
      cutoffs_seen++;
      last_cycles = 0;
      foreach (env.framer[0].taken_log[i]) begin
        longint unsigned taken;
        taken = env.framer[0].taken_log[i].cycle;
        if (taken < cutoff_cycle && taken + LEAD >= cutoff_cycle) taken_before++;
        if (taken < cutoff_cycle && taken + 4 >= cutoff_cycle) last_cycles++;
      end
      if (last_cycles > 0) cutoffs_met++;
    end
  endtask

  task stop_loop(int unsigned port);
    env.framer[port].usage_enable = 0;
    env.framer[port].report_enable = 0;
    env.framer[port].hold = 1;
    while (env.framer[port].usage_valid || env.framer[port].report_valid) @(env.ctrl.cb);
    env.framer[port].usage_queue.delete();
    env.framer[port].report_queue.delete();
    env.framer[port].hold = 0;
  endtask

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    sgn_alloc_spec boundary[2];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    ingest_record_t reports[$];
    longint unsigned taken[$];
    longint unsigned tick_cycle;
    bit [FRAME_W-1:0] list;

    env.start();
    env.scoreboard.keep_history = 1;
    for (int unsigned p = 0; p < 2; p++) begin
      port_cfg_t cfg;
      cfg = plain_cfg(CUTOFF, 6_000);
      cfg.gtd_budget = BYTES_W'(MAX_CAPACITY);
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < allocs; i++) begin
        sgn_alloc_spec spec;
        sgn_traffic_cbr source;
        spec = contender(p, i, i / 4, 0, (i % 2 == 0) ? SVC_NON_ASSURED : SVC_BEST_EFFORT, 1, 100, 8, 1_000,
                         1 + i % 4, 1);
        source = new(RATE);
        spec.source = source;
        specs[p].push_back(spec);
      end
      attach_specs(p, specs[p]);
      loop_on(p, 0);
      env.framer[p].ungated = 1;
      env.framer[p].keep_taken = (p == 0);
    end

    // Both bursts start LEAD cycles before port 0's cutoff, port 1's long after its own
    env.framer[0].loop_offset = CUTOFF - LEAD;
    env.framer[1].loop_offset = period - STAGGER + CUTOFF - LEAD;
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    first[1] = FRAME_W'($urandom);
    start_ports(8'h03, STAGGER, first);
    fork
      watch_cutoffs();
    join_none
    provision_ports(8'h03, specs);
    wait_ticks(0, 1);
    busy = 1;
    wait_ticks(0, measured);
    busy = 0;
    $display("RESULT: cutoff_fifo_ingest %0d Alloc-IDs per port, %0d of %0d cutoffs of port 0 met a burst, %0d records taken within %0d cycles before them",
             allocs, cutoffs_met, cutoffs_seen, taken_before, LEAD);
    if (cutoffs_met == 0) fail("test setup: no burst of port 0 reached its cutoff");

    // Quiet cutoff
    stop_loop(0);
    stop_loop(1);
    for (int unsigned i = 0; i < 2; i++) begin
      boundary[i] = contender(0, ALLOCS_PER_PORT - 2 + i, 900 + i, 0, SVC_NON_ASSURED, 1, 100, WHEEL_SLOTS, 1_000,
                          1, 1);
      boundary[i].ctx.offset = SI_W'(WHEEL_SLOTS);
      env.activate(boundary[i], 1);
    end
    wait_ticks(0, 3);
    wait_after_tick(0, 100);
    tick_cycle = env.framer[0].last_tick_cycle;
    list = env.model.list_frame[0];
    foreach (boundary[i]) reports.push_back(report_record(boundary[i].alloc_id(), 500, list - 1'b1));
    take_reports_at(0, tick_cycle + CUTOFF - 1, reports, taken);
    if (taken.size() == 2 && (taken[0] != tick_cycle + CUTOFF - 1 || taken[1] != tick_cycle + CUTOFF))
      fail($sformatf("test setup: reports taken %0d and %0d cycles after the tick, meant %0d and %0d",
                     taken[0] - tick_cycle, taken[1] - tick_cycle, CUTOFF - 1, CUTOFF));
    wait_ticks(0, 3);
    wait_list(0, list + 1'b1);
    if (granted_in(0, list, boundary[0].alloc_id()) != 500)
      fail($sformatf("port 0 frame %0d alloc 0x%03h: report taken a cycle before the cutoff, expected 500 bytes, seen %0d",
                     list, boundary[0].alloc_id(), granted_in(0, list, boundary[0].alloc_id())));
    expect_absent(0, list, boundary[1].alloc_id());
    if (granted_in(0, list + 1'b1, boundary[1].alloc_id()) != 500)
      fail($sformatf("port 0 frame %0d alloc 0x%03h: report taken in the cutoff cycle, expected 500 bytes, seen %0d",
                     list + 1'b1, boundary[1].alloc_id(), granted_in(0, list + 1'b1, boundary[1].alloc_id())));
    env.finish(allocs + 2);
  endtask
endclass

// SIMIN_DEAD_WRAP
// An SImin event found dead at slot 105 after a deactivation, 36,864 walked slots of tick jumps, then the
// same activation again. The surplus of list 37,016 must link a new SImin event at 37,019.
class sgn_test_simin_dead_wrap extends sgn_cutoff_test;
  localparam int unsigned JUMPS = 36;
  localparam int unsigned JUMP = 1_025;
  localparam int unsigned REPORT_AFTER = 100;
  localparam bit [FRAME_W-1:0] FIRST_TICK = 100;
  localparam bit [FRAME_W-1:0] BACK = 37_015;  // list of the reactivation
  localparam int unsigned SHORT_PERIOD = 4_500;  // frames with no record and no grant
  bit reports_on;

  function new(sgn_env env);
    super.new("simin_dead_wrap", env);
    period = 8_000;
    cycle_limit = longint'(JUMPS + 40) * period + 500_000;
  endfunction

  task report_every_tick(sgn_alloc_spec spec);
    forever begin
      wait_ticks(0, 1);
      if (reports_on)
        inject_at(0, env.framer[0].last_tick_cycle + REPORT_AFTER,
                  report_record(spec.alloc_id(), 200_000, env.framer[0].last_frame));
    end
  endtask

  virtual task run();
    port_cfg_t cfg;
    sgn_alloc_spec spec;
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit accepted;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = plain_cfg(4_000, 7_000);
    cfg.gtd_budget = BYTES_W'(MAX_CAPACITY);
    env.write_port_cfg(0, cfg, 1);
    spec = contender(0, 1, 3, 0, SVC_BEST_EFFORT, 1, 64, 8, 2_000, 10, 3);
    env.stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, 0, accepted, 1, FIRST_TICK + 1);
    first = '{default: 0};
    first[0] = FIRST_TICK;
    reports_on = 1;
    start_ports(8'h01, 0, first);
    fork
      report_every_tick(spec);
    join_none

    // Surplus in list 102 links an SImin event at 105, which the deactivation leaves dead
    wait_list_tick(0, FIRST_TICK + 3);
    env.stage(COMMIT_DEACTIVATE, spec.alloc_id(), '0, 0, accepted, 1, FIRST_TICK + 5, 4'hF, 0);
    wait_list_tick(0, FIRST_TICK + 5);
    reports_on = 0;
    env.framer[0].period = SHORT_PERIOD;

    // Tick jumps
    wait_list_tick(0, FIRST_TICK + 10);
    for (int unsigned j = 0; j < JUMPS; j++) begin
      env.framer[0].next_frame = env.framer[0].last_frame + FRAME_W'(JUMP);
      wait_ticks(0, 1);
    end
    env.framer[0].period = period;

    // Reactivation two lists ahead
    wait_list_tick(0, BACK - 2);
    env.stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, 0, accepted, 1, BACK);
    reports_on = 1;
    wait_list_tick(0, BACK + 6);
    wait_list(0, BACK + 5);

    // Poll, surplus, two empty lists, surplus after SImin
    expect_record(0, BACK, 0, spec.alloc_id(), 3, 0, 64, 1);
    expect_record(0, BACK + 1, 0, spec.alloc_id(), 3, 0, 2_000, 1);
    expect_absent(0, BACK + 2, spec.alloc_id());
    expect_absent(0, BACK + 3, spec.alloc_id());
    expect_record(0, BACK + 4, 0, spec.alloc_id(), 3, 0, 2_000, 1);
    env.finish(4);
  endtask
endclass

function automatic sgn_test make_cutoff_test(string name, sgn_env env);
  case (name)
    "cutoff_fifo_commit": begin
      sgn_test_cutoff_fifo_commit chosen = new(env);
      return chosen;
    end
    "cutoff_fifo_ingest": begin
      sgn_test_cutoff_fifo_ingest chosen = new(env);
      return chosen;
    end
    "simin_dead_wrap": begin
      sgn_test_simin_dead_wrap chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
