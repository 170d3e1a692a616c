// Placement pipeline: drains the insert queue, books a slot, links the event and writes the node.
module sgn_cal_place
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
#(
    localparam int unsigned MISS_COUNT_W = $clog2(MISS_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0][BYTES_W-1:0] budget,
    input wheel_t [NUM_PORTS-1:0] wheel,

    // INSERT QUEUE
    input  logic                             drain,       // the calendar drains the queue
    input  logic                             head_valid,
    input  insert_entry_t                    head,
    output logic                             pop,
    input  logic                             keep_ready,  // node bytes of the head read
    input  logic          [NODE_BYTES_W-1:0] keep_bytes,
    input  logic          [MISS_COUNT_W-1:0] miss_count,

    // COMMIT OPERATIONS
    input  logic      op_valid,
    output logic      op_ready,
    input  place_op_t op,

    // RAMS
    output ram_req_t req,
    input  ram_rsp_t rsp,

    // WALKED NODES
    output logic  due_take,
    input  logic  due_looked,   // the answer belongs to the queue head
    input  logic  due_present,
    input  node_t due_node,

    // RESULTS
    output logic                 retire,
    output logic [   PORT_W-1:0] retire_port,
    output logic                 miss,
    output logic [   PORT_W-1:0] miss_port,
    output logic [  LOCAL_W-1:0] miss_local,
    output logic [NUM_PORTS-1:0] over_budget,  // booked a slot past the budget
    output logic                 busy
);

  localparam int unsigned PAIRS = CANDIDATES * (CANDIDATES - 1) / 2;

  // An operation enters every third cycle. It reads its own node and the one or two slot words
  // of its window, and writes in its choose stage, which is never a cycle in which another
  // operation enters. The slot word last linked into stays in the word cache, and the SImax node
  // last linked is held until the next SImax link of the port is known, so a run of inserts into
  // one slot writes each node once with both links and the slot word once. An operation that
  // reads a word or node in the cycle before it is written takes it from the write record.
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [LOCAL_W-1:0] tail;
    logic [LOCAL_W-1:0] next;
  } fix_t;

  typedef enum logic [2:0] {
    FIX_IDLE,
    FIX_READ,
    FIX_WAIT,
    FIX_TAKE,
    FIX_WRITE
  } fix_state_e;

  // Entry register
  logic                                          load;
  logic                                          drain_load;
  logic                                          entry_valid;
  logic                                          entry_due;
  node_t                                         entry_due_node;
  place_op_t                                     entry_op;
  logic                                          issue;
  logic                                          due_hit;

  // Request in the bank registers
  logic                                          read_valid;
  logic                                          read_due;
  node_t                                         read_due_node;
  place_op_t                                     read_op;
  wheel_t                                        read_wheel;
  logic        [    SLOT_W-1:0]                  read_from;  // before the first walk
  logic                                          read_book;
  logic                                          read_over_budget;
  logic        [   BYTES_W-1:0]                  read_limit;
  logic        [WORD_BANKS-1:0][BANK_ADDR_W-1:0] read_addr;

  // Read data arriving
  logic                                          take_valid;
  logic                                          take_due;
  node_t                                         take_due_node;
  place_op_t                                     take_op;
  wheel_t                                        take_wheel;
  logic        [    SLOT_W-1:0]                  take_from;
  logic                                          take_book;
  logic                                          take_over_budget;
  logic        [   BYTES_W-1:0]                  take_limit;
  logic        [WORD_BANKS-1:0][BANK_ADDR_W-1:0] take_addr;

  logic                                          s1_valid;
  place_op_t                                     s1_op;
  wheel_t                                        s1_wheel;
  logic        [    SLOT_W-1:0]                  s1_from;
  logic                                          s1_book;  // placement books its slot
  logic                                          s1_over_budget;
  logic        [   BYTES_W-1:0]                  s1_limit;
  node_t                                         s1_node;
  min_node_t                                     s1_min_node;
  slot_word_t  [WORD_BANKS-1:0]                  s1_words;

  logic                                          s2_valid;
  logic        [   STAMP_W-1:0]                  s2_count;
  logic        [    SLOT_W-1:0]                  s2_from;  // slot walked last
  place_kind_e                                   s2_kind;
  logic        [    PORT_W-1:0]                  s2_port;
  logic        [   LOCAL_W-1:0]                  s2_local;
  logic        [   FRAME_W-1:0]                  s2_base;
  service_e                                      s2_service;
  node_t                                         s2_template;
  logic                                          s2_apply;
  logic                                          s2_min_update;
  logic                                          s2_miss;
  logic                                          s2_book;
  node_t                                         s2_node;
  min_node_t                                     s2_min_node;
  logic        [CANDIDATES-1:0]                  s2_fit;
  logic        [CANDIDATES-1:0]                  s2_in_window;
  logic        [     PAIRS-1:0]                  s2_not_above;
  logic        [CANDIDATES-1:0][     BOOK_W-1:0] s2_sum;
  logic        [CANDIDATES-1:0][     SLOT_W-1:0] s2_slots;
  slot_word_t  [WORD_BANKS-1:0]                  s2_words;

  // Word cache
  logic                                          cache_valid;
  logic        [    PORT_W-1:0]                  cache_port;
  logic        [    WORD_W-1:0]                  cache_word;
  slot_word_t                                    cache_data;

  // Held SImax node, the tail of its list
  logic                                          held_valid;
  logic        [    PORT_W-1:0]                  held_port;
  logic        [   LOCAL_W-1:0]                  held_local;
  node_t                                         held_data;

  // Writes of the last cycle
  logic                                          written_node;
  logic        [    PORT_W-1:0]                  written_node_port;
  logic        [   LOCAL_W-1:0]                  written_node_local;
  node_t                                         written_node_data;
  logic                                          written_min_node;
  logic        [    PORT_W-1:0]                  written_min_port;
  logic        [   LOCAL_W-1:0]                  written_min_local;
  min_node_t                                     written_min_data;
  logic                                          written_word;
  logic        [    PORT_W-1:0]                  written_word_port;
  logic        [    WORD_W-1:0]                  written_word_index;
  slot_word_t                                    written_word_data;

  // Old tails whose next link is rewritten
  fix_state_e                                    fix_state;
  logic        [           1:0]                  fix_valid;
  fix_t        [           1:0]                  fix_entry;
  node_t                                         fix_data;
  logic                                          fix_busy;
  logic                                          fix_push;
  fix_t                                          fix_new;
  logic                                          fix_read;
  logic                                          fix_write;

  logic                                          stages_busy;
  logic                                          node_write;
  logic                                          held_flush;
  logic                                          word_flush;

  assign fix_busy = fix_valid != '0;
  assign issue = entry_valid && !read_valid && !take_valid && !s2_valid && !fix_busy;
  assign stages_busy = entry_valid || read_valid || take_valid || s1_valid || s2_valid;
  assign busy = stages_busy || cache_valid || held_valid || fix_busy;

  // DRAIN
  // An insert is built from the queue head into the entry register, and the queue is popped and
  // the walked node taken when the entry issues. The head and the table's answer therefore stay
  // those of the entry until its issue, and the next head is looked up while the entry is on its
  // way, so an insert still enters every third cycle.
  place_op_t drain_op;
  logic keep_wait;
  logic drain_room;

  always_comb begin
    drain_op = '0;
    drain_op.port = head.port;
    drain_op.local_index = head.local_index;
    drain_op.list_frame = head.list_frame;
    drain_op.booking = head.booking;
    drain_op.service = head.service;
    drain_op.node.state = NODE_LINKED;
    drain_op.node.prev_service = head.list_frame;
    drain_op.node.deadline = frame_add(head.list_frame, head.si_max);
    drain_op.node.booked = head.booking;
    drain_op.node.si_max = head.si_max;
    drain_op.node.offset = head.offset;
    drain_op.node.range = head.range;
    drain_op.node.service = head.service;
    drain_op.node.fixed_service = head.fixed_service;
    drain_op.node.fixed_service.keep_granted = 1'b0;
    if (head.fixed_service.keep_granted) begin
      drain_op.node.fixed_service.granted = due_present ? due_node.fixed_service.granted
          : keep_bytes;
    end
    case (head.kind)
      INSERT_SERVED: begin
        drain_op.kind   = PLACE_SERVED;
        drain_op.base   = frame_add(head.list_frame, head.offset);
        drain_op.window = head.range;
      end
      INSERT_CARRY: begin
        drain_op.kind = PLACE_CARRY;
        drain_op.base = head.list_frame + 1'b1;
      end
      default: begin
        drain_op.kind = PLACE_SI_MIN;
        drain_op.base = frame_add(head.list_frame, head.si_min);
      end
    endcase
  end

  // An insert enters only with room for its own miss and those of the inserts ahead of it. The
  // one in its choose stage pushes its miss in this cycle, and the one behind it has still to.
  assign keep_wait = (head.kind == INSERT_SERVED) && head.fixed_service.keep_granted
      && !due_present && !keep_ready;
  assign drain_room = 32'(miss_count) + 32'(miss) + 32'(read_valid || take_valid || s1_valid)
      < MISS_DEPTH;
  assign drain_load = drain && head_valid && due_looked && !entry_valid && drain_room && !keep_wait;
  assign op_ready = !entry_valid;
  assign load = drain_load || (op_valid && !entry_valid);
  assign pop = issue && (entry_op.kind != PLACE_COMMIT);

  // ENTRY REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= load || (entry_valid && !issue);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      entry_op <= drain_load ? drain_op : op;
      entry_due <= drain_load && due_present;
      entry_due_node <= due_node;
    end
  end

  // STAGE 0: READ NODE AND SLOT WORDS
  logic [WORD_W-1:0] base_word;
  logic [WORD_W-1:0] next_word;
  logic [WORD_BANKS-1:0][BANK_ADDR_W-1:0] word_addr;
  logic [WORD_BANKS-1:0] word_read;
  logic spans_words;
  logic [FRAME_W-1:0] walked_frame;

  // An SImax insert takes its node as the walk read it, and reads the RAM only when the walked
  // nodes had no room for it.
  assign due_take = issue && ((entry_op.kind == PLACE_SERVED) || (entry_op.kind == PLACE_CARRY));
  assign due_hit = due_take && entry_due;

  // A stamp counts the slots from the port's last visit to the slot linked, so it is never more
  // than a turn ahead. A port that has not walked since reset walks the list frame of a commit
  // next and has walked that of an insert.
  assign walked_frame = (entry_op.kind == PLACE_COMMIT) ? entry_op.list_frame - 1'b1
      : entry_op.list_frame;
  assign base_word = word_of(slot_of(entry_op.base));
  assign next_word = base_word + 1'b1;

  // The word after the base is read only when the window runs into it. Candidates outside the
  // window never take part in the choice, so the unread bank's data is not looked at.
  assign spans_words = (32'(lane_of(
      slot_of(entry_op.base)
  )) + 32'(entry_op.window)) >= SLOTS_PER_WORD;

  // A word held in the word cache is not read. The capture stage finds it in the cache, or in the
  // write record when the operation ahead links another word and evicts it.
  logic [WORD_BANKS-1:0] word_cached;

  always_comb begin
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      word_read[bank] = (bank_of(base_word) == bank[0]) || spans_words;
      word_addr[bank] = bank_addr_of((bank_of(base_word) == bank[0]) ? base_word : next_word);
      word_cached[bank] = cache_valid && (cache_port == entry_op.port)
          && (cache_word == WORD_W'({word_addr[bank], bank[0]}));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      take_valid <= 1'b0;
    end else begin
      read_valid <= issue;
      take_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_op <= entry_op;
      read_due <= due_hit;
      read_due_node <= entry_due_node;
      read_wheel <= wheel[entry_op.port];
      read_from <= slot_of(walked_frame);
      read_book <= (entry_op.kind == PLACE_SERVED) || (entry_op.kind == PLACE_COMMIT);
      read_addr <= word_addr;
      {read_over_budget, read_limit} <= {1'b0, budget[entry_op.port]} - {1'b0, entry_op.booking};
    end
    if (read_valid) begin
      take_op <= read_op;
      take_due <= read_due;
      take_due_node <= read_due_node;
      take_wheel <= read_wheel;
      take_from <= read_from;
      take_book <= read_book;
      take_addr <= read_addr;
      take_over_budget <= read_over_budget;
      take_limit <= read_limit;
    end
  end

  // CAPTURE READ DATA
  logic forward_held;
  logic forward_node;
  logic forward_min_node;
  logic [WORD_BANKS-1:0][WORD_W-1:0] take_word;
  logic [WORD_BANKS-1:0] forward_cache;
  logic [WORD_BANKS-1:0] forward_word;
  node_t take_node;

  assign forward_held = held_valid && (held_port == take_op.port)
      && (held_local == take_op.local_index);
  assign forward_node = written_node && (written_node_port == take_op.port)
      && (written_node_local == take_op.local_index);
  assign forward_min_node = written_min_node && (written_min_port == take_op.port)
      && (written_min_local == take_op.local_index);
  always_comb begin
    if (take_due) take_node = take_due_node;
    else if (forward_held) take_node = held_data;
    else if (forward_node) take_node = written_node_data;
    else take_node = rsp.node;
  end

  always_comb begin
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      take_word[bank] = WORD_W'({take_addr[bank], bank[0]});
      forward_cache[bank] = cache_valid && (cache_port == take_op.port)
          && (cache_word == take_word[bank]);
      forward_word[bank] = written_word && (written_word_port == take_op.port)
          && (written_word_index == take_word[bank]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      s1_op <= take_op;
      s1_wheel <= take_wheel;
      s1_from <= take_from;
      s1_book <= take_book;
      s1_over_budget <= take_over_budget;
      s1_limit <= take_limit;
      s1_node <= take_node;
      s1_node.state <= node_state(take_node, take_wheel);
      s1_min_node <= forward_min_node ? written_min_data : rsp.min_node;
      for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
        if (forward_cache[bank]) s1_words[bank] <= cache_data;
        else if (forward_word[bank]) s1_words[bank] <= written_word_data;
        else s1_words[bank] <= rsp.word[bank];
      end
    end
  end

  // STAGE 1: COMPARE CANDIDATES
  logic [CANDIDATES-1:0][BOOK_W-1:0] value;
  logic [CANDIDATES-1:0] fit;
  logic [CANDIDATES-1:0] in_window;
  logic [PAIRS-1:0] not_above;
  logic [CANDIDATES-1:0][BOOK_W-1:0] sum;
  logic [CANDIDATES-1:0][SLOT_W-1:0] cand_slot;
  logic apply;
  logic min_update;
  logic carry_miss;
  logic late_miss;

  always_comb begin
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      logic [WORD_W-1:0] cand_word;
      cand_slot[cand] = slot_of(s1_op.base) + SLOT_W'(cand);
      cand_word = word_of(cand_slot[cand]);
      value[cand] = s1_words[bank_of(cand_word)][lane_of(cand_slot[cand])].booked;
      in_window[cand] = cand <= 32'(s1_op.window);
      fit[cand] = in_window[cand] && s1_book && !s1_over_budget
          && (value[cand] <= BOOK_W'(s1_limit));
      sum[cand] = value[cand] + BOOK_W'(s1_op.booking);
    end
  end

  // One comparison per pair of candidates, so the least booked is found in the next stage
  // without a comparison tree.
  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned first = 0; first < CANDIDATES; first++) begin
      for (int unsigned second = first + 1; second < CANDIDATES; second++) begin
        not_above[pair] = value[first] <= value[second];
        pair++;
      end
    end
  end

  always_comb begin
    case (s1_op.kind)
      PLACE_SERVED, PLACE_CARRY: apply = s1_node.state == NODE_DUE;
      PLACE_SI_MIN: apply = s1_min_node.active;
      default: apply = 1'b1;
    endcase
    min_update = (s1_op.kind == PLACE_SI_MIN) && min_linked(s1_min_node, s1_wheel);
    carry_miss = (s1_op.kind == PLACE_CARRY) && apply && !s1_node.missed &&
        (s1_node.aged || frame_at_or_before(s1_node.deadline, s1_op.list_frame));

    // A service after the deadline, as after a skipped job or a tick jump, still counts its miss
    late_miss = (s1_op.kind == PLACE_SERVED) && apply && !s1_node.missed && (s1_node.aged ||
        frame_before(s1_node.deadline, s1_op.list_frame));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_kind       <= s1_op.kind;
      s2_count      <= s1_wheel.count;
      s2_from       <= s1_wheel.started ? s1_wheel.slot : s1_from;
      s2_port       <= s1_op.port;
      s2_local      <= s1_op.local_index;
      s2_base       <= s1_op.base;
      s2_service    <= s1_op.service;
      s2_template   <= s1_op.node;
      s2_apply      <= apply;
      s2_min_update <= min_update;
      s2_miss       <= carry_miss || late_miss;
      s2_book       <= s1_book;
      s2_node       <= s1_node;
      s2_min_node   <= s1_min_node;
      s2_fit        <= fit;
      s2_in_window  <= in_window;
      s2_not_above  <= not_above;
      s2_sum        <= sum;
      s2_slots      <= cand_slot;
      s2_words      <= s1_words;
    end
  end

  // STAGE 2: CHOOSE, BOOK AND LINK
  logic [CANDIDATES-1:0] least;
  logic [RANGE_W-1:0] pick;
  logic [SLOT_W-1:0] chosen_slot;
  logic [WORD_W-1:0] chosen_word;
  logic [LANE_W-1:0] chosen_lane;
  /* verilator lint_off UNUSEDSIGNAL */  // the booking and head come from the word
  slot_t old_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_word_t linked_word;
  node_t node_new;
  min_node_t min_node_new;
  logic link;
  logic link_max;
  logic hit;
  logic tail_held;
  logic min_node_write;

  // First candidate that fits the budget, else the least booked, the first one on ties.
  always_comb begin
    int unsigned pair;
    pair  = 0;
    least = s2_in_window;
    for (int unsigned first = 0; first < CANDIDATES; first++) begin
      for (int unsigned second = first + 1; second < CANDIDATES; second++) begin
        if (s2_in_window[second] && !s2_not_above[pair]) least[first] = 1'b0;
        if (s2_in_window[first] && s2_not_above[pair]) least[second] = 1'b0;
        pair++;
      end
    end

    pick = '0;
    if (s2_fit != '0) begin
      for (int cand = CANDIDATES - 1; cand >= 0; cand--) begin
        if (s2_fit[cand]) pick = RANGE_W'(cand);
      end
    end else begin
      for (int cand = CANDIDATES - 1; cand >= 0; cand--) begin
        if (least[cand]) pick = RANGE_W'(cand);
      end
    end
  end

  assign chosen_slot = s2_slots[pick];
  assign chosen_word = word_of(chosen_slot);
  assign chosen_lane = lane_of(chosen_slot);
  assign old_lane = s2_words[bank_of(chosen_word)][chosen_lane];

  assign link = s2_valid && s2_apply && !s2_min_update;
  assign link_max = link && (s2_kind != PLACE_SI_MIN);
  assign hit = cache_valid && (cache_port == s2_port) && (cache_word == chosen_word);
  assign tail_held = held_valid && (held_port == s2_port) && old_lane.max_valid
      && (old_lane.max_tail == held_local);
  assign min_node_write = s2_valid && s2_apply && (s2_kind == PLACE_SI_MIN);

  always_comb begin
    linked_word = s2_words[bank_of(chosen_word)];
    if (s2_book) linked_word[chosen_lane].booked = s2_sum[pick];
    if (s2_kind == PLACE_SI_MIN) begin
      linked_word[chosen_lane].min_valid = 1'b1;
      linked_word[chosen_lane].min_head  = s2_local;
    end else begin
      if (!old_lane.max_valid) linked_word[chosen_lane].max_head = s2_local;
      linked_word[chosen_lane].max_valid = 1'b1;
      linked_word[chosen_lane].max_tail  = s2_local;
    end
  end

  always_comb begin
    node_new = s2_template;
    case (s2_kind)
      PLACE_SERVED: node_new.fixed_like = s2_node.fixed_like;
      PLACE_CARRY: begin
        node_new        = s2_node;
        node_new.state  = NODE_LINKED;
        node_new.carry  = 1'b1;
        node_new.missed = s2_node.missed || s2_miss;
        node_new.aged   = 1'b0;
        node_new.booked = '0;
      end
      default:      ;
    endcase
    node_new.slot  = chosen_slot;
    node_new.stamp = s2_count + slot_distance(chosen_slot, s2_from);
    node_new.prev  = old_lane.max_valid ? old_lane.max_tail : '0;
    node_new.next  = '0;
  end

  always_comb begin
    min_node_new = s2_min_node;
    min_node_new.live = 1'b1;
    min_node_new.service = s2_service;
    min_node_new.target = s2_base;
    if (!s2_min_update) begin
      min_node_new.linked = 1'b1;
      min_node_new.stamp = s2_count + slot_distance(slot_of(s2_base), s2_from);
      min_node_new.next_valid = old_lane.min_valid;
      min_node_new.next = old_lane.min_head;
    end
  end

  assign miss = s2_valid && s2_miss;
  assign miss_port = s2_port;
  assign miss_local = s2_local;
  assign retire = s2_valid && (s2_kind != PLACE_COMMIT);
  assign retire_port = s2_port;

  // No candidate fits, so the slot taken ends up booked past the budget.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_over_budget
    assign over_budget[port] = link && s2_book && (s2_fit == '0) && (s2_port == PORT_W'(port));
  end

  // HELD NODE
  // The held node is written when the next SImax link of the port is chosen, with that node as
  // its next link when the two share a slot. Otherwise the old tail of the slot gets its next
  // link from a read and a write of its own.
  node_t held_out;

  assign node_write = (link_max && held_valid) || held_flush;
  assign held_flush = held_valid && !stages_busy && !fix_busy;
  assign fix_push = link_max && old_lane.max_valid && !tail_held;
  assign fix_new = '{port: s2_port, tail: old_lane.max_tail, next: s2_local};

  always_comb begin
    held_out = held_data;
    if (link_max && tail_held) held_out.next = s2_local;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (link_max) begin
      held_valid <= 1'b1;
    end else if (held_flush) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (link_max) begin
      held_port  <= s2_port;
      held_local <= s2_local;
      held_data  <= node_new;
    end
  end

  // OLD TAILS
  // A rewrite holds back new operations, so only the choose stage of the one already on its way
  // competes for the node RAM.
  assign fix_read  = (fix_state == FIX_READ) && !node_write;
  assign fix_write = (fix_state == FIX_WRITE) && !node_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fix_state <= FIX_IDLE;
      fix_valid <= '0;
    end else begin
      case (fix_state)
        FIX_IDLE: if (fix_valid[0]) fix_state <= FIX_READ;
        FIX_READ: if (fix_read) fix_state <= FIX_WAIT;
        FIX_WAIT: fix_state <= FIX_TAKE;
        FIX_TAKE: fix_state <= FIX_WRITE;
        default:  if (fix_write) fix_state <= FIX_IDLE;
      endcase
      if (fix_write) begin
        fix_valid <= {1'b0, fix_valid[1]} | (fix_push ? {fix_valid[1], !fix_valid[1]} : 2'b00);
      end else if (fix_push) begin
        fix_valid <= {fix_valid[0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fix_write) begin
      fix_entry[0] <= fix_valid[1] ? fix_entry[1] : fix_new;
      fix_entry[1] <= fix_new;
    end else if (fix_push) begin
      if (fix_valid[0]) fix_entry[1] <= fix_new;
      else fix_entry[0] <= fix_new;
    end
    if (fix_state == FIX_TAKE) begin
      fix_data <= rsp.node;
      fix_data.next <= fix_entry[0].next;
    end
  end

  // WORD CACHE
  assign word_flush = cache_valid && !stages_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_valid <= 1'b0;
    end else if (link) begin
      cache_valid <= 1'b1;
    end else if (word_flush) begin
      cache_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (link) begin
      cache_port <= s2_port;
      cache_word <= chosen_word;
      cache_data <= linked_word;
    end
  end

  // WRITE RECORD
  logic word_write;

  assign word_write = (link && !hit && cache_valid) || word_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_node     <= 1'b0;
      written_min_node <= 1'b0;
      written_word     <= 1'b0;
    end else begin
      written_node     <= node_write || fix_write;
      written_min_node <= min_node_write;
      written_word     <= word_write;
    end
  end

  always_ff @(posedge clk) begin
    if (node_write) begin
      written_node_port  <= held_port;
      written_node_local <= held_local;
      written_node_data  <= held_out;
    end else if (fix_write) begin
      written_node_port  <= fix_entry[0].port;
      written_node_local <= fix_entry[0].tail;
      written_node_data  <= fix_data;
    end
    if (min_node_write) begin
      written_min_port  <= s2_port;
      written_min_local <= s2_local;
      written_min_data  <= min_node_new;
    end
    if (word_write) begin
      written_word_port  <= cache_port;
      written_word_index <= cache_word;
      written_word_data  <= cache_data;
    end
  end

  // RAM REQUESTS
  always_comb begin
    req = '0;

    // Stage 0 reads
    req.node.enable = due_take && !due_hit;
    req.node.port = entry_op.port;
    req.node.addr = entry_op.local_index;
    req.min_node.enable = issue && (entry_op.kind == PLACE_SI_MIN);
    req.min_node.port = entry_op.port;
    req.min_node.addr = entry_op.local_index;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      req.word[bank].enable = issue && word_read[bank] && !word_cached[bank];
      req.word[bank].port   = entry_op.port;
      req.word[bank].addr   = word_addr[bank];
    end

    // Held node, or an old tail with its new next link
    if (node_write) begin
      req.node.enable = 1'b1;
      req.node.write  = 1'b1;
      req.node.port   = held_port;
      req.node.addr   = held_local;
      req.node.data   = held_out;
    end else if (fix_read || fix_write) begin
      req.node.enable = 1'b1;
      req.node.write  = fix_write;
      req.node.port   = fix_entry[0].port;
      req.node.addr   = fix_entry[0].tail;
      req.node.data   = fix_data;
    end

    // Own SImin node
    if (min_node_write) begin
      req.min_node.enable = 1'b1;
      req.min_node.write  = 1'b1;
      req.min_node.port   = s2_port;
      req.min_node.addr   = s2_local;
      req.min_node.data   = min_node_new;
    end

    // Cached word, written back when another word is linked into or the pipeline empties
    if (word_write) begin
      req.word[bank_of(cache_word)].enable = 1'b1;
      req.word[bank_of(cache_word)].write  = 1'b1;
      req.word[bank_of(cache_word)].port   = cache_port;
      req.word[bank_of(cache_word)].addr   = bank_addr_of(cache_word);
      req.word[bank_of(cache_word)].data   = cache_data;
    end
  end

endmodule
