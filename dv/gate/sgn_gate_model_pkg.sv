// verilator lint_off WIDTHEXPAND
// Model arithmetic mixes packed fields with int counters, and the zero extension is intended.
// verilator lint_off VARHIDDEN
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off DECLFILENAME
package sgn_gate_model_pkg;
  import sgn_pkg::*;

  `include "sgn_tb_types.svh"
  `include "sgn_tb_ledger.svh"
  `include "sgn_tb_model_alloc.svh"
  `include "sgn_tb_model.svh"
endpackage
// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on VARHIDDEN
// verilator lint_on WIDTHEXPAND
