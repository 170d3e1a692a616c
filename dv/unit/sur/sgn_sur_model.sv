// EXPECTED TRAFFIC OF ONE SURPLUS PHASE
typedef struct {
  int unsigned local_index;
  int unsigned onu;
  int unsigned profile;
  int unsigned bytes;
  bit report;
} sur_request_t;

typedef struct {
  int unsigned local_index;
  request_t word;
} sur_write_t;

class sgn_sur_plan;
  sur_request_t requests[$];
  sur_write_t writes[$];
  int unsigned inserts[$];  // local indices given an SImin event
  int unsigned received[ALLOCS_PER_PORT];
  bit overloaded[2];
  longint unsigned ceiling[2];
  int unsigned room[2];
  int unsigned final_bytes;
  int unsigned leftover_bytes;
  int unsigned final_refusals;  // final-pass shares refused with a record still free
  int unsigned contenders[2];
endclass

// SURPLUS MODEL
// Ceilings are found by walking the steps of the tier total upward, one share change at a time, which is
// slow on huge ceilings and independent of the bisection the design uses.
class sgn_sur_model;
  localparam longint unsigned TOP = (1 << BYTES_W) - 1;

  int unsigned pointer[NUM_PORTS][2];

  function void clear();
    foreach (pointer[p]) pointer[p] = '{0, 0};
  endfunction

  function int unsigned share(sgn_grant_model ledger, visit_t item, longint unsigned level);
    longint unsigned part;
    int unsigned rounded;
    part = level * longint'(item.weight);
    if (part > longint'(item.demand)) part = longint'(item.demand);
    rounded = ledger.round_down(int'(part));
    return (rounded < ledger.min_grant) ? 0 : rounded;
  endfunction

  // A dropped share leaves its held cost in the total.
  function longint unsigned tier_total(sgn_grant_model ledger, visit_t tier[$], int unsigned cost[$],
                                       int unsigned held[$], longint unsigned level);
    longint unsigned sum;
    sum = 0;
    foreach (tier[i]) begin
      int unsigned part;
      part = share(ledger, tier[i], level);
      sum += (part > 0) ? part + cost[i] : held[i];
    end
    return sum;
  endfunction

  // Next ceiling above level where the share of item grows, or TOP + 1 when it never does.
  function longint unsigned next_step(sgn_grant_model ledger, visit_t item, longint unsigned level);
    longint unsigned granule;
    longint unsigned target;
    int unsigned now;
    granule = longint'(1) << ledger.granule_log;
    now = share(ledger, item, level);
    if (now >= share(ledger, item, TOP)) return TOP + 1;
    if (now == 0) begin
      target = (ledger.min_grant > granule) ? longint'(ledger.min_grant) : granule;
      target = (target + granule - 1) / granule * granule;
    end else begin
      target = longint'(now) + granule;
    end
    return (target + longint'(item.weight) - 1) / longint'(item.weight);
  endfunction

  function longint unsigned ceiling(sgn_grant_model ledger, visit_t tier[$], int unsigned cost[$], int unsigned held[$],
                                    int unsigned room);
    longint unsigned level;
    level = 0;
    if (tier_total(ledger, tier, cost, held, 0) > room) return 0;
    forever begin
      longint unsigned next;
      next = TOP + 1;
      foreach (tier[i]) begin
        longint unsigned step;
        step = next_step(ledger, tier[i], level);
        if (step < next) next = step;
      end
      if (next > TOP) return TOP;
      if (tier_total(ledger, tier, cost, held, next) > room) return next - 1;
      level = next;
    end
  endfunction

  function void settle(sgn_grant_model ledger, visit_t tier[$], int unsigned which, sgn_sur_plan plan);
    int unsigned cost[$];
    int unsigned held[$];
    bit onu_taken[NUM_ONUS];
    int unsigned onu_count[NUM_ONUS];
    int unsigned room;
    room = ledger.capacity - ledger.used;
    plan.room[which] = room;
    plan.contenders[which] = tier.size();
    if (tier.size() == 0) return;

    // Costs against the ledger at the tier start. The first contender of a new ONU carries its
    // overhead, and holds it when the ONU has other contenders in the tier.
    foreach (tier[i]) onu_count[tier[i].onu_id]++;
    foreach (tier[i]) begin
      int unsigned amount;
      int unsigned kept;
      amount = 0;
      kept = 0;
      if (!ledger.onu_present[tier[i].onu_id] && !onu_taken[tier[i].onu_id]) begin
        amount += ledger.overhead[tier[i].profile];
        if (onu_count[tier[i].onu_id] > 1) kept = ledger.overhead[tier[i].profile];
      end
      onu_taken[tier[i].onu_id] = 1;
      if (tier[i].reporting && !ledger.flagged[tier[i].local_index]) amount += ledger.report_bytes;
      cost.push_back(amount);
      held.push_back(kept);
    end

    plan.overloaded[which] = tier_total(ledger, tier, cost, held, TOP) > room;
    plan.ceiling[which] = plan.overloaded[which] ? ceiling(ledger, tier, cost, held, room) : TOP;

    foreach (tier[i]) begin
      sur_request_t item;
      int unsigned granted;
      int unsigned refused_before;
      item.bytes = share(ledger, tier[i], plan.ceiling[which]);
      if (item.bytes == 0) continue;
      item.local_index = tier[i].local_index;
      item.onu = tier[i].onu_id;
      item.profile = tier[i].profile;
      item.report = tier[i].reporting;
      plan.requests.push_back(item);
      refused_before = ledger.full_refusals;
      if (ledger.request(make_request(item.local_index, item.onu, item.profile, item.bytes, item.report, 0), granted)) begin
        plan.received[item.local_index] += granted;
        plan.final_bytes += granted;
        if (granted != item.bytes) plan.final_refusals++;
      end else if (ledger.full_refusals == refused_before) begin
        plan.final_refusals++;
      end
    end
  endfunction

  function void leftover(sgn_grant_model ledger, int unsigned port, visit_t tier[$], int unsigned which,
                         sgn_sur_plan plan);
    visit_t ordered[$];
    int shift;
    int last;
    if (tier.size() == 0) return;
    ordered = tier;
    ordered.sort() with (item.local_index);
    shift = 0;
    while (shift < ordered.size() && ordered[shift].local_index < pointer[port][which]) shift++;
    if (shift == ordered.size()) shift = 0;
    repeat (shift) ordered.push_back(ordered.pop_front());
    last = -1;
    foreach (ordered[k]) begin
      sur_request_t item;
      int unsigned granted;
      if (plan.received[ordered[k].local_index] >= ordered[k].demand) continue;
      item.local_index = ordered[k].local_index;
      item.onu = ordered[k].onu_id;
      item.profile = ordered[k].profile;
      item.report = ordered[k].reporting;
      item.bytes = ordered[k].demand - plan.received[item.local_index];
      plan.requests.push_back(item);
      if (ledger.request(make_request(item.local_index, item.onu, item.profile, item.bytes, item.report, 0), granted) &&
          granted > 0) begin
        plan.received[item.local_index] += granted;
        plan.leftover_bytes += granted;
        last = int'(item.local_index);
      end
    end
    if (last >= 0) pointer[port][which] = (last + 1) % ALLOCS_PER_PORT;
  endfunction

  // Whole surplus phase of one job against a ledger, which it changes as the design's requests would.
  function sgn_sur_plan run(sgn_grant_model ledger, int unsigned port, visit_t visits[$]);
    sgn_sur_plan plan;
    visit_t tier[2][$];
    plan = new();
    foreach (plan.received[a]) plan.received[a] = 0;
    plan.final_bytes = 0;
    plan.leftover_bytes = 0;
    plan.final_refusals = 0;
    plan.overloaded = '{0, 0};
    plan.ceiling = '{0, 0};
    plan.room = '{0, 0};
    foreach (visits[i]) begin
      if (!visits[i].contender) continue;
      if (visits[i].service == SVC_NON_ASSURED) tier[0].push_back(visits[i]);
      else if (visits[i].service == SVC_BEST_EFFORT) tier[1].push_back(visits[i]);
    end

    settle(ledger, tier[0], 0, plan);
    if (!plan.overloaded[0]) settle(ledger, tier[1], 1, plan);
    leftover(ledger, port, tier[0], 0, plan);
    if (!plan.overloaded[0]) leftover(ledger, port, tier[1], 1, plan);

    // Write-back in visit order
    foreach (visits[i]) begin
      sur_write_t write;
      int unsigned got;
      got = plan.received[visits[i].local_index];
      write.local_index = visits[i].local_index;
      write.word = visits[i].word.request_word;
      write.word.request = (visits[i].word.request_word.request > got) ?
          visits[i].word.request_word.request - got : '0;
      if (got > 0 && visits[i].si_min > 1) begin
        write.word.eligible = 1'b0;
        plan.inserts.push_back(visits[i].local_index);
      end
      plan.writes.push_back(write);
    end
    return plan;
  endfunction
endclass
