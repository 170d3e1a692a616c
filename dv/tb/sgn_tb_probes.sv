// verilator lint_off DECLFILENAME
// The two probe modules and their bind statements share one file.
// verilator lint_off WIDTHEXPAND
// Enable bits are added to a 64-bit counter.
// verilator lint_off BLKSEQ
// The counters are class members, which take no nonblocking assignment.

// RAM ACTIVITY PROBE
// One per RAM wrapper instance. A cycle with both ports of a 1R1W wrapper enabled counts two.
module sgn_tb_ram_probe (
    input logic clk,
    input logic first_enable,
    input logic second_enable
);
  import sgn_tb_pkg::*;

  sgn_activity_counter counter;

  initial begin
    counter = new($sformatf("%m"));
    sgn_activity_counter::rams.push_back(counter);
  end

  always @(posedge clk)
    if (sgn_activity_counter::counting && counter != null)
      counter.count += 64'(first_enable === 1'b1) + 64'(second_enable === 1'b1);
endmodule

// CLOCK-ENABLE PROBE
// One per clock gate, counting the cycles of the free-running clock in which the enable is on.
module sgn_tb_gate_probe (
    input logic clk,
    input logic enable
);
  import sgn_tb_pkg::*;

  sgn_activity_counter counter;

  initial begin
    counter = new($sformatf("%m"));
    sgn_activity_counter::gates.push_back(counter);
  end

  always @(posedge clk) if (sgn_activity_counter::counting && counter != null && enable === 1'b1) counter.count++;
endmodule

bind sgn_ram_sp sgn_tb_ram_probe u_activity_probe (
    .clk(clk),
    .first_enable(enable),
    .second_enable(1'b0)
);

bind sgn_ram_1r1w sgn_tb_ram_probe u_activity_probe (
    .clk(clk),
    .first_enable(read_enable),
    .second_enable(write_enable)
);

bind sgn_clock_gate sgn_tb_gate_probe u_enable_probe (
    .clk(clk),
    .enable(enable)
);
// verilator lint_on BLKSEQ
// verilator lint_on WIDTHEXPAND
// verilator lint_on DECLFILENAME
