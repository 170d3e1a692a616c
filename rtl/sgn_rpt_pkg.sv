// Records, entries and constants of report and usage ingest.
package sgn_rpt_pkg;
  import sgn_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // SIZES
  localparam int unsigned INGEST_COUNT_W = $clog2(INGEST_DEPTH + 1);
  localparam int unsigned ENTRIES = 8;  // records past their FIFO and not yet applied
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned RECIP_W = 17;  // RECIP[1] = 2^16
  localparam int unsigned NUM_DELAYS = 16;

  // REPORT BUFFER
  localparam int unsigned HELD_ENTRIES = (ALLOCS_PER_PORT < 32) ? ALLOCS_PER_PORT : 32;  // per port
  localparam int unsigned HELD_W = $clog2(HELD_ENTRIES);
  localparam int unsigned RECENT_WRITES = 5;  // ingest writes that may still meet a new record
  localparam int unsigned DROP_COUNT_W = 3;  // drops of held records found in one cycle, up to 4

  // RECORDS
  typedef struct packed {
    logic flush;  // no record: write the word with its held records applied
    logic report;  // 1 report, 0 usage record
    logic foreign;  // the port field names another port
    logic [LOCAL_W-1:0] local_index;
    logic [REPORT_W-1:0] bytes;  // queue bytes of a report, used bytes of a usage record
    logic [BYTES_W-1:0] idle_bytes;
    logic [FRAME_W-1:0] frame;
  } ingest_record_t;

  // Context fields that a record is judged by
  typedef struct packed {
    logic active;
    service_e service;
    logic reporting;
    logic [BYTES_W-1:0] pred_cap;
  } judge_t;

  // Records of one Alloc-ID held in the report buffer
  typedef struct packed {
    logic has_report;
    logic report_last;  // the report was taken after the usage record
    logic [REPORT_W-1:0] report_bytes;
    logic [FRAME_W-1:0] report_frame;
    logic has_usage;
    logic [BYTES_W-1:0] used;
    logic [BYTES_W-1:0] idle;
    logic [FRAME_W-1:0] usage_frame;
    logic [BYTES_W-1:0] rate_step;  // the new rate when idle, else the granule it grows by
  } held_t;

  // Report buffer seen from the put stage of ingest, for one Alloc-ID
  typedef struct packed {
    logic hit;
    logic closed;
    logic report_held;
    logic usage_held;
    logic free;  // at least one entry of the port is free
    logic free_two;  // at least two are
  } held_answer_t;

  // Sums of the held records, formed by the buffer behind its answer flop
  typedef struct packed {
    logic [BYTES_W:0] usage;  // used plus idle bytes
    logic [REPORT_W:0] report_usage;  // report bytes plus the usage sum
  } held_sums_t;

  // OUTCOMES
  typedef enum logic [2:0] {
    ACT_MALFORMED = 3'd0,  // another port's Alloc-ID
    ACT_DROPPED = 3'd1,  // inactive, fixed or non-reporting report, or framed before activation
    ACT_COUNT_ONLY = 3'd2,  // usage of an inactive Alloc-ID, statistics only
    ACT_REPORT = 3'd3,  // accepted report
    ACT_USAGE = 3'd4,  // accepted usage record
    ACT_FLUSH = 3'd5  // held records written, nothing else
  } action_e;

  // HELD RECORDS APPLIED
  // A record framed before the activation frame is early while the guard is set.
  function automatic logic early_record(input logic guard,
                                        input logic [FRAME_W-1:0] activation_frame,
                                        input logic [FRAME_W-1:0] frame);
    return guard && frame_at_or_before(frame, activation_frame) && (frame != activation_frame);
  endfunction

  function automatic logic [REPORT_W-1:0] reported_request(
      input logic [REPORT_W-1:0] bytes, input logic [OUTSTANDING_W-1:0] outstanding);
    logic [REPORT_W:0] difference;
    difference = {1'b0, bytes} - {1'b0, outstanding[REPORT_W-1:0]};
    if (outstanding[OUTSTANDING_W-1]) return bytes;
    if ((outstanding[OUTSTANDING_W-2:REPORT_W] != '0) || difference[REPORT_W]) return '0;
    return difference[REPORT_W-1:0];
  endfunction

  // The held records in the order taken, each judged by the word the one before it left. The
  // report that follows a usage record is sized against the outstanding bytes that the usage
  // record left, computed beside them rather than after them. The sums of the records come from
  // the buffer, so every path from the records to the word holds one adder.
  function automatic alloc_word_t held_apply(input alloc_word_t word, input held_t held,
                                             input held_sums_t sums, output logic report_dropped,
                                             output logic usage_dropped);
    alloc_word_t result;
    logic active;
    logic usage_early;
    logic usage_accepted;
    logic usage_counted;
    logic guard_after;
    logic context_drop;
    logic report_drop;
    logic report_accepted;
    logic [OUTSTANDING_W-1:0] outstanding_after;
    logic [OUTSTANDING_W-1:0] after_difference;
    logic [REPORT_W-1:0] first_request;
    logic [REPORT_W-1:0] last_request;
    logic [BYTES_W+1:0] rate_base;
    logic [BYTES_W+1:0] headroom;
    logic [BYTES_W-1:0] candidate;
    logic capped;

    active = word.context_word.active;
    usage_early =
        early_record(word.request_word.guard, word.request_word.activation_frame, held.usage_frame);
    usage_accepted = held.has_usage && active && !usage_early;
    usage_counted = held.has_usage && (!active || !usage_early);
    guard_after = word.request_word.guard && !usage_accepted;

    // Usage record
    outstanding_after = word.outstanding - OUTSTANDING_W'(sums.usage);
    result = word;
    if (usage_counted) begin
      result.outstanding = outstanding_after;
      result.delta.used  = word.delta.used + DELTA_W'(held.used);
      result.delta.idle  = word.delta.idle + DELTA_W'(held.idle);
    end
    result.request_word.guard = guard_after;

    // The grown rate meets the cap when the rate step passes the headroom that the word's own
    // part leaves below it, so the step goes through one comparator and not an adder as well.
    rate_base = (BYTES_W + 2)'(word.request_word.rate) +
        (BYTES_W + 2)'(word.request_word.rate >> 1);
    headroom = (BYTES_W + 2)'(word.context_word.pred_cap) - rate_base;
    if (held.idle != '0) begin
      candidate = held.rate_step;
      capped = held.rate_step > word.context_word.pred_cap;
    end else begin
      candidate = rate_base[BYTES_W-1:0] + held.rate_step;
      capped = headroom[BYTES_W+1] || (held.rate_step > headroom[BYTES_W-1:0]);
    end
    if (usage_accepted && (sums.usage != '0)) begin
      result.request_word.rate = capped ? word.context_word.pred_cap : candidate;
      if (!word.context_word.reporting && (word.context_word.service != SVC_FIXED)) begin
        result.request_word.queue_empty = held.idle != '0;
        result.request_word.request = (held.idle != '0) ? '0 : '1;
      end
    end

    // Report
    context_drop = !active || (word.context_word.service == SVC_FIXED) ||
        !word.context_word.reporting;
    first_request = reported_request(held.report_bytes, word.outstanding);
    after_difference = OUTSTANDING_W'(sums.report_usage) - word.outstanding;
    if (!usage_counted) last_request = first_request;
    else if (outstanding_after[OUTSTANDING_W-1]) last_request = held.report_bytes;
    else if (after_difference[OUTSTANDING_W-1]) last_request = '0;
    else last_request = after_difference[REPORT_W-1:0];

    if (held.report_last) begin
      report_drop = context_drop ||
          early_record(guard_after, word.request_word.activation_frame, held.report_frame);
    end else begin
      report_drop = context_drop || early_record(
          word.request_word.guard, word.request_word.activation_frame, held.report_frame);
    end
    report_accepted = held.has_report && !report_drop;
    if (report_accepted) begin
      result.request_word.request = held.report_last ? last_request : first_request;
      result.request_word.last_report_frame = held.report_frame;
    end

    report_dropped = held.has_report && report_drop;
    usage_dropped  = held.has_usage && active && usage_early;
    return result;
  endfunction

  // RATE RECIPROCALS
  // RECIP[e] = ceil(2^16 / e) for a loop delay e of 1 to 15, and entry 0 repeats entry 1.
  typedef logic [NUM_DELAYS-1:0][RECIP_W-1:0] recip_table_t;

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int delay = 0; delay < int'(NUM_DELAYS); delay++) begin
      int divisor;
      divisor = (delay == 0) ? 1 : delay;
      table_value[delay] = RECIP_W'((65536 + divisor - 1) / divisor);
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  /* verilator lint_on UNUSEDPARAM */

endpackage
