// verilator lint_off WIDTHEXPAND
// Testbench arithmetic mixes packed fields with int counters, and the zero extension is intended.
// verilator lint_off VARHIDDEN
// Constructors name their arguments after the members they set.
// verilator lint_off DECLFILENAME
// Classes live in included files named by topic.
// verilator lint_off UNUSEDSIGNAL
// Records and specs carry fields that only some tests read.
// verilator lint_off UNDRIVEN
// Test knobs are set from outside the class that declares them.
package sgn_tb_pkg;
  import sgn_pkg::*;

  `include "sgn_tb_types.svh"
  `include "sgn_tb_traffic.svh"
  `include "sgn_tb_onu.svh"
  `include "sgn_tb_axil_driver.svh"
  `include "sgn_tb_ledger.svh"
`ifdef SGN_TB_ALLOC_MODEL
  `include "sgn_tb_model_alloc.svh"
`endif
  `include "sgn_tb_model.svh"
  `include "sgn_tb_scoreboard.svh"
  `include "sgn_tb_framer.svh"
  `include "sgn_tb_env.svh"
  `include "sgn_tb_test_base.svh"
  `include "sgn_tb_admit_tests.svh"
  `include "sgn_tb_tests.svh"
  `include "sgn_tb_regs_tests.svh"
  `include "sgn_tb_extra_tests.svh"
  `include "sgn_tb_ingest_tests.svh"
  `include "sgn_tb_surplus_tests.svh"
  `include "sgn_tb_window_tests.svh"
  `include "sgn_tb_tier_tests.svh"
  `include "sgn_tb_deadline_tests.svh"
  `include "sgn_tb_review_tests.svh"
  `include "sgn_tb_buffer_tests.svh"
  `include "sgn_tb_node_tests.svh"
  `include "sgn_tb_node_bytes_tests.svh"
  `include "sgn_tb_cutoff_tests.svh"
  `include "sgn_tb_checker_tests.svh"
  `include "sgn_tb_guarantee_tests.svh"
  `include "sgn_tb_wrap_tests.svh"
  `include "sgn_tb_model_rule_tests.svh"
  `include "sgn_tb_commit_wait_tests.svh"
  `include "sgn_tb_late_tests.svh"
  `include "sgn_tb_jump_tests.svh"
  `include "sgn_tb_ports_tests.svh"
endpackage
// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
// verilator lint_on VARHIDDEN
// verilator lint_on WIDTHEXPAND
