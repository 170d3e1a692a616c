// LOOP RECORD
typedef struct {
  ingest_record_t record;
  int unsigned batch;  // list it came from, so a report never passes its own usage records
  bit immediate;  // offered without waiting for the loop delay
} loop_item_t;

// RECORD TAKEN
typedef struct {
  ingest_record_t record;
  longint unsigned cycle;
} taken_record_t;

// TIMED RECORD
typedef struct {
  ingest_record_t record;
  longint unsigned from;  // first edge at which the block sees it offered
} timed_record_t;

// FRAMER
class sgn_framer;
  int unsigned port;
  virtual sgn_port_if vif;
  sgn_ref_model model;
  sgn_scoreboard scoreboard;

  // TICKS
  bit ticking;
  bit tick_high;
  int unsigned period = 30_000;
  longint unsigned next_tick_cycle;
  longint unsigned last_tick_cycle;
  bit [FRAME_W-1:0] next_frame;
  bit [FRAME_W-1:0] last_frame;
  int unsigned drop_ticks;  // ticks left out, as when one is lost on the line
  int unsigned ticks_sent;
  int unsigned ticks_taken;
  int unsigned ticks_dropped;
  event tick_sent;  // also for a tick left out

  // GRANT STREAM
  int unsigned ready_percent = 100;
  bit stopped;
  bit ready_now;
  sgn_grant_list current;
  int unsigned lists_received;
  sgn_grant_list last_list;
  event list_done;
  bit holding;
  bit [GRANT_TDATA_W-1:0] held_data;
  bit held_last;
  bit [GRANT_TUSER_W-1:0] held_user;

  // REPORT AND USAGE LOOP
  bit usage_enable;
  bit report_enable;
  int unsigned loop_delay;  // frames from a list to its usage records and reports
  int unsigned report_lag;  // further frames before the reports, so they meet the next list's usage
  int unsigned offer_percent = 100;  // chance per cycle that a waiting record is offered
  int unsigned gate_before = 400;  // no record is offered from this close to the cutoff until the list is seen
  int unsigned open_after_cutoff;  // when not 0, the gate opens again this long after the cutoff
  bit ungated;  // the test times its records itself
  bit hold;  // no new record is offered while set
  sgn_onu owner[ALLOCS_PER_PORT];
  sgn_onu onus[$];
  loop_item_t usage_queue[$];
  loop_item_t report_queue[$];
  loop_item_t early_usage[$];  // the test's own, ahead of the loop
  loop_item_t early_reports[$];
  bit usage_early;  // the record on the stream came from the test's own queue
  bit report_early;
  int unsigned loop_offset;  // cycles after a tick before the loop offers records again
  int unsigned batches;
  bit list_seen_valid;
  bit [FRAME_W-1:0] list_seen;
  bit usage_valid;
  bit usage_driven;
  bit report_valid;
  bit report_driven;
  int unsigned usage_offered;
  int unsigned usage_taken;
  int unsigned reports_offered;
  int unsigned reports_taken;
  int unsigned both_taken;  // cycles with a usage record and a report taken together
  int unsigned near_cutoff;  // records taken where the job may or may not have started
  longint unsigned in_job_cycles[$];  // records taken after the cutoff while the list was not yet seen
  longint unsigned last_usage_cycle;
  longint unsigned last_report_cycle;
  longint unsigned first_take_cycle;  // first record taken since the last reset
  int unsigned second_report_percent;  // flagged grants whose queue is reported again after new arrivals
  bit keep_taken;  // log every record taken with its cycle
  taken_record_t taken_log[$];

  // TIMED RECORDS
  // The test's own, each held until its edge and then offered ahead of every other record of its stream,
  // ungated and in the order given.
  timed_record_t timed_usage[$];
  timed_record_t timed_reports[$];
  bit usage_timed;
  bit report_timed;
  bit keep_refused;  // log the edges where an offered record was not taken
  longint unsigned usage_refused[$];
  longint unsigned reports_refused[$];

  // RECORDS PER JOB
  // Alloc-IDs of this port with records taken between two cutoffs, in order of their first record, keyed by
  // the list whose job takes them in.
  int unsigned span_limit = 32;  // Alloc-IDs the block can hold before a record goes its own way
  bit span_open;
  bit [FRAME_W-1:0] span_list;
  int unsigned span_order[int unsigned];
  int unsigned max_span_allocs;
  int unsigned spans_past_limit;
  int unsigned past_limit_new;  // records of an Alloc-ID first seen once the limit was reached
  int unsigned past_limit_repeat;  // later records of one of the first span_limit Alloc-IDs, limit reached

  function new(int unsigned port, virtual sgn_port_if vif, sgn_ref_model model, sgn_scoreboard scoreboard);
    this.port = port;
    this.vif = vif;
    this.model = model;
    this.scoreboard = scoreboard;
  endfunction

  // Starts ticking: the first tick reaches the block at first_cycle.
  function void start_ticks(longint unsigned first_cycle, bit [FRAME_W-1:0] first_frame, int unsigned period);
    this.period = period;
    next_tick_cycle = first_cycle;
    next_frame = first_frame;
    ticking = 1;
  endfunction

  // A list cut by a reset is dropped without a check.
  function void reset();
    ticking = 0;
    stopped = 0;
    current = null;
    holding = 0;
    usage_queue.delete();
    report_queue.delete();
    early_usage.delete();
    early_reports.delete();
    timed_usage.delete();
    timed_reports.delete();
    usage_timed = 0;
    report_timed = 0;
    usage_valid = 0;
    usage_driven = 0;
    report_valid = 0;
    report_driven = 0;
    list_seen_valid = 0;
    first_take_cycle = 0;
    span_open = 0;
    span_order.delete();
    tick_high = 0;
    vif.usg_valid <= 1'b0;
    vif.rpt_valid <= 1'b0;
    vif.tick_valid <= 1'b0;
  endfunction

  // Alloc-IDs whose queues this ONU keeps. Others use every granted byte and report an empty queue.
  function void attach(sgn_onu onu);
    onus.push_back(onu);
    foreach (onu.allocs[i]) owner[onu.allocs[i].local_index] = onu;
  endfunction

  function void drive_idle();
    vif.tick_valid <= 1'b0;
    vif.tick_frame <= '0;
    vif.rpt_valid <= 1'b0;
    vif.rpt_alloc_id <= '0;
    vif.rpt_bytes <= '0;
    vif.rpt_frame <= '0;
    vif.usg_valid <= 1'b0;
    vif.usg_alloc_id <= '0;
    vif.usg_used_bytes <= '0;
    vif.usg_idle_bytes <= '0;
    vif.usg_frame <= '0;
    vif.gnt_tready <= 1'b0;
    ready_now = 0;
    tick_high = 0;
    usage_driven = 0;
    report_driven = 0;
  endfunction

  // A framer of its own thread; the environment instead steps all of them from one.
  task run();
    drive_idle();
    forever begin
      @(vif.cb);
      step(vif.cb.cycle);
    end
  endtask

  // One clock edge. Records taken at this edge reach the model ahead of the tick driven for the next one.
  function void step(longint unsigned cycle);
    take_records(cycle);
    drive_tick(cycle);
    take_beat(cycle);
    drive_records(cycle);
  endfunction

  // TICKS
  // A value driven after edge c is seen by the block at edge c + 1.
  function void drive_tick(longint unsigned cycle);
    if (tick_high) begin
      vif.tick_valid <= 1'b0;
      tick_high = 0;
    end
    if (!ticking || cycle + 1 != next_tick_cycle) return;
    if (drop_ticks > 0) begin
      drop_ticks--;
      ticks_dropped++;
      -> tick_sent;
    end else begin
      vif.tick_valid <= 1'b1;
      vif.tick_frame <= next_frame;
      tick_high = 1;
      last_tick_cycle = next_tick_cycle;
      last_frame = next_frame;
      ticks_sent++;
      -> tick_sent;
      if (model.tick(port, next_frame, next_tick_cycle)) begin
        ticks_taken++;
        scoreboard.tick_taken(port, next_frame + 1'b1);
      end
    end
    next_tick_cycle += period;
    next_frame++;
  endfunction

  // GRANT STREAM
  function void take_beat(longint unsigned cycle);
    bit [GRANT_TUSER_W-1:0] user;
    grant_record_t record;
    bit ready_next;

    // A beat offered and not taken must not change
    if (holding) begin
      if (!vif.cb.gnt_tvalid || vif.cb.gnt_tdata != held_data || vif.cb.gnt_tlast != held_last ||
          vif.cb.gnt_tuser != held_user)
        scoreboard.fail($sformatf("port %0d cycle %0d: grant beat changed or withdrawn before it was taken", port,
                                  cycle));
    end
    holding = vif.cb.gnt_tvalid && !ready_now;
    held_data = vif.cb.gnt_tdata;
    held_last = vif.cb.gnt_tlast;
    held_user = vif.cb.gnt_tuser;

    if (vif.cb.gnt_tvalid && current == null) begin
      current = new(port);
      current.first_valid_cycle = cycle;
      user = vif.cb.gnt_tuser;
      current.frame = user[FRAME_W-1:0];
      current.late = user[FRAME_W];
    end

    if (vif.cb.gnt_tvalid && ready_now) begin
      user = vif.cb.gnt_tuser;
      record = grant_record_t'(vif.cb.gnt_tdata);
      if (user != {current.late, current.frame})
        scoreboard.fail($sformatf("port %0d frame %0d: TUSER changed to 0x%05h inside a list", port, current.frame,
                                  user));
      current.records.push_back(record);
      if (vif.cb.gnt_tlast) begin
        current.last_cycle = cycle;
        current.empty_marker = (current.records[0].kind == REC_EMPTY);
        lists_received++;
        list_seen_valid = 1;
        list_seen = current.frame;
        if (usage_enable || report_enable) queue_loop(current);
        scoreboard.check_list(current);
        last_list = current;
        -> list_done;
        current = null;
      end
    end

    ready_next = !stopped && (ready_percent >= 100 || $urandom_range(99) < ready_percent);
    if (ready_next != ready_now) vif.gnt_tready <= ready_next;
    ready_now = ready_next;
  endfunction

  function bit in_list();
    return current != null;
  endfunction

  // REPORT AND USAGE LOOP
  // One frame of arrivals per list, then each burst is filled from its queues.
  function void queue_loop(sgn_grant_list list);
    foreach (onus[i]) onus[i].arrive();
    if (list.empty_marker) return;
    foreach (list.records[i]) begin
      ingest_record_t record;
      int unsigned a;
      int unsigned used;
      int unsigned idle;
      if (list.records[i].kind != REC_DATA) continue;
      a = list.records[i].alloc_id[LOCAL_W-1:0];
      if (owner[a] != null) owner[a].fill(a, list.records[i].size, used, idle);
      else begin
        used = list.records[i].size;
        idle = 0;
      end
      record = '{usage: 1, alloc_id: list.records[i].alloc_id, frame: list.frame, default: 0};
      record.used = BYTES_W'(used);
      record.idle = BYTES_W'(idle);
      if (usage_enable) usage_queue.push_back('{record: record, batch: batches, immediate: 0});
      if (report_enable && list.records[i].report) begin
        record = '{usage: 0, alloc_id: list.records[i].alloc_id, frame: list.frame, default: 0};
        record.bytes = REPORT_W'((owner[a] != null) ? owner[a].report(a) : 0);
        report_queue.push_back('{record: record, batch: batches, immediate: 0});
      end
    end

    // Second reports of the same frame go after all of its first ones
    if (report_enable && second_report_percent > 0) begin
      foreach (list.records[i]) begin
        ingest_record_t record;
        int unsigned a;
        if (list.records[i].kind != REC_DATA || !list.records[i].report) continue;
        if ($urandom_range(99) >= second_report_percent) continue;
        a = list.records[i].alloc_id[LOCAL_W-1:0];
        if (owner[a] != null) owner[a].arrive_one(a);
        record = '{usage: 0, alloc_id: list.records[i].alloc_id, frame: list.frame, default: 0};
        record.bytes = REPORT_W'((owner[a] != null) ? owner[a].report(a) : 0);
        report_queue.push_back('{record: record, batch: batches, immediate: 0});
      end
    end
    batches++;
  endfunction

  // A record of the test's own, offered as soon as the records ahead of it are taken.
  function void inject(ingest_record_t record);
    if (record.usage) usage_queue.push_back('{record: record, batch: batches, immediate: 1});
    else report_queue.push_back('{record: record, batch: batches, immediate: 1});
    batches++;
  endfunction

  // A record of the test's own, offered ahead of the loop whenever the gate is open. Usage records still go
  // ahead of reports.
  function void inject_early(ingest_record_t record);
    if (record.usage) early_usage.push_back('{record: record, batch: batches, immediate: 1});
    else early_reports.push_back('{record: record, batch: batches, immediate: 1});
  endfunction

  // A record of the test's own, offered from the given edge on.
  function void offer_at(ingest_record_t record, longint unsigned from);
    if (record.usage) timed_usage.push_back('{record: record, from: from});
    else timed_reports.push_back('{record: record, from: from});
  endfunction

  function int unsigned waiting();
    return usage_queue.size() + report_queue.size() + early_usage.size() + early_reports.size() + timed_usage.size() +
        timed_reports.size();
  endfunction

  function bit loop_started(longint unsigned cycle);
    return loop_offset == 0 || ticks_sent == 0 || cycle >= last_tick_cycle + loop_offset;
  endfunction

  function bit released(loop_item_t item);
    return item.immediate ||
        frame_at_or_before(item.record.frame + FRAME_W'(loop_delay + (item.record.usage ? 0 : report_lag)), last_frame);
  endfunction

  // Records are held back from just before the cutoff until the list is seen, because the block applies a
  // record taken after the cutoff before or after the job depending on when the job starts.
  function bit gate_open(longint unsigned cycle);
    longint unsigned cutoff_cycle;
    if (ungated || ticks_sent == 0) return 1;
    cutoff_cycle = last_tick_cycle + model.cfg_now[port].cutoff;
    if (cycle + gate_before < cutoff_cycle) return 1;
    if (open_after_cutoff != 0 && cycle >= cutoff_cycle + open_after_cutoff) return 1;
    return list_seen_valid && list_seen == FRAME_W'(last_frame + 1'b1);
  endfunction

  function void note_take(longint unsigned cycle);
    longint unsigned cutoff_cycle;
    if (first_take_cycle == 0) first_take_cycle = cycle;
    if (ungated || ticks_sent == 0) return;
    cutoff_cycle = last_tick_cycle + model.cfg_now[port].cutoff;
    if (list_seen_valid && list_seen == FRAME_W'(last_frame + 1'b1)) return;
    if (open_after_cutoff != 0 && cycle >= cutoff_cycle + open_after_cutoff) begin
      in_job_cycles.push_back(cycle);
      return;
    end
    if (cycle + 4 >= cutoff_cycle) begin
      near_cutoff++;
      if (near_cutoff <= 4)
        $display("INFO: port %0d cycle %0d: record taken %0d cycles from the cutoff of list %0d", port, cycle,
                 longint'(cycle) - longint'(cutoff_cycle), FRAME_W'(last_frame + 1'b1));
    end
  endfunction

  // A record taken before the cutoff is applied by the job of the list being built, and a later one by the
  // next job, because it waits for the seal.
  function void note_span(longint unsigned cycle, ingest_record_t record);
    bit [FRAME_W-1:0] list;
    int unsigned a;
    if (ticks_sent == 0 || record.alloc_id[ALLOC_W-1:LOCAL_W] != port) return;
    list = (cycle < last_tick_cycle + model.cfg_now[port].cutoff) ? FRAME_W'(last_frame + 1'b1) :
        FRAME_W'(last_frame + 2'd2);
    if (!span_open || list != span_list) begin
      span_open = 1;
      span_list = list;
      span_order.delete();
    end
    a = record.alloc_id[LOCAL_W-1:0];
    if (span_order.size() >= span_limit) begin
      if (!span_order.exists(a)) past_limit_new++;
      else if (span_order[a] < span_limit) past_limit_repeat++;
    end
    if (!span_order.exists(a)) begin
      int unsigned position;
      position = span_order.size();
      span_order[a] = position;
      if (position == span_limit) spans_past_limit++;
    end
    if (span_order.size() > max_span_allocs) max_span_allocs = span_order.size();
  endfunction

  function void take_records(longint unsigned cycle);
    ingest_record_t record;
    bit usage_now;
    usage_now = 0;
    if (keep_refused && usage_valid && !vif.cb.usg_ready) usage_refused.push_back(cycle);
    if (keep_refused && report_valid && !vif.cb.rpt_ready) reports_refused.push_back(cycle);
    if (usage_valid && vif.cb.usg_ready) begin
      note_take(cycle);
      if (usage_timed) record = timed_usage.pop_front().record;
      else record = usage_early ? early_usage.pop_front().record : usage_queue.pop_front().record;
      note_span(cycle, record);
      model.take_record(port, record, cycle);
      if (keep_taken) taken_log.push_back('{record: record, cycle: cycle});
      usage_taken++;
      usage_valid = 0;
      usage_now = 1;
      last_usage_cycle = cycle;
    end
    if (report_valid && vif.cb.rpt_ready) begin
      note_take(cycle);
      if (report_timed) record = timed_reports.pop_front().record;
      else record = report_early ? early_reports.pop_front().record : report_queue.pop_front().record;
      note_span(cycle, record);
      model.take_record(port, record, cycle);
      if (keep_taken) taken_log.push_back('{record: record, cycle: cycle});
      reports_taken++;
      report_valid = 0;
      last_report_cycle = cycle;
      if (usage_now) both_taken++;
    end
  endfunction

  function void drive_records(longint unsigned cycle);
    bit open;
    bit usage_new;
    bit report_new;
    open = gate_open(cycle);
    usage_new = 0;
    report_new = 0;
    if (hold) begin
      if (usage_valid != usage_driven) vif.usg_valid <= usage_valid;
      usage_driven = usage_valid;
      if (report_valid != report_driven) vif.rpt_valid <= report_valid;
      report_driven = report_valid;
      return;
    end
    if (!usage_valid && timed_usage.size() > 0 && cycle + 1 >= timed_usage[0].from) begin
      usage_valid = 1;
      usage_new = 1;
      usage_timed = 1;
      usage_early = 0;
      usage_offered++;
    end
    if (!usage_valid && early_usage.size() > 0 && open &&
        (offer_percent >= 100 || $urandom_range(99) < offer_percent)) begin
      usage_valid = 1;
      usage_new = 1;
      usage_timed = 0;
      usage_early = 1;
      usage_offered++;
    end
    if (!usage_valid && usage_queue.size() > 0 && released(usage_queue[0]) &&
        ((open && loop_started(cycle)) || usage_queue[0].immediate) &&
        (offer_percent >= 100 || $urandom_range(99) < offer_percent)) begin
      usage_valid = 1;
      usage_new = 1;
      usage_timed = 0;
      usage_early = 0;
      usage_offered++;
    end
    if (!report_valid && timed_reports.size() > 0 && cycle + 1 >= timed_reports[0].from) begin
      report_valid = 1;
      report_new = 1;
      report_timed = 1;
      report_early = 0;
      reports_offered++;
    end
    if (!report_valid && early_reports.size() > 0 && early_usage.size() == 0 && open &&
        (offer_percent >= 100 || $urandom_range(99) < offer_percent)) begin
      report_valid = 1;
      report_new = 1;
      report_timed = 0;
      report_early = 1;
      reports_offered++;
    end
    if (!report_valid && report_queue.size() > 0 && released(report_queue[0]) &&
        ((open && loop_started(cycle)) || report_queue[0].immediate) &&
        (usage_queue.size() == 0 || usage_queue[0].batch > report_queue[0].batch) &&
        (offer_percent >= 100 || $urandom_range(99) < offer_percent)) begin
      report_valid = 1;
      report_new = 1;
      report_timed = 0;
      report_early = 0;
      reports_offered++;
    end

    if (usage_valid != usage_driven) vif.usg_valid <= usage_valid;
    usage_driven = usage_valid;
    if (usage_new) begin
      ingest_record_t record;
      if (usage_timed) record = timed_usage[0].record;
      else record = usage_early ? early_usage[0].record : usage_queue[0].record;
      vif.usg_alloc_id <= record.alloc_id;
      vif.usg_used_bytes <= record.used;
      vif.usg_idle_bytes <= record.idle;
      vif.usg_frame <= record.frame;
    end
    if (report_valid != report_driven) vif.rpt_valid <= report_valid;
    report_driven = report_valid;
    if (report_new) begin
      ingest_record_t record;
      if (report_timed) record = timed_reports[0].record;
      else record = report_early ? early_reports[0].record : report_queue[0].record;
      vif.rpt_alloc_id <= record.alloc_id;
      vif.rpt_bytes <= record.bytes;
      vif.rpt_frame <= record.frame;
    end
  endfunction
endclass
