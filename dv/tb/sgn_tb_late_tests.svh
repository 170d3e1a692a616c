// SHARED STEPS OF THE LATE-RECORD TESTS
// Each port carries the headroom_simin load, and the test offers every report and usage record itself from
// an edge of its choosing.
virtual class sgn_late_test extends sgn_review_test;
  localparam int unsigned CUTOFF = 6_000;
  localparam int unsigned EARLY_AFTER = 5;  // first edge of the early reports after the tick
  localparam int unsigned LATE_ALLOCS = 32;  // the highest local indexes report just before the cutoff
  localparam int unsigned FULL_GRANT = 128;  // ABmin plus ABsur

  bit [NUM_PORTS-1:0] ports;
  bit [NUM_PORTS-1:0] measured;  // JOB_CYCLES held to the budget
  bit [NUM_PORTS-1:0] late_ports;  // first list checked for the late reports
  int unsigned report_frames = 4;
  bit reporting;
  int unsigned report_ticks[NUM_PORTS];
  bit [FRAME_W-1:0] first_list[NUM_PORTS];  // list of the first tick with reports
  bit [FRAME_W-1:0] report_tick_frames[NUM_PORTS][$];
  longint unsigned report_cutoffs[NUM_PORTS][$];
  int unsigned worst[NUM_PORTS];
  int unsigned first_job[NUM_PORTS];
  int unsigned jobs_read;

  function new(string name, sgn_env env);
    super.new(name, env);
    period = 16_000;
    void'($value$plusargs("FRAMES=%d", report_frames));
  endfunction

  function sgn_alloc_spec late_spec(int unsigned port, int unsigned local_index);
    return make_spec(port, local_index, local_index / 8, SVC_NON_ASSURED, 1, 32, 1, 96, 2 + local_index % 8);
  endfunction

  function port_cfg_t late_cfg();
    port_cfg_t cfg;
    cfg = plain_cfg(CUTOFF, CUTOFF + JOB_BUDGET);
    cfg.gtd_budget = BYTES_W'(MAX_CAPACITY);
    cfg.loop_delay = 2;
    return cfg;
  endfunction

  function longint unsigned cutoff_of(int unsigned port);
    return env.framer[port].last_tick_cycle + CUTOFF;
  endfunction

  // First cutoff of the port at or after the given edge
  function longint unsigned next_cutoff(int unsigned port, longint unsigned after);
    if (env.framer[port].ticks_sent > 0 && cutoff_of(port) >= after) return cutoff_of(port);
    return env.framer[port].next_tick_cycle + CUTOFF;
  endfunction

  function ingest_record_t frame_report(int unsigned port, int unsigned local_index);
    return report_record(alloc_id_of(PORT_W'(port), LOCAL_W'(local_index)), $urandom_range(60_000, 2_000),
                         env.framer[port].last_frame);
  endfunction

  function bit late_alloc(bit [ALLOC_W-1:0] alloc_id);
    return alloc_id[LOCAL_W-1:0] >= ALLOCS_PER_PORT - LATE_ALLOCS;
  endfunction

  // First edge of the usage records of a list that has just streamed
  pure virtual function longint unsigned usage_from(int unsigned port, sgn_grant_list list);

  // Offers the reports of the frame whose tick was just sent
  pure virtual function void offer_reports(int unsigned port);

  virtual function bit report_due(int unsigned port);
    return reporting && report_ticks[port] < report_frames;
  endfunction

  // Every allocation of a list comes back in full, polls included.
  task return_usage(int unsigned port);
    forever begin
      sgn_grant_list list;
      longint unsigned from;
      @(env.framer[port].list_done);
      list = env.framer[port].last_list;
      if (list.empty_marker) continue;
      from = usage_from(port, list);
      foreach (list.records[i]) begin
        grant_record_t record;
        record = list.records[i];
        if (record.kind == REC_DATA)
          env.framer[port].offer_at(usage_record(record.alloc_id, record.size, 0, list.frame), from);
      end
    end
  endtask

  task report_each_tick(int unsigned port);
    forever begin
      wait_ticks(port, 1);
      if (!report_due(port)) continue;
      if (report_ticks[port] == 0) first_list[port] = env.framer[port].last_frame + 1'b1;
      report_tick_frames[port].push_back(env.framer[port].last_frame);
      report_cutoffs[port].push_back(cutoff_of(port));
      report_ticks[port]++;
      offer_reports(port);
    end
  endtask

  // JOB_CYCLES of each list of a measured port, read before its next job can seal
  task watch_jobs(int unsigned port);
    forever begin
      bit [AXI_DATA_W-1:0] job_cycles;
      sgn_grant_list list;
      @(env.framer[port].list_done);
      list = env.framer[port].last_list;
      if (report_ticks[port] == 0) continue;
      env.read_reg(port_reg(port, PREG_JOB_CYCLES), job_cycles);
      jobs_read++;
      if (list.frame == first_list[port]) first_job[port] = job_cycles[15:0];
      if (job_cycles[15:0] > worst[port]) worst[port] = job_cycles[15:0];
      $display("INFO: port %0d list %0d: %0d records, job %0d cycles from cutoff to seal", port, list.frame,
               list.empty_marker ? 0 : list.records.size(), job_cycles[15:0]);
    end
  endtask

  // Provisions the ports with their ticks at the given offsets and starts the usage loop.
  task provision_load(int unsigned offsets[NUM_PORTS]);
    sgn_alloc_spec specs[NUM_PORTS][$];
    port_cfg_t cfg;

    env.start();
    env.scoreboard.keep_history = 1;
    cfg = late_cfg();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!ports[p]) continue;
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) specs[p].push_back(late_spec(p, i));
      env.scoreboard.miss_target_zero[p] = 1;
      env.framer[p].keep_taken = 1;
      env.framer[p].keep_refused = late_ports[p];
    end
    start_ports_at(ports, offsets);
    provision_ports(ports, specs);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      automatic int unsigned port = p;
      if (!ports[port]) continue;
      fork
        return_usage(port);
        report_each_tick(port);
      join_none
      if (measured[port])
        fork
          watch_jobs(port);
        join_none
    end
  endtask

  // Reports of every frame, then two more lists.
  task run_reports();
    wait_after_tick(0, 1_000);
    reporting = 1;
    wait (report_ticks[0] == report_frames);
    wait_ticks(0, 2);
    env.finish(64);
  endtask

  // CHECKS
  // The first list after the reports start grants ABmin and ABsur to every Alloc-ID, late ones included.
  function void check_first_list(int unsigned port);
    int unsigned missing;
    missing = 0;
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      int seen;
      seen = granted_in(port, first_list[port], alloc_id_of(PORT_W'(port), LOCAL_W'(a)));
      if (seen == FULL_GRANT) continue;
      missing++;
      if (missing <= 4)
        fail($sformatf("port %0d list %0d alloc 0x%03h: %s, expected %0d bytes with its report counted", port,
                       first_list[port], alloc_id_of(PORT_W'(port), LOCAL_W'(a)),
                       (seen < 0) ? "no record" : $sformatf("%0d bytes", seen), FULL_GRANT));
    end
    if (missing > 0)
      fail($sformatf("port %0d list %0d: %0d Alloc-IDs without their full grant", port, first_list[port], missing));
  endfunction

  // Records of the port taken in the given span of edges
  function int unsigned taken_between(int unsigned port, bit usage, longint unsigned first, longint unsigned last);
    int unsigned count;
    count = 0;
    foreach (env.framer[port].taken_log[i])
      if (env.framer[port].taken_log[i].record.usage == usage && env.framer[port].taken_log[i].cycle >= first &&
          env.framer[port].taken_log[i].cycle <= last)
        count++;
    return count;
  endfunction

  // Edges at which the late reports of a frame were taken, in the order taken
  function void late_takes(int unsigned port, bit [FRAME_W-1:0] frame, ref longint unsigned taken[$]);
    taken.delete();
    foreach (env.framer[port].taken_log[i]) begin
      ingest_record_t record;
      record = env.framer[port].taken_log[i].record;
      if (!record.usage && record.frame == frame && late_alloc(record.alloc_id))
        taken.push_back(env.framer[port].taken_log[i].cycle);
    end
  endfunction

  // Largest JOB_CYCLES of every measured port since reset, against the budget.
  task check_budget();
    string text;
    text = "";
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      bit [AXI_DATA_W-1:0] job_cycles;
      if (!measured[p]) continue;
      env.read_reg(port_reg(p, PREG_JOB_CYCLES), job_cycles);
      if (job_cycles[31:16] > worst[p]) worst[p] = job_cycles[31:16];
      text = {text, $sformatf(" port %0d worst %0d", p, worst[p])};
      if (late_ports[p])
        text = {text, $sformatf(" (%0d for list %0d, the first with reports)", first_job[p], first_list[p])};
      text = {text, ","};
      if (worst[p] > JOB_BUDGET)
        fail($sformatf("port %0d: a list sealed %0d cycles after its cutoff, over the budget %0d", p, worst[p],
                       JOB_BUDGET));
      if (late_ports[p]) check_first_list(p);
      expect_ingest(p, 1, 1);
    end
    $display("RESULT: %s jobs from cutoff to seal:%s budget %0d", name, text, JOB_BUDGET);
    if (jobs_read == 0) fail("no list of a measured port was read");
  endtask
endclass

// HEADROOM_LATE
// The headroom_simin load on port 0, with the reports of 0x000 to 0x1DF taken from 5 cycles after each tick
// and those of 0x1E0 to 0x1FF taken one a cycle from 39 to 8 cycles before the cutoff. Usage records
// follow each list once it has streamed.
class sgn_test_headroom_late extends sgn_late_test;
  localparam int unsigned LATE_FIRST = 39;  // edges before the cutoff
  localparam int unsigned LATE_LAST = 8;

  function new(sgn_env env);
    super.new("headroom_late", env);
    ports = NUM_PORTS'(1);
    measured = NUM_PORTS'(1);
    late_ports = NUM_PORTS'(1);
    cycle_limit = 2_000_000;
  endfunction

  virtual function longint unsigned usage_from(int unsigned port, sgn_grant_list list);
    return list.last_cycle + 1;
  endfunction

  virtual function void offer_reports(int unsigned port);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT - LATE_ALLOCS; a++)
      env.framer[port].offer_at(frame_report(port, a), env.framer[port].last_tick_cycle + EARLY_AFTER);
    for (int unsigned a = ALLOCS_PER_PORT - LATE_ALLOCS; a < ALLOCS_PER_PORT; a++)
      env.framer[port].offer_at(frame_report(port, a), cutoff_of(port) - LATE_FIRST);
  endfunction

  virtual task run();
    int unsigned offsets[NUM_PORTS];
    offsets = '{default: 0};
    provision_load(offsets);
    run_reports();

    // The late reports of every frame went in at the edges meant
    foreach (report_cutoffs[0][k]) begin
      longint unsigned taken[$];
      longint unsigned cutoff;
      cutoff = report_cutoffs[0][k];
      late_takes(0, report_tick_frames[0][k], taken);
      if (taken.size() != LATE_ALLOCS || taken[0] != cutoff - LATE_FIRST || taken[$] != cutoff - LATE_LAST)
        fail($sformatf("test setup: list %0d: %0d late reports taken from %0d to %0d cycles before the cutoff, meant %0d from %0d to %0d",
                       report_tick_frames[0][k] + 1'b1, taken.size(),
                       (taken.size() > 0) ? longint'(cutoff - taken[0]) : 0,
                       (taken.size() > 0) ? longint'(cutoff - taken[$]) : 0, LATE_ALLOCS, LATE_FIRST, LATE_LAST));
    end
    check_budget();
  endtask
endclass

// HEADROOM_LATE_FULL
// As headroom_late, but the late reports are taken one a cycle in the 32 cycles before the cutoff, and the
// usage records of the last list are held back until the last two of them, so that both streams transfer
// together and the input FIFO is full at the cutoff. The rest of those usage records are taken from the
// cutoff on and count for the next list. The two cycles fit the ingest drain of a lone port, so the test
// fails as a setup fault when the handshakes do not show this pattern.
class sgn_test_headroom_late_full extends sgn_late_test;
  int unsigned paced = LATE_ALLOCS;  // late reports taken one a cycle up to the cutoff
  int unsigned early_lead;  // edges before the cutoff of the other late reports
  int unsigned usage_lead = 2;  // edges before the cutoff at which the usage records start

  function new(sgn_env env, string name = "headroom_late_full");
    super.new(name, env);
    ports = NUM_PORTS'(1);
    measured = NUM_PORTS'(1);
    late_ports = NUM_PORTS'(1);
    cycle_limit = 2_000_000;
  endfunction

  virtual function longint unsigned usage_from(int unsigned port, sgn_grant_list list);
    return next_cutoff(port, env.now() + 1) - usage_lead;
  endfunction

  // The last late report goes in at the edge before the cutoff, each paced one before it an edge earlier.
  virtual function void offer_reports(int unsigned port);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT - LATE_ALLOCS; a++)
      env.framer[port].offer_at(frame_report(port, a), env.framer[port].last_tick_cycle + EARLY_AFTER);
    for (int unsigned rank = LATE_ALLOCS; rank > 0; rank--)
      env.framer[port].offer_at(frame_report(port, ALLOCS_PER_PORT - rank),
                                cutoff_of(port) - ((rank <= paced) ? rank : early_lead));
  endfunction

  function bit refused_at(int unsigned port, longint unsigned cycle);
    foreach (env.framer[port].usage_refused[i]) if (env.framer[port].usage_refused[i] == cycle) return 1;
    return 0;
  endfunction

  // The late reports of each frame end in the edge before the cutoff beside a usage record, and a usage
  // record offered in the cutoff edge finds the FIFO full and goes in later, for the next list.
  function void check_full_cutoffs(int unsigned port);
    foreach (report_cutoffs[port][k]) begin
      longint unsigned taken[$];
      longint unsigned cutoff;
      bit [FRAME_W-1:0] list;
      int unsigned counted;
      int unsigned beside;
      int unsigned later;
      bit full;
      cutoff = report_cutoffs[port][k];
      list = report_tick_frames[port][k] + 1'b1;
      late_takes(port, report_tick_frames[port][k], taken);
      counted = 0;
      foreach (taken[i]) if (taken[i] < cutoff) counted++;
      beside = taken_between(port, 1, cutoff - 1, cutoff - 1);
      full = refused_at(port, cutoff);
      later = taken_between(port, 1, cutoff, cutoff + JOB_BUDGET) +
          taken_between(port, 0, cutoff, cutoff + JOB_BUDGET);
      $display("INFO: port %0d list %0d: %0d late reports before the cutoff, the last %0d cycles before it beside %0d usage record, FIFO %0s at the cutoff, %0d records taken within %0d cycles from it",
               port, list, counted, (taken.size() > 0) ? longint'(cutoff) - longint'(taken[$]) : 0, beside,
               full ? "full" : "not full", later, JOB_BUDGET);
      if (counted != LATE_ALLOCS || taken.size() != LATE_ALLOCS || taken[$] != cutoff - 1)
        fail($sformatf("test setup: port %0d list %0d: %0d of %0d late reports taken before the cutoff, the last not in the cycle before it",
                       port, list, counted, LATE_ALLOCS));
      if (beside != 1)
        fail($sformatf("test setup: port %0d list %0d: no usage record taken beside the last late report", port, list));
      if (!full) fail($sformatf("test setup: port %0d list %0d: input FIFO not full at the cutoff", port, list));
      if (later == 0) fail($sformatf("test setup: port %0d list %0d: no record taken after the cutoff", port, list));
    end
  endfunction

  virtual task run();
    int unsigned offsets[NUM_PORTS];
    offsets = '{default: 0};
    provision_load(offsets);
    run_reports();
    check_full_cutoffs(0);
    check_budget();
  endtask
endclass

// HEADROOM_LATE_PORTS
// Port 0 as in headroom_late_full while ports 1 to 7 carry the same load, with the eight cutoffs 3,750
// cycles apart in 30,000-cycle frames. Every other port sends all the reports and usage records of a frame
// from 400 cycles before port 0's cutoff, so they contend with port 0's late records for the shared ingest.
// Port 0's FIFO then drains about one record in nine cycles, so only its last 14 late reports are taken
// one a cycle up to the cutoff, with usage records beside the last three, and the other 18 from 400
// cycles before it. Each list of every port must seal within the job budget. Inserts that wait for a
// full calendar queue are counted but not modelled.
class sgn_test_headroom_late_ports extends sgn_test_headroom_late_full;
  localparam int unsigned RING_PERIOD = 30_000;
  localparam int unsigned OTHERS_LEAD = 400;  // edges before port 0's cutoff at which the other ports start
  longint unsigned window_first;  // port 0's cutoffs with reports
  longint unsigned window_last;

  function new(sgn_env env);
    super.new(env, "headroom_late_ports");
    ports = '1;
    measured = '1;
    period = RING_PERIOD;
    paced = 14;
    early_lead = OTHERS_LEAD;
    usage_lead = 3;
    cycle_limit = 3_000_000;
  endfunction

  function longint unsigned others_from();
    return next_cutoff(0, env.now() + EARLY_AFTER) - OTHERS_LEAD;
  endfunction

  virtual function longint unsigned usage_from(int unsigned port, sgn_grant_list list);
    if (port == 0) return super.usage_from(port, list);
    return others_from();
  endfunction

  // A port other than 0 reports in the frame that holds one of port 0's cutoffs with reports.
  virtual function bit report_due(int unsigned port);
    longint unsigned target;
    if (port == 0) return super.report_due(port);
    target = next_cutoff(0, env.now() + EARLY_AFTER);
    return reporting && target >= window_first && target <= window_last;
  endfunction

  virtual function void offer_reports(int unsigned port);
    if (port == 0) super.offer_reports(port);
    else
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
        env.framer[port].offer_at(frame_report(port, a), others_from());
  endfunction

  virtual task run();
    int unsigned offsets[NUM_PORTS];
    string waits;
    foreach (offsets[p]) offsets[p] = p * JOB_BUDGET;
    foreach (env.queue_expected[p]) env.queue_expected[p] = -1;
    provision_load(offsets);

    // Port 0's reports start at its next tick, and the other ports report for the same cutoffs
    wait_after_tick(0, 1_000);
    window_first = env.framer[0].next_tick_cycle + CUTOFF;
    window_last = window_first + longint'(report_frames - 1) * RING_PERIOD;
    reporting = 1;
    wait (report_ticks[0] == report_frames);
    wait_ticks(0, 2);
    env.finish(64);

    waits = "";
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int unsigned count;
      read_error_count(p, ERR_QUEUE, count);
      waits = {waits, $sformatf(" %0d", count)};
    end
    $display("INFO: ERR_QUEUE per port:%s", waits);
    check_full_cutoffs(0);
    check_budget();
  endtask
endclass

function automatic sgn_test make_late_test(string name, sgn_env env);
  case (name)
    "headroom_late": begin
      sgn_test_headroom_late chosen = new(env);
      return chosen;
    end
    "headroom_late_full": begin
      sgn_test_headroom_late_full chosen = new(env);
      return chosen;
    end
    "headroom_late_ports": begin
      sgn_test_headroom_late_ports chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
