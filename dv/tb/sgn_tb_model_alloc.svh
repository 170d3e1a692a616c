// SURPLUS CONTENDER
typedef struct {
  int unsigned local_index;
  int unsigned onu;
  int unsigned profile;
  bit reporting;
  int unsigned demand;
  int unsigned weight;
} sgn_contender_t;

// QUIET WINDOWS
// One per port. The job counters of both windows run only while the window has a size and a period.
class sgn_window_model;
  int unsigned sn_jobs;
  int unsigned sn_deferrals;
  int unsigned ranging_jobs;
  int unsigned ranging_deferrals;

  // Figures of the last job and since reset
  int unsigned last_flags;  // ERR_WINDOW pulses of the last job, 0 to 2
  int unsigned granted[2];  // serial-number, ranging
  int unsigned deferred[2];
  int unsigned flagged[2];

  function new();
    reset();
  endfunction

  function void reset();
    restart_sn();
    restart_ranging();
    last_flags = 0;
    granted = '{0, 0};
    deferred = '{0, 0};
    flagged = '{0, 0};
  endfunction

  function void restart_sn();
    sn_jobs = 0;
    sn_deferrals = 0;
  endfunction

  function void restart_ranging();
    ranging_jobs = 0;
    ranging_deferrals = 0;
  endfunction

  // Returns 1 when the window flagged ERR_WINDOW in this job.
  protected function bit handle(sgn_ledger ledger, record_kind_e kind, int unsigned size, int unsigned period,
                                ref int unsigned jobs, ref int unsigned deferrals);
    int unsigned which;
    which = (kind == REC_SN_WINDOW) ? 0 : 1;
    if (size == 0 || period == 0) return 0;
    if (jobs < 16'hFFFF) jobs++;
    if (jobs < period) return 0;
    if (ledger.window(kind, size)) begin
      jobs = 0;
      deferrals = 0;
      granted[which]++;
      return 0;
    end
    deferred[which]++;
    deferrals++;
    if (deferrals < period) return 0;
    deferrals = 0;
    flagged[which]++;
    return 1;
  endfunction

  // Runs after the fixed pass of every job that is not skipped.
  function bit job(sgn_ledger ledger, port_cfg_t cfg);
    bit sn_flag;
    bit ranging_flag;
    sn_flag = handle(ledger, REC_SN_WINDOW, cfg.sn_window_size, cfg.sn_window_period, sn_jobs, sn_deferrals);
    ranging_flag = handle(ledger, REC_RANGING_WINDOW, cfg.ranging_window_size, cfg.ranging_window_period,
                          ranging_jobs, ranging_deferrals);
    last_flags = int'(sn_flag) + int'(ranging_flag);
    return sn_flag || ranging_flag;
  endfunction
endclass

// SURPLUS
// One per port: both tiers with their ceilings and final passes, then the leftover pass. Every request goes
// through the port's ledger, which answers it exactly as it answers the other passes.
class sgn_surplus_model;
  localparam int unsigned TIER_NA = 0;
  localparam int unsigned TIER_BE = 1;
  localparam longint unsigned CEILING_MAX = (1 << BYTES_W) - 1;

  int unsigned pointer[2];

  // Figures of the last run, per tier
  bit overloaded[2];
  longint unsigned ceiling[2];
  int unsigned remainder[2];  // R at the tier start
  int unsigned tier_total[2];  // total at the chosen ceiling
  int unsigned final_bytes[2];
  int unsigned leftover_bytes[2];
  int unsigned contenders[2];

  function new();
    reset();
  endfunction

  function void reset();
    pointer = '{0, 0};
    clear_figures();
  endfunction

  protected function void clear_figures();
    for (int unsigned t = 0; t < 2; t++) begin
      overloaded[t] = 0;
      ceiling[t] = 0;
      remainder[t] = 0;
      tier_total[t] = 0;
      final_bytes[t] = 0;
      leftover_bytes[t] = 0;
      contenders[t] = 0;
    end
  endfunction

  // Fixed cost of each contender, against the ledger as it stands at the tier start. The first contender
  // of a new ONU carries the overhead. It holds the overhead when its share drops and the ONU has other
  // contenders in the tier, because one of them can still open the burst.
  protected function void settle_costs(sgn_ledger ledger, sgn_contender_t tier[$], ref int unsigned cost[$],
                                       ref int unsigned held[$]);
    bit onu_seen[int unsigned];
    int unsigned onu_count[int unsigned];
    cost.delete();
    held.delete();
    foreach (tier[i]) onu_count[tier[i].onu] = onu_count.exists(tier[i].onu) ? onu_count[tier[i].onu] + 1 : 1;
    foreach (tier[i]) begin
      int unsigned amount;
      int unsigned kept;
      amount = 0;
      kept = 0;
      if (!ledger.onu_present[tier[i].onu] && !onu_seen.exists(tier[i].onu)) begin
        amount += int'(ledger.cfg.overhead[tier[i].profile]);
        if (onu_count[tier[i].onu] > 1) kept = int'(ledger.cfg.overhead[tier[i].profile]);
      end
      onu_seen[tier[i].onu] = 1;
      if (tier[i].reporting && !ledger.flagged[tier[i].local_index]) amount += int'(ledger.cfg.report_bytes);
      cost.push_back(amount);
      held.push_back(kept);
    end
  endfunction

  protected function int unsigned share(port_cfg_t cfg, sgn_contender_t item, longint unsigned level);
    longint unsigned capped;
    int unsigned rounded;
    capped = level * longint'(item.weight);
    if (capped > longint'(item.demand)) capped = longint'(item.demand);
    rounded = int'(round_down_granule(BYTES_W'(capped), cfg.granule_log));
    return (rounded < int'(cfg.min_grant)) ? 0 : rounded;
  endfunction

  protected function longint unsigned total(port_cfg_t cfg, sgn_contender_t tier[$], int unsigned cost[$],
                                            int unsigned held[$], longint unsigned level);
    longint unsigned sum;
    sum = 0;
    foreach (tier[i]) begin
      int unsigned part;
      part = share(cfg, tier[i], level);
      sum += (part != 0) ? longint'(part) + longint'(cost[i]) : longint'(held[i]);
    end
    return sum;
  endfunction

  // Largest ceiling whose total fits the remainder, or 0 when none does. The total never falls as the
  // ceiling grows and in overload it does not fit at the top, so a bisection keeps that pair of bounds.
  protected function longint unsigned find_ceiling(port_cfg_t cfg, sgn_contender_t tier[$], int unsigned cost[$],
                                                   int unsigned held[$], int unsigned room);
    longint unsigned low;
    longint unsigned high;
    low = 0;
    high = CEILING_MAX;
    while (high - low > 1) begin
      longint unsigned middle;
      middle = (low + high) / 2;
      if (total(cfg, tier, cost, held, middle) <= longint'(room)) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  // One tier: costs, ceiling and final pass. Returns 1 when the tier is in overload.
  protected function bit settle_tier(sgn_ledger ledger, sgn_contender_t tier[$], int unsigned which,
                                     ref int unsigned received[int unsigned]);
    int unsigned cost[$];
    int unsigned held[$];
    int unsigned room;
    port_cfg_t cfg;
    cfg = ledger.cfg;
    room = (ledger.used < int'(cfg.capacity)) ? int'(cfg.capacity) - ledger.used : 0;
    remainder[which] = room;
    contenders[which] = tier.size();
    if (tier.size() == 0) return 0;

    settle_costs(ledger, tier, cost, held);
    overloaded[which] = total(cfg, tier, cost, held, CEILING_MAX) > longint'(room);
    ceiling[which] = overloaded[which] ? find_ceiling(cfg, tier, cost, held, room) : CEILING_MAX;
    tier_total[which] = int'(total(cfg, tier, cost, held, ceiling[which]));
    if (overloaded[which] && ceiling[which] < CEILING_MAX &&
        total(cfg, tier, cost, held, ceiling[which] + 1) <= longint'(room))
      $error("surplus model: ceiling %0d is not the largest that fits %0d bytes", ceiling[which], room);

    // Final pass in contender order
    foreach (tier[i]) begin
      int unsigned part;
      int unsigned granted;
      part = share(cfg, tier[i], ceiling[which]);
      if (part == 0) continue;
      if (ledger.request(tier[i].local_index, tier[i].onu, tier[i].profile, part, tier[i].reporting, 0, granted)) begin
        received[tier[i].local_index] += granted;
        final_bytes[which] += granted;
      end
    end
    return overloaded[which];
  endfunction

  // Ascending local index from the tier's pointer, wrapping.
  protected function void leftover_tier(sgn_ledger ledger, sgn_contender_t tier[$], int unsigned which,
                                        ref int unsigned received[int unsigned]);
    int order[$];
    int start;
    int last;
    if (tier.size() == 0) return;
    foreach (tier[i]) order.push_back(i);
    order.sort(index) with (tier[index].local_index);
    start = 0;
    while (start < order.size() && tier[order[start]].local_index < pointer[which]) start++;
    last = -1;
    for (int k = 0; k < order.size(); k++) begin
      sgn_contender_t item;
      int unsigned granted;
      item = tier[order[(start + k) % order.size()]];
      if (received[item.local_index] >= item.demand) continue;
      if (ledger.request(item.local_index, item.onu, item.profile, item.demand - received[item.local_index],
                         item.reporting, 0, granted) && granted > 0) begin
        received[item.local_index] += granted;
        leftover_bytes[which] += granted;
        last = int'(item.local_index);
      end
    end
    if (last >= 0) pointer[which] = (int'(last) + 1) % ALLOCS_PER_PORT;
  endfunction

  // Every contender of both tiers gets an entry in received, 0 when it was given nothing.
  function void run(sgn_ledger ledger, sgn_contender_t na[$], sgn_contender_t be[$],
                    ref int unsigned received[int unsigned]);
    bit blocked;
    clear_figures();
    received.delete();
    foreach (na[i]) received[na[i].local_index] = 0;
    foreach (be[i]) received[be[i].local_index] = 0;

    blocked = settle_tier(ledger, na, TIER_NA, received);
    if (!blocked) void'(settle_tier(ledger, be, TIER_BE, received));

    leftover_tier(ledger, na, TIER_NA, received);
    if (!blocked) leftover_tier(ledger, be, TIER_BE, received);
  endfunction
endclass
