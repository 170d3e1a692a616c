module sgn_cal_chk
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
#(
    localparam int unsigned WALK_PAYLOAD_W = PORT_W + FRAME_W + CATCHUP_W,
    localparam int unsigned COMMIT_PAYLOAD_W =
        2 + PORT_W + LOCAL_W + 2 + FRAME_W + 1 + 2 * SI_W + RANGE_W + BYTES_W,
    localparam int unsigned STAT_PAYLOAD_W = PORT_W + LOCAL_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic sweep,
    input logic clock_enable,
    input logic walking,
    input logic committing,
    input logic draining,

    // WALK
    input logic                      walk_valid,
    input logic                      walk_ready,
    input logic [WALK_PAYLOAD_W-1:0] walk_payload,
    input logic [        PORT_W-1:0] walk_port,
    input logic [       FRAME_W-1:0] walk_first_frame,
    input logic [     CATCHUP_W-1:0] walk_count,
    input logic                      walk_done,
    input logic [     NUM_PORTS-1:0] inserts_pending,
    input logic [     NUM_PORTS-1:0] inserts_held,
    input logic [     NUM_PORTS-1:0] inserts_queued,

    // INSERT
    input logic          insert_valid,
    input logic          insert_ready,
    input insert_entry_t insert_entry,

    // COMMIT
    input logic                        commit_valid,
    input logic                        commit_ready,
    input logic [COMMIT_PAYLOAD_W-1:0] commit_payload,
    input logic [          PORT_W-1:0] commit_port,
    input logic                        commit_done,

    // BITMAPS AND STATISTICS
    input logic                           bits_valid,
    input logic                           bits_set,
    input map_mask_t                      bits_maps,
    input logic                           stat_valid,
    input logic                           stat_ready,
    input logic      [STAT_PAYLOAD_W-1:0] stat_payload,
    input logic                           miss_push,
    input logic                           miss_room,

    // QUEUE AND ENGINES
    input logic     [QUEUE_COUNT_W-1:0] queue_count,
    input logic                         queue_head_valid,
    input logic     [       PORT_W-1:0] queue_head_port,
    input logic                         queue_pop,
    input logic                         place_valid,
    input logic                         place_busy,
    input logic                         place_issue,
    input logic     [   WORD_BANKS-1:0] place_word_skipped,
    input logic     [   WORD_BANKS-1:0] place_word_forwarded,
    input logic                         place_take_due,
    input node_t                        place_take_due_node,
    input logic     [      STAMP_W-1:0] place_take_walked,
    input logic     [    DUE_DEPTH-1:0] due_matches,
    input logic                         relink_write,
    input logic     [       SLOT_W-1:0] relink_slot,
    input ram_req_t                     req
);

  // A slot costs three cycles to read and clear its word. Behind it an SImax event costs two
  // cycles and an SImin event two, or six when it is relinked, because read data returns two
  // cycles after the request. A commit that unlinks from the middle of a list and places the
  // event again, with an old tail to rewrite, takes about 35 cycles.
  localparam int unsigned WALK_LIMIT = 3 * WHEEL_SLOTS + 8 * ALLOCS_PER_PORT + 16;
  localparam int unsigned COMMIT_LIMIT = 48;
  localparam int unsigned WAIT_W = $clog2(WALK_LIMIT + 2);

  logic stat_stalled;
  logic walk_accept;
  logic commit_accept;
  logic walk_open;
  logic commit_open;
  logic [WAIT_W-1:0] walk_cycles;
  logic [WAIT_W-1:0] commit_cycles;
  logic [PORT_W-1:0] walked_port;
  logic [SLOT_W-1:0] walked_slot;
  logic [CATCHUP_W-1:0] walked_count;

  assign walk_accept   = walk_valid && walk_ready;
  assign commit_accept = commit_valid && commit_ready;

  // A commit that counts a miss waits for the statistics queue, so those cycles do not count.
  assign stat_stalled  = stat_valid && !stat_ready;

  // HANDSHAKES
  walk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && !walk_ready |=> walk_valid && $stable(
      walk_payload
  ));

  insert_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    insert_valid && !insert_ready |=> insert_valid && $stable(
      insert_entry
  ));

  commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_payload
  ));

  stat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    stat_valid && !stat_ready |=> stat_valid && $stable(
      stat_payload
  ));

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !walk_ready && !insert_ready && !commit_ready);

  ready_low_in_sweep :
  assert property (@(posedge clk) !init_done |-> !walk_ready && !insert_ready && !commit_ready);

  init_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !init_done);

  init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  // WALKS AND COMMITS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_open     <= 1'b0;
      commit_open   <= 1'b0;
      walk_cycles   <= '0;
      commit_cycles <= '0;
    end else begin
      if (walk_accept) walk_open <= 1'b1;
      else if (walk_done) walk_open <= 1'b0;
      if (commit_accept) commit_open <= 1'b1;
      else if (commit_done) commit_open <= 1'b0;
      walk_cycles <= walk_open ? walk_cycles + 1'b1 : '0;
      if (!commit_open) commit_cycles <= '0;
      else if (!stat_stalled) commit_cycles <= commit_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_accept) begin
      walked_port  <= walk_port;
      walked_slot  <= slot_of(walk_first_frame);
      walked_count <= walk_count;
    end
  end

  walk_done_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> walk_open);

  walk_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) walk_accept |-> !walk_open);

  walk_count_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid |-> (walk_count != '0) && (32'(walk_count) <= WHEEL_SLOTS));

  walk_port_drained :
  assert property (@(posedge clk) disable iff (!rst_n) walk_accept |-> !inserts_pending[walk_port]);

  bits_before_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> !bits_valid);

  walk_progress :
  assert property (@(posedge clk) disable iff (!rst_n) walk_cycles < WAIT_W'(WALK_LIMIT));

  commit_done_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> commit_open);

  commit_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) commit_accept |-> !commit_open);

  commit_port_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_accept |-> !inserts_pending[commit_port]);

  commit_progress :
  assert property (@(posedge clk) disable iff (!rst_n) commit_cycles < WAIT_W'(COMMIT_LIMIT));

  // INSERTS ON THEIR WAY
  // Entries of each port between the queue's push and the drain's pop, counted here apart from
  // the queue's own count. Past the pop an insert is in the placement pipeline until it is busy
  // no more, and ahead of the push it is held in the join.
  logic [NUM_PORTS-1:0][QUEUE_COUNT_W-1:0] queued;
  logic [NUM_PORTS-1:0] on_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        queued[port] <= queued[port]
            + QUEUE_COUNT_W'(insert_valid && insert_ready && (insert_entry.port == PORT_W'(port)))
            - QUEUE_COUNT_W'(queue_pop && (queue_head_port == PORT_W'(port)));
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      on_way[port] = inserts_held[port] || (insert_valid && (insert_entry.port == PORT_W'(port)))
          || (queued[port] != '0) || place_busy;
    end
  end

  walk_after_inserts :
  assert property (@(posedge clk) disable iff (!rst_n) walk_accept |-> !on_way[walk_port]);

  commit_after_inserts :
  assert property (@(posedge clk) disable iff (!rst_n) commit_accept |-> !on_way[commit_port]);

  // INSERT QUEUE
  queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= INSERT_QUEUE_DEPTH);

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    insert_valid && insert_ready |-> 32'(queue_count) < INSERT_QUEUE_DEPTH);

  queue_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && !insert_ready |-> 32'(queue_count) == INSERT_QUEUE_DEPTH);

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_head_valid && draining);

  pending_has_work :
  assert property (@(posedge clk) disable iff (!rst_n)
    (inserts_queued != '0) |-> (queue_count != '0) || place_busy);

  // PLACEMENT READS
  // A slot word that the placement does not read must come from the word cache or the write
  // record two cycles later, and a walked node taken instead of a node read must still be due.
  logic [WORD_BANKS-1:0] skipped_read;
  logic [WORD_BANKS-1:0] skipped_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skipped_read <= '0;
      skipped_take <= '0;
    end else begin
      skipped_read <= place_issue ? place_word_skipped : '0;
      skipped_take <= skipped_read;
    end
  end

  place_skipped_word_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (skipped_take & ~place_word_forwarded) == '0);

  due_node_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(due_matches));

  place_walked_node_due :
  assert property (@(posedge clk) disable iff (!rst_n) place_take_due |-> node_state(
      place_take_due_node, place_take_walked
  ) == NODE_DUE);

  // ENGINES
  // Every set names one kind of map, and an eligible bit only in one tier.
  bits_set_one_tier :
  assert property (@(posedge clk) disable iff (!rst_n)
    bits_valid && bits_set |-> !(bits_maps[MAP_ELIGIBLE_NA] && bits_maps[MAP_ELIGIBLE_BE])
      && (bits_maps != '0));

  bits_from_walk_or_commit :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid |-> walking || committing);

  place_from_drain_or_commit :
  assert property (@(posedge clk) disable iff (!rst_n) place_valid |-> draining || committing);

  walk_without_placement :
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> !place_busy);

  engines_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking || committing || draining || place_busy |-> clock_enable);

  miss_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) miss_push |-> miss_room);

  sweep_owns_rams :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep |-> !(req.node.enable || req.min_node.enable || req.word[0].enable
                || req.word[1].enable));

  // LISTS
  // A walk empties its own slots and relinks SImin events only past its last frame, so a live
  // head is never written into a slot that the walk has still to read.
  walk_relinks_outside_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && relink_write |-> (32'(SLOT_W'(relink_slot - walked_slot)) >= 32'(walked_count)));

  walk_stays_on_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && (req.word[0].enable || req.word[1].enable)
      |-> (!req.word[0].enable || req.word[0].port == walked_port)
        && (!req.word[1].enable || req.word[1].port == walked_port));

  walk_writes_no_node :
  assert property (@(posedge clk) disable iff (!rst_n) walking |-> !(req.node.enable && req.node.write));

  walk_writes_simin_only_to_relink :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && req.min_node.enable && req.min_node.write |-> relink_write);

  drain_links :
  assert property (@(posedge clk) disable iff (!rst_n)
    draining && req.node.enable && req.node.write |-> req.node.data.state == NODE_LINKED);

  drain_links_simin :
  assert property (@(posedge clk) disable iff (!rst_n)
    draining && req.min_node.enable && req.min_node.write
      |-> req.min_node.data.linked && req.min_node.data.live);

endmodule
