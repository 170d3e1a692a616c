// Clock, cycle count and watchdog of a unit testbench.
// verilator lint_off PROCASSINIT
// The clock starts from its declared value, so that no process sees an edge at time 0, whatever
// order the initial blocks of the testbench run in.
module sgn_unit_clock #(
    parameter realtime HALF_PERIOD = 1.04ns,  // 480 MHz
    parameter longint WATCHDOG_CYCLES = 400_000
) (
    output logic   clk = 1'b0,
    output longint cycle = 0
);

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) sgn_unit_pkg::fail($sformatf("watchdog expired at cycle %0d", cycle));
  end

endmodule
// verilator lint_on PROCASSINIT
