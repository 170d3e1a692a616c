// Sizes, records, register map and common functions of Seginus-DBA.
package sgn_pkg;

  // Every unit imports the whole package and uses a part of it.
  /* verilator lint_off UNUSEDPARAM */

  // SIZES
  // The formal build shrinks the block to 2 ports, 8 Alloc-IDs and an 8-slot wheel. It keeps every
  // ONU-ID, because the ONU tables are indexed by the whole 10-bit ONU-ID.
`ifdef SGN_SMALL
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned ALLOCS_PER_PORT = 4;
  localparam int unsigned WHEEL_SLOTS = 8;
  localparam int unsigned MAX_RECORDS = 4;
  localparam int unsigned NUM_ONUS = 1024;
  localparam int unsigned SHADOW_DEPTH = 4;
  localparam int unsigned INSERT_QUEUE_DEPTH = 16;
  localparam int unsigned STAT_QUEUE_DEPTH = 16;
  localparam int unsigned INGEST_DEPTH = 4;

  // LAYOUT SIZES
  // A unit past 40,000 cells at full size is laid out alone at one of these sets (syn/config.mk),
  // so that it routes in about an hour. A set cuts the copies of the logic that sets the cell count
  // and keeps every field width, stage and register boundary, so each path keeps its cells but for
  // the select trees over the copies removed, which lose a level per halving. Note that a RAM cut
  // to 4,096 bits or fewer is built as flops.
`elsif SGN_LAYOUT_RPT
  // Two ports of 128 Alloc-IDs. The bitmaps keep their 64-bit words, and their find-first-set its
  // word and summary stages, with two words behind the summary instead of eight.
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned ALLOCS_PER_PORT = 128;
  localparam int unsigned WHEEL_SLOTS = 1024;
  localparam int unsigned MAX_RECORDS = 512;
  localparam int unsigned NUM_ONUS = 1024;
  localparam int unsigned SHADOW_DEPTH = 16;
  localparam int unsigned INSERT_QUEUE_DEPTH = 1024;
  localparam int unsigned STAT_QUEUE_DEPTH = 512;
  localparam int unsigned INGEST_DEPTH = 16;
`elsif SGN_LAYOUT_SUR
  // Two lanes and two ceiling candidates (below), four Alloc-IDs, all held in the visit-record
  // flops, and 64 ONUs. Every lane keeps its multiply, ceiling, rounding and minimum-grant stages,
  // and the lane sums keep their three adder stages.
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned ALLOCS_PER_PORT = 4;
  localparam int unsigned WHEEL_SLOTS = 1024;
  localparam int unsigned MAX_RECORDS = 512;
  localparam int unsigned NUM_ONUS = 64;
  localparam int unsigned SHADOW_DEPTH = 16;
  localparam int unsigned INSERT_QUEUE_DEPTH = 1024;
  localparam int unsigned STAT_QUEUE_DEPTH = 512;
  localparam int unsigned INGEST_DEPTH = 16;
`elsif SGN_LAYOUT_GRANT
  // One port, so one grant stream and two list buffers. The ledger of a job is unchanged, because
  // fewer Alloc-IDs or ONUs would turn its tables into flops.
  localparam int unsigned NUM_PORTS = 1;
  localparam int unsigned ALLOCS_PER_PORT = 512;
  localparam int unsigned WHEEL_SLOTS = 1024;
  localparam int unsigned MAX_RECORDS = 512;
  localparam int unsigned NUM_ONUS = 1024;
  localparam int unsigned SHADOW_DEPTH = 16;
  localparam int unsigned INSERT_QUEUE_DEPTH = 1024;
  localparam int unsigned STAT_QUEUE_DEPTH = 512;
  localparam int unsigned INGEST_DEPTH = 16;
`elsif SGN_LAYOUT_CTX
  // One of the eight banks, with its full pipeline, forwarding and client arbiter. The bank has
  // 64 Alloc-IDs and so 64 held grants, because at 512 Alloc-IDs its 128 held grants brought the
  // unit to 46,807 cells. The held-grant match keeps its compare and adder and loses one level of
  // its OR tree.
  localparam int unsigned NUM_PORTS = 1;
  localparam int unsigned ALLOCS_PER_PORT = 64;
  localparam int unsigned WHEEL_SLOTS = 1024;
  localparam int unsigned MAX_RECORDS = 512;
  localparam int unsigned NUM_ONUS = 1024;
  localparam int unsigned SHADOW_DEPTH = 16;
  localparam int unsigned INSERT_QUEUE_DEPTH = 1024;
  localparam int unsigned STAT_QUEUE_DEPTH = 512;
  localparam int unsigned INGEST_DEPTH = 16;
`elsif SGN_LAYOUT_CAL
  // Two of the eight wheels, each with its node and slot-word banks. The insert queue, placement,
  // walk and commit logic serve every port and are unchanged, which keeps the unit near 70,000
  // cells.
  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned ALLOCS_PER_PORT = 512;
  localparam int unsigned WHEEL_SLOTS = 1024;
  localparam int unsigned MAX_RECORDS = 512;
  localparam int unsigned NUM_ONUS = 1024;
  localparam int unsigned SHADOW_DEPTH = 16;
  localparam int unsigned INSERT_QUEUE_DEPTH = 1024;
  localparam int unsigned STAT_QUEUE_DEPTH = 512;
  localparam int unsigned INGEST_DEPTH = 16;
`else
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned ALLOCS_PER_PORT = 512;
  localparam int unsigned WHEEL_SLOTS = 1024;
  localparam int unsigned MAX_RECORDS = 512;
  localparam int unsigned NUM_ONUS = 1024;
  localparam int unsigned SHADOW_DEPTH = 16;
  localparam int unsigned INSERT_QUEUE_DEPTH = 1024;
  localparam int unsigned STAT_QUEUE_DEPTH = 512;
  localparam int unsigned INGEST_DEPTH = 16;
`endif

  // Contenders read per cycle by the water-fill, and ceiling bits settled per sweep
`ifdef SGN_LAYOUT_SUR
  localparam int unsigned SURPLUS_LANES = 2;
  localparam int unsigned SURPLUS_STEP_BITS = 1;
`else
  localparam int unsigned SURPLUS_LANES = 8;
  localparam int unsigned SURPLUS_STEP_BITS = 3;
`endif

  localparam int unsigned NUM_ALLOCS = NUM_PORTS * ALLOCS_PER_PORT;
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned LOCAL_W = $clog2(ALLOCS_PER_PORT);
  localparam int unsigned ALLOC_W = 12;  // Alloc-ID as seen at the ports, {port, local}
  localparam int unsigned SLOT_W = $clog2(WHEEL_SLOTS);
  localparam int unsigned RECORD_IDX_W = $clog2(MAX_RECORDS);
  localparam int unsigned RECORD_CNT_W = RECORD_IDX_W + 1;
  localparam int unsigned ONU_W = 10;
  localparam int unsigned ONU_IDX_W = $clog2(NUM_ONUS);
  localparam int unsigned SHADOW_CNT_W = $clog2(SHADOW_DEPTH) + 1;

  localparam int unsigned BYTES_W = 18;  // frame capacity up to 155,520 bytes
  localparam int unsigned REPORT_W = 24;  // queue report, saturating
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned SI_W = 11;  // SImax and SImin, 1 to 1,024 frames
  localparam int unsigned RANGE_W = 3;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned PROFILE_W = 2;
  localparam int unsigned NUM_PROFILES = 4;
  localparam int unsigned OVERHEAD_W = 12;
  localparam int unsigned REPORT_BYTES_W = 4;
  localparam int unsigned GRANULE_LOG_W = 3;
  localparam int unsigned MAX_GRANULE_LOG = 4;  // granule of 16 bytes
  localparam int unsigned CYCLE_W = 16;  // cutoff and deadline offsets
  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned MISS_W = 16;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned LOOP_DELAY_W = 4;

  localparam int unsigned MAX_CAPACITY = 155_520;
  localparam int unsigned JOB_BUDGET = 3_750;  // cycles from cutoff to seal
  localparam int unsigned CATCHUP_W = SLOT_W + 1;  // slots walked at one tick, 1 to WHEEL_SLOTS

  // SERVICE TYPES
  typedef enum logic [1:0] {
    SVC_FIXED = 2'd0,
    SVC_ASSURED = 2'd1,
    SVC_NON_ASSURED = 2'd2,
    SVC_BEST_EFFORT = 2'd3
  } service_e;

  // CONTEXT WORD
  typedef struct packed {
    logic active;
    service_e service;
    logic reporting;
    logic predictive;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic [BYTES_W-1:0] ab_min;
    logic [BYTES_W-1:0] ab_sur;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] si_min;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
    logic [WEIGHT_W-1:0] weight;
    logic [BYTES_W-1:0] pred_cap;
    logic [LOCAL_W-1:0] companion;
  } context_t;

  // REQUEST WORD
  typedef struct packed {
    logic [REPORT_W-1:0] request;  // bytes still asked for
    logic [FRAME_W-1:0] activation_frame;
    logic guard;  // activation frame check armed until the first accepted usage record
    logic eligible;
    logic queue_empty;  // inferred for non-reporting Alloc-IDs
    logic [BYTES_W-1:0] rate;  // prediction, bytes per frame
    logic [FRAME_W-1:0] last_report_frame;
  } request_t;

  localparam int unsigned CONTEXT_W = $bits(context_t);
  localparam int unsigned REQUEST_W = $bits(request_t);

  // ALLOC-ID WORD
  // Outstanding bytes are kept modulo 2^32 and read as a signed value. A delta is flushed to the
  // statistics before it can wrap, so DELTA_W only bounds the flush rate.
  localparam int unsigned OUTSTANDING_W = 32;
  localparam int unsigned DELTA_W = 24;

  typedef struct packed {
    logic [DELTA_W-1:0] granted;
    logic [DELTA_W-1:0] used;
    logic [DELTA_W-1:0] idle;
  } delta_t;

  typedef struct packed {
    delta_t delta;  // statistics bytes since the last flush
    logic [OUTSTANDING_W-1:0] outstanding;  // granted and not yet returned by usage records
    context_t context_word;
    request_t request_word;
  } alloc_word_t;

  localparam int unsigned ALLOC_WORD_W = $bits(alloc_word_t);

  // Bytes that one access adds to the word
  typedef struct packed {
    logic [BYTES_W-1:0] granted;
    logic [BYTES_W-1:0] used;
    logic [BYTES_W-1:0] idle;
  } tally_t;

  // CONTEXT ACCESS
  typedef enum logic [2:0] {
    CTX_READ = 3'd0,  // read, old word returned
    CTX_WRITE = 3'd1,  // whole-word write with the tally added, no read, nothing returned
    CTX_ACTIVATE = 3'd2,  // whole-word write, old word returned, statistics cleared in flush order
    CTX_MERGE = 3'd3,  // bits set in the mask written, tally added, old word returned
    CTX_SUB_REQUEST = 3'd4,  // request minus operand floored at zero, tally added, new word returned
    CTX_READ_STAT = 3'd5,  // read, old word returned, statistics plus deltas answered in flush order
    CTX_NODE_BYTES = 3'd6  // node bytes in the granted delta of the write data added, nothing returned
  } ctx_op_e;

  localparam int unsigned CTX_RSP_LATENCY = 4;  // cycles from accepted request to response

  // Tally applied to a word, with the outstanding bytes following granted - used - idle
  function automatic alloc_word_t add_tally(input alloc_word_t word, input tally_t tally);
    alloc_word_t result;
    result = word;
    result.outstanding = word.outstanding + OUTSTANDING_W'(tally.granted) -
        OUTSTANDING_W'(tally.used) - OUTSTANDING_W'(tally.idle);
    result.delta.granted = word.delta.granted + DELTA_W'(tally.granted);
    result.delta.used = word.delta.used + DELTA_W'(tally.used);
    result.delta.idle = word.delta.idle + DELTA_W'(tally.idle);
    return result;
  endfunction

  // A write that leaves any delta in the upper half of its range flushes all three.
  function automatic logic flush_due(input delta_t delta);
    return delta.granted[DELTA_W-1] || delta.used[DELTA_W-1] || delta.idle[DELTA_W-1];
  endfunction

  // FIXED SERVICE FROM THE SIMAX NODE
  // What the fixed pass needs of a fixed-like Alloc-ID beyond the node's own SImax, offset, range
  // and service. A predictive Alloc-ID is noted for the colorless pass with fields of its request
  // word, and a reporting fixed Alloc-ID can keep a request from before a modify that the pass
  // must lower, so both are always served from the word.
  //
  // The node also owns the bytes that the fixed pass granted from it and that have not yet moved
  // into the word. A node at or above NODE_BYTES_FULL is read from the word instead, which moves
  // the bytes there, so with a grant below 2^18 the field never wraps.
  localparam int unsigned NODE_BYTES_W = 20;
  localparam logic [NODE_BYTES_W-1:0] NODE_BYTES_FULL = NODE_BYTES_W'(3 << 18);

  typedef struct packed {
    logic served;
    logic reporting;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic [BYTES_W-1:0] ab_min;
    logic [NODE_BYTES_W-1:0] granted;  // granted bytes owned by the node
    logic keep_granted;  // an insert that leaves the node's own bytes in place
  } node_service_t;

  // Both take the whole context and use some of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fixed_like_of(input context_t context_word);
    return (context_word.service == SVC_FIXED) || !context_word.reporting;
  endfunction

  function automatic node_service_t node_service_of(input context_t context_word);
    node_service_t result;
    result.served = context_word.active && !context_word.reporting && !context_word.predictive;
    result.reporting = context_word.reporting;
    result.onu_id = context_word.onu_id;
    result.profile = context_word.profile;
    result.ab_min = context_word.ab_min;
    result.granted = '0;
    result.keep_granted = 1'b0;
    return result;
  endfunction

  // The two top bits decide, so no adder sits in front of the choice.
  function automatic logic node_bytes_full(input logic [NODE_BYTES_W-1:0] granted);
    return &granted[NODE_BYTES_W-1-:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned NODE_RSP_LATENCY = 2;  // cycles from lookup to answer

  // DEMAND PASS HAND-OVER
  // One entry per Alloc-ID visited by the demand pass, in visit order, for surplus and write-back.
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    service_e service;
    logic reporting;
    logic contender;  // eligible in its own tier with demand at or above the minimum grant
    logic [BYTES_W-1:0] demand;  // round_down(min(ab_sur, left)), 0 unless contender
    logic [WEIGHT_W-1:0] weight;
    logic [ONU_W-1:0] onu_id;
    logic [PROFILE_W-1:0] profile;
    logic [SI_W-1:0] si_min;
    logic [BYTES_W-1:0] granted;  // guaranteed bytes granted by the demand pass
    alloc_word_t word;  // as read, with the request field already lowered to left
  } visit_t;

  // One entry per predictive reporting Alloc-ID noted by the demand pass, in visit order.
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic [LOCAL_W-1:0] companion;
    logic [ONU_W-1:0]   onu_id;
    logic [BYTES_W-1:0] pred_cap;
    logic [FRAME_W-1:0] last_report_frame;
  } note_t;

  // BITMAPS
  typedef enum logic [2:0] {
    MAP_DUE_CARRY   = 3'd0,  // events at or past their deadline, any type
    MAP_DUE_FIXED   = 3'd1,  // fixed-like events that can still wait
    MAP_DUE_OTHER   = 3'd2,  // reporting events that can still wait
    MAP_NONZERO_NA  = 3'd3,
    MAP_NONZERO_BE  = 3'd4,
    MAP_ELIGIBLE_NA = 3'd5,
    MAP_ELIGIBLE_BE = 3'd6
  } map_e;

  localparam int unsigned NUM_MAPS = 7;
  typedef logic [NUM_MAPS-1:0] map_mask_t;

  // CALENDAR
  typedef enum logic [1:0] {
    INSERT_SERVED = 2'd0,  // SImax event after a grant, placed in the flexible window
    INSERT_CARRY  = 2'd1,  // SImax event not served, moved to the next frame
    INSERT_SI_MIN = 2'd2   // SImin eligibility event
  } insert_kind_e;

  typedef enum logic [1:0] {
    COMMIT_ACTIVATE = 2'd0,
    COMMIT_MODIFY = 2'd1,
    COMMIT_DEACTIVATE = 2'd2
  } commit_op_e;

  // GRANT RECORDS
  typedef enum logic [1:0] {
    REC_DATA = 2'd0,
    REC_SN_WINDOW = 2'd1,
    REC_RANGING_WINDOW = 2'd2,
    REC_EMPTY = 2'd3
  } record_kind_e;

  typedef struct packed {
    logic spare;
    record_kind_e kind;
    logic [ALLOC_W-1:0] alloc_id;
    logic [ONU_W-1:0] onu_id;
    logic [BYTES_W-1:0] start;
    logic [BYTES_W-1:0] size;
    logic [PROFILE_W-1:0] profile;
    logic report;
  } grant_record_t;

  localparam int unsigned GRANT_TDATA_W = $bits(grant_record_t);
  localparam int unsigned GRANT_TUSER_W = FRAME_W + 1;  // {late, frame}

  // STATISTICS
  typedef enum logic [1:0] {
    STAT_FLUSH = 2'd0,  // deltas of an Alloc-ID word added to the counters
    STAT_MISS = 2'd1,  // one SImax miss
    STAT_ZERO = 2'd2,  // activation clears the counters
    STAT_READ = 2'd3  // indirect read, counters plus the deltas it carries, answered in queue order
  } stat_kind_e;

  typedef struct packed {
    logic [COUNTER_W-1:0] granted;
    logic [COUNTER_W-1:0] used;
    logic [COUNTER_W-1:0] idle;
    logic [MISS_W-1:0] misses;
  } stat_word_t;

  localparam int unsigned STAT_W = $bits(stat_word_t);

  // ERROR CAUSES
  // Each cause has a status bit, an enable bit and a counter per port.
  typedef enum logic [3:0] {
    ERR_TICK = 4'd0,  // tick number does not follow the last one
    ERR_OVERRUN = 4'd1,  // previous job still running at the tick
    ERR_LATE = 4'd2,  // list sealed after its deadline
    ERR_SPACING = 4'd3,  // cutoff closer than one job budget to the previous cutoff
    ERR_SKIP = 4'd4,  // job skipped
    ERR_COMMIT = 4'd5,  // staging command rejected
    ERR_MISS = 4'd6,  // SImax miss
    ERR_MALFORMED = 4'd7,  // report or usage record for another port or out of range
    ERR_DROPPED = 4'd8,  // report or usage record dropped
    ERR_WINDOW = 4'd9,  // quiet window deferred past its period
    ERR_QUEUE = 4'd10,  // calendar insert waited on a full insert queue
    ERR_BUDGET = 4'd11  // placement booked a slot above GTD_BUDGET
  } err_cause_e;

  localparam int unsigned NUM_ERRS = 12;
  typedef logic [NUM_ERRS-1:0] err_vec_t;

  // CONFIGURATION
  typedef struct packed {
    logic enable;
    logic [BYTES_W-1:0] capacity;
    logic [GRANULE_LOG_W-1:0] granule_log;
    logic [CYCLE_W-1:0] cutoff;
    logic [CYCLE_W-1:0] deadline;
    logic [BYTES_W-1:0] min_grant;
    logic [REPORT_BYTES_W-1:0] report_bytes;
    logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;
    logic [BYTES_W-1:0] gtd_budget;
    logic [LOOP_DELAY_W-1:0] loop_delay;
    logic [BYTES_W-1:0] sn_window_size;
    logic [FRAME_W-1:0] sn_window_period;
    logic [BYTES_W-1:0] ranging_window_size;
    logic [FRAME_W-1:0] ranging_window_period;
  } port_cfg_t;

  // REGISTER MAP
  // Byte addresses on the AXI4-Lite port. Per-port registers repeat every PORT_STRIDE bytes.
  localparam int unsigned AXI_ADDR_W = 16;
  localparam int unsigned AXI_DATA_W = 32;

  localparam logic [AXI_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [AXI_ADDR_W-1:0] REG_STATUS = 16'h0004;
  localparam logic [AXI_ADDR_W-1:0] REG_PORT_ENABLE = 16'h0008;
  localparam logic [AXI_ADDR_W-1:0] REG_IRQ_STATUS = 16'h000C;
  localparam logic [AXI_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0010;

  localparam logic [AXI_ADDR_W-1:0] REG_STAGE_WORD0 = 16'h0100;
  localparam int unsigned STAGE_WORDS = 5;
  localparam logic [AXI_ADDR_W-1:0] REG_STAGE_CMD = 16'h0120;

  localparam logic [AXI_ADDR_W-1:0] REG_IND_CMD = 16'h0140;
  localparam logic [AXI_ADDR_W-1:0] REG_IND_DATA0 = 16'h0150;
  localparam int unsigned IND_WORDS = 5;

  localparam logic [AXI_ADDR_W-1:0] REG_PORT_BASE = 16'h1000;
  localparam int unsigned PORT_STRIDE = 256;

  localparam logic [7:0] PREG_CAPACITY = 8'h00;
  localparam logic [7:0] PREG_GRANULE = 8'h04;
  localparam logic [7:0] PREG_CUTOFF = 8'h08;
  localparam logic [7:0] PREG_DEADLINE = 8'h0C;
  localparam logic [7:0] PREG_MIN_GRANT = 8'h10;
  localparam logic [7:0] PREG_REPORT_BYTES = 8'h14;
  localparam logic [7:0] PREG_OVERHEAD0 = 8'h18;  // four profiles, 4 bytes apart
  localparam logic [7:0] PREG_GTD_BUDGET = 8'h28;
  localparam logic [7:0] PREG_LOOP_DELAY = 8'h2C;
  localparam logic [7:0] PREG_SN_WINDOW = 8'h30;  // size
  localparam logic [7:0] PREG_SN_PERIOD = 8'h34;
  localparam logic [7:0] PREG_RANGING_WINDOW = 8'h38;
  localparam logic [7:0] PREG_RANGING_PERIOD = 8'h3C;
  localparam logic [7:0] PREG_FRAME = 8'h40;  // list frame of the last tick taken, ticked flag
  localparam logic [7:0] PREG_STAGE = 8'h44;  // shadow FIFO level and last staged target
  localparam logic [7:0] PREG_JOB_CYCLES = 8'h48;  // last job, cutoff to seal
  localparam logic [7:0] PREG_ERR_STATUS = 8'h50;
  localparam logic [7:0] PREG_ERR_ENABLE = 8'h54;
  localparam logic [7:0] PREG_ERR_COUNT0 = 8'h60;  // one counter per cause, 4 bytes apart

  localparam logic [31:0] BLOCK_ID = 32'h5347_0100;

  // Reset values
  localparam logic [BYTES_W-1:0] RESET_CAPACITY = BYTES_W'(MAX_CAPACITY);
  localparam logic [CYCLE_W-1:0] RESET_CUTOFF = CYCLE_W'(12_000);
  localparam logic [CYCLE_W-1:0] RESET_DEADLINE = CYCLE_W'(20_000);
  localparam logic [BYTES_W-1:0] RESET_MIN_GRANT = BYTES_W'(16);
  localparam logic [REPORT_BYTES_W-1:0] RESET_REPORT_BYTES = REPORT_BYTES_W'(4);
  localparam logic [BYTES_W-1:0] RESET_GTD_BUDGET = BYTES_W'(139_968);

  // Staging command fields
  localparam int unsigned STAGE_CMD_ALLOC_LSB = 0;
  localparam int unsigned STAGE_CMD_OP_LSB = 12;
  localparam int unsigned STAGE_CMD_TARGET_LSB = 16;

  // Indirect read spaces
  typedef enum logic [1:0] {
    IND_CONTEXT = 2'd0,
    IND_REQUEST = 2'd1,
    IND_STATISTICS = 2'd2
  } ind_space_e;

  // HELPERS
  // Frames compare modulo 2^16: a is at or before b when b - a is below half the range.
  function automatic logic frame_at_or_before(input logic [FRAME_W-1:0] a,
                                              input logic [FRAME_W-1:0] b);
    logic [FRAME_W-1:0] diff;
    diff = b - a;
    return !diff[FRAME_W-1];
  endfunction

  function automatic logic [BYTES_W-1:0] round_up_granule(
      input logic [BYTES_W-1:0] bytes, input logic [GRANULE_LOG_W-1:0] granule_log);
    logic [BYTES_W:0] mask;
    logic [BYTES_W:0] sum;
    mask = (BYTES_W + 1)'((1 << granule_log) - 1);
    sum  = {1'b0, bytes} + mask;

    // Saturate rather than wrap to a small size, so an oversized request is refused
    if (sum[BYTES_W]) return ~BYTES_W'(mask);
    return BYTES_W'(sum & ~mask);
  endfunction

  function automatic logic [BYTES_W-1:0] round_down_granule(
      input logic [BYTES_W-1:0] bytes, input logic [GRANULE_LOG_W-1:0] granule_log);
    logic [BYTES_W-1:0] mask;
    mask = BYTES_W'((1 << granule_log) - 1);
    return bytes & ~mask;
  endfunction

  function automatic logic [ALLOC_W-1:0] alloc_id_of(input logic [PORT_W-1:0] port,
                                                     input logic [LOCAL_W-1:0] local_index);
    return ALLOC_W'({port, local_index});
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
