// Helpers shared by the unit testbenches.
package sgn_unit_pkg;
  import sgn_pkg::*;

  // The failure line names the test from +TEST, as the regression passes it, so the testbenches
  // need not hand their names in.
  function automatic void fail(string reason);
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "unit";
    $display("TEST FAILED: %s: %s", test, reason);
    $fatal(1);
  endfunction

  // Seeds the random generator of the calling thread from +SEED, 1 when absent.
  function automatic int unsigned seed_random();
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    return seed;
  endfunction

  // PORT SETTINGS
  // Settings arrive as plain ints whose upper bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic port_cfg_t make_cfg(int unsigned capacity, int unsigned min_grant, int unsigned granule_log,
                                         int unsigned report_bytes, int unsigned overhead0, int unsigned overhead1,
                                         int unsigned overhead2, int unsigned overhead3);
    port_cfg_t value;
    value = '0;
    value.enable = 1'b1;
    value.capacity = BYTES_W'(capacity);
    value.min_grant = BYTES_W'(min_grant);
    value.granule_log = GRANULE_LOG_W'(granule_log);
    value.report_bytes = REPORT_BYTES_W'(report_bytes);
    value.overhead[0] = OVERHEAD_W'(overhead0);
    value.overhead[1] = OVERHEAD_W'(overhead1);
    value.overhead[2] = OVERHEAD_W'(overhead2);
    value.overhead[3] = OVERHEAD_W'(overhead3);
    value.cutoff = CYCLE_W'($urandom);
    value.deadline = CYCLE_W'($urandom);
    value.gtd_budget = BYTES_W'($urandom);
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
