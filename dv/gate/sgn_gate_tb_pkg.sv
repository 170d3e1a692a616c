// verilator lint_off WIDTHEXPAND
// Testbench arithmetic mixes packed fields with int counters, and the zero extension is intended.
// verilator lint_off VARHIDDEN
// Constructors name their arguments after the members they set.
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// Records and specs carry fields that only some tests read.
// verilator lint_off UNDRIVEN
// Test knobs are set from outside the class that declares them.
package sgn_gate_tb_pkg;
  import sgn_pkg::*;

  // The environment of the top-level testbench without its test library, whose tables are sized for
  // the full build and do not elaborate at the small one.
  `include "sgn_tb_types.svh"
  `include "sgn_tb_traffic.svh"
  `include "sgn_tb_onu.svh"
  `include "sgn_tb_axil_driver.svh"
  `include "sgn_tb_ledger.svh"
  `include "sgn_tb_model_alloc.svh"
  `include "sgn_tb_model.svh"
  `include "sgn_tb_scoreboard.svh"
  `include "sgn_tb_framer.svh"
  `include "sgn_tb_env.svh"
  `include "sgn_tb_test_base.svh"
  `include "sgn_gate_traffic_test.svh"
endpackage
// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
// verilator lint_on VARHIDDEN
// verilator lint_on WIDTHEXPAND
