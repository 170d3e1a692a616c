// Lookup of the report buffer by the word banks, one lookup per bank and cycle.
interface sgn_held_if;
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;

  // An op in the first bank stage names its Alloc-ID. The entry comes back in the next cycle with
  // the sums of its records, and an op that writes the word takes the entry out of the buffer at
  // the lookup.
  logic       [NUM_PORTS-1:0]              look_valid;
  logic       [NUM_PORTS-1:0][LOCAL_W-1:0] look_local;
  logic       [NUM_PORTS-1:0]              look_read;
  logic       [NUM_PORTS-1:0]              look_write;
  logic       [NUM_PORTS-1:0]              hit;
  held_t      [NUM_PORTS-1:0]              records;
  held_sums_t [NUM_PORTS-1:0]              sums;

  // A read that found an entry reports in the next stage which of its records were dropped.
  logic       [NUM_PORTS-1:0]              fold_report_dropped;
  logic       [NUM_PORTS-1:0]              fold_usage_dropped;

  // A commit or job write of the bank was offered or in its first stage in the cycle before, so
  // the entries it will take out may still be in the buffer.
  logic       [NUM_PORTS-1:0]              writing;

  modport buffer(
      input look_valid, look_local, look_read, look_write, fold_report_dropped, fold_usage_dropped,
      input writing,
      output hit, records, sums
  );
  modport bank(
      output look_valid, look_local, look_read, look_write, fold_report_dropped, fold_usage_dropped,
      output writing,
      input hit, records, sums
  );
  modport monitor(
      input look_valid, look_local, look_read, look_write, fold_report_dropped, fold_usage_dropped,
      input writing,
      input hit, records, sums
  );
endinterface
