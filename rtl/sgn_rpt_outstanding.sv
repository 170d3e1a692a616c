// Outstanding bytes of a report, granted - used - idle, over two pipeline stages.
module sgn_rpt_outstanding
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     in_valid,
    input logic       [ENTRY_W-1:0] in_entry,
    input stat_word_t               in_word,

    output logic                 out_valid,
    output logic [  ENTRY_W-1:0] out_entry,
    output logic [COUNTER_W-1:0] outstanding,  // modulo 2^48, negative when usage ran ahead
    output logic                 busy
);

  logic first_valid_q;
  logic second_valid_q;
  logic [ENTRY_W-1:0] first_entry_q;
  logic [COUNTER_W-1:0] first_difference_q;
  logic [COUNTER_W-1:0] first_idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      first_valid_q  <= in_valid;
      second_valid_q <= first_valid_q;
    end
  end

  // One 48-bit subtraction per stage
  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_entry_q      <= in_entry;
      first_difference_q <= in_word.granted - in_word.used;
      first_idle_q       <= in_word.idle;
    end
    if (first_valid_q) begin
      out_entry   <= first_entry_q;
      outstanding <= first_difference_q - first_idle_q;
    end
  end

  assign out_valid = second_valid_q;
  assign busy = first_valid_q || second_valid_q;

  // The miss counter takes no part
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MISS_W-1:0] unused_misses;
  assign unused_misses = in_word.misses;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
