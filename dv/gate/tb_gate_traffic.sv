// verilator lint_off PROCASSINIT
// The clock and the cycle count start from declared values, as usual in a testbench.
module tb_gate_traffic;
  import sgn_pkg::*;
  import sgn_gate_tb_pkg::*;

  // The RTL or the synthesized netlist, whichever the build compiles
  `include "sgn_tb_dut.svh"

  // WATCHDOG
  task automatic watchdog(longint unsigned limit);
    wait (cycle >= limit);
    $display("TEST FAILED: tb_gate_traffic: watchdog expired at cycle %0d", cycle);
    $fatal(1);
  endtask

  initial begin
    int unsigned seed;
    sgn_env env;
    sgn_gate_traffic_test test;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1;
    env  = new(ctrl_if, axil_if, port_vif, "tb_gate_traffic", seed);
    test = new(env);

    $display("INFO: test tb_gate_traffic seed %0d", seed);
    fork
      test.run();
      watchdog(test.cycle_limit);
    join_any
    $display("INFO: %0d cycles simulated", cycle);
    if (env.scoreboard.failures.size() > 0) begin
      $display("TEST FAILED: tb_gate_traffic: %0d errors, first: %s", env.scoreboard.failures.size(),
               env.scoreboard.failures[0]);
      $fatal(1);
    end
    $display("TEST PASSED: tb_gate_traffic");
    $finish;
  end
endmodule
// verilator lint_on PROCASSINIT
