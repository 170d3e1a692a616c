// STAT_READBACK
class sgn_test_stat_readback extends sgn_fixed_test;
  int unsigned steady_frames = 10;
  int unsigned ports = 4;
  int unsigned overloaded = 3;

  typedef longint unsigned granted_row_t[ALLOCS_PER_PORT];
  typedef int unsigned misses_row_t[ALLOCS_PER_PORT];

  // Statistics after every list of each port, row 0 before the first
  granted_row_t granted_after[NUM_PORTS][$];
  misses_row_t misses_after[NUM_PORTS][$];

  typedef struct {
    int unsigned port;
    int unsigned local_index;
    int unsigned first;  // lists whose first beat came before the command
    int unsigned last;  // lists whose cutoff came before the response
    stat_word_t seen;
    longint unsigned issued;
  } stat_read_t;
  stat_read_t reads[$];

  sgn_alloc_spec specs[NUM_PORTS][$];
  bit stop_reads;
  bit reader_done;
  bit bystander_done;
  int unsigned bystander_reads;
  bit stop_rows;
  bit words_stable;
  int unsigned word_reads;
  int unsigned reads_in_seal[NUM_PORTS];

  function new(sgn_env env);
    super.new("stat_readback", env);
    period = 16_000;
    cycle_limit = 900_000;
  endfunction

  // Lists of a port that have begun to stream, counted from reset.
  function int unsigned lists_started(int unsigned port);
    return env.framer[port].lists_received + (env.framer[port].in_list() ? 1 : 0);
  endfunction

  function int unsigned cutoffs_by(int unsigned port, longint unsigned cycle);
    int unsigned count;
    count = 0;
    foreach (env.model.cutoff_cycles[port][i]) if (env.model.cutoff_cycles[port][i] <= cycle) count++;
    return count;
  endfunction

  // The model replays a port when its list arrives, so each new list gives one row.
  task snapshot();
    foreach (granted_after[p]) begin
      granted_after[p].push_back(env.model.granted[p]);
      misses_after[p].push_back(env.model.misses[p]);
    end
    while (!stop_rows) begin
      @(env.ctrl.cb);
      foreach (granted_after[p]) begin
        while (granted_after[p].size() <= env.framer[p].lists_received) begin
          granted_after[p].push_back(env.model.granted[p]);
          misses_after[p].push_back(env.model.misses[p]);
        end
      end
    end
  endtask

  task read_stat(int unsigned port, int unsigned local_index);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    bit [AXI_DATA_W-1:0] data;
    stat_read_t item;
    item.port = port;
    item.local_index = local_index;
    item.issued = env.now();
    item.first = lists_started(port);
    env.write_reg(REG_IND_CMD, {18'd0, IND_STATISTICS, alloc_id_of(PORT_W'(port), LOCAL_W'(local_index))});
    item.last = cutoffs_by(port, env.now() + 8);
    value = '0;
    for (int unsigned i = 0; i < IND_WORDS; i++) begin
      env.read_reg(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), data);
      value[i*AXI_DATA_W+:AXI_DATA_W] = data;
    end
    item.seen = stat_word_t'(value[STAT_W-1:0]);
    if (item.last > item.first) reads_in_seal[port]++;
    reads.push_back(item);
  endtask

  // Context and request words hold still once provisioning is over.
  task read_word(int unsigned port, int unsigned local_index);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    bit [ALLOC_W-1:0] alloc_id;
    alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(local_index));
    if ($urandom_range(1) == 1) begin
      env.read_indirect(IND_CONTEXT, alloc_id, (CONTEXT_W + 31) / 32, value);
      if (context_t'(value[CONTEXT_W-1:0]) != env.model.ctx[port][local_index])
        fail($sformatf("port %0d alloc 0x%03h: context 0x%0h, expected 0x%0h", port, alloc_id, value[CONTEXT_W-1:0],
                       env.model.ctx[port][local_index]));
    end else begin
      env.read_indirect(IND_REQUEST, alloc_id, (REQUEST_W + 31) / 32, value);
      if (request_t'(value[REQUEST_W-1:0]) != env.model.request[port][local_index])
        fail($sformatf("port %0d alloc 0x%03h: request word 0x%0h, expected 0x%0h", port, alloc_id,
                       value[REQUEST_W-1:0], env.model.request[port][local_index]));
    end
    word_reads++;
  endtask

  task reader();
    while (!stop_reads) begin
      int unsigned port;
      sgn_alloc_spec spec;
      port = $urandom_range(ports - 1);
      spec = specs[port][$urandom_range(specs[port].size() - 1)];
      if (words_stable && $urandom_range(3) == 0) read_word(port, spec.local_index);
      else read_stat(port, spec.local_index);
    end
    reader_done = 1;
  endtask

  // Register reads that go on while an indirect command waits for its word.
  task bystander();
    while (!stop_reads) begin
      bit [AXI_DATA_W-1:0] data;
      int unsigned port;
      port = $urandom_range(ports - 1);
      case ($urandom_range(4))
        0: begin
          env.read_reg(REG_STATUS, data);
          if (data[0] != 1'b1 || data[AXI_DATA_W-1:2] != '0)
            fail($sformatf("STATUS 0x%08h during indirect reads", data));
        end
        1: begin
          env.read_reg(REG_ID, data);
          if (data != BLOCK_ID) fail($sformatf("ID 0x%08h during indirect reads", data));
        end
        2: begin
          env.read_reg(port_reg(port, PREG_CAPACITY), data);
          if (data != AXI_DATA_W'(env.model.cfg_now[port].capacity))
            fail($sformatf("CAPACITY[%0d] 0x%08h during indirect reads", port, data));
        end
        3: begin
          env.read_reg(port_reg(port, PREG_MIN_GRANT), data);
          if (data != AXI_DATA_W'(env.model.cfg_now[port].min_grant))
            fail($sformatf("MIN_GRANT[%0d] 0x%08h during indirect reads", port, data));
        end
        default: begin
          env.read_reg(REG_PORT_ENABLE, data);
          if (data != AXI_DATA_W'(env.enabled)) fail($sformatf("PORT_ENABLE 0x%08h during indirect reads", data));
        end
      endcase
      bystander_reads++;
      env.wait_cycles($urandom_range(80, 20));
    end
    bystander_done = 1;
  endtask

  // A read returns the word after some list between the last one seen streaming before the command and the
  // last one whose cutoff came before the response. Misses are counted as the calendar drains the job's
  // inserts, which ends before the next job of the port starts, so they may lag by one list.
  function void check_reads();
    int unsigned exact;
    exact = 0;
    foreach (reads[r]) begin
      stat_read_t item;
      bit granted_ok;
      bit misses_ok;
      int unsigned low;
      string text;
      item = reads[r];
      if (item.last >= granted_after[item.port].size()) begin
        fail($sformatf("read %0d of port %0d: list %0d never arrived", r, item.port, item.last));
        continue;
      end
      granted_ok = 0;
      misses_ok = 0;
      text = "";
      low = (item.first > 0) ? item.first - 1 : 0;
      for (int unsigned j = low; j <= item.last; j++) begin
        if (j >= item.first) begin
          granted_ok |= (item.seen.granted == COUNTER_W'(granted_after[item.port][j][item.local_index]));
          text = {text, $sformatf(" %0d", granted_after[item.port][j][item.local_index])};
        end
        misses_ok |= (item.seen.misses == MISS_W'(misses_after[item.port][j][item.local_index]));
      end
      if (item.first == item.last) exact++;
      if (!granted_ok || !misses_ok || item.seen.used != '0 || item.seen.idle != '0)
        fail({$sformatf("port %0d alloc 0x%03h read at cycle %0d after lists %0d to %0d: ", item.port,
                        alloc_id_of(PORT_W'(item.port), LOCAL_W'(item.local_index)), item.issued, item.first,
                        item.last),
              $sformatf("granted %0d used %0d idle %0d misses %0d, expected granted one of%s, misses %0d to %0d",
                        item.seen.granted, item.seen.used, item.seen.idle, item.seen.misses, text,
                        misses_after[item.port][low][item.local_index],
                        misses_after[item.port][item.last][item.local_index])});
    end
    $display("INFO: %0d statistics reads, %0d with one defined value, %0d context and request reads, %0d other reads",
             reads.size(), exact, word_reads, bystander_reads);
  endfunction

  virtual task run();
    bit [FRAME_W-1:0] first[NUM_PORTS];
    int unsigned onu_ids[$];
    int unsigned missed;

    env.start();
    env.axi.max_delay_aw = 0;
    env.axi.max_delay_w = 0;
    env.axi.max_delay_b = 0;
    env.axi.max_delay_ar = 0;
    env.axi.max_delay_r = 1;
    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_ids.push_back(i);
    onu_ids.shuffle();

    // Port 0 seals long lists, port 3 is overloaded so that misses are counted every few frames
    for (int unsigned p = 0; p < ports; p++) begin
      port_cfg_t cfg;
      int unsigned count;
      int unsigned local_order[$];
      cfg = random_cfg();
      if (p == overloaded) begin
        cfg.capacity = BYTES_W'($urandom_range(12_000, 9_000));
        cfg.gtd_budget = cfg.capacity;
      end
      env.write_port_cfg(p, cfg, 1);
      count = (p == 0) ? 384 : (p == overloaded) ? 100 : 150;
      for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) local_order.push_back(i);
      local_order.shuffle();
      while (specs[p].size() < count) begin
        int unsigned onu;
        int unsigned profile;
        int unsigned per_onu;
        onu = onu_ids.pop_front();
        profile = $urandom_range(NUM_PROFILES - 1);
        per_onu = $urandom_range(6, 1);
        for (int unsigned i = 0; i < per_onu && specs[p].size() < count; i++) begin
          int unsigned si_max;
          int unsigned ab_min;
          si_max = (p == 0 || p == overloaded) ? 1 : $urandom_range(4, 1);
          ab_min = (p == overloaded) ? $urandom_range(250, 100) : $urandom_range(400, 16);
          specs[p].push_back(sgn_alloc_spec::fixed(p, local_order.pop_front(), onu, profile, ab_min, si_max, si_max,
                                                   0, $urandom_range(3) == 0));
        end
      end
      env.framer[p].ready_percent = $urandom_range(100, 60);
      first[p] = FRAME_W'($urandom);
    end

    start_ports(NUM_PORTS'((1 << ports) - 1), period / ports, first);
    fork
      snapshot();
      reader();
      bystander();
    join_none
    provision_ports(NUM_PORTS'((1 << ports) - 1), specs);
    wait_ticks(0, 2);
    words_stable = 1;
    $display("INFO: provisioning done at cycle %0d", env.now());
    wait_ticks(0, steady_frames);
    stop_reads = 1;
    wait (reader_done && bystander_done);
    env.finish(32);
    env.wait_cycles(4);
    stop_rows = 1;
    check_reads();

    missed = 0;
    foreach (env.model.misses[overloaded][a]) missed += env.model.misses[overloaded][a];
    for (int unsigned p = 0; p < ports; p++)
      $display("INFO: port %0d: %0d statistics reads met a seal", p, reads_in_seal[p]);
    if (reads_in_seal[0] < 20) fail($sformatf("only %0d reads met a seal of port 0", reads_in_seal[0]));
    if (missed == 0) fail($sformatf("port %0d counted no SImax miss", overloaded));
    $display("RESULT: stat_readback %0d reads, %0d met a seal, %0d misses on port %0d", reads.size(),
             reads_in_seal[0] + reads_in_seal[1] + reads_in_seal[2] + reads_in_seal[3], missed, overloaded);
  endtask
endclass

// JOB_QUEUE
class sgn_test_job_queue extends sgn_fixed_test;
  int unsigned measured_frames = 8;
  int unsigned spacing = 300;  // cycles between neighbouring cutoffs of the long jobs
  int unsigned tick_spacing = 1_500;
  int unsigned last_cutoff = 2_200;  // CUTOFF of the pair, whose tick comes last
  int unsigned long_ports[$] = '{5, 2, 6, 3};  // in cutoff order
  int unsigned pair_ports[$] = '{4, 7};  // one cutoff cycle after the long jobs, lower port first

  typedef bit [FRAME_W-1:0] frame_row_t[NUM_PORTS];

  function new(sgn_env env);
    super.new("job_queue", env);
    period = 16_000;
    cycle_limit = 1_000_000;
  endfunction

  virtual task run();
    sgn_alloc_spec specs[NUM_PORTS][$];
    bit [FRAME_W-1:0] first[NUM_PORTS];
    bit [NUM_PORTS-1:0] mask;
    int unsigned onu_ids[$];
    int unsigned order[$];
    int unsigned slot[NUM_PORTS];
    longint unsigned base;
    int unsigned most_waiting;
    bit [FRAME_W-1:0] frame_of[NUM_PORTS];
    frame_row_t measured[$];
    string text;

    env.start();
    env.scoreboard.keep_history = 1;
    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_ids.push_back(i);
    onu_ids.shuffle();
    order = long_ports;
    foreach (pair_ports[i]) order.push_back(pair_ports[i]);
    mask = '0;
    foreach (order[i]) begin
      mask[order[i]] = 1'b1;
      slot[order[i]] = (i < long_ports.size()) ? i : long_ports.size();
    end

    // Ticks far enough apart for each walk of 512 events to end before the next tick, and cutoffs that
    // fall a few hundred cycles apart inside the first long job
    foreach (order[i]) begin
      int unsigned p;
      int unsigned count;
      int unsigned cutoff;
      port_cfg_t cfg;
      p = order[i];
      cutoff = last_cutoff + (long_ports.size() - slot[p]) * (tick_spacing - spacing);
      cfg = random_cfg(cutoff, cutoff + 9_000);
      env.write_port_cfg(p, cfg, 1);
      count = (i < long_ports.size()) ? ALLOCS_PER_PORT : 96;
      for (int unsigned a = 0; a < count;) begin
        int unsigned onu;
        int unsigned profile;
        int unsigned per_onu;
        onu = onu_ids.pop_front();
        profile = $urandom_range(NUM_PROFILES - 1);
        per_onu = $urandom_range(4, 1);
        for (int unsigned k = 0; k < per_onu && a < count; k++, a++)
          specs[p].push_back(sgn_alloc_spec::fixed(p, a, onu, profile, $urandom_range(120, 16), 1, 1, 0,
                                                   $urandom_range(3) == 0));
      end
      specs[p].shuffle();
      env.scoreboard.miss_target_zero[p] = 1;
      // Cutoffs closer than JOB_BUDGET let the later walks stop the insert drain
      env.queue_expected[p] = -1;
      first[p] = FRAME_W'($urandom);
    end

    env.enable_ports(mask);
    base = env.now() + 2_000;
    foreach (order[i])
      env.framer[order[i]].start_ticks(base + slot[order[i]] * tick_spacing, first[order[i]], period);
    provision_ports(mask, specs);
    wait_ticks(long_ports[0], 2);

    // Seal order from JOB_CYCLES, read once every job of the frame has sealed
    most_waiting = 0;
    repeat (measured_frames) begin
      longint unsigned cutoff[$];
      longint unsigned sealed[$];
      wait_after_tick(pair_ports[0], last_cutoff + 4_500);
      if (env.framer[order[0]].last_tick_cycle > env.framer[pair_ports[0]].last_tick_cycle)
        fail("the next frame began before the seals of this one were read");
      foreach (order[i]) begin
        bit [AXI_DATA_W-1:0] job_cycles;
        int unsigned p;
        p = order[i];
        env.read_reg(port_reg(p, PREG_JOB_CYCLES), job_cycles);
        if (job_cycles[15:0] == 0) fail($sformatf("port %0d: JOB_CYCLES reads 0 after its job", p));
        cutoff.push_back(env.framer[p].last_tick_cycle + env.model.cfg_now[p].cutoff);
        sealed.push_back(cutoff[i] + job_cycles[15:0]);
        frame_of[p] = env.framer[p].last_frame + 1'b1;
      end
      for (int unsigned i = 1; i < order.size(); i++) begin
        if (sealed[i] <= sealed[i-1])
          fail($sformatf("port %0d list %0d sealed at cycle %0d, not after port %0d (cutoff %0d, sealed %0d)",
                         order[i], frame_of[order[i]], sealed[i], order[i-1], cutoff[i-1], sealed[i-1]));
      end

      // Jobs in the queue behind the running one at each cutoff
      foreach (cutoff[k]) begin
        int unsigned waiting;
        waiting = 0;
        for (int unsigned j = 0; j < k; j++) if (sealed[j] > cutoff[k]) waiting++;
        if (waiting > most_waiting) most_waiting = waiting;
      end
      measured.push_back(frame_of);
      text = "";
      foreach (order[i])
        text = {text, $sformatf(" port %0d +%0d/+%0d", order[i], cutoff[i] - cutoff[0], sealed[i] - cutoff[0])};
      $display("INFO: cutoff and seal after the first cutoff:%s", text);
    end
    env.finish(16);

    // Lists begin to stream in cutoff order
    foreach (measured[m]) begin
      for (int unsigned i = 1; i < order.size(); i++) begin
        sgn_grant_list earlier;
        sgn_grant_list later;
        earlier = list_of(order[i-1], measured[m][order[i-1]]);
        later = list_of(order[i], measured[m][order[i]]);
        if (earlier != null && later != null && later.first_valid_cycle <= earlier.first_valid_cycle)
          fail($sformatf("port %0d list %0d streamed at cycle %0d, not after port %0d list %0d at cycle %0d", order[i],
                         later.frame, later.first_valid_cycle, order[i-1], earlier.frame, earlier.first_valid_cycle));
      end
    end
    if (most_waiting < 3) fail($sformatf("at most %0d jobs were queued at once", most_waiting));
    $display("RESULT: job_queue %0d jobs queued at once, %0d spacing errors on port %0d", most_waiting,
             env.model.err_count[long_ports[1]][ERR_SPACING], long_ports[1]);
  endtask
endclass

// AXI_OVERLAP
class sgn_test_axi_overlap extends sgn_regs_test_base;
  int unsigned rounds = 40;

  typedef struct {
    bit [AXI_ADDR_W-1:0] address;
    bit [AXI_DATA_W-1:0] data;
    bit [3:0] strobe;
  } write_item_t;

  // Registers whose value the test knows, and the known indirect word
  bit [IND_WORDS*AXI_DATA_W-1:0] indirect_word;
  bit [NUM_ERRS-1:0] err_status[NUM_PORTS];
  int unsigned err_count[NUM_PORTS][NUM_ERRS];
  bit [AXI_ADDR_W-1:0] readable[$];
  bit [AXI_ADDR_W-1:0] quiet[$];  // read while the mixed writes go on
  bit [AXI_ADDR_W-1:0] busy[$];  // written in the mixed phase
  int unsigned overlapped_reads;
  int unsigned overlapped_writes;
  bit [FRAME_W-1:0] ticked_frame;

  function new(sgn_env env);
    super.new("axi_overlap", env);
    cycle_limit = 400_000;
    foreach (err_status[p]) begin
      err_status[p] = '0;
      foreach (err_count[p][c]) err_count[p][c] = 0;
    end
    indirect_word = '0;
  endfunction

  function bit is_port_reg(bit [AXI_ADDR_W-1:0] address, bit [7:0] offset, output int unsigned port);
    for (port = 0; port < NUM_PORTS; port++) if (address == port_reg(port, offset)) return 1;
    return 0;
  endfunction

  // EXPECTED VALUES
  function void expected_read(bit [AXI_ADDR_W-1:0] address, output bit [AXI_DATA_W-1:0] data,
                              output bit [1:0] response);
    int unsigned port;
    bit [AXI_ADDR_W-1:0] word;
    word = {address[AXI_ADDR_W-1:2], 2'b00};
    response = AXI_OKAY;
    data = '0;
    if (!is_defined(word)) begin
      response = AXI_SLVERR;
      return;
    end
    if (map[map_index[word]].access == ACCESS_WO) return;
    if (word == REG_ID) data = BLOCK_ID;
    else if (word == REG_STATUS) data = 32'h1;
    else if (word == REG_IRQ_STATUS) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++)
        data[p] = |(err_status[p] & shadow[port_reg(p, PREG_ERR_ENABLE)][NUM_ERRS-1:0]);
    end else if (word >= REG_IND_DATA0 && word < REG_IND_DATA0 + AXI_ADDR_W'(4 * IND_WORDS))
      data = indirect_word[((word - REG_IND_DATA0) >> 2)*AXI_DATA_W+:AXI_DATA_W];
    else if (is_port_reg(word, PREG_ERR_STATUS, port)) data = AXI_DATA_W'(err_status[port]);
    else if (is_port_reg(word, PREG_FRAME, port))
      data = env.model.ticked[port] ? {15'd0, 1'b1, env.model.list_frame[port]} : '0;
    else if (is_port_reg(word, PREG_STAGE, port))
      data = {env.model.last_target[port], 16'(env.model.shadow[port].size())};
    else if (is_port_reg(word, PREG_JOB_CYCLES, port)) data = '0;
    else if (map[map_index[word]].access == ACCESS_WC) begin
      for (int unsigned c = 0; c < NUM_ERRS; c++)
        if (is_port_reg(word, PREG_ERR_COUNT0 + 8'(4 * c), port)) data = AXI_DATA_W'(err_count[port][c]);
    end else data = shadow[word];
  endfunction

  // Effect of one write, applied in issue order. Returns the response the write must get.
  function bit [1:0] apply_write(write_item_t item);
    int unsigned port;
    bit [AXI_ADDR_W-1:0] word;
    reg_entry_t entry;
    bit [AXI_DATA_W-1:0] merged;
    word = {item.address[AXI_ADDR_W-1:2], 2'b00};
    if (!is_defined(word)) return AXI_SLVERR;
    entry = map[map_index[word]];
    if (word == REG_STAGE_CMD) begin
      // Only rejected commands are sent here, each flags ERR_COMMIT on its port
      port = item.data[ALLOC_W-1:LOCAL_W];
      err_status[port][ERR_COMMIT] = 1'b1;
      if (err_count[port][ERR_COMMIT] < 16'hFFFF) err_count[port][ERR_COMMIT]++;
      return AXI_SLVERR;
    end
    if (word == REG_IND_CMD) begin
      if (item.strobe != 4'hF || item.data[13:12] == 2'd3) return AXI_SLVERR;
      indirect_word = word_of(ind_space_e'(item.data[13:12]), item.data[ALLOC_W-1:0]);
      return AXI_OKAY;
    end
    if (is_port_reg(word, PREG_ERR_STATUS, port)) begin
      for (int unsigned b = 0; b < NUM_ERRS; b++) if (item.data[b] && item.strobe[b/8]) err_status[port][b] = 1'b0;
      return AXI_OKAY;
    end
    for (int unsigned c = 0; c < NUM_ERRS; c++) begin
      if (is_port_reg(word, PREG_ERR_COUNT0 + 8'(4 * c), port)) begin
        err_count[port][c] = 0;
        return AXI_OKAY;
      end
    end
    if (entry.access != ACCESS_RW) return AXI_OKAY;
    merged = strobe_merge(shadow[word], item.data, item.strobe) & entry.mask;
    if (entry.limit != 0 && merged > entry.limit) return AXI_SLVERR;
    shadow[word] = merged;
    return AXI_OKAY;
  endfunction

  function bit [IND_WORDS*AXI_DATA_W-1:0] word_of(ind_space_e space, bit [ALLOC_W-1:0] alloc_id);
    int unsigned port;
    int unsigned local_index;
    port = alloc_id[ALLOC_W-1:LOCAL_W];
    local_index = alloc_id[LOCAL_W-1:0];
    case (space)
      IND_CONTEXT: return (IND_WORDS * AXI_DATA_W)'(env.model.ctx[port][local_index]);
      IND_REQUEST: return (IND_WORDS * AXI_DATA_W)'(env.model.request[port][local_index]);
      default: return env.model.stat_word(port, local_index);
    endcase
  endfunction

  // KNOWN STATE
  task setup();
    sgn_alloc_spec spec;
    bit accepted;
    context_t ctx;

    // Activations committed by one tick of port 0, staged entries left waiting on ports 1 to 3
    env.enable_ports(8'h01);
    ticked_frame = FRAME_W'($urandom);
    for (int unsigned a = 0; a < 12; a++) begin
      spec = sgn_alloc_spec::fixed(0, a * 41 % ALLOCS_PER_PORT, 100 + a / 3, a % NUM_PROFILES, 40 + 13 * a, 2, 1, 1,
                                   a % 2 == 1);
      env.stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, 0, accepted, 1, ticked_frame + 1'b1);
    end
    tick_and_settle(0, ticked_frame);
    for (int unsigned p = 1; p < 4; p++) begin
      for (int unsigned n = 0; n <= p; n++) begin
        spec = sgn_alloc_spec::fixed(p, n, 10 * p + n, 0, 64, 8, 4, 2);
        env.stage(COMMIT_ACTIVATE, spec.alloc_id(), spec.ctx, 0, accepted, 1, FRAME_W'(1000 * p + 3 * n));
      end
    end
    foreach (env.model.stage_words[i]) shadow[REG_STAGE_WORD0 + AXI_ADDR_W'(4 * i)] = env.model.stage_words[i] &
        map[map_index[REG_STAGE_WORD0 + AXI_ADDR_W'(4 * i)]].mask;

    // Error counts differ per port, then every RW register gets a value of its own
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      repeat (p + 1) begin
        write_item_t item;
        item.address = REG_STAGE_CMD;
        item.data = stage_cmd_word(2'd3, alloc_id_of(PORT_W'(p), LOCAL_W'($urandom)), FRAME_W'($urandom));
        item.strobe = 4'hF;
        env.write_reg(item.address, item.data, apply_write(item));
      end
    end
    foreach (map[i]) begin
      write_item_t item;
      if (map[i].access != ACCESS_RW) continue;
      item.address = map[i].address;
      item.data = (map[i].limit != 0) ? $urandom_range(map[i].limit) : $urandom;
      item.strobe = 4'hF;
      env.write_reg(item.address, item.data, apply_write(item));
    end
    ctx = env.model.ctx[0][41];
    if (!ctx.active) fail("alloc 0x029 of port 0 was not activated by the tick");
    indirect_word = word_of(IND_STATISTICS, alloc_id_of(0, 41));
    env.write_reg(REG_IND_CMD, {18'd0, IND_STATISTICS, alloc_id_of(0, 41)});
    if (indirect_word == '0) fail("the indirect word used for the overlap reads is zero");

    // Registers with a known value
    readable.delete();
    foreach (map[i]) begin
      int unsigned port;
      if (map[i].access == ACCESS_WO) continue;
      if (is_port_reg(map[i].address, PREG_JOB_CYCLES, port) && port == 0) continue;
      readable.push_back(map[i].address);
    end
  endtask

  // RAW CHANNELS
  // Each address goes up right after the previous one is taken, so it waits while the read data of the
  // previous one is held back by rready.
  task read_stream(bit [AXI_ADDR_W-1:0] addresses[$], int unsigned max_gap, int unsigned max_hold);
    bit [AXI_DATA_W-1:0] expected[$];
    bit [1:0] expected_response[$];
    foreach (addresses[i]) begin
      bit [AXI_DATA_W-1:0] data;
      bit [1:0] response;
      expected_read(addresses[i], data, response);
      expected.push_back(data);
      expected_response.push_back(response);
    end
    env.axi.read_lock.get(1);
    fork
      begin
        foreach (addresses[i]) begin
          repeat ($urandom_range(max_gap)) @(axil.cb);
          axil.arvalid <= 1'b1;
          axil.araddr <= addresses[i];
          do @(axil.cb); while (!axil.cb.arready);
          axil.arvalid <= 1'b0;
          axil.araddr <= AXI_ADDR_W'($urandom);
        end
      end
      begin
        foreach (addresses[i]) begin
          int unsigned hold;
          hold = $urandom_range(max_hold);
          axil.rready <= 1'b0;
          while (!axil.cb.rvalid) @(axil.cb);
          repeat (hold) @(axil.cb);
          if (axil.arvalid && i + 1 < addresses.size()) overlapped_reads++;
          axil.rready <= 1'b1;
          do @(axil.cb); while (!axil.cb.rvalid);
          if (axil.cb.rdata != expected[i] || axil.cb.rresp != expected_response[i])
            fail($sformatf("overlapped read %0d of %s (0x%04h): data 0x%08h response %0d, expected 0x%08h response %0d",
                           i, name_of(addresses[i]), addresses[i], axil.cb.rdata, axil.cb.rresp, expected[i],
                           expected_response[i]));
        end
        axil.rready <= 1'b0;
      end
    join
    env.axi.read_lock.put(1);
  endtask

  // AW, W and B run on their own threads, each AW and W offered as soon as the one before it is taken.
  task write_stream(write_item_t items[$], int unsigned max_gap, int unsigned max_hold);
    bit [1:0] expected_response[$];
    foreach (items[i]) expected_response.push_back(apply_write(items[i]));
    env.axi.write_lock.get(1);
    fork
      begin
        foreach (items[i]) begin
          repeat ($urandom_range(max_gap)) @(axil.cb);
          axil.awvalid <= 1'b1;
          axil.awaddr <= items[i].address;
          do @(axil.cb); while (!axil.cb.awready);
          axil.awvalid <= 1'b0;
          axil.awaddr <= AXI_ADDR_W'($urandom);
        end
      end
      begin
        foreach (items[i]) begin
          repeat ($urandom_range(max_gap)) @(axil.cb);
          axil.wvalid <= 1'b1;
          axil.wdata <= items[i].data;
          axil.wstrb <= items[i].strobe;
          do @(axil.cb); while (!axil.cb.wready);
          axil.wvalid <= 1'b0;
          axil.wdata <= $urandom;
        end
      end
      begin
        foreach (items[i]) begin
          int unsigned hold;
          hold = $urandom_range(max_hold);
          axil.bready <= 1'b0;
          while (!axil.cb.bvalid) @(axil.cb);
          repeat (hold) @(axil.cb);
          if ((axil.awvalid || axil.wvalid) && i + 1 < items.size()) overlapped_writes++;
          axil.bready <= 1'b1;
          do @(axil.cb); while (!axil.cb.bvalid);
          if (axil.cb.bresp != expected_response[i])
            fail($sformatf("overlapped write %0d of 0x%08h strobe 0x%h to %s (0x%04h): response %0d, expected %0d",
                           i, items[i].data, items[i].strobe, name_of(items[i].address), items[i].address,
                           axil.cb.bresp, expected_response[i]));
        end
        axil.bready <= 1'b0;
      end
    join
    env.axi.write_lock.put(1);
  endtask

  function string name_of(bit [AXI_ADDR_W-1:0] address);
    bit [AXI_ADDR_W-1:0] word;
    word = {address[AXI_ADDR_W-1:2], 2'b00};
    return map_index.exists(word) ? map[map_index[word]].name : "undefined";
  endfunction

  // TRAFFIC
  function bit [AXI_ADDR_W-1:0] random_readable();
    bit [AXI_ADDR_W-1:0] address;
    case ($urandom_range(19))
      0: address = port_reg($urandom_range(NUM_PORTS - 1), 8'h8C + 8'(4 * $urandom_range(28)));
      1: address = 16'h1800 + AXI_ADDR_W'(4 * $urandom_range(16'h1FF));
      2: address = ($urandom_range(1) == 1) ? REG_STAGE_CMD : REG_IND_CMD;
      default: address = readable[$urandom_range(readable.size() - 1)];
    endcase
    return address | AXI_ADDR_W'($urandom_range(3));
  endfunction

  function write_item_t random_write(bit [AXI_ADDR_W-1:0] pool[$], bit mixed);
    write_item_t item;
    item.strobe = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
    item.data = $urandom;
    if (mixed) begin
      item.address = pool[$urandom_range(pool.size() - 1)];
      return item;
    end
    case ($urandom_range(15))
      0: item.address = port_reg($urandom_range(NUM_PORTS - 1), 8'h4C);
      1: begin
        item.address = REG_STAGE_CMD;
        item.data = stage_cmd_word(2'd3, ALLOC_W'($urandom), FRAME_W'($urandom));
        item.strobe = 4'hF;
      end
      2: begin
        item.address = REG_IND_CMD;
        item.data = {
          18'd0, 2'($urandom_range(3)), alloc_id_of(PORT_W'($urandom_range(1)), LOCAL_W'(41 * $urandom_range(11)))
        };
      end
      3: begin
        item.address = port_reg($urandom_range(NUM_PORTS - 1), PREG_CAPACITY);
        item.data = $urandom_range(MAX_CAPACITY + 2_000, MAX_CAPACITY - 2_000);
      end
      4: begin
        item.address = port_reg($urandom_range(NUM_PORTS - 1), PREG_GRANULE);
        item.data = $urandom_range(7);
      end
      5: item.address = port_reg($urandom_range(NUM_PORTS - 1), PREG_ERR_STATUS);
      6: item.address = port_reg($urandom_range(NUM_PORTS - 1), PREG_ERR_COUNT0 + 8'(4 * ERR_COMMIT));
      default: item.address = readable[$urandom_range(readable.size() - 1)];
    endcase
    item.address |= AXI_ADDR_W'($urandom_range(3));
    return item;
  endfunction

  function bit error_register(bit [AXI_ADDR_W-1:0] address, output int unsigned port);
    if (is_port_reg(address, PREG_ERR_STATUS, port) || is_port_reg(address, PREG_ERR_ENABLE, port)) return 1;
    for (int unsigned c = 0; c < NUM_ERRS; c++)
      if (is_port_reg(address, PREG_ERR_COUNT0 + 8'(4 * c), port)) return 1;
    return 0;
  endfunction

  // Registers written and registers read in the mixed traffic, with no read value that a write can change.
  function void split_registers(bit errors);
    busy.delete();
    quiet.delete();
    foreach (readable[i]) begin
      int unsigned port;
      bit is_error;
      is_error = error_register(readable[i], port);
      if (errors) begin
        if (readable[i] == REG_IRQ_ENABLE || (is_error && port < NUM_PORTS / 2)) busy.push_back(readable[i]);
        else if (readable[i] != REG_IRQ_STATUS) quiet.push_back(readable[i]);
      end else begin
        if (map[map_index[readable[i]]].access == ACCESS_RW && !is_error && $urandom_range(1) == 1)
          busy.push_back(readable[i]);
        else quiet.push_back(readable[i]);
      end
    end
  endfunction

  task check_all(string when);
    foreach (readable[i]) begin
      bit [AXI_DATA_W-1:0] data;
      bit [1:0] response;
      expected_read(readable[i], data, response);
      expect_read(readable[i], data, $sformatf("%s %s", name_of(readable[i]), when), response);
    end
  endtask

  virtual task run();
    bring_up();
    wait_init_done("reset");
    env.axi.max_delay_aw = 0;
    env.axi.max_delay_w = 0;
    env.axi.max_delay_b = 0;
    env.axi.max_delay_ar = 0;
    env.axi.max_delay_r = 0;
    setup();
    check_all("after setup");

    // Reads alone, then writes alone, each checked by plain reads afterwards
    for (int unsigned round = 0; round < rounds; round++) begin
      bit [AXI_ADDR_W-1:0] addresses[$];
      repeat ($urandom_range(24, 4)) addresses.push_back(random_readable());
      read_stream(addresses, round % 3, (round % 4 == 0) ? 0 : 12);
    end
    for (int unsigned round = 0; round < rounds; round++) begin
      write_item_t items[$];
      bit [AXI_ADDR_W-1:0] addresses[$];
      repeat ($urandom_range(16, 3)) items.push_back(random_write(readable, 0));
      write_stream(items, round % 3, (round % 4 == 0) ? 0 : 12);
      foreach (items[i]) addresses.push_back(items[i].address);
      read_stream(addresses, 0, 4);
    end
    check_all("after overlapped writes");

    // Writes to some registers while others are read: first the block's own registers, then the error
    // registers of ports 0 to 3 against those of ports 4 to 7, which share the path to the statistics unit
    for (int unsigned round = 0; round < 2 * rounds; round++) begin
      write_item_t items[$];
      bit [AXI_ADDR_W-1:0] addresses[$];
      if (round % rounds == 0) split_registers(round >= rounds);
      repeat ($urandom_range(16, 4)) items.push_back(random_write(busy, 1));
      repeat ($urandom_range(16, 4)) addresses.push_back(quiet[$urandom_range(quiet.size() - 1)]);
      fork
        write_stream(items, round % 2, 8);
        read_stream(addresses, round % 2, 8);
      join
    end
    check_all("after the mixed traffic");
    env.check_driver();
    $display("INFO: %0d reads and %0d writes offered while the one before was held", overlapped_reads,
             overlapped_writes);
    if (overlapped_reads < 100 || overlapped_writes < 50)
      fail($sformatf("only %0d reads and %0d writes overlapped the one before", overlapped_reads, overlapped_writes));
    $display("RESULT: axi_overlap %0d overlapped reads, %0d overlapped writes", overlapped_reads, overlapped_writes);
  endtask
endclass
