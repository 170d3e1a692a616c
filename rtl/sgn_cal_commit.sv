// Commit sequencer: applies one activation, parameter change or deactivation to the calendar.
module sgn_cal_commit
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMIT
    input  logic                     start,
    input  commit_op_e               start_op,
    input  logic       [ PORT_W-1:0] start_port,
    input  logic       [LOCAL_W-1:0] start_local,
    input  service_e                 start_service,
    input  logic       [FRAME_W-1:0] start_frame,
    input  logic                     start_fixed_like,
    input  logic       [   SI_W-1:0] start_si_max,
    input  logic       [   SI_W-1:0] start_offset,
    input  logic       [RANGE_W-1:0] start_range,
    input  logic       [BYTES_W-1:0] start_booking,
    output logic                     done,

    // RAMS
    output ram_req_t req,
    // Each engine reads only some of the RAMs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ram_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // PLACEMENT
    output logic      place_valid,
    input  logic      place_ready,
    output place_op_t place_op,
    input  logic      place_busy,

    // BITMAPS AND MISSES
    output logic                    bits_valid,
    output logic                    bits_set,
    output map_mask_t               bits_maps,
    output logic                    miss_valid,
    input  logic                    miss_ready,
    output logic      [ PORT_W-1:0] port,
    output logic      [LOCAL_W-1:0] local_index
);

  typedef enum logic [3:0] {
    COMMIT_IDLE,
    COMMIT_READ,
    COMMIT_READ_WAIT,
    COMMIT_LOOK,
    COMMIT_FETCH,
    COMMIT_FETCH_WAIT,
    COMMIT_TAKE,
    COMMIT_UNLINK,
    COMMIT_APPLY,
    COMMIT_ELIGIBLE,
    COMMIT_PLACE,
    COMMIT_WAIT,
    COMMIT_MISS,
    COMMIT_DONE
  } commit_state_e;

  localparam map_mask_t SURPLUS_MAPS = map_mask_t'(1) << MAP_NONZERO_NA |
      map_mask_t'(1) << MAP_NONZERO_BE | map_mask_t'(1) << MAP_ELIGIBLE_NA |
      map_mask_t'(1) << MAP_ELIGIBLE_BE;

  commit_state_e state;
  commit_op_e op;
  service_e service;
  logic [FRAME_W-1:0] list_frame;
  logic fixed_like;
  logic [SI_W-1:0] si_max;
  logic [SI_W-1:0] offset;
  logic [RANGE_W-1:0] range;
  logic [BYTES_W-1:0] booking;

  node_t node;
  min_node_t min_node;
  logic [LOCAL_W-1:0] prev;
  logic [LOCAL_W-1:0] next;
  head_t slot_head;  // head and booking word of the linked slot
  book_word_t slot_word;

  logic linked;
  logic changed;
  logic remove;
  logic place;
  logic clear;
  logic missing;
  logic retier;
  logic moves;  // a modify of an Alloc-ID with an event, which moves its surplus bits
  logic surplus_tier;
  map_mask_t tier_maps;  // eligible map of the own tier, none for fixed and assured
  map_mask_t modify_maps;  // own nonzero map, and the eligible map unless an SImin event is live
  logic overdue;
  logic [FRAME_W-1:0] deadline;
  logic [FRAME_W-1:0] move_frame;
  logic [WORD_W-1:0] node_word;

  // DECISIONS
  assign linked = node.state == NODE_LINKED;
  assign changed = (si_max != node.si_max) || (offset != node.offset);
  assign remove = linked && ((op != COMMIT_MODIFY) || changed);
  assign place = (op == COMMIT_ACTIVATE) || ((op == COMMIT_MODIFY) && linked && changed);
  assign clear = (op == COMMIT_DEACTIVATE)
      || ((op == COMMIT_ACTIVATE) && (node.state != NODE_IDLE));
  assign deadline = frame_add(node.prev_service, si_max);
  assign overdue = frame_before(deadline, list_frame);
  assign missing = (op == COMMIT_MODIFY) && linked && changed && !node.missed && overdue;
  assign retier = (op == COMMIT_MODIFY) && min_node.linked && (min_node.service != service);
  assign moves = (op == COMMIT_MODIFY) && (node.state != NODE_IDLE);
  assign move_frame = frame_max(frame_add(node.prev_service, offset), list_frame);
  assign node_word = word_of(node.slot);

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= COMMIT_IDLE;
    end else begin
      case (state)
        COMMIT_IDLE: if (start) state <= COMMIT_READ;
        COMMIT_READ: state <= COMMIT_READ_WAIT;
        COMMIT_READ_WAIT: state <= COMMIT_LOOK;
        COMMIT_LOOK: state <= COMMIT_FETCH;
        COMMIT_FETCH: state <= remove ? COMMIT_FETCH_WAIT : COMMIT_APPLY;
        COMMIT_FETCH_WAIT: state <= COMMIT_TAKE;
        COMMIT_TAKE: state <= COMMIT_UNLINK;
        COMMIT_UNLINK: state <= COMMIT_APPLY;
        COMMIT_APPLY: begin
          if ((op == COMMIT_ACTIVATE) || (moves && surplus_tier)) begin
            state <= COMMIT_ELIGIBLE;
          end else begin
            state <= place ? COMMIT_PLACE : COMMIT_MISS;
          end
        end
        COMMIT_ELIGIBLE: state <= place ? COMMIT_PLACE : COMMIT_MISS;
        COMMIT_PLACE: if (place_ready) state <= COMMIT_WAIT;
        COMMIT_WAIT: if (!place_busy) state <= COMMIT_MISS;
        COMMIT_MISS: if (!missing || miss_ready) state <= COMMIT_DONE;
        default: state <= COMMIT_IDLE;
      endcase
    end
  end

  assign done = state == COMMIT_DONE;
  assign place_valid = state == COMMIT_PLACE;
  // A clearing commit clears every map of the Alloc-ID, then an activation sets the eligible bit
  // of its own tier. A modify moves the surplus bits to the tier of the new context. An Alloc-ID
  // without a live SImin event is eligible, and its kept request is offered in its new tier by
  // setting the nonzero bit, which the write-back corrects when the request is 0.
  assign tier_maps = eligible_map(service);
  assign surplus_tier = tier_maps != '0;
  assign modify_maps = (min_node.live ? '0 : tier_maps)
      | ((service == SVC_NON_ASSURED) ? map_mask_t'(1) << MAP_NONZERO_NA : '0)
      | ((service == SVC_BEST_EFFORT) ? map_mask_t'(1) << MAP_NONZERO_BE : '0);
  always_comb begin
    bits_valid = 1'b0;
    bits_set = 1'b0;
    bits_maps = '1;
    if (state == COMMIT_APPLY) begin
      bits_valid = clear || moves;
      bits_maps = clear ? '1 : SURPLUS_MAPS;
    end else if (state == COMMIT_ELIGIBLE) begin
      bits_valid = surplus_tier;
      bits_set = 1'b1;
      bits_maps = (op == COMMIT_MODIFY) ? modify_maps : tier_maps;
    end
  end
  assign miss_valid = (state == COMMIT_MISS) && missing;

  always_ff @(posedge clk) begin
    if (start && (state == COMMIT_IDLE)) begin
      op          <= start_op;
      service     <= start_service;
      port        <= start_port;
      local_index <= start_local;
      list_frame  <= start_frame;
      fixed_like  <= start_fixed_like;
      si_max      <= start_si_max;
      offset      <= start_offset;
      range       <= start_range;
      booking     <= start_booking;
    end
    if (state == COMMIT_LOOK) begin
      node     <= rsp.node;
      min_node <= rsp.min_node;
      prev     <= rsp.max_prev;
      next     <= rsp.max_next;
    end
    if (state == COMMIT_TAKE) begin
      slot_head <= rsp.head;
      slot_word <= rsp.book[bank_of(node_word)];
    end
  end

  // PLACEMENT
  always_comb begin
    place_op = '0;
    place_op.kind = PLACE_COMMIT;
    place_op.port = port;
    place_op.local_index = local_index;
    place_op.list_frame = list_frame;
    place_op.booking = booking;
    place_op.node = node;
    place_op.node.state = NODE_LINKED;
    place_op.node.fixed_like = fixed_like;
    place_op.node.booked = booking;
    place_op.node.si_max = si_max;
    place_op.node.offset = offset;
    place_op.node.range = range;
    if (op == COMMIT_ACTIVATE) begin
      place_op.base = list_frame;
      place_op.window = range;
      place_op.node.carry = 1'b0;
      place_op.node.missed = 1'b0;
      place_op.node.prev_service = list_frame - FRAME_W'(offset);
      place_op.node.deadline = list_frame - FRAME_W'(offset) + FRAME_W'(si_max);
    end else begin
      place_op.base = move_frame;
      place_op.window = '0;
      place_op.node.missed = node.missed || missing;
      place_op.node.deadline = deadline;
    end
  end

  // RAM REQUESTS
  head_t head;
  logic is_head;
  logic is_tail;
  book_word_t released;
  logic [BOOK_W-1:0] lane_value;

  always_comb begin
    head = slot_head;
    is_head = head.max_valid && (head.max_head == local_index);
    is_tail = head.max_valid && (head.max_tail == local_index);
    if (is_head && is_tail) begin
      head.max_valid = 1'b0;
    end else if (is_head) begin
      head.max_head = next;
    end else if (is_tail) begin
      head.max_tail = prev;
    end

    lane_value = slot_word[lane_of(node.slot)];
    released = slot_word;
    released[lane_of(node.slot)] = (lane_value > BOOK_W'(node.booked)) ?
        lane_value - BOOK_W'(node.booked) : '0;
  end

  always_comb begin
    req = '0;

    // Node, links and SImin state
    req.node.enable = state == COMMIT_READ;
    req.node.port = port;
    req.node.addr = local_index;
    req.min_node.enable = state == COMMIT_READ;
    req.min_node.port = port;
    req.min_node.addr = local_index;
    req.max_next.enable = state == COMMIT_READ;
    req.max_next.port = port;
    req.max_next.addr = local_index;
    req.max_prev.enable = state == COMMIT_READ;
    req.max_prev.port = port;
    req.max_prev.addr = local_index;

    // Head and booking word of the linked slot
    req.head.read = (state == COMMIT_FETCH) && remove;
    req.head.read_port = port;
    req.head.read_slot = node.slot;
    req.book[bank_of(node_word)].enable = (state == COMMIT_FETCH) && remove;
    req.book[bank_of(node_word)].port = port;
    req.book[bank_of(node_word)].addr = bank_addr_of(node_word);

    // Unlink and release
    if (state == COMMIT_UNLINK) begin
      req.head.write = is_head || is_tail;
      req.head.write_port = port;
      req.head.write_slot = node.slot;
      req.head.write_data = head;
      req.max_next.enable = !is_head && !is_tail;
      req.max_next.write = 1'b1;
      req.max_next.addr = prev;
      req.max_next.data = next;
      req.max_prev.enable = !is_head && !is_tail;
      req.max_prev.write = 1'b1;
      req.max_prev.addr = next;
      req.max_prev.data = prev;
      req.book[bank_of(node_word)].enable = 1'b1;
      req.book[bank_of(node_word)].write = 1'b1;
      req.book[bank_of(node_word)].data = released;
    end

    // Node and SImin state of a commit that places nothing. A linked SImin event takes the tier
    // of a modify, so it sets the eligible bit of the tier the Alloc-ID has when it fires.
    if (state == COMMIT_APPLY) begin
      req.min_node.enable = (clear && min_node.live) || retier;
      req.min_node.write = 1'b1;
      req.min_node.data = min_node;
      req.min_node.data.live = min_node.live && !clear;
      req.min_node.data.service = service;
      req.node.enable = !place && (node.state != NODE_IDLE);
      req.node.write = 1'b1;
      req.node.data = node;
      req.node.data.fixed_like = fixed_like;
      req.node.data.si_max = si_max;
      req.node.data.offset = offset;
      req.node.data.range = range;
      req.node.data.deadline = deadline;
      if (op == COMMIT_DEACTIVATE) req.node.data = '0;
    end
  end

endmodule
