// CALENDAR NODE
typedef enum {
  NODE_IDLE,
  NODE_LINKED,
  NODE_DUE
} node_state_e;

typedef struct {
  node_state_e state;
  int unsigned slot;
  int unsigned booked;  // amount it added to its slot
  bit carry;
  bit missed;
  bit fixed_like;
  bit [FRAME_W-1:0] prev_service;
  bit [FRAME_W-1:0] deadline;
} cal_node_t;

// COUNTED MISS
typedef struct {
  int unsigned local_index;
  bit [FRAME_W-1:0] frame;
  bit [FRAME_W-1:0] activation_frame;
  context_t ctx;
} miss_event_t;

// PORT EVENTS
typedef enum {
  EVENT_TICK,
  EVENT_CONFIG
} port_event_e;

class sgn_port_event;
  port_event_e kind;
  longint unsigned cycle;
  bit [FRAME_W-1:0] list_frame;
  int unsigned walk_count;
  stage_entry_t commits[$];
  longint unsigned cutoff_cycle;
  longint unsigned deadline_cycle;
  port_cfg_t cfg;
endclass

// EXPECTED LIST
class sgn_job_result;
  int unsigned port;
  bit [FRAME_W-1:0] frame;
  grant_record_t records[$];
  port_cfg_t cfg;
  longint unsigned cutoff_cycle;
  longint unsigned deadline_cycle;
  bit [FRAME_W-1:0] skipped[$];  // jobs found skipped ahead of this one
  int unsigned carried;  // Alloc-IDs refused and carried to the next list
endclass

// CAPACITY LEDGER
class sgn_ledger;
  port_cfg_t cfg;
  int unsigned used;
  int unsigned records;
  bit onu_present[NUM_ONUS];
  bit alloc_present[ALLOCS_PER_PORT];
  bit flagged[ALLOCS_PER_PORT];
  int unsigned acc[ALLOCS_PER_PORT];
  int unsigned onu_order[$];
  int unsigned chain[NUM_ONUS][$];
  int unsigned burst_profile[NUM_ONUS];

  function void start(port_cfg_t cfg);
    foreach (onu_order[i]) begin
      foreach (chain[onu_order[i]][j]) begin
        alloc_present[chain[onu_order[i]][j]] = 0;
        flagged[chain[onu_order[i]][j]] = 0;
        acc[chain[onu_order[i]][j]] = 0;
      end
      chain[onu_order[i]].delete();
      onu_present[onu_order[i]] = 0;
    end
    onu_order.delete();
    this.cfg = cfg;
    used = 0;
    records = 0;
  endfunction

  // One allocation request, answered with the granted bytes.
  function bit request(int unsigned local_index, int unsigned onu, int unsigned profile, int unsigned bytes,
                       bit report, bit whole, output int unsigned granted);
    bit new_onu;
    bit new_alloc;
    int unsigned overhead;
    int unsigned report_bytes;
    int unsigned room;
    int unsigned avail;
    int unsigned take;

    granted = 0;
    new_onu = !onu_present[onu];
    new_alloc = !alloc_present[local_index];
    overhead = new_onu ? int'(cfg.overhead[profile]) : 0;
    report_bytes = (report && !flagged[local_index]) ? int'(cfg.report_bytes) : 0;
    room = int'(cfg.capacity) - used;

    if (new_alloc && records == MAX_RECORDS) return 0;
    if (new_onu && room < overhead + report_bytes + int'(cfg.min_grant)) return 0;
    if (room < overhead + report_bytes) return 0;
    avail = room - overhead - report_bytes;

    if (whole) begin
      if (bytes > avail || (bytes != 0 && bytes < int'(cfg.min_grant))) return 0;
      take = bytes;
    end else begin
      take = int'(round_down_granule(BYTES_W'((bytes < avail) ? bytes : avail), cfg.granule_log));
      if (bytes > 0 && take < int'(cfg.min_grant)) return 0;
    end

    used += overhead + report_bytes + take;
    acc[local_index] += take;
    if (report) flagged[local_index] = 1;
    if (new_alloc) begin
      alloc_present[local_index] = 1;
      chain[onu].push_back(local_index);
      records++;
    end
    if (new_onu) begin
      onu_present[onu] = 1;
      onu_order.push_back(onu);
      burst_profile[onu] = profile;
    end
    granted = take;
    return 1;
  endfunction

  // Bursts in order of first appearance, records in chain order, one overhead per burst.
  function void seal(int unsigned port, ref grant_record_t records_out[$]);
    int unsigned running;
    grant_record_t rec;
    running = 0;
    records_out.delete();
    foreach (onu_order[i]) begin
      int unsigned onu;
      onu = onu_order[i];
      running += int'(cfg.overhead[burst_profile[onu]]);
      foreach (chain[onu][j]) begin
        int unsigned local_index;
        local_index = chain[onu][j];
        rec = '0;
        rec.kind = REC_DATA;
        rec.alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(local_index));
        rec.onu_id = ONU_W'(onu);
        rec.start = BYTES_W'(running);
        rec.size = BYTES_W'(acc[local_index]);
        rec.profile = PROFILE_W'(burst_profile[onu]);
        rec.report = flagged[local_index];
        records_out.push_back(rec);
        running += acc[local_index] + (flagged[local_index] ? int'(cfg.report_bytes) : 0);
      end
    end
  endfunction
endclass

// REFERENCE MODEL
// Staging and ticks are applied as they happen. Commits, walks and jobs of a port are replayed in order
// when that port's next list arrives, so skipped jobs are learnt from the stream.
class sgn_ref_model;
  // SOFTWARE VIEW
  port_cfg_t cfg_now[NUM_PORTS];
  bit port_enabled[NUM_PORTS];
  stage_words_t stage_words;

  // STAGING AND TICKS
  bit ticked[NUM_PORTS];
  bit [FRAME_W-1:0] last_tick_frame[NUM_PORTS];
  bit [FRAME_W-1:0] list_frame[NUM_PORTS];
  stage_entry_t shadow[NUM_PORTS][$];
  bit [FRAME_W-1:0] last_target[NUM_PORTS];
  sgn_port_event events[NUM_PORTS][$];
  bit merge_next[NUM_PORTS];  // set by a test whose next tick finds the last commit still waiting
  longint unsigned cutoff_cycles[NUM_PORTS][$];

  // ENGINE STATE
  port_cfg_t cfg[NUM_PORTS];
  context_t ctx[NUM_PORTS][ALLOCS_PER_PORT];
  request_t request[NUM_PORTS][ALLOCS_PER_PORT];
  cal_node_t node[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned booked[NUM_PORTS][WHEEL_SLOTS];
  bit maps[NUM_PORTS][NUM_MAPS][ALLOCS_PER_PORT];
  longint unsigned granted[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned misses[NUM_PORTS][ALLOCS_PER_PORT];
  sgn_ledger ledger;

  // RESULTS
  int unsigned err_count[NUM_PORTS][NUM_ERRS];
  miss_event_t miss_log[NUM_PORTS][$];
  bit [FRAME_W-1:0] skipped[NUM_PORTS][$];
  int unsigned lists_expected[NUM_PORTS];
  int unsigned carries[NUM_PORTS];

  function new();
    ledger = new();
    reset();
  endfunction

  function void reset();
    foreach (cfg_now[p]) begin
      cfg_now[p] = default_port_cfg();
      cfg[p] = default_port_cfg();
      port_enabled[p] = 0;
      ticked[p] = 0;
      last_tick_frame[p] = '0;
      list_frame[p] = '0;
      shadow[p].delete();
      last_target[p] = '0;
      events[p].delete();
      merge_next[p] = 0;
      miss_log[p].delete();
      cutoff_cycles[p].delete();
      skipped[p].delete();
      lists_expected[p] = 0;
      carries[p] = 0;
      foreach (err_count[p][e]) err_count[p][e] = 0;
      foreach (booked[p][s]) booked[p][s] = 0;
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
        ctx[p][a] = '0;
        request[p][a] = '0;
        node[p][a] = '{state: NODE_IDLE, default: 0};
        granted[p][a] = 0;
        misses[p][a] = 0;
        for (int unsigned m = 0; m < NUM_MAPS; m++) maps[p][m][a] = 0;
      end
    end
    foreach (stage_words[i]) stage_words[i] = '0;
  endfunction

  // REGISTER WRITES
  // Scheduling registers reach the engine state in order with the port's ticks.
  function void write_port_cfg(int unsigned port, port_cfg_t value, longint unsigned cycle);
    sgn_port_event event_item;
    cfg_now[port] = value;
    event_item = new();
    event_item.kind = EVENT_CONFIG;
    event_item.cycle = cycle;
    event_item.cfg = value;
    events[port].push_back(event_item);
  endfunction

  // STAGING
  function bit stage_check(int unsigned port, bit [1:0] op, bit [FRAME_W-1:0] target, bit [3:0] strobe,
                           output string reason);
    context_t staged;
    staged = words_to_context(stage_words);
    reason = "";
    if (op == 2'd3) reason = "operation 3";
    else if (strobe != 4'hF) reason = "partial strobe";
    else if (shadow[port].size() == SHADOW_DEPTH) reason = "shadow FIFO full";
    else if (ticked[port] && frame_at_or_before(target, list_frame[port])) reason = "target already passed";
    else if (shadow[port].size() != 0 && frame_before(target, last_target[port]))
      reason = "target before the last staged one";
    else if (op != COMMIT_DEACTIVATE && !stage_params_valid(staged)) reason = "invalid parameters";
    return reason == "";
  endfunction

  function void stage_accept(int unsigned port, commit_op_e op, int unsigned local_index,
                             bit [FRAME_W-1:0] target);
    stage_entry_t entry;
    entry.op = op;
    entry.local_index = LOCAL_W'(local_index);
    entry.ctx = words_to_context(stage_words);
    entry.target = target;
    shadow[port].push_back(entry);
    last_target[port] = target;
  endfunction

  function void stage_reject(int unsigned port);
    err_count[port][ERR_COMMIT]++;
  endfunction

  // TICKS
  function bit tick(int unsigned port, bit [FRAME_W-1:0] frame, longint unsigned cycle);
    sgn_port_event event_item;
    sgn_port_event pending;
    bit [FRAME_W-1:0] next_list;
    int unsigned distance;
    if (!port_enabled[port]) return 0;

    event_item = new();
    event_item.kind = EVENT_TICK;
    event_item.cycle = cycle;
    next_list = frame + 1'b1;
    event_item.list_frame = next_list;
    event_item.cutoff_cycle = cycle + cfg_now[port].cutoff;
    event_item.deadline_cycle = cycle + cfg_now[port].deadline;
    event_item.walk_count = 1;
    if (ticked[port] && frame != FRAME_W'(last_tick_frame[port] + 1'b1)) begin
      err_count[port][ERR_TICK]++;
      distance = int'(FRAME_W'(next_list - list_frame[port]));
      event_item.walk_count = (distance < WHEEL_SLOTS) ? distance : WHEEL_SLOTS;
    end

    // Commit batch of this tick
    while (shadow[port].size() > 0 && frame_at_or_before(shadow[port][0].target, next_list))
      event_item.commits.push_back(shadow[port].pop_front());

    // A list not sealed by the next tick is late
    pending = null;
    for (int i = events[port].size() - 1; i >= 0; i--) begin
      if (events[port][i].kind == EVENT_TICK) begin
        pending = events[port][i];
        break;
      end
    end
    if (pending != null && pending.deadline_cycle > cycle) pending.deadline_cycle = cycle;

    // A commit that has not started merges into this tick's commit and walk
    if (merge_next[port] && pending != null) begin
      event_item.walk_count += pending.walk_count;
      if (event_item.walk_count > WHEEL_SLOTS) event_item.walk_count = WHEEL_SLOTS;
      for (int i = pending.commits.size() - 1; i >= 0; i--) event_item.commits.push_front(pending.commits[i]);
      pending.commits.delete();
      pending.walk_count = 0;
    end
    merge_next[port] = 0;

    ticked[port] = 1;
    last_tick_frame[port] = frame;
    list_frame[port] = next_list;
    events[port].push_back(event_item);
    cutoff_cycles[port].push_back(event_item.cutoff_cycle);
    lists_expected[port]++;
    return 1;
  endfunction

  // CALENDAR
  function void unbook(int unsigned port, int unsigned local_index);
    int unsigned slot;
    slot = node[port][local_index].slot;
    booked[port][slot] = (booked[port][slot] > node[port][local_index].booked) ?
        booked[port][slot] - node[port][local_index].booked : 0;
    node[port][local_index].booked = 0;
  endfunction

  function void link(int unsigned port, int unsigned local_index, int unsigned slot, int unsigned amount);
    booked[port][slot] += amount;
    node[port][local_index].state = NODE_LINKED;
    node[port][local_index].slot = slot;
    node[port][local_index].booked = amount;
  endfunction

  // First candidate that fits the budget, else the least booked, first on ties.
  function void place(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] base,
                      int unsigned range, int unsigned amount);
    int unsigned chosen;
    int unsigned least;
    chosen = slot_of(base);
    least = booked[port][chosen];
    for (int unsigned i = 0; i <= range; i++) begin
      int unsigned slot;
      slot = slot_of(base + FRAME_W'(i));
      if (booked[port][slot] + amount <= int'(cfg[port].gtd_budget)) begin
        chosen = slot;
        break;
      end
      if (booked[port][slot] < least) begin
        least  = booked[port][slot];
        chosen = slot;
      end
    end
    link(port, local_index, chosen, amount);
  endfunction

  function void count_miss(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] frame);
    if (misses[port][local_index] < (1 << MISS_W) - 1) misses[port][local_index]++;
    err_count[port][ERR_MISS]++;
    node[port][local_index].missed = 1;
    miss_log[port].push_back('{local_index: local_index, frame: frame,
                              activation_frame: request[port][local_index].activation_frame,
                              ctx: ctx[port][local_index]});
  endfunction

  function void clear_maps(int unsigned port, int unsigned local_index);
    for (int unsigned m = 0; m < NUM_MAPS; m++) maps[port][m][local_index] = 0;
  endfunction

  // COMMITS
  function void deactivate(int unsigned port, int unsigned local_index);
    ctx[port][local_index].active = 0;
    request[port][local_index] = '0;
    if (node[port][local_index].state == NODE_LINKED) unbook(port, local_index);
    node[port][local_index].state = NODE_IDLE;
    clear_maps(port, local_index);
  endfunction

  function void activate(int unsigned port, int unsigned local_index, context_t value,
                         bit [FRAME_W-1:0] frame);
    cal_node_t fresh;
    if (ctx[port][local_index].active) deactivate(port, local_index);
    value.active = 1;
    ctx[port][local_index] = value;
    request[port][local_index] = '0;
    request[port][local_index].activation_frame = frame;
    request[port][local_index].guard = 1;
    request[port][local_index].eligible = 1;
    granted[port][local_index] = 0;
    misses[port][local_index] = 0;

    fresh = '{state: NODE_IDLE, default: 0};
    fresh.fixed_like = fixed_like(value);
    fresh.prev_service = frame - value.offset;
    fresh.deadline = fresh.prev_service + value.si_max;
    node[port][local_index] = fresh;
    place(port, local_index, frame, value.range, booking_amount(value, cfg[port]));
  endfunction

  function void modify(int unsigned port, int unsigned local_index, context_t value, bit [FRAME_W-1:0] frame);
    context_t old;
    old = ctx[port][local_index];
    if (!old.active) begin
      err_count[port][ERR_COMMIT]++;
      return;
    end
    value.active = 1;
    ctx[port][local_index] = value;
    node[port][local_index].fixed_like = fixed_like(value);
    if (old.si_max == value.si_max && old.offset == value.offset) return;

    case (node[port][local_index].state)
      NODE_LINKED: begin
        bit [FRAME_W-1:0] moved;
        unbook(port, local_index);
        moved = frame_later(node[port][local_index].prev_service + value.offset, frame);
        link(port, local_index, slot_of(moved), booking_amount(value, cfg[port]));
        node[port][local_index].deadline = node[port][local_index].prev_service + value.si_max;
        if (frame_before(node[port][local_index].deadline, frame) && !node[port][local_index].missed)
          count_miss(port, local_index, frame);
      end
      NODE_DUE: node[port][local_index].deadline = node[port][local_index].prev_service + value.si_max;
      default: ;
    endcase
  endfunction

  function void commit(int unsigned port, stage_entry_t entry, bit [FRAME_W-1:0] frame);
    case (entry.op)
      COMMIT_ACTIVATE: activate(port, entry.local_index, entry.ctx, frame);
      COMMIT_MODIFY: modify(port, entry.local_index, entry.ctx, frame);
      default: if (ctx[port][entry.local_index].active) deactivate(port, entry.local_index);
    endcase
  endfunction

  // WALK
  // Walks count frames ending at the given one.
  function void walk(int unsigned port, bit [FRAME_W-1:0] frame, int unsigned count);
    bit walked[WHEEL_SLOTS];
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned slot;
      slot = slot_of(frame - FRAME_W'(i));
      walked[slot] = 1;
      booked[port][slot] = 0;
    end
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (node[port][a].state == NODE_LINKED && walked[node[port][a].slot]) begin
        node[port][a].state = NODE_DUE;
        if (!node[port][a].fixed_like) maps[port][MAP_DUE_OTHER][a] = 1;
        else if (node[port][a].missed || (int'(node[port][a].deadline) % WHEEL_SLOTS == node[port][a].slot))
          maps[port][MAP_DUE_CARRY][a] = 1;
        else maps[port][MAP_DUE_FIXED][a] = 1;
      end
    end
  endfunction

  // FIXED PASS
  function void visit(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] frame);
    context_t value;
    int unsigned bytes;
    value = ctx[port][local_index];
    if (!value.active) return;
    if (ledger.request(local_index, value.onu_id, value.profile, fixed_request_bytes(value, cfg[port]),
                       value.reporting, 1, bytes)) begin
      if (frame_before(node[port][local_index].deadline, frame) && !node[port][local_index].missed)
        count_miss(port, local_index, frame);
      node[port][local_index].prev_service = frame;
      node[port][local_index].deadline = frame + value.si_max;
      node[port][local_index].missed = 0;
      node[port][local_index].carry = 0;
      place(port, local_index, frame + value.offset, value.range, booking_amount(value, cfg[port]));
    end else begin
      carries[port]++;
      node[port][local_index].carry = 1;
      link(port, local_index, slot_of(frame + 1'b1), 0);
      if (frame_at_or_before(node[port][local_index].deadline, frame) && !node[port][local_index].missed)
        count_miss(port, local_index, frame);
    end
  endfunction

  function sgn_job_result run_job(int unsigned port, sgn_port_event tick_event);
    sgn_job_result result;
    bit [FRAME_W-1:0] frame;
    frame = tick_event.list_frame;
    result = new();
    result.port = port;
    result.frame = frame;
    result.cfg = cfg[port];
    result.cutoff_cycle = tick_event.cutoff_cycle;
    result.deadline_cycle = tick_event.deadline_cycle;
    result.carried = carries[port];

    ledger.start(cfg[port]);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (maps[port][MAP_DUE_CARRY][a]) begin
        maps[port][MAP_DUE_CARRY][a] = 0;
        visit(port, a, frame);
      end
    end
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (maps[port][MAP_DUE_FIXED][a]) begin
        maps[port][MAP_DUE_FIXED][a] = 0;
        visit(port, a, frame);
      end
    end

    ledger.seal(port, result.records);
    foreach (result.records[i]) granted[port][result.records[i].alloc_id[LOCAL_W-1:0]] += result.records[i].size;
    result.carried = carries[port] - result.carried;
    return result;
  endfunction

  // REPLAY
  // Frames skipped by a tick error are walked ahead of the commit and the list frame after it.
  function void apply_tick(int unsigned port, sgn_port_event tick_event);
    if (tick_event.walk_count > 1) walk(port, tick_event.list_frame - 1'b1, tick_event.walk_count - 1);
    foreach (tick_event.commits[i]) commit(port, tick_event.commits[i], tick_event.list_frame);
    if (tick_event.walk_count > 0) walk(port, tick_event.list_frame, 1);
  endfunction

  function void skip_job(int unsigned port, bit [FRAME_W-1:0] frame);
    err_count[port][ERR_SKIP]++;
    skipped[port].push_back(frame);
  endfunction

  function bit has_pending_list(int unsigned port, bit [FRAME_W-1:0] frame);
    foreach (events[port][i]) if (events[port][i].kind == EVENT_TICK && events[port][i].list_frame == frame) return 1;
    return 0;
  endfunction

  // Replays the port up to the job of the given list frame; earlier jobs with no list were skipped.
  function sgn_job_result expect_list(int unsigned port, bit [FRAME_W-1:0] frame);
    sgn_job_result result;
    bit [FRAME_W-1:0] passed[$];
    if (!has_pending_list(port, frame)) return null;
    forever begin
      sgn_port_event event_item;
      event_item = events[port].pop_front();
      if (event_item.kind == EVENT_CONFIG) begin
        cfg[port] = event_item.cfg;
        continue;
      end
      apply_tick(port, event_item);
      while (events[port].size() > 0 && events[port][0].kind == EVENT_CONFIG &&
             events[port][0].cycle < event_item.cutoff_cycle)
        cfg[port] = events[port].pop_front().cfg;
      if (event_item.list_frame == frame) begin
        result = run_job(port, event_item);
        result.skipped = passed;
        return result;
      end
      skip_job(port, event_item.list_frame);
      passed.push_back(event_item.list_frame);
    end
  endfunction

  // Replays what is left of a port once its stream is quiet; jobs with no list were skipped.
  function void finish_port(int unsigned port, ref bit [FRAME_W-1:0] unseen[$]);
    while (events[port].size() > 0) begin
      sgn_port_event event_item;
      event_item = events[port].pop_front();
      if (event_item.kind == EVENT_CONFIG) begin
        cfg[port] = event_item.cfg;
        continue;
      end
      apply_tick(port, event_item);
      skip_job(port, event_item.list_frame);
      unseen.push_back(event_item.list_frame);
    end
  endfunction

  // Spacing errors: a cutoff closer than one job budget after another enabled port's last cutoff.
  function void count_spacing_errors();
    longint unsigned all_cycles[$];
    int unsigned all_ports[$];
    int order[$];
    foreach (cutoff_cycles[p]) begin
      foreach (cutoff_cycles[p][i]) begin
        all_cycles.push_back(cutoff_cycles[p][i]);
        all_ports.push_back(p);
      end
    end
    foreach (all_cycles[i]) order.push_back(i);
    order.sort(index) with (all_cycles[index] * NUM_PORTS + all_ports[index]);
    foreach (order[k]) begin
      longint unsigned this_cycle;
      int unsigned this_port;
      this_cycle = all_cycles[order[k]];
      this_port  = all_ports[order[k]];
      for (int j = k - 1; j >= 0; j--) begin
        if (all_ports[order[j]] == this_port) continue;
        if (this_cycle - all_cycles[order[j]] < JOB_BUDGET) err_count[this_port][ERR_SPACING]++;
        break;
      end
    end
  endfunction

  // INDIRECT WORDS
  function bit [IND_WORDS*AXI_DATA_W-1:0] stat_word(int unsigned port, int unsigned local_index);
    stat_word_t value;
    value.granted = COUNTER_W'(granted[port][local_index]);
    value.used = '0;
    value.idle = '0;
    value.misses = MISS_W'(misses[port][local_index]);
    return (IND_WORDS * AXI_DATA_W)'(value);
  endfunction
endclass
