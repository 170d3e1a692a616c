// Clock gate wrapper: the ASAP7 integrated clock gate, or a latch model in simulation.
module sgn_clock_gate (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (1'b0),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk) enable_latched = enable;
  end

  assign gated_clk = clk & enable_latched;
`endif

endmodule
