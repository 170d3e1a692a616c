// Placement pipeline: books a slot, links the event into its list and writes the node.
module sgn_cal_place
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0][BYTES_W-1:0] budget,

    // OPERATIONS
    input  logic      op_valid,
    output logic      op_ready,
    input  place_op_t op,

    // RAMS
    output ram_req_t req,
    // Each engine reads only some of the RAMs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ram_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // RESULTS
    output logic               retire,
    output logic [ PORT_W-1:0] retire_port,
    output logic               miss,
    output logic               miss_pending,
    output logic [ PORT_W-1:0] miss_port,
    output logic [LOCAL_W-1:0] miss_local,
    output logic               busy
);

  localparam int unsigned PAIRS = CANDIDATES * (CANDIDATES - 1) / 2;

  // An operation enters every third cycle, and never in the cycle in which the one ahead writes
  // its node and booking word. An operation that enters while the one ahead is in the compare
  // stage reads those words a cycle before they are written, so it takes them from the write
  // record instead. The head of the last slot linked stays in the head cache, so a run of inserts
  // into one slot reads and writes that head once.
  logic                                           issue;
  logic                                           book_read;

  // Request in the bank registers
  logic                                           read_valid;
  place_op_t                                      read_op;
  logic                                           read_book;
  logic                                           read_over_budget;
  logic        [    BYTES_W-1:0]                  read_limit;
  logic        [ BOOK_BANKS-1:0][BANK_ADDR_W-1:0] read_addr;

  // Read data arriving
  logic                                           take_valid;
  place_op_t                                      take_op;
  logic                                           take_book;
  logic                                           take_over_budget;
  logic        [    BYTES_W-1:0]                  take_limit;
  logic        [ BOOK_BANKS-1:0][BANK_ADDR_W-1:0] take_addr;

  logic                                           s1_valid;
  place_op_t                                      s1_op;
  logic                                           s1_book;  // placement reads the booking words
  logic                                           s1_over_budget;
  logic        [    BYTES_W-1:0]                  s1_limit;
  node_t                                          s1_node;
  logic                                           s1_min_linked;
  book_word_t  [ BOOK_BANKS-1:0]                  s1_words;

  logic                                           s2_valid;
  place_kind_e                                    s2_kind;
  logic        [     PORT_W-1:0]                  s2_port;
  logic        [    LOCAL_W-1:0]                  s2_local;
  logic        [    FRAME_W-1:0]                  s2_base;
  service_e                                       s2_service;
  node_t                                          s2_template;
  logic                                           s2_apply;
  logic                                           s2_min_update;
  logic                                           s2_miss;
  node_t                                          s2_node;
  logic        [ CANDIDATES-1:0]                  s2_fit;
  logic        [ CANDIDATES-1:0]                  s2_in_window;
  logic        [      PAIRS-1:0]                  s2_not_above;
  logic        [ CANDIDATES-1:0][     BOOK_W-1:0] s2_sum;
  logic        [ CANDIDATES-1:0][     SLOT_W-1:0] s2_slots;
  logic        [ CANDIDATES-1:0]                  s2_hits;
  book_word_t  [ BOOK_BANKS-1:0]                  s2_words;

  logic                                           s3_valid;
  logic                                           s3_wait;  // head read data is on its way
  place_kind_e                                    s3_kind;
  logic        [     PORT_W-1:0]                  s3_port;
  logic        [    LOCAL_W-1:0]                  s3_local;
  logic                                           s3_link;
  logic                                           s3_hit;
  logic        [     SLOT_W-1:0]                  s3_slot;

  logic                                           s4_valid;
  place_kind_e                                    s4_kind;
  logic        [     PORT_W-1:0]                  s4_port;
  logic        [    LOCAL_W-1:0]                  s4_local;
  logic                                           s4_link;
  logic                                           s4_max_valid;  // head before the link
  logic        [    LOCAL_W-1:0]                  s4_max_tail;
  logic                                           s4_min_valid;
  logic        [    LOCAL_W-1:0]                  s4_min_head;

  logic                                           cache_valid;
  logic        [     PORT_W-1:0]                  cache_port;
  logic        [     SLOT_W-1:0]                  cache_slot;
  head_t                                          cache_head;

  // Writes of the choose stage in the last cycle
  logic                                           written_node;
  logic                                           written_min_node;
  logic        [     PORT_W-1:0]                  written_port;
  logic        [    LOCAL_W-1:0]                  written_local;
  node_t                                          written_node_data;
  logic        [ BOOK_BANKS-1:0]                  written_book;
  logic        [BANK_ADDR_W-1:0]                  written_book_addr;
  book_word_t                                     written_book_data;

  logic                                           stages_busy;

  assign op_ready = !read_valid && !take_valid && !s2_valid;
  assign issue = op_valid && op_ready;
  assign stages_busy = issue || read_valid || take_valid || s1_valid || s2_valid || s3_wait
      || s3_valid || s4_valid;
  assign busy = stages_busy || cache_valid;
  assign miss_pending = read_valid || take_valid || s1_valid;

  // STAGE 0: READ NODE AND BOOKING WORDS
  logic [WORD_W-1:0] base_word;
  logic [WORD_W-1:0] next_word;
  logic [BOOK_BANKS-1:0][BANK_ADDR_W-1:0] book_addr;
  logic [BOOK_BANKS-1:0] book_bank_read;
  logic spans_words;

  assign book_read = (op.kind == PLACE_SERVED) || (op.kind == PLACE_COMMIT);
  assign base_word = word_of(slot_of(op.base));
  assign next_word = base_word + 1'b1;

  // The word after the base is read only when the window runs into it. Candidates outside the
  // window never take part in the choice, so the unread bank's data is not looked at.
  assign spans_words = (32'(lane_of(slot_of(op.base))) + 32'(op.window)) >= SLOTS_PER_WORD;

  always_comb begin
    for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
      book_bank_read[bank] = book_read && ((bank_of(base_word) == bank[0]) || spans_words);
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
      book_addr[bank] = bank_addr_of((bank_of(base_word) == bank[0]) ? base_word : next_word);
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
      read_op <= op;
      read_book <= book_read;
      read_addr <= book_addr;
      {read_over_budget, read_limit} <= {1'b0, budget[op.port]} - {1'b0, op.booking};
    end
    if (read_valid) begin
      take_op <= read_op;
      take_book <= read_book;
      take_addr <= read_addr;
      take_over_budget <= read_over_budget;
      take_limit <= read_limit;
    end
  end

  // CAPTURE READ DATA
  logic forward_node;
  logic forward_min_node;
  logic [BOOK_BANKS-1:0] forward_book;

  assign forward_node = written_node && (written_port == take_op.port)
      && (written_local == take_op.local_index);
  assign forward_min_node = written_min_node && (written_port == take_op.port)
      && (written_local == take_op.local_index);

  always_comb begin
    for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
      forward_book[bank] = written_book[bank] && (written_port == take_op.port)
          && (written_book_addr == take_addr[bank]);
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
      s1_book <= take_book;
      s1_over_budget <= take_over_budget;
      s1_limit <= take_limit;
      s1_node <= forward_node ? written_node_data : rsp.node;
      s1_min_linked <= forward_min_node || rsp.min_node.linked;
      for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
        s1_words[bank] <= forward_book[bank] ? written_book_data : rsp.book[bank];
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
  logic [CANDIDATES-1:0] cand_hit;
  logic apply;
  logic min_update;
  logic carry_miss;
  logic late_miss;
  logic tag_valid;
  logic [PORT_W-1:0] tag_port;
  logic [SLOT_W-1:0] tag_slot;

  // The head cache takes the slot of the operation ahead at the end of this cycle, so the hit of
  // every candidate is found against that slot, off the path of the choice.
  assign tag_valid = (s3_valid && s3_link) || cache_valid;
  assign tag_port  = (s3_valid && s3_link) ? s3_port : cache_port;
  assign tag_slot  = (s3_valid && s3_link) ? s3_slot : cache_slot;

  always_comb begin
    for (int unsigned cand = 0; cand < CANDIDATES; cand++) begin
      logic [WORD_W-1:0] cand_word;
      cand_slot[cand] = slot_of(s1_op.base) + SLOT_W'(cand);
      cand_word = word_of(cand_slot[cand]);
      cand_hit[cand] = tag_valid && (tag_port == s1_op.port) && (tag_slot == cand_slot[cand]);
      value[cand] = s1_words[bank_of(cand_word)][lane_of(cand_slot[cand])];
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
      PLACE_SI_MIN: apply = s1_node.state != NODE_IDLE;
      default: apply = 1'b1;
    endcase
    min_update = (s1_op.kind == PLACE_SI_MIN) && s1_min_linked;
    carry_miss = (s1_op.kind == PLACE_CARRY) && apply && !s1_node.missed &&
        frame_at_or_before(s1_node.deadline, s1_op.list_frame);

    // A service after the deadline, as after a skipped job or a tick jump, still counts its miss
    late_miss = (s1_op.kind == PLACE_SERVED) && apply && !s1_node.missed && frame_at_or_before(
        s1_node.deadline, s1_op.list_frame) && (s1_node.deadline != s1_op.list_frame);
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
      s2_port       <= s1_op.port;
      s2_local      <= s1_op.local_index;
      s2_base       <= s1_op.base;
      s2_service    <= s1_op.service;
      s2_template   <= s1_op.node;
      s2_apply      <= apply;
      s2_min_update <= min_update;
      s2_miss       <= carry_miss || late_miss;
      s2_node       <= s1_node;
      s2_fit        <= fit;
      s2_in_window  <= in_window;
      s2_not_above  <= not_above;
      s2_sum        <= sum;
      s2_slots      <= cand_slot;
      s2_hits       <= cand_hit;
      s2_words      <= s1_words;
    end
  end

  // STAGE 2: CHOOSE, BOOK AND WRITE THE NODE
  logic [CANDIDATES-1:0] least;
  logic [RANGE_W-1:0] pick;
  logic [SLOT_W-1:0] chosen_slot;
  logic [WORD_W-1:0] chosen_word;
  book_word_t booked_word;
  node_t node_new;
  logic link;
  logic hit;
  logic node_write;
  logic min_node_write;
  logic book_write;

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

  always_comb begin
    booked_word = s2_words[bank_of(chosen_word)];
    booked_word[lane_of(chosen_slot)] = s2_sum[pick];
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
        node_new.booked = '0;
      end
      default:      ;
    endcase
    node_new.slot = chosen_slot;
  end

  assign link = s2_valid && s2_apply && !s2_min_update;
  assign hit = s2_hits[pick];
  assign node_write = s2_valid && s2_apply && (s2_kind != PLACE_SI_MIN);
  assign min_node_write = s2_valid && s2_apply && (s2_kind == PLACE_SI_MIN);
  assign book_write = s2_valid && s2_apply
      && ((s2_kind == PLACE_SERVED) || (s2_kind == PLACE_COMMIT));

  assign miss = s2_valid && s2_miss;
  assign miss_port = s2_port;
  assign miss_local = s2_local;

  // WRITE RECORD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_node     <= 1'b0;
      written_min_node <= 1'b0;
      written_book     <= '0;
    end else begin
      written_node     <= node_write;
      written_min_node <= min_node_write;
      for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
        written_book[bank] <= book_write && (bank_of(chosen_word) == bank[0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      written_port      <= s2_port;
      written_local     <= s2_local;
      written_node_data <= node_new;
      written_book_addr <= bank_addr_of(chosen_word);
      written_book_data <= booked_word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_wait  <= 1'b0;
    end else begin
      s3_wait  <= s2_valid;
      s3_valid <= s3_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_kind  <= s2_kind;
      s3_port  <= s2_port;
      s3_local <= s2_local;
      s3_link  <= link;
      s3_hit   <= hit;
      s3_slot  <= chosen_slot;
    end
  end

  // STAGE 3: NEW HEAD
  head_t old_head;
  head_t new_head;

  assign old_head = s3_hit ? cache_head : rsp.head;

  always_comb begin
    new_head = old_head;
    if (s3_kind == PLACE_SI_MIN) begin
      new_head.min_valid = 1'b1;
      new_head.min_head  = s3_local;
    end else begin
      if (!old_head.max_valid) new_head.max_head = s3_local;
      new_head.max_valid = 1'b1;
      new_head.max_tail  = s3_local;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_kind      <= s3_kind;
      s4_port      <= s3_port;
      s4_local     <= s3_local;
      s4_link      <= s3_link;
      s4_max_valid <= old_head.max_valid;
      s4_max_tail  <= old_head.max_tail;
      s4_min_valid <= old_head.min_valid;
      s4_min_head  <= old_head.min_head;
    end
  end

  // STAGE 4: LINK
  assign retire = s4_valid && (s4_kind != PLACE_COMMIT);
  assign retire_port = s4_port;

  // HEAD CACHE
  logic flush;

  assign flush = cache_valid && !stages_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_valid <= 1'b0;
    end else if (s3_valid && s3_link) begin
      cache_valid <= 1'b1;
    end else if (flush || (link && !hit)) begin
      cache_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && s3_link) begin
      cache_port <= s3_port;
      cache_slot <= s3_slot;
      cache_head <= new_head;
    end
  end

  // RAM REQUESTS
  always_comb begin
    req = '0;

    // Stage 0 reads
    req.node.port = issue ? op.port : s2_port;
    req.node.addr = issue ? op.local_index : s2_local;
    req.node.enable = issue && (op.kind != PLACE_COMMIT);
    req.min_node.port = issue ? op.port : s2_port;
    req.min_node.addr = issue ? op.local_index : s2_local;
    req.min_node.enable = issue && (op.kind == PLACE_SI_MIN);
    for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
      req.book[bank].enable = issue && book_bank_read[bank];
      req.book[bank].port   = op.port;
      req.book[bank].addr   = book_addr[bank];
    end

    // Stage 2 writes
    if (node_write) begin
      req.node.enable = 1'b1;
      req.node.write  = 1'b1;
      req.node.data   = node_new;
    end
    if (min_node_write) begin
      req.min_node.enable = 1'b1;
      req.min_node.write  = 1'b1;
      req.min_node.data   = '{linked: 1'b1, live: 1'b1, service: s2_service, target: s2_base};
    end
    if (book_write) begin
      req.book[bank_of(chosen_word)].enable = 1'b1;
      req.book[bank_of(chosen_word)].write  = 1'b1;
      req.book[bank_of(chosen_word)].port   = s2_port;
      req.book[bank_of(chosen_word)].addr   = bank_addr_of(chosen_word);
      req.book[bank_of(chosen_word)].data   = booked_word;
    end

    // Stage 2 head read, with the cached head written back when another slot is needed
    req.head.read = link && !hit;
    req.head.read_port = s2_port;
    req.head.read_slot = chosen_slot;
    req.head.write = (link && !hit && cache_valid) || flush;
    req.head.write_port = cache_port;
    req.head.write_slot = cache_slot;
    req.head.write_data = cache_head;

    // Stage 4 link writes
    req.max_prev.port = s4_port;
    req.max_prev.addr = s4_local;
    req.max_prev.data = s4_max_tail;
    req.max_prev.enable = s4_valid && s4_link && (s4_kind != PLACE_SI_MIN) && s4_max_valid;
    req.max_prev.write = 1'b1;
    req.max_next.port = s4_port;
    req.max_next.addr = s4_max_tail;
    req.max_next.data = s4_local;
    req.max_next.enable = s4_valid && s4_link && (s4_kind != PLACE_SI_MIN) && s4_max_valid;
    req.max_next.write = 1'b1;
    req.min_next.write = s4_valid && s4_link && (s4_kind == PLACE_SI_MIN);
    req.min_next.write_port = s4_port;
    req.min_next.write_addr = s4_local;
    req.min_next.write_data = '{valid: s4_min_valid, index: s4_min_head};
  end

endmodule
