// ENVIRONMENT
class sgn_env;
  virtual sgn_ctrl_if ctrl;
  virtual sgn_axil_if axil;
  virtual sgn_port_if port_vif[NUM_PORTS];
  string test_name;
  int unsigned seed;

  sgn_axil_driver axi;
  sgn_framer framer[NUM_PORTS];
  sgn_ref_model model;
  sgn_scoreboard scoreboard;

  semaphore stage_lock;
  bit [NUM_PORTS-1:0] enabled;
  int unsigned stage_accepted;
  int unsigned stage_rejected;
  int unsigned tick_guard_before = 200;  // no staging this close ahead of the port's tick
  int unsigned tick_guard_after = 600;  // nor this soon after it, while its commit may run

  // Expected ERR_OVERRUN and ERR_QUEUE counts per port, or -1 when the test does not know it
  int overrun_expected[NUM_PORTS];
  int queue_expected[NUM_PORTS];
  bit started;

  function new(virtual sgn_ctrl_if ctrl, virtual sgn_axil_if axil, virtual sgn_port_if port_vif[NUM_PORTS],
               string test_name, int unsigned seed);
    this.ctrl = ctrl;
    this.axil = axil;
    this.port_vif = port_vif;
    this.test_name = test_name;
    this.seed = seed;
    axi = new(axil);
    model = new();
    scoreboard = new(model, test_name, seed);
    void'($value$plusargs("MAX_FAILURES=%d", scoreboard.max_failures));
    stage_lock = new(1);
    foreach (framer[p]) begin
      framer[p] = new(p, port_vif[p], model, scoreboard);
      overrun_expected[p] = 0;
      queue_expected[p] = 0;
    end
  endfunction

  function void fail(string text);
    scoreboard.fail(text);
  endfunction

  function longint unsigned now();
    return ctrl.cycle;
  endfunction

  task wait_cycles(int unsigned count);
    repeat (count) @(ctrl.cb);
  endtask

  // Sleeps through long waits in one delay, then steps the last edges.
  task wait_until(longint unsigned cycle);
    while (ctrl.cycle < cycle) begin
      // verilator lint_off ZERODLY
      // The delay is taken only when it spans more than two clock periods.
      if (cycle - ctrl.cycle > 4) #((cycle - ctrl.cycle - 2) * CLOCK_PERIOD_PS);
      // verilator lint_on ZERODLY
      @(ctrl.cb);
    end
  endtask

  task run_ports();
    foreach (framer[p]) framer[p].drive_idle();
    forever begin
      @(ctrl.cb);
      foreach (framer[p]) framer[p].step(ctrl.cb.cycle);
    end
  endtask

  // RESET AND START
  task reset_dut(int unsigned cycles = 8);
    ctrl.rst_n <= 1'b0;
    foreach (framer[p]) framer[p].reset();
    @(ctrl.cb);

    // The first edge in reset still samples the beat offered before it, so the framers forget the cut list
    // again once that edge has been stepped.
    #1;
    foreach (framer[p]) framer[p].reset();
    repeat (cycles - 1) @(ctrl.cb);
    model.reset();
    scoreboard.reset();
    enabled = '0;
    ctrl.rst_n <= 1'b1;
    @(ctrl.cb);
  endtask

  task wait_init(longint unsigned limit = 20_000);
    bit [AXI_DATA_W-1:0] status;
    longint unsigned give_up;
    give_up = now() + limit;
    do begin
      read_reg(REG_STATUS, status);
      if (now() > give_up) begin
        fail($sformatf("STATUS.INIT_DONE still clear %0d cycles after reset", limit));
        return;
      end
    end while (!status[0]);
  endtask

  task start();
    axi.idle();
    fork
      run_ports();
    join_none
    started = 1;
    reset_dut();
    wait_init();
  endtask

  // REGISTER ACCESS
  task write_reg(bit [AXI_ADDR_W-1:0] address, bit [AXI_DATA_W-1:0] data, bit [1:0] expected = AXI_OKAY,
                 bit [3:0] strobe = 4'hF);
    bit [1:0] response;
    axi.write(address, data, strobe, response);
    if (response != expected)
      fail($sformatf("write 0x%04h = 0x%08h: expected response %0d, seen %0d", address, data, expected,
                     response));
  endtask

  task read_reg(bit [AXI_ADDR_W-1:0] address, output bit [AXI_DATA_W-1:0] data, input bit [1:0] expected = AXI_OKAY);
    bit [1:0] response;
    axi.read(address, data, response);
    if (response != expected)
      fail($sformatf("read 0x%04h: expected response %0d, seen %0d", address, expected, response));
  endtask

  // Writes the registers that differ from the port's current set, or all of them.
  task write_port_cfg(int unsigned port, port_cfg_t value, bit all = 0);
    port_cfg_t old;
    old = model.cfg_now[port];
    if (all || value.capacity != old.capacity) write_reg(port_reg(port, PREG_CAPACITY), 32'(value.capacity));
    if (all || value.granule_log != old.granule_log)
      write_reg(port_reg(port, PREG_GRANULE), 32'(value.granule_log));
    if (all || value.cutoff != old.cutoff) write_reg(port_reg(port, PREG_CUTOFF), 32'(value.cutoff));
    if (all || value.deadline != old.deadline) write_reg(port_reg(port, PREG_DEADLINE), 32'(value.deadline));
    if (all || value.min_grant != old.min_grant) write_reg(port_reg(port, PREG_MIN_GRANT), 32'(value.min_grant));
    if (all || value.report_bytes != old.report_bytes)
      write_reg(port_reg(port, PREG_REPORT_BYTES), 32'(value.report_bytes));
    for (int unsigned i = 0; i < NUM_PROFILES; i++)
      if (all || value.overhead[i] != old.overhead[i])
        write_reg(port_reg(port, PREG_OVERHEAD0 + 8'(4 * i)), 32'(value.overhead[i]));
    if (all || value.gtd_budget != old.gtd_budget)
      write_reg(port_reg(port, PREG_GTD_BUDGET), 32'(value.gtd_budget));
    if (all || value.loop_delay != old.loop_delay) write_reg(port_reg(port, PREG_LOOP_DELAY), 32'(value.loop_delay));
    if (value.sn_window_size != old.sn_window_size)
      write_reg(port_reg(port, PREG_SN_WINDOW), 32'(value.sn_window_size));
    if (value.sn_window_period != old.sn_window_period)
      write_reg(port_reg(port, PREG_SN_PERIOD), 32'(value.sn_window_period));
    if (value.ranging_window_size != old.ranging_window_size)
      write_reg(port_reg(port, PREG_RANGING_WINDOW), 32'(value.ranging_window_size));
    if (value.ranging_window_period != old.ranging_window_period)
      write_reg(port_reg(port, PREG_RANGING_PERIOD), 32'(value.ranging_window_period));
    value.enable = enabled[port];
    model.write_port_cfg(port, value, now());
  endtask

  task enable_ports(bit [NUM_PORTS-1:0] mask);
    write_reg(REG_PORT_ENABLE, 32'(mask));
    enabled = mask;
    foreach (enabled[p]) begin
      model.port_enabled[p] = enabled[p];
      model.cfg_now[p].enable = enabled[p];
    end
  endtask

  // STAGING
  // Holds the command back while the port is close to a tick, where the outcome depends on the cycle.
  task wait_stage_window(int unsigned port);
    forever begin
      longint unsigned cycle;
      cycle = now();
      if (!framer[port].ticking) return;
      if (framer[port].next_tick_cycle > cycle && framer[port].next_tick_cycle - cycle < tick_guard_before)
        wait_until(framer[port].next_tick_cycle + tick_guard_after);
      else if (framer[port].ticks_sent > 0 && cycle >= framer[port].last_tick_cycle &&
               cycle - framer[port].last_tick_cycle < tick_guard_after)
        wait_until(framer[port].last_tick_cycle + tick_guard_after);
      else return;
    end
  endtask

  task write_stage_words(context_t ctx);
    stage_words_t words;
    int unsigned order[STAGE_WORDS];
    words = context_to_words(ctx);
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      write_reg(REG_STAGE_WORD0 + AXI_ADDR_W'(4 * order[i]), words[order[i]]);
      model.stage_words[order[i]] = words[order[i]];
    end
  endtask

  // Stages one command and checks the response against the model. A target of list frame + delta is
  // taken after the window wait unless an absolute target is given.
  task stage(bit [1:0] op, bit [ALLOC_W-1:0] alloc_id, context_t ctx, int delta, output bit accepted,
             input bit absolute = 0, input bit [FRAME_W-1:0] target = '0, input bit [3:0] strobe = 4'hF,
             input bit write_words = 1);
    int unsigned port;
    string reason;
    bit expect_ok;
    bit [1:0] response;
    port = alloc_id[ALLOC_W-1:LOCAL_W];
    stage_lock.get(1);
    if (write_words) write_stage_words(ctx);
    wait_stage_window(port);
    if (!absolute)
      target = (model.ticked[port] ? model.list_frame[port] : framer[port].next_frame) + FRAME_W'(delta);
    expect_ok = model.stage_check(port, op, target, strobe, reason);
    axi.write(REG_STAGE_CMD, stage_cmd_word(op, alloc_id, target), strobe, response);
    accepted = (response == AXI_OKAY);
    if (expect_ok && response != AXI_OKAY)
      fail($sformatf("port %0d alloc 0x%03h: staging op %0d target %0d expected OKAY, seen response %0d", port,
                     alloc_id, op, target, response));
    else if (!expect_ok && response != AXI_SLVERR)
      fail($sformatf("port %0d alloc 0x%03h: staging op %0d target %0d expected SLVERR (%s), seen response %0d",
                     port, alloc_id, op, target, reason, response));
    if (expect_ok) begin
      model.stage_accept(port, commit_op_e'(op), alloc_id[LOCAL_W-1:0], target);
      scoreboard.command_accepted(port, model.shadow[port][$]);
      stage_accepted++;
    end else begin
      model.stage_reject(port);
      stage_rejected++;
    end
    stage_lock.put(1);
  endtask

  task activate(sgn_alloc_spec spec, int delta = 1);
    bit accepted;
    stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, delta, accepted);
  endtask

  task modify(sgn_alloc_spec spec, int delta = 1);
    bit accepted;
    stage(COMMIT_MODIFY, spec.alloc_id(), spec.ctx, delta, accepted);
  endtask

  task deactivate(bit [ALLOC_W-1:0] alloc_id, int delta = 1);
    bit accepted;
    stage(COMMIT_DEACTIVATE, alloc_id, '0, delta, accepted, .write_words(0));
  endtask

  // INDIRECT READS
  task read_indirect(ind_space_e space, bit [ALLOC_W-1:0] alloc_id, int unsigned words,
                     output bit [IND_WORDS*AXI_DATA_W-1:0] value);
    bit [AXI_DATA_W-1:0] data;
    value = '0;
    write_reg(REG_IND_CMD, {18'd0, space, alloc_id});
    for (int unsigned i = 0; i < words; i++) begin
      read_reg(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), data);
      value[i*AXI_DATA_W+:AXI_DATA_W] = data;
    end
  endtask

  task check_alloc_state(int unsigned port, int unsigned local_index);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    bit [ALLOC_W-1:0] alloc_id;
    context_t seen_ctx;
    request_t seen_request;
    stat_word_t seen_stat;
    stat_word_t expected_stat;
    alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(local_index));

    read_indirect(IND_CONTEXT, alloc_id, (CONTEXT_W + 31) / 32, value);
    seen_ctx = context_t'(value[CONTEXT_W-1:0]);
    if (seen_ctx != model.ctx[port][local_index])
      fail($sformatf("port %0d alloc 0x%03h: context expected 0x%0h, seen 0x%0h", port, alloc_id,
                     model.ctx[port][local_index], seen_ctx));

    read_indirect(IND_REQUEST, alloc_id, (REQUEST_W + 31) / 32, value);
    seen_request = request_t'(value[REQUEST_W-1:0]);
    if (seen_request != model.request[port][local_index])
      fail($sformatf("port %0d alloc 0x%03h: request word expected 0x%0h, seen 0x%0h", port, alloc_id,
                     model.request[port][local_index], seen_request));

    read_indirect(IND_STATISTICS, alloc_id, (STAT_W + 31) / 32, value);
    seen_stat = stat_word_t'(value[STAT_W-1:0]);
    expected_stat = stat_word_t'(model.stat_word(port, local_index));
    if (seen_stat != expected_stat)
      fail($sformatf("port %0d alloc 0x%03h: statistics expected granted %0d misses %0d, seen granted %0d used %0d idle %0d misses %0d",
                     port, alloc_id, expected_stat.granted, expected_stat.misses, seen_stat.granted, seen_stat.used,
                     seen_stat.idle, seen_stat.misses));
  endtask

  // Checks every Alloc-ID ever activated on the port, up to a limit, and a few never used.
  task check_port_allocs(int unsigned port, int unsigned limit);
    int unsigned picked[$];
    int unsigned unused[$];
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (scoreboard.track[port][a].ever_active) picked.push_back(a);
      else unused.push_back(a);
    end
    picked.shuffle();
    unused.shuffle();
    while (picked.size() > limit) void'(picked.pop_back());
    for (int unsigned i = 0; i < 4 && i < unused.size(); i++) picked.push_back(unused[i]);
    foreach (picked[i]) check_alloc_state(port, picked[i]);
  endtask

  // END OF TEST
  function longint unsigned quiet_after();
    longint unsigned latest;
    latest = 0;
    foreach (framer[p]) begin
      if (framer[p].ticks_sent > 0 && framer[p].last_tick_cycle + model.cfg_now[p].cutoff > latest)
        latest = framer[p].last_tick_cycle + model.cfg_now[p].cutoff;
    end
    return latest + NUM_PORTS * JOB_BUDGET + 8_000;
  endfunction

  // A record held in a report buffer flags its drop only when a later write of its Alloc-ID takes it
  // along, so the records stop first and every ticking port runs one more job.
  task settle_records();
    foreach (framer[p]) framer[p].hold = 1;
    foreach (framer[p]) while (framer[p].usage_valid || framer[p].report_valid) @(ctrl.cb);
    foreach (framer[p]) if (framer[p].ticking) @(framer[p].tick_sent);
  endtask

  // Stops the ticks, lets every list stream out and replays what is left.
  task drain();
    settle_records();
    foreach (framer[p]) framer[p].ticking = 0;
    wait_until(quiet_after());
    foreach (framer[p]) begin
      if (framer[p].in_list()) begin
        wait_until(now() + 20_000);
        if (framer[p].in_list())
          fail($sformatf("port %0d frame %0d: list still streaming at the end", p, framer[p].current.frame));
      end
      scoreboard.finish_port(p);
    end
    model.count_spacing_errors();
  endtask

  task check_errors();
    bit [AXI_DATA_W-1:0] count;
    bit [AXI_DATA_W-1:0] status;
    bit [AXI_DATA_W-1:0] irq_status;
    bit [NUM_PORTS-1:0] expected_irq;
    expected_irq = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      bit [NUM_ERRS-1:0] expected_status;
      expected_status = '0;
      for (int unsigned c = 0; c < NUM_ERRS; c++) begin
        int expected;
        string text;
        case (err_cause_e'(c))
          ERR_TICK, ERR_SPACING, ERR_SKIP, ERR_COMMIT, ERR_MISS, ERR_MALFORMED, ERR_WINDOW, ERR_BUDGET:
            expected = int'(model.err_count[p][c]);
          ERR_DROPPED: expected = (model.dropped_slack[p] == 0) ? int'(model.err_count[p][c]) : -1;
          ERR_LATE: expected = int'(scoreboard.late_lists[p]);
          ERR_OVERRUN: expected = overrun_expected[p];
          ERR_QUEUE: expected = queue_expected[p];
          default: expected = 0;
        endcase
        read_reg(port_reg(p, PREG_ERR_COUNT0 + 8'(4 * c)), count);
        if (expected > 65535) expected = 65535;
        text = $sformatf("port %0d %s count %0d", p, err_cause_e'(c), count[ERR_COUNT_W-1:0]);
        if (expected >= 0 && count[ERR_COUNT_W-1:0] != expected)
          fail($sformatf("%s, expected %0d", text, expected));

        // A record that met the commit of its Alloc-ID may be dropped on either side of it
        if (err_cause_e'(c) == ERR_DROPPED && expected < 0) begin
          int low;
          int high;
          low = int'(model.err_count[p][c]) - int'(model.dropped_slack[p]);
          high = int'(model.err_count[p][c]) + int'(model.dropped_slack[p]);
          if (high > 65535) high = 65535;
          if (int'(count[ERR_COUNT_W-1:0]) < low || int'(count[ERR_COUNT_W-1:0]) > high)
            fail($sformatf("%s, expected %0d to %0d", text, low, high));
        end
        if (count[ERR_COUNT_W-1:0] != 0) begin
          expected_status[c] = 1;
          $display("INFO: %s", text);
        end
      end
      read_reg(port_reg(p, PREG_ERR_STATUS), status);
      if (status[NUM_ERRS-1:0] != expected_status)
        fail($sformatf("port %0d: ERR_STATUS 0x%03h, counters say 0x%03h", p, status[NUM_ERRS-1:0],
                       expected_status));
      expected_irq[p] = |status[NUM_ERRS-1:0];
    end

    // Interrupt follows status and enables
    for (int unsigned p = 0; p < NUM_PORTS; p++) write_reg(port_reg(p, PREG_ERR_ENABLE), {NUM_ERRS{1'b1}});
    write_reg(REG_IRQ_ENABLE, {NUM_PORTS{1'b1}});
    wait_cycles(4);
    read_reg(REG_IRQ_STATUS, irq_status);
    if (irq_status[NUM_PORTS-1:0] != expected_irq)
      fail($sformatf("IRQ_STATUS 0x%02h, expected 0x%02h", irq_status[NUM_PORTS-1:0], expected_irq));
    if (ctrl.irq !== |expected_irq) fail($sformatf("irq %b with IRQ_STATUS 0x%02h", ctrl.irq, expected_irq));
    for (int unsigned p = 0; p < NUM_PORTS; p++) write_reg(port_reg(p, PREG_ERR_STATUS), {NUM_ERRS{1'b1}});
    wait_cycles(4);
    if (ctrl.irq !== 1'b0) fail("irq still asserted after every status bit was cleared");
  endtask

  task check_port_registers();
    bit [AXI_DATA_W-1:0] data;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      read_reg(port_reg(p, PREG_FRAME), data);
      if (data[16] != model.ticked[p] || (model.ticked[p] && data[FRAME_W-1:0] != model.list_frame[p]))
        fail($sformatf("port %0d: FRAME 0x%05h, expected ticked %0b list frame %0d", p, data[16:0],
                       model.ticked[p], model.list_frame[p]));
      read_reg(port_reg(p, PREG_STAGE), data);
      if (data[4:0] != model.shadow[p].size())
        fail($sformatf("port %0d: STAGE level %0d, expected %0d", p, data[4:0], model.shadow[p].size()));
    end
  endtask

  function void check_driver();
    foreach (axi.protocol_errors[i]) fail($sformatf("AXI4-Lite: %s", axi.protocol_errors[i]));
    axi.protocol_errors.delete();
  endfunction

  // MEASUREMENTS
  task report_port(int unsigned port);
    bit [AXI_DATA_W-1:0] job_cycles;
    read_reg(port_reg(port, PREG_JOB_CYCLES), job_cycles);
    $display("INFO: port %0d lists %0d records %0d empty %0d late %0d skipped %0d carried %0d max records %0d max bytes %0d",
             port, scoreboard.lists[port], scoreboard.records[port],
             scoreboard.empty_lists[port], scoreboard.late_lists[port], scoreboard.skipped_frames[port].size(),
             scoreboard.carried[port], scoreboard.max_records[port], scoreboard.max_used[port]);
    $display("INFO: port %0d JOB_CYCLES last %0d max %0d, cutoff to first beat max %0d, budget %0d, SImax misses %0d (window check %0d), over-budget placements %0d",
             port, job_cycles[15:0], job_cycles[31:16],
             scoreboard.max_seal_bound[port], JOB_BUDGET, model.err_count[port][ERR_MISS],
             scoreboard.window_misses[port], model.err_count[port][ERR_BUDGET]);
    if (framer[port].usage_enable || framer[port].report_enable)
      $display("INFO: port %0d usage taken %0d (accepted %0d), reports taken %0d (accepted %0d), both in one cycle %0d, near a cutoff %0d, dropped %0d malformed %0d, contenders %0d, surplus grants %0d bytes %0d, colorless %0d, raised to the minimum grant %0d",
               port, framer[port].usage_taken, model.usage_accepted[port], framer[port].reports_taken,
               model.reports_accepted[port], framer[port].both_taken, framer[port].near_cutoff,
               model.err_count[port][ERR_DROPPED], model.err_count[port][ERR_MALFORMED], model.contenders[port],
               scoreboard.surplus_grants[port], scoreboard.surplus_bytes[port], model.colorless_grants[port],
               model.raised_to_min[port]);
  endtask

  // Common closing sequence of the top-level tests.
  task finish(int unsigned allocs_checked_per_port = 64);
    drain();
    check_driver();
    check_errors();
    check_port_registers();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (model.lists_expected[p] == 0) continue;
      check_port_allocs(p, allocs_checked_per_port);
      report_port(p);
    end
    $display("INFO: AXI writes %0d reads %0d, staged %0d accepted %0d rejected", axi.writes, axi.reads,
             stage_accepted, stage_rejected);
  endtask
endclass
