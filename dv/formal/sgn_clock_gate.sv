module sgn_clock_gate (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic enable,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic gated_clk
);

  // The proofs run on one clock, so the engines see every edge here. Simulation checks that each
  // engine's enable is on whenever it holds work.
  assign gated_clk = clk;

endmodule
