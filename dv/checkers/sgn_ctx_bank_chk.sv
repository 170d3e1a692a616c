// Assertions on the held records and the node bytes applied in a word bank.
module sgn_ctx_bank_chk
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s1_valid,
    input ctx_op_e s1_op,
    input logic s1_reads,
    input logic s1_writes,
    input logic s2_valid,
    input logic s2_hit,
    input logic s2_near,
    input logic s2_far,
    input logic s3_valid,
    input ctx_op_e s3_op,
    input logic [DELTA_W-1:0] s3_node_bytes,
    input logic s3_report_dropped,
    input logic s3_usage_dropped,
    input logic [DELTA_W-1:0] old_granted,
    input logic [DELTA_W-1:0] updated_granted,
    input logic [DELTA_W-1:0] event_granted,
    input logic look_valid,
    input logic held_hit,
    input held_t held,
    input held_sums_t held_sums
);

  // A write of the word ahead in the pipeline took the entry out at its own lookup, so held
  // records are only ever applied to the word read from the RAM.
  held_never_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && s2_hit |-> !s2_near && !s2_far);

  // The buffer answers a lookup in the next cycle.
  hit_only_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) held_hit |-> $past(look_valid));

  // The sums that come with an answer are those of its records.
  logic [ BYTES_W:0] usage_sum;
  logic [REPORT_W:0] report_usage_sum;

  assign usage_sum = (BYTES_W + 1)'(held.used) + (BYTES_W + 1)'(held.idle);
  assign report_usage_sum = (REPORT_W + 1)'(held.report_bytes) + (REPORT_W + 1)'(usage_sum);

  held_sums_of_records :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_hit |-> (held_sums.usage == usage_sum) && (held_sums.report_usage == report_usage_sum));

  drops_only_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && (s3_report_dropped || s3_usage_dropped) |-> $past(
      s2_hit
  ));

  // NODE BYTES
  node_bytes_read_and_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && (s1_op == CTX_NODE_BYTES) |-> s1_reads && s1_writes);

  // Node bytes stay below 2^NODE_BYTES_W and a stored delta below 2^23, so their sum never wraps.
  node_bytes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && (s3_op inside {CTX_NODE_BYTES, CTX_READ_STAT}) |->
      (s3_node_bytes >> NODE_BYTES_W) == '0);

  node_bytes_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && (s3_op == CTX_NODE_BYTES) |->
      updated_granted >= old_granted);

  read_bytes_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid && (s3_op == CTX_READ_STAT) |->
      event_granted >= old_granted);

endmodule
