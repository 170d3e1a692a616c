// Assertions on the held records applied in a word bank.
module sgn_ctx_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic s2_valid,
    input logic s2_hit,
    input logic s2_near,
    input logic s2_far,
    input logic s3_valid,
    input logic s3_report_dropped,
    input logic s3_usage_dropped,
    input logic look_valid,
    input logic held_hit
);

  // A write of the word ahead in the pipeline took the entry out at its own lookup, so held
  // records are only ever applied to the word read from the RAM.
  held_never_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_hit |-> !s2_near && !s2_far);

  hit_only_on_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) held_hit |-> look_valid);

  drops_only_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && (s3_report_dropped || s3_usage_dropped) |-> $past(
      s2_hit
  ));

endmodule
