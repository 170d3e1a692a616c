module sgn_cal_chk
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
#(
    localparam int unsigned WALK_PAYLOAD_W = PORT_W + FRAME_W + CATCHUP_W,
    localparam int unsigned COMMIT_PAYLOAD_W =
        2 + PORT_W + LOCAL_W + 2 + FRAME_W + 1 + 2 * SI_W + RANGE_W + BYTES_W,
    localparam int unsigned STAT_PAYLOAD_W = PORT_W + LOCAL_W,
    localparam int unsigned LOOKUP_FIELDS_W = $bits(node_service_t) + 2 + 2 * SI_W + RANGE_W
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
    input logic                      walk_start,
    input logic [WALK_PAYLOAD_W-1:0] walk_payload,
    input logic [        PORT_W-1:0] walk_port,
    input logic [       FRAME_W-1:0] walk_first_frame,
    input logic [     CATCHUP_W-1:0] walk_count,
    input logic                      walk_done,
    input logic                      walk_slot_done,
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
    input logic                        commit_start,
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
    input logic  [QUEUE_COUNT_W-1:0] queue_count,
    input logic                      queue_head_valid,
    input logic  [       PORT_W-1:0] queue_head_port,
    input logic                      queue_pop,
    input logic                      place_valid,
    input logic                      place_busy,
    input logic                      place_issue,
    input logic  [   WORD_BANKS-1:0] place_word_skipped,
    input logic  [   WORD_BANKS-1:0] place_word_forwarded,
    input logic                      place_take_due,
    input node_t                     place_take_due_node,
    input wheel_t                    place_take_wheel,
    input logic                      place_take_valid,
    input place_kind_e               place_take_kind,
    input logic  [       PORT_W-1:0] place_take_port,
    input logic  [      LOCAL_W-1:0] place_take_local,
    input logic  [   WORD_BANKS-1:0][WORD_W-1:0] place_take_word,
    input node_t                     place_take_node,
    input min_node_t                 place_take_min_node,
    input slot_word_t [WORD_BANKS-1:0] place_take_words,
    input logic  [   WORD_BANKS-1:0] place_word_read,
    input logic                      place_cache_valid,
    input logic  [       PORT_W-1:0] place_cache_port,
    input logic  [       WORD_W-1:0] place_cache_word,
    input slot_word_t                place_cache_data,
    input logic                      place_held_valid,
    input logic  [       PORT_W-1:0] place_held_port,
    input logic  [      LOCAL_W-1:0] place_held_local,
    input node_t                     place_held_data,
    input logic  [              3:0] place_node_sources,
    input logic  [              1:0] place_min_sources,
    input logic  [   WORD_BANKS-1:0] place_word_reads,
    input logic                      place_word_write,
    input logic                      place_word_write_bank,
    input logic                      place_retire,
    input logic  [              2:0] place_write_backs,  // word cache, held node, old tail
    input logic  [       SLOT_W-1:0] sweep_index,
    input logic  [    DUE_DEPTH-1:0] due_matches,

    // WALKED NODES
    input logic                           due_fill,
    input logic     [         PORT_W-1:0] due_fill_port,
    input logic     [        LOCAL_W-1:0] due_fill_local,
    input node_t                          due_fill_node,
    input logic                           due_fill_free,
    input logic                           due_drop,
    input logic     [         PORT_W-1:0] due_drop_port,
    input logic                           due_forget,
    input logic     [         PORT_W-1:0] due_forget_port,
    input logic     [        LOCAL_W-1:0] due_forget_local,
    input logic                           due_take,
    input logic                           due_take_hit,
    input logic     [         PORT_W-1:0] due_take_port,
    input logic     [        LOCAL_W-1:0] due_take_local,
    input logic     [      DUE_DEPTH-1:0] lookup_matches,
    input logic                           lookup_req_valid,
    input logic     [         PORT_W-1:0] lookup_req_port,
    input logic     [        LOCAL_W-1:0] lookup_req_local,
    input logic                           lookup_rsp_valid,
    input logic                           lookup_rsp_hit,
    input logic     [LOOKUP_FIELDS_W-1:0] lookup_rsp_fields,
    input logic                           read_start,
    input logic     [         PORT_W-1:0] read_port,
    input logic                           reading,
    input logic                           read_release,
    input logic                           words_open,
    input logic     [      NUM_PORTS-1:0] ports_committing,
    input logic                           merge_valid,
    input logic                           merge_ready,
    input logic                           relink_write,
    input logic     [         SLOT_W-1:0] relink_slot,
    input logic     [        FRAME_W-1:0] relink_target,
    input logic     [        FRAME_W-1:0] walk_frame,
    input logic     [         SLOT_W-1:0] walk_slot,
    input wheel_t   [      NUM_PORTS-1:0] wheel,
    input logic                           walk_relink,
    input logic                           unlink_write,
    input ram_req_t                       req
);

  // A slot costs three cycles to read and clear its word. Behind it an SImax event costs two
  // cycles and an SImin event four, or six when it is relinked, because read data returns two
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
  logic [CATCHUP_W-1:0] slots_done;  // slots of the open walk that are finished

  // A request is taken in the cycle it starts, and ready follows in the next
  assign walk_accept   = walk_start;
  assign commit_accept = commit_start;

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

  walk_ready_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) walk_ready == $past(walk_start));

  walk_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> walk_valid && !walk_ready);

  commit_ready_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) commit_ready == $past(commit_start));

  commit_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_start |-> commit_valid && !commit_ready);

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
      else if (!stat_stalled && !(merge_valid && !merge_ready)) commit_cycles <= commit_cycles + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_accept) begin
      walked_port  <= walk_port;
      walked_slot  <= slot_of(walk_first_frame);
      walked_count <= walk_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || walk_accept) slots_done <= '0;
    else if (walk_slot_done) slots_done <= slots_done + 1'b1;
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

  walk_slots_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_done |-> slots_done + CATCHUP_W'(walk_slot_done) == walked_count);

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

  // PLACEMENT TIMING
  // Operations issue at least two cycles apart, and the placement never asks one RAM for two
  // accesses in a cycle, so no read of a bank meets a write of it.
  place_issue_apart :
  assert property (@(posedge clk) disable iff (!rst_n) place_issue |=> !place_issue);

  place_one_node_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(place_node_sources));

  place_one_min_node_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(place_min_sources));

  place_one_word_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    !place_word_write || !place_word_reads[place_word_write_bank]);

  // NEWEST COPIES
  // Every write that reaches a bank is kept here, so the placement's capture is held to the newest
  // copy of each word and node: the word cache or the held node while it holds one, else the last
  // write, whether or not the read came after it. A walked node taken from the table is left out.
  node_t shadow_node[NUM_PORTS][ALLOCS_PER_PORT];
  min_node_t shadow_min_node[NUM_PORTS][ALLOCS_PER_PORT];
  slot_word_t shadow_word[NUM_PORTS][SLOT_WORDS];
  logic [WORD_BANKS-1:0] window_read;  // banks of the window, a cycle after the issue
  logic [WORD_BANKS-1:0] window_take;
  logic take_node_newest;
  logic take_min_node_newest;
  logic [WORD_BANKS-1:0] take_word_newest;

  always_ff @(posedge clk) begin
    if (rst_n && sweep) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (32'(sweep_index) < ALLOCS_PER_PORT) begin
          shadow_node[port][LOCAL_W'(sweep_index)] <= '0;
          shadow_min_node[port][LOCAL_W'(sweep_index)] <= '0;
        end
        if (32'(sweep_index) < BANK_DEPTH) begin
          for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
            shadow_word[port][WORD_W'({BANK_ADDR_W'(sweep_index), bank[0]})] <= '0;
          end
        end
      end
    end else if (rst_n) begin
      if (req.node.enable && req.node.write) begin
        shadow_node[req.node.port][req.node.addr] <= req.node.data;
      end
      if (req.min_node.enable && req.min_node.write) begin
        shadow_min_node[req.min_node.port][req.min_node.addr] <= req.min_node.data;
      end
      for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
        if (req.word[bank].enable && req.word[bank].write) begin
          shadow_word[req.word[bank].port][WORD_W'({req.word[bank].addr, bank[0]})]
              <= req.word[bank].data;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_read <= '0;
      window_take <= '0;
    end else begin
      window_read <= place_issue ? place_word_read : '0;
      window_take <= window_read;
    end
  end

  always_comb begin
    take_node_newest = 1'b1;
    take_min_node_newest = 1'b1;
    take_word_newest = '1;
    if (place_take_valid) begin
      if (((place_take_kind == PLACE_SERVED) || (place_take_kind == PLACE_CARRY))
          && !place_take_due) begin
        if (place_held_valid && (place_held_port == place_take_port)
            && (place_held_local == place_take_local)) begin
          take_node_newest = place_take_node == place_held_data;
        end else begin
          take_node_newest = place_take_node == shadow_node[place_take_port][place_take_local];
        end
      end
      if (place_take_kind == PLACE_SI_MIN) begin
        take_min_node_newest =
            place_take_min_node == shadow_min_node[place_take_port][place_take_local];
      end
      for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
        if (window_take[bank]) begin
          if (place_cache_valid && (place_cache_port == place_take_port)
              && (place_cache_word == place_take_word[bank])) begin
            take_word_newest[bank] = place_take_words[bank] == place_cache_data;
          end else begin
            take_word_newest[bank] =
                place_take_words[bank] == shadow_word[place_take_port][place_take_word[bank]];
          end
        end
      end
    end
  end

  place_takes_newest_node :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) take_node_newest);

  place_takes_newest_min_node :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) take_min_node_newest);

  place_takes_newest_word :
  assert property (@(posedge clk) disable iff (!rst_n || !init_done) take_word_newest == '1);

  due_node_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(due_matches));

  place_walked_node_due :
  assert property (@(posedge clk) disable iff (!rst_n) place_take_due |-> node_state(
      place_take_due_node, place_take_wheel
  ) == NODE_DUE);

  // WALKED NODES
  // The table is kept here as a set of held Alloc-IDs with the node each one's walk read, so a
  // lookup is answered from what the walk read and not from the entry.
  localparam int unsigned HELD_W = $clog2(DUE_DEPTH + 1);

  node_t walked_node[NUM_PORTS][ALLOCS_PER_PORT];
  logic [ALLOCS_PER_PORT-1:0] held[NUM_PORTS];
  logic [NUM_PORTS-1:0][HELD_W-1:0] held_count;
  logic [HELD_W-1:0] held_total;
  logic fill_room;
  logic fill_again;

  always_comb begin
    held_total = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) held_total += held_count[port];
  end

  assign fill_room  = 32'(held_total) < DUE_DEPTH;
  assign fill_again = held[due_fill_port][due_fill_local];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) held[port] <= '0;
      held_count <= '0;
    end else begin
      if (due_drop) begin
        held[due_drop_port] <= '0;
        held_count[due_drop_port] <= '0;
      end
      if (due_forget && held[due_forget_port][due_forget_local]) begin
        held[due_forget_port][due_forget_local] <= 1'b0;
        held_count[due_forget_port] <= held_count[due_forget_port] - 1'b1;
      end
      if (due_take && due_take_hit) begin
        held[due_take_port][due_take_local] <= 1'b0;
        held_count[due_take_port] <= held_count[due_take_port] - 1'b1;
      end
      if (due_fill && fill_room) begin
        held[due_fill_port][due_fill_local] <= 1'b1;
        held_count[due_fill_port] <= held_count[due_fill_port] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (due_fill) walked_node[due_fill_port][due_fill_local] <= due_fill_node;
  end

  due_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) due_fill |-> due_fill_free == fill_room);

  due_fill_unique :
  assert property (@(posedge clk) disable iff (!rst_n) due_fill |-> !fill_again);

  due_take_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    due_take |-> due_take_hit == held[due_take_port][due_take_local]);

  lookup_matches_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_matches));

  // NODE LOOKUP
  // The table is matched in the cycle after the request, so the expected answer is taken from the
  // held set of that cycle.
  typedef struct packed {
    node_service_t fixed_service;
    service_e service;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
  } lookup_fields_t;

  logic lookup_step;
  logic [PORT_W-1:0] lookup_port;
  logic [LOCAL_W-1:0] lookup_local;
  logic lookup_answer;
  logic lookup_hit;
  lookup_fields_t lookup_fields;
  /* verilator lint_off UNUSEDSIGNAL */  // only the answer's fields are compared
  node_t lookup_walked;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_step   <= 1'b0;
      lookup_answer <= 1'b0;
    end else begin
      lookup_step   <= lookup_req_valid;
      lookup_answer <= lookup_step;
    end
  end

  assign lookup_walked = walked_node[lookup_port][lookup_local];

  always_ff @(posedge clk) begin
    lookup_port <= lookup_req_port;
    lookup_local <= lookup_req_local;
    lookup_hit <= held[lookup_port][lookup_local];
    lookup_fields <= '{
        fixed_service: lookup_walked.fixed_service,
        service: lookup_walked.service,
        si_max: lookup_walked.si_max,
        offset: lookup_walked.offset,
        range: lookup_walked.range
    };
  end

  lookup_answered_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid == lookup_answer);

  lookup_hit_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_rsp_valid |-> lookup_rsp_hit == lookup_hit);

  lookup_hit_as_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_rsp_valid && lookup_rsp_hit |-> lookup_rsp_fields == LOOKUP_FIELDS_W'(lookup_fields));

  // Occupancy of the table, printed with +cal_due_stats. Every refused fill and every new highest
  // occupancy is printed as it happens, because a failing test ends without the final summary.
  logic print_stats;
  longint fills;
  longint fills_refused;
  longint lookups;
  longint lookup_hits;
  int unsigned most_held;

  initial print_stats = $test$plusargs("cal_due_stats");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fills <= 0;
      fills_refused <= 0;
      lookups <= 0;
      lookup_hits <= 0;
      most_held <= 0;
    end else begin
      if (due_fill) fills <= fills + 1;
      if (due_fill && !fill_room) fills_refused <= fills_refused + 1;
      if (lookup_rsp_valid) lookups <= lookups + 1;
      if (lookup_rsp_valid && lookup_rsp_hit) lookup_hits <= lookup_hits + 1;
      if (32'(held_total) > most_held) most_held <= 32'(held_total);
    end
  end

  always @(posedge clk) begin
    if (rst_n && print_stats) begin
      if (due_fill && !fill_room) begin
        $display(
            "sgn_cal_chk: table full at %0t, walked node of port %0d Alloc-ID %0d refused (%0d of %0d fills)",
            $time, due_fill_port, due_fill_local, fills_refused + 1, fills + 1);
      end
      if (32'(held_total) > most_held) begin
        $display("sgn_cal_chk: walked-node table holds %0d nodes at %0t, the most so far",
                 held_total, $time);
      end
    end
  end

  final begin
    if (print_stats) begin
      $display(
          "sgn_cal_chk: walked-node table of %0d entries: %0d fills, %0d refused when full, at most %0d held, %0d lookups, %0d hits",
          DUE_DEPTH, fills, fills_refused, most_held, lookups, lookup_hits);
    end
  end

  // DRAIN RATE
  // Printed with +cal_drain_stats: inserts linked per cycle of the drain mode and per cycle with an
  // insert queued, the cycles that queued inserts waited while other work held the banks, and the
  // write-backs of the word cache and held node and the old tails rewritten.
  logic print_drain;
  longint drain_cycles;
  longint drain_queued_cycles;
  longint walk_waits;
  longint other_waits;
  longint links;
  longint write_backs[3];
  int unsigned deepest;

  initial print_drain = $test$plusargs("cal_drain_stats");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_cycles <= 0;
      drain_queued_cycles <= 0;
      walk_waits <= 0;
      other_waits <= 0;
      links <= 0;
      write_backs <= '{default: 0};
      deepest <= 0;
    end else begin
      if (draining) drain_cycles <= drain_cycles + 1;
      if (draining && (queue_count != '0)) drain_queued_cycles <= drain_queued_cycles + 1;
      if (!draining && (queue_count != '0) && walking) walk_waits <= walk_waits + 1;
      if (!draining && (queue_count != '0) && !walking) other_waits <= other_waits + 1;
      if (place_retire) links <= links + 1;
      for (int unsigned kind = 0; kind < 3; kind++) begin
        if (place_write_backs[kind]) write_backs[kind] <= write_backs[kind] + 1;
      end
      if (32'(queue_count) > deepest) deepest <= 32'(queue_count);
    end
  end

  final begin
    if (print_drain) begin
      $display(
          "sgn_cal_chk: drain linked %0d inserts in %0d drain cycles (%.2f each), %0d of them with an insert queued (%.2f each), queued inserts held %0d cycles by walks and %0d by commits, reads and mode changes, deepest queue %0d",
          links, drain_cycles, (links == 0) ? 0.0 : real'(drain_cycles) / real'(links),
          drain_queued_cycles, (links == 0) ? 0.0 : real'(drain_queued_cycles) / real'(links),
          walk_waits, other_waits, deepest);
      $display(
          "sgn_cal_chk: placement wrote the word cache back %0d times and the held node %0d times, and rewrote %0d old tails",
          write_backs[2], write_backs[1], write_backs[0]);
    end
  end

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
  // A walk empties its own slots in order and relinks an SImin event into the slot it is walking,
  // one it has walked or one past its last. Only a target more than a turn past the frame walked,
  // as after a tick numbered far behind, can fall in a slot that the walk has still to read, and
  // the walk then finds the event there again.
  logic [31:0] relink_ahead;

  assign relink_ahead = 32'(SLOT_W'(relink_slot - walked_slot));

  walk_relinks_outside_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && relink_write |-> relink_ahead <= 32'(slots_done) || relink_ahead >= 32'(walked_count)
      || 32'(FRAME_W'(relink_target - walk_frame)) > WHEEL_SLOTS);

  // An SImin event is linked again only when the frame walked is before its target, so a target
  // exactly 2^15 frames on, or one that the list frame has not reached but the walked frame has
  // passed, fires.
  walk_relinks_only_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && relink_write |-> frame_before(walk_frame, relink_target));

  // A walk passes slots over only after it has come round to every slot that the last such walk
  // passed over, so a stamp is never more than one turn short.
  walk_debt_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_slot_done && wheel[walked_port].debt
      |-> slot_distance(walk_slot, wheel[walked_port].slot) == STAMP_W'(1));

  walk_stays_on_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && (req.word[0].enable || req.word[1].enable)
      |-> (!req.word[0].enable || req.word[0].port == walked_port)
        && (!req.word[1].enable || req.word[1].port == walked_port));

  // The scrub is the only SImax node write of a walk, and it writes a node back as due and
  // aged.
  walk_writes_due_nodes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && req.node.enable && req.node.write
      |-> (req.node.data.state == NODE_DUE) && req.node.data.aged
        && (req.node.port == walked_port));

  walk_writes_simin_only_to_relink_or_unlink :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && req.min_node.enable && req.min_node.write |-> relink_write || unlink_write);

  // Every SImin node that the walk reads leaves its list. Unless the walk links it again, it is
  // written back unlinked in the cycle its data returns, fired or dead, so no stamp can make it
  // read as linked again.
  logic [1:0] min_read;
  logic [1:0][LOCAL_W-1:0] min_read_local;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      min_read <= '0;
    end else begin
      min_read <= {min_read[0], walking && req.min_node.enable && !req.min_node.write};
    end
    min_read_local <= {min_read_local[0], req.min_node.addr};
  end

  walk_unlinks_every_simin :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking && min_read[1] && !walk_relink
      |-> req.min_node.enable && req.min_node.write && (req.min_node.port == walked_port)
        && (req.min_node.addr == min_read_local[1]) && !req.min_node.data.linked);

  drain_links :
  assert property (@(posedge clk) disable iff (!rst_n)
    draining && req.node.enable && req.node.write
      |-> (req.node.data.state == NODE_LINKED) && !req.node.data.aged);

  drain_links_simin :
  assert property (@(posedge clk) disable iff (!rst_n)
    draining && req.min_node.enable && req.min_node.write
      |-> req.min_node.data.linked && req.min_node.data.live);

  // NODE BYTES
  // A statistics read starts only on a quiet port and holds the calendar until it is released.
  read_on_quiet_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_start |-> !inserts_pending[read_port] && !words_open && !ports_committing[read_port]);

  read_holds_calendar :
  assert property (@(posedge clk) disable iff (!rst_n)
    reading && !read_release |=> reading);

  read_changes_no_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
    reading |-> !req.node.write && !req.min_node.write && !req.word[0].write && !req.word[1].write);

  merge_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> committing);

  merge_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_valid && !merge_ready |=> merge_valid);

endmodule
