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
  longint unsigned due_mark;  // slots its port had walked when it became due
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
  EVENT_CONFIG,
  EVENT_RECORD
} port_event_e;

class sgn_port_event;
  port_event_e kind;
  longint unsigned cycle;
  bit [FRAME_W-1:0] list_frame;
  int unsigned walk_count;
  stage_entry_t commits[$];
  longint unsigned cutoff_cycle;
  longint unsigned deadline_cycle;
  longint unsigned commit_start;  // records taken before this cycle are applied ahead of the commits
  bit start_known;
  port_cfg_t cfg;
  bit restart_sn;
  bit restart_ranging;
  ingest_record_t record;
endclass

// SIMIN EVENT
typedef struct {
  bit linked;
  bit live;  // cleared by a deactivation, so the event sets no bit when it fires
  int unsigned slot;
  bit [FRAME_W-1:0] wanted;
} simin_node_t;

// DEMAND PASS VISIT
typedef struct {
  int unsigned local_index;
  int unsigned left;
  int unsigned guaranteed;
} demand_visit_t;

// OVER-BUDGET PLACEMENT
typedef enum {
  PLACE_ACTIVATION,
  PLACE_SERVED,
  PLACE_MOVE,
  PLACE_REBOOK
} placement_e;

typedef struct {
  int unsigned local_index;
  bit [FRAME_W-1:0] frame;  // list frame of the placement
  placement_e kind;
  int unsigned range;  // 0 for a move or a re-booking, which have one slot
  int unsigned slot;
  int unsigned booked;  // slot booking with this placement
} budget_event_t;

// FRAME ACTIVITY
// Counts of one port frame, from its tick to the next. An Alloc-ID counts once in due_or_reporting however
// many of the other counts it appears in.
typedef struct {
  longint unsigned tick_cycle;
  bit [FRAME_W-1:0] list_frame;
  int unsigned due_or_reporting;
  int unsigned due;  // SImax events walked, carried ones included
  int unsigned reports;  // reports accepted
  int unsigned standing;  // status-reporting Alloc-IDs with a nonzero request at the cutoff
  int unsigned reports_applied;
  int unsigned usage_applied;
  int unsigned visits;  // fixed and demand pass
  int unsigned fixed_services;  // fixed-like Alloc-IDs granted by the fixed pass
  int unsigned simax_inserts;  // served and carried
  int unsigned simin_walked;
  int unsigned simin_inserts;
  int unsigned surplus_grants;
  int unsigned records;
  int unsigned insert_runs;  // posted inserts of one kind into one slot, back to back
  int unsigned flushes;
  int unsigned allocs_granted;  // data records of the job
  int unsigned bursts;
} frame_activity_t;

// STATISTICS POINT
// Byte counters of one Alloc-ID after one update, in the order the updates were applied.
typedef struct {
  longint unsigned granted;
  longint unsigned used;
  longint unsigned idle;
} stat_point_t;

// STATE AT A MODIFY
typedef struct {
  int unsigned local_index;
  bit [FRAME_W-1:0] frame;
  int unsigned request;
  longint unsigned outstanding;
  longint unsigned granted;
} modify_point_t;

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
  int unsigned surplus[int unsigned];  // surplus bytes per local index
  int unsigned colorless[int unsigned];  // colorless bytes per companion local index
endclass

// REFERENCE MODEL
// Staging and ticks are applied as they happen. Commits, walks, records and jobs of a port are replayed in
// order when that port's next list arrives, so skipped jobs are learnt from the stream.
class sgn_ref_model;
  localparam longint unsigned AGED_SLOTS = 2 ** 14 + ALLOCS_PER_PORT;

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
  bit merge_next[NUM_PORTS];  // set by a test whose next tick finds the last commit and walk both not started
  longint unsigned cutoff_cycles[NUM_PORTS][$];

  // ENGINE STATE
  port_cfg_t cfg[NUM_PORTS];
  context_t ctx[NUM_PORTS][ALLOCS_PER_PORT];
  request_t request[NUM_PORTS][ALLOCS_PER_PORT];
  cal_node_t node[NUM_PORTS][ALLOCS_PER_PORT];
  simin_node_t simin[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned booked[NUM_PORTS][WHEEL_SLOTS];
  longint unsigned walked_slots[NUM_PORTS];
  bit maps[NUM_PORTS][NUM_MAPS][ALLOCS_PER_PORT];
  longint unsigned granted[NUM_PORTS][ALLOCS_PER_PORT];
  longint unsigned used[NUM_PORTS][ALLOCS_PER_PORT];
  longint unsigned idle[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned misses[NUM_PORTS][ALLOCS_PER_PORT];
  longint unsigned delta[NUM_PORTS][ALLOCS_PER_PORT][3];  // granted, used and idle since the last flush

  // NODE BYTES
  // Where the granted bytes of node-served fixed grants are. They count in granted above wherever they
  // are, so these only tell a test where a statistics read or a commit finds them. The walked-node table
  // is taken to hold every walked node, which the tests that use these keep true by provisioning fewer
  // Alloc-IDs than it has entries.
  longint unsigned node_bytes[NUM_PORTS][ALLOCS_PER_PORT];  // owned by the SImax node
  bit held[NUM_PORTS][ALLOCS_PER_PORT];  // node in the walked-node table
  bit node_served[NUM_PORTS][ALLOCS_PER_PORT];  // served from its node by the last job
  int unsigned job_inserts[NUM_PORTS][$];  // SImax inserts of the last job, in posting order
  int unsigned demand_visits[NUM_PORTS][$];  // Alloc-IDs read by the demand pass of the last job
  sgn_ledger ledger;
`ifdef SGN_TB_ALLOC_MODEL
  sgn_window_model window_model[NUM_PORTS];
  sgn_surplus_model surplus_model[NUM_PORTS];
`endif

  // RECORD ORDERING
  // A commit starts once the port's previous job has sealed and its inserts are linked, neither of which
  // is seen at the ports, so the start is taken to be the tick unless a test gives it. A record taken this
  // soon after a tick whose start was not given, and which commits its Alloc-ID, may be applied on either
  // side of the commit, which changes only the ERR_DROPPED count.
  int unsigned commit_window = 1_000;
  bit start_known[NUM_PORTS][ALLOCS_PER_PORT];
  longint unsigned commit_cycle[NUM_PORTS][ALLOCS_PER_PORT];
  bit committed[NUM_PORTS][ALLOCS_PER_PORT];

  // RESULTS
  int unsigned err_count[NUM_PORTS][NUM_ERRS];
  int unsigned dropped_slack[NUM_PORTS];
  miss_event_t miss_log[NUM_PORTS][$];
  budget_event_t budget_log[NUM_PORTS][$];
  bit [FRAME_W-1:0] skipped[NUM_PORTS][$];
  int unsigned lists_expected[NUM_PORTS];
  int unsigned carries[NUM_PORTS];
  int unsigned reports_applied[NUM_PORTS];
  int unsigned reports_accepted[NUM_PORTS];
  int unsigned usage_applied[NUM_PORTS];
  int unsigned usage_accepted[NUM_PORTS];
  int unsigned contenders[NUM_PORTS];
  int unsigned colorless_grants[NUM_PORTS];
  int unsigned colorless_cut[NUM_PORTS];  // colorless grants smaller than asked
  int unsigned notes_out_of_index[NUM_PORTS];  // lists whose fixed-pass notes pass a lower demand-pass note
  int unsigned polls[NUM_PORTS];
  int unsigned notes[NUM_PORTS];  // Alloc-IDs noted for the colorless pass
  int unsigned surplus_only_visits[NUM_PORTS];  // demand visits that are not due and make a contender
  int unsigned raised_to_min[NUM_PORTS];  // guaranteed requests lifted to the minimum grant
  ingest_record_t record_log[NUM_PORTS][$];
  bit keep_record_log;
  bit stat_watch[NUM_PORTS][ALLOCS_PER_PORT];  // keep every statistics point of these Alloc-IDs
  stat_point_t stat_history[NUM_PORTS][ALLOCS_PER_PORT][$];
  modify_point_t modify_log[NUM_PORTS][$];

  // ACTIVITY
  bit touched[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned touched_count[NUM_PORTS];
  bit frame_open[NUM_PORTS];
  frame_activity_t open_frame[NUM_PORTS];
  frame_activity_t activity[NUM_PORTS][$];
  bit run_open[NUM_PORTS];
  bit run_simin[NUM_PORTS];
  int unsigned run_slot[NUM_PORTS];

  function new();
    ledger = new();
`ifdef SGN_TB_ALLOC_MODEL
    foreach (window_model[p]) begin
      window_model[p] = new();
      surplus_model[p] = new();
    end
`endif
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
      budget_log[p].delete();
      run_open[p] = 0;
      cutoff_cycles[p].delete();
      skipped[p].delete();
      lists_expected[p] = 0;
      carries[p] = 0;
      dropped_slack[p] = 0;
      record_log[p].delete();
      modify_log[p].delete();
      frame_open[p] = 0;
      open_frame[p] = '{default: 0};
      touched_count[p] = 0;
      activity[p].delete();
      job_inserts[p].delete();
      demand_visits[p].delete();
      foreach (err_count[p][e]) err_count[p][e] = 0;
      foreach (booked[p][s]) booked[p][s] = 0;
      walked_slots[p] = 0;
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
        ctx[p][a] = '0;
        request[p][a] = '0;
        node[p][a] = '{state: NODE_IDLE, default: 0};
        simin[p][a] = '{default: 0};
        granted[p][a] = 0;
        used[p][a] = 0;
        idle[p][a] = 0;
        misses[p][a] = 0;
        delta[p][a] = '{0, 0, 0};
        node_bytes[p][a] = 0;
        held[p][a] = 0;
        node_served[p][a] = 0;
        committed[p][a] = 0;
        start_known[p][a] = 0;
        touched[p][a] = 0;
        stat_history[p][a].delete();
        for (int unsigned m = 0; m < NUM_MAPS; m++) maps[p][m][a] = 0;
      end
`ifdef SGN_TB_ALLOC_MODEL
      window_model[p].reset();
      surplus_model[p].reset();
`endif
    end
    foreach (stage_words[i]) stage_words[i] = '0;
  endfunction

  // REGISTER WRITES
  // Scheduling registers reach the engine state in order with the port's ticks and records.
  function void write_port_cfg(int unsigned port, port_cfg_t value, longint unsigned cycle);
    sgn_port_event event_item;
    event_item = new();
    event_item.kind = EVENT_CONFIG;
    event_item.cycle = cycle;
    event_item.cfg = value;
    event_item.restart_sn = value.sn_window_size != cfg_now[port].sn_window_size ||
        value.sn_window_period != cfg_now[port].sn_window_period;
    event_item.restart_ranging = value.ranging_window_size != cfg_now[port].ranging_window_size ||
        value.ranging_window_period != cfg_now[port].ranging_window_period;
    cfg_now[port] = value;
    events[port].push_back(event_item);
  endfunction

  // A window register written with its old value still restarts the timer.
  function void restart_windows(int unsigned port, bit sn, bit ranging, longint unsigned cycle);
    sgn_port_event event_item;
    event_item = new();
    event_item.kind = EVENT_CONFIG;
    event_item.cycle = cycle;
    event_item.cfg = cfg_now[port];
    event_item.restart_sn = sn;
    event_item.restart_ranging = ranging;
    events[port].push_back(event_item);
  endfunction

  function void apply_config(int unsigned port, sgn_port_event event_item);
    cfg[port] = event_item.cfg;
`ifdef SGN_TB_ALLOC_MODEL
    if (event_item.restart_sn) window_model[port].restart_sn();
    if (event_item.restart_ranging) window_model[port].restart_ranging();
`endif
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
    event_item.commit_start = cycle;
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

    // A commit and walk that have not started merge into this tick's. A test sets merge_next only from
    // its own timing, because a tick during the skipped frames' walk ahead of a commit does not merge.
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

  // RECORDS TAKEN
  // The block applies a port's records in the order taken, usage ahead of a report taken in the same cycle.
  function void take_record(int unsigned port, ingest_record_t record, longint unsigned cycle);
    sgn_port_event event_item;
    event_item = new();
    event_item.kind = EVENT_RECORD;
    event_item.cycle = cycle;
    event_item.record = record;
    events[port].push_back(event_item);
  endfunction

  // STATISTICS
  function longint unsigned outstanding(int unsigned port, int unsigned local_index);
    longint unsigned diff;
    diff = (granted[port][local_index] - used[port][local_index] - idle[port][local_index]) &
        ((64'd1 << COUNTER_W) - 1);
    return diff[COUNTER_W-1] ? 0 : diff;
  endfunction

  function void add_usage(int unsigned port, int unsigned local_index, ingest_record_t record);
    used[port][local_index] = (used[port][local_index] + record.used) & ((64'd1 << COUNTER_W) - 1);
    idle[port][local_index] = (idle[port][local_index] + record.idle) & ((64'd1 << COUNTER_W) - 1);
    add_delta(port, local_index, 0, record.used, record.idle);
    note_stat(port, local_index);
  endfunction

  // A word write that leaves any delta at 2^23 or above flushes all three.
  function void add_delta(int unsigned port, int unsigned local_index, longint unsigned granted_bytes,
                          longint unsigned used_bytes, longint unsigned idle_bytes);
    delta[port][local_index][0] += granted_bytes;
    delta[port][local_index][1] += used_bytes;
    delta[port][local_index][2] += idle_bytes;
    foreach (delta[port][local_index][k])
      if (delta[port][local_index][k] >= (64'd1 << (DELTA_W - 1))) begin
        open_frame[port].flushes++;
        delta[port][local_index] = '{0, 0, 0};
        break;
      end
  endfunction

  function void note_stat(int unsigned port, int unsigned local_index);
    if (!stat_watch[port][local_index]) return;
    stat_history[port][local_index].push_back('{granted: granted[port][local_index], used: used[port][local_index],
                                                idle: idle[port][local_index]});
  endfunction

  function void set_nonzero(int unsigned port, int unsigned local_index);
    case (ctx[port][local_index].service)
      SVC_NON_ASSURED: maps[port][MAP_NONZERO_NA][local_index] = request[port][local_index].request != 0;
      SVC_BEST_EFFORT: maps[port][MAP_NONZERO_BE][local_index] = request[port][local_index].request != 0;
      default: ;
    endcase
  endfunction

  function void drop(int unsigned port, int unsigned local_index, longint unsigned cycle);
    err_count[port][ERR_DROPPED]++;
    if (committed[port][local_index] && !start_known[port][local_index] &&
        cycle >= commit_cycle[port][local_index] && cycle - commit_cycle[port][local_index] < commit_window)
      dropped_slack[port]++;
  endfunction

  function void apply_report(int unsigned port, ingest_record_t record, longint unsigned cycle);
    int unsigned a;
    longint unsigned backlog;
    context_t value;
    a = record.alloc_id[LOCAL_W-1:0];
    value = ctx[port][a];
    reports_applied[port]++;
    open_frame[port].reports_applied++;
    if (!value.active || value.service == SVC_FIXED || !value.reporting) begin
      drop(port, a, cycle);
      return;
    end
    if (request[port][a].guard && frame_before(record.frame, request[port][a].activation_frame)) begin
      drop(port, a, cycle);
      return;
    end
    backlog = outstanding(port, a);
    request[port][a].request = (longint'(record.bytes) > backlog) ? REPORT_W'(longint'(record.bytes) - backlog) : '0;
    request[port][a].last_report_frame = record.frame;
    set_nonzero(port, a);
    reports_accepted[port]++;
    open_frame[port].reports++;
    mark_touched(port, a);
  endfunction

  function void apply_usage(int unsigned port, ingest_record_t record, longint unsigned cycle);
    int unsigned a;
    context_t value;
    int unsigned delay;
    longint unsigned estimate;
    a = record.alloc_id[LOCAL_W-1:0];
    value = ctx[port][a];
    usage_applied[port]++;
    open_frame[port].usage_applied++;
    if (!value.active) begin
      add_usage(port, a, record);
      return;
    end
    if (request[port][a].guard && frame_before(record.frame, request[port][a].activation_frame)) begin
      drop(port, a, cycle);
      return;
    end
    request[port][a].guard = 0;
    add_usage(port, a, record);
    usage_accepted[port]++;
    if (int'(record.used) + int'(record.idle) == 0) return;

    // Empty-queue inference
    if (value.service != SVC_FIXED && !value.reporting) begin
      request[port][a].queue_empty = (record.idle != 0);
      request[port][a].request = (record.idle != 0) ? '0 : '1;
      set_nonzero(port, a);
    end

    // Rate estimate
    delay = cfg[port].loop_delay;
    if (delay < 1) delay = 1;
    if (delay > 15) delay = 15;
    if (record.idle != 0) estimate = (longint'(record.used) * reciprocal(delay)) >> 16;
    else
      estimate = longint'(request[port][a].rate) + (longint'(request[port][a].rate) >> 1) +
          (longint'(1) << cfg[port].granule_log);
    if (estimate > value.pred_cap) estimate = value.pred_cap;
    request[port][a].rate = BYTES_W'(estimate);
  endfunction

  static function longint unsigned reciprocal(int unsigned e);
    return ((longint'(1) << 16) + e - 1) / e;
  endfunction

  function void apply_record(int unsigned port, ingest_record_t record, longint unsigned cycle);
    if (keep_record_log) record_log[port].push_back(record);
    if (record.alloc_id[ALLOC_W-1:LOCAL_W] != port) begin
      err_count[port][ERR_MALFORMED]++;
      if (record.usage) usage_applied[port]++;
      else reports_applied[port]++;
      return;
    end
    if (record.usage) apply_usage(port, record, cycle);
    else apply_report(port, record, cycle);
  endfunction

  // ACTIVITY
  function void mark_touched(int unsigned port, int unsigned local_index);
    if (touched[port][local_index]) return;
    touched[port][local_index] = 1;
    touched_count[port]++;
  endfunction

  function void close_frame(int unsigned port);
    if (frame_open[port]) begin
      open_frame[port].due_or_reporting = touched_count[port];
      activity[port].push_back(open_frame[port]);
    end
    frame_open[port] = 0;
    open_frame[port] = '{default: 0};
    touched_count[port] = 0;
    foreach (touched[port][a]) touched[port][a] = 0;
  endfunction

  function void open_activity(int unsigned port, sgn_port_event tick_event);
    close_frame(port);
    frame_open[port] = 1;
    open_frame[port].tick_cycle = tick_event.cycle;
    open_frame[port].list_frame = tick_event.list_frame;
  endfunction

  // A status-reporting Alloc-ID with a request left standing at the cutoff counts as reporting, whether or
  // not a report of it came in this frame. Non-reporting ones count only when due.
  function void count_standing(int unsigned port);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (!ctx[port][a].active || ctx[port][a].service == SVC_FIXED || !ctx[port][a].reporting) continue;
      if (request[port][a].request == 0) continue;
      open_frame[port].standing++;
      mark_touched(port, a);
    end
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
                      int unsigned range, int unsigned amount, bit [FRAME_W-1:0] frame, placement_e kind);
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
    check_budget(port, local_index, frame, kind, range);
  endfunction

  // Every placement that leaves its slot booked above GTD_BUDGET flags ERR_BUDGET once.
  function void check_budget(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] frame, placement_e kind,
                             int unsigned range);
    int unsigned slot;
    slot = node[port][local_index].slot;
    if (booked[port][slot] <= int'(cfg[port].gtd_budget)) return;
    err_count[port][ERR_BUDGET]++;
    budget_log[port].push_back('{local_index: local_index, frame: frame, kind: kind, range: range, slot: slot,
                                 booked: booked[port][slot]});
  endfunction

  // Runs of one kind of insert into one slot, in the order a job posts them.
  function void note_insert(int unsigned port, bit simin_list, int unsigned slot);
    if (run_open[port] && run_simin[port] == simin_list && run_slot[port] == slot) return;
    open_frame[port].insert_runs++;
    run_open[port] = 1;
    run_simin[port] = simin_list;
    run_slot[port] = slot;
  endfunction

  // A deadline 2^15 or more frames back reads as ahead, so an event due this long counts a miss whatever its
  // deadline reads. The slot that made it due is not counted.
  function bit aged(int unsigned port, int unsigned local_index);
    return walked_slots[port] - node[port][local_index].due_mark >= AGED_SLOTS;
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

  // SImin events are never moved once linked: a later wanted frame is reached by linking again.
  function void post_simin(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] frame);
    simin[port][local_index].wanted = frame + FRAME_W'(ctx[port][local_index].si_min);
    simin[port][local_index].live = 1;
    if (simin[port][local_index].linked) return;
    open_frame[port].simin_inserts++;
    simin[port][local_index].linked = 1;
    simin[port][local_index].slot = slot_of(simin[port][local_index].wanted);
    note_insert(port, 1, simin[port][local_index].slot);
  endfunction

  // COMMITS
  function void deactivate(int unsigned port, int unsigned local_index);
    ctx[port][local_index].active = 0;
    request[port][local_index] = '0;
    if (node[port][local_index].state == NODE_LINKED) unbook(port, local_index);
    node[port][local_index].state = NODE_IDLE;
    simin[port][local_index].live = 0;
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
    used[port][local_index] = 0;
    idle[port][local_index] = 0;
    misses[port][local_index] = 0;
    delta[port][local_index] = '{0, 0, 0};
    node_bytes[port][local_index] = 0;
    note_stat(port, local_index);
    if (value.service == SVC_NON_ASSURED) maps[port][MAP_ELIGIBLE_NA][local_index] = 1;
    if (value.service == SVC_BEST_EFFORT) maps[port][MAP_ELIGIBLE_BE][local_index] = 1;

    fresh = '{state: NODE_IDLE, default: 0};
    fresh.fixed_like = fixed_like(value);
    fresh.prev_service = frame - value.offset;
    fresh.deadline = fresh.prev_service + value.si_max;
    node[port][local_index] = fresh;
    place(port, local_index, frame, value.range, booking_amount(value, cfg[port]), frame, PLACE_ACTIVATION);
  endfunction

  function void modify(int unsigned port, int unsigned local_index, context_t value, bit [FRAME_W-1:0] frame);
    context_t old;
    old = ctx[port][local_index];
    if (!old.active) begin
      err_count[port][ERR_COMMIT]++;
      return;
    end
    modify_log[port].push_back('{local_index: local_index, frame: frame, request: request[port][local_index].request,
                                 outstanding: outstanding(port, local_index), granted: granted[port][local_index]});
    value.active = 1;
    ctx[port][local_index] = value;
    node[port][local_index].fixed_like = fixed_like(value);
    node_bytes[port][local_index] = 0;

    // Surplus bits follow the new tier. Without a live SImin event the Alloc-ID is eligible.
    for (int m = MAP_NONZERO_NA; m <= MAP_ELIGIBLE_BE; m++) maps[port][m][local_index] = 0;
    if (value.service == SVC_NON_ASSURED) begin
      maps[port][MAP_NONZERO_NA][local_index] = 1;
      if (!simin[port][local_index].live) maps[port][MAP_ELIGIBLE_NA][local_index] = 1;
    end
    if (value.service == SVC_BEST_EFFORT) begin
      maps[port][MAP_NONZERO_BE][local_index] = 1;
      if (!simin[port][local_index].live) maps[port][MAP_ELIGIBLE_BE][local_index] = 1;
    end

    if (old.si_max == value.si_max && old.offset == value.offset) begin
      rebook(port, local_index, booking_amount(value, cfg[port]), frame);
      return;
    end

    // A previous service that reads as ahead of the list frame lies 2^15 or more frames back, so the
    // event moves to the list frame and its deadline counts as passed.
    case (node[port][local_index].state)
      NODE_LINKED: begin
        bit [FRAME_W-1:0] moved;
        bit behind;
        behind = !frame_at_or_before(node[port][local_index].prev_service, frame);
        unbook(port, local_index);
        moved = behind ? frame : frame_later(node[port][local_index].prev_service + value.offset, frame);
        link(port, local_index, slot_of(moved), booking_amount(value, cfg[port]));
        check_budget(port, local_index, frame, PLACE_MOVE, 0);
        node[port][local_index].deadline = node[port][local_index].prev_service + value.si_max;
        if ((behind || frame_before(node[port][local_index].deadline, frame)) && !node[port][local_index].missed)
          count_miss(port, local_index, frame);
      end
      NODE_DUE: node[port][local_index].deadline = node[port][local_index].prev_service + value.si_max;
      default: ;
    endcase
  endfunction

  // An event left in its frame takes the new booking amount there. A carried event books nothing, so it
  // keeps its zero.
  function void rebook(int unsigned port, int unsigned local_index, int unsigned amount, bit [FRAME_W-1:0] frame);
    if (node[port][local_index].state != NODE_LINKED || node[port][local_index].carry) return;
    if (node[port][local_index].booked == amount) return;
    unbook(port, local_index);
    link(port, local_index, node[port][local_index].slot, amount);
    check_budget(port, local_index, frame, PLACE_REBOOK, 0);
  endfunction

  function void commit(int unsigned port, stage_entry_t entry, bit [FRAME_W-1:0] frame, sgn_port_event tick_event);
    committed[port][entry.local_index] = 1;
    commit_cycle[port][entry.local_index] = tick_event.commit_start;
    start_known[port][entry.local_index] = tick_event.start_known;
    held[port][entry.local_index] = 0;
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
    int unsigned walked_after[WHEEL_SLOTS];  // slots of this walk that follow it
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned slot;
      slot = slot_of(frame - FRAME_W'(i));
      walked[slot] = 1;
      walked_after[slot] = i;
      booked[port][slot] = 0;
    end
    walked_slots[port] += count;
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) held[port][a] = 0;
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (node[port][a].state == NODE_LINKED && walked[node[port][a].slot]) begin
        node[port][a].state = NODE_DUE;
        node[port][a].due_mark = walked_slots[port] - walked_after[node[port][a].slot];
        held[port][a] = 1;
        open_frame[port].due++;
        mark_touched(port, a);
        if (node[port][a].missed || (int'(node[port][a].deadline) % WHEEL_SLOTS == node[port][a].slot))
          maps[port][MAP_DUE_CARRY][a] = 1;
        else if (node[port][a].fixed_like) maps[port][MAP_DUE_FIXED][a] = 1;
        else maps[port][MAP_DUE_OTHER][a] = 1;
      end
    end

    // SImin events, one frame after another
    for (int i = int'(count) - 1; i >= 0; i--) begin
      bit [FRAME_W-1:0] walked_frame;
      int unsigned slot;
      walked_frame = frame - FRAME_W'(i);
      slot = slot_of(walked_frame);
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
        if (!simin[port][a].linked || simin[port][a].slot != slot) continue;
        open_frame[port].simin_walked++;
        if (simin[port][a].live && frame_before(walked_frame, simin[port][a].wanted)) begin
          simin[port][a].slot = slot_of(simin[port][a].wanted);
        end else begin
          simin[port][a].linked = 0;
          if (!simin[port][a].live) continue;
          simin[port][a].live = 0;
          if (ctx[port][a].service == SVC_NON_ASSURED) maps[port][MAP_ELIGIBLE_NA][a] = 1;
          if (ctx[port][a].service == SVC_BEST_EFFORT) maps[port][MAP_ELIGIBLE_BE][a] = 1;
        end
      end
    end
  endfunction

  // SIMAX EVENTS OF A JOB
  function void serve_event(int unsigned port, int unsigned local_index, context_t value, bit [FRAME_W-1:0] frame);
    if ((frame_before(node[port][local_index].deadline, frame) || aged(port, local_index)) &&
        !node[port][local_index].missed)
      count_miss(port, local_index, frame);
    node[port][local_index].prev_service = frame;
    node[port][local_index].deadline = frame + value.si_max;
    node[port][local_index].missed = 0;
    node[port][local_index].carry = 0;
    open_frame[port].simax_inserts++;
    job_inserts[port].push_back(local_index);
    place(port, local_index, frame + value.offset, value.range, booking_amount(value, cfg[port]), frame, PLACE_SERVED);
    note_insert(port, 0, node[port][local_index].slot);
  endfunction

  function void carry_event(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] frame);
    carries[port]++;
    open_frame[port].simax_inserts++;
    job_inserts[port].push_back(local_index);
    node[port][local_index].carry = 1;
    link(port, local_index, slot_of(frame + 1'b1), 0);
    note_insert(port, 0, node[port][local_index].slot);
    if ((frame_at_or_before(node[port][local_index].deadline, frame) || aged(port, local_index)) &&
        !node[port][local_index].missed)
      count_miss(port, local_index, frame);
  endfunction

  // FIXED PASS
  // A granted reporting Alloc-ID leaves the demand pass only what is still owed. Its nonzero bits stay
  // as they are until its next demand visit writes them back.
  function void visit(int unsigned port, int unsigned local_index, bit [FRAME_W-1:0] frame,
                      ref int unsigned noted[$]);
    context_t value;
    int unsigned asked;
    int unsigned bytes;
    int unsigned given;
    bit flag;
    value = ctx[port][local_index];
    if (!value.active) return;
    open_frame[port].visits++;
    asked = request[port][local_index].request;
    bytes = guaranteed_request(port, value, asked, flag);
    if (bytes == 0) polls[port]++;
    if (!ledger.request(local_index, value.onu_id, value.profile, bytes, flag, 1, given)) begin
      carry_event(port, local_index, frame);
      return;
    end

    serve_event(port, local_index, value, frame);
    if (given > 0) add_delta(port, local_index, given, 0, 0);
    if (held[port][local_index] && !value.reporting && !value.predictive &&
        node_bytes[port][local_index] < NODE_BYTES_FULL) begin
      node_bytes[port][local_index] += given;
      node_served[port][local_index] = 1;
    end else if (held[port][local_index]) node_bytes[port][local_index] = 0;
    if (fixed_like(value)) open_frame[port].fixed_services++;
    if (value.reporting && given > 0)
      request[port][local_index].request = REPORT_W'((asked > given) ? asked - given : 0);
    if (value.predictive && value.reporting) begin
      noted.push_back(local_index);
      notes[port]++;
    end
  endfunction

  // DEMAND PASS
  function int unsigned guaranteed_request(int unsigned port, context_t value, int unsigned asked, output bit flag);
    bit [BYTES_W-1:0] smaller;
    flag = 1;
    if (fixed_like(value)) begin
      flag = value.reporting;
      return fixed_request_bytes(value, cfg[port]);
    end
    if (value.service == SVC_BEST_EFFORT) return fixed_request_bytes(value, cfg[port]);
    if (asked == 0) return 0;
    smaller = (int'(value.ab_min) < asked) ? value.ab_min : BYTES_W'(asked);
    if (smaller < cfg[port].min_grant) begin
      raised_to_min[port]++;
      smaller = cfg[port].min_grant;
    end
    return int'(round_up_granule(smaller, cfg[port].granule_log));
  endfunction

  function void demand_pass(int unsigned port, bit [FRAME_W-1:0] frame, ref demand_visit_t visits[$],
                            ref sgn_contender_t na[$], ref sgn_contender_t be[$], ref int unsigned noted[$]);
    bit scan[ALLOCS_PER_PORT];
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
      scan[a] = maps[port][MAP_DUE_OTHER][a] ||
          (maps[port][MAP_NONZERO_NA][a] && maps[port][MAP_ELIGIBLE_NA][a]) ||
          (maps[port][MAP_NONZERO_BE][a] && maps[port][MAP_ELIGIBLE_BE][a]);

    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      context_t value;
      int unsigned asked;
      int unsigned first;
      int unsigned left;
      int unsigned demand;
      bit refused;
      bit due;
      bit own_eligible;
      if (!scan[a]) continue;
      value = ctx[port][a];
      if (!value.active) begin
        for (int m = MAP_DUE_OTHER; m <= MAP_ELIGIBLE_BE; m++) maps[port][m][a] = 0;
        continue;
      end
      asked = request[port][a].request;
      first = 0;
      refused = 0;
      due = maps[port][MAP_DUE_OTHER][a];

      // Guaranteed request
      if (due) begin
        int unsigned bytes;
        bit flag;
        maps[port][MAP_DUE_OTHER][a] = 0;
        bytes = guaranteed_request(port, value, asked, flag);
        if (bytes == 0) polls[port]++;
        if (ledger.request(a, value.onu_id, value.profile, bytes, flag, 1, first))
          serve_event(port, a, value, frame);
        else begin
          carry_event(port, a, frame);
          refused = 1;
        end
      end

      // Surplus demand
      left = (asked > first) ? asked - first : 0;
      own_eligible = (value.service == SVC_NON_ASSURED) ? maps[port][MAP_ELIGIBLE_NA][a] :
          (value.service == SVC_BEST_EFFORT) ? maps[port][MAP_ELIGIBLE_BE][a] : 1'b0;
      demand = int'(round_down_granule(BYTES_W'((int'(value.ab_sur) < left) ? int'(value.ab_sur) : left),
                                       cfg[port].granule_log));
      if (own_eligible && demand >= int'(cfg[port].min_grant)) begin
        sgn_contender_t entry;
        entry.local_index = a;
        entry.onu = value.onu_id;
        entry.profile = value.profile;
        entry.reporting = value.reporting;
        entry.demand = demand;
        entry.weight = value.weight;
        if (value.service == SVC_NON_ASSURED) na.push_back(entry);
        else be.push_back(entry);
        contenders[port]++;
        if (!due) surplus_only_visits[port]++;
      end

      if (value.predictive && value.reporting && due && !refused) begin
        noted.push_back(a);
        notes[port]++;
      end
      visits.push_back('{local_index: a, left: left, guaranteed: first});
      demand_visits[port].push_back(a);
      open_frame[port].visits++;
    end
  endfunction

  // COLORLESS PASS
  function void colorless_pass(int unsigned port, bit [FRAME_W-1:0] frame, int unsigned noted[$],
                               sgn_job_result result);
    if (cfg[port].loop_delay == 0) return;
    foreach (noted[i]) begin
      int unsigned a;
      int unsigned b;
      int unsigned elapsed;
      longint unsigned product;
      int unsigned bytes;
      int unsigned given;
      a = noted[i];
      b = ctx[port][a].companion;
      if (!ctx[port][b].active || ctx[port][b].onu_id != ctx[port][a].onu_id) continue;
      elapsed = int'(FRAME_W'(frame - request[port][a].last_report_frame));
      if (elapsed < 1) elapsed = 1;
      if (elapsed > 15) elapsed = 15;
      product = longint'(request[port][b].rate) * elapsed;
      if (product > ctx[port][a].pred_cap) product = ctx[port][a].pred_cap;
      bytes = int'(round_down_granule(BYTES_W'(product), cfg[port].granule_log));
      if (bytes == 0) continue;
      if (ledger.request(b, ctx[port][b].onu_id, ctx[port][b].profile, bytes, 0, 0, given)) begin
        colorless_grants[port]++;
        add_delta(port, b, given, 0, 0);
        if (given < bytes) colorless_cut[port]++;
        if (result.colorless.exists(b)) result.colorless[b] += given;
        else result.colorless[b] = given;
      end
    end
  endfunction

  // WRITE-BACK
  function void write_back(int unsigned port, bit [FRAME_W-1:0] frame, demand_visit_t visits[$],
                           int unsigned received[int unsigned]);
    foreach (visits[i]) begin
      int unsigned a;
      int unsigned got;
      int unsigned left;
      a = visits[i].local_index;
      got = received.exists(a) ? received[a] : 0;
      left = (visits[i].left > got) ? visits[i].left - got : 0;
      request[port][a].request = REPORT_W'(left);
      add_delta(port, a, visits[i].guaranteed + got, 0, 0);
      case (ctx[port][a].service)
        SVC_NON_ASSURED: begin
          maps[port][MAP_NONZERO_NA][a] = left != 0;
          maps[port][MAP_NONZERO_BE][a] = 0;
          maps[port][MAP_ELIGIBLE_BE][a] = 0;
        end
        SVC_BEST_EFFORT: begin
          maps[port][MAP_NONZERO_BE][a] = left != 0;
          maps[port][MAP_NONZERO_NA][a] = 0;
          maps[port][MAP_ELIGIBLE_NA][a] = 0;
        end
        default: begin
          for (int m = MAP_NONZERO_NA; m <= MAP_ELIGIBLE_BE; m++) maps[port][m][a] = 0;
        end
      endcase
      if (got > 0 && ctx[port][a].si_min > 1) begin
        if (ctx[port][a].service == SVC_NON_ASSURED) maps[port][MAP_ELIGIBLE_NA][a] = 0;
        if (ctx[port][a].service == SVC_BEST_EFFORT) maps[port][MAP_ELIGIBLE_BE][a] = 0;
        request[port][a].eligible = 0;
        post_simin(port, a, frame);
      end
    end
  endfunction

  // JOB
  function sgn_job_result run_job(int unsigned port, sgn_port_event tick_event);
    sgn_job_result result;
    bit [FRAME_W-1:0] frame;
    demand_visit_t visits[$];
    sgn_contender_t na[$];
    sgn_contender_t be[$];
    int unsigned noted[$];
    int unsigned received[int unsigned];
    int fixed_notes;
    int unsigned highest_fixed_note;
    frame = tick_event.list_frame;
    result = new();
    result.port = port;
    result.frame = frame;
    result.cfg = cfg[port];
    result.cutoff_cycle = tick_event.cutoff_cycle;
    result.deadline_cycle = tick_event.deadline_cycle;
    result.carried = carries[port];

    // Fixed pass, carried events first
    ledger.start(cfg[port]);
    job_inserts[port].delete();
    demand_visits[port].delete();
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) node_served[port][a] = 0;
    run_open[port] = 0;
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (maps[port][MAP_DUE_CARRY][a]) begin
        maps[port][MAP_DUE_CARRY][a] = 0;
        visit(port, a, frame, noted);
      end
    end
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (maps[port][MAP_DUE_FIXED][a]) begin
        maps[port][MAP_DUE_FIXED][a] = 0;
        visit(port, a, frame, noted);
      end
    end

    // Quiet windows
`ifdef SGN_TB_ALLOC_MODEL
    // Each window that reaches its period of deferrals is one ERR_WINDOW pulse, so both in one job count two
    void'(window_model[port].job(ledger, cfg[port]));
    err_count[port][ERR_WINDOW] += window_model[port].last_flags;
`endif

    fixed_notes = noted.size();
    highest_fixed_note = 0;
    foreach (noted[i]) if (noted[i] > highest_fixed_note) highest_fixed_note = noted[i];
    demand_pass(port, frame, visits, na, be, noted);
    for (int i = fixed_notes; i < noted.size(); i++)
      if (fixed_notes > 0 && noted[i] < highest_fixed_note) begin
        notes_out_of_index[port]++;
        break;
      end
    colorless_pass(port, frame, noted, result);

    // Surplus tiers and the leftover pass
`ifdef SGN_TB_ALLOC_MODEL
    surplus_model[port].run(ledger, na, be, received);
`endif
    foreach (received[a])
      if (received[a] > 0) begin
        result.surplus[a] = received[a];
        open_frame[port].surplus_grants++;
      end

    write_back(port, frame, visits, received);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) held[port][a] = 0;
    ledger.seal(port, result.records);
    open_frame[port].records += result.records.size();
    foreach (result.records[i])
      if (result.records[i].kind == REC_DATA) begin
        granted[port][result.records[i].alloc_id[LOCAL_W-1:0]] += result.records[i].size;
        note_stat(port, result.records[i].alloc_id[LOCAL_W-1:0]);
        open_frame[port].allocs_granted++;
        if (i == 0 || result.records[i].onu_id != result.records[i-1].onu_id ||
            result.records[i-1].kind != REC_DATA)
          open_frame[port].bursts++;
      end
    result.carried = carries[port] - result.carried;
    return result;
  endfunction

  // REPLAY
  // Frames skipped by a tick error are walked ahead of the commit and the list frame after it.
  // Records and register writes that reach the block after the tick and before its commit starts are
  // applied ahead of the commit.
  function void apply_tick(int unsigned port, sgn_port_event tick_event);
    open_activity(port, tick_event);
    if (tick_event.walk_count > 1) walk(port, tick_event.list_frame - 1'b1, tick_event.walk_count - 1);
    while (events[port].size() > 0 && events[port][0].kind != EVENT_TICK &&
           events[port][0].cycle < tick_event.commit_start && events[port][0].cycle < tick_event.cutoff_cycle)
      apply_event(port, events[port].pop_front());
    foreach (tick_event.commits[i]) commit(port, tick_event.commits[i], tick_event.list_frame, tick_event);
    if (tick_event.walk_count > 0) walk(port, tick_event.list_frame, 1);
  endfunction

  function void apply_event(int unsigned port, sgn_port_event event_item);
    if (event_item.kind == EVENT_CONFIG) apply_config(port, event_item);
    else if (event_item.kind == EVENT_RECORD) apply_record(port, event_item.record, event_item.cycle);
  endfunction

  // Configuration and records that reached the block before the cutoff of the tick just applied.
  function void apply_until_cutoff(int unsigned port, sgn_port_event tick_event);
    while (events[port].size() > 0 && events[port][0].kind != EVENT_TICK &&
           events[port][0].cycle < tick_event.cutoff_cycle)
      apply_event(port, events[port].pop_front());
  endfunction

  // Applies the records and register writes that wait ahead of the port's next tick, as the block does once
  // the last list has sealed. A test calls it only while the port takes no records.
  function void apply_records(int unsigned port);
    while (events[port].size() > 0 && events[port][0].kind != EVENT_TICK) apply_event(port, events[port].pop_front());
  endfunction

  function void skip_job(int unsigned port, bit [FRAME_W-1:0] frame);
    err_count[port][ERR_SKIP]++;
    skipped[port].push_back(frame);
  endfunction

  // A test that knows when the commit of a list frame starts, for example from the seal of a job that its
  // tick found running, gives it before that list is replayed.
  function void set_commit_start(int unsigned port, bit [FRAME_W-1:0] frame, longint unsigned cycle);
    foreach (events[port][i])
      if (events[port][i].kind == EVENT_TICK && events[port][i].list_frame == frame) begin
        events[port][i].commit_start = cycle;
        events[port][i].start_known = 1;
      end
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
      if (event_item.kind != EVENT_TICK) begin
        apply_event(port, event_item);
        continue;
      end
      apply_tick(port, event_item);
      apply_until_cutoff(port, event_item);
      count_standing(port);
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
      if (event_item.kind != EVENT_TICK) begin
        apply_event(port, event_item);
        continue;
      end
      apply_tick(port, event_item);
      apply_until_cutoff(port, event_item);
      count_standing(port);
      skip_job(port, event_item.list_frame);
      unseen.push_back(event_item.list_frame);
    end
    close_frame(port);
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
    value.used = COUNTER_W'(used[port][local_index]);
    value.idle = COUNTER_W'(idle[port][local_index]);
    value.misses = MISS_W'(misses[port][local_index]);
    return (IND_WORDS * AXI_DATA_W)'(value);
  endfunction
endclass
