// Read, modify and write pipeline of one Alloc-ID word bank.
module sgn_ctx_bank
  import sgn_pkg::*;
  import sgn_rpt_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 3
) (
    input logic clk,
    input logic gated_clk,
    input logic rst_n,

    // ACCEPTED OP
    input  logic                          op_valid,
    input  logic        [NUM_CLIENTS-1:0] op_client,
    input  ctx_op_e                       op_code,
    input  logic        [    LOCAL_W-1:0] op_local,
    input  alloc_word_t                   op_wdata,
    input  alloc_word_t                   op_mask,
    input  tally_t                        op_tally,
    output logic                          read_blocked,
    output logic                          busy,
    output logic        [            2:0] in_flight,

    // WORD RAM
    output logic                      ram_read,
    output logic                      ram_write,
    output logic        [LOCAL_W-1:0] ram_addr,
    output alloc_word_t               ram_wdata,
    input  alloc_word_t               ram_rdata,

    // REPORT BUFFER
    // The buffer answers a lookup in the cycle after it.
    output logic                         look_valid,
    output logic       [    LOCAL_W-1:0] look_local,
    output logic                         look_read,
    output logic                         look_write,
    output logic       [NUM_CLIENTS-1:0] look_client,
    input  logic                         held_hit,
    input  held_t                        held,
    input  held_sums_t                   held_sums,
    output logic                         fold_report_dropped,
    output logic                         fold_usage_dropped,

    // RESPONSE
    output logic        [NUM_CLIENTS-1:0] rsp_client,
    output alloc_word_t                   rsp_word,

    // STATISTICS EVENT
    output logic                     event_valid,
    output stat_kind_e               event_kind,
    output logic       [LOCAL_W-1:0] event_local,
    output delta_t                   event_delta
);

  typedef struct packed {
    logic [NUM_CLIENTS-1:0] client;
    ctx_op_e op;
    logic [LOCAL_W-1:0] local_index;
  } tag_t;

  function automatic logic op_reads(input ctx_op_e op);
    return op != CTX_WRITE;
  endfunction

  function automatic logic op_writes(input ctx_op_e op);
    return op inside {CTX_WRITE, CTX_ACTIVATE, CTX_MERGE, CTX_SUB_REQUEST, CTX_NODE_BYTES};
  endfunction

  // STAGE VALIDS
  // These stay on the free-running clock because the clock enable is built from them.
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s4_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= op_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  assign busy = s1_valid || s2_valid || s3_valid || s4_valid;

  // Whether each stage reads or writes the word
  logic s1_reads;
  logic s1_writes;
  logic s2_writes;
  logic s3_writes;
  logic s4_writes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_writes <= 1'b0;
      s3_writes <= 1'b0;
      s4_writes <= 1'b0;
    end else begin
      s2_writes <= s1_writes;
      s3_writes <= s2_writes;
      s4_writes <= s3_writes;
    end
  end

  assign in_flight = 3'(s1_valid) + 3'(s2_valid) + 3'(s3_valid) + 3'(s4_valid);

  // STAGE REGISTERS
  tag_t s1_tag;
  tag_t s2_tag;
  tag_t s3_tag;
  tag_t s4_tag;
  alloc_word_t s1_wdata;
  alloc_word_t s1_mask;
  tally_t s1_tally;
  alloc_word_t s2_wdata;
  alloc_word_t s2_mask;
  tally_t s2_tally;
  alloc_word_t s3_wdata;
  alloc_word_t s3_mask;
  tally_t s3_tally;
  alloc_word_t s3_old;  // RAM word, or the write two ops ahead
  alloc_word_t s4_new;
  alloc_word_t s4_rsp;
  logic s2_near;  // the op one ahead writes this word
  logic s2_far;  // the op two ahead writes this word
  logic s2_reads;
  logic s2_hit;  // records of this Alloc-ID are held in the report buffer
  logic s3_near;
  logic s3_report_dropped;
  logic s3_usage_dropped;
  alloc_word_t stored_word;
  alloc_word_t folded_word;
  logic folded_report_dropped;
  logic folded_usage_dropped;
  logic s4_event;
  stat_kind_e s4_event_kind;
  delta_t s4_event_delta;

  logic near_hit;
  logic far_hit;

  alloc_word_t new_word;
  alloc_word_t rsp_word_next;
  logic event_next;
  stat_kind_e event_kind_next;
  delta_t event_delta_next;

  always_ff @(posedge gated_clk) begin
    if (op_valid) begin
      s1_tag   <= '{client: op_client, op: op_code, local_index: op_local};
      s1_wdata <= op_wdata;
      s1_mask  <= op_mask;
      s1_tally <= op_tally;
    end

    if (s1_valid) begin
      s2_tag   <= s1_tag;
      s2_wdata <= s1_wdata;
      s2_mask  <= s1_mask;
      s2_tally <= s1_tally;
      s2_near  <= near_hit;
      s2_far   <= far_hit;
      s2_reads <= s1_reads;
    end

    if (s2_valid) begin
      s3_tag <= s2_tag;
      s3_wdata <= s2_wdata;
      s3_mask <= s2_mask;
      s3_tally <= s2_tally;
      s3_near <= s2_near;
      s3_old <= folded_word;
      s3_report_dropped <= s2_hit && folded_report_dropped;
      s3_usage_dropped <= s2_hit && folded_usage_dropped;
    end

    if (s3_valid) begin
      s4_tag <= s3_tag;
      s4_new <= new_word;
      s4_rsp <= rsp_word_next;
      s4_event <= event_next;
      s4_event_kind <= event_kind_next;
      s4_event_delta <= event_delta_next;
    end
  end

  // HELD RECORDS
  // The records that the report buffer holds for the Alloc-ID are applied to the word as it comes
  // out of the RAM, so every op works on the word as if they had been applied when taken. The
  // ops ahead that write the word have already taken the entry out of the buffer, so a forwarded
  // word never meets a held entry.
  alloc_word_t records_word;

  assign stored_word = s2_far ? s4_new : ram_rdata;
  assign s2_hit = s2_valid && s2_reads && held_hit;

  always_comb begin
    records_word =
        held_apply(stored_word, held, held_sums, folded_report_dropped, folded_usage_dropped);
    folded_word = s2_hit ? records_word : stored_word;
  end

  assign look_valid = s1_valid;
  assign look_local = s1_tag.local_index;
  assign look_read = s1_reads;
  assign look_write = s1_writes;
  assign look_client = s1_tag.client;
  assign fold_report_dropped = s3_valid && s3_report_dropped;
  assign fold_usage_dropped = s3_valid && s3_usage_dropped;

  assign s1_reads = s1_valid && op_reads(s1_tag.op);
  assign s1_writes = s1_valid && op_writes(s1_tag.op);

  // FORWARDING
  // Writes land four cycles after the accept, so the two ops ahead of a read may still hold
  // newer data than the RAM. The far one sits in stage 4 when the read data returns, and the
  // near one reaches stage 4 a cycle later, just before the modify step.
  assign near_hit = s2_valid && s2_writes && (s1_tag.local_index == s2_tag.local_index);
  assign far_hit = s3_valid && s3_writes && (s1_tag.local_index == s3_tag.local_index);

  // MODIFY
  alloc_word_t old_word;
  alloc_word_t merged;
  alloc_word_t lowered;
  alloc_word_t updated;
  logic [REPORT_W:0] difference;
  alloc_word_t node_added;
  delta_t read_delta;

  always_comb begin
    old_word = s3_near ? s4_new : s3_old;

    merged = (old_word & ~s3_mask) | (s3_wdata & s3_mask);

    difference = {1'b0, old_word.request_word.request} - {1'b0, s3_wdata.request_word.request};
    lowered = old_word;
    lowered.request_word.request = difference[REPORT_W] ? '0 : difference[REPORT_W-1:0];

    // Node bytes arrive in the granted delta of the write data, because they can exceed a tally.
    node_added = old_word;
    node_added.outstanding = old_word.outstanding + OUTSTANDING_W'(s3_wdata.delta.granted);
    node_added.delta.granted = old_word.delta.granted + s3_wdata.delta.granted;

    read_delta = old_word.delta;
    read_delta.granted = old_word.delta.granted + s3_wdata.delta.granted;

    case (s3_tag.op)
      CTX_WRITE: updated = add_tally(s3_wdata, s3_tally);
      CTX_MERGE: updated = add_tally(merged, s3_tally);
      CTX_SUB_REQUEST: updated = add_tally(lowered, s3_tally);
      CTX_NODE_BYTES: updated = node_added;
      default: updated = old_word;
    endcase

    // A write that leaves a delta in the upper half of its range hands all three to the
    // statistics and stores them zero, so no delta ever wraps. An activation drops the deltas of
    // the old instance and clears its counters behind every flush already sent.
    new_word = updated;
    event_next = 1'b0;
    event_kind_next = STAT_READ;
    event_delta_next = old_word.delta;
    if (s3_tag.op == CTX_ACTIVATE) begin
      new_word = s3_wdata;
      new_word.delta = '0;
      event_next = 1'b1;
      event_kind_next = STAT_ZERO;
    end else if (s3_tag.op == CTX_READ_STAT) begin
      event_next = 1'b1;
      event_delta_next = read_delta;
    end else if (s3_writes && flush_due(updated.delta)) begin
      new_word.delta = '0;
      event_next = 1'b1;
      event_kind_next = STAT_FLUSH;
      event_delta_next = updated.delta;
    end

    rsp_word_next = (s3_tag.op == CTX_SUB_REQUEST) ? new_word : old_word;
  end

  // RAM PORT
  // Reads go out from stage 1 and writes from stage 4. The arbiter holds back a read that would
  // meet a write, which leaves a stream of read-modify-writes at three accepts in every six cycles.
  assign ram_read = s1_reads;
  assign ram_write = s4_valid && s4_writes;
  assign ram_addr = ram_write ? s4_tag.local_index : s1_tag.local_index;
  assign ram_wdata = s4_new;

  assign read_blocked = s3_valid && s3_writes;

  // RESPONSE
  assign rsp_client = (s4_valid && !(s4_tag.op inside {CTX_WRITE, CTX_NODE_BYTES})) ?
      s4_tag.client : '0;
  assign rsp_word = s4_rsp;

  // STATISTICS EVENT
  assign event_valid = s4_valid && s4_event;
  assign event_kind = s4_event_kind;
  assign event_local = s4_tag.local_index;
  assign event_delta = s4_event_delta;

endmodule
