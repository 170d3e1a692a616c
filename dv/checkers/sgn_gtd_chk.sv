// Assertions on the job, scan, context, ledger, insert and hand-over channels of sgn_gtd.
module sgn_gtd_chk
  import sgn_pkg::*;
#(
    parameter int unsigned HIT_DEPTH = 4,
    parameter int unsigned POST_DEPTH = 14,
    parameter int unsigned READ_DEPTH = 10,
    localparam int unsigned HIT_COUNT_W = $clog2(HIT_DEPTH + 1),
    localparam int unsigned POST_COUNT_W = $clog2(POST_DEPTH + 1),
    localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input logic job_start,
    input logic fixed_done,
    input logic windows_done,
    input logic demand_done,

    // SCAN AND BIT CLEAR
    input logic start_valid,
    input logic start_ready,
    input logic [PORT_W-1:0] scan_port,
    input map_mask_t scan_maps,
    input logic scan_demand,
    input logic hit_valid,
    input logic hit_ready,
    input logic hit_found,
    input logic [LOCAL_W-1:0] hit_local,
    // The due maps of the fixed pass play no part in the demand check.
    /* verilator lint_off UNUSEDSIGNAL */
    input map_mask_t hit_maps,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic bits_valid,
    input logic bits_set,
    input map_mask_t bits_maps,

    // CONTEXT READS
    input logic ctx_req_valid,
    input logic ctx_req_ready,
    input ctx_op_e ctx_req_op,
    input logic [LOCAL_W-1:0] ctx_req_local,
    input logic ctx_rsp_valid,
    input tally_t ctx_req_tally,
    input logic ctx_req_wdata_zero,

    // NODE LOOKUP
    input logic node_req_valid,
    input logic [LOCAL_W-1:0] node_req_local,
    input logic node_rsp_valid,
    input logic node_expected,  // a lookup made NODE_RSP_LATENCY cycles ago
    input logic [LOCAL_W-1:0] node_expected_local,
    input logic node_served,

    // LEDGER
    input logic alloc_req_valid,
    input logic alloc_req_ready,
    input logic [LOCAL_W-1:0] alloc_local,
    input logic [BYTES_W-1:0] alloc_bytes,
    input logic alloc_report,
    input logic alloc_whole,
    input logic alloc_rsp_valid,
    input logic alloc_rsp_granted,
    input logic [BYTES_W-1:0] alloc_rsp_bytes,

    // INSERTS
    input logic insert_valid,
    input logic insert_ready,
    input insert_kind_e insert_kind,
    input logic [LOCAL_W-1:0] insert_local,
    input logic [BYTES_W-1:0] insert_booking,

    // HAND-OVER
    input logic   visit_valid,
    input logic   visit_ready,
    input visit_t visit_entry,
    input logic   note_valid,
    input logic   note_ready,
    input note_t  note_entry,

    // PIPELINE
    input logic response_valid,
    input logic response_active,
    input logic response_due,
    input logic [LOCAL_W-1:0] response_local,
    input logic response_node,
    input logic demand_pass,
    input logic [HIT_COUNT_W-1:0] hit_count,
    input logic [POST_COUNT_W-1:0] reserved_count,
    input logic reserve,
    input logic drained,
    input logic clock_enable,
    input logic [READ_COUNT_W-1:0] word_count,
    input logic [READ_COUNT_W-1:0] word_held,
    input logic word_discard,

    // NODE BYTES
    input logic hold_moves,
    input logic words_open
);

  localparam map_mask_t FIXED_PASS_MAPS = (map_mask_t'(1) << MAP_DUE_CARRY) |
      (map_mask_t'(1) << MAP_DUE_FIXED);
  localparam map_mask_t DEMAND_MAPS = (map_mask_t'(1) << MAP_DUE_OTHER) |
      (map_mask_t'(1) << MAP_NONZERO_NA) | (map_mask_t'(1) << MAP_NONZERO_BE) |
      (map_mask_t'(1) << MAP_ELIGIBLE_NA) | (map_mask_t'(1) << MAP_ELIGIBLE_BE);

  logic hit_accept;
  logic ctx_issue;
  logic alloc_accept;
  logic insert_accept;
  logic visit_accept;

  assign hit_accept = hit_valid && hit_ready;
  assign ctx_issue = ctx_req_valid && ctx_req_ready;
  assign alloc_accept = alloc_req_valid && alloc_req_ready;
  assign insert_accept = insert_valid && insert_ready;
  assign visit_accept = visit_valid && visit_ready;

  // PHASES
  // A job opens at its start, the fixed pass ends at fixed_done, the window pass at windows_done
  // and the job's share of this unit at demand_done.
  logic job_open;
  logic fixed_seen;
  logic windows_seen;
  logic [7:0] read_due;  // context accesses not answered yet

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      fixed_seen <= 1'b0;
      windows_seen <= 1'b0;
      read_due <= '0;
    end else begin
      if (job_start) begin
        job_open <= 1'b1;
        fixed_seen <= 1'b0;
        windows_seen <= 1'b0;
      end else if (demand_done) begin
        job_open <= 1'b0;
      end
      if (fixed_done) fixed_seen <= 1'b1;
      if (windows_done) windows_seen <= 1'b1;
      read_due <= read_due + 8'(ctx_issue && (ctx_req_op != CTX_WRITE)) -
          8'(ctx_rsp_valid);
    end
  end

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_open);

  fixed_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    fixed_done |-> job_open && !job_start && !fixed_seen);

  windows_after_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    windows_done |-> job_open && fixed_seen && !windows_seen);

  demand_done_after_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
    demand_done |-> job_open && fixed_seen && windows_seen && !windows_done);

  done_after_everything :
  assert property (@(posedge clk) disable iff (!rst_n)
    fixed_done || demand_done |->
      drained && hit_count == '0 && reserved_count == '0 && read_due == '0 && !ctx_req_valid &&
      !alloc_req_valid && !insert_valid && !visit_valid && !note_valid && !bits_valid &&
      !response_valid);

  // Nothing leaves the unit outside its own passes, so nothing is pushed after demand_done.
  work_inside_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid || hit_accept || bits_valid || ctx_req_valid || alloc_req_valid || insert_valid ||
      visit_valid || note_valid |-> job_open && (!fixed_seen || windows_seen));

  // Notes come from grants of either pass, visits from the demand pass only.
  visit_in_demand_pass :
  assert property (@(posedge clk) disable iff (!rst_n) visit_valid |-> windows_seen && demand_pass);

  // WAITING TRANSFERS
  // A transfer that waits keeps its valid and its payload until it is taken.
  localparam int unsigned NUM_CHANNELS = 6;
  localparam int unsigned PAYLOAD_W = $bits(visit_t);

  logic [NUM_CHANNELS-1:0] channel_valid;
  logic [NUM_CHANNELS-1:0] channel_ready;
  logic [NUM_CHANNELS-1:0] channel_waiting;
  logic [NUM_CHANNELS-1:0][PAYLOAD_W-1:0] channel_payload;
  logic [NUM_CHANNELS-1:0][PAYLOAD_W-1:0] payload_held;

  assign channel_valid = {
    start_valid, ctx_req_valid, alloc_req_valid, insert_valid, visit_valid, note_valid
  };
  assign channel_ready = {
    start_ready, ctx_req_ready, alloc_req_ready, insert_ready, visit_ready, note_ready
  };
  assign channel_payload[5] = PAYLOAD_W'({scan_port, scan_maps, scan_demand});
  assign channel_payload[4] = PAYLOAD_W'({ctx_req_op, ctx_req_local});
  assign channel_payload[3] = PAYLOAD_W'({alloc_local, alloc_bytes, alloc_report});
  assign channel_payload[2] = PAYLOAD_W'({insert_kind, insert_local, insert_booking});
  assign channel_payload[1] = PAYLOAD_W'(visit_entry);
  assign channel_payload[0] = PAYLOAD_W'(note_entry);

  always_ff @(posedge clk) begin
    channel_waiting <= rst_n ? channel_valid & ~channel_ready : '0;
    payload_held <= channel_payload;
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    transfer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      channel_waiting[channel] |->
        channel_valid[channel] && channel_payload[channel] == payload_held[channel]);
  end

  // SCAN AND BIT CLEAR
  // A demand hit may carry no map bit at all, because the scan also brings in the Alloc-IDs with
  // records held in the report buffer. The scanner's checker follows that union.

  clear_only :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid |-> !bits_set);

  clear_in_scanned_maps :
  assert property (@(posedge clk) disable iff (!rst_n)
    bits_valid |-> bits_maps != '0 &&
      (bits_maps & ~(demand_pass ? DEMAND_MAPS : FIXED_PASS_MAPS)) == '0);

  // CONTEXT
  // Write-backs belong to the fixed pass, so the demand pass reads every word updated.
  ctx_op_of_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_req_valid |-> ctx_req_op == CTX_READ || (ctx_req_op == CTX_WRITE) && !demand_pass);

  write_back_grant_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_req_valid && ctx_req_op == CTX_WRITE |->
      ctx_req_tally.granted != '0 && ctx_req_tally.used == '0 && ctx_req_tally.idle == '0 &&
      !ctx_req_wdata_zero);

  // NODE LOOKUP
  // Lookups belong to the fixed pass and are answered exactly NODE_RSP_LATENCY cycles later.
  node_lookup_in_fixed_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    node_req_valid |-> job_open && !fixed_seen && !demand_pass);

  node_answer_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) node_rsp_valid == node_expected);

  // Each fixed-pass hit is looked up, then either read or served from its node, and the visits
  // leave the read stage in scan order. A miss is read in answer order, and a served visit is
  // never read.
  logic [LOCAL_W-1:0] scanned[$];
  logic [LOCAL_W-1:0] looked_up[$];
  logic [LOCAL_W-1:0] misses[$];
  logic [LOCAL_W:0] answered[$];  // {served, local}
  logic [LOCAL_W-1:0] node_visits[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      scanned.delete();
      looked_up.delete();
      misses.delete();
      answered.delete();
      node_visits.delete();
    end else begin
      if (node_req_valid) begin
        lookup_in_scan_order :
        assert (looked_up.size() > 0 && node_req_local == looked_up[0])
        else $error("sgn_gtd: lookup of %0d out of scan order", node_req_local);
        if (looked_up.size() > 0) void'(looked_up.pop_front());
      end
      if (ctx_issue && ctx_req_op == CTX_READ && !demand_pass) begin
        miss_read_in_order :
        assert (misses.size() > 0 && ctx_req_local == misses[0])
        else $error("sgn_gtd: fixed-pass read of %0d without a miss ahead", ctx_req_local);
        if (misses.size() > 0) void'(misses.pop_front());
      end
      // A grant from the node leaves its bytes in the node, so its visit writes no word.
      if (ctx_issue && ctx_req_op == CTX_WRITE) begin
        write_of_read_visit :
        assert (!(ctx_req_local inside {node_visits}))
        else $error("sgn_gtd: write-back of %0d, which was served from its node", ctx_req_local);
      end
      if (response_valid) begin
        visit_in_scan_order :
        assert (scanned.size() > 0 && response_local == scanned[0])
        else $error("sgn_gtd: visit of %0d out of scan order", response_local);
        if (scanned.size() > 0) void'(scanned.pop_front());
        if (!demand_pass) begin
          visit_as_answered :
          assert (answered.size() > 0 && answered[0] == {response_node, response_local})
          else $error("sgn_gtd: visit of %0d does not follow its lookup", response_local);
          if (answered.size() > 0) void'(answered.pop_front());
        end else begin
          demand_visit_read :
          assert (!response_node)
          else $error("sgn_gtd: demand visit of %0d served from a node", response_local);
        end
      end
      if (hit_accept && hit_found) begin
        scanned.push_back(hit_local);
        if (!demand_pass) looked_up.push_back(hit_local);
      end
      if (node_expected) begin
        answered.push_back({node_served, node_expected_local});
        if (!node_served) misses.push_back(node_expected_local);
      end
      if (response_valid && response_node && response_due) node_visits.push_back(response_local);
      if (fixed_done) begin
        fixed_pass_settled :
        assert (scanned.size() == 0 && looked_up.size() == 0 && misses.size() == 0 &&
                answered.size() == 0)
        else $error("sgn_gtd: fixed pass ends with visits unsettled");
        node_visits.delete();
      end
    end
  end

  ctx_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rsp_valid |-> read_due != '0);

  // LEDGER
  // A whole request is granted exactly its bytes, which the unit relies on to work out both
  // outcomes ahead of the answer.
  logic [BYTES_W-1:0] requested[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      requested.delete();
    end else begin
      if (alloc_rsp_valid) begin
        alloc_answered :
        assert (requested.size() > 0 || alloc_accept)
        else $error("sgn_gtd: ledger answer without a request");
        if (requested.size() > 0) begin
          whole_grant_exact :
          assert (!alloc_rsp_granted || alloc_rsp_bytes == requested[0])
          else $error("sgn_gtd: granted %0d bytes of %0d", alloc_rsp_bytes, requested[0]);
          void'(requested.pop_front());
        end
      end
      if (alloc_accept) requested.push_back(alloc_bytes);
    end
  end

  alloc_whole_only :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req_valid |-> alloc_whole);

  // ORDER OF OUTPUTS
  // Every active Alloc-ID read in the demand pass gives exactly one visit, and every due one
  // exactly one insert, in the order of the reads.
  logic [LOCAL_W-1:0] expected_visits [$];
  logic [LOCAL_W-1:0] expected_inserts[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_visits.delete();
      expected_inserts.delete();
    end else begin
      if (visit_accept) begin
        visit_in_order :
        assert (expected_visits.size() > 0 && visit_entry.local_index == expected_visits[0])
        else $error("sgn_gtd: visit of %0d out of order", visit_entry.local_index);
        if (expected_visits.size() > 0) void'(expected_visits.pop_front());
      end
      if (insert_accept) begin
        insert_in_order :
        assert (expected_inserts.size() > 0 && insert_local == expected_inserts[0])
        else $error("sgn_gtd: insert of %0d out of order", insert_local);
        if (expected_inserts.size() > 0) void'(expected_inserts.pop_front());
      end
      if (response_valid && response_active && demand_pass)
        expected_visits.push_back(response_local);
      if (response_valid && response_active && response_due)
        expected_inserts.push_back(response_local);
      if (demand_done || fixed_done) begin
        everything_handed_over :
        assert (expected_visits.size() == 0 && expected_inserts.size() == 0)
        else
          $error(
              "sgn_gtd: %0d visits and %0d inserts missing at the end of a pass",
              expected_visits.size(),
              expected_inserts.size()
          );
      end
    end
  end

  // INSERTS
  insert_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    insert_valid |-> insert_kind inside {INSERT_SERVED, INSERT_CARRY});

  // QUEUES
  post_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved_count) <= POST_DEPTH);

  // A visit takes its place at its read or as its node answer moves on.
  post_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(reserved_count) == POST_DEPTH |-> !reserve && !(ctx_issue && ctx_req_op == CTX_READ));

  hit_fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(hit_count) <= HIT_DEPTH);

  // The word queue is popped from a count kept beside it, which must follow it exactly.
  word_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(word_count) == 32'(word_held) + 32'(word_discard));

  // NODE BYTES
  // The pass sees a hold a cycle late, so a read finds the words closed only from the second cycle.
  words_closed_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_moves && !words_open |-> $past(hold_moves));

  // CLOCK GATE
  work_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start || ctx_req_valid || response_valid || alloc_req_valid || insert_valid ||
      visit_valid || note_valid || bits_valid || hit_valid |-> clock_enable);

endmodule
