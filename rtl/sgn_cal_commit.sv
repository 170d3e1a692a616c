// Commit sequencer: applies one activation, parameter change or deactivation to the calendar.
module sgn_cal_commit
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMIT
    input  logic                        start,
    input  commit_op_e                  start_op,
    input  logic          [ PORT_W-1:0] start_port,
    input  logic          [LOCAL_W-1:0] start_local,
    input  service_e                    start_service,
    input  logic          [FRAME_W-1:0] start_frame,
    input  logic                        start_fixed_like,
    input  logic          [   SI_W-1:0] start_si_max,
    input  logic          [   SI_W-1:0] start_offset,
    input  logic          [RANGE_W-1:0] start_range,
    input  logic          [BYTES_W-1:0] start_booking,
    input  node_service_t               start_fixed_service,
    output logic                        done,

    // NODE BYTES OF A MODIFY, MOVED INTO THE WORD
    output logic                    merge_valid,
    input  logic                    merge_ready,
    output logic [NODE_BYTES_W-1:0] merge_bytes,

    // RAMS
    output ram_req_t                 req,
    input  ram_rsp_t                 rsp,
    input  wheel_t   [NUM_PORTS-1:0] wheel,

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

  typedef enum logic [4:0] {
    COMMIT_IDLE,
    COMMIT_READ,
    COMMIT_READ_WAIT,
    COMMIT_LOOK,
    COMMIT_MERGE,
    COMMIT_FETCH,
    COMMIT_FETCH_WAIT,
    COMMIT_TAKE,
    COMMIT_UNLINK,
    COMMIT_PREV_READ,
    COMMIT_NEXT_READ,
    COMMIT_PREV_WRITE,
    COMMIT_NEXT_WRITE,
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
  node_service_t fixed_service;

  node_t node;  // state as seen before the walk of the list frame
  min_node_t min_node;
  logic min_pending;  // SImin event linked and still to be walked
  slot_word_t slot_word;

  logic linked;
  logic changed;
  logic rebook;  // a modify that keeps the frame of its event and changes its booked amount
  logic remove;
  logic place;
  logic clear;
  logic missing;
  logic retier;
  logic moves;  // a modify of an Alloc-ID with an event, which moves its surplus bits
  logic middle;
  logic surplus_tier;
  map_mask_t tier_maps;  // eligible map of the own tier, none for fixed and assured
  map_mask_t modify_maps;  // own nonzero map, and the eligible map unless an SImin event is live
  logic overdue;
  logic long_past;  // previous service 2^15 or more frames back, which reads as ahead of L
  logic [FRAME_W-1:0] deadline;
  logic [FRAME_W-1:0] move_frame;
  logic [FRAME_W-1:0] own_frame;
  logic [WORD_W-1:0] node_word;
  logic [LANE_W-1:0] node_lane;

  // DECISIONS
  assign linked = node.state == NODE_LINKED;
  assign changed = (si_max != node.si_max) || (offset != node.offset);
  // A re-booking is a move with one candidate, the frame the event already has.
  assign rebook = (op == COMMIT_MODIFY) && linked && !changed && !node.carry
      && (booking != node.booked);
  assign remove = linked && ((op != COMMIT_MODIFY) || changed || rebook);
  assign place = (op == COMMIT_ACTIVATE)
      || ((op == COMMIT_MODIFY) && linked && (changed || rebook));
  assign clear = (op == COMMIT_DEACTIVATE)
      || ((op == COMMIT_ACTIVATE) && (node.state != NODE_IDLE));
  assign deadline = frame_add(node.prev_service, si_max);
  assign long_past = !frame_at_or_before(node.prev_service, list_frame);
  assign overdue = long_past || frame_before(deadline, list_frame);
  assign missing = (op == COMMIT_MODIFY) && linked && changed && !node.missed && overdue;
  assign retier = (op == COMMIT_MODIFY) && min_pending && (min_node.service != service);
  assign moves = (op == COMMIT_MODIFY) && (node.state != NODE_IDLE);
  assign move_frame = long_past ? list_frame : frame_max(
      frame_add(node.prev_service, offset), list_frame
  );
  // A placement takes only the slot of its base when it books one candidate.
  assign own_frame = {list_frame[FRAME_W-1:SLOT_W], node.slot};
  assign node_word = word_of(node.slot);
  assign node_lane = lane_of(node.slot);

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= COMMIT_IDLE;
    end else begin
      case (state)
        COMMIT_IDLE: if (start) state <= COMMIT_READ;
        COMMIT_READ: state <= COMMIT_READ_WAIT;
        COMMIT_READ_WAIT: state <= COMMIT_LOOK;
        COMMIT_LOOK: state <= COMMIT_MERGE;
        COMMIT_MERGE: if (!merge_valid || merge_ready) state <= COMMIT_FETCH;
        COMMIT_FETCH: state <= remove ? COMMIT_FETCH_WAIT : COMMIT_APPLY;
        COMMIT_FETCH_WAIT: state <= COMMIT_TAKE;
        COMMIT_TAKE: state <= COMMIT_UNLINK;
        COMMIT_UNLINK: state <= middle ? COMMIT_PREV_READ : COMMIT_APPLY;
        COMMIT_PREV_READ: state <= COMMIT_NEXT_READ;
        COMMIT_NEXT_READ: state <= COMMIT_PREV_WRITE;
        COMMIT_PREV_WRITE: state <= COMMIT_NEXT_WRITE;
        COMMIT_NEXT_WRITE: state <= COMMIT_APPLY;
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

  // A modify can end service from the node, so it hands the node's bytes to the word before it
  // rewrites the node with none. A deactivation leaves them in the idle node, where statistics
  // reads still count them, because the calendar cannot tell it from the release step of a
  // reactivation, whose word already belongs to the new instance. The activation clears them.
  assign merge_valid = (state == COMMIT_MERGE) && (op == COMMIT_MODIFY)
      && (node.state != NODE_IDLE) && (node.fixed_service.granted != '0);
  assign merge_bytes = node.fixed_service.granted;
  assign place_valid = state == COMMIT_PLACE;
  // A clearing commit clears every map of the Alloc-ID, then an activation sets the eligible bit
  // of its own tier. A modify moves the surplus bits to the tier of the new context. An Alloc-ID
  // without a live SImin event is eligible, and its kept request is offered in its new tier by
  // setting the nonzero bit, which the write-back corrects when the request is 0.
  assign tier_maps = eligible_map(service);
  assign surplus_tier = tier_maps != '0;
  assign modify_maps = ((min_pending && min_node.live) ? '0 : tier_maps)
      | ((service == SVC_NON_ASSURED) ? map_mask_t'(1) << MAP_NONZERO_NA : '0)
      | ((service == SVC_BEST_EFFORT) ? map_mask_t'(1) << MAP_NONZERO_BE : '0);
  always_comb begin
    bits_valid = 1'b0;
    bits_set   = 1'b0;
    bits_maps  = '1;
    if (state == COMMIT_APPLY) begin
      bits_valid = clear || moves;
      bits_maps  = clear ? '1 : SURPLUS_MAPS;
    end else if (state == COMMIT_ELIGIBLE) begin
      bits_valid = surplus_tier;
      bits_set   = 1'b1;
      bits_maps  = (op == COMMIT_MODIFY) ? modify_maps : tier_maps;
    end
  end
  assign miss_valid = (state == COMMIT_MISS) && missing;

  always_ff @(posedge clk) begin
    if (start && (state == COMMIT_IDLE)) begin
      op            <= start_op;
      service       <= start_service;
      port          <= start_port;
      local_index   <= start_local;
      list_frame    <= start_frame;
      fixed_like    <= start_fixed_like;
      si_max        <= start_si_max;
      offset        <= start_offset;
      range         <= start_range;
      booking       <= start_booking;
      fixed_service <= start_fixed_service;
    end
    if (state == COMMIT_LOOK) begin
      node        <= rsp.node;
      node.state  <= node_state(rsp.node, wheel[port]);
      min_node    <= rsp.min_node;
      min_pending <= min_linked(rsp.min_node, wheel[port]);
    end
    if (state == COMMIT_TAKE) slot_word <= rsp.word[bank_of(node_word)];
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
    place_op.node.aged = 1'b0;
    place_op.node.fixed_like = fixed_like;
    place_op.node.service = service;
    place_op.node.fixed_service = fixed_service;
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
      place_op.base = rebook ? own_frame : move_frame;
      place_op.window = '0;
      place_op.node.missed = node.missed || missing;
      place_op.node.deadline = deadline;
    end
  end

  // UNLINK
  // The previous link of a head and the next link of a tail are never read, so only an event in
  // the middle of its list rewrites its neighbours.
  /* verilator lint_off UNUSEDSIGNAL */  // the SImin head stays in the word
  slot_t lane;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_word_t released;
  logic is_head;
  logic is_tail;

  always_comb begin
    lane = slot_word[node_lane];
    is_head = lane.max_valid && (lane.max_head == local_index);
    is_tail = lane.max_valid && (lane.max_tail == local_index);
    middle = !is_head && !is_tail;
    released = slot_word;
    if (is_head && is_tail) begin
      released[node_lane].max_valid = 1'b0;
    end else if (is_head) begin
      released[node_lane].max_head = node.next;
    end else if (is_tail) begin
      released[node_lane].max_tail = node.prev;
    end
    released[node_lane].booked = (lane.booked > BOOK_W'(node.booked)) ?
        lane.booked - BOOK_W'(node.booked) : '0;
  end

  // RAM REQUESTS
  node_t stored;

  // A modify that leaves the event in place still rewrites the node, because the fixed pass serves
  // from it. A due node is stored as due, so its stamp no longer counts.
  always_comb begin
    stored = node;
    stored.fixed_like = fixed_like;
    stored.service = service;
    stored.fixed_service = fixed_service;
    stored.si_max = si_max;
    stored.offset = offset;
    stored.range = range;
    stored.deadline = deadline;
  end

  always_comb begin
    req = '0;

    // Node and SImin state
    req.node.enable = state == COMMIT_READ;
    req.node.port = port;
    req.node.addr = local_index;
    req.min_node.enable = state == COMMIT_READ;
    req.min_node.port = port;
    req.min_node.addr = local_index;

    // Slot word of the linked slot
    req.word[bank_of(node_word)].enable = (state == COMMIT_FETCH) && remove;
    req.word[bank_of(node_word)].port = port;
    req.word[bank_of(node_word)].addr = bank_addr_of(node_word);

    // Unlink and release
    if (state == COMMIT_UNLINK) begin
      req.word[bank_of(node_word)].enable = 1'b1;
      req.word[bank_of(node_word)].write  = 1'b1;
      req.word[bank_of(node_word)].data   = released;
    end

    // Neighbours, read back to back and written as their data arrives
    case (state)
      COMMIT_PREV_READ: begin
        req.node.enable = 1'b1;
        req.node.addr   = node.prev;
      end
      COMMIT_NEXT_READ: begin
        req.node.enable = 1'b1;
        req.node.addr   = node.next;
      end
      COMMIT_PREV_WRITE: begin
        req.node.enable = 1'b1;
        req.node.write = 1'b1;
        req.node.addr = node.prev;
        req.node.data = rsp.node;
        req.node.data.next = node.next;
      end
      COMMIT_NEXT_WRITE: begin
        req.node.enable = 1'b1;
        req.node.write = 1'b1;
        req.node.addr = node.next;
        req.node.data = rsp.node;
        req.node.data.prev = node.prev;
      end
      default: ;
    endcase

    // Node and SImin state of a commit that places nothing. A linked SImin event takes the tier
    // of a modify, so it sets the eligible bit of the tier the Alloc-ID has when it fires.
    if (state == COMMIT_APPLY) begin
      req.min_node.enable = (op != COMMIT_MODIFY) || retier;
      req.min_node.write = 1'b1;
      req.min_node.data = min_node;
      req.min_node.data.active = (op == COMMIT_MODIFY) ? min_node.active : (op == COMMIT_ACTIVATE);
      req.min_node.data.live = min_node.live && !clear;
      req.min_node.data.service = service;
      req.node.enable = !place && (node.state != NODE_IDLE);
      req.node.write = 1'b1;
      req.node.data = stored;
      if (op == COMMIT_DEACTIVATE) begin
        req.node.data = '0;
        req.node.data.fixed_service.granted = node.fixed_service.granted;
      end
    end
  end

endmodule
