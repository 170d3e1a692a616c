// Loop indices, cycle counts and settings are plain ints whose upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
module tb_act;
  import sgn_pkg::*;
  import sgn_unit_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned WAIT_LIMIT = 1_000;
  localparam int unsigned LEDGER_LATENCY = 3;
  localparam int unsigned WINDOWS = 2;
  localparam int unsigned COUNT_MAX = 65_535;

  // DESIGN
  logic clk;
  logic rst_n;

  sgn_cfg_if cfg ();
  sgn_job_if job ();
  sgn_alloc_if alloc ();
  sgn_err_if err ();

  sgn_act u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.user),
      .job  (job.windows),
      .alloc(alloc.client),
      .err  (err.source)
  );

  port_cfg_t port_cfg[NUM_PORTS];
  logic [NUM_PORTS-1:0] sn_restart;
  logic [NUM_PORTS-1:0] ranging_restart;

  assign cfg.port_cfg = port_cfg;
  assign cfg.init_done = 1'b1;
  assign cfg.sn_restart = sn_restart;
  assign cfg.ranging_restart = ranging_restart;

  /* verilator lint_off PINCONNECTEMPTY */  // the cycle count is not used here
  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // MODEL
  // Window timers as the specification gives them, per port and window.
  int unsigned job_count[NUM_PORTS][WINDOWS];
  int unsigned deferral_count[NUM_PORTS][WINDOWS];
  int unsigned errors_due[NUM_PORTS];
  int unsigned errors_seen[NUM_PORTS];
  bit cancelled[WINDOWS];  // written during the pass of its own port

  typedef struct {
    int unsigned window;
    int unsigned bytes;
  } expected_t;

  expected_t expected[$];
  bit answers[$];  // ledger answers in request order
  int unsigned answer_delay[$];

  int unsigned seed;
  int unsigned ready_percent;
  int unsigned grant_percent;
  int unsigned reset_epoch;
  bit in_pass;
  bit quick;  // jobs back to back
  int unsigned pass_port;

  // Results
  longint jobs_run;
  longint windows_asked;
  longint windows_granted;
  longint errors_counted;
  longint restarts_in_pass;

  function automatic int unsigned size_of(int unsigned port, int unsigned window);
    return (window == 0) ? int'(port_cfg[port].sn_window_size) : int'(port_cfg[port].ranging_window_size);
  endfunction

  function automatic int unsigned period_of(int unsigned port, int unsigned window);
    return (window == 0) ? int'(port_cfg[port].sn_window_period) : int'(port_cfg[port].ranging_window_period);
  endfunction

  // The windows a job asks for, serial number first.
  function automatic void step_timers(int unsigned port);
    expected.delete();
    for (int unsigned window = 0; window < WINDOWS; window++) begin
      if (size_of(port, window) == 0 || period_of(port, window) == 0) continue;
      if (job_count[port][window] < COUNT_MAX) job_count[port][window]++;
      if (job_count[port][window] >= period_of(port, window))
        expected.push_back('{window: window, bytes: size_of(port, window)});
    end
  endfunction

  function automatic void answer(int unsigned port, int unsigned window, bit granted);
    if (cancelled[window]) return;
    if (granted) begin
      job_count[port][window] = 0;
      deferral_count[port][window] = 0;
    end else begin
      deferral_count[port][window]++;
      if (deferral_count[port][window] >= period_of(port, window)) begin
        deferral_count[port][window] = 0;
        errors_due[port]++;
      end
    end
  endfunction

  // LEDGER
  // Requests are taken under random backpressure and answered in order after the ledger latency.
  logic [LEDGER_LATENCY-1:0] answer_due;
  bit answer_granted[$];

  always @(posedge clk) begin
    alloc.req_ready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  initial
    forever begin
      @(posedge clk);
      check_edge();
    end

  task automatic check_edge();
    if (rst_n !== 1'b1) begin
      answer_due = '0;
      answer_granted.delete();
      alloc.rsp_valid <= 1'b0;
      if (alloc.req_valid !== 1'b0) fail("request in reset");
      if (job.windows_done !== 1'b0) fail("windows_done in reset");
      if (err.pulse !== '0) fail("error pulse in reset");
      return;
    end

    // Error pulses
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      err_vec_t pulse;
      pulse = err.pulse[port];
      if ((pulse & ~(err_vec_t'(1) << ERR_WINDOW)) != '0)
        fail($sformatf("port %0d: error pulse 0x%03h", port, pulse));
      if (pulse[ERR_WINDOW]) errors_seen[port]++;
    end

    // Answers
    // Outside the pass the channel also carries the responses of other passes
    alloc.rsp_valid <= answer_due[LEDGER_LATENCY-1] || (!in_pass && $urandom_range(7) == 0);
    if (answer_due[LEDGER_LATENCY-1]) begin
      bit granted;
      granted = answer_granted.pop_front();
      alloc.rsp_granted <= granted;
      alloc.rsp_bytes   <= '0;
    end else begin
      alloc.rsp_granted <= 1'($urandom);
      alloc.rsp_bytes   <= BYTES_W'($urandom);
    end
    answer_due = {answer_due[LEDGER_LATENCY-2:0], 1'b0};

    // Requests
    if (alloc.req_valid === 1'b1 && !in_pass) fail("request outside the windows pass");
    if (alloc.req_valid === 1'b1 && alloc.req_ready === 1'b1) begin
      expected_t item;
      bit granted;
      int unsigned window;
      if (expected.size() == 0)
        fail($sformatf(
             "port %0d: window kind %0d of %0d bytes not due", pass_port, alloc.kind, alloc.bytes));
      item   = expected.pop_front();
      window = (alloc.kind == REC_RANGING_WINDOW) ? 1 : 0;
      if (alloc.kind != REC_SN_WINDOW && alloc.kind != REC_RANGING_WINDOW)
        fail($sformatf("request of kind %0d", alloc.kind));
      if (window != item.window || int'(alloc.bytes) != item.bytes)
        fail($sformatf(
             "port %0d: window %0d of %0d bytes asked, expected window %0d of %0d bytes",
             pass_port,
             window,
             alloc.bytes,
             item.window,
             item.bytes
             ));
      granted = $urandom_range(99) < grant_percent;
      answer(pass_port, window, granted);
      answer_granted.push_back(granted);
      answer_due[0] = 1'b1;
      windows_asked++;
      windows_granted += granted;
    end
  endtask

  // DRIVERS
  task automatic idle_job();
    job.start <= 1'b0;
    job.active <= 1'b0;
    job.fixed_done <= 1'b0;
    job.port <= PORT_W'($urandom);
    job.list_frame <= FRAME_W'($urandom);
  endtask

  task automatic wait_edges(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // A register write of one window: the new settings and the restart pulse show in the same cycle,
  // as they do from the register file. Both change at the falling edge to keep clear of the flops.
  task automatic write_window(int unsigned port, int unsigned window, int unsigned size,
                              int unsigned period);
    @(negedge clk);

    // A restart of the running port waits while an answer is on its way, because the outcome of a
    // window answered in the cycle of its restart is not defined.
    while (in_pass && pass_port == port && (answer_due != '0 || alloc.rsp_valid === 1'b1))
      @(negedge clk);
    if (window == 0) begin
      port_cfg[port].sn_window_size   = BYTES_W'(size);
      port_cfg[port].sn_window_period = FRAME_W'(period);
    end else begin
      port_cfg[port].ranging_window_size   = BYTES_W'(size);
      port_cfg[port].ranging_window_period = FRAME_W'(period);
    end
    if (window == 0) sn_restart[port] = 1'b1;
    else ranging_restart[port] = 1'b1;
    job_count[port][window] = 0;
    deferral_count[port][window] = 0;
    // A write during the pass of its own port wins over the answers still to come in that pass
    if (in_pass && pass_port == port) begin
      cancelled[window] = 1;
      restarts_in_pass++;
    end
    @(negedge clk);
    sn_restart = '0;
    ranging_restart = '0;
    @(posedge clk);
  endtask

  // One job of a port: start, the fixed pass done after a while, then the windows pass.
  task automatic run_job(int unsigned port, bit restart_inside);
    int unsigned epoch;
    int unsigned waited;
    epoch = reset_epoch;
    job.start  <= 1'b1;
    job.active <= 1'b1;
    job.port   <= PORT_W'(port);
    @(posedge clk);
    job.start <= 1'b0;
    wait_edges(quick ? 0 : $urandom_range(20));
    if (epoch != reset_epoch) return;

    pass_port = port;
    cancelled = '{default: 0};
    step_timers(port);
    in_pass = 1;
    job.fixed_done <= 1'b1;
    @(posedge clk);
    job.fixed_done <= 1'b0;
    if (restart_inside) begin
      fork
        begin
          wait_edges($urandom_range(6));
          write_window(($urandom_range(1) == 1) ? port : $urandom_range(NUM_PORTS - 1),
                       $urandom_range(1), ($urandom_range(3) != 0) ? $urandom_range(5_000, 1) : 0,
                       $urandom_range(4));
        end
      join_none
    end
    waited = 0;
    while (job.windows_done !== 1'b1) begin
      @(posedge clk);
      if (epoch != reset_epoch) return;
      if (++waited > WAIT_LIMIT) fail($sformatf("port %0d: windows_done never came", port));
    end
    if (expected.size() != 0)
      fail($sformatf("port %0d: %0d due windows never asked for", port, expected.size()));
    if (answer_granted.size() != 0 || answer_due != '0) fail("windows_done before every answer");
    in_pass = 0;
    @(posedge clk);
    if (job.windows_done === 1'b1) fail("windows_done longer than one cycle");
    wait fork;
    job.active <= 1'b0;
    jobs_run++;
    wait_edges(quick ? 0 : $urandom_range(4));
  endtask

  task automatic check_errors(string what);
    wait_edges(3);
    foreach (errors_due[port]) begin
      if (errors_seen[port] != errors_due[port])
        fail($sformatf(
             "%s: port %0d flagged ERR_WINDOW %0d times, expected %0d",
             what,
             port,
             errors_seen[port],
             errors_due[port]
             ));
      errors_counted += longint'(errors_due[port]);
    end
    errors_seen = '{default: 0};
    errors_due  = '{default: 0};
  endtask

  task automatic reset_design(int unsigned cycles);
    rst_n <= 1'b0;
    reset_epoch++;
    idle_job();
    sn_restart <= '0;
    ranging_restart <= '0;
    wait_edges(cycles);
    job_count = '{default: '{default: 0}};
    deferral_count = '{default: '{default: 0}};
    errors_seen = '{default: 0};
    errors_due = '{default: 0};
    expected.delete();
    in_pass = 0;
    rst_n <= 1'b1;
  endtask

  // PHASES
  // Hand-worked: period 3, refused twice, then granted; an error after a whole period of deferrals.
  task automatic phase_hand();
    longint asked;
    grant_percent = 0;
    ready_percent = 100;
    write_window(2, 0, 1_000, 3);
    write_window(2, 1, 0, 5);
    asked = windows_asked;
    repeat (2) run_job(2, 0);
    if (windows_asked != asked) fail("window asked before its period");
    run_job(2, 0);
    if (windows_asked != asked + 1) fail("window not asked at its period");
    run_job(2, 0);
    run_job(2, 0);
    check_errors("three deferrals");
    if (windows_asked != asked + 3) fail("deferred window not asked again");
    run_job(2, 0);
    if (deferral_count[2][0] != 1) fail("model: deferrals restart after a flagged period");
    grant_percent = 100;
    run_job(2, 0);
    if (job_count[2][0] != 0) fail("model: a granted window clears its timer");
    check_errors("deferral and grant");
  endtask

  task automatic phase_random(int unsigned jobs);
    for (int unsigned j = 0; j < jobs; j++) begin
      if (j % 50 == 0) begin
        ready_percent = $urandom_range(100, 20);
        grant_percent = $urandom_range(100);
      end
      if ($urandom_range(9) == 0)
        write_window($urandom_range(NUM_PORTS - 1), $urandom_range(1), ($urandom_range(7
                     ) == 0) ? 0 : $urandom_range(20_000, 1), ($urandom_range(7
                     ) == 0) ? 0 : $urandom_range(6, 1));
      run_job($urandom_range(NUM_PORTS - 1), $urandom_range(19) == 0);
    end
    check_errors("random jobs");
  endtask

  // The longest period, refused past the saturation of the job counter
  task automatic phase_saturate();
    grant_percent = 0;
    ready_percent = 100;
    quick = 1;
    write_window(5, 1, 300, COUNT_MAX);
    repeat (COUNT_MAX + 3) run_job(5, 0);
    quick = 0;
    if (job_count[5][1] != COUNT_MAX || deferral_count[5][1] != 4)
      fail("model: the job counter saturates and the deferrals go on");
    check_errors("saturated counter");
    grant_percent = 100;
    run_job(5, 0);
  endtask

  // Reset in the windows pass, then a job in the first cycle after reset
  task automatic phase_reset();
    for (int unsigned round = 0; round < 4; round++) begin
      grant_percent = 50;
      write_window(round, 0, 100, 1);
      write_window(round, 1, 200, 1);
      fork
        run_job(round, 0);
        begin
          wait_edges($urandom_range(30, 2));
          reset_design($urandom_range(3, 1));
        end
      join
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        port_cfg[port].sn_window_size = '0;
        port_cfg[port].ranging_window_size = '0;
      end
      write_window(round, 0, 100, 1);
      write_window(round, 1, 200, 2);
      run_job(round, 0);
      run_job(round, 0);
      check_errors("after reset");
    end
  endtask

  // MAIN
  initial begin
    seed = seed_random();
    reset_epoch = 0;
    jobs_run = 0;
    windows_asked = 0;
    windows_granted = 0;
    errors_counted = 0;
    restarts_in_pass = 0;
    ready_percent = 100;
    grant_percent = 50;
    in_pass = 0;
    quick = 0;
    foreach (port_cfg[port]) begin
      port_cfg[port] = '0;
      port_cfg[port].sn_window_size = BYTES_W'($urandom);
      port_cfg[port].ranging_window_size = BYTES_W'($urandom);
    end
    alloc.rsp_valid = 1'b0;

    // Reset from random state
    rst_n = 1'b0;
    idle_job();
    sn_restart = '0;
    ranging_restart = '0;
    wait_edges(5);
    foreach (port_cfg[port]) begin
      port_cfg[port].sn_window_size = '0;
      port_cfg[port].ranging_window_size = '0;
    end
    rst_n <= 1'b1;
    @(posedge clk);

    phase_hand();
    phase_random(3_000);
    phase_saturate();
    phase_reset();

    if (windows_granted == 0 || windows_granted == windows_asked || errors_counted == 0 || restarts_in_pass == 0)
      fail($sformatf(
           "coverage: %0d of %0d windows granted, %0d errors, %0d restarts in a pass",
           windows_granted,
           windows_asked,
           errors_counted,
           restarts_in_pass
           ));
    $display(
        "tb_act: %0d jobs, %0d windows asked, %0d granted, %0d ERR_WINDOW, %0d restarts in a pass",
        jobs_run, windows_asked, windows_granted, errors_counted, restarts_in_pass);
    $display("TEST PASSED: tb_act");
    $finish;
  end

endmodule
