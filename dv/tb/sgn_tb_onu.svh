// ALLOC-ID AND ONU
class sgn_alloc_spec;
  int unsigned port;
  int unsigned local_index;
  context_t ctx;
  sgn_traffic source;
  real rate;  // measured bytes per frame

  function new(int unsigned port, int unsigned local_index);
    this.port = port;
    this.local_index = local_index;
    this.ctx = '0;
    this.ctx.weight = 1;
    this.ctx.si_min = 1;
  endfunction

  function bit [ALLOC_W-1:0] alloc_id();
    return alloc_id_of(PORT_W'(port), LOCAL_W'(local_index));
  endfunction

  static function sgn_alloc_spec fixed(int unsigned port, int unsigned local_index, int unsigned onu_id,
                                       int unsigned profile, int unsigned ab_min, int unsigned si_max,
                                       int unsigned offset, int unsigned range, bit reporting = 0);
    sgn_alloc_spec spec;
    spec = new(port, local_index);
    spec.ctx.service = SVC_FIXED;
    spec.ctx.reporting = reporting;
    spec.ctx.onu_id = ONU_W'(onu_id);
    spec.ctx.profile = PROFILE_W'(profile);
    spec.ctx.ab_min = BYTES_W'(ab_min);
    spec.ctx.si_max = SI_W'(si_max);
    spec.ctx.si_min = SI_W'(si_max);
    spec.ctx.offset = SI_W'(offset);
    spec.ctx.range = RANGE_W'(range);
    return spec;
  endfunction
endclass

class sgn_onu;
  int unsigned port;
  int unsigned onu_id;
  int unsigned profile;
  real offered_rate;  // bytes per frame over all its Alloc-IDs
  sgn_alloc_spec allocs[$];

  // UPSTREAM QUEUES
  longint unsigned queue[int unsigned];  // bytes waiting per local index
  longint unsigned arrived[int unsigned];
  longint unsigned sent[int unsigned];

  function new(int unsigned port, int unsigned onu_id);
    this.port = port;
    this.onu_id = onu_id;
  endfunction

  function void add(sgn_alloc_spec spec);
    allocs.push_back(spec);
    if (!queue.exists(spec.local_index)) begin
      queue[spec.local_index] = 0;
      arrived[spec.local_index] = 0;
      sent[spec.local_index] = 0;
    end
  endfunction

  // One upstream frame of arrivals on every Alloc-ID with a source.
  function void arrive();
    foreach (allocs[i]) begin
      int unsigned bytes;
      if (allocs[i].source == null) continue;
      bytes = allocs[i].source.arrivals();
      queue[allocs[i].local_index] += bytes;
      arrived[allocs[i].local_index] += bytes;
    end
  endfunction

  // Arrivals of one more frame on one Alloc-ID, as seen by a later report in the same upstream frame.
  function void arrive_one(int unsigned local_index);
    foreach (allocs[i]) begin
      int unsigned bytes;
      if (allocs[i].local_index != local_index || allocs[i].source == null) continue;
      bytes = allocs[i].source.arrivals();
      queue[local_index] += bytes;
      arrived[local_index] += bytes;
    end
  endfunction

  // Fills one allocation from the queue, idle fill for the rest.
  function void fill(int unsigned local_index, int unsigned size, output int unsigned used, output int unsigned idle);
    longint unsigned waiting;
    waiting = queue.exists(local_index) ? queue[local_index] : 0;
    used = (waiting < size) ? int'(waiting) : size;
    idle = size - used;
    queue[local_index] = waiting - used;
    sent[local_index] += used;
  endfunction

  function int unsigned report(int unsigned local_index);
    longint unsigned waiting;
    waiting = queue.exists(local_index) ? queue[local_index] : 0;
    return (waiting > (1 << REPORT_W) - 1) ? (1 << REPORT_W) - 1 : int'(waiting);
  endfunction

  // A queue that no source feeds, set by a test.
  function void set_queue(int unsigned local_index, longint unsigned bytes);
    queue[local_index] = bytes;
  endfunction
endclass

// PORT REGISTER SET
class sgn_port_setup;
  rand bit [GRANULE_LOG_W-1:0] granule_log;
  rand bit [OVERHEAD_W-1:0] overhead[NUM_PROFILES];
  rand bit [BYTES_W-1:0] min_grant;
  rand bit [REPORT_BYTES_W-1:0] report_bytes;
  bit [BYTES_W-1:0] capacity = RESET_CAPACITY;
  bit [BYTES_W-1:0] gtd_budget = RESET_GTD_BUDGET;
  bit [CYCLE_W-1:0] cutoff = RESET_CUTOFF;
  bit [CYCLE_W-1:0] deadline = RESET_DEADLINE;

  constraint c_granule {granule_log <= MAX_GRANULE_LOG;}
  constraint c_overhead {foreach (overhead[i]) overhead[i] inside {[8 : 320]};}
  constraint c_min_grant {
    min_grant dist {
      [1 : 16] :/ 2,
      [17 : 64] :/ 1
    };
  }
  constraint c_report_bytes {report_bytes <= 8;}

  function port_cfg_t cfg();
    port_cfg_t value;
    value = default_port_cfg();
    value.enable = 1'b1;
    value.capacity = capacity;
    value.granule_log = granule_log;
    value.cutoff = cutoff;
    value.deadline = deadline;
    value.min_grant = min_grant;
    value.report_bytes = report_bytes;
    foreach (overhead[i]) value.overhead[i] = overhead[i];
    value.gtd_budget = gtd_budget;
    return value;
  endfunction
endclass

// PROVISIONING
typedef enum {
  ADMIT_PEAK,  // every booking amount together fits the limit
  ADMIT_AVERAGE  // booking amount over OFFSET, summed, fits the limit
} admission_e;

class sgn_provisioner;
  int unsigned port;
  port_cfg_t cfg;
  admission_e admission = ADMIT_PEAK;
  real load_limit;
  int unsigned max_allocs = 300;
  int unsigned max_ab_min = 2000;
  real min_rate = 1.0;  // bytes per frame per Alloc-ID
  real max_rate = 400.0;
  int unsigned max_allocs_per_onu = 4;
  int unsigned reporting_percent = 20;  // fixed Alloc-IDs that carry a report field
  int unsigned other_class_percent = 10;  // non-reporting assured, non-assured and best effort
  int unsigned reporting_class_percent = 0;  // reporting assured, non-assured and best effort
  int unsigned predictive_percent = 0;  // of the reporting ones, with a colorless companion
  int unsigned max_ab_sur = 4000;
  int unsigned mixed_profile_percent = 10;  // ONUs whose Alloc-IDs name different profiles
  int unsigned strict_percent = 30;  // offset = SImax, range 0
  int unsigned si_weight[5] = '{10, 30, 30, 20, 10};  // 1, 2-16, 17-256, 257-1023, 1024

  sgn_onu onus[$];
  sgn_alloc_spec allocs[$];
  real admitted;
  int unsigned local_pool[$];
  int unsigned onu_pool[$];

  function new(int unsigned port, port_cfg_t cfg);
    this.port = port;
    this.cfg = cfg;
    this.load_limit = 0.9 * real'(cfg.capacity);
    for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) local_pool.push_back(i);
    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_pool.push_back(i);
    local_pool.shuffle();
    onu_pool.shuffle();
  endfunction

  function int unsigned pick_si_max();
    int unsigned total;
    int unsigned draw;
    total = 0;
    foreach (si_weight[i]) total += si_weight[i];
    draw = $urandom_range(total - 1);
    foreach (si_weight[i]) begin
      if (draw < si_weight[i]) begin
        case (i)
          0: return 1;
          1: return $urandom_range(16, 2);
          2: return $urandom_range(256, 17);
          3: return $urandom_range(1023, 257);
          default: return WHEEL_SLOTS;
        endcase
      end
      draw -= si_weight[i];
    end
    return 1;
  endfunction

  function real log_uniform(real low, real high);
    return low * $pow(high / low, sgn_traffic::uniform());
  endfunction

  // Profile follows the ONU rate class: quartiles of the log rate span.
  function int unsigned profile_of_rate(real rate);
    real position;
    position = $ln(rate / min_rate) / $ln(max_rate * real'(max_allocs_per_onu) / min_rate);
    if (position < 0.25) return 0;
    if (position < 0.5) return 1;
    if (position < 0.75) return 2;
    return 3;
  endfunction

  function int unsigned worst_overhead(sgn_onu onu, bit mixed);
    int unsigned worst;
    worst = cfg.overhead[onu.profile];
    if (mixed) foreach (cfg.overhead[i]) if (cfg.overhead[i] > worst) worst = cfg.overhead[i];
    return worst;
  endfunction

  function void fill_timing(sgn_alloc_spec spec, int unsigned si_max);
    int unsigned range;
    spec.ctx.si_max = SI_W'(si_max);
    if ($urandom_range(99) < strict_percent) begin
      spec.ctx.offset = SI_W'(si_max);
      spec.ctx.range  = '0;
    end else begin
      range = (si_max > 1) ? $urandom_range((si_max - 1 < 7) ? si_max - 1 : 7) : 0;
      spec.ctx.range  = RANGE_W'(range);
      spec.ctx.offset = SI_W'($urandom_range(si_max - range, 1));
    end
  endfunction

  function void fill_service(sgn_alloc_spec spec);
    int unsigned draw;
    draw = $urandom_range(99);
    if (draw < reporting_class_percent) begin
      spec.ctx.service = service_e'($urandom_range(3, 1));
      spec.ctx.reporting = 1'b1;
      spec.ctx.ab_sur = BYTES_W'($urandom_range(max_ab_sur));
      spec.ctx.weight = WEIGHT_W'($urandom_range(255, 1));
      spec.ctx.pred_cap = BYTES_W'($urandom_range(4000, 64));
      spec.ctx.predictive = ($urandom_range(99) < predictive_percent);
    end else if (draw < reporting_class_percent + other_class_percent) begin
      spec.ctx.service = service_e'($urandom_range(3, 1));
      spec.ctx.reporting = 1'b0;
      spec.ctx.ab_sur = BYTES_W'($urandom_range(max_ab_sur));
      spec.ctx.weight = WEIGHT_W'($urandom_range(255, 1));
    end else begin
      spec.ctx.service = SVC_FIXED;
      spec.ctx.reporting = ($urandom_range(99) < reporting_percent);
    end
    spec.ctx.si_min = SI_W'($urandom_range(WHEEL_SLOTS, 1));
  endfunction

  // The next service is placed OFFSET frames after the last one, so an Alloc-ID that is never refused
  // takes its booking amount about every OFFSET frames, however long its SImax.
  function real admission_cost(sgn_alloc_spec spec, int unsigned overhead);
    real amount;
    amount = real'(fixed_request_bytes(spec.ctx, cfg) + overhead +
                   (spec.ctx.reporting ? int'(cfg.report_bytes) : 0));
    return (admission == ADMIT_PEAK) ? amount : amount / real'(spec.ctx.offset);
  endfunction

  // Draws ONUs and their Alloc-IDs until the port holds max_allocs or the load limit refuses more.
  function void build();
    int unsigned refusals;
    refusals = 0;
    while (allocs.size() < max_allocs && refusals < 64 && local_pool.size() > 0) begin
      sgn_onu onu;
      int unsigned count;
      bit mixed;
      onu = new(port, onu_pool.pop_front());
      count = $urandom_range(max_allocs_per_onu, 1);
      onu.offered_rate = log_uniform(min_rate, max_rate * real'(count));
      onu.profile = profile_of_rate(onu.offered_rate);
      mixed = ($urandom_range(99) < mixed_profile_percent);
      for (int unsigned i = 0; i < count && allocs.size() < max_allocs && local_pool.size() > 0; i++) begin
        sgn_alloc_spec spec;
        real cost;
        int unsigned ab_min;
        spec = new(port, local_pool[0]);
        spec.ctx.onu_id = ONU_W'(onu.onu_id);
        spec.ctx.profile = PROFILE_W'(mixed ? $urandom_range(NUM_PROFILES - 1) : onu.profile);
        spec.source = make_traffic(onu.offered_rate / real'(count));
        spec.rate = spec.source.measure(32);
        fill_service(spec);
        fill_timing(spec, pick_si_max());
        ab_min = int'($ceil(spec.rate * real'(spec.ctx.si_max)));
        if (ab_min < 1) ab_min = 1;
        if (ab_min > max_ab_min) ab_min = max_ab_min;
        spec.ctx.ab_min = BYTES_W'(ab_min);
        cost = admission_cost(spec, worst_overhead(onu, mixed));
        if (admitted + cost > load_limit) begin
          refusals++;
          continue;
        end
        admitted += cost;
        void'(local_pool.pop_front());
        onu.add(spec);
        allocs.push_back(spec);
      end
      if (onu.allocs.size() > 0) onus.push_back(onu);

      // Colorless companions on the same ONU
      foreach (onu.allocs[i]) begin
        if (!onu.allocs[i].ctx.predictive) continue;
        onu.allocs[i].ctx.companion = LOCAL_W'(onu.allocs[$urandom_range(onu.allocs.size() - 1)].local_index);
      end
    end
  endfunction
endclass
