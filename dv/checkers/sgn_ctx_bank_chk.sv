// Assertions on the held records and held grants applied in a word bank.
module sgn_ctx_bank_chk
  import sgn_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned GRANT_BYTES_W = 20,
    parameter int unsigned CLIENTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic s1_valid,
    input ctx_op_e s1_op,
    input logic [LOCAL_W-1:0] s1_local,
    input logic [CLIENTS-1:0] s1_client,
    input logic s1_reads,
    input logic s1_writes,
    input logic s2_valid,
    input logic s2_hit,
    input logic s2_near,
    input logic s2_far,
    input logic [GRANT_BYTES_W-1:0] s2_grant,
    input logic s3_valid,
    input logic s3_report_dropped,
    input logic s3_usage_dropped,
    input logic s4_valid,
    input ctx_op_e s4_op,
    input logic look_valid,
    input logic held_hit,
    input logic ram_read,
    input logic ram_write,
    input logic [ENTRIES-1:0] grant_valid,
    input logic [ENTRIES-1:0][LOCAL_W-1:0] grant_local,
    input logic [ENTRIES-1:0] grant_match,
    input logic [ENTRIES-1:0] grant_free,
    input logic hold_fallback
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

  // HELD GRANTS
  // A grant may meet a word forwarded from a write two ops ahead, which freed the entry before the
  // grant was held, but never the write one op ahead, whose word the modify step would take instead.
  grant_never_near :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && (s2_grant != '0) |-> !s2_near);

  // Checked at every lookup and at every new entry, which is the only way a second entry of an
  // Alloc-ID could appear.
  grant_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> $onehot0(grant_match));

  grant_new_entry_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && (s1_op == CTX_HOLD_GRANT) && !hold_fallback && (grant_match == '0) |=>
      $countones(grant_valid) == $countones($past(grant_valid)) + 1);

  // The first write of an Alloc-ID frees its entry.
  logic [LOCAL_W-1:0] written_local;
  logic written;
  logic [ENTRIES-1:0] written_left;

  always_ff @(posedge clk) begin
    written <= rst_n && s1_writes;
    written_local <= s1_local;
  end

  always_comb begin
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      written_left[entry] = grant_valid[entry] && (grant_local[entry] == written_local);
    end
  end

  grant_freed_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) written |-> written_left == '0);

  // A whole-word write frees the entry without adding its bytes, so the word it carries must come
  // from a read by the same client after the last hold of the entry, which applied the bytes.
  logic [ENTRIES-1:0][CLIENTS-1:0] read_since_hold;
  logic hold_kept;
  logic write_carries_grant;

  assign hold_kept = s1_valid && (s1_op == CTX_HOLD_GRANT) && !hold_fallback;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_since_hold <= '0;
    end else begin
      for (int entry = 0; entry < int'(ENTRIES); entry++) begin
        if (hold_kept && ((grant_match != '0) ? grant_match[entry] : grant_free[entry])) begin
          read_since_hold[entry] <= '0;
        end else if (s1_reads && grant_match[entry]) begin
          read_since_hold[entry] <= read_since_hold[entry] | s1_client;
        end
      end
    end
  end

  always_comb begin
    write_carries_grant = 1'b0;
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      if (grant_match[entry] && ((read_since_hold[entry] & s1_client) != '0)) begin
        write_carries_grant = 1'b1;
      end
    end
  end

  write_read_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && (s1_op == CTX_WRITE) && (grant_match != '0) |-> write_carries_grant);

  // A hold goes to the RAM only when it falls back to a read-modify-write.
  hold_kept_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && (s1_op == CTX_HOLD_GRANT) |-> ram_read == hold_fallback);

  hold_kept_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    s4_valid && (s4_op == CTX_HOLD_GRANT) |-> ram_write == $past(hold_fallback, 3));

  fallback_reads_and_writes :
  assert property (@(posedge clk) disable iff (!rst_n) hold_fallback |-> s1_reads && s1_writes);

endmodule
