class sgn_grant_model;
  typedef struct {
    record_kind_e kind;  // REC_DATA, or a window that carries only its size
    int unsigned local_index;
    int unsigned onu;
    int unsigned profile;
    int unsigned bytes;
    bit report;
    bit whole;
  } request_t;

  // SETTINGS OF THE JOB
  port_cfg_t cfg;
  int unsigned port;
  int unsigned capacity;
  int unsigned min_grant;
  int unsigned granule_log;
  int unsigned report_bytes;
  int unsigned overhead[NUM_PROFILES];

  // LEDGER
  int unsigned used;
  int unsigned records;
  bit [ALLOCS_PER_PORT-1:0] alloc_present;
  bit [ALLOCS_PER_PORT-1:0] flagged;
  int unsigned size[ALLOCS_PER_PORT];
  bit [NUM_ONUS-1:0] onu_present;
  int unsigned burst_profile[NUM_ONUS];
  int unsigned onu_order[$];
  int unsigned chain[NUM_ONUS][$];
  record_kind_e window_kind[$];
  int unsigned window_size[$];
  int unsigned full_refusals;  // requests refused because the list had no record left

  function void start(int unsigned job_port, port_cfg_t cfg);
    foreach (onu_order[i]) begin
      foreach (chain[onu_order[i]][j]) begin
        alloc_present[chain[onu_order[i]][j]] = 0;
        flagged[chain[onu_order[i]][j]] = 0;
        size[chain[onu_order[i]][j]] = 0;
      end
      chain[onu_order[i]].delete();
      onu_present[onu_order[i]] = 0;
    end
    onu_order.delete();
    window_kind.delete();
    window_size.delete();
    this.cfg = cfg;
    port = job_port;
    capacity = int'(cfg.capacity);
    min_grant = int'(cfg.min_grant);
    granule_log = int'(cfg.granule_log);
    report_bytes = int'(cfg.report_bytes);
    foreach (overhead[i]) overhead[i] = int'(cfg.overhead[i]);
    used = 0;
    records = 0;
    full_refusals = 0;
  endfunction

  function void clear();
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      alloc_present[a] = 0;
      flagged[a] = 0;
      size[a] = 0;
    end
    for (int unsigned o = 0; o < NUM_ONUS; o++) begin
      onu_present[o]   = 0;
      burst_profile[o] = 0;
      chain[o].delete();
    end
    onu_order.delete();
    window_kind.delete();
    window_size.delete();
    used = 0;
    records = 0;
    full_refusals = 0;
  endfunction

  // The copy is shallow, which is enough because the ledger holds no object handles.
  function sgn_grant_model copy();
    sgn_grant_model twin;
    twin = new this;
    return twin;
  endfunction

  function int unsigned round_down(int unsigned bytes);
    return (bytes >> granule_log) << granule_log;
  endfunction

  // One data request, answered with the granted bytes.
  function bit request(request_t item, output int unsigned granted);
    bit new_onu;
    bit new_alloc;
    int charge;
    int flag_charge;
    int room;
    int avail;
    int unsigned take;

    granted = 0;

    // A window pays no overhead and no report field and makes nothing present
    if (item.kind != REC_DATA) begin
      if (item.kind == REC_EMPTY) return 0;
      if (item.bytes > capacity - used || records == MAX_RECORDS) return 0;
      used += item.bytes;
      records++;
      window_kind.push_back(item.kind);
      window_size.push_back(item.bytes);
      granted = item.bytes;
      return 1;
    end

    new_onu = !onu_present[item.onu];
    new_alloc = !alloc_present[item.local_index];
    charge = new_onu ? int'(overhead[item.profile]) : 0;
    flag_charge = (item.report && !flagged[item.local_index]) ? int'(report_bytes) : 0;
    room = int'(capacity) - int'(used);
    avail = room - charge - flag_charge;

    // Refusals
    if (new_alloc && records == MAX_RECORDS) begin
      full_refusals++;
      return 0;
    end
    if (new_onu && room < charge + flag_charge + int'(min_grant)) return 0;
    if (avail < 0) return 0;

    if (item.whole) begin
      if (item.bytes > avail) return 0;
      if (item.bytes != 0 && item.bytes < min_grant) return 0;
      take = item.bytes;
    end else begin
      take = round_down((item.bytes < avail) ? item.bytes : avail);
      if (item.bytes > 0 && take < min_grant) return 0;
    end

    // Grant
    used += charge + flag_charge + take;
    size[item.local_index] += take;
    if (item.report) flagged[item.local_index] = 1;
    if (new_alloc) begin
      alloc_present[item.local_index] = 1;
      chain[item.onu].push_back(item.local_index);
      records++;
    end
    if (new_onu) begin
      onu_present[item.onu] = 1;
      onu_order.push_back(item.onu);
      burst_profile[item.onu] = item.profile;
    end
    granted = take;
    return 1;
  endfunction

  // Windows first in the order granted, then bursts in order of first grant, each paying its overhead once, records at the running offset.
  // Returns where the last record ends, which must equal the bytes used.
  function int unsigned seal(ref grant_record_t list[$]);
    int unsigned offset;
    list.delete();
    offset = 0;
    foreach (window_kind[i]) begin
      grant_record_t record;
      record = '0;
      record.kind = window_kind[i];
      record.start = BYTES_W'(offset);
      record.size = BYTES_W'(window_size[i]);
      list.push_back(record);
      offset += window_size[i];
    end
    foreach (onu_order[i]) begin
      int unsigned onu;
      onu = onu_order[i];
      offset += overhead[burst_profile[onu]];
      foreach (chain[onu][j]) begin
        grant_record_t record;
        int unsigned   local_index;
        local_index = chain[onu][j];
        record = '0;
        record.kind = REC_DATA;
        record.alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(local_index));
        record.onu_id = ONU_W'(onu);
        record.start = BYTES_W'(offset);
        record.size = BYTES_W'(size[local_index]);
        record.profile = PROFILE_W'(burst_profile[onu]);
        record.report = flagged[local_index];
        list.push_back(record);
        offset += size[local_index] + (flagged[local_index] ? report_bytes : 0);
      end
    end
    return offset;
  endfunction
endclass

// REQUESTS
function automatic sgn_grant_model::request_t make_request(
    int unsigned local_index, int unsigned onu, int unsigned profile, int unsigned bytes, bit report, bit whole);
  sgn_grant_model::request_t item;
  item.kind = REC_DATA;
  item.local_index = local_index;
  item.onu = onu;
  item.profile = profile;
  item.bytes = bytes;
  item.report = report;
  item.whole = whole;
  return item;
endfunction

function automatic sgn_grant_model::request_t make_window(record_kind_e kind, int unsigned bytes);
  sgn_grant_model::request_t item;
  item = make_request(0, 0, 0, bytes, 0, 1);
  item.kind = kind;
  return item;
endfunction
