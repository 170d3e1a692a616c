`verilator_config

// TESTBENCH AND CHECKERS

// Testbench and checker code is not measured, and its points would only slow the coverage runs. The
// test plan's cover points sit in sgn_plan_cover.sv, which stays in.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/checkers/*_chk.sv"
