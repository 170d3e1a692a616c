// INDEPENDENT SERVICE TRACKING
typedef struct {
  bit active;
  bit ever_active;
  bit [BYTES_W-1:0] ab_min;
  bit [SI_W-1:0] si_max;
  bit [FRAME_W-1:0] last_service;
  bit in_miss;
  bit guaranteed;
  bit fixed_like;
  bit [SI_W-1:0] si_min;
  bit surplus_seen;
  bit [FRAME_W-1:0] last_surplus;
  bit [SI_W-1:0] surplus_si_min;  // SImin when the last surplus was granted
} service_track_t;

class sgn_scoreboard;
  sgn_ref_model model;
  string test_name;
  int unsigned seed;
  string failures[$];
  int unsigned max_failures = 20;

  // Per-port expectations set by the test
  bit allow_skip[NUM_PORTS];
  bit miss_target_zero[NUM_PORTS];
  int unsigned late_margin = 8;

  // RESULTS
  int unsigned lists[NUM_PORTS];
  int unsigned records[NUM_PORTS];
  int unsigned empty_lists[NUM_PORTS];
  int unsigned late_lists[NUM_PORTS];
  int unsigned max_records[NUM_PORTS];
  int unsigned max_used[NUM_PORTS];
  longint unsigned max_seal_bound[NUM_PORTS];  // cutoff to first offered beat
  int unsigned window_misses[NUM_PORTS];
  int unsigned simin_violations[NUM_PORTS];
  int unsigned surplus_grants[NUM_PORTS];
  longint unsigned surplus_bytes[NUM_PORTS];
  int unsigned windows_seen[NUM_PORTS];
  int unsigned carried[NUM_PORTS];
  bit [FRAME_W-1:0] skipped_frames[NUM_PORTS][$];
  sgn_grant_list history[NUM_PORTS][bit [FRAME_W-1:0]];
  bit keep_history;

  // Independent view of provisioning
  stage_entry_t commands[NUM_PORTS][$];
  bit [FRAME_W-1:0] tick_frames[NUM_PORTS][$];
  service_track_t track[NUM_PORTS][ALLOCS_PER_PORT];

  function new(sgn_ref_model model, string test_name, int unsigned seed);
    this.model = model;
    this.test_name = test_name;
    this.seed = seed;
    reset();
  endfunction

  // A reset of the block clears its error counters, so the counts compared with them restart too.
  function void reset();
    foreach (lists[p]) begin
      commands[p].delete();
      tick_frames[p].delete();
      skipped_frames[p].delete();
      late_lists[p] = 0;
      foreach (track[p][a]) track[p][a] = '{default: 0};
    end
  endfunction

  function void fail(string text);
    string line;
    line = $sformatf("%s seed %0d: %s", test_name, seed, text);
    $display("ERROR: %s", line);
    failures.push_back(line);
    if (failures.size() >= max_failures) begin
      $display("TEST FAILED: %s: %0d errors, first: %s", test_name, failures.size(), failures[0]);
      $fatal(1);
    end
  endfunction

  // NOTIFICATIONS
  function void tick_taken(int unsigned port, bit [FRAME_W-1:0] list_frame);
    tick_frames[port].push_back(list_frame);
  endfunction

  function void command_accepted(int unsigned port, stage_entry_t entry);
    commands[port].push_back(entry);
  endfunction

  // INDEPENDENT VIEW
  function void apply_commands(int unsigned port, bit [FRAME_W-1:0] frame);
    while (commands[port].size() > 0 && frame_at_or_before(commands[port][0].target, frame)) begin
      stage_entry_t entry;
      int unsigned a;
      entry = commands[port].pop_front();
      a = entry.local_index;
      case (entry.op)
        COMMIT_ACTIVATE: begin
          track[port][a].active = 1;
          track[port][a].ever_active = 1;
          track[port][a].ab_min = entry.ctx.ab_min;
          track[port][a].si_max = entry.ctx.si_max;
          track[port][a].last_service = frame - 1'b1;
          track[port][a].in_miss = 0;
          track[port][a].guaranteed = 1;
          track[port][a].fixed_like = fixed_like(entry.ctx);
          track[port][a].si_min = entry.ctx.si_min;
          track[port][a].surplus_seen = 0;
        end
        COMMIT_MODIFY: begin
          if (track[port][a].active) begin
            track[port][a].ab_min = entry.ctx.ab_min;
            track[port][a].si_max = entry.ctx.si_max;
            track[port][a].fixed_like = fixed_like(entry.ctx);
            track[port][a].si_min = entry.ctx.si_min;
          end
        end
        default: track[port][a].active = 0;
      endcase
    end
  endfunction

  // Every window of SImax list frames holds a grant of at least ABmin. A reporting Alloc-ID is served
  // by any record, because its guaranteed request follows its report.
  function void check_windows(int unsigned port, bit [FRAME_W-1:0] frame, bit served[ALLOCS_PER_PORT]);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      if (!track[port][a].active || !track[port][a].guaranteed) continue;
      if (served[a]) begin
        track[port][a].last_service = frame;
        track[port][a].in_miss = 0;
      end else if (int'(FRAME_W'(frame - track[port][a].last_service)) >= int'(track[port][a].si_max) &&
                   !track[port][a].in_miss) begin
        track[port][a].in_miss = 1;
        window_misses[port]++;
        if (miss_target_zero[port])
          fail($sformatf("port %0d frame %0d alloc 0x%03h: no grant of ABmin %0d within SImax %0d, last at %0d",
                         port, frame, alloc_id_of(PORT_W'(port), LOCAL_W'(a)), track[port][a].ab_min,
                         track[port][a].si_max, track[port][a].last_service));
      end
    end
  endfunction

  // No surplus sooner than SImin after the last surplus of the same instance.
  function void check_surplus(int unsigned port, bit [FRAME_W-1:0] frame, sgn_job_result expected);
    foreach (expected.surplus[a]) begin
      surplus_grants[port]++;
      surplus_bytes[port] += expected.surplus[a];
      if (track[port][a].surplus_seen &&
          int'(FRAME_W'(frame - track[port][a].last_surplus)) < int'(track[port][a].surplus_si_min)) begin
        simin_violations[port]++;
        fail($sformatf("port %0d frame %0d alloc 0x%03h: %0d surplus bytes %0d frames after the last, SImin %0d",
                       port, frame, alloc_id_of(PORT_W'(port), LOCAL_W'(a)), expected.surplus[a],
                       FRAME_W'(frame - track[port][a].last_surplus), track[port][a].surplus_si_min));
      end
      track[port][a].surplus_seen = 1;
      track[port][a].last_surplus = frame;
      track[port][a].surplus_si_min = track[port][a].si_min;
    end
  endfunction

  function void advance_independent(int unsigned port, bit [FRAME_W-1:0] frame, sgn_grant_list list,
                                    sgn_job_result expected);
    bit served[ALLOCS_PER_PORT];
    while (tick_frames[port].size() > 0) begin
      bit [FRAME_W-1:0] tick_frame;
      tick_frame = tick_frames[port].pop_front();
      apply_commands(port, tick_frame);
      foreach (served[a]) served[a] = 0;
      if (tick_frame == frame) begin
        foreach (list.records[i]) begin
          int unsigned a;
          a = list.records[i].alloc_id[LOCAL_W-1:0];
          if (list.records[i].kind != REC_DATA) continue;
          if (!track[port][a].fixed_like && track[port][a].active) served[a] = 1;
          if (!track[port][a].active)
            fail($sformatf("port %0d frame %0d alloc 0x%03h: granted %0d bytes while %s", port, frame,
                           list.records[i].alloc_id, list.records[i].size,
                           track[port][a].ever_active ? "deactivated" : "never activated"));
          else if (list.records[i].size >= track[port][a].ab_min) served[a] = 1;
        end
        check_windows(port, tick_frame, served);
        check_surplus(port, tick_frame, expected);
        return;
      end
      check_windows(port, tick_frame, served);
    end
    fail($sformatf("port %0d frame %0d: list for a frame whose tick was never taken", port, frame));
  endfunction

  // STRUCTURE
  function void check_structure(sgn_grant_list list, port_cfg_t cfg);
    int unsigned end_byte;
    int signed current_onu;
    int unsigned burst_profile;
    bit onu_seen[NUM_ONUS];
    bit alloc_seen[ALLOCS_PER_PORT];
    string where;
    where = $sformatf("port %0d frame %0d", list.port, list.frame);
    if (list.empty_marker) begin
      grant_record_t marker;
      marker = '0;
      marker.kind = REC_EMPTY;
      if (list.records.size() != 1 || list.records[0] != marker)
        fail($sformatf("%s: malformed empty-list marker %s in %0d beats", where, record_text(list.records[0]),
                       list.records.size()));
      return;
    end
    if (list.records.size() > MAX_RECORDS) fail($sformatf("%s: %0d records", where, list.records.size()));

    end_byte = 0;
    current_onu = -1;
    burst_profile = 0;
    foreach (list.records[i]) begin
      grant_record_t rec;
      int unsigned a;
      rec = list.records[i];
      a = rec.alloc_id[LOCAL_W-1:0];

      // Quiet windows lead the list, back to back
      if (rec.kind == REC_SN_WINDOW || rec.kind == REC_RANGING_WINDOW) begin
        windows_seen[list.port]++;
        if (current_onu != -1 || rec.start != end_byte || rec.alloc_id != 0 || rec.onu_id != 0 ||
            rec.profile != 0 || rec.report)
          fail($sformatf("%s record %0d: misplaced or malformed window %s", where, i, record_text(rec)));
        end_byte = rec.start + rec.size;
        continue;
      end
      if (rec.kind != REC_DATA) begin
        fail($sformatf("%s record %0d: kind %s in a data list", where, i, rec.kind.name()));
        continue;
      end
      if (rec.alloc_id[ALLOC_W-1:LOCAL_W] != list.port)
        fail($sformatf("%s record %0d: alloc 0x%03h of another port", where, i, rec.alloc_id));
      if (alloc_seen[a]) fail($sformatf("%s alloc 0x%03h: two records", where, rec.alloc_id));
      alloc_seen[a] = 1;
      if (rec.size == 0 && !rec.report)
        fail($sformatf("%s alloc 0x%03h: zero-byte record without the report flag", where, rec.alloc_id));
      else if (rec.size != 0 && rec.size < cfg.min_grant)
        fail($sformatf("%s alloc 0x%03h: %0d bytes, under the minimum grant %0d", where, rec.alloc_id, rec.size,
                       cfg.min_grant));
      if (round_down_granule(rec.size, cfg.granule_log) != rec.size)
        fail($sformatf("%s alloc 0x%03h: %0d bytes, not whole granules of %0d", where, rec.alloc_id, rec.size,
                       1 << cfg.granule_log));

      // Burst boundaries
      if (int'(rec.onu_id) != current_onu) begin
        if (onu_seen[rec.onu_id])
          fail($sformatf("%s alloc 0x%03h: ONU %0d split over two bursts", where, rec.alloc_id, rec.onu_id));
        onu_seen[rec.onu_id] = 1;
        current_onu = int'(rec.onu_id);
        burst_profile = rec.profile;
        if (int'(rec.start) < int'(cfg.overhead[rec.profile]) ||
            int'(rec.start) - int'(cfg.overhead[rec.profile]) < int'(end_byte))
          fail($sformatf("%s alloc 0x%03h: burst at %0d with overhead %0d overlaps the previous end %0d", where,
                         rec.alloc_id, rec.start, cfg.overhead[rec.profile], end_byte));
      end else begin
        if (rec.profile != burst_profile)
          fail($sformatf("%s alloc 0x%03h: profile %0d inside a burst of profile %0d", where, rec.alloc_id,
                         rec.profile, burst_profile));
        if (rec.start < end_byte)
          fail($sformatf("%s alloc 0x%03h: start %0d overlaps the previous end %0d", where, rec.alloc_id,
                         rec.start, end_byte));
      end
      end_byte = rec.start + rec.size + (rec.report ? cfg.report_bytes : 0);
    end
    if (end_byte > cfg.capacity)
      fail($sformatf("%s: list ends at byte %0d, over the capacity %0d", where, end_byte, cfg.capacity));
    if (end_byte > max_used[list.port]) max_used[list.port] = end_byte;
  endfunction

  // MODEL COMPARISON
  function void compare(sgn_grant_list list, sgn_job_result expected);
    int unsigned shown;
    int unsigned count;
    string where;
    grant_record_t seen_records[$];
    where = $sformatf("port %0d frame %0d", list.port, list.frame);
    if (!list.empty_marker) seen_records = list.records;
    if (seen_records.size() != expected.records.size())
      fail($sformatf("%s: expected %0d records, seen %0d", where, expected.records.size(), seen_records.size()));
    shown = 0;
    count = (seen_records.size() < expected.records.size()) ? seen_records.size() : expected.records.size();
    for (int unsigned i = 0; i < count && shown < 4; i++) begin
      if (seen_records[i] != expected.records[i]) begin
        fail($sformatf("%s record %0d alloc 0x%03h: expected %s, seen %s", where, i, expected.records[i].alloc_id,
                       record_text(expected.records[i]), record_text(seen_records[i])));
        shown++;
      end
    end
    if (shown == 0 && seen_records.size() > expected.records.size())
      fail($sformatf("%s: unexpected record %s", where, record_text(seen_records[expected.records.size()])));
    else if (shown == 0 && seen_records.size() < expected.records.size())
      fail($sformatf("%s alloc 0x%03h: missing record, expected %s", where,
                     expected.records[seen_records.size()].alloc_id,
                     record_text(expected.records[seen_records.size()])));
  endfunction

  // The late flag is known when the list was offered before its deadline or the deadline preceded the cutoff.
  function void check_late(sgn_grant_list list, sgn_job_result expected);
    if (list.late) late_lists[list.port]++;
    if (list.first_valid_cycle + late_margin < expected.deadline_cycle && list.late)
      fail($sformatf("port %0d frame %0d: late flag set on a list offered at cycle %0d, deadline cycle %0d",
                     list.port, list.frame, list.first_valid_cycle, expected.deadline_cycle));
    if (expected.deadline_cycle + late_margin < expected.cutoff_cycle && !list.late)
      fail($sformatf("port %0d frame %0d: late flag clear with the deadline before the cutoff", list.port,
                     list.frame));
  endfunction

  // ENTRY
  function void check_list(sgn_grant_list list);
    sgn_job_result expected;
    int unsigned p;
    p = list.port;
    expected = model.expect_list(p, list.frame);
    if (expected == null) begin
      fail($sformatf("port %0d frame %0d: list with no tick for that frame (%0d records)", p, list.frame,
                     list.records.size()));
      return;
    end
    foreach (expected.skipped[i]) begin
      skipped_frames[p].push_back(expected.skipped[i]);
      if (!allow_skip[p]) fail($sformatf("port %0d frame %0d: no list (job skipped or list lost)", p,
                                         expected.skipped[i]));
    end

    lists[p]++;
    if (list.empty_marker) empty_lists[p]++;
    else records[p] += list.records.size();
    if (!list.empty_marker && list.records.size() > max_records[p]) max_records[p] = list.records.size();
    carried[p] += expected.carried;
    if (list.first_valid_cycle > expected.cutoff_cycle &&
        list.first_valid_cycle - expected.cutoff_cycle > max_seal_bound[p])
      max_seal_bound[p] = list.first_valid_cycle - expected.cutoff_cycle;

    check_structure(list, expected.cfg);
    compare(list, expected);
    check_late(list, expected);
    advance_independent(p, list.frame, list, expected);
    if (keep_history) history[p][list.frame] = list;
  endfunction

  // Jobs of the port that never produced a list once the stream is quiet.
  function void finish_port(int unsigned port);
    bit [FRAME_W-1:0] unseen[$];
    model.finish_port(port, unseen);
    foreach (unseen[i]) begin
      skipped_frames[port].push_back(unseen[i]);
      if (!allow_skip[port]) fail($sformatf("port %0d frame %0d: no list by the end of the test", port, unseen[i]));
    end
  endfunction
endclass
