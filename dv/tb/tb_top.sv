// verilator lint_off WIDTHEXPAND
// Probe counters and cycle arithmetic extend narrower operands on purpose.
// verilator lint_off PROCASSINIT
// The clock and the counters start from declared values, as usual in a testbench.
module tb_top;
  import sgn_pkg::*;
  import sgn_tb_pkg::*;

  `include "sgn_tb_dut.svh"

  // CLOCK ENABLE PROBES
  localparam int unsigned NUM_PROBES = 6;
  localparam string PROBE_NAMES[NUM_PROBES] = '{"u_gtd", "u_grant", "u_cal", "u_stat", "u_rpt", "u_ctx"};
  logic [NUM_PROBES-1:0] engine_enable;
  longint unsigned probe_cycles = 0;
  longint unsigned probe_on[NUM_PROBES] = '{default: 0};

  assign engine_enable = {
    u_dut.u_ctx.u_clock_gate.enable,
    u_dut.u_rpt.u_clock_gate.enable,
    u_dut.u_stat.u_clock_gate.enable,
    u_dut.u_cal.u_clock_gate.enable,
    u_dut.u_grant.u_clock_gate.enable,
    u_dut.u_gtd.u_clock_gate.enable
  };

  always @(posedge clk) begin
    if (ctrl_if.rst_n === 1'b1) begin
      probe_cycles <= probe_cycles + 1;
      for (int i = 0; i < NUM_PROBES; i++) if (engine_enable[i] === 1'b1) probe_on[i] <= probe_on[i] + 1;
    end
  end

  function automatic void report_probes();
    for (int i = 0; i < NUM_PROBES; i++)
      $display("INFO: clock enable of %s off %0.1f%% of %0d cycles", PROBE_NAMES[i],
               100.0 * (1.0 - real'(probe_on[i]) / real'((probe_cycles == 0) ? 1 : probe_cycles)), probe_cycles);
  endfunction

  // ACTIVITY WINDOW
  // The cycle count is a static class member, which takes no nonblocking assignment.
  // verilator lint_off BLKSEQ
  always @(posedge clk) if (sgn_activity_counter::counting) sgn_activity_counter::cycles++;
  // verilator lint_on BLKSEQ

  // WATCHDOG
  task automatic watchdog(string name, longint unsigned limit);
    wait (cycle >= limit);
    $display("TEST FAILED: %s: watchdog expired at cycle %0d", name, cycle);
    $fatal(1);
  endtask

  // DISPATCH
  function automatic sgn_test make_test(string name, sgn_env env);
    case (name)
      "fixed_eight_ports": begin
        sgn_test_fixed_eight_ports chosen = new(env);
        return chosen;
      end
      "fixed_512": begin
        sgn_test_fixed_512 chosen = new(env);
        return chosen;
      end
      "commit_race": begin
        sgn_test_commit_race chosen = new(env);
        return chosen;
      end
      "stall_port": begin
        sgn_test_stall_port chosen = new(env);
        return chosen;
      end
      "min_grant_edge": begin
        sgn_test_min_grant_edge chosen = new(env);
        return chosen;
      end
      "tick_jump": begin
        sgn_test_tick_jump chosen = new(env);
        return chosen;
      end
      "overhead_booking": begin
        sgn_test_overhead_booking chosen = new(env);
        return chosen;
      end
      "cutoff_spacing": begin
        sgn_test_cutoff_spacing chosen = new(env);
        return chosen;
      end
      "overrun": begin
        sgn_test_overrun chosen = new(env);
        return chosen;
      end
      "regs_reset": begin
        sgn_test_regs_reset chosen = new(env);
        return chosen;
      end
      "regs_axi": begin
        sgn_test_regs_axi chosen = new(env);
        return chosen;
      end
      "stage_commit": begin
        sgn_test_stage_commit chosen = new(env);
        return chosen;
      end
      "reset_traffic": begin
        sgn_test_reset_traffic chosen = new(env);
        return chosen;
      end
      "fixed_guarantee": begin
        sgn_test_fixed_guarantee chosen = new(env);
        return chosen;
      end
      "tick_merge": begin
        sgn_test_tick_merge chosen = new(env);
        return chosen;
      end
      "stat_readback": begin
        sgn_test_stat_readback chosen = new(env);
        return chosen;
      end
      "axi_overlap": begin
        sgn_test_axi_overlap chosen = new(env);
        return chosen;
      end
      "job_queue": begin
        sgn_test_job_queue chosen = new(env);
        return chosen;
      end
      "ingest_eight_ports": begin
        sgn_test_ingest_eight_ports chosen = new(env);
        return chosen;
      end
      "ingest_guarantee": begin
        sgn_test_ingest_guarantee chosen = new(env);
        return chosen;
      end
      "nonreport_full_short": begin
        sgn_test_nonreport_full_short chosen = new(env);
        return chosen;
      end
      "deactivate_race": begin
        sgn_test_deactivate_race chosen = new(env);
        return chosen;
      end
      "frame_wrap": begin
        sgn_test_frame_wrap chosen = new(env);
        return chosen;
      end
      "small_request": begin
        sgn_test_small_request chosen = new(env);
        return chosen;
      end
      "ingest_drops": begin
        sgn_test_ingest_drops chosen = new(env);
        return chosen;
      end
      "ingest_backtoback": begin
        sgn_test_ingest_backtoback chosen = new(env);
        return chosen;
      end
      "ingest_reset": begin
        sgn_test_ingest_reset chosen = new(env);
        return chosen;
      end
      "activity_sparse": begin
        sgn_test_activity_sparse chosen = new(env);
        return chosen;
      end
      "activity_fixed8": begin
        sgn_test_activity_fixed8 chosen = new(env);
        return chosen;
      end
      "colorless_companion": begin
        sgn_test_colorless_companion chosen = new(env);
        return chosen;
      end
      default: begin
        sgn_test chosen = make_window_test(name, env);
        if (chosen == null) chosen = make_tier_test(name, env);
        if (chosen == null) chosen = make_deadline_test(name, env);
        if (chosen == null) chosen = make_review_test(name, env);
        if (chosen == null) chosen = make_buffer_test(name, env);
        if (chosen == null) chosen = make_node_test(name, env);
        if (chosen == null) chosen = make_node_bytes_test(name, env);
        if (chosen == null) chosen = make_admit_test(name, env);
        if (chosen == null) chosen = make_cutoff_test(name, env);
        if (chosen == null) chosen = make_checker_case_test(name, env);
        if (chosen == null) chosen = make_guarantee_test(name, env);
        if (chosen == null) chosen = make_wrap_test(name, env);
        if (chosen == null) chosen = make_model_rule_test(name, env);
        if (chosen == null) chosen = make_commit_wait_test(name, env);
        if (chosen == null) chosen = make_late_test(name, env);
        if (chosen == null) chosen = make_jump_test(name, env);
        if (chosen == null) chosen = make_ports_test(name, env);
        return chosen;
      end
    endcase
  endfunction

  initial begin
    string name;
    int unsigned seed;
    sgn_env env;
    sgn_test test;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    #1;
    env = new(ctrl_if, axil_if, port_vif, name, seed);
    test = make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED: %s: unknown test name", name);
      $fatal(1);
    end

    $display("INFO: test %s seed %0d", name, seed);
    fork
      test.run();
      watchdog(name, test.cycle_limit);
    join_any
    report_probes();
    $display("INFO: %0d cycles simulated", cycle);
    if (env.scoreboard.failures.size() > 0) begin
      $display("TEST FAILED: %s: %0d errors, first: %s", name, env.scoreboard.failures.size(),
               env.scoreboard.failures[0]);
      $fatal(1);
    end
    $display("TEST PASSED: %s", name);
    $finish;
  end
endmodule
// verilator lint_on PROCASSINIT
// verilator lint_on WIDTHEXPAND
