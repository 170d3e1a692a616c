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

  // RECORDS
  typedef struct packed {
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

  // OUTCOMES
  typedef enum logic [2:0] {
    ACT_MALFORMED = 3'd0,  // another port's Alloc-ID
    ACT_DROPPED = 3'd1,  // inactive, fixed or non-reporting report, or framed before activation
    ACT_COUNT_ONLY = 3'd2,  // usage of an inactive Alloc-ID, statistics only
    ACT_REPORT = 3'd3,  // accepted report
    ACT_USAGE = 3'd4  // accepted usage record
  } action_e;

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
