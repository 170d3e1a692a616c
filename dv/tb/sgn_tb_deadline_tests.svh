// DEADLINE_FIRST
// Ports 0 and 1 carry the same layout. Can-wait Alloc-IDs (OFFSET 5, SImax 10) sit at low local indexes
// and Alloc-IDs that are always at their deadline (OFFSET = SImax = 4, and SImax 1) at high ones, every
// placement with RANGE 0. The numbers below are those of port 0 (CAPACITY 16,000, overhead 100, report
// field 4, MIN_GRANT 16, granule 1).
//
//   booking k: can-wait fixed 6 x 2,100, can-wait reporting 4 x 2,104, reporting at deadline 3 x 2,104,
//   predictive A 1,104 (period 4), predictive A2 1,104 (period 5), SImax 1 reporting 4 x 604,
//   companions 2 x 200 (SImax 1)
//   admitted load: 2,520 + 1,683.2 + 1,578 + 276 + 220.8 + 2,416 + 400 = 9,094, below 0.9 x 16,000
//   urgent bytes in one list at most: 2,416 + 400 + 6,312 + 1,104 = 10,232, which fits
//   due bytes where both periods meet: 10,232 + 12,600 + 8,416 + 1,104 = 32,352, twice CAPACITY
//
// Every event fires in list T, where the reporting Alloc-IDs only poll. The fixed grants that can wait
// then take 12,600 + 400 of the 16,000 bytes, and the SImax 1 Alloc-IDs need 2,416 of the 2,064 left
// after the nine polls below them. Every fifth list the can-wait reporting Alloc-IDs come due below the
// SImax 1 ones, and every twentieth list the fixed ones come due with the period-4 ones at their
// deadline. Served in index order, the deadline Alloc-IDs would be refused in each of them.
class sgn_test_deadline_first extends sgn_surplus_test;
  int unsigned capacity = 16_000;
  int unsigned wait_offset = 5;
  int unsigned wait_si_max = 10;
  int unsigned urgent_period = 4;

  // Layout per port, set by build_port
  sgn_alloc_spec all_specs[NUM_PORTS][$];
  sgn_alloc_spec wait_fixed[NUM_PORTS][$];
  sgn_alloc_spec wait_reporting[NUM_PORTS][$];
  sgn_alloc_spec at_deadline[NUM_PORTS][$];  // OFFSET = SImax = 4, predictive A included
  sgn_alloc_spec every_frame[NUM_PORTS][$];  // SImax 1, companions included
  sgn_alloc_spec predictive[NUM_PORTS];
  sgn_alloc_spec predictive_wait[NUM_PORTS];
  port_cfg_t cfg[NUM_PORTS];
  bit [FRAME_W-1:0] crunch[NUM_PORTS];

  // Results per port
  int unsigned fixed_deferred[NUM_PORTS];  // can-wait fixed refused in a list with period-4 deadlines
  int unsigned reporting_deferred[NUM_PORTS];  // can-wait reporting refused below a deadline Alloc-ID

  function new(sgn_env env);
    super.new("deadline_first", env);
    period = 8_000;
    frames_from_plusarg(240);
    cycle_limit = longint'(frames + 60) * period + 2_000_000;
  endfunction

  function sgn_alloc_spec source_spec(int unsigned port, int unsigned local_index, int unsigned onu_id,
                                      service_e service, bit reporting, int unsigned ab_min, int unsigned si_max,
                                      int unsigned offset, real rate);
    sgn_alloc_spec spec;
    sgn_traffic_cbr source;
    spec = contender(port, local_index, onu_id, 0, service, reporting, ab_min, si_max, 0, 1, 1);
    spec.ctx.offset = SI_W'(offset);
    spec.ctx.range = '0;
    source = new(rate);
    spec.source = source;
    return spec;
  endfunction

  // Port 0 keeps the worked numbers. Port 1 draws its large ABmin values per seed, and check_setup
  // holds it to the same three conditions.
  function int unsigned large_ab_min(int unsigned port);
    return (port == 0) ? 2_000 : 4 * $urandom_range(550, 400);
  endfunction

  // Low block for the Alloc-IDs that can wait, high block for those at their deadline.
  function void build_port(int unsigned port);
    int unsigned low;
    int unsigned high;
    int unsigned onu;
    sgn_alloc_spec spec;
    low = $urandom_range(40, 0);
    high = $urandom_range(400, 200);
    onu = 16 * port + 1;

    for (int unsigned i = 0; i < 6; i++) begin
      spec = source_spec(port, low + i, onu++, SVC_FIXED, 0, large_ab_min(port), wait_si_max, wait_offset, 3_000.0);
      wait_fixed[port].push_back(spec);
    end
    for (int unsigned i = 0; i < 4; i++) begin
      spec = source_spec(port, low + 6 + i, onu++, SVC_ASSURED, 1, large_ab_min(port), wait_si_max, wait_offset,
                         3_000.0);
      wait_reporting[port].push_back(spec);
    end

    // Predictive A2 comes due in the demand pass, below A, which the fixed pass serves
    predictive_wait[port] = source_spec(port, low + 10, onu, SVC_NON_ASSURED, 1, 1_000, wait_si_max, wait_offset,
                                        1_500.0);
    predictive_wait[port].ctx.ab_sur = 2_000;
    predictive_wait[port].ctx.predictive = 1;
    predictive_wait[port].ctx.companion = LOCAL_W'(low + 11);
    predictive_wait[port].ctx.pred_cap = 3_000;
    spec = source_spec(port, low + 11, onu++, SVC_FIXED, 0, 100, 1, 1, 5_000.0);
    spec.ctx.pred_cap = 1_200;
    every_frame[port].push_back(spec);

    for (int unsigned i = 0; i < 3; i++) begin
      spec = source_spec(port, high + i, onu++, SVC_ASSURED, 1, large_ab_min(port), urgent_period, urgent_period,
                         3_000.0);
      at_deadline[port].push_back(spec);
    end
    predictive[port] = source_spec(port, high + 3, onu, SVC_ASSURED, 1, 1_000, urgent_period, urgent_period,
                                   1_500.0);
    predictive[port].ctx.predictive = 1;
    predictive[port].ctx.companion = LOCAL_W'(high + 4);
    predictive[port].ctx.pred_cap = 3_000;
    at_deadline[port].push_back(predictive[port]);
    spec = source_spec(port, high + 4, onu++, SVC_FIXED, 0, 100, 1, 1, 5_000.0);
    spec.ctx.pred_cap = 1_200;
    every_frame[port].push_back(spec);
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned ab_min;
      ab_min = (port == 0) ? 500 : 4 * $urandom_range(150, 75);
      spec = source_spec(port, high + 5 + i, onu++, SVC_ASSURED, 1, ab_min, 1, 1, 1_000.0);
      every_frame[port].push_back(spec);
    end

    all_specs[port] = {wait_fixed[port], wait_reporting[port], predictive_wait[port], at_deadline[port],
                       every_frame[port]};
  endfunction

  // The setup must be admitted, its urgent events must fit, and its due events must not.
  function void check_setup(int unsigned port);
    real admitted;
    int unsigned urgent;
    int unsigned due;
    admitted = 0.0;
    foreach (all_specs[port][i])
      admitted += real'(booking_amount(all_specs[port][i].ctx, cfg[port])) / real'(all_specs[port][i].ctx.offset);
    urgent = 0;
    foreach (at_deadline[port][i]) urgent += booking_amount(at_deadline[port][i].ctx, cfg[port]);
    foreach (every_frame[port][i]) urgent += booking_amount(every_frame[port][i].ctx, cfg[port]);
    due = urgent + booking_amount(predictive_wait[port].ctx, cfg[port]);
    foreach (wait_fixed[port][i]) due += booking_amount(wait_fixed[port][i].ctx, cfg[port]);
    foreach (wait_reporting[port][i]) due += booking_amount(wait_reporting[port][i].ctx, cfg[port]);
    $display("INFO: port %0d admitted load %0.1f of %0.1f, urgent %0d and due %0d bytes against CAPACITY %0d",
             port, admitted, 0.9 * real'(capacity), urgent, due, capacity);
    if (admitted > 0.9 * real'(capacity)) fail($sformatf("port %0d: setup is not admitted", port));
    if (urgent > capacity) fail($sformatf("port %0d: urgent events do not fit", port));
    if (due <= capacity) fail($sformatf("port %0d: setup does not overbook a list", port));
  endfunction

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    sgn_alloc_spec background[NUM_PORTS][$];

    env.start();
    env.scoreboard.keep_history = 1;
    for (int unsigned p = 0; p < 2; p++) begin
      cfg[p] = surplus_cfg(capacity, 2 * p, 16, 100 + 20 * p, 1_500, 7_000);
      cfg[p].report_bytes = 4;
      cfg[p].gtd_budget = BYTES_W'(capacity);
      env.write_port_cfg(p, cfg[p], 1);
      build_port(p);
      check_setup(p);
      attach_specs(p, all_specs[p]);
      loop_on(p, cfg[p].loop_delay);
      env.scoreboard.miss_target_zero[p] = 1;
      background[p] = every_frame[p];
    end
    first = '{default: 0};
    first[0] = FRAME_W'($urandom);
    first[1] = FRAME_W'($urandom);
    start_ports(8'h03, period / 2, first);
    provision_ports(8'h03, background);
    wait_ticks(0, 6);

    // The rest in one list per port, so every event fires together
    for (int unsigned p = 0; p < 2; p++) begin
      crunch[p] = env.model.list_frame[p] + FRAME_W'(4);
      foreach (all_specs[p][i]) begin
        bit accepted;
        if (all_specs[p][i].ctx.si_max == 1) continue;
        env.stage(COMMIT_ACTIVATE, all_specs[p][i].alloc_id(), all_specs[p][i].ctx, 0, accepted, 1, crunch[p]);
        if (!accepted) fail($sformatf("port %0d alloc %0d: activation for frame %0d refused", p,
                                      all_specs[p][i].local_index, crunch[p]));
      end
    end
    wait_ticks(0, frames);
    env.finish(64);

    for (int unsigned p = 0; p < 2; p++) begin
      check_lists(p);
      check_misses(p);
    end
  endtask

  // Periodic deadlines are never refused, and the can-wait Alloc-IDs are served within SImax.
  function void check_lists(int unsigned port);
    bit [FRAME_W-1:0] last_frame;
    int unsigned count;
    int last_served[int unsigned];
    last_frame = crunch[port];
    count = 0;
    while (env.scoreboard.history[port].exists(last_frame + 1'b1)) begin
      last_frame++;
      count++;
    end
    if (count < frames / 2) fail($sformatf("port %0d: only %0d lists after frame %0d", port, count, crunch[port]));

    for (bit [FRAME_W-1:0] frame = crunch[port]; frame != last_frame + 1'b1; frame++) begin
      sgn_grant_list list;
      bit period_list;
      list = list_of(port, frame);
      if (list == null) return;
      period_list = int'(FRAME_W'(frame - crunch[port])) % urgent_period == 0;

      foreach (every_frame[port][i])
        if (onu_in(list, every_frame[port][i].local_index) < 0)
          fail($sformatf("port %0d frame %0d alloc %0d: SImax 1 Alloc-ID not granted", port, frame,
                         every_frame[port][i].local_index));
      foreach (at_deadline[port][i])
        if ((onu_in(list, at_deadline[port][i].local_index) >= 0) != period_list)
          fail($sformatf("port %0d frame %0d alloc %0d: %s in a list %0d frames after %0d, period %0d", port,
                         frame, at_deadline[port][i].local_index, period_list ? "no record" : "a record",
                         FRAME_W'(frame - crunch[port]), crunch[port], urgent_period));

      // A can-wait Alloc-ID without a record where its next event was placed has been carried
      foreach (wait_fixed[port][i]) track_wait(port, frame, wait_fixed[port][i], list, last_served,
                                               period_list, fixed_deferred[port]);
      foreach (wait_reporting[port][i]) track_wait(port, frame, wait_reporting[port][i], list, last_served, 1'b1,
                                                   reporting_deferred[port]);
    end

    $display("INFO: port %0d lists %0d to %0d: can-wait fixed deferred %0d times beside period-%0d deadlines, can-wait reporting %0d times, fixed-pass notes ahead of lower demand-pass notes in %0d lists, colorless grants %0d, %0d of them cut short",
             port, crunch[port], last_frame, fixed_deferred[port], urgent_period, reporting_deferred[port],
             env.model.notes_out_of_index[port], env.model.colorless_grants[port], env.model.colorless_cut[port]);
    if (fixed_deferred[port] == 0)
      fail($sformatf("port %0d: no can-wait fixed Alloc-ID was refused beside a deadline", port));
    if (reporting_deferred[port] == 0)
      fail($sformatf("port %0d: no can-wait reporting Alloc-ID was refused beside a deadline", port));
    if (env.model.notes_out_of_index[port] == 0)
      fail($sformatf("port %0d: no list noted A in the fixed pass ahead of A2 in the demand pass", port));
  endfunction

  function void track_wait(int unsigned port, bit [FRAME_W-1:0] frame, sgn_alloc_spec spec, sgn_grant_list list,
                           ref int last_served[int unsigned], input bit counted, ref int unsigned deferred);
    int unsigned a;
    int unsigned since;
    a = spec.local_index;
    if (onu_in(list, a) >= 0) begin
      last_served[a] = int'(frame);
      return;
    end
    if (!last_served.exists(a)) begin
      if (frame == crunch[port] && counted) deferred++;
      if (int'(FRAME_W'(frame - crunch[port])) >= int'(wait_si_max) - int'(wait_offset))
        fail($sformatf("port %0d alloc %0d: no grant from frame %0d to %0d", port, a, crunch[port], frame));
      return;
    end
    since = int'(FRAME_W'(frame - FRAME_W'(last_served[a])));
    if (since == wait_offset && counted) deferred++;
    if (since >= wait_si_max)
      fail($sformatf("port %0d frame %0d alloc %0d: no grant within SImax %0d, last at %0d", port, frame, a,
                     wait_si_max, last_served[a]));
  endfunction

  task check_misses(int unsigned port);
    int unsigned count;
    int unsigned over_budget;
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    stat_word_t seen;
    read_error_count(port, ERR_MISS, count);
    read_error_count(port, ERR_BUDGET, over_budget);
    $display("INFO: port %0d SImax misses %0d (window check %0d), over-budget placements %0d (model %0d)", port, count,
             env.scoreboard.window_misses[port], over_budget, env.model.err_count[port][ERR_BUDGET]);
    if (over_budget != env.model.err_count[port][ERR_BUDGET])
      fail($sformatf("port %0d: ERR_BUDGET count %0d, model %0d", port, over_budget,
                     env.model.err_count[port][ERR_BUDGET]));
    if (count != 0) fail($sformatf("port %0d: ERR_MISS count %0d", port, count));
    if (env.model.err_count[port][ERR_MISS] != 0)
      fail($sformatf("port %0d: the model counts %0d SImax misses", port, env.model.err_count[port][ERR_MISS]));
    if (env.scoreboard.window_misses[port] != 0)
      fail($sformatf("port %0d: %0d SImax windows without a grant", port, env.scoreboard.window_misses[port]));
    foreach (all_specs[port][i]) begin
      env.read_indirect(IND_STATISTICS, all_specs[port][i].alloc_id(), (STAT_W + 31) / 32, value);
      seen = stat_word_t'(value[STAT_W-1:0]);
      if (seen.misses != 0)
        fail($sformatf("port %0d alloc %0d: statistics misses %0d", port, all_specs[port][i].local_index,
                       seen.misses));
    end
  endtask
endclass

// BUDGET_OVERBOOK
// Ports 1 and 5 book one wheel slot above GTD_BUDGET with eight RANGE 0 fixed Alloc-IDs of booking 500
// (ABmin 400, overhead 100, SImax = OFFSET = 8), all activated for list T. On port 1 (CAPACITY 20,000,
// GTD_BUDGET 2,000) the slot holds 4,000 and every list still fits, so the placements past the fourth are
// flagged and nothing is missed. Four fillers fill slot T + 1 to the budget, and two Alloc-IDs with OFFSET 7
// and RANGE 1 that fire there find both slots of their window full, so they are flagged too. A mover is
// modified into the heavy slot. On port 5 (CAPACITY 3,000, GTD_BUDGET 1,500) only six of the eight fit, so
// the other two miss and are carried, and they are activated into the heavy slot again every few lists.
class sgn_test_budget_overbook extends sgn_ingest_test;
  localparam int unsigned FIT_PORT = 1;
  localparam int unsigned SHORT_PORT = 5;
  localparam int unsigned HEAVY_FIRST = 8;
  localparam int unsigned HEAVY_COUNT = 8;
  localparam int unsigned FILLER_FIRST = 16;
  localparam int unsigned WINDOW_FIRST = 24;
  localparam int unsigned MOVER = 26;
  localparam int unsigned SPAN = 8;

  port_cfg_t cfg[NUM_PORTS];
  sgn_alloc_spec heavy[NUM_PORTS][$];
  sgn_alloc_spec fillers[$];
  sgn_alloc_spec windows[$];
  sgn_alloc_spec mover;
  bit [FRAME_W-1:0] heavy_frame[NUM_PORTS];
  int unsigned checks[NUM_PORTS];
  int unsigned status_checks;
  int unsigned reactivations;
  bit [FRAME_W-1:0] last_reactivation;
  int unsigned moves;
  bit running;

  function new(sgn_env env);
    super.new("budget_overbook", env);
    period = 8_000;
    frames_from_plusarg(64);
    cycle_limit = longint'(frames + 40) * period + 2_000_000;
  endfunction

  function sgn_alloc_spec spec_at(int unsigned port, int unsigned local_index, int unsigned offset,
                                  int unsigned range);
    return sgn_alloc_spec::fixed(port, local_index, local_index, 0, 400, SPAN, offset, range);
  endfunction

  function port_cfg_t port_setup(int unsigned capacity, int unsigned budget);
    port_cfg_t value;
    value = plain_cfg(2_000, 6_000);
    value.capacity = BYTES_W'(capacity);
    value.gtd_budget = BYTES_W'(budget);
    value.overhead[0] = 100;
    return value;
  endfunction

  task activate_at(sgn_alloc_spec spec, bit [FRAME_W-1:0] target);
    bit accepted;
    env.stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, 0, accepted, 1, target);
    if (!accepted) fail($sformatf("port %0d alloc %0d: activation for list %0d refused", spec.port, spec.local_index,
                                  target));
  endtask

  // First list at least two ahead whose slot is the heavy one.
  function bit [FRAME_W-1:0] next_heavy(int unsigned port);
    bit [FRAME_W-1:0] frame;
    frame = env.model.list_frame[port] + FRAME_W'(2);
    while (FRAME_W'(frame - heavy_frame[port]) % SPAN != 0) frame++;
    return frame;
  endfunction

  // ERR_COUNT of the cause and its status bit, late in each frame, once the list and its inserts are done.
  task check_frames(int unsigned port);
    int unsigned cleared_at;
    bit status_known;
    status_known = 0;
    cleared_at = 0;
    while (running) begin
      bit [AXI_DATA_W-1:0] status;
      int unsigned count;
      int unsigned expected;
      wait_after_tick(port, period - 1_000);
      if (!running) break;
      read_error_count(port, ERR_BUDGET, count);
      expected = env.model.err_count[port][ERR_BUDGET];
      checks[port]++;
      if (count != expected)
        fail($sformatf("port %0d list %0d: ERR_BUDGET count %0d, model %0d", port, env.model.list_frame[port], count,
                       expected));

      // The status bit is cleared once, and set again by the next flagged placement only
      env.read_reg(port_reg(port, PREG_ERR_STATUS), status);
      if (status_known && status[ERR_BUDGET] != (expected > cleared_at)) begin
        fail($sformatf("port %0d list %0d: ERR_STATUS bit %0d is %0b with %0d flags since it was cleared", port,
                       env.model.list_frame[port], ERR_BUDGET, status[ERR_BUDGET], expected - cleared_at));
      end else if (!status_known && status[ERR_BUDGET] != (expected > 0)) begin
        fail($sformatf("port %0d list %0d: ERR_STATUS bit %0d is %0b with %0d flags", port,
                       env.model.list_frame[port], ERR_BUDGET, status[ERR_BUDGET], expected));
      end
      if (status_known) status_checks++;
      if (port == FIT_PORT && !status_known && checks[port] == 16) begin
        env.write_reg(port_reg(port, PREG_ERR_STATUS), 32'(1) << ERR_BUDGET);
        cleared_at = expected;
        status_known = 1;
      end
    end
  endtask

  // Port 5 sends its two refused Alloc-IDs back into the heavy slot. Port 1 moves the mover between
  // OFFSET 7 and 4, and OFFSET 4 from a service in a heavy list lands in the heavy slot again.
  task churn();
    int unsigned round;
    round = 0;
    while (running) begin
      wait_after_tick(FIT_PORT, 3_000);
      if (!running) break;
      round++;
      if (round % SPAN == 0) begin
        last_reactivation = next_heavy(SHORT_PORT);
        for (int unsigned i = HEAVY_COUNT - 2; i < HEAVY_COUNT; i++)
          activate_at(heavy[SHORT_PORT][i], last_reactivation);
        reactivations++;
      end
      if (round % 5 == 0) begin
        mover.ctx.offset = SI_W'((mover.ctx.offset == 4) ? 7 : 4);
        env.modify(mover, 2);
        moves++;
      end
    end
  endtask

  function int unsigned logged(int unsigned port, placement_e kind, bit with_range);
    int unsigned count;
    count = 0;
    foreach (env.model.budget_log[port][i])
      if (env.model.budget_log[port][i].kind == kind && (env.model.budget_log[port][i].range != 0) == with_range)
        count++;
    return count;
  endfunction

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [NUM_PORTS-1:0] mask;
    int unsigned start_tick;

    env.start();
    env.scoreboard.keep_history = 1;
    mask = '0;
    mask[FIT_PORT] = 1;
    mask[SHORT_PORT] = 1;
    cfg[FIT_PORT] = port_setup(20_000, 2_000);
    cfg[SHORT_PORT] = port_setup(3_000, 1_500);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!mask[p]) continue;
      env.write_port_cfg(p, cfg[p], 1);
      for (int unsigned i = 0; i < HEAVY_COUNT; i++) heavy[p].push_back(spec_at(p, HEAVY_FIRST + i, SPAN, 0));
      first[p] = FRAME_W'($urandom);
    end
    for (int unsigned i = 0; i < 4; i++) fillers.push_back(spec_at(FIT_PORT, FILLER_FIRST + i, SPAN, 0));
    for (int unsigned i = 0; i < 2; i++) windows.push_back(spec_at(FIT_PORT, WINDOW_FIRST + i, 7, 1));
    mover = spec_at(FIT_PORT, MOVER, 7, 0);
    env.scoreboard.miss_target_zero[FIT_PORT] = 1;
    start_ports(mask, period / NUM_PORTS, first);
    wait_ticks(SHORT_PORT, 2);

    // Heavy slot T, then the window pair and the fillers at T + 1 and the mover at T + 4
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!mask[p]) continue;
      heavy_frame[p] = env.model.list_frame[p] + FRAME_W'(4);
      foreach (heavy[p][i]) activate_at(heavy[p][i], heavy_frame[p]);
    end
    foreach (windows[i]) activate_at(windows[i], heavy_frame[FIT_PORT]);
    foreach (fillers[i]) activate_at(fillers[i], heavy_frame[FIT_PORT] + 1'b1);
    activate_at(mover, heavy_frame[FIT_PORT] + FRAME_W'(4));

    // The mover, served in list T + 4, goes to T + 8 with OFFSET 4
    while (env.model.list_frame[FIT_PORT] != heavy_frame[FIT_PORT] + FRAME_W'(5)) wait_ticks(FIT_PORT, 1);
    mover.ctx.offset = 4;
    env.modify(mover, 1);
    moves++;

    start_tick = env.framer[FIT_PORT].ticks_sent;
    running = 1;
    fork
      check_frames(FIT_PORT);
      check_frames(SHORT_PORT);
      churn();
    join_none
    while (env.framer[FIT_PORT].ticks_sent < start_tick + frames) @(env.framer[FIT_PORT].tick_sent);
    running = 0;

    // Every reactivation staged reaches its list before the ticks stop
    while (reactivations > 0 && frame_at_or_before(env.model.list_frame[SHORT_PORT], last_reactivation + 1'b1))
      wait_ticks(SHORT_PORT, 1);
    wait_ticks(FIT_PORT, 2);
    env.finish(32);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!mask[p]) continue;
      $display("INFO: port %0d over-budget placements %0d: activation %0d, served with RANGE 0 %0d and with a window %0d, moved %0d; SImax misses %0d (window check %0d), lists %0d, carried %0d, %0d counts read",
               p, env.model.err_count[p][ERR_BUDGET], logged(p, PLACE_ACTIVATION, 0) + logged(p, PLACE_ACTIVATION, 1),
               logged(p, PLACE_SERVED, 0), logged(p, PLACE_SERVED, 1), logged(p, PLACE_MOVE, 0),
               env.model.err_count[p][ERR_MISS], env.scoreboard.window_misses[p], env.scoreboard.lists[p],
               env.scoreboard.carried[p], checks[p]);
      if (logged(p, PLACE_ACTIVATION, 0) == 0) fail($sformatf("port %0d: no activation placed above the budget", p));
      if (logged(p, PLACE_SERVED, 0) == 0) fail($sformatf("port %0d: no served event placed above the budget", p));
      if (checks[p] < frames - 2) fail($sformatf("port %0d: only %0d counts read", p, checks[p]));
    end
    if (logged(FIT_PORT, PLACE_SERVED, 1) == 0)
      fail($sformatf("port %0d: no window of two slots found both above the budget", FIT_PORT));
    if (logged(FIT_PORT, PLACE_MOVE, 0) == 0) fail($sformatf("port %0d: no modify moved an event above the budget", FIT_PORT));
    if (env.model.err_count[FIT_PORT][ERR_MISS] != 0)
      fail($sformatf("port %0d: %0d SImax misses with every list inside CAPACITY", FIT_PORT,
                     env.model.err_count[FIT_PORT][ERR_MISS]));
    if (env.model.err_count[SHORT_PORT][ERR_MISS] != 2 * (reactivations + 1))
      fail($sformatf("port %0d: %0d SImax misses, expected two per heavy activation (%0d)", SHORT_PORT,
                     env.model.err_count[SHORT_PORT][ERR_MISS], reactivations + 1));
    if (status_checks == 0) fail("ERR_STATUS never checked after it was cleared");
    $display("RESULT: budget_overbook over-budget placements %0d on port %0d with %0d SImax misses, %0d on port %0d with %0d misses, %0d moves, %0d reactivations",
             env.model.err_count[FIT_PORT][ERR_BUDGET], FIT_PORT, env.model.err_count[FIT_PORT][ERR_MISS],
             env.model.err_count[SHORT_PORT][ERR_BUDGET], SHORT_PORT, env.model.err_count[SHORT_PORT][ERR_MISS], moves,
             reactivations);
  endtask
endclass

// DISPATCH
function automatic sgn_test make_deadline_test(string name, sgn_env env);
  case (name)
    "deadline_first": begin
      sgn_test_deadline_first chosen = new(env);
      return chosen;
    end
    "budget_overbook": begin
      sgn_test_budget_overbook chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
