`verilator_config

// DEFAULT ARMS

// state of sgn_act is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_act.sv" -lines 72

// phase of sgn_grant is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_grant.sv" -lines 106

// pass_state of sgn_gtd is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_gtd.sv" -lines 174

// state of sgn_pred is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_pred.sv" -lines 153

// write_state of sgn_regs is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_regs.sv" -lines 467

// read_state of sgn_regs is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_regs.sv" -lines 801

// state of sgn_regs_indirect is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_regs_indirect.sv" -lines 71

// state of sgn_regs_shadow is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_regs_shadow.sv" -lines 244

// scan_state of sgn_rpt is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_rpt.sv" -lines 396

// serve_state_q of sgn_seq is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_seq.sv" -lines 254

// phase of sgn_sur is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_sur.sv" -lines 308

// fill_state of sgn_sur_fill is reset synchronously and only ever loaded with named states
coverage_off -file "rtl/sgn_sur_fill.sv" -lines 193

// TESTBENCH AND CHECKERS

// Testbench and checker code is not measured, and its points would only slow the coverage runs. The
// test plan's cover points sit in sgn_plan_cover.sv, which stays in.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/checkers/*_chk.sv"
