// COMMIT_AFTER_BURST
// All eight ports tick in one cycle with sixteen entries due at their list frame, and the STAGE level of
// every port is read until it reaches 0. In a burst round each port is offered usage records and reports
// of 16 reporting Alloc-IDs from BURST_LEAD cycles before the tick, so its input FIFO is full when the
// tick comes. The report buffer then holds one report of each of 32 other Alloc-IDs, taken after the
// port's last list, so every record of the burst is applied by a read and a write of its word. A quiet
// round takes no record near the tick. Rounds 0 and 1 activate and rounds 2 and 3 modify, each pair a
// quiet round and then a burst round.
//
// The cycles from the tick to the level of 0 are checked against 2,064 + 64 x E + (16 + W) x C, with
// W = COMMIT_RECORD_WAIT in burst rounds and 0 in quiet ones. The order of service is taken from the
// order in which the levels reach 0. Ports that may have emptied in either order between two reads are
// both given the later position, so C is never below the true count.
class sgn_test_commit_after_burst extends sgn_buffer_test;
  localparam int unsigned COMMIT_RECORD_WAIT = 98;  // cycles per commit served
  localparam int unsigned WALK_CYCLES = 2_064;
  localparam int unsigned ENTRY_CYCLES = 64;
  localparam int unsigned COMMIT_CYCLES = 16;
  localparam int unsigned FIRST_CUTOFF = 14_000;  // past the longest bound plus WALK_LEAD
  localparam int unsigned HELD = 32;  // report buffer entries of a port
  localparam int unsigned BURSTING = 16;
  localparam int unsigned BURST_USAGE = 48;
  localparam int unsigned BURST_REPORTS = 24;
  localparam int unsigned BURST_LEAD = 48;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned MEASURE_LIMIT = 30_000;
  localparam int unsigned CHECKED = 4;  // words of each set read per port and round

  sgn_alloc_spec held[NUM_PORTS][$];
  sgn_alloc_spec bursting[NUM_PORTS][$];
  sgn_alloc_spec committed[2][NUM_PORTS][$];
  int unsigned empty_after[ROUNDS][NUM_PORTS];
  int unsigned served_up_to[ROUNDS][NUM_PORTS];
  int unsigned by_rank[ROUNDS][NUM_PORTS];  // cycles of the k-th port to empty

  function new(sgn_env env);
    super.new("commit_after_burst", env);
    period = 48_000;
    cycle_limit = longint'(ROUNDS + 8) * period + 400_000;
  endfunction

  function bit burst_round(int unsigned round);
    return round % 2 == 1;
  endfunction

  function string round_name(int unsigned round);
    string kind;
    string entries;
    kind = burst_round(round) ? "burst" : "quiet";
    entries = (round < 2) ? "activations" : "modifies";
    return {kind, " ", entries};
  endfunction

  function int unsigned bound(int unsigned commits, int unsigned wait_cycles);
    return WALK_CYCLES + ENTRY_CYCLES * SHADOW_DEPTH * commits + (COMMIT_CYCLES + wait_cycles) * commits;
  endfunction

  function sgn_alloc_spec reporting_spec(int unsigned port, int unsigned local_index);
    sgn_alloc_spec spec;
    spec = make_spec(port, local_index, local_index / 4, SVC_ASSURED, 1, $urandom_range(300, 60),
                     $urandom_range(8, 2));
    return spec;
  endfunction

  function void draw_timing(sgn_alloc_spec spec);
    int unsigned si_max;
    int unsigned offset;
    si_max = $urandom_range(16, 2);
    offset = $urandom_range(si_max, 1);
    spec.ctx.si_max = SI_W'(si_max);
    spec.ctx.si_min = SI_W'(si_max);
    spec.ctx.offset = SI_W'(offset);
    spec.ctx.range = RANGE_W'($urandom_range((si_max - offset > 2) ? 2 : si_max - offset, 0));
    spec.ctx.ab_min = BYTES_W'($urandom_range(400, 40));
  endfunction

  // STAGING
  task stage_round(int unsigned round);
    commit_op_e op;
    op = (round < 2) ? COMMIT_ACTIVATE : COMMIT_MODIFY;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      bit [FRAME_W-1:0] target;
      target = env.model.list_frame[p] + 1'b1;
      foreach (committed[round%2][p][i]) begin
        sgn_alloc_spec spec;
        bit accepted;
        spec = committed[round%2][p][i];
        if (op == COMMIT_MODIFY) draw_timing(spec);
        env.stage(op, spec.alloc_id(), spec.ctx, 0, accepted, 1, target);
        if (!accepted)
          fail($sformatf("test setup: op %0d of alloc 0x%03h for list %0d refused", op, spec.alloc_id(), target));
      end
    end
  endtask

  // REPORT BUFFERS
  // One report of each held Alloc-ID once the port's list is out, so the buffer stays full until the next
  // job takes them along. Burst and committed words are read back while those reports are held.
  task fill_buffers(int unsigned round);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      sgn_alloc_spec picked[$];
      wait_list(p, FRAME_W'(env.framer[p].last_frame + 1'b1));
      foreach (held[p][i])
        env.framer[p].inject_early(report_record(held[p][i].alloc_id(), $urandom_range(4_000),
                                                 env.framer[p].last_frame));
      wait_early_taken(p);
      env.model.apply_records(p);

      for (int unsigned i = 0; i < CHECKED; i++) begin
        picked.push_back(bursting[p][$urandom_range(BURSTING - 1)]);
        if (round > 0) picked.push_back(committed[0][p][$urandom_range(SHADOW_DEPTH - 1)]);
        if (round > 1) picked.push_back(committed[1][p][$urandom_range(SHADOW_DEPTH - 1)]);
      end
      foreach (picked[i]) env.check_alloc_state(p, picked[i].local_index);
    end
  endtask

  // BURST
  task offer_burst();
    if (env.now() + BURST_LEAD > env.framer[0].next_tick_cycle)
      fail($sformatf("test setup: burst ready only %0d cycles before the tick",
                     env.framer[0].next_tick_cycle - env.now()));
    env.wait_until(env.framer[0].next_tick_cycle - BURST_LEAD);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      bit [FRAME_W-1:0] frame;
      frame = env.framer[p].last_frame;
      for (int unsigned i = 0; i < BURST_USAGE; i++)
        env.framer[p].inject_early(usage_record(bursting[p][i%BURSTING].alloc_id(), $urandom_range(300, 1),
                                                ($urandom_range(1) == 0) ? 0 : $urandom_range(40, 1), frame));
      for (int unsigned i = 0; i < BURST_REPORTS; i++)
        env.framer[p].inject(report_record(bursting[p][(5*i)%BURSTING].alloc_id(), $urandom_range(6_000), frame));
    end
  endtask

  // Drops what the port has not yet offered. A record on the stream stays there until it is taken.
  function void end_burst(int unsigned port);
    sgn_framer framer;
    framer = env.framer[port];
    while (framer.early_usage.size() > ((framer.usage_valid && framer.usage_early) ? 1 : 0))
      void'(framer.early_usage.pop_back());
    while (framer.report_queue.size() > ((framer.report_valid && !framer.report_early) ? 1 : 0))
      void'(framer.report_queue.pop_back());
  endfunction

  function int unsigned taken_since(int unsigned port, longint unsigned cycle);
    int unsigned count;
    count = 0;
    foreach (env.framer[port].taken_log[i]) if (env.framer[port].taken_log[i].cycle >= cycle) count++;
    return count;
  endfunction

  // MEASUREMENT
  task measure(int unsigned round);
    longint unsigned tick;
    longint unsigned last_busy[NUM_PORTS];
    longint unsigned empty_at[NUM_PORTS];
    int unsigned level[NUM_PORTS];
    bit full[NUM_PORTS];
    bit [NUM_PORTS-1:0] waiting;
    int unsigned order[$];
    int unsigned wait_cycles;
    int unsigned worst;
    int unsigned worst_port;

    tick = env.framer[0].next_tick_cycle;
    if (env.now() + 4 > tick)
      fail($sformatf("test setup: round %0d set up only %0d cycles before its tick", round, tick - env.now()));
    foreach (env.framer[p])
      if (env.framer[p].next_tick_cycle != tick) fail($sformatf("test setup: port %0d ticks apart from port 0", p));
    env.wait_until(tick - 4);
    while (env.ctrl.cb.cycle < tick) @(env.ctrl.cb);
    foreach (env.framer[p]) begin
      full[p] = (env.port_vif[p].cb.usg_ready === 1'b0);
      end_burst(p);
    end

    // STAGE of every port in turn, with no AXI delays
    env.axi.max_delay_ar = 0;
    env.axi.max_delay_r = 0;
    waiting = '1;
    foreach (level[p]) begin
      level[p] = SHADOW_DEPTH;
      last_busy[p] = tick;
      empty_at[p] = tick + MEASURE_LIMIT;
    end
    while (waiting != 0 && env.ctrl.cb.cycle < tick + MEASURE_LIMIT) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        bit [AXI_DATA_W-1:0] data;
        longint unsigned start;
        int unsigned seen;
        if (!waiting[p]) continue;
        start = env.ctrl.cb.cycle;
        env.read_reg(port_reg(p, PREG_STAGE), data);
        seen = data[SHADOW_CNT_W-1:0];
        if (seen > level[p])
          fail($sformatf("round %0d port %0d: STAGE level rose from %0d to %0d after the tick", round, p, level[p],
                         seen));
        level[p] = seen;
        if (seen != 0) begin
          last_busy[p] = start;
        end else begin
          empty_at[p] = env.ctrl.cb.cycle;
          waiting[p] = 0;
        end
      end
    end
    env.axi.max_delay_ar = 3;
    env.axi.max_delay_r = 3;
    foreach (level[p])
      if (waiting[p])
        fail($sformatf("round %0d port %0d: STAGE level still %0d %0d cycles after the tick", round, p, level[p],
                       MEASURE_LIMIT));

    // Position in the order of service and the bound
    wait_cycles = burst_round(round) ? COMMIT_RECORD_WAIT : 0;
    worst = 0;
    worst_port = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int unsigned commits;
      int unsigned limit;
      commits = 0;
      for (int unsigned q = 0; q < NUM_PORTS; q++) if (last_busy[q] < empty_at[p]) commits++;
      empty_after[round][p] = int'(empty_at[p] - tick);
      served_up_to[round][p] = commits;
      limit = bound(commits, wait_cycles);
      $display("INFO: round %0d %s port %0d: empty %0d cycles after the tick (nonzero at %0d), C %0d, E %0d, bound %0d, input FIFO full at the tick %0b, %0d records taken after it",
               round, round_name(round), p, empty_after[round][p], last_busy[p] - tick, commits,
               commits * SHADOW_DEPTH, limit, full[p], taken_since(p, tick));
      if (empty_after[round][p] > limit)
        fail($sformatf("round %0d port %0d: entries left the shadow FIFO %0d cycles after the tick, bound %0d at C %0d and W %0d",
                       round, p, empty_after[round][p], limit, commits, wait_cycles));
      if (burst_round(round) && !full[p])
        fail($sformatf("test setup: round %0d port %0d: input FIFO not full at the tick", round, p));
      if (empty_after[round][p] > worst) begin
        worst = empty_after[round][p];
        worst_port = p;
      end
      order.push_back(p);
    end
    order.sort(p) with (empty_at[p]);
    foreach (order[k]) by_rank[round][k] = empty_after[round][order[k]];
    $display("RESULT: commit_after_burst round %0d %s: worst tick to empty %0d cycles on port %0d (C %0d), bound %0d",
             round, round_name(round), worst, worst_port, served_up_to[round][worst_port],
             bound(served_up_to[round][worst_port], wait_cycles));
  endtask

  // Wait that the burst adds at each position of the order, against the quiet round before it, and the
  // W that the bound would need in the burst rounds.
  function void report_wait();
    int unsigned worst_quiet[NUM_PORTS];
    int unsigned worst_burst[NUM_PORTS];
    int unsigned worst_added;
    int unsigned worst_position;
    int needed;
    string quiet_text;
    string burst_text;
    worst_added = 0;
    worst_position = 1;
    needed = 0;
    foreach (worst_quiet[p]) begin
      worst_quiet[p] = 0;
      worst_burst[p] = 0;
    end
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      string added_text;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (burst_round(round)) begin
          int slack;
          int unsigned commits;
          commits = served_up_to[round][p];
          if (empty_after[round][p] > worst_burst[p]) worst_burst[p] = empty_after[round][p];
          slack = int'(empty_after[round][p]) - int'(bound(commits, 0));
          if (slack > 0 && (slack + int'(commits) - 1) / int'(commits) > needed)
            needed = (slack + int'(commits) - 1) / int'(commits);
        end else if (empty_after[round][p] > worst_quiet[p]) begin
          worst_quiet[p] = empty_after[round][p];
        end
      end
      if (!burst_round(round)) continue;
      added_text = "";
      for (int unsigned k = 0; k < NUM_PORTS; k++) begin
        int added;
        added = int'(by_rank[round][k]) - int'(by_rank[round-1][k]);
        added_text = {added_text, $sformatf(" %0d", added)};
        if (added > 0 && (added + int'(k)) / int'(k + 1) > int'(worst_added)) begin
          worst_added = (added + k) / (k + 1);
          worst_position = k + 1;
        end
      end
      $display("RESULT: commit_after_burst round %0d against round %0d, cycles added at positions 1 to %0d:%s", round,
               round - 1, NUM_PORTS, added_text);
    end
    quiet_text = "";
    burst_text = "";
    foreach (worst_quiet[p]) begin
      quiet_text = {quiet_text, $sformatf(" %0d", worst_quiet[p])};
      burst_text = {burst_text, $sformatf(" %0d", worst_burst[p])};
    end
    $display("RESULT: commit_after_burst worst tick to empty per port, quiet:%s", quiet_text);
    $display("RESULT: commit_after_burst worst tick to empty per port, burst:%s", burst_text);
    $display("RESULT: commit_after_burst burst adds at most %0d cycles per commit served (at C %0d), bound met with W of %0d, COMMIT_RECORD_WAIT %0d",
             worst_added, worst_position, needed, COMMIT_RECORD_WAIT);
  endfunction

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    sgn_alloc_spec reporting[NUM_PORTS][$];

    env.start();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_cfg_t cfg;
      cfg = plain_cfg(FIRST_CUTOFF + p * JOB_BUDGET, FIRST_CUTOFF + (p + 1) * JOB_BUDGET);
      env.write_port_cfg(p, cfg, 1);
      for (int unsigned i = 0; i < HELD; i++) held[p].push_back(reporting_spec(p, i));
      for (int unsigned i = HELD; i < HELD + BURSTING; i++) bursting[p].push_back(reporting_spec(p, i));
      for (int unsigned set = 0; set < 2; set++)
        for (int unsigned i = 0; i < SHADOW_DEPTH; i++) begin
          sgn_alloc_spec spec;
          int unsigned local_index;
          local_index = HELD + BURSTING + set * SHADOW_DEPTH + i;
          spec = sgn_alloc_spec::fixed(p, local_index, local_index, 0, 100, 8, 8, 0);
          draw_timing(spec);
          committed[set][p].push_back(spec);
        end
      foreach (held[p][i]) reporting[p].push_back(held[p][i]);
      foreach (bursting[p][i]) reporting[p].push_back(bursting[p][i]);
      env.framer[p].ungated = 1;
      env.framer[p].keep_taken = 1;
      first[p] = FRAME_W'($urandom);
    end
    // Staging waits out the commits of all eight ports after each tick
    env.tick_guard_after = bound(NUM_PORTS, COMMIT_RECORD_WAIT);
    start_ports('1, 0, first);
    provision_ports('1, reporting);

    // A frame whose report frame follows every activation, then the rounds
    wait_ticks(0, 1);
    stage_round(0);
    fill_buffers(0);
    env.check_port_registers();
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      measure(round);
      if (round + 1 == ROUNDS) break;
      stage_round(round + 1);
      fill_buffers(round + 1);
      env.check_port_registers();
      if (burst_round(round + 1)) offer_burst();
    end
    report_wait();
    env.finish(HELD + BURSTING + 2 * SHADOW_DEPTH);
  endtask
endclass

// DISPATCH
function automatic sgn_test make_commit_wait_test(string name, sgn_env env);
  case (name)
    "commit_after_burst": begin
      sgn_test_commit_after_burst chosen = new(env);
      return chosen;
    end
    default: return null;
  endcase
endfunction
