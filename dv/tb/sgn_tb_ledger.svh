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
  record_kind_e window_kind[$];
  int unsigned window_size[$];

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
    window_kind.delete();
    window_size.delete();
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

  // A quiet window pays no overhead and no report field.
  function bit window(record_kind_e kind, int unsigned size);
    if (size > int'(cfg.capacity) - used || records >= MAX_RECORDS) return 0;
    used += size;
    records++;
    window_kind.push_back(kind);
    window_size.push_back(size);
    return 1;
  endfunction

  // Windows first, then bursts in order of first appearance, records in chain order.
  function void seal(int unsigned port, ref grant_record_t records_out[$]);
    int unsigned running;
    grant_record_t rec;
    running = 0;
    records_out.delete();
    foreach (window_kind[i]) begin
      rec = '0;
      rec.kind = window_kind[i];
      rec.start = BYTES_W'(running);
      rec.size = BYTES_W'(window_size[i]);
      records_out.push_back(rec);
      running += window_size[i];
    end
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
