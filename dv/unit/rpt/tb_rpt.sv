// Loop indices and counters are plain ints whose upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
module tb_rpt;
  import sgn_pkg::*;
  import sgn_rpt_pkg::held_t;
  import sgn_rpt_pkg::HELD_ENTRIES;
  import sgn_rpt_pkg::ENTRIES;
  import sgn_rpt_pkg::ENTRY_COUNT_W;
  import sgn_unit_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned HOT_LOCALS = 6;  // Alloc-IDs per port that records pick from
  localparam int unsigned RECORDS_PER_PORT = 600;
  localparam int unsigned BURST_RECORDS = 400;  // per port, in the throughput phase
  localparam int unsigned QUIET_CYCLES = 200;
  localparam int unsigned SCAN_START_ROUNDS = 600;
  localparam int unsigned SCAN_START_RECORDS = 4;  // of each kind, offered to the port of a round
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam longint COUNTER_MOD_MASK = 64'hFFFF_FFFF_FFFF;

  // DESIGN
  logic clk;
  logic rst_n;
  longint cycle;

  logic [NUM_PORTS-1:0] rpt_valid;
  logic [NUM_PORTS-1:0] rpt_ready;
  logic [NUM_PORTS-1:0][ALLOC_W-1:0] rpt_alloc_id;
  logic [NUM_PORTS-1:0][REPORT_W-1:0] rpt_bytes;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] rpt_frame;
  logic [NUM_PORTS-1:0] usg_valid;
  logic [NUM_PORTS-1:0] usg_ready;
  logic [NUM_PORTS-1:0][ALLOC_W-1:0] usg_alloc_id;
  logic [NUM_PORTS-1:0][BYTES_W-1:0] usg_used_bytes;
  logic [NUM_PORTS-1:0][BYTES_W-1:0] usg_idle_bytes;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] usg_frame;

  sgn_cfg_if cfg ();
  sgn_ingest_if ingest ();
  sgn_ctx_if ctx ();
  sgn_held_if held ();
  sgn_err_if err ();
  sgn_bitmap_if cal_bits ();
  sgn_bitmap_if engine_bits ();
  sgn_ffs_if ffs ();

  sgn_rpt u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg.user),
      .rpt_valid     (rpt_valid),
      .rpt_ready     (rpt_ready),
      .rpt_alloc_id  (rpt_alloc_id),
      .rpt_bytes     (rpt_bytes),
      .rpt_frame     (rpt_frame),
      .usg_valid     (usg_valid),
      .usg_ready     (usg_ready),
      .usg_alloc_id  (usg_alloc_id),
      .usg_used_bytes(usg_used_bytes),
      .usg_idle_bytes(usg_idle_bytes),
      .usg_frame     (usg_frame),
      .ingest        (ingest.ingest),
      .ctx           (ctx.client),
      .held          (held.buffer),
      .err           (err.source),
      .cal_bits      (cal_bits.sink),
      .engine_bits   (engine_bits.sink),
      .ffs           (ffs.server)
  );

  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // TEST STATE
  typedef struct {
    logic report;
    int unsigned alloc_id;
    int unsigned bytes;  // queue bytes of a report, used bytes of a usage record
    int unsigned idle_bytes;
    int unsigned frame;
  } record_t;

  int unsigned seed;
  logic init_done;
  logic [NUM_PORTS-1:0] hold;
  logic [NUM_PORTS-1:0] bench_hold;  // a job or commit of the port is emulated
  logic [NUM_PORTS-1:0] bench_commit;  // the emulated hold is a commit's
  logic [NUM_PORTS-1:0] hold_commit;  // the hold stands for a commit rather than a job
  logic [NUM_PORTS-1:0] hold_first;  // first cycle of the hold
  int unsigned taken_count[NUM_PORTS];  // records taken before this cycle
  int unsigned taken_lag[NUM_PORTS];  // records taken before the last cycle
  int unsigned hold_mark[NUM_PORTS];  // records taken before the hold was decided
  longint holds_on_records;  // holds that found records of their own in the FIFO
  logic [NUM_PORTS-1:0] bench_writing;  // a write-back of the emulated job is on its way
  logic [NUM_PORTS-1:0] was_held_idle;
  int unsigned popped[NUM_PORTS];  // records taken out of the input FIFO
  int unsigned applied[NUM_PORTS];  // taken records the reference has applied

  // Knobs of the running phase
  int unsigned offer_rate;  // percent of cycles a stream offers a new record
  int unsigned ctx_ready_rate;
  int unsigned hold_rate;  // percent chance per cycle that an idle port is held
  int unsigned hit_ready_rate;  // percent of scan cycles that take a hit

  record_t script_report[NUM_PORTS][$];
  record_t script_usage[NUM_PORTS][$];
  record_t taken[NUM_PORTS][$];  // in the order the input FIFO takes them

  // CONTEXT AND REQUEST STORE
  context_t context_store[NUM_PORTS][ALLOCS_PER_PORT];
  request_t request_store[NUM_PORTS][ALLOCS_PER_PORT];
  logic [OUTSTANDING_W-1:0] outstanding_store[NUM_PORTS][ALLOCS_PER_PORT];
  delta_t delta_store[NUM_PORTS][ALLOCS_PER_PORT];

  // REFERENCE
  request_t model_request[NUM_PORTS][ALLOCS_PER_PORT];
  longint model_outstanding[NUM_PORTS][ALLOCS_PER_PORT];  // modulo 2^32
  longint model_delta_used[NUM_PORTS][ALLOCS_PER_PORT];  // modulo 2^24
  longint model_delta_idle[NUM_PORTS][ALLOCS_PER_PORT];
  logic model_nonzero_na[NUM_PORTS][ALLOCS_PER_PORT];
  logic model_nonzero_be[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned model_malformed[NUM_PORTS];
  int unsigned model_dropped[NUM_PORTS];
  int unsigned seen_malformed[NUM_PORTS];
  int unsigned seen_dropped[NUM_PORTS];

  function automatic int unsigned hot_local(int unsigned index);
    return (index * 37 + 5) % ALLOCS_PER_PORT;
  endfunction

  // A frame is before another when the modulo difference has its top bit set
  function automatic logic frame_before(int unsigned frame, int unsigned reference);
    logic [FRAME_W-1:0] difference;
    difference = FRAME_W'(reference - frame);
    return (difference != '0) && !difference[FRAME_W-1];
  endfunction

  function automatic int unsigned reciprocal(int unsigned delay);
    int unsigned clamped;
    clamped = (delay == 0) ? 1 : delay;
    return (65536 + clamped - 1) / clamped;
  endfunction

  // Used and idle bytes of a usage record, in the outstanding bytes and deltas of the Alloc-ID word
  function automatic void model_usage(int unsigned port, int unsigned local_index, record_t record);
    model_outstanding[port][local_index] = (model_outstanding[port][local_index] -
        longint'(record.bytes) - longint'(record.idle_bytes)) & 64'hFFFF_FFFF;
    model_delta_used[port][local_index] = (model_delta_used[port][local_index] +
        longint'(record.bytes)) % (1 << DELTA_W);
    model_delta_idle[port][local_index] = (model_delta_idle[port][local_index] +
        longint'(record.idle_bytes)) % (1 << DELTA_W);
  endfunction

  // Applies one taken record of a port to the reference, by the rules of the specification.
  function automatic void model_apply(int unsigned port, record_t record);
    int unsigned local_index;
    context_t word;
    request_t request;
    longint outstanding;
    longint cap;
    longint rate;

    if ((record.alloc_id >> LOCAL_W) != port) begin
      model_malformed[port]++;
      return;
    end
    local_index = record.alloc_id % ALLOCS_PER_PORT;
    word = context_store[port][local_index];
    request = model_request[port][local_index];

    if (record.report) begin
      if (!word.active || word.service == SVC_FIXED || !word.reporting) begin
        model_dropped[port]++;
        return;
      end
      if (request.guard && frame_before(record.frame, request.activation_frame)) begin
        model_dropped[port]++;
        return;
      end
      // Outstanding bytes are a 32-bit field of the word, read as a signed value
      outstanding = model_outstanding[port][local_index];
      if (outstanding >= (64'd1 << 31)) outstanding = 0;
      if (longint'(record.bytes) > outstanding)
        request.request = REPORT_W'(longint'(record.bytes) - outstanding);
      else request.request = '0;
      request.last_report_frame = FRAME_W'(record.frame);
      if (word.service == SVC_NON_ASSURED)
        model_nonzero_na[port][local_index] = request.request != 0;
      if (word.service == SVC_BEST_EFFORT)
        model_nonzero_be[port][local_index] = request.request != 0;
      model_request[port][local_index] = request;
      return;
    end

    if (!word.active) begin
      model_usage(port, local_index, record);
      return;
    end
    if (request.guard && frame_before(record.frame, request.activation_frame)) begin
      model_dropped[port]++;
      return;
    end
    request.guard = 1'b0;
    model_usage(port, local_index, record);
    if (record.bytes + record.idle_bytes > 0) begin
      cap = longint'(word.pred_cap);
      if (record.idle_bytes > 0) begin
        rate = (longint'(record.bytes) * longint'(reciprocal(cfg.port_cfg[port].loop_delay))) >> 16;
      end else begin
        rate = longint'(request.rate) + (longint'(request.rate) >> 1) +
            (longint'(1) << cfg.port_cfg[port].granule_log);
      end
      request.rate = BYTES_W'((rate < cap) ? rate : cap);
      if (!word.reporting && word.service != SVC_FIXED) begin
        request.queue_empty = record.idle_bytes > 0;
        request.request = (record.idle_bytes > 0) ? '0 : '1;
        if (word.service == SVC_NON_ASSURED)
          model_nonzero_na[port][local_index] = request.request != 0;
        if (word.service == SVC_BEST_EFFORT)
          model_nonzero_be[port][local_index] = request.request != 0;
      end
    end
    model_request[port][local_index] = request;
  endfunction

  // STIMULUS
  function automatic record_t random_record(int unsigned port, logic report);
    record_t record;
    int unsigned pick;
    int unsigned local_index;

    record.report = report;
    local_index   = hot_local($urandom_range(HOT_LOCALS - 1));
    if ($urandom_range(99) < 4)
      record.alloc_id = ((port + 1) % NUM_PORTS) * ALLOCS_PER_PORT + local_index;
    else if ($urandom_range(99) < 1) record.alloc_id = 12'hFFF;
    else record.alloc_id = port * ALLOCS_PER_PORT + local_index;
    record.alloc_id = record.alloc_id % (1 << ALLOC_W);

    // Frames near the activation frame, so the guard check goes both ways
    record.frame = (request_store[port][local_index].activation_frame + $urandom_range(8) - 4) %
        (1 << FRAME_W);
    if ($urandom_range(9) == 0) record.frame = $urandom_range((1 << FRAME_W) - 1);

    pick = $urandom_range(99);
    if (report) begin
      if (pick < 10) record.bytes = 0;
      else if (pick < 20) record.bytes = (1 << REPORT_W) - 1;
      else if (pick < 60) record.bytes = $urandom_range(20_000);
      else record.bytes = $urandom_range((1 << REPORT_W) - 1);
      record.idle_bytes = 0;
    end else begin
      if (pick < 10) begin
        record.bytes = 0;
        record.idle_bytes = 0;
      end else if (pick < 45) begin
        record.bytes = $urandom_range(20_000);
        record.idle_bytes = 0;
      end else if (pick < 55) begin
        record.bytes = $urandom_range(20_000);
        record.idle_bytes = 1;
      end else if (pick < 65) begin
        record.bytes = 0;
        record.idle_bytes = $urandom_range(1, 5000);
      end else if (pick < 75) begin
        record.bytes = (1 << BYTES_W) - 1;
        record.idle_bytes = (1 << BYTES_W) - 1;
      end else begin
        record.bytes = $urandom_range(20_000);
        record.idle_bytes = $urandom_range(1, 20_000);
      end
    end
    return record;
  endfunction

  task automatic provision();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < ALLOCS_PER_PORT; l++) begin
        context_t   word;
        request_t   request;
        stat_word_t counters;

        word = context_t'({$urandom, $urandom, $urandom, $urandom});
        word.active = $urandom_range(9) != 0;
        word.service = service_e'($urandom_range(3));
        word.reporting = $urandom_range(2) != 0;
        case ($urandom_range(
            3
        ))
          0: word.pred_cap = '0;
          1: word.pred_cap = BYTES_W'($urandom_range(100));
          2: word.pred_cap = '1;
          default: word.pred_cap = BYTES_W'($urandom);
        endcase
        request = request_t'({$urandom, $urandom, $urandom});
        request.guard = $urandom_range(1);
        // The nonzero bits start clear, so a visit that sets them from the request agrees
        if (word.service inside {SVC_NON_ASSURED, SVC_BEST_EFFORT}) request.request = '0;
        counters.granted = {$urandom, $urandom};
        counters.misses = MISS_W'($urandom);
        case ($urandom_range(
            3
        ))
          0: begin
            counters.used = counters.granted - COUNTER_W'($urandom_range(30_000));
            counters.idle = '0;
          end
          1: begin
            counters.used = counters.granted;
            counters.idle = COUNTER_W'($urandom_range(5000));
          end
          2: begin
            counters.used = counters.granted - COUNTER_W'($urandom_range(1 << 26));
            counters.idle = COUNTER_W'($urandom_range(100));
          end
          default: begin
            counters.used = {$urandom, $urandom};
            counters.idle = {$urandom, $urandom};
          end
        endcase

        context_store[p][l] = word;
        request_store[p][l] = request;
        outstanding_store[p][l] = OUTSTANDING_W'(counters.granted - counters.used - counters.idle);
        delta_store[p][l] = '0;
        delta_store[p][l].granted = DELTA_W'($urandom_range(100_000));
        delta_store[p][l].used = DELTA_W'($urandom_range(1) ? $urandom : $urandom_range(100_000));
        delta_store[p][l].idle = DELTA_W'($urandom_range(100_000));
        model_outstanding[p][l] = longint'(outstanding_store[p][l]);
        model_delta_used[p][l] = longint'(delta_store[p][l].used);
        model_delta_idle[p][l] = longint'(delta_store[p][l].idle);
        model_request[p][l] = request;
        model_nonzero_na[p][l] = 1'b0;
        model_nonzero_be[p][l] = 1'b0;
      end
      model_malformed[p] = 0;
      model_dropped[p] = 0;
      seen_malformed[p] = 0;
      seen_dropped[p] = 0;
      cfg.port_cfg[p] = '0;
      cfg.port_cfg[p].loop_delay = LOOP_DELAY_W'($urandom_range(15));
      cfg.port_cfg[p].granule_log = GRANULE_LOG_W'($urandom_range(MAX_GRANULE_LOG));
    end
    cfg.port_cfg[0].loop_delay = '0;
    cfg.port_cfg[1].loop_delay = LOOP_DELAY_W'(1);
  endtask

  // STREAM DRIVERS
  // Valid and payload stay until the transfer, as the framer must do. The transfer is taken from
  // the last edge, because ready at the falling edge already belongs to the next one.
  logic [NUM_PORTS-1:0] rpt_sent;
  logic [NUM_PORTS-1:0] usg_sent;

  always @(posedge clk) begin
    rpt_sent <= rpt_valid & rpt_ready;
    usg_sent <= usg_valid & usg_ready;
  end

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!rst_n) begin
        rpt_valid[p] <= 1'b0;
        usg_valid[p] <= 1'b0;
      end else begin
        if ((!rpt_valid[p] || rpt_sent[p]) && script_report[p].size() != 0 && $urandom_range(
                99
            ) < offer_rate) begin
          record_t record;
          record = script_report[p].pop_front();
          rpt_valid[p] <= 1'b1;
          rpt_alloc_id[p] <= ALLOC_W'(record.alloc_id);
          rpt_bytes[p] <= REPORT_W'(record.bytes);
          rpt_frame[p] <= FRAME_W'(record.frame);
        end else if (rpt_sent[p]) begin
          rpt_valid[p] <= 1'b0;
        end
        if ((!usg_valid[p] || usg_sent[p]) && script_usage[p].size() != 0 && $urandom_range(
                99
            ) < offer_rate) begin
          record_t record;
          record = script_usage[p].pop_front();
          usg_valid[p] <= 1'b1;
          usg_alloc_id[p] <= ALLOC_W'(record.alloc_id);
          usg_used_bytes[p] <= BYTES_W'(record.bytes);
          usg_idle_bytes[p] <= BYTES_W'(record.idle_bytes);
          usg_frame[p] <= FRAME_W'(record.frame);
        end else if (usg_sent[p]) begin
          usg_valid[p] <= 1'b0;
        end
      end
    end
  end

  // Ready is sampled just before the edge, after the design has settled. A hold is decided in the
  // cycle before it shows, so it owes the records taken before that cycle.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hold_first[p]) begin
          hold_mark[p] = taken_lag[p];
          if (hold_mark[p] != popped[p]) holds_on_records++;
        end
        taken_lag[p] = taken_count[p];
        taken_count[p] += int'(usg_valid[p] && usg_ready[p]) + int'(rpt_valid[p] && rpt_ready[p]);
        if (usg_valid[p] && usg_ready[p]) begin
          record_t record;
          record.report = 1'b0;
          record.alloc_id = usg_alloc_id[p];
          record.bytes = usg_used_bytes[p];
          record.idle_bytes = usg_idle_bytes[p];
          record.frame = usg_frame[p];
          taken[p].push_back(record);
        end
        if (rpt_valid[p] && rpt_ready[p]) begin
          record_t record;
          record.report = 1'b1;
          record.alloc_id = rpt_alloc_id[p];
          record.bytes = rpt_bytes[p];
          record.idle_bytes = 0;
          record.frame = rpt_frame[p];
          taken[p].push_back(record);
        end
      end
    end
  end

  // HELD RECORDS
  // The records that the report buffer holds for one Alloc-ID, applied to its word by the rules
  // of the specification in the order taken, as every bank access does.
  function automatic alloc_word_t held_applied(int unsigned port, int unsigned local_index,
                                               alloc_word_t word, held_t records,
                                               output logic report_dropped,
                                               output logic usage_dropped);
    record_t record;
    alloc_word_t result;
    context_t context_word;
    result = word;
    context_word = word.context_word;
    report_dropped = 1'b0;
    usage_dropped = 1'b0;
    for (int step = 0; step < 3; step++) begin
      logic report;
      logic early;
      if (step == 1 && !records.has_usage) continue;
      if (step == 0 && !(records.has_report && !records.report_last)) continue;
      if (step == 2 && !(records.has_report && records.report_last)) continue;
      report = step != 1;
      early = frame_before(report ? records.report_frame : records.usage_frame,
                           result.request_word.activation_frame) && result.request_word.guard;
      if (report) begin
        longint outstanding;
        if (!context_word.active || context_word.service == SVC_FIXED || !context_word.reporting ||
            early) begin
          report_dropped = 1'b1;
          continue;
        end
        outstanding = longint'(result.outstanding);
        if (outstanding >= (64'd1 << 31)) outstanding = 0;
        result.request_word.request = (longint'(records.report_bytes) > outstanding) ?
            REPORT_W'(longint'(records.report_bytes) - outstanding) : '0;
        result.request_word.last_report_frame = records.report_frame;
      end else begin
        longint rate;
        if (context_word.active && early) begin
          usage_dropped = 1'b1;
          continue;
        end
        result.outstanding = OUTSTANDING_W'((longint'(result.outstanding) - longint'(records.used) -
                                             longint'(records.idle)) & 64'hFFFF_FFFF);
        result.delta.used = DELTA_W'((longint'(result.delta.used) + longint'(records.used)) % (1 << DELTA_W));
        result.delta.idle = DELTA_W'((longint'(result.delta.idle) + longint'(records.idle)) % (1 << DELTA_W));
        if (!context_word.active) continue;
        result.request_word.guard = 1'b0;
        if (records.used == 0 && records.idle == 0) continue;
        // The rate step was taken from the registers of the cycle the record was taken
        if (records.idle != 0) rate = longint'(records.rate_step);
        else
          rate = longint'(result.request_word.rate) + (longint'(result.request_word.rate) >> 1) +
              longint'(records.rate_step);
        result.request_word.rate = BYTES_W'((rate < longint'(context_word.pred_cap)) ? rate :
                                            longint'(context_word.pred_cap));
        if (!context_word.reporting && context_word.service != SVC_FIXED) begin
          result.request_word.queue_empty = records.idle != 0;
          result.request_word.request = (records.idle != 0) ? '0 : '1;
        end
      end
    end
    return result;
  endfunction

  function automatic alloc_word_t stored_word(int unsigned port, int unsigned local_index);
    alloc_word_t word;
    word.context_word = context_store[port][local_index];
    word.request_word = request_store[port][local_index];
    word.outstanding = outstanding_store[port][local_index];
    word.delta = delta_store[port][local_index];
    return word;
  endfunction

  function automatic void store_word(int unsigned port, int unsigned local_index, alloc_word_t word);
    context_store[port][local_index] = word.context_word;
    request_store[port][local_index] = word.request_word;
    outstanding_store[port][local_index] = word.outstanding;
    delta_store[port][local_index] = word.delta;
  endfunction

  // BANK LOOKUPS
  // A bank looks its op up one cycle after the accept, and a read reports the dropped records two
  // cycles after that. The job and commit emulation looks up on held ports only, where the ingest
  // sends nothing.
  logic [NUM_PORTS-1:0] ingest_look_valid;
  logic [NUM_PORTS-1:0] ingest_look_write;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] ingest_look_local;
  logic [NUM_PORTS-1:0] bench_look_valid;
  logic [NUM_PORTS-1:0] bench_look_read;
  logic [NUM_PORTS-1:0] bench_look_write;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] bench_look_local;
  logic [NUM_PORTS-1:0][1:0] drop_line_valid;
  logic [NUM_PORTS-1:0][1:0] drop_line_report;
  logic [NUM_PORTS-1:0][1:0] drop_line_usage;
  longint held_folds;
  longint held_drops;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      held.look_valid[p] = ingest_look_valid[p] || bench_look_valid[p];
      held.look_local[p] = bench_look_valid[p] ? bench_look_local[p] : ingest_look_local[p];
      held.look_read[p]  = bench_look_valid[p] ? bench_look_read[p] : !ingest_look_write[p];
      held.look_write[p] = bench_look_valid[p] ? bench_look_write[p] : ingest_look_write[p];
      held.fold_report_dropped[p] = drop_line_valid[p][0] && drop_line_report[p][0];
      held.fold_usage_dropped[p] = drop_line_valid[p][0] && drop_line_usage[p][0];
      held.writing[p] = bench_writing[p];
    end
  end

  // The word that the emulated job or commit read in its last lookup
  alloc_word_t bench_word[NUM_PORTS];
  logic [NUM_PORTS-1:0] bench_found;

  // Lookups of the cycle before, whose answers the buffer gives now
  logic [NUM_PORTS-1:0] look_q_valid;
  logic [NUM_PORTS-1:0] look_q_bench;
  logic [NUM_PORTS-1:0] look_q_read;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] look_q_local;
  alloc_word_t look_q_base[NUM_PORTS];

  // CONTEXT STORE
  // Reads see every write accepted before them, which is what the forwarding of sgn_ctx gives.
  logic ctx_ready_q;
  logic [CTX_RSP_LATENCY-1:0] ctx_line_valid;
  alloc_word_t ctx_line[CTX_RSP_LATENCY];
  longint ctx_reads;
  longint ctx_writes;

  assign ctx.req_ready = ctx_ready_q;
  assign ctx.rsp_valid = ctx_line_valid[CTX_RSP_LATENCY-1];
  assign ctx.rsp_word  = ctx_line[CTX_RSP_LATENCY-1];

  always @(posedge clk) begin
    logic accepted;
    accepted = rst_n && ctx.req_valid && ctx.req_ready;
    ingest_look_valid <= '0;
    for (int stage = CTX_RSP_LATENCY - 1; stage > 0; stage--) begin
      ctx_line[stage] <= ctx_line[stage-1];
    end

    // Lookups of the cycle before, with the answers of this cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic found;
      logic report_dropped;
      logic usage_dropped;
      alloc_word_t folded;
      found = rst_n && held.hit[p] && look_q_read[p];
      if (rst_n && held.hit[p]) begin
        longint usage;
        usage = longint'(held.records[p].used) + longint'(held.records[p].idle);
        if (longint'(held.sums[p].usage) != usage ||
            longint'(held.sums[p].report_usage) != longint'(held.records[p].report_bytes) + usage)
          fail($sformatf("port %0d answered sums %0d and %0d for used %0d, idle %0d, report %0d", p,
                         held.sums[p].usage, held.sums[p].report_usage, held.records[p].used,
                         held.records[p].idle, held.records[p].report_bytes));
      end
      report_dropped = 1'b0;
      usage_dropped = 1'b0;
      folded = look_q_base[p];
      if (found) begin
        folded = held_applied(p, look_q_local[p], look_q_base[p], held.records[p], report_dropped,
                              usage_dropped);
        held_folds++;
        held_drops += longint'(report_dropped) + longint'(usage_dropped);
      end
      if (look_q_bench[p]) begin
        bench_word[p]  = folded;
        bench_found[p] = found;
      end else if (look_q_valid[p] && look_q_read[p]) begin
        ctx_line[2] <= folded;
      end
      look_q_valid[p] <= held.look_valid[p];
      look_q_bench[p] <= bench_look_valid[p];
      look_q_read[p] <= held.look_read[p];
      look_q_local[p] <= held.look_local[p];
      look_q_base[p] <= bench_look_valid[p] ? stored_word(p, bench_look_local[p]) : ctx_line[0];
      drop_line_valid[p] <= {drop_line_valid[p][0], found};
      drop_line_report[p] <= {drop_line_report[p][0], report_dropped};
      drop_line_usage[p] <= {drop_line_usage[p][0], usage_dropped};
    end

    if (!rst_n) begin
      ctx_line_valid <= '0;
    end else begin
      ctx_line_valid <= {ctx_line_valid[CTX_RSP_LATENCY-2:0], accepted && ctx.req_op == CTX_READ};
      if (accepted) begin
        ingest_look_valid[ctx.req_port] <= 1'b1;
        ingest_look_local[ctx.req_port] <= ctx.req_local;
        ingest_look_write[ctx.req_port] <= ctx.req_op == CTX_WRITE;
        if (hold[ctx.req_port] && was_held_idle[ctx.req_port])
          fail($sformatf("ingest access of port %0d while it was held and idle", ctx.req_port));
        if (bench_writing[ctx.req_port])
          fail($sformatf("ingest access of port %0d while a write-back was on its way", ctx.req_port));
        if (ctx.req_op == CTX_READ) begin
          ctx_line[0] <= stored_word(ctx.req_port, ctx.req_local);
          ctx_reads++;
        end else if (ctx.req_op == CTX_WRITE && ctx.req_tally == '0) begin
          if (ctx.req_wdata.context_word != context_store[ctx.req_port][ctx.req_local])
            fail("a record write changed the context");
          request_store[ctx.req_port][ctx.req_local] = ctx.req_wdata.request_word;
          outstanding_store[ctx.req_port][ctx.req_local] = ctx.req_wdata.outstanding;
          delta_store[ctx.req_port][ctx.req_local] = ctx.req_wdata.delta;
          ctx_writes++;
        end else begin
          fail($sformatf("unexpected context op %0d", ctx.req_op));
        end
      end
    end
  end

  // The random draw comes first, so a stall leaves the sequence of the other tests as it was
  logic ctx_stall;  // the banks take no request

  always @(negedge clk) ctx_ready_q <= ($urandom_range(99) < ctx_ready_rate) && !ctx_stall;


  // ERRORS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (err.pulse[p][ERR_MALFORMED]) seen_malformed[p]++;
        if (err.pulse[p][ERR_DROPPED]) seen_dropped[p]++;
        if ((err.pulse[p] & ~((err_vec_t'(1) << ERR_MALFORMED) | (err_vec_t'(1) << ERR_DROPPED))) != '0)
          fail($sformatf("unexpected error cause on port %0d", p));
      end
    end
  end

  // HOLD
  // A port is held at random, as a commit or a job would hold it. No new record of a held port
  // may touch the stores once its records in flight are done.
  int unsigned hold_left[NUM_PORTS];

  assign ingest.job_hold = hold & ~hold_commit;
  assign ingest.commit_hold = hold & hold_commit;
  assign ingest.job_cut = hold_first & ~hold_commit;
  assign ingest.commit_cut = hold_first & hold_commit;

  // Busy of the hold's own kind, which shows the cut from the cycle after it
  logic [NUM_PORTS-1:0] held_busy;

  assign held_busy = (ingest.job_busy & ~hold_commit) | (ingest.commit_busy & hold_commit);

  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      hold_first[p] <= 1'b0;
      if (!rst_n) begin
        hold[p] <= 1'b0;
        hold_commit[p] <= 1'b0;
        hold_left[p] = 0;
      end else if (bench_hold[p]) begin
        hold[p] <= 1'b1;
        if (!hold[p]) begin
          hold_first[p]  <= 1'b1;
          hold_commit[p] <= bench_commit[p];
        end
      end else if (hold[p]) begin
        if (!hold_first[p] && !held_busy[p]) begin
          if (hold_left[p] == 0) hold[p] <= 1'b0;
          else hold_left[p]--;
        end
      end else if ($urandom_range(999) < hold_rate) begin
        hold[p] <= 1'b1;
        hold_first[p] <= 1'b1;
        hold_commit[p] <= 1'($urandom_range(1));
        hold_left[p] = $urandom_range(10, 300);
      end
    end
  end

  // Once a held port is idle, exactly the records taken before the hold have left its FIFO
  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && hold[p] && !hold_first[p] && !held_busy[p] && (popped[p] != hold_mark[p]))
        fail($sformatf(
             "port %0d idle under its hold after %0d records left the FIFO, %0d were taken before the hold",
             p,
             popped[p],
             hold_mark[p]
             ));
    end
  end

  // A held and idle port takes no ingest access until the hold drops, as a job of the port
  // reads its words meanwhile.

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      was_held_idle[p] <= rst_n && hold[p] &&
          ((!hold_first[p] && !held_busy[p]) || was_held_idle[p]);
    end
  end

  // Records leave the input FIFO in the order taken, so a count says which of them came before a
  // commit.
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && u_dut.u_ingest.u_take.pop[p]) popped[p]++;
    end
  end

  // Hazard counts read from the design
  longint jobs_run;
  longint visits_folded;
  longint commits_run;
  longint commits_on_entries;
  longint buffer_full_cycles;
  longint closed_entries;
  longint orphan_flushes;
  longint late_waits;  // cycles in which a left-behind entry waited for a late write-back

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (u_dut.u_held.entry_valid[p] == '1) buffer_full_cycles++;
      end
      if (u_dut.buffer.close_valid) closed_entries++;
      if (u_dut.buffer.orphan_take) orphan_flushes++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!hold[p] && bench_writing[p] && ((u_dut.u_held.entry_valid[p] & u_dut.u_held.entry_visited[p] &
                                              ~u_dut.u_held.entry_closed[p]) != '0))
          late_waits++;
      end
    end
  end

  function automatic void apply_taken(int unsigned port, int unsigned count);
    while (applied[port] < count && taken[port].size() != 0) begin
      model_apply(port, taken[port].pop_front());
      applied[port]++;
    end
  endfunction

  // JOB AND COMMIT EMULATION
  // The port is held as the sequencer holds it, and its words are looked up in the bank order
  // that sgn_ctx gives.
  task automatic hold_port(int unsigned port, logic commit = 1'b0);
    bench_commit[port] = commit;
    bench_hold[port] = 1'b1;
    do @(posedge clk); while (!(hold[port] && !hold_first[port] && !held_busy[port]));
    @(negedge clk);
  endtask

  task automatic release_port(int unsigned port);
    @(negedge clk);
    bench_hold[port] = 1'b0;
  endtask

  // One lookup of a held port in the coming cycle, after which bench_word holds the word read.
  task automatic bench_lookup(int unsigned port, int unsigned local_index, logic read, logic write);
    bench_look_valid[port] = 1'b1;
    bench_look_local[port] = LOCAL_W'(local_index);
    bench_look_read[port] = read;
    bench_look_write[port] = write;
    @(negedge clk);
    bench_look_valid[port] = 1'b0;
    @(negedge clk);
  endtask

  task automatic set_bits(int unsigned port, int unsigned local_index, logic set, map_mask_t maps);
    engine_bits.valid <= 1'b1;
    engine_bits.set <= set;
    engine_bits.port <= PORT_W'(port);
    engine_bits.local_index <= LOCAL_W'(local_index);
    engine_bits.maps <= maps;
    @(negedge clk);
    engine_bits.valid <= 1'b0;
  endtask

  // A job: the demand scan, then each visit reads its word and, when it is active, writes it back
  // and sets the nonzero bit of its tier as the write-back of the surplus phase does. With a lag,
  // the write-backs reach the bank that many cycles after the hold drops. A job that starts its
  // scan first holds the port from the cycle after the start, so records taken before it are still
  // put around the start.
  task automatic run_job(int unsigned port, int unsigned lag = 0, logic scan_first = 1'b0);
    int unsigned visits[$];
    int unsigned late_visits[$];
    alloc_word_t late_words[$];
    logic done;
    if (!scan_first) hold_port(port);
    ffs.start_valid <= 1'b1;
    ffs.port <= PORT_W'(port);
    ffs.maps <= '0;
    ffs.demand <= 1'b1;
    ffs.hit_ready <= 1'b1;
    do @(posedge clk); while (!ffs.start_ready);
    if (scan_first) begin
      bench_commit[port] = 1'b0;
      bench_hold[port] = 1'b1;
    end
    @(negedge clk);
    ffs.start_valid <= 1'b0;
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (ffs.hit_valid && ffs.hit_found) visits.push_back(ffs.hit_local);
      if (ffs.hit_valid && ffs.hit_last) done = 1'b1;
      @(negedge clk);
    end
    if (scan_first) begin
      int unsigned expected[$];
      for (int l = 0; l < ALLOCS_PER_PORT; l++) begin
        if (start_pending[port][l]) expected.push_back(l);
      end
      if (visits.size() != expected.size())
        fail($sformatf("demand scan of port %0d visited %0d Alloc-IDs, %0d held records before its start",
                       port, visits.size(), expected.size()));
      foreach (visits[i]) begin
        if (visits[i] != expected[i])
          fail($sformatf("demand scan of port %0d visited %0d, expected %0d", port, visits[i],
                         expected[i]));
      end
      do @(posedge clk); while (!(hold[port] && !hold_first[port] && !held_busy[port]));
      @(negedge clk);
    end
    jobs_run++;
    foreach (visits[i]) begin
      alloc_word_t word;
      bench_lookup(port, visits[i], 1'b1, 1'b0);
      word = bench_word[port];
      if (bench_found[port]) visits_folded++;
      if (!word.context_word.active) continue;
      if (lag != 0) begin
        late_visits.push_back(visits[i]);
        late_words.push_back(word);
        continue;
      end
      // The write-back comes well after the read's drops are back
      repeat (2) @(negedge clk);
      write_back(port, visits[i], word);
    end
    if (lag == 0) begin
      release_port(port);
      return;
    end
    bench_writing[port] = 1'b1;
    release_port(port);
    repeat (lag) @(negedge clk);
    foreach (late_visits[i]) write_back(port, late_visits[i], late_words[i]);
    bench_writing[port] = 1'b0;
  endtask

  task automatic write_back(int unsigned port, int unsigned local_index, alloc_word_t word);
    store_word(port, local_index, word);
    bench_lookup(port, local_index, 1'b0, 1'b1);
    if (word.context_word.service == SVC_NON_ASSURED)
      set_bits(port, local_index, word.request_word.request != 0, map_mask_t'(1) << MAP_NONZERO_NA);
    if (word.context_word.service == SVC_BEST_EFFORT)
      set_bits(port, local_index, word.request_word.request != 0, map_mask_t'(1) << MAP_NONZERO_BE);
  endtask

  // A deactivation commit: one read-modify-write that applies the held records first.
  task automatic deactivate(int unsigned port, int unsigned local_index);
    alloc_word_t word;
    hold_port(port, 1'b1);
    apply_taken(port, popped[port]);
    for (int i = 0; i < int'(HELD_ENTRIES); i++) begin
      if (u_dut.u_held.entry_valid[port][i] && u_dut.u_held.entry_local[port][i] == LOCAL_W'(local_index))
        commits_on_entries++;
    end
    bench_lookup(port, local_index, 1'b1, 1'b1);
    word = bench_word[port];
    word.context_word.active = 1'b0;
    word.request_word = '0;
    store_word(port, local_index, word);
    model_request[port][local_index] = '0;
    model_nonzero_na[port][local_index] = 1'b0;
    model_nonzero_be[port][local_index] = 1'b0;
    set_bits(port, local_index, 1'b0, '1);
    commits_run++;
    release_port(port);
  endtask

  // SCAN START
  // An entry made in the cycle a demand scan starts, or later, belongs to the next scan of its
  // port and must not be flushed before it. An entry held before the start leaves with the job's
  // write-back or the flush after it, and a record that joins an entry leaves with the entry. The
  // records put, applied at once and flushed on the port in the start cycle and the cycle after
  // are counted, by kind.
  typedef enum int unsigned {
    START_PUT_NEW,
    START_PUT_JOIN,
    START_CLOSE,
    START_ORPHAN,
    START_KINDS
  } start_kind_e;

  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] pending_model;  // records held since the last start
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] start_pending;  // pending_model at the last start
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] put_since_start;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] made_near_start;  // in the start cycle or the next
  longint start_counts[2][START_KINDS];
  logic start_1;
  logic [PORT_W-1:0] start_port_1;

  always @(posedge clk) begin
    logic start;
    start = rst_n && ffs.start_valid && ffs.start_ready && ffs.demand;
    if (!rst_n) begin
      pending_model = '0;
      put_since_start = '0;
      made_near_start = '0;
    end else begin
      for (int stage = 0; stage < 2; stage++) begin
        logic near;
        int unsigned port;
        near = (stage == 0) ? start : start_1;
        port = (stage == 0) ? int'(ffs.port) : int'(start_port_1);
        if (near && u_dut.buffer.put_valid && u_dut.buffer.action_port == PORT_W'(port))
          start_counts[stage][u_dut.buffer.put_new ? START_PUT_NEW : START_PUT_JOIN]++;
        if (near && u_dut.buffer.close_valid && u_dut.buffer.action_port == PORT_W'(port))
          start_counts[stage][START_CLOSE]++;
        if (near && u_dut.buffer.orphan_take && u_dut.buffer.orphan_port == PORT_W'(port))
          start_counts[stage][START_ORPHAN]++;
      end
      if (u_dut.buffer.orphan_take && made_near_start[u_dut.buffer.orphan_port][u_dut.buffer.orphan_taken_local])
        fail($sformatf("entry of %0d.%0d flushed before the scan after its record", u_dut.buffer.orphan_port,
                       u_dut.buffer.orphan_taken_local));
      if (start) begin
        start_pending[ffs.port] = pending_model[ffs.port];
        pending_model[ffs.port] = '0;
        put_since_start[ffs.port] = '0;
        made_near_start[ffs.port] = '0;
      end
      if (u_dut.buffer.put_valid) begin
        pending_model[u_dut.buffer.action_port][u_dut.buffer.action_local] = 1'b1;
        put_since_start[u_dut.buffer.action_port][u_dut.buffer.action_local] = 1'b1;
        if (u_dut.buffer.put_new && ((start && u_dut.buffer.action_port == ffs.port) ||
                              (start_1 && u_dut.buffer.action_port == start_port_1)))
          made_near_start[u_dut.buffer.action_port][u_dut.buffer.action_local] = 1'b1;
      end
    end
    start_1 <= start;
    start_port_1 <= ffs.port;
  end

  // Jobs that start their scans while records of the port are still put. Half of them follow the
  // last job on its port, and some of those start as its entries are flushed. Once a job is done,
  // every entry left on its port took a record from the start on, or waits for its flush.
  task automatic scan_start_jobs(int unsigned rounds);
    int unsigned port;
    port = 0;
    repeat (rounds) begin
      if ($urandom_range(1) == 0) port = $urandom_range(NUM_PORTS - 1);
      for (int n = 0; n < int'(SCAN_START_RECORDS); n++) begin
        script_report[port].push_back(random_record(port, 1'b1));
        script_usage[port].push_back(random_record(port, 1'b0));
      end
      if ($urandom_range(1) == 0) begin
        repeat ($urandom_range(12)) @(negedge clk);
      end else begin
        int unsigned waited;
        waited = 0;
        while (waited < 40 && !u_dut.buffer.orphan_valid[port] &&
               !(u_dut.buffer.orphan_take && u_dut.buffer.orphan_port == PORT_W'(port))) begin
          @(negedge clk);
          waited++;
        end
      end
      run_job(port, 0, 1'b1);
      for (int i = 0; i < int'(HELD_ENTRIES); i++) begin
        if (u_dut.u_held.entry_valid[port][i] &&
            !put_since_start[port][u_dut.u_held.entry_local[port][i]] &&
            !u_dut.u_held.entry_visited[port][i] && !u_dut.u_held.entry_closed[port][i])
          fail($sformatf("entry of %0d.%0d held before the job's scan stays for the next",
                         port, u_dut.u_held.entry_local[port][i]));
      end
      repeat ($urandom_range(12)) @(negedge clk);
    end
  endtask

  // Jobs on every port take every held record along, and the design then flushes what inactive
  // Alloc-IDs left behind.
  task automatic flush_buffers();
    for (int p = 0; p < NUM_PORTS; p++) run_job(p);
    wait_quiet();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_dut.u_held.entry_valid[p] != '0)
        fail($sformatf("port %0d keeps held records after its job", p));
    end
  endtask

  // BITMAP READBACK
  // Scans the nonzero maps of one port through the find-first-set port.
  logic [ALLOCS_PER_PORT-1:0] scanned_na;
  logic [ALLOCS_PER_PORT-1:0] scanned_be;

  task automatic scan_port(int unsigned port);
    logic done;
    scanned_na = '0;
    scanned_be = '0;
    @(negedge clk);
    ffs.start_valid <= 1'b1;
    ffs.port <= PORT_W'(port);
    ffs.maps <= (map_mask_t'(1) << MAP_NONZERO_NA) | (map_mask_t'(1) << MAP_NONZERO_BE);
    ffs.demand <= 1'b0;
    ffs.hit_ready <= 1'b1;
    do @(posedge clk); while (!ffs.start_ready);
    @(negedge clk);
    ffs.start_valid <= 1'b0;
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (ffs.hit_valid && ffs.hit_ready) begin
        if (ffs.hit_found) begin
          scanned_na[ffs.hit_local] = ffs.hit_maps[MAP_NONZERO_NA];
          scanned_be[ffs.hit_local] = ffs.hit_maps[MAP_NONZERO_BE];
        end
        if (ffs.hit_last) done = 1'b1;
      end
      @(negedge clk);
      ffs.hit_ready <= $urandom_range(99) < hit_ready_rate;
    end
    ffs.hit_ready <= 1'b1;
  endtask

  // DEMAND SCAN
  // The walk's maps are set at random and the demand union is read back.
  logic model_due_other  [NUM_PORTS][ALLOCS_PER_PORT];
  logic model_eligible_na[NUM_PORTS][ALLOCS_PER_PORT];
  logic model_eligible_be[NUM_PORTS][ALLOCS_PER_PORT];

  task automatic check_demand_scan(int unsigned port);
    int unsigned expected[$];
    logic done;

    for (int l = 0; l < ALLOCS_PER_PORT; l++) begin
      model_due_other[port][l]   = 1'b0;
      model_eligible_na[port][l] = 1'b0;
      model_eligible_be[port][l] = 1'b0;
    end
    for (int n = 0; n < 300; n++) begin
      int unsigned local_index;
      int unsigned map;
      logic set;
      local_index = $urandom_range(ALLOCS_PER_PORT - 1);
      map = $urandom_range(2);
      set = $urandom_range(3) != 0;
      @(negedge clk);
      cal_bits.valid <= 1'b1;
      cal_bits.set <= set;
      cal_bits.port <= PORT_W'(port);
      cal_bits.local_index <= LOCAL_W'(local_index);
      case (map)
        0: begin
          cal_bits.maps <= map_mask_t'(1) << MAP_DUE_OTHER;
          model_due_other[port][local_index] = set;
        end
        1: begin
          cal_bits.maps <= map_mask_t'(1) << MAP_ELIGIBLE_NA;
          model_eligible_na[port][local_index] = set;
        end
        default: begin
          cal_bits.maps <= map_mask_t'(1) << MAP_ELIGIBLE_BE;
          model_eligible_be[port][local_index] = set;
        end
      endcase
    end
    @(negedge clk);
    cal_bits.valid <= 1'b0;

    for (int l = 0; l < ALLOCS_PER_PORT; l++) begin
      if (model_due_other[port][l] || (model_nonzero_na[port][l] && model_eligible_na[port][l]) ||
          (model_nonzero_be[port][l] && model_eligible_be[port][l]))
        expected.push_back(l);
    end

    @(negedge clk);
    ffs.start_valid <= 1'b1;
    ffs.port <= PORT_W'(port);
    ffs.maps <= '0;
    ffs.demand <= 1'b1;
    do @(posedge clk); while (!ffs.start_ready);
    @(negedge clk);
    ffs.start_valid <= 1'b0;
    done = 1'b0;
    while (!done) begin
      @(posedge clk);
      if (ffs.hit_valid && ffs.hit_ready && ffs.hit_found) begin
        int unsigned local_index;
        local_index = ffs.hit_local;
        if (expected.size() == 0 || expected[0] != local_index)
          fail($sformatf("demand scan of port %0d found %0d out of order", port, local_index));
        void'(expected.pop_front());
        if (ffs.hit_maps[MAP_DUE_OTHER] != model_due_other[port][local_index] ||
            ffs.hit_maps[MAP_NONZERO_NA] != model_nonzero_na[port][local_index] ||
            ffs.hit_maps[MAP_ELIGIBLE_BE] != model_eligible_be[port][local_index])
          fail($sformatf(
               "demand scan of port %0d gave maps %b for %0d", port, ffs.hit_maps, local_index));
      end
      if (ffs.hit_valid && ffs.hit_ready && ffs.hit_last) done = 1'b1;
      @(negedge clk);
      ffs.hit_ready <= $urandom_range(99) < hit_ready_rate;
    end
    ffs.hit_ready <= 1'b1;
    if (expected.size() != 0)
      fail($sformatf("demand scan of port %0d missed %0d Alloc-IDs", port, expected.size()));
  endtask

  // PHASES
  task automatic wait_quiet();
    int unsigned quiet;
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      logic pending;
      @(posedge clk);
      pending = ((ingest.job_busy | ingest.commit_busy) != '0) || (rpt_valid != '0) || (usg_valid != '0) || (hold != '0) ||
          (u_dut.buffer.drop_count != '0) || (u_dut.u_ingest.backlog_q != '0) ||
          (u_dut.u_ingest.held_drop_q != '0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        pending = pending ||
            ((u_dut.u_held.entry_valid[p] & u_dut.u_held.entry_visited[p]) != '0);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        pending = pending || (script_report[p].size() != 0) || (script_usage[p].size() != 0);
      end
      quiet = pending ? 0 : quiet + 1;
    end
  endtask

  task automatic check_results(string phase);
    longint checked;
    checked = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      apply_taken(p, popped[p]);
      if (taken[p].size() != 0) fail($sformatf("port %0d left %0d records in its FIFO", p, taken[p].size()));
      if (seen_malformed[p] != model_malformed[p])
        fail($sformatf(
             "%s: port %0d flagged %0d malformed records, expected %0d",
             phase,
             p,
             seen_malformed[p],
             model_malformed[p]
             ));
      if (seen_dropped[p] != model_dropped[p])
        fail($sformatf(
             "%s: port %0d flagged %0d dropped records, expected %0d",
             phase,
             p,
             seen_dropped[p],
             model_dropped[p]
             ));
      scan_port(p);
      for (int l = 0; l < ALLOCS_PER_PORT; l++) begin
        if (request_store[p][l] != model_request[p][l])
          fail($sformatf(
               "%s: request word of %0d.%0d is %h, expected %h",
               phase,
               p,
               l,
               request_store[p][l],
               model_request[p][l]
               ));
        if (longint'(outstanding_store[p][l]) != model_outstanding[p][l])
          fail($sformatf(
               "%s: outstanding bytes of %0d.%0d are %0d, expected %0d",
               phase,
               p,
               l,
               outstanding_store[p][l],
               model_outstanding[p][l]
               ));
        if (longint'(delta_store[p][l].used) != model_delta_used[p][l] ||
            longint'(delta_store[p][l].idle) != model_delta_idle[p][l])
          fail($sformatf("%s: used or idle delta of %0d.%0d differs", phase, p, l));
        if (scanned_na[l] != model_nonzero_na[p][l] || scanned_be[l] != model_nonzero_be[p][l])
          fail($sformatf(
               "%s: nonzero bits of %0d.%0d are %b%b, expected %b%b",
               phase,
               p,
               l,
               scanned_na[l],
               scanned_be[l],
               model_nonzero_na[p][l],
               model_nonzero_be[p][l]
               ));
        checked++;
      end
    end
    $display("tb_rpt: %s checked %0d Alloc-IDs, %0d context reads, %0d context writes", phase,
             checked, ctx_reads, ctx_writes);
  endtask

  // Usage records of distinct Alloc-IDs on one port, more than the buffer holds
  task automatic fill_buffer(int unsigned port, int unsigned count);
    for (int n = 0; n < int'(count); n++) begin
      record_t record;
      record = random_record(port, 1'b0);
      record.alloc_id = port * ALLOCS_PER_PORT + ((n * 7 + 3) % ALLOCS_PER_PORT);
      record.bytes = $urandom_range(1, 20_000);
      script_usage[port].push_back(record);
    end
  endtask

  // A deactivation goes to an Alloc-ID with held records when the port has one, because a random
  // pick among the hot Alloc-IDs met a held entry too rarely on some seeds.
  function automatic int unsigned deactivate_target(int unsigned port);
    for (int i = 0; i < int'(HELD_ENTRIES); i++) begin
      if (u_dut.u_held.entry_valid[port][i] && !u_dut.u_held.entry_visited[port][i])
        return int'(u_dut.u_held.entry_local[port][i]);
    end
    return hot_local($urandom_range(HOT_LOCALS - 1));
  endfunction

  // Records keep coming while jobs and deactivations of their ports are emulated.
  task automatic jobs_under_traffic(int unsigned rounds);
    repeat (rounds) begin
      int unsigned port;
      port = $urandom_range(NUM_PORTS - 1);
      if ($urandom_range(9) == 0) deactivate(port, deactivate_target(port));
      else run_job(port);
      repeat ($urandom_range(40, 5)) @(posedge clk);
    end
  endtask

  task automatic start_records(int unsigned count);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int n = 0; n < int'(count); n++) begin
        script_report[p].push_back(random_record(p, 1'b1));
        script_usage[p].push_back(random_record(p, 1'b0));
      end
    end
  endtask

  // Scans started around the records of their ports, with two hot Alloc-IDs of each port inactive
  // so that their entries are left behind and flushed
  task automatic scan_start_test();
    for (int p = 0; p < NUM_PORTS; p++) begin
      context_store[p][hot_local(0)].active = 1'b0;
      context_store[p][hot_local(1)].active = 1'b0;
    end
    ctx_ready_rate = 80;
    offer_rate = 100;
    scan_start_jobs(SCAN_START_ROUNDS);
    wait_quiet();
    flush_buffers();
    check_results("scan start");
    for (int stage = 0; stage < 2; stage++) begin
      $display("tb_rpt: %s cycle of a scan: %0d new entries, %0d records joining one, %0d applied at once, %0d flushed",
               (stage == 0) ? "start" : "next", start_counts[stage][START_PUT_NEW],
               start_counts[stage][START_PUT_JOIN], start_counts[stage][START_CLOSE],
               start_counts[stage][START_ORPHAN]);
      for (int kind = 0; kind < int'(START_KINDS); kind++) begin
        if (start_counts[stage][kind] < 3) fail("a scan start hazard was reached too rarely");
      end
    end
  endtask

  // Ingest under backpressure, holds, jobs, a full buffer, late write-backs, reset and full-rate
  // streams, each phase checked against the reference
  task automatic ingest_test();
    // Random phase: backpressure, holds, same-Alloc-ID runs, and jobs and deactivations under
    // traffic
    ctx_ready_rate = 60;
    hold_rate = 5;
    offer_rate = 60;
    start_records(RECORDS_PER_PORT);
    jobs_under_traffic(60);
    hold_rate = 0;
    wait_quiet();
    flush_buffers();
    hit_ready_rate = 50;
    check_results("random");

    // A full buffer sends the records it has no room for to the read-modify-write path
    hit_ready_rate = 100;
    ctx_ready_rate = 100;
    offer_rate = 100;
    fill_buffer(0, HELD_ENTRIES + 16);
    wait_quiet();
    if (u_dut.u_held.entry_valid[0] != '1) fail("buffer of port 0 not full");
    flush_buffers();
    check_results("full buffer");

    // A job's write-backs reach the bank well after its hold drops, and the entries that its
    // inactive Alloc-IDs left behind wait for them.
    fill_buffer(NUM_PORTS - 1, HELD_ENTRIES / 2);
    wait_quiet();
    run_job(NUM_PORTS - 1, $urandom_range(60, 20));
    wait_quiet();
    flush_buffers();
    check_results("late write-back");
    $display("tb_rpt: entries left behind waited %0d cycles for late write-backs", late_waits);
    if (late_waits < 20) fail("no entry left behind waited for a late write-back");

    // Reset with every entry of port 0 in use loses the held records
    fill_buffer(0, HELD_ENTRIES);
    wait_quiet();
    if (u_dut.u_held.entry_valid[0] != '1) fail("buffer of port 0 not full before the reset");
    offer_rate = 0;
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (u_dut.u_held.entry_valid != '0) fail("held records survived the reset");
    if (u_dut.pending != '0) fail("pending bits survived the reset");
    for (int p = 0; p < NUM_PORTS; p++) begin
      taken[p].delete();
      popped[p] = 0;
      applied[p] = 0;
      taken_count[p] = 0;
      taken_lag[p] = 0;
    end
    provision();
    offer_rate = 60;
    ctx_ready_rate = 60;
    start_records(RECORDS_PER_PORT / 4);
    jobs_under_traffic(10);
    wait_quiet();
    flush_buffers();
    check_results("after reset");

    // Throughput phase: every stream offers every cycle, on distinct Alloc-IDs
    begin
      longint start_cycle;
      longint cycles;
      ctx_ready_rate = 100;
      hold_rate = 0;
      offer_rate = 100;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int n = 0; n < BURST_RECORDS; n++) begin
          record_t record;
          record = random_record(p, n % 2 == 1);
          record.alloc_id = p * ALLOCS_PER_PORT + (n % ALLOCS_PER_PORT);
          if (n % 2 == 1) script_report[p].push_back(record);
          else script_usage[p].push_back(record);
        end
      end
      start_cycle = cycle;
      wait_quiet();
      cycles = cycle - start_cycle - QUIET_CYCLES;
      $display("tb_rpt: %0d records in %0d cycles", NUM_PORTS * BURST_RECORDS, cycles);
      if (cycles * 10 > longint'(NUM_PORTS * BURST_RECORDS) * 25)
        fail("throughput below 0.4 records per cycle");
    end
    flush_buffers();
    check_results("throughput");
    for (int p = 0; p < NUM_PORTS; p++) check_demand_scan(p);

    $display("tb_rpt: %0d jobs with %0d visits applying held records, %0d deactivations (%0d with an entry held)",
             jobs_run, visits_folded, commits_run, commits_on_entries);
    $display("tb_rpt: %0d lookups applied held records and dropped %0d, %0d entries applied by a later record, %0d left behind and flushed, %0d port cycles with a full buffer",
             held_folds, held_drops, closed_entries, orphan_flushes, buffer_full_cycles);
    $display("tb_rpt: %0d holds found records taken before them in the FIFO", holds_on_records);
    if (visits_folded < 50 || commits_on_entries < 1 || closed_entries < 20 || buffer_full_cycles < 10 ||
        held_drops < 10 || holds_on_records < 10)
      fail("a report buffer hazard was reached too rarely");
  endtask

  // TAKE WAIT
  // A cut on port 0 finds its FIFO full, the entries full of records of the other ports, and those
  // ports streaming on. Every buffer is full, so each record is applied at once by a read and a
  // write of its word. The records of a cut go ahead of the other ports in the take, so the
  // wait from the cut until the busy of its kind drops is bounded by the records that pass the
  // ingest ahead of the port's last one, times the accesses that each takes:
  // - ENTRIES records in the entries, one each in the take and pop stages, and one picked in the
  //   cut cycle, in which the head of the cut port is closed, all of other ports
  // - INGEST_DEPTH records of the port itself
  // Each needs a read and a write, and the one request flop of the ingest sends an access a
  // cycle. On top comes the path of the last record from its read to the busy: the read in the
  // request flop, CTX_RSP_LATENCY, the response and classify stages, the two rate stages, the
  // result, the write in the request flop and the write waiting in sgn_ctx. Without the priority
  // the port gets one pick in NUM_PORTS, which takes about NUM_PORTS times as long.
  localparam int unsigned STREAM_FIRST = 300;  // Alloc-IDs above those that fill the buffers
  localparam int unsigned STREAM_LOCALS = 200;
  localparam int unsigned STREAM_RECORDS = 120;  // per streaming port and cut
  localparam int unsigned ACCESSES_PER_RECORD = 2;
  localparam int unsigned RECORDS_AHEAD = ENTRIES + 3 + INGEST_DEPTH;
  localparam int unsigned RECORD_PATH = 1 + CTX_RSP_LATENCY + 2 + 2 + 1 + 1 + 1;
  localparam int unsigned TAKE_WAIT_BOUND = RECORDS_AHEAD * ACCESSES_PER_RECORD + RECORD_PATH;
  localparam int unsigned SETUP_CYCLES = 2000;

  int unsigned stream_next[NUM_PORTS];
  longint take_waits[2];

  function automatic logic others_idle_held();
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (!hold[p] || hold_first[p] || held_busy[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

  int unsigned fifo_count[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fifo_count
    assign fifo_count[p] = int'(u_dut.u_ingest.u_take.g_fifo[p].u_fifo.count_q);
  end

  // Records that are never dropped and always write their word, on Alloc-IDs outside the buffers
  function automatic record_t stream_record(int unsigned port, int unsigned local_index,
                                            logic report);
    record_t record;
    record.report = report;
    record.alloc_id = port * ALLOCS_PER_PORT + local_index;
    record.frame = $urandom_range((1 << FRAME_W) - 1);
    record.bytes = $urandom_range(1, 20_000);
    record.idle_bytes = (!report && $urandom_range(1) == 1) ? $urandom_range(1, 5000) : 0;
    return record;
  endfunction

  task automatic stream_others(int unsigned count);
    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int n = 0; n < int'(count); n++) begin
        int unsigned local_index;
        local_index = STREAM_FIRST + stream_next[p] % STREAM_LOCALS;
        stream_next[p]++;
        if (n % 2 == 0) script_usage[p].push_back(stream_record(p, local_index, 1'b0));
        else script_report[p].push_back(stream_record(p, local_index, 1'b1));
      end
    end
  endtask

  // Cycles from a cut of port 0 until the busy of its kind drops
  task automatic measure_take_wait(logic commit, output longint wait_cycles);
    int unsigned waited;
    int unsigned popped_before;
    longint cut_cycle;
    string kind;

    // Ports 1 to 7 are held until their FIFOs are full
    for (int p = 1; p < NUM_PORTS; p++) begin
      bench_commit[p] = 1'b0;
      bench_hold[p]   = 1'b1;
    end
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > SETUP_CYCLES) fail("ports 1 to 7 not idle under their holds");
    end while (!others_idle_held());
    stream_others(STREAM_RECORDS);
    waited = 0;
    for (int p = 1; p < NUM_PORTS; p++) begin
      while (fifo_count[p] < INGEST_DEPTH - 1) begin
        @(posedge clk);
        if (++waited > SETUP_CYCLES) fail($sformatf("FIFO of port %0d not filled", p));
      end
    end

    // Released together, their records fill every entry in a burst of reads. The banks stop as the
    // last entry is taken, with its read in the request flop.
    @(negedge clk);
    for (int p = 1; p < NUM_PORTS; p++) bench_hold[p] = 1'b0;
    waited = 0;
    forever begin
      @(posedge clk);
      if (u_dut.u_ingest.alloc_take && u_dut.u_ingest.needs_read &&
          u_dut.u_ingest.entry_count_q == ENTRY_COUNT_W'(ENTRIES - 1)) begin
        ctx_stall = 1'b1;
        break;
      end
      if (++waited > SETUP_CYCLES) fail("entries never filled");
    end
    repeat (2) @(posedge clk);
    if (u_dut.u_ingest.entry_count_q != ENTRY_COUNT_W'(ENTRIES) || !u_dut.u_ingest.u_take.take_valid_q ||
        !u_dut.u_ingest.u_take.pop_valid_q)
      fail("entries and take stages not full at the stall");
    for (int i = 0; i < int'(ENTRIES); i++) begin
      if (u_dut.u_ingest.entry_port[i] == '0) fail("a record of port 0 in the entries");
    end

    // Port 0 takes records of distinct Alloc-IDs until its FIFO is full
    for (int n = 0; n < int'(INGEST_DEPTH); n++) begin
      int unsigned local_index;
      local_index = STREAM_FIRST + stream_next[0] % STREAM_LOCALS;
      stream_next[0]++;
      if (n % 2 == 0) script_usage[0].push_back(stream_record(0, local_index, 1'b0));
      else script_report[0].push_back(stream_record(0, local_index, 1'b1));
    end
    waited = 0;
    while (fifo_count[0] != INGEST_DEPTH || script_usage[0].size() != 0 ||
           script_report[0].size() != 0 || rpt_valid[0] || usg_valid[0]) begin
      @(posedge clk);
      if (++waited > SETUP_CYCLES) fail("FIFO of port 0 not filled");
    end
    repeat (2) @(posedge clk);
    if (u_dut.u_ingest.u_take.take_port_q == '0 || u_dut.u_ingest.u_take.pop_port_q == '0 ||
        u_dut.u_ingest.entry_count_q != ENTRY_COUNT_W'(ENTRIES))
      fail("records of port 0 left the FIFO before the cut");

    // The cut and the banks' restart show in the same cycle
    bench_commit[0] = commit;
    bench_hold[0] = 1'b1;
    ctx_stall = 1'b0;
    popped_before = popped[0];
    do @(posedge clk); while (!hold_first[0]);
    cut_cycle = cycle;
    do @(posedge clk); while (held_busy[0]);
    wait_cycles = cycle - cut_cycle;
    kind = commit ? "commit" : "job";
    if (hold_mark[0] - popped_before != INGEST_DEPTH || popped[0] != hold_mark[0])
      fail($sformatf(
           "cut of port 0 fenced %0d records and let out %0d",
           hold_mark[0] - popped_before,
           popped[0] - popped_before
           ));
    $display("tb_rpt: %s cut of port 0 with %0d records in its FIFO waited %0d cycles, bound %0d",
             kind, INGEST_DEPTH, wait_cycles, TAKE_WAIT_BOUND);
    if (wait_cycles > longint'(TAKE_WAIT_BOUND))
      fail($sformatf("%s cut waited %0d cycles, bound %0d", kind, wait_cycles, TAKE_WAIT_BOUND));
    release_port(0);
  endtask

  task automatic take_wait_test();
    ctx_ready_rate = 100;
    hit_ready_rate = 100;
    offer_rate = 100;
    hold_rate = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      stream_next[p] = 0;
      for (int l = STREAM_FIRST; l < int'(STREAM_FIRST + STREAM_LOCALS); l++) begin
        context_store[p][l].active = 1'b1;
        context_store[p][l].reporting = 1'b1;
        if (context_store[p][l].service == SVC_FIXED) context_store[p][l].service = SVC_BEST_EFFORT;
        request_store[p][l].guard = 1'b0;
        request_store[p][l].request = '0;
        model_request[p][l] = request_store[p][l];
      end
    end

    // Every buffer full
    for (int p = 0; p < NUM_PORTS; p++) fill_buffer(p, HELD_ENTRIES + 8);
    wait_quiet();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_dut.u_held.entry_valid[p] != '1) fail($sformatf("buffer of port %0d not full", p));
    end

    measure_take_wait(1'b0, take_waits[0]);
    measure_take_wait(1'b1, take_waits[1]);
    $display("tb_rpt: worst wait %0d cycles, bound %0d",
             (take_waits[0] > take_waits[1]) ? take_waits[0] : take_waits[1], TAKE_WAIT_BOUND);
    wait_quiet();
    flush_buffers();
    check_results("take wait");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "tb_rpt";
    seed = seed_random();
    ctx_reads = 0;
    ctx_writes = 0;
    held_folds = 0;
    held_drops = 0;
    jobs_run = 0;
    visits_folded = 0;
    commits_run = 0;
    commits_on_entries = 0;
    buffer_full_cycles = 0;
    closed_entries = 0;
    orphan_flushes = 0;
    late_waits = 0;
    start_counts = '{default: 0};
    init_done = 1'b0;
    offer_rate = 0;
    ctx_ready_rate = 100;
    hold_rate = 0;
    hit_ready_rate = 100;
    bench_hold = '0;
    bench_commit = '0;
    ctx_stall = 1'b0;
    holds_on_records = 0;
    bench_writing = '0;
    bench_look_valid = '0;
    drop_line_valid = '0;
    cfg.init_done = 1'b0;
    cfg.sn_restart = '0;
    cfg.ranging_restart = '0;
    cal_bits.valid = 1'b0;
    engine_bits.valid = 1'b0;
    ffs.start_valid = 1'b0;
    ffs.hit_ready = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      popped[p] = 0;
      applied[p] = 0;
      taken_count[p] = 0;
      taken_lag[p] = 0;
      hold_mark[p] = 0;
    end
    provision();

    // Records are offered through reset and initialisation, and none may be taken.
    for (int p = 0; p < NUM_PORTS; p++) begin
      script_report[p].push_back(random_record(p, 1'b1));
      script_usage[p].push_back(random_record(p, 1'b0));
    end
    offer_rate = 100;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (rpt_ready != '0 || usg_ready != '0) fail("ready before initialisation ended");
    end
    @(negedge clk);
    cfg.init_done <= 1'b1;

    if (test == "tb_rpt_scan_start") scan_start_test();
    else if (test == "tb_rpt_take_wait") take_wait_test();
    else if (test == "tb_rpt") ingest_test();
    else fail($sformatf("no test %s", test));
    $display("TEST PASSED: %s", test);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
