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
    input  logic  due_steady,   // no other change of the table or its key in this cycle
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
  localparam int unsigned WRITE_BACK_DELAY = 8;  // idle drain cycles before a write-back
  localparam int unsigned IDLE_W = $clog2(WRITE_BACK_DELAY + 1);

  // An operation issues only in a cycle with no operation in the pick stage, so operations issue
  // every second cycle, the pick stage writes in the cycles between, and no RAM is read and written
  // in one cycle. An operation reads its own node and the one or two slot words of its window,
  // captures and compares them two cycles later and links in the cycle after. The slot word last
  // linked into stays in the word cache, and the SImax node last linked is held until the next
  // SImax link of the port is known, so a run of inserts into one slot writes each node once with
  // both links and the slot word once. The operation behind another reads in the cycle the other
  // links, before that write lands, so its capture takes the word or node from the write record,
  // the word cache or the held node.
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
  logic                                          entry_due;  // walked node taken
  node_t                                         entry_due_node;
  place_op_t                                     entry_op;
  logic                                          entry_max;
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
  logic                                          take_book;  // placement books its slot
  logic                                          take_over_budget;
  logic        [   BYTES_W-1:0]                  take_limit;
  logic        [WORD_BANKS-1:0][BANK_ADDR_W-1:0] take_addr;

  logic                                          pick_valid;
  logic        [   STAMP_W-1:0]                  pick_count;
  logic        [    SLOT_W-1:0]                  pick_from;  // slot walked last
  place_kind_e                                   pick_kind;
  logic        [    PORT_W-1:0]                  pick_port;
  logic        [   LOCAL_W-1:0]                  pick_local;
  logic        [   FRAME_W-1:0]                  pick_base;
  service_e                                      pick_service;
  node_t                                         pick_template;
  logic                                          pick_apply;
  logic                                          pick_min_update;
  logic                                          pick_miss;
  logic                                          pick_book;
  node_t                                         pick_node;
  min_node_t                                     pick_min_node;
  logic        [CANDIDATES-1:0]                  pick_fit;
  logic        [CANDIDATES-1:0]                  pick_in_window;
  logic        [     PAIRS-1:0]                  pick_not_above;
  logic        [CANDIDATES-1:0][     BOOK_W-1:0] pick_sum;
  logic        [CANDIDATES-1:0][     SLOT_W-1:0] pick_slots;
  slot_word_t  [WORD_BANKS-1:0]                  pick_words;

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
  logic                                          node_read;
  logic                                          node_write;
  logic                                          held_flush;
  logic                                          word_flush;
  logic        [    IDLE_W-1:0]                  idle_cycles;
  logic                                          write_back;

  assign fix_busy = fix_valid != '0;
  assign issue = entry_valid && !read_valid && !pick_valid && !fix_busy;
  assign stages_busy = entry_valid || read_valid || take_valid || pick_valid;
  assign busy = stages_busy || cache_valid || held_valid || fix_busy;

  // DRAIN
  // An insert is built from the queue head into the entry register, which pops the queue and takes
  // the walked node as it loads. The table answers a cycle after its key, so the next head is looked
  // up while the entry issues, and an insert enters every second cycle.
  place_op_t drain_op;
  logic drain_room;
  logic drain_q;
  logic head_looked;  // the head stood still and the table answers for it
  logic head_max;  // kind of that head
  logic [MISS_COUNT_W:0] miss_bound;

  // A served insert that keeps its node's bytes carries keep_granted in its template, and the
  // pick stage takes the bytes from the node that the placement reads or takes as walked.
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

  // The pop and the walked-node take leave the partition, so they are decoded from flops alone.
  // The drain, the head and the miss count are therefore taken as they were a cycle before. The
  // head then still stands, the table's answer is for it, and the calendar leaves its drain mode
  // only after a pop of that cycle. The miss count can only have fallen since, because no commit
  // pushes a miss in the cycle before a drain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
      head_looked <= 1'b0;
    end else begin
      drain_q <= drain;
      head_looked <= head_valid && !pop && due_steady;
    end
  end

  always_ff @(posedge clk) begin
    head_max   <= (head.kind == INSERT_SERVED) || (head.kind == INSERT_CARRY);
    miss_bound <= (MISS_COUNT_W + 1)'(miss_count) + (MISS_COUNT_W + 1)'(miss);
  end

  // An insert enters only with room for its own miss and those of the inserts ahead of it. The
  // one in the pick stage pushes its miss in this cycle, and the one behind it has still to.
  assign drain_room = 32'(miss_bound) + 32'(miss) + 32'(read_valid || take_valid) < MISS_DEPTH;
  assign drain_load = drain_q && head_looked && !entry_valid && drain_room;
  assign op_ready = !entry_valid;
  assign load = drain_load || (op_valid && !entry_valid);
  assign pop = drain_load;

  // An SImax insert takes its node as the walk read it, and reads the RAM only when the walked
  // nodes had no room for it.
  assign due_take = drain_load && head_max;
  assign due_hit = due_take && due_present;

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
      entry_due <= due_hit;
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

  assign entry_max = (entry_op.kind == PLACE_SERVED) || (entry_op.kind == PLACE_CARRY);
  assign node_read = issue && entry_max && !entry_due;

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

  // A word held in the word cache is not read. The take stage finds it in the cache, or in the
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
      read_due <= entry_due;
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

  // STAGE 1: CAPTURE AND COMPARE
  // The read data passes the forwarding muxes and goes straight into the candidate compares and
  // the node's state, with every other operand from flops.
  logic forward_held;
  logic forward_node;
  logic forward_min_node;
  logic [WORD_BANKS-1:0][WORD_W-1:0] take_word;
  logic [WORD_BANKS-1:0] forward_cache;
  logic [WORD_BANKS-1:0] forward_word;
  node_t take_node;
  node_state_e take_state;
  min_node_t take_min_node;
  slot_word_t [WORD_BANKS-1:0] take_words;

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

  assign take_state = node_state(take_node, take_wheel);
  assign take_min_node = forward_min_node ? written_min_data : rsp.min_node;

  always_comb begin
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      take_word[bank] = WORD_W'({take_addr[bank], bank[0]});
      forward_cache[bank] = cache_valid && (cache_port == take_op.port)
          && (cache_word == take_word[bank]);
      forward_word[bank] = written_word && (written_word_port == take_op.port)
          && (written_word_index == take_word[bank]);
      if (forward_cache[bank]) take_words[bank] = cache_data;
      else if (forward_word[bank]) take_words[bank] = written_word_data;
      else take_words[bank] = rsp.word[bank];
    end
  end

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
      cand_slot[cand] = slot_of(take_op.base) + SLOT_W'(cand);
      cand_word = word_of(cand_slot[cand]);
      value[cand] = take_words[bank_of(cand_word)][lane_of(cand_slot[cand])].booked;
      in_window[cand] = cand <= 32'(take_op.window);
      fit[cand] = in_window[cand] && take_book && !take_over_budget
          && (value[cand] <= BOOK_W'(take_limit));
      sum[cand] = value[cand] + BOOK_W'(take_op.booking);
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
    case (take_op.kind)
      PLACE_SERVED, PLACE_CARRY: apply = take_state == NODE_DUE;
      PLACE_SI_MIN: apply = take_min_node.active;
      default: apply = 1'b1;
    endcase
    min_update = (take_op.kind == PLACE_SI_MIN) && min_linked(take_min_node, take_wheel);
    carry_miss = (take_op.kind == PLACE_CARRY) && apply && !take_node.missed &&
        (take_node.aged || frame_at_or_before(take_node.deadline, take_op.list_frame));

    // A service after the deadline, as after a skipped job or a tick jump, still counts its miss
    late_miss = (take_op.kind == PLACE_SERVED) && apply && !take_node.missed && (take_node.aged ||
        frame_before(take_node.deadline, take_op.list_frame));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      pick_kind       <= take_op.kind;
      pick_count      <= take_wheel.count;
      pick_from       <= take_wheel.started ? take_wheel.slot : take_from;
      pick_port       <= take_op.port;
      pick_local      <= take_op.local_index;
      pick_base       <= take_op.base;
      pick_service    <= take_op.service;
      pick_template   <= take_op.node;
      pick_apply      <= apply;
      pick_min_update <= min_update;
      pick_miss       <= carry_miss || late_miss;
      pick_book       <= take_book;
      pick_node       <= take_node;
      pick_min_node   <= take_min_node;
      pick_fit        <= fit;
      pick_in_window  <= in_window;
      pick_not_above  <= not_above;
      pick_sum        <= sum;
      pick_slots      <= cand_slot;
      pick_words      <= take_words;
    end
  end

  // STAGE 2: CHOOSE, BOOK AND LINK
  logic [CANDIDATES-1:0] least;
  logic [RANGE_W-1:0] choice;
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
    least = pick_in_window;
    for (int unsigned first = 0; first < CANDIDATES; first++) begin
      for (int unsigned second = first + 1; second < CANDIDATES; second++) begin
        if (pick_in_window[second] && !pick_not_above[pair]) least[first] = 1'b0;
        if (pick_in_window[first] && pick_not_above[pair]) least[second] = 1'b0;
        pair++;
      end
    end

    choice = '0;
    if (pick_fit != '0) begin
      for (int cand = CANDIDATES - 1; cand >= 0; cand--) begin
        if (pick_fit[cand]) choice = RANGE_W'(cand);
      end
    end else begin
      for (int cand = CANDIDATES - 1; cand >= 0; cand--) begin
        if (least[cand]) choice = RANGE_W'(cand);
      end
    end
  end

  assign chosen_slot = pick_slots[choice];
  assign chosen_word = word_of(chosen_slot);
  assign chosen_lane = lane_of(chosen_slot);
  assign old_lane = pick_words[bank_of(chosen_word)][chosen_lane];

  assign link = pick_valid && pick_apply && !pick_min_update;
  assign link_max = link && (pick_kind != PLACE_SI_MIN);
  assign hit = cache_valid && (cache_port == pick_port) && (cache_word == chosen_word);
  assign tail_held = held_valid && (held_port == pick_port) && old_lane.max_valid
      && (old_lane.max_tail == held_local);
  assign min_node_write = pick_valid && pick_apply && (pick_kind == PLACE_SI_MIN);

  always_comb begin
    linked_word = pick_words[bank_of(chosen_word)];
    if (pick_book) linked_word[chosen_lane].booked = pick_sum[choice];
    if (pick_kind == PLACE_SI_MIN) begin
      linked_word[chosen_lane].min_valid = 1'b1;
      linked_word[chosen_lane].min_head  = pick_local;
    end else begin
      if (!old_lane.max_valid) linked_word[chosen_lane].max_head = pick_local;
      linked_word[chosen_lane].max_valid = 1'b1;
      linked_word[chosen_lane].max_tail  = pick_local;
    end
  end

  always_comb begin
    node_new = pick_template;
    case (pick_kind)
      PLACE_SERVED: begin
        node_new.fixed_like = pick_node.fixed_like;
        if (pick_template.fixed_service.keep_granted) begin
          node_new.fixed_service.granted = pick_node.fixed_service.granted;
        end
      end
      PLACE_CARRY: begin
        node_new        = pick_node;
        node_new.state  = NODE_LINKED;
        node_new.carry  = 1'b1;
        node_new.missed = pick_node.missed || pick_miss;
        node_new.aged   = 1'b0;
        node_new.booked = '0;
      end
      default: ;
    endcase
    node_new.fixed_service.keep_granted = 1'b0;
    node_new.slot = chosen_slot;
    node_new.stamp = pick_count + slot_distance(chosen_slot, pick_from);
    node_new.prev = old_lane.max_valid ? old_lane.max_tail : '0;
    node_new.next = '0;
  end

  always_comb begin
    min_node_new = pick_min_node;
    min_node_new.live = 1'b1;
    min_node_new.service = pick_service;
    min_node_new.target = pick_base;
    if (!pick_min_update) begin
      min_node_new.linked = 1'b1;
      min_node_new.stamp = pick_count + slot_distance(slot_of(pick_base), pick_from);
      min_node_new.next_valid = old_lane.min_valid;
      min_node_new.next = old_lane.min_head;
    end
  end

  assign miss = pick_valid && pick_miss;
  assign miss_port = pick_port;
  assign miss_local = pick_local;
  assign retire = pick_valid && (pick_kind != PLACE_COMMIT);
  assign retire_port = pick_port;

  // No candidate fits, so the slot taken ends up booked past the budget.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_over_budget
    assign over_budget[port] = link && pick_book && (pick_fit == '0)
        && (pick_port == PORT_W'(port));
  end

  // HELD NODE
  // The held node is written when the next SImax link of the port is chosen, with that node as
  // its next link when the two share a slot. Otherwise the old tail of the slot gets its next
  // link from a read and a write of its own.
  node_t held_out;

  assign node_write = (link_max && held_valid) || held_flush;
  assign held_flush = held_valid && !stages_busy && !fix_busy && write_back;
  assign fix_push = link_max && old_lane.max_valid && !tail_held;
  assign fix_new = '{port: pick_port, tail: old_lane.max_tail, next: pick_local};

  always_comb begin
    held_out = held_data;
    if (link_max && tail_held) held_out.next = pick_local;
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
      held_port  <= pick_port;
      held_local <= pick_local;
      held_data  <= node_new;
    end
  end

  // OLD TAILS
  // A rewrite holds back new operations, so only the pick stage of the one already on its way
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

  // WRITE-BACK
  // The cached word and the held node stay while the drain runs with the pipeline empty for a few
  // cycles, so that an insert posted after a short gap in its job still finds them and costs no
  // write and read of them again. A stopped drain or a commit has them written back at once.
  always_ff @(posedge clk) begin
    if (!rst_n || stages_busy || fix_busy) begin
      idle_cycles <= '0;
    end else if (32'(idle_cycles) < WRITE_BACK_DELAY) begin
      idle_cycles <= idle_cycles + 1'b1;
    end
  end

  assign write_back = !drain_q || (32'(idle_cycles) == WRITE_BACK_DELAY);

  // WORD CACHE
  assign word_flush = cache_valid && !stages_busy && write_back;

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
      cache_port <= pick_port;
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
      written_min_port  <= pick_port;
      written_min_local <= pick_local;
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
    req.node.enable = node_read;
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
      req.min_node.port   = pick_port;
      req.min_node.addr   = pick_local;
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
