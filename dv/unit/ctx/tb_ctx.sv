// Lint does not follow class members set and read through object handles.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package tb_ctx_pkg;
  import sgn_pkg::*;
  import sgn_rpt_pkg::held_t;
  import sgn_rpt_pkg::held_sums_t;
  import sgn_unit_pkg::fail;

  `include "sgn_ctx_model.sv"

  typedef alloc_word_t ctx_word_t;

  // Clients in rank order, the urgent indirect read aside
  localparam int NUM_CLIENTS = 4;
  localparam int CLIENT_COMMIT = 0;
  localparam int CLIENT_ENGINE = 1;
  localparam int CLIENT_INGEST = 2;
  localparam int CLIENT_INDIRECT = 3;
  localparam int NUM_OPS = 7;

  // The node-byte merges of the calendar take a bank slot of their own, ranked right below the
  // commit client.
  localparam int CLIENT_MERGE = NUM_CLIENTS;
  localparam int NUM_SLOTS = NUM_CLIENTS + 1;
  localparam int RANK[NUM_SLOTS] = '{
      CLIENT_COMMIT,
      CLIENT_MERGE,
      CLIENT_ENGINE,
      CLIENT_INGEST,
      CLIENT_INDIRECT
  };
  localparam int EVENT_DEPTH = 8;  // statistics events a bank holds
  localparam int INDIRECT_WAIT_LIMIT = 16;  // cycles before a waiting indirect request outranks
  localparam int HISTORY = 5;

  function automatic string client_name(int client);
    case (client)
      CLIENT_COMMIT: return "commit";
      CLIENT_ENGINE: return "engine";
      CLIENT_INGEST: return "ingest";
      default: return "indirect";
    endcase
  endfunction

  function automatic void fail_client(int client, string reason);
    fail($sformatf("%s: %s", client_name(client), reason));
  endfunction

  // RANDOM DATA
  function automatic ctx_word_t random_word();
    logic [351:0] wide;
    for (int chunk = 0; chunk < 11; chunk++) begin
      wide[chunk*32+:32] = $urandom();
    end
    return wide[ALLOC_WORD_W-1:0];
  endfunction

  // Tallies are mostly small, and now and then large enough to wrap a delta or outstanding.
  function automatic tally_t random_tally();
    tally_t tally;
    tally = '0;
    if ($urandom_range(3, 0) == 0) return tally;
    tally.granted = BYTES_W'($urandom_range(2, 0) == 0 ? $urandom() : $urandom_range(2000, 0));
    tally.used = BYTES_W'($urandom_range(2, 0) == 0 ? $urandom() : $urandom_range(2000, 0));
    tally.idle = BYTES_W'($urandom_range(1, 0) == 0 ? 0 : $urandom_range(300, 0));
    return tally;
  endfunction

  // Node bytes are mostly a few fixed services, now and then as many as a node can own.
  function automatic logic [NODE_BYTES_W-1:0] random_node_bytes();
    if ($urandom_range(7, 0) == 0) return NODE_BYTES_W'($urandom_range((1 << NODE_BYTES_W) - 1, 1));
    return NODE_BYTES_W'($urandom_range(30_000, 1));
  endfunction

  function automatic logic [REPORT_W-1:0] random_bytes();
    int pick;
    pick = $urandom_range(9, 0);
    case (pick)
      0: return '0;
      1: return '1;
      2, 3, 4, 5: return REPORT_W'($urandom_range(1023, 0));
      default: return REPORT_W'($urandom());
    endcase
  endfunction

  function automatic ctx_word_t with_request(ctx_word_t word, logic [REPORT_W-1:0] bytes);
    word.request_word.request = bytes;
    return word;
  endfunction

  function automatic bit op_writes(ctx_op_e op);
    return op inside {CTX_WRITE, CTX_ACTIVATE, CTX_MERGE, CTX_SUB_REQUEST, CTX_NODE_BYTES};
  endfunction

  function automatic ctx_word_t random_mask();
    ctx_word_t mask;
    int pick;
    pick = $urandom_range(9, 0);
    case (pick)
      0: mask = '1;
      1: mask = '0;
      2: mask = with_request('0, '1);
      3: begin
        mask = '0;
        mask.request_word = '1;
      end
      default: mask = random_word();
    endcase
    return mask;
  endfunction

  // HELD RECORDS
  // Records that the report buffer would hold for one Alloc-ID, applied by the rules of the
  // specification in the order taken.
  function automatic bit framed_early(request_t request, int unsigned frame);
    int unsigned ahead;
    ahead = (int'(request.activation_frame) - int'(frame)) & 32'hFFFF;
    return request.guard && (ahead != 0) && (ahead < 32'h8000);
  endfunction

  function automatic ctx_word_t usage_applied(ctx_word_t word, held_t held, output bit dropped);
    ctx_word_t result;
    longint outstanding;
    longint estimate;
    result = word;
    dropped = 1'b0;
    if (word.context_word.active && framed_early(word.request_word, held.usage_frame)) begin
      dropped = 1'b1;
      return result;
    end
    outstanding = longint'(word.outstanding) - longint'(held.used) - longint'(held.idle);
    result.outstanding = OUTSTANDING_W'(outstanding & 64'hFFFF_FFFF);
    result.delta.used = DELTA_W'((longint'(word.delta.used) + longint'(held.used)) % (1 << DELTA_W));
    result.delta.idle = DELTA_W'((longint'(word.delta.idle) + longint'(held.idle)) % (1 << DELTA_W));
    if (!word.context_word.active) return result;
    result.request_word.guard = 1'b0;
    if (held.used == 0 && held.idle == 0) return result;
    if (held.idle != 0) estimate = longint'(held.rate_step);
    else
      estimate = longint'(word.request_word.rate) + longint'(word.request_word.rate >> 1) +
          longint'(held.rate_step);
    if (estimate > longint'(word.context_word.pred_cap)) estimate = longint'(word.context_word.pred_cap);
    result.request_word.rate = BYTES_W'(estimate);
    if (!word.context_word.reporting && word.context_word.service != SVC_FIXED) begin
      result.request_word.queue_empty = held.idle != 0;
      result.request_word.request = (held.idle != 0) ? '0 : '1;
    end
    return result;
  endfunction

  function automatic ctx_word_t report_applied(ctx_word_t word, held_t held, output bit dropped);
    ctx_word_t result;
    longint outstanding;
    result = word;
    dropped = !word.context_word.active || word.context_word.service == SVC_FIXED ||
        !word.context_word.reporting || framed_early(word.request_word, held.report_frame);
    if (dropped) return result;
    outstanding = longint'($signed(word.outstanding));
    if (outstanding < 0) outstanding = 0;
    result.request_word.request = (longint'(held.report_bytes) > outstanding) ?
        REPORT_W'(longint'(held.report_bytes) - outstanding) : '0;
    result.request_word.last_report_frame = held.report_frame;
    return result;
  endfunction

  function automatic ctx_word_t held_applied(ctx_word_t word, held_t held, output bit report_dropped,
                                             output bit usage_dropped);
    ctx_word_t result;
    result = word;
    report_dropped = 1'b0;
    usage_dropped = 1'b0;
    if (held.has_report && !held.report_last) result = report_applied(result, held, report_dropped);
    if (held.has_usage) result = usage_applied(result, held, usage_dropped);
    if (held.has_report && held.report_last) result = report_applied(result, held, report_dropped);
    return result;
  endfunction

  // Bytes added to the granted delta and the outstanding bytes
  function automatic ctx_word_t grant_added(ctx_word_t word, longint bytes);
    ctx_word_t result;
    result = word;
    result.outstanding = OUTSTANDING_W'((longint'(word.outstanding) + bytes) & 64'hFFFF_FFFF);
    result.delta.granted = DELTA_W'((longint'(word.delta.granted) + bytes) & ((64'd1 << DELTA_W) - 1));
    return result;
  endfunction

  // Frames near the word's activation frame, so that some records fall before it.
  function automatic held_t random_held(ctx_word_t word);
    held_t held;
    int unsigned base;
    held = '0;
    base = word.request_word.activation_frame;
    held.has_report = $urandom_range(2, 0) != 0;
    held.has_usage = !held.has_report || ($urandom_range(1, 0) == 1);
    held.report_last = held.has_report && held.has_usage && ($urandom_range(1, 0) == 1);
    held.report_bytes = random_bytes();
    held.report_frame = FRAME_W'(base + $urandom_range(4, 0) - 2);
    held.used = ($urandom_range(4, 0) == 0) ? '0 : BYTES_W'($urandom_range(20000, 0));
    held.idle = ($urandom_range(1, 0) == 0) ? '0 : BYTES_W'($urandom_range(3000, 1));
    held.usage_frame = FRAME_W'(base + $urandom_range(4, 0) - 2);
    held.rate_step = (held.idle != 0) ? BYTES_W'($urandom_range(40000, 0)) :
        BYTES_W'(1 << $urandom_range(4, 0));

    // Often a rate that lands next to the cap, mostly one grown from the word's own rate
    if ($urandom_range(1, 0) == 0) begin
      longint cap_step;
      if ($urandom_range(3, 0) != 0) held.idle = '0;
      cap_step = longint'(word.context_word.pred_cap) + longint'($urandom_range(2, 0)) - 1;
      if (held.idle == 0) begin
        cap_step = cap_step - longint'(word.request_word.rate) -
            longint'(word.request_word.rate >> 1);
      end
      if (cap_step >= 0 && cap_step < (64'd1 << BYTES_W)) held.rate_step = BYTES_W'(cap_step);
    end
    return held;
  endfunction

  // An accepted usage record whose new rate lies within a byte of the cap
  function automatic bit rate_near_cap(ctx_word_t word, held_t held, bit usage_dropped);
    longint estimate;
    if (!held.has_usage || usage_dropped || !word.context_word.active) return 1'b0;
    if (held.used == 0 && held.idle == 0) return 1'b0;
    if (held.idle != 0) estimate = longint'(held.rate_step);
    else
      estimate = longint'(word.request_word.rate) + longint'(word.request_word.rate >> 1) +
          longint'(held.rate_step);
    estimate = estimate - longint'(word.context_word.pred_cap);
    return estimate >= -1 && estimate <= 1;
  endfunction

  // The sums that the buffer sends with the records
  function automatic held_sums_t held_sums(held_t held);
    held_sums_t sums;
    longint usage;
    usage = longint'(held.used) + longint'(held.idle);
    sums.usage = (BYTES_W + 1)'(usage);
    sums.report_usage = (REPORT_W + 1)'(longint'(held.report_bytes) + usage);
    return sums;
  endfunction

  // TRANSACTION
  class ctx_item;
    ctx_op_e op;
    int bank;
    int local_index;
    ctx_word_t wdata;
    ctx_word_t mask;
    tally_t tally;

    function string describe();
      return $sformatf("%s bank %0d local %0d", op.name(), bank, local_index);
    endfunction
  endclass

  // GENERATOR
  typedef enum {
    TRAFFIC_IDLE,
    TRAFFIC_HOT,
    TRAFFIC_SPREAD,
    TRAFFIC_STREAM,
    TRAFFIC_SCAN,
    TRAFFIC_SCRIPT
  } traffic_e;

  class ctx_generator;
    int client;
    traffic_e mode;
    int load_percent;
    int hot_bank;
    int hot_local;
    ctx_op_e stream_op;
    int remaining;  // items left in a stream or scan
    int scan_index;
    int scan_banks[$];
    ctx_item script[$];

    function new(int owner);
      client = owner;
      mode = TRAFFIC_IDLE;
      load_percent = 100;
      remaining = 0;
    endfunction

    function void set_idle();
      mode = TRAFFIC_IDLE;
    endfunction

    function void set_hot(int bank, int local_index, int load);
      mode = TRAFFIC_HOT;
      hot_bank = bank;
      hot_local = local_index;
      load_percent = load;
    endfunction

    function void set_spread(int load);
      mode = TRAFFIC_SPREAD;
      load_percent = load;
    endfunction

    function void set_stream(int bank, ctx_op_e op, int count);
      mode = TRAFFIC_STREAM;
      hot_bank = bank;
      stream_op = op;
      remaining = count;
      load_percent = 100;
    endfunction

    // Reads every word of the banks given to this client.
    function void set_scan();
      mode = TRAFFIC_SCAN;
      scan_banks.delete();
      for (int bank = client; bank < NUM_PORTS; bank += NUM_CLIENTS) scan_banks.push_back(bank);
      scan_index = 0;
      remaining = scan_banks.size() * ALLOCS_PER_PORT;
      load_percent = 100;
    endfunction

    // Sends the items given, one per cycle while the bank takes them.
    function void set_script(ctx_item items[$]);
      mode = TRAFFIC_SCRIPT;
      script = items;
      load_percent = 100;
    endfunction

    function bit done();
      return (mode == TRAFFIC_IDLE)
        || ((mode inside {TRAFFIC_STREAM, TRAFFIC_SCAN}) && (remaining == 0))
        || ((mode == TRAFFIC_SCRIPT) && (script.size() == 0));
    endfunction

    function bit wants();
      if (done()) return 1'b0;
      return $urandom_range(99, 0) < load_percent;
    endfunction

    // Only the indirect client reads statistics, and node bytes come in through the commit
    // client only, as the calendar sends them.
    function ctx_op_e random_op();
      int pick;
      pick = $urandom_range(24, 0);
      case (pick)
        0, 1, 2, 3, 4, 5: return CTX_READ;
        6, 7, 8: return CTX_WRITE;
        9, 10: return CTX_ACTIVATE;
        11, 12, 13, 14: return CTX_MERGE;
        15, 16: return (client == CLIENT_INDIRECT) ? CTX_READ_STAT : CTX_READ;
        17, 18, 19: return (client == CLIENT_COMMIT) ? CTX_NODE_BYTES : CTX_MERGE;
        default: return CTX_SUB_REQUEST;
      endcase
    endfunction

    function int pool_local();
      int pick;
      pick = $urandom_range(9, 0);
      case (pick)
        0, 1, 2: return 0;
        3, 4: return 1;
        5, 6: return ALLOCS_PER_PORT - 1;
        default: return $urandom_range(ALLOCS_PER_PORT - 1, 0);
      endcase
    endfunction

    function void fill_data(ctx_item item);
      item.wdata = random_word();
      item.mask  = random_mask();
      item.tally = random_tally();
      if (item.op == CTX_SUB_REQUEST) begin
        if ($urandom_range(4, 0) == 0) item.wdata = with_request(item.wdata, random_bytes());
        else item.wdata = with_request(item.wdata, REPORT_W'($urandom_range(600, 0)));
      end else begin
        item.wdata = with_request(item.wdata, random_bytes());
      end
      if (item.op == CTX_NODE_BYTES) begin
        item.wdata = '0;
        item.wdata.delta.granted = DELTA_W'(random_node_bytes());
        item.mask = '0;
        item.tally = '0;
      end
    endfunction

    function ctx_item next();
      ctx_item item;
      if (mode == TRAFFIC_SCRIPT) return script.pop_front();
      item = new();
      case (mode)
        TRAFFIC_HOT: begin
          item.op = random_op();
          item.bank = hot_bank;
          item.local_index = ($urandom_range(3, 0) == 0) ? (hot_local ^ 1) : hot_local;
        end
        TRAFFIC_STREAM: begin
          item.op = stream_op;
          item.bank = hot_bank;
          item.local_index = pool_local();
          remaining--;
        end
        TRAFFIC_SCAN: begin
          item.op = CTX_READ;
          item.bank = scan_banks[scan_index/ALLOCS_PER_PORT];
          item.local_index = scan_index % ALLOCS_PER_PORT;
          scan_index++;
          remaining--;
        end
        default: begin
          item.op = random_op();
          item.bank = $urandom_range(NUM_PORTS - 1, 0);
          item.local_index = pool_local();
        end
      endcase
      fill_data(item);
      return item;
    endfunction
  endclass

  // DRIVER
  class ctx_driver;
    ctx_generator generator;
    ctx_item pending;
    ctx_item shown;  // the request presented in the cycle before

    function new(ctx_generator source);
      generator = source;
      pending   = null;
      shown     = null;
    endfunction

    function bit busy();
      return pending != null;
    endfunction

    // Called once per cycle just after the clock edge, with the handshake of the cycle before.
    // Returns the request to present, or null when the channel idles.
    function ctx_item present(bit accepted);
      if (accepted) pending = null;
      if ((pending == null) && generator.wants()) pending = generator.next();
      return pending;
    endfunction

    // A request not presented before, which may still be changed
    function bit fresh();
      return (pending != null) && (pending != shown);
    endfunction

    // Idle fields carry noise so that nothing downstream may depend on them.
    function ctx_item noise();
      ctx_item item;
      item = new();
      item.op = ctx_op_e'($urandom_range(NUM_OPS - 1, 0));
      item.bank = $urandom_range(NUM_PORTS - 1, 0);
      item.local_index = $urandom_range(ALLOCS_PER_PORT - 1, 0);
      item.wdata = random_word();
      item.mask = random_word();
      item.tally = random_tally();
      return item;
    endfunction
  endclass

  // MONITOR
  class ctx_monitor;
    bit valid;
    bit ready;
    bit rsp_valid;
    ctx_word_t rsp_word;
    ctx_item request;

    function void observe(bit req_valid, bit req_ready, ctx_op_e req_op, int req_port,
                          int req_local, ctx_word_t req_wdata, ctx_word_t req_mask,
                          tally_t req_tally, bit response_valid, ctx_word_t response_word);
      valid = req_valid;
      ready = req_ready;
      rsp_valid = response_valid;
      rsp_word = response_word;
      request = new();
      request.op = req_op;
      request.bank = req_port;
      request.local_index = req_local;
      request.wdata = req_wdata;
      request.mask = req_mask;
      request.tally = req_tally;
    endfunction
  endclass

  // SCOREBOARD
  class ctx_expect;
    longint due;
    ctx_word_t data;
    string what;
  endclass

  typedef struct {
    bit valid;
    bit writes;
    bit emits;
    int client;
    ctx_op_e op;
    int local_index;
  } accept_record_t;

  typedef struct {
    stat_kind_e kind;
    int local_index;
    delta_t delta;
  } event_record_t;

  typedef struct {
    longint due;
    stat_word_t data;
  } stat_answer_t;

  class ctx_scoreboard;
    sgn_ctx_model model;
    ctx_monitor monitors[NUM_CLIENTS];
    ctx_expect expected[NUM_CLIENTS][$];
    bit accepted[NUM_CLIENTS];

    // Skid entries of the client ports and of the merges: an accepted request that its bank did
    // not take in the cycle of the handshake waits there, and the port is not ready meanwhile.
    bit skid_valid[NUM_SLOTS];
    ctx_item skid_item[NUM_SLOTS];
    bit commit_offered;  // the commit access in the skid entry competed before

    // Statistics read: asking the calendar, then taking its bank
    bit stat_ask;
    bit release_due;
    bit read_valid;
    int read_port;
    int read_local;
    bit read_release;

    // Calendar side of the node bytes, as the testbench drives it. A statistics read goes to its
    // bank from the cycle after the answer, and the lock keeps new commit accesses out.
    bit lock;
    bit read_answer;
    longint read_bytes;
    bit stat_take;
    longint stat_bytes;
    bit merge_valid;
    bit merge_ready;
    ctx_item merge_item;
    bit merge_accepted;

    // Statistics channel as the testbench sink sees it, and the counters behind it
    event_record_t expected_events[NUM_PORTS][$];
    int event_count[NUM_PORTS];
    bit stat_valid;
    bit stat_ready;
    int stat_port;
    event_record_t stat_event;
    bit indirect_stat_valid;
    stat_word_t indirect_stat_word;
    bit other_stat_valid;
    bit answer_valid;  // as driven to the design in this cycle
    stat_word_t answer_data;
    bit answer_valid_before;
    stat_word_t answer_data_before;
    stat_answer_t answers[$];
    stat_word_t counters[NUM_PORTS][int];
    int stat_delay_max;
    int events_checked;
    int event_kinds[4];
    int credit_stalls;

    // Handshake history per bank, index 0 being the cycle before.
    accept_record_t history[NUM_PORTS][HISTORY];

    // Report buffer as the banks look it up. The model applies an entry to its word when the entry
    // is made, because every later op sees the entry applied until a write takes it along.
    bit held_valid[NUM_PORTS][ALLOCS_PER_PORT];
    held_t held_records[NUM_PORTS][ALLOCS_PER_PORT];
    bit held_report_dropped[NUM_PORTS][ALLOCS_PER_PORT];
    bit held_usage_dropped[NUM_PORTS][ALLOCS_PER_PORT];
    int held_made;
    int held_at_cap;
    int held_folds;
    int held_releases;
    int held_drops;
    int indirect_wait;
    int indirect_stall;
    int cycles_since_reset;
    bit in_reset;

    // Measurements
    longint first_accept[NUM_CLIENTS];
    longint last_accept[NUM_CLIENTS];
    int accept_count[NUM_CLIENTS];
    int max_indirect_stall;

    // Coverage
    int op_count[NUM_CLIENTS][NUM_OPS];  // merges counted with the commit client
    int skid_waits[NUM_SLOTS];
    int near_forward;
    int far_forward;
    int after_write;
    int chained_writes;  // a read-modify-write behind two writes of its word in adjacent cycles
    int blocked_winners;
    int urgent_accepts;
    int multi_bank_cycles;
    int lone_accepts;  // ops taken into empty pipelines, with the clock gate off before them
    longint last_any_accept;
    int floor_subtracts;
    int plain_subtracts;
    int traffic_resets;
    int sweep_resets;
    int first_cycle_requests;
    int responses_checked;

    // Node bytes
    int node_merges;  // taken through the commit client
    int node_merge_flushes;
    int stat_reads_with_bytes;
    int masked_commits;  // commit accesses held back by a statistics read
    int merge_then_read;
    int merge_then_stat;

    // Commit and job writes on their way to each bank, as the bank reports them to the report
    // buffer
    bit writing[NUM_PORTS];
    bit offered_before[NUM_PORTS];
    int writing_offered;
    int writing_looked_up;

    function new();
      model = new();
      model.clear();
      clear_history();
      clear_events();
      stat_delay_max = 3;
      events_checked = 0;
      credit_stalls = 0;
      foreach (event_kinds[kind]) event_kinds[kind] = 0;
      indirect_wait = 0;
      indirect_stall = 0;
      cycles_since_reset = 0;
      in_reset = 1'b0;
      max_indirect_stall = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        accepted[client] = 1'b0;
        accept_count[client] = 0;
        for (int op = 0; op < NUM_OPS; op++) op_count[client][op] = 0;
      end
      foreach (skid_waits[slot]) skid_waits[slot] = 0;
      clear_skids();
      near_forward = 0;
      far_forward = 0;
      after_write = 0;
      chained_writes = 0;
      blocked_winners = 0;
      urgent_accepts = 0;
      multi_bank_cycles = 0;
      lone_accepts = 0;
      last_any_accept = 0;
      floor_subtracts = 0;
      plain_subtracts = 0;
      traffic_resets = 0;
      sweep_resets = 0;
      first_cycle_requests = 0;
      responses_checked = 0;
      held_made = 0;
      held_at_cap = 0;
      held_folds = 0;
      held_releases = 0;
      held_drops = 0;
      node_merges = 0;
      node_merge_flushes = 0;
      stat_reads_with_bytes = 0;
      masked_commits = 0;
      merge_then_read = 0;
      merge_then_stat = 0;
      writing_offered = 0;
      writing_looked_up = 0;
      foreach (offered_before[bank]) offered_before[bank] = 1'b0;
    endfunction

    function void clear_skids();
      foreach (skid_valid[slot]) skid_valid[slot] = 1'b0;
      commit_offered = 1'b0;
      stat_ask = 1'b0;
      stat_take = 1'b0;
      release_due = 1'b0;
      answer_valid_before = 1'b0;
    endfunction

    function bit skids_empty();
      foreach (skid_valid[slot]) if (skid_valid[slot]) return 1'b0;
      return 1'b1;
    endfunction

    function void clear_history();
      for (int bank = 0; bank < NUM_PORTS; bank++) begin
        for (int age = 0; age < HISTORY; age++) history[bank][age].valid = 1'b0;
        for (int l = 0; l < ALLOCS_PER_PORT; l++) held_valid[bank][l] = 1'b0;
      end
    endfunction

    // An entry is made only while no op of its Alloc-ID is in the bank pipeline, as the ingest
    // makes one only while no write of the word is in flight.
    function bit hold_records(int bank, int local_index);
      ctx_word_t word;
      ctx_word_t applied;
      held_t held;
      bit report_dropped;
      bit usage_dropped;
      if (held_valid[bank][local_index]) return 1'b0;
      for (int age = 0; age < HISTORY; age++) begin
        if (history[bank][age].valid && history[bank][age].local_index == local_index) return 1'b0;
      end
      word = model.peek(bank, local_index);
      held = random_held(word);
      applied = held_applied(word, held, report_dropped, usage_dropped);
      held_at_cap += int'(rate_near_cap(word, held, usage_dropped));
      word = applied;
      model.poke(bank, local_index, word);
      held_valid[bank][local_index] = 1'b1;
      held_records[bank][local_index] = held;
      held_report_dropped[bank][local_index] = report_dropped;
      held_usage_dropped[bank][local_index] = usage_dropped;
      held_made++;
      held_drops += int'(report_dropped) + int'(usage_dropped);
      return 1'b1;
    endfunction

    function void clear_events();
      for (int bank = 0; bank < NUM_PORTS; bank++) begin
        expected_events[bank].delete();
        event_count[bank] = 0;
        counters[bank].delete();
      end
      answers.delete();
    endfunction

    function stat_word_t counter_word(int bank, int local_index);
      if (counters[bank].exists(local_index)) return counters[bank][local_index];
      return '0;
    endfunction

    // One statistics event taken by the sink, checked against the order of its bank
    function void take_event(longint cycle);
      event_record_t head;
      stat_word_t word;
      if (expected_events[stat_port].size() == 0) begin
        fail($sformatf("bank %0d sent an unexpected statistics event", stat_port));
      end
      head = expected_events[stat_port].pop_front();
      if ((stat_event.kind != head.kind) || (stat_event.local_index != head.local_index) ||
          ((head.kind inside {STAT_FLUSH, STAT_READ}) && (stat_event.delta != head.delta))) begin
        fail($sformatf(
             "bank %0d sent %s of %0d with deltas %h, expected %s of %0d with %h",
             stat_port,
             stat_event.kind.name(),
             stat_event.local_index,
             stat_event.delta,
             head.kind.name(),
             head.local_index,
             head.delta
             ));
      end
      event_count[stat_port]--;
      events_checked++;
      event_kinds[int'(head.kind)]++;
      word = counter_word(stat_port, head.local_index);
      word.granted += COUNTER_W'(head.delta.granted);
      word.used += COUNTER_W'(head.delta.used);
      word.idle += COUNTER_W'(head.delta.idle);
      case (head.kind)
        STAT_FLUSH: counters[stat_port][head.local_index] = word;
        STAT_ZERO: counters[stat_port][head.local_index] = '0;
        STAT_READ: begin
          stat_answer_t answer;
          answer.due = cycle + longint'($urandom_range(stat_delay_max, 2));
          if ((answers.size() > 0) && (answer.due <= answers[$].due)) answer.due = answers[$].due + 1;
          answer.data = word;
          answers.push_back(answer);
        end
        default: ;
      endcase
    endfunction

    function void restart_measurement();
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        accept_count[client] = 0;
        first_accept[client] = -1;
        last_accept[client]  = -1;
      end
      max_indirect_stall = 0;
    endfunction

    function int pending_responses();
      int total;
      total = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) total += expected[client].size();
      return total;
    endfunction

    // Ops on an Alloc-ID right behind a node-byte merge of it
    function void count_merge(ctx_item request);
      accept_record_t previous;
      previous = history[request.bank][1];
      if (!(previous.valid && (previous.op == CTX_NODE_BYTES) &&
            (previous.local_index == request.local_index)))
        return;
      if (request.op == CTX_READ_STAT) merge_then_stat++;
      else if (request.op != CTX_WRITE) merge_then_read++;
    endfunction

    // Called in the middle of every cycle, when the handshake signals have settled.
    function void step(longint cycle, bit rst_n, bit init_done);
      bit expect_accept[NUM_SLOTS];
      bit eff_valid[NUM_SLOTS];
      bit present_valid[NUM_SLOTS];  // competing or kept out by the lock
      ctx_item eff_request[NUM_SLOTS];
      bit any_valid;
      int accepted_banks;

      any_valid = 1'b0;
      for (int client = 0; client < NUM_CLIENTS; client++) any_valid |= monitors[client].valid;

      // RESET
      if (!rst_n) begin
        if (!in_reset) begin
          if (pending_responses() > 0) traffic_resets++;
          if (!init_done && (cycles_since_reset > 0)) sweep_resets++;
        end
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          if (monitors[client].ready) fail_client(client, "ready in reset");
          if (monitors[client].rsp_valid) fail_client(client, "response in reset");
          expected[client].delete();
          accepted[client] = 1'b0;
        end
        if (init_done) fail("init_done high in reset");
        for (int bank = 0; bank < NUM_PORTS; bank++) offered_before[bank] = 1'b0;
        model.clear();
        clear_history();
        clear_events();
        clear_skids();
        merge_accepted = 1'b0;
        if (merge_ready) fail("node-byte merge taken in reset");
        indirect_wait = 0;
        indirect_stall = 0;
        cycles_since_reset = 0;
        in_reset = 1'b1;
        return;
      end

      if (in_reset && any_valid) first_cycle_requests++;
      in_reset = 1'b0;

      // INIT SWEEP
      if (init_done != (cycles_since_reset >= ALLOCS_PER_PORT)) begin
        fail($sformatf("init_done %0b %0d cycles after reset", init_done, cycles_since_reset));
      end
      if (cycles_since_reset <= ALLOCS_PER_PORT) cycles_since_reset++;

      // RESPONSES
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        ctx_expect head;
        head = (expected[client].size() > 0) ? expected[client][0] : null;
        if ((head != null) && (head.due < cycle)) begin
          fail_client(client, $sformatf("no response to %s", head.what));
        end
        if (monitors[client].rsp_valid) begin
          if ((head == null) || (head.due != cycle)) begin
            fail_client(client, $sformatf("unexpected response in cycle %0d", cycle));
          end
          if (monitors[client].rsp_word !== head.data) begin
            fail_client(
                client, $sformatf(
                "%s answered %h, expected %h", head.what, monitors[client].rsp_word, head.data));
          end
          void'(expected[client].pop_front());
          responses_checked++;
        end else if ((head != null) && (head.due == cycle)) begin
          fail_client(client, $sformatf("no response to %s", head.what));
        end
      end

      // CLIENT PORTS
      // Every port is ready from flops: while its skid entry holds nothing and the sweep is over.
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        bit expected_ready;
        expected_ready = init_done && !skid_valid[client];
        if (monitors[client].ready != expected_ready) begin
          fail_client(client, $sformatf(
                      "port ready %0b in cycle %0d, expected %0b",
                      monitors[client].ready,
                      cycle,
                      expected_ready
                      ));
        end
      end
      if (merge_ready != (init_done && !skid_valid[CLIENT_MERGE])) begin
        fail($sformatf(
             "node-byte merge ready %0b in cycle %0d, expected %0b",
             merge_ready,
             cycle,
             init_done && !skid_valid[CLIENT_MERGE]
             ));
      end

      // STATISTICS READ TO THE CALENDAR
      // The calendar is asked only while no commit access or merge waits in a skid entry, and
      // the release follows the bank's take by a cycle.
      if (read_valid != (stat_ask && !skid_valid[CLIENT_COMMIT] && !skid_valid[CLIENT_MERGE])) begin
        fail($sformatf("statistics read valid %0b in cycle %0d", read_valid, cycle));
      end
      if (read_valid && ((read_port != skid_item[CLIENT_INDIRECT].bank) ||
                         (read_local != skid_item[CLIENT_INDIRECT].local_index))) begin
        fail("statistics read names another Alloc-ID than the waiting request");
      end
      if (read_release != release_due) begin
        fail($sformatf("statistics read release %0b in cycle %0d", read_release, cycle));
      end

      // EFFECTIVE REQUESTS
      // A skid entry competes first, or else the request accepted in this cycle. A statistics
      // read reaches its bank once the calendar has answered it, and a commit access that has
      // not competed before waits while the calendar holds a read's bytes.
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        eff_valid[slot]   = 1'b0;
        eff_request[slot] = null;
        if (skid_valid[slot]) begin
          eff_valid[slot]   = 1'b1;
          eff_request[slot] = skid_item[slot];
        end else if ((slot < NUM_CLIENTS) && monitors[slot].valid && monitors[slot].ready) begin
          eff_valid[slot]   = 1'b1;
          eff_request[slot] = monitors[slot].request;
        end else if ((slot == CLIENT_MERGE) && merge_valid && merge_ready) begin
          eff_valid[slot]   = 1'b1;
          eff_request[slot] = merge_item;
        end
        present_valid[slot] = eff_valid[slot];
      end
      if (eff_valid[CLIENT_INDIRECT] && (eff_request[CLIENT_INDIRECT].op == CTX_READ_STAT) &&
          !stat_take)
        eff_valid[CLIENT_INDIRECT] = 1'b0;
      if (eff_valid[CLIENT_COMMIT] && lock && !(skid_valid[CLIENT_COMMIT] && commit_offered)) begin
        eff_valid[CLIENT_COMMIT] = 1'b0;
        masked_commits++;
      end

      // ARBITRATION
      for (int slot = 0; slot < NUM_SLOTS; slot++) expect_accept[slot] = 1'b0;
      for (int bank = 0; bank < NUM_PORTS; bank++) begin
        int winner;
        bit reads;
        winner = -1;
        if (eff_valid[CLIENT_INDIRECT] && (eff_request[CLIENT_INDIRECT].bank == bank)
          && ((indirect_wait == INDIRECT_WAIT_LIMIT) || stat_take)) begin
          winner = CLIENT_INDIRECT;
        end else begin
          for (int rank = NUM_SLOTS - 1; rank >= 0; rank--) begin
            if (eff_valid[RANK[rank]] && (eff_request[RANK[rank]].bank == bank))
              winner = RANK[rank];
          end
        end
        if (winner >= 0) begin
          ctx_item request;
          int in_flight;
          request = eff_request[winner];
          reads = request.op != CTX_WRITE;
          in_flight = 0;
          for (int age = 0; age < 4; age++) in_flight += history[bank][age].valid;
          if (!init_done) begin
            expect_accept[winner] = 1'b0;
          end else if (event_count[bank] + in_flight >= EVENT_DEPTH) begin
            credit_stalls++;
          end else if (reads && history[bank][2].valid && history[bank][2].writes) begin
            blocked_winners++;
          end else begin
            expect_accept[winner] = 1'b1;
          end
        end
      end

      // WRITES ON THEIR WAY
      // A commit, merge or engine op that may write was offered or waiting in the cycle before,
      // or was in the bank's first stage then, having been taken two cycles ago.
      for (int bank = 0; bank < NUM_PORTS; bank++) begin
        bit offered;
        bit looked_up;
        offered = present_valid[CLIENT_COMMIT] && (eff_request[CLIENT_COMMIT].bank == bank) &&
            op_writes(eff_request[CLIENT_COMMIT].op);
        foreach (eff_valid[slot]) begin
          if ((slot == CLIENT_MERGE) || (slot == CLIENT_ENGINE))
            offered |= eff_valid[slot] && (eff_request[slot].bank == bank) && op_writes(
                eff_request[slot].op
            );
        end
        looked_up = history[bank][1].valid && history[bank][1].writes &&
            (history[bank][1].client inside {CLIENT_COMMIT, CLIENT_MERGE, CLIENT_ENGINE});
        if (writing[bank] != (offered_before[bank] || looked_up)) begin
          fail($sformatf("bank %0d reported writing %0b in cycle %0d, expected %0b", bank,
                         writing[bank], cycle, offered_before[bank] || looked_up));
        end
        if (offered_before[bank]) writing_offered++;
        else if (looked_up) writing_looked_up++;
        offered_before[bank] = offered;
      end

      // STATISTICS CHANNEL
      // The event of the op in stage 4 enters its bank FIFO at the end of this cycle.
      if (stat_valid && stat_ready) take_event(cycle);
      for (int bank = 0; bank < NUM_PORTS; bank++) begin
        if (history[bank][3].valid && history[bank][3].emits) event_count[bank]++;
        if (event_count[bank] > EVENT_DEPTH) fail($sformatf("bank %0d holds too many events", bank));
      end
      if ((indirect_stat_valid != answer_valid_before) ||
          (answer_valid_before && (indirect_stat_word != answer_data_before)))
        fail("statistics answer not passed to the indirect client a cycle later");
      answer_valid_before = answer_valid;
      answer_data_before  = answer_data;
      if (other_stat_valid) fail("statistics answer passed to a client that sends no reads");

      // ACCEPTED OPS
      for (int bank = 0; bank < NUM_PORTS; bank++) begin
        for (int age = HISTORY - 1; age > 0; age--) history[bank][age] = history[bank][age-1];
        history[bank][0].valid = 1'b0;
      end

      accepted_banks = 0;
      merge_accepted = merge_valid && merge_ready;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        accepted[client] = monitors[client].valid && monitors[client].ready;
      end
      for (int client = 0; client < NUM_SLOTS; client++) begin
        ctx_item    request;
        ctx_word_t  answer;
        bit         responds;
        bit         emits;
        stat_kind_e event_kind;
        delta_t     event_delta;
        longint     node_bytes;
        int         row;
        if (!expect_accept[client]) continue;
        request = eff_request[client];
        row = (client == CLIENT_MERGE) ? CLIENT_COMMIT : client;
        accepted_banks++;

        if (history[request.bank][0].valid) begin
          fail($sformatf("bank %0d took two ops in cycle %0d", request.bank, cycle));
        end

        if (request.op != CTX_WRITE) begin
          for (int age = 1; age < HISTORY; age++) begin
            accept_record_t earlier;
            earlier = history[request.bank][age];
            if (earlier.valid && earlier.writes && (earlier.local_index == request.local_index)) begin
              if (age == 1) near_forward++;
              else if (age == 2) far_forward++;
              else after_write++;
              break;
            end
          end
        end

        // A read-modify-write behind writes to its word in each of the two cycles before
        if ((request.op != CTX_WRITE) && op_writes(request.op) &&
            (history[request.bank][1].valid && history[request.bank][1].writes &&
             history[request.bank][1].local_index == request.local_index) &&
            (history[request.bank][2].valid && history[request.bank][2].writes &&
             history[request.bank][2].local_index == request.local_index)) begin
          chained_writes++;
        end

        if (request.op == CTX_SUB_REQUEST) begin
          request_t current;
          request_t operand;
          current = model.peek(request.bank, request.local_index).request_word;
          operand = request.wdata.request_word;
          if (operand.request > current.request) floor_subtracts++;
          else if ((operand.request != 0) && (operand.request < current.request)) plain_subtracts++;
        end

        node_bytes = 0;
        if ((client == CLIENT_INDIRECT) && (request.op == CTX_READ_STAT)) begin
          node_bytes = stat_bytes;
          if (node_bytes != 0) stat_reads_with_bytes++;
        end
        count_merge(request);

        responds = model.apply(
            request.op,
            request.bank,
            request.local_index,
            request.wdata,
            request.mask,
            request.tally,
            node_bytes,
            answer,
            emits,
            event_kind,
            event_delta
        );
        if (emits) begin
          expected_events[request.bank].push_back(
              '{kind: event_kind, local_index: request.local_index, delta: event_delta});
        end
        if (responds && (client == CLIENT_MERGE))
          fail("a node-byte merge was answered by the model");
        if (responds && (client != CLIENT_MERGE)) begin
          ctx_expect entry;
          entry = new();
          entry.due = cycle + longint'(CTX_RSP_LATENCY);
          entry.data = answer;
          entry.what = $sformatf("%s accepted in cycle %0d", request.describe(), cycle);
          expected[client].push_back(entry);
        end
        if (request.op == CTX_NODE_BYTES) begin
          node_merges++;
          if (emits) node_merge_flushes++;
        end

        history[request.bank][0].valid = 1'b1;
        history[request.bank][0].writes = op_writes(request.op);
        history[request.bank][0].emits = emits;
        history[request.bank][0].op = request.op;
        history[request.bank][0].client = client;
        history[request.bank][0].local_index = request.local_index;

        op_count[row][int'(request.op)]++;
        if ((client == CLIENT_INDIRECT) && (indirect_wait == INDIRECT_WAIT_LIMIT)) urgent_accepts++;
        if (client != CLIENT_MERGE) begin
          if (accept_count[client] == 0) first_accept[client] = cycle;
          last_accept[client] = cycle;
          accept_count[client]++;
        end
      end
      if (accepted_banks > 1) multi_bank_cycles++;
      if (accepted_banks > 0) begin
        if (cycle - last_any_accept > longint'(CTX_RSP_LATENCY)) lone_accepts++;
        last_any_accept = cycle;
      end

      // SKID ENTRIES
      release_due = stat_take && expect_accept[CLIENT_INDIRECT];
      commit_offered = eff_valid[CLIENT_COMMIT] && !expect_accept[CLIENT_COMMIT];
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (skid_valid[slot]) begin
          if (expect_accept[slot]) skid_valid[slot] = 1'b0;
        end else if (present_valid[slot] && !expect_accept[slot]) begin
          skid_valid[slot] = 1'b1;
          skid_item[slot]  = eff_request[slot];
        end
        if (skid_valid[slot]) skid_waits[slot]++;
      end

      // CALENDAR HANDSHAKES
      if (stat_take && expect_accept[CLIENT_INDIRECT]) stat_take = 1'b0;
      if (stat_ask && read_answer) begin
        stat_ask   = 1'b0;
        stat_take  = 1'b1;
        stat_bytes = read_bytes;
      end
      if (!stat_ask && !stat_take && present_valid[CLIENT_INDIRECT] &&
          (eff_request[CLIENT_INDIRECT].op == CTX_READ_STAT) && !release_due)
        stat_ask = 1'b1;

      // INDIRECT WAIT
      if (eff_valid[CLIENT_INDIRECT] && !expect_accept[CLIENT_INDIRECT]) begin
        if (indirect_wait < INDIRECT_WAIT_LIMIT) indirect_wait++;
        if (init_done) indirect_stall++;
        if (indirect_stall > max_indirect_stall) max_indirect_stall = indirect_stall;
      end else begin
        indirect_wait  = 0;
        indirect_stall = 0;
      end
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */

module tb_ctx;
  import sgn_pkg::*;
  import sgn_rpt_pkg::held_t;
  import sgn_rpt_pkg::held_sums_t;
  import tb_ctx_pkg::*;
  import sgn_unit_pkg::fail;

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam realtime HALF_PERIOD = 1.04ns;  // 480 MHz
  localparam realtime DRIVE_DELAY = 0.2ns;
  localparam realtime CHECK_DELAY = 0.1ns;  // after the mid-cycle samples
  localparam int STREAM_LENGTH = 60;

  logic   clk;
  logic   rst_n;
  logic   init_done;
  longint cycle;

  sgn_ctx_if channel[NUM_CLIENTS] ();
  sgn_stat_if stat ();
  sgn_held_if held ();
  sgn_bytes_if bytes ();

  sgn_ctx u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_port  (channel[CLIENT_COMMIT]),
      .engine_port  (channel[CLIENT_ENGINE]),
      .ingest_port  (channel[CLIENT_INGEST]),
      .indirect_port(channel[CLIENT_INDIRECT]),
      .held         (held),
      .bytes        (bytes),
      .stat         (stat),
      .init_done    (init_done)
  );

  int stat_ready_percent;

  ctx_generator generators[NUM_CLIENTS];
  ctx_driver drivers[NUM_CLIENTS];
  ctx_scoreboard scoreboard;

  // CLOCK AND WATCHDOG
  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // PER-CYCLE WORK
  // Requests change just after the clock edge and are sampled in mid-cycle, once settled. The
  // clients are served in one loop, so a new request sees the requests that wait beside it.
  ctx_item presented[NUM_CLIENTS];
  event requests_chosen;

  initial begin
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY);
      if (scoreboard != null) begin
        calendar_edge();
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          presented[client] = drivers[client].present(scoreboard.accepted[client]);
          if ((client == CLIENT_COMMIT) && bytes.merge_valid) presented[client] = null;
          drivers[client].shown = presented[client];
        end
        ->requests_chosen;
      end
    end
  end

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_channel
    always @(requests_chosen) begin
      ctx_item item;
      bit valid;
      item  = presented[client];
      valid = item != null;
      if (!valid) item = drivers[client].noise();
      channel[client].req_valid = valid;
      channel[client].req_op = item.op;
      channel[client].req_port = PORT_W'(item.bank);
      channel[client].req_local = LOCAL_W'(item.local_index);
      channel[client].req_wdata = item.wdata;
      channel[client].req_mask = item.mask;
      channel[client].req_tally = item.tally;
    end

    always @(negedge clk) begin
      if (scoreboard != null) begin
        scoreboard.monitors[client].observe(
            channel[client].req_valid, channel[client].req_ready, channel[client].req_op,
            int'(channel[client].req_port), int'(channel[client].req_local),
            channel[client].req_wdata, channel[client].req_mask, channel[client].req_tally,
            channel[client].rsp_valid, channel[client].rsp_word);
      end
    end
  end

  // CALENDAR
  // A statistics read is answered after a few cycles with the bytes of its node, mostly none.
  // The lock rises with the answer and falls after the bank has taken the read. Node-byte
  // merges are offered while the shadow FIFO sends nothing, as the calendar offers them while
  // the commit that makes them waits, and each stays offered until it is taken.
  int answer_wait;
  int merge_percent;
  bit merge_release;
  bit read_released;

  initial begin
    bytes.read_answer = 1'b0;
    bytes.read_bytes = '0;
    bytes.lock = 1'b0;
    bytes.merge_valid = 1'b0;
    bytes.merge_port = '0;
    bytes.merge_local = '0;
    bytes.merge_bytes = '0;
    bytes.committing = '0;
    answer_wait = -1;
    merge_percent = 0;
  end

  // Called in the request loop, before the commit request is chosen. A merge is started only
  // with no commit request pending, and the commit request waits while a merge is offered.
  function automatic void calendar_edge();
    bytes.read_answer = 1'b0;
    if (!rst_n) begin
      bytes.lock = 1'b0;
      bytes.merge_valid = 1'b0;
      answer_wait = -1;
      return;
    end
    if (bytes.lock && read_released) bytes.lock = 1'b0;
    if (merge_release) bytes.merge_valid = 1'b0;
    if (!bytes.lock && !bytes.merge_valid && (bytes.read_valid === 1'b1)) begin
      if (answer_wait < 0) answer_wait = $urandom_range(5, 0);
      if (answer_wait == 0) begin
        bytes.read_answer = 1'b1;
        bytes.read_bytes = ($urandom_range(1, 0) == 0) ? '0 : random_node_bytes();
        bytes.lock = 1'b1;
      end
      answer_wait--;
    end else if (bytes.read_valid !== 1'b1) begin
      answer_wait = -1;
    end
    if (!bytes.merge_valid && !bytes.lock && (drivers[CLIENT_COMMIT].pending == null) &&
        ($urandom_range(99, 0) < merge_percent)) begin
      bytes.merge_valid = 1'b1;
      bytes.merge_port = PORT_W'($urandom_range(NUM_PORTS - 1, 0));
      bytes.merge_local = LOCAL_W'($urandom_range(ALLOCS_PER_PORT - 1, 0));
      if ((generators[CLIENT_COMMIT].mode == TRAFFIC_HOT) && ($urandom_range(1, 0) == 0)) begin
        bytes.merge_port  = PORT_W'(generators[CLIENT_COMMIT].hot_bank);
        bytes.merge_local = LOCAL_W'(generators[CLIENT_COMMIT].hot_local);
      end
      bytes.merge_bytes = random_node_bytes();
    end
  endfunction

  always @(negedge clk) begin
    merge_release = bytes.merge_valid && bytes.merge_ready;
    read_released = bytes.read_release;
    if (scoreboard != null) begin
      scoreboard.read_valid = bytes.read_valid;
      scoreboard.read_port = int'(bytes.read_port);
      scoreboard.read_local = int'(bytes.read_local);
      scoreboard.read_release = bytes.read_release;
      scoreboard.lock = bytes.lock;
      scoreboard.read_answer = bytes.read_answer;
      scoreboard.read_bytes = longint'(bytes.read_bytes);
      scoreboard.merge_valid = bytes.merge_valid;
      scoreboard.merge_ready = bytes.merge_ready;
      if (bytes.merge_valid) begin
        ctx_item item;
        item = new();
        item.op = CTX_NODE_BYTES;
        item.bank = int'(bytes.merge_port);
        item.local_index = int'(bytes.merge_local);
        item.wdata = '0;
        item.wdata.delta.granted = DELTA_W'(bytes.merge_bytes);
        item.mask = '0;
        item.tally = '0;
        scoreboard.merge_item = item;
      end
    end
  end

  // REPORT BUFFER
  // Lookups see the entries made by the test until a write takes them out, and the answer comes
  // in the next cycle. A read that finds one must report the records the model dropped two cycles
  // after the lookup.
  bit buffer_valid[NUM_PORTS][ALLOCS_PER_PORT];
  held_t buffer_records[NUM_PORTS][ALLOCS_PER_PORT];
  bit [1:0] fold_due[NUM_PORTS];
  bit [1:0] fold_report[NUM_PORTS];
  bit [1:0] fold_usage[NUM_PORTS];
  logic [NUM_PORTS-1:0] look_found;

  always_comb begin
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      look_found[bank] = held.look_valid[bank] && buffer_valid[bank][held.look_local[bank]];
    end
  end

  always @(posedge clk) begin
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      held.hit[bank] <= rst_n && look_found[bank];
      held.records[bank] <= look_found[bank] ? buffer_records[bank][held.look_local[bank]] :
          held_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      held.sums[bank] <= look_found[bank] ? held_sums(buffer_records[bank][held.look_local[bank]]) :
          held_sums_t'({$urandom(), $urandom()});
    end
  end

  always @(posedge clk) begin
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      if (rst_n && scoreboard != null) begin
        if (held.fold_report_dropped[bank] !== (fold_due[bank][1] && fold_report[bank][1]) ||
            held.fold_usage_dropped[bank] !== (fold_due[bank][1] && fold_usage[bank][1]))
          fail($sformatf("bank %0d reported drops %b%b in cycle %0d, expected %b%b", bank,
                         held.fold_report_dropped[bank], held.fold_usage_dropped[bank], cycle,
                         fold_due[bank][1] && fold_report[bank][1], fold_due[bank][1] && fold_usage[bank][1]));
      end
      fold_due[bank][1] <= fold_due[bank][0];
      fold_report[bank][1] <= fold_report[bank][0];
      fold_usage[bank][1] <= fold_usage[bank][0];
      fold_due[bank][0] <= rst_n && look_found[bank] && held.look_read[bank];
      if (scoreboard != null) begin
        fold_report[bank][0] <= scoreboard.held_report_dropped[bank][held.look_local[bank]];
        fold_usage[bank][0]  <= scoreboard.held_usage_dropped[bank][held.look_local[bank]];
        if (rst_n && look_found[bank]) begin
          if (held.look_read[bank]) scoreboard.held_folds++;
          if (held.look_write[bank]) begin
            buffer_valid[bank][held.look_local[bank]] <= 1'b0;
            scoreboard.held_valid[bank][held.look_local[bank]] = 1'b0;
            scoreboard.held_releases++;
          end
        end
      end
      if (!rst_n) begin
        for (int l = 0; l < ALLOCS_PER_PORT; l++) buffer_valid[bank][l] <= 1'b0;
      end
    end
  end

  // Called after the scoreboard step of a cycle, so the entry is seen from the next lookup on.
  function automatic bit make_entry(int bank, int local_index);
    if (!scoreboard.hold_records(bank, local_index)) return 1'b0;
    buffer_valid[bank][local_index] = 1'b1;
    buffer_records[bank][local_index] = scoreboard.held_records[bank][local_index];
    return 1'b1;
  endfunction

  // STATISTICS SINK
  // Answers to reads are driven from the scoreboard's queue, and the scoreboard checks that the
  // indirect client sees each in the same cycle.
  always @(posedge clk) begin
    #(DRIVE_DELAY);
    if (scoreboard != null) begin
      stat.ready = $urandom_range(99, 0) < stat_ready_percent;
      if ((scoreboard.answers.size() > 0) && (scoreboard.answers[0].due <= cycle)) begin
        stat_answer_t answer;
        answer = scoreboard.answers.pop_front();
        stat.rsp_valid = 1'b1;
        stat.rsp_data = answer.data;
      end else begin
        stat.rsp_valid = 1'b0;
        stat.rsp_data = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      end
      scoreboard.answer_valid = stat.rsp_valid;
      scoreboard.answer_data = stat.rsp_data;
    end
  end

  always @(negedge clk) begin
    if (scoreboard != null) begin
      scoreboard.stat_valid = stat.valid;
      scoreboard.stat_ready = stat.ready;
      scoreboard.stat_port = int'(stat.port);
      scoreboard.stat_event.kind = stat.kind;
      scoreboard.stat_event.local_index = int'(stat.local_index);
      scoreboard.stat_event.delta = stat.delta;
      scoreboard.indirect_stat_valid = channel[CLIENT_INDIRECT].stat_valid;
      scoreboard.indirect_stat_word = channel[CLIENT_INDIRECT].stat_word;
      for (int bank = 0; bank < NUM_PORTS; bank++) scoreboard.writing[bank] = held.writing[bank];
      scoreboard.other_stat_valid = channel[CLIENT_COMMIT].stat_valid ||
          channel[CLIENT_ENGINE].stat_valid || channel[CLIENT_INGEST].stat_valid;
    end
  end

  always @(negedge clk) begin
    #(CHECK_DELAY);
    if (scoreboard != null) scoreboard.step(cycle, rst_n, init_done);
  end

  // SEQUENCE HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int length);
    @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
  endtask

  function automatic bit all_done();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (!generators[client].done() || drivers[client].busy()) return 1'b0;
    end
    return scoreboard.skids_empty();
  endfunction

  task automatic run_until_done();
    while (!all_done()) @(posedge clk);
  endtask

  task automatic drain();
    for (int client = 0; client < NUM_CLIENTS; client++) generators[client].set_idle();
    run_until_done();
    wait_cycles(CTX_RSP_LATENCY + 2);
    if (scoreboard.pending_responses() != 0) fail("responses outstanding after drain");
    for (int waited = 0; waited < 2000; waited++) begin
      bit left;
      left = scoreboard.answers.size() != 0;
      for (int bank = 0; bank < NUM_PORTS; bank++) left |= scoreboard.expected_events[bank].size() != 0;
      if (!left) break;
      wait_cycles(1);
    end
    for (int bank = 0; bank < NUM_PORTS; bank++) begin
      if (scoreboard.expected_events[bank].size() != 0)
        fail($sformatf("bank %0d kept %0d statistics events", bank, scoreboard.expected_events[bank].size()));
    end
  endtask

  task automatic scan_all();
    for (int client = 0; client < NUM_CLIENTS; client++) generators[client].set_scan();
    run_until_done();
    drain();
  endtask

  // Ops far enough apart that every bank pipeline empties and the clock gate closes in between.
  task automatic sparse_traffic(int cycles);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      generators[client].set_spread($urandom_range(4, 1));
    end
    wait_cycles(cycles);
  endtask

  task automatic random_traffic(int cycles, bit hot);
    int bank;
    int local_index;
    bank = $urandom_range(NUM_PORTS - 1, 0);
    local_index = $urandom_range(ALLOCS_PER_PORT - 1, 0);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (hot) generators[client].set_hot(bank, local_index, $urandom_range(100, 60));
      else generators[client].set_spread($urandom_range(100, 40));
    end
    wait_cycles(cycles);
  endtask

  // One client alone sends a stream, and the accept rate is measured.
  task automatic measure_stream(string label, ctx_op_e op, int allowed_cycles);
    int span;
    int bank;
    bank = $urandom_range(NUM_PORTS - 1, 0);
    drain();

    scoreboard.restart_measurement();
    generators[CLIENT_ENGINE].set_stream(bank, op, STREAM_LENGTH);
    run_until_done();
    drain();
    span = int'(scoreboard.last_accept[CLIENT_ENGINE] - scoreboard.first_accept[CLIENT_ENGINE]) + 1;
    $display("tb_ctx: %s: %0d ops accepted in %0d cycles (%.2f per cycle)", label, STREAM_LENGTH,
             span, real'(STREAM_LENGTH) / real'(span));
    if (span > allowed_cycles) begin
      fail($sformatf("%s took %0d cycles, limit %0d", label, span, allowed_cycles));
    end
  endtask

  // Commit, engine and ingest keep one bank busy while indirect requests queue behind them.
  task automatic measure_indirect_wait(ctx_op_e stream_op);
    int bank;
    drain();
    scoreboard.restart_measurement();
    bank = $urandom_range(NUM_PORTS - 1, 0);
    generators[CLIENT_COMMIT].set_stream(bank, stream_op, 2000);
    generators[CLIENT_ENGINE].set_stream(bank, stream_op, 2000);
    generators[CLIENT_INGEST].set_stream(bank, stream_op, 2000);
    generators[CLIENT_INDIRECT].set_hot(bank, $urandom_range(ALLOCS_PER_PORT - 1, 0), 100);
    wait_cycles(1500);
    drain();
    $display("tb_ctx: indirect behind %s streams: %0d accepted, longest wait %0d cycles",
             stream_op.name(), scoreboard.accept_count[CLIENT_INDIRECT],
             scoreboard.max_indirect_stall);
    if (scoreboard.max_indirect_stall > INDIRECT_WAIT_LIMIT + 3) begin
      fail($sformatf("indirect waited %0d cycles", scoreboard.max_indirect_stall));
    end
    if (scoreboard.max_indirect_stall < INDIRECT_WAIT_LIMIT) fail("indirect never contended");
  endtask

  // A visit write-back, a usage tally that flushes the deltas, a commit and a statistics read of
  // one Alloc-ID in adjacent cycles, each from its own client, so every forwarding distance carries
  // a different kind of write.
  task automatic adjacent_updates(int rounds);
    drain();
    repeat (rounds) begin
      int bank;
      int local_index;
      bank = $urandom_range(NUM_PORTS - 1, 0);
      local_index = $urandom_range(ALLOCS_PER_PORT - 1, 0);
      drivers[CLIENT_ENGINE].pending = new();
      drivers[CLIENT_ENGINE].pending.op = CTX_WRITE;
      drivers[CLIENT_ENGINE].pending.bank = bank;
      drivers[CLIENT_ENGINE].pending.local_index = local_index;
      drivers[CLIENT_ENGINE].pending.wdata = random_word();
      drivers[CLIENT_ENGINE].pending.wdata.delta = '0;
      drivers[CLIENT_ENGINE].pending.wdata.delta.granted = DELTA_W'((1 << (DELTA_W - 1)) - 1 - 100);
      drivers[CLIENT_ENGINE].pending.wdata.delta.used = DELTA_W'($urandom_range(5000, 0));
      drivers[CLIENT_ENGINE].pending.mask = '0;
      drivers[CLIENT_ENGINE].pending.tally = '0;
      drivers[CLIENT_ENGINE].pending.tally.granted = BYTES_W'($urandom_range(100, 0));
      wait_cycles(1);
      drivers[CLIENT_INGEST].pending = new();
      drivers[CLIENT_INGEST].pending.op = CTX_MERGE;
      drivers[CLIENT_INGEST].pending.bank = bank;
      drivers[CLIENT_INGEST].pending.local_index = local_index;
      drivers[CLIENT_INGEST].pending.wdata = random_word();
      drivers[CLIENT_INGEST].pending.mask = '0;
      drivers[CLIENT_INGEST].pending.mask.request_word = '1;
      drivers[CLIENT_INGEST].pending.tally = '0;
      drivers[CLIENT_INGEST].pending.tally.granted = BYTES_W'($urandom_range(300, 1));
      drivers[CLIENT_INGEST].pending.tally.used = BYTES_W'($urandom_range(2000, 0));
      wait_cycles(1);
      drivers[CLIENT_COMMIT].pending = new();
      drivers[CLIENT_COMMIT].pending.op = ($urandom_range(1, 0) == 0) ? CTX_ACTIVATE : CTX_SUB_REQUEST;
      drivers[CLIENT_COMMIT].pending.bank = bank;
      drivers[CLIENT_COMMIT].pending.local_index = local_index;
      drivers[CLIENT_COMMIT].pending.wdata = with_request(random_word(), random_bytes());
      drivers[CLIENT_COMMIT].pending.mask = '0;
      drivers[CLIENT_COMMIT].pending.tally = random_tally();
      wait_cycles(1);
      drivers[CLIENT_INDIRECT].pending = new();
      drivers[CLIENT_INDIRECT].pending.op = CTX_READ_STAT;
      drivers[CLIENT_INDIRECT].pending.bank = bank;
      drivers[CLIENT_INDIRECT].pending.local_index = local_index;
      drivers[CLIENT_INDIRECT].pending.wdata = '0;
      drivers[CLIENT_INDIRECT].pending.mask = '0;
      drivers[CLIENT_INDIRECT].pending.tally = '0;
      run_until_done();
      wait_cycles(CTX_RSP_LATENCY + 2);
    end
    drain();
  endtask

  // Random traffic while entries come and go on a few hot Alloc-IDs of every bank.
  task automatic held_traffic(int cycles);
    int hot_local[NUM_PORTS];
    for (int bank = 0; bank < NUM_PORTS; bank++) hot_local[bank] = $urandom_range(ALLOCS_PER_PORT - 1, 0);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if ($urandom_range(1, 0) == 0) generators[client].set_spread($urandom_range(60, 10));
      else
        generators[client].set_hot($urandom_range(NUM_PORTS - 1, 0), hot_local[$urandom_range(NUM_PORTS - 1, 0)],
                                   $urandom_range(60, 20));
    end
    repeat (cycles) begin
      @(negedge clk);
      #(2 * CHECK_DELAY);
      if ($urandom_range(3, 0) == 0) begin
        int bank;
        bank = $urandom_range(NUM_PORTS - 1, 0);
        void'(make_entry(bank, ($urandom_range(1, 0) == 0) ? hot_local[bank] :
                                                             $urandom_range(ALLOCS_PER_PORT - 1, 0)));
      end
    end
  endtask

  // An entry is held, then a visit write-back, a usage read-modify-write, a commit and a flush of
  // the deltas reach its Alloc-ID in adjacent cycles, in a random order.
  task automatic held_adjacent(int rounds);
    drain();
    repeat (rounds) begin
      int bank;
      int local_index;
      int order[4];
      bank = $urandom_range(NUM_PORTS - 1, 0);
      local_index = $urandom_range(ALLOCS_PER_PORT - 1, 0);
      @(negedge clk);
      #(2 * CHECK_DELAY);
      if (!make_entry(bank, local_index)) fail("no entry made on an idle bank");
      order = '{0, 1, 2, 3};
      order.shuffle();
      foreach (order[step]) begin
        ctx_item item;
        item = new();
        item.bank = bank;
        item.local_index = local_index;
        item.mask = '0;
        item.tally = '0;
        item.wdata = random_word();
        case (order[step])
          0: begin
            item.op = CTX_WRITE;
            item.tally.granted = BYTES_W'($urandom_range(3000, 0));
            drivers[CLIENT_ENGINE].pending = item;
          end
          1: begin
            item.op = CTX_MERGE;
            item.mask.request_word = '1;
            item.tally.used = BYTES_W'($urandom_range(2000, 0));
            item.tally.idle = BYTES_W'($urandom_range(200, 0));
            drivers[CLIENT_INGEST].pending = item;
          end
          2: begin
            item.op = ($urandom_range(1, 0) == 0) ? CTX_ACTIVATE : CTX_MERGE;
            item.mask.context_word.active = 1'b1;
            item.mask.request_word = '1;
            drivers[CLIENT_COMMIT].pending = item;
          end
          default: begin
            // A write that leaves the granted delta past half its range flushes all three
            item.op = CTX_WRITE;
            item.wdata.delta = '0;
            item.wdata.delta.granted = DELTA_W'((1 << (DELTA_W - 1)) - 1 - 50);
            item.tally.granted = BYTES_W'($urandom_range(200, 60));
            drivers[CLIENT_INDIRECT].pending = item;
          end
        endcase
        wait_cycles(1);
      end
      run_until_done();
      wait_cycles(CTX_RSP_LATENCY + 2);
    end
    drain();
  endtask

  // SCRIPTED ITEMS
  function automatic ctx_item item_of(ctx_op_e op, int bank, int local_index);
    ctx_item item;
    item = new();
    item.op = op;
    item.bank = bank;
    item.local_index = local_index;
    item.wdata = with_request(random_word(), random_bytes());
    item.mask = '0;
    item.tally = '0;
    case (op)
      CTX_NODE_BYTES: begin
        item.wdata = '0;
        item.wdata.delta.granted = DELTA_W'(random_node_bytes());
      end
      CTX_WRITE: item.tally.granted = BYTES_W'($urandom_range(3000, 0));
      CTX_SUB_REQUEST: item.wdata = with_request(item.wdata, REPORT_W'($urandom_range(600, 0)));
      CTX_MERGE: begin
        // A usage record applied at once
        item.mask.request_word = '1;
        item.tally.used = BYTES_W'($urandom_range(3000, 0));
        item.tally.idle = BYTES_W'($urandom_range(300, 0));
      end
      default: ;
    endcase
    return item;
  endfunction

  task automatic run_script(ctx_item items[$]);
    generators[$urandom_range(NUM_CLIENTS - 1, 0)].set_script(items);
    run_until_done();
    wait_cycles(CTX_RSP_LATENCY + 2);
  endtask

  // NODE BYTES
  // Node-byte merges and statistics reads meet the other clients on the hot Alloc-IDs.
  task automatic node_traffic(int cycles);
    merge_percent = 30;
    random_traffic(cycles, 1'b1);

    // A slow statistics sink holds merges back in their skid entry as well.
    stat_ready_percent = 5;
    scoreboard.stat_delay_max = 20;
    random_traffic(cycles / 4, 1'b1);
    stat_ready_percent = 100;
    scoreboard.stat_delay_max = 3;
    merge_percent = 0;
    drain();
  endtask

  task automatic reset_in_traffic(int delay, int length);
    random_traffic(delay, $urandom_range(1, 0) == 1);
    for (int wait_left = 2000; wait_left > 0 && scoreboard.pending_responses() < 3; wait_left--) begin
      wait_cycles(1);
    end
    apply_reset(length);
  endtask

  // COVERAGE
  task automatic check_coverage();
    $display("tb_ctx: forwarded near %0d, far %0d, after the write %0d, %0d behind two writes",
             scoreboard.near_forward, scoreboard.far_forward, scoreboard.after_write,
             scoreboard.chained_writes);
    $display("tb_ctx: %0d held-back reads, %0d urgent indirect accepts, %0d multi-bank cycles",
             scoreboard.blocked_winners, scoreboard.urgent_accepts, scoreboard.multi_bank_cycles);
    $display("tb_ctx: %0d ops taken into idle pipelines", scoreboard.lone_accepts);
    $display("tb_ctx: %0d floored and %0d plain subtractions, %0d requests just after reset",
             scoreboard.floor_subtracts, scoreboard.plain_subtracts,
             scoreboard.first_cycle_requests);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      // Statistics reads come from the indirect client only, node bytes from the commit client.
      for (int op = 0; op < NUM_OPS; op++) begin
        if ((op == int'(CTX_READ_STAT)) && (client != CLIENT_INDIRECT)) continue;
        if ((op == int'(CTX_NODE_BYTES)) && (client != CLIENT_COMMIT)) continue;
        if (scoreboard.op_count[client][op] < 20) begin
          fail_client(client, $sformatf(
                      "only %0d ops of kind %0d", scoreboard.op_count[client][op], op));
        end
      end
    end
    if ((scoreboard.near_forward < 20) || (scoreboard.far_forward < 20)
        || (scoreboard.after_write < 20)) begin
      fail($sformatf(
           "forwarding: %0d near, %0d far, %0d after the write",
           scoreboard.near_forward,
           scoreboard.far_forward,
           scoreboard.after_write
           ));
    end
    if (scoreboard.chained_writes < 10) fail("too few read-modify-writes behind two writes");
    if (scoreboard.blocked_winners < 20) fail("too few held-back reads");
    if (scoreboard.urgent_accepts < 5) fail("too few urgent indirect accepts");
    if (scoreboard.multi_bank_cycles < 100) fail("too few cycles with several banks taking ops");
    if (scoreboard.lone_accepts < 50) fail("too few ops taken into idle pipelines");
    if ((scoreboard.floor_subtracts < 10) || (scoreboard.plain_subtracts < 10)) begin
      fail("too few request subtractions on either side of zero");
    end
    if (scoreboard.traffic_resets < 3) fail("too few resets under traffic");
    if (scoreboard.sweep_resets < 1) fail("no reset during the sweep");
    if (scoreboard.first_cycle_requests < 4)
      fail("too few requests in the first cycle after reset");
    $display("tb_ctx: %0d statistics events (%0d flushes, %0d clears, %0d reads), %0d credit stalls",
             scoreboard.events_checked, scoreboard.event_kinds[STAT_FLUSH],
             scoreboard.event_kinds[STAT_ZERO], scoreboard.event_kinds[STAT_READ],
             scoreboard.credit_stalls);
    if ((scoreboard.event_kinds[STAT_FLUSH] < 50) || (scoreboard.event_kinds[STAT_ZERO] < 50) ||
        (scoreboard.event_kinds[STAT_READ] < 50))
      fail("too few statistics events of some kind");
    if (scoreboard.credit_stalls < 20) fail("too few ops held back by a full event FIFO");
  endtask

  task automatic check_node_coverage();
    $display("tb_ctx: %0d node-byte merges (%0d flushed), %0d statistics reads with node bytes, %0d commit accesses held by a read",
             scoreboard.node_merges, scoreboard.node_merge_flushes,
             scoreboard.stat_reads_with_bytes, scoreboard.masked_commits);
    $display("tb_ctx: merge then read %0d, then statistics read %0d",
             scoreboard.merge_then_read, scoreboard.merge_then_stat);
    if ((scoreboard.node_merges < 100) || (scoreboard.stat_reads_with_bytes < 20) ||
        (scoreboard.masked_commits < 10) || (scoreboard.merge_then_read < 5))
      fail("too few node-byte merges, statistics reads with bytes or commits held by a read");
    $display("tb_ctx: commit or job writes reported to the report buffer in %0d cycles while offered, %0d more in the first stage",
             scoreboard.writing_offered, scoreboard.writing_looked_up);
    if ((scoreboard.writing_offered < 100) || (scoreboard.writing_looked_up < 100))
      fail("too few writes reported on their way to a bank");
    $display(
        "tb_ctx: cycles in skid entries: commit %0d, merge %0d, engine %0d, ingest %0d, indirect %0d",
        scoreboard.skid_waits[CLIENT_COMMIT], scoreboard.skid_waits[CLIENT_MERGE],
        scoreboard.skid_waits[CLIENT_ENGINE], scoreboard.skid_waits[CLIENT_INGEST],
        scoreboard.skid_waits[CLIENT_INDIRECT]);
    foreach (scoreboard.skid_waits[slot]) begin
      if (scoreboard.skid_waits[slot] < 20) fail("too few requests waiting in a skid entry");
    end
  endtask

  // TEST SEQUENCE
  initial begin
    $display("tb_ctx: seed %0d", sgn_unit_pkg::seed_random());
    rst_n = 1'b0;
    stat_ready_percent = 100;
    scoreboard = new();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      scoreboard.monitors[client] = new();
      generators[client] = new(client);
      drivers[client] = new(generators[client]);
    end
    scoreboard.restart_measurement();

    // Requests are already waiting when the first reset ends.
    for (int client = 0; client < NUM_CLIENTS; client++) generators[client].set_spread(100);
    wait_cycles(4);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
    wait_init();
    drain();

    // Every word is zero after the sweep, whatever the RAMs held before.
    scan_all();

    random_traffic(4000, 1'b1);
    random_traffic(4000, 1'b0);
    random_traffic(3000, 1'b1);

    // A slow statistics sink fills the event FIFOs, so their credit holds ops back.
    stat_ready_percent = 5;
    scoreboard.stat_delay_max = 20;
    random_traffic(3000, 1'b0);
    stat_ready_percent = 100;
    scoreboard.stat_delay_max = 3;
    drain();

    measure_stream("read-modify-write stream", CTX_ACTIVATE, 2 * STREAM_LENGTH);
    measure_stream("merge stream", CTX_MERGE, 2 * STREAM_LENGTH);
    measure_stream("read stream", CTX_READ, STREAM_LENGTH);
    measure_stream("write stream", CTX_WRITE, STREAM_LENGTH);
    adjacent_updates(40);
    held_adjacent(40);
    node_traffic(4000);
    held_traffic(4000);
    drain();
    measure_indirect_wait(CTX_READ);
    measure_indirect_wait(CTX_MERGE);

    // Resets under traffic, one of them during the sweep that follows another reset.
    reset_in_traffic($urandom_range(3000, 500), $urandom_range(4, 1));
    random_traffic(2000, 1'b0);
    reset_in_traffic($urandom_range(2000, 200), 1);
    wait_cycles($urandom_range(ALLOCS_PER_PORT - 2, 1));
    apply_reset($urandom_range(3, 1));
    random_traffic(3000, 1'b1);
    reset_in_traffic($urandom_range(2000, 200), $urandom_range(4, 1));
    random_traffic(3000, 1'b0);
    sparse_traffic(3000);
    drain();
    scan_all();

    check_coverage();
    $display("tb_ctx: %0d entries held, %0d lookups applied them, %0d taken out by writes, %0d records dropped",
             scoreboard.held_made, scoreboard.held_folds, scoreboard.held_releases, scoreboard.held_drops);
    if (scoreboard.held_made < 100 || scoreboard.held_releases < 50 || scoreboard.held_drops < 20)
      fail("too few held entries, releases or dropped records");
    $display("tb_ctx: %0d held usage records set a rate within a byte of its cap",
             scoreboard.held_at_cap);
    check_node_coverage();
    $display("tb_ctx: %0d responses checked, %0d resets under traffic",
             scoreboard.responses_checked, scoreboard.traffic_resets);
    $display("TEST PASSED: tb_ctx");
    $finish;
  end

endmodule
