// Node and slot word formats of the calendar and the access records of its RAM banks.
package sgn_cal_pkg;
  import sgn_pkg::*;

  // SLOT WORDS
  localparam int unsigned CANDIDATES = 1 << RANGE_W;
  // Eight slots per word, so the window of a placement spans two words, one from each bank.
  localparam int unsigned SLOTS_PER_WORD =
      (WHEEL_SLOTS >= 2 * CANDIDATES) ? CANDIDATES : WHEEL_SLOTS / 2;
  localparam int unsigned LANE_W = $clog2(SLOTS_PER_WORD);
  localparam int unsigned SLOT_WORDS = WHEEL_SLOTS / SLOTS_PER_WORD;
  localparam int unsigned WORD_W = $clog2(SLOT_WORDS);
  localparam int unsigned WORD_BANKS = 2;
  localparam int unsigned BANK_DEPTH = SLOT_WORDS / WORD_BANKS;
  localparam int unsigned BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  // Every booking of a port can sit in one slot without the sum wrapping.
  localparam int unsigned BOOK_W = BYTES_W + LOCAL_W;

  // The SImax list is terminated by its tail, so the next link of a tail and the previous link of
  // a head are never read.
  typedef struct packed {
    logic [BOOK_W-1:0] booked;
    logic max_valid;
    logic [LOCAL_W-1:0] max_head;
    logic [LOCAL_W-1:0] max_tail;
    logic min_valid;
    logic [LOCAL_W-1:0] min_head;
  } slot_t;

  typedef slot_t [SLOTS_PER_WORD-1:0] slot_word_t;

  // QUEUE
  // The flop head takes the inserts of a job of 60 fixed services without spilling to the RAM,
  // while the drain links one every second cycle and walks of other ports hold it. The small
  // build keeps a head of eight.
  localparam int unsigned QUEUE_HEAD_DEPTH = (INSERT_QUEUE_DEPTH > 128) ? 64 : 8;
  localparam int unsigned QUEUE_ADDR_W = $clog2(INSERT_QUEUE_DEPTH);
  // Walked SImax nodes held for their re-insert and the fixed pass. At most two ports hold nodes
  // at once, and the second activity mix walks up to 73 events for one list.
  localparam int unsigned DUE_DEPTH = (ALLOCS_PER_PORT >= 64) ? 160 : 2;
  localparam int unsigned QUEUE_COUNT_W = QUEUE_ADDR_W + 1;
  localparam int unsigned MISS_DEPTH = 3;

  typedef struct packed {
    insert_kind_e kind;
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] local_index;
    service_e service;
    logic [FRAME_W-1:0] list_frame;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] si_min;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
    logic [BYTES_W-1:0] booking;
    node_service_t fixed_service;
  } insert_entry_t;

  // NODES
  // Each port counts the slots its walks pass, modulo 2^16, and a linked node keeps the count at
  // which the walk next reaches its slot. The walk writes no SImax node, so a linked event whose
  // stamp has been reached is due. The count keeps rising when the frame number jumps back, where
  // a stamp in frames would leave events that were walked before the jump looking linked.
  localparam int unsigned STAMP_W = FRAME_W;

  // Age in counts at which the scrub writes a due node back as due, far short of the 2^15 at
  // which its stamp would compare as ahead again, and far past any SImax.
  localparam logic [STAMP_W-1:0] SCRUB_AGE = STAMP_W'(1) << (STAMP_W - 2);

  // Walk position of a port. A visit that is not the slot after the last one raises the count by
  // the slots it passed over as well. Their linked nodes then hold stamps one turn short until the
  // walk comes round to them, and the debt fields name those stamps.
  typedef struct packed {
    logic started;  // walked since reset
    logic [SLOT_W-1:0] slot;  // slot of the last visit
    logic [STAMP_W-1:0] count;  // count of the last visit
    logic debt;
    logic [STAMP_W-1:0] debt_base;  // count before the visit that passed slots over
    logic [SLOT_W-1:0] debt_slots;  // slots it passed over
  } wheel_t;

  // A node is stored idle or linked, and due once the scrub has written it back.
  typedef enum logic [1:0] {
    NODE_IDLE = 2'd0,
    NODE_LINKED = 2'd1,
    NODE_DUE = 2'd2
  } node_state_e;

  typedef struct packed {
    node_state_e state;
    logic carry;
    logic missed;
    logic aged;  // due for SCRUB_AGE counts, so its deadline has passed
    logic fixed_like;
    service_e service;
    node_service_t fixed_service;  // what the fixed pass serves from the node
    logic [SLOT_W-1:0] slot;
    logic [STAMP_W-1:0] stamp;  // count of the visit that finds the event
    logic [FRAME_W-1:0] prev_service;
    logic [FRAME_W-1:0] deadline;
    logic [BYTES_W-1:0] booked;
    logic [SI_W-1:0] si_max;
    logic [SI_W-1:0] offset;
    logic [RANGE_W-1:0] range;
    logic [LOCAL_W-1:0] next;
    logic [LOCAL_W-1:0] prev;
  } node_t;

  typedef struct packed {
    logic active;  // set by an activation, cleared by a deactivation
    logic linked;  // linked until the walk of its stamp
    logic live;  // cleared by a deactivation, so the event fires nothing
    service_e service;  // the tier whose eligible bit the event sets
    logic [FRAME_W-1:0] target;  // frame from which the Alloc-ID is eligible
    logic [STAMP_W-1:0] stamp;
    logic next_valid;
    logic [LOCAL_W-1:0] next;
  } min_node_t;

  // PLACEMENT OPERATIONS
  typedef enum logic [1:0] {
    PLACE_SERVED = 2'd0,
    PLACE_CARRY  = 2'd1,
    PLACE_SI_MIN = 2'd2,
    PLACE_COMMIT = 2'd3
  } place_kind_e;

  typedef struct packed {
    place_kind_e kind;
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] local_index;
    logic [FRAME_W-1:0] list_frame;
    logic [FRAME_W-1:0] base;  // first candidate frame
    logic [RANGE_W-1:0] window;  // candidates after the first
    logic [BYTES_W-1:0] booking;
    service_e service;  // tier of an SImin event
    node_t node;  // node written, slot, stamp and links filled in by the placement
  } place_op_t;

  // RAM ACCESS RECORDS
  typedef struct packed {
    logic enable;
    logic write;
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] addr;
    node_t data;
  } node_req_t;

  typedef struct packed {
    logic enable;
    logic write;
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] addr;
    min_node_t data;
  } min_node_req_t;

  typedef struct packed {
    logic enable;
    logic write;
    logic [PORT_W-1:0] port;
    logic [BANK_ADDR_W-1:0] addr;
    slot_word_t data;
  } word_req_t;

  typedef struct packed {
    node_req_t node;
    min_node_req_t min_node;
    word_req_t [WORD_BANKS-1:0] word;
  } ram_req_t;

  typedef struct packed {
    node_t node;
    min_node_t min_node;
    slot_word_t [WORD_BANKS-1:0] word;
  } ram_rsp_t;

  // HELPERS
  // These take whole slots, words and frames and use some of their bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WORD_W-1:0] word_of(input logic [SLOT_W-1:0] slot);
    return WORD_W'(slot >> LANE_W);
  endfunction

  function automatic logic [LANE_W-1:0] lane_of(input logic [SLOT_W-1:0] slot);
    return slot[LANE_W-1:0];
  endfunction

  // Even words sit in bank 0 and odd words in bank 1.
  function automatic logic bank_of(input logic [WORD_W-1:0] word);
    return word[0];
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] bank_addr_of(input logic [WORD_W-1:0] word);
    return BANK_ADDR_W'({1'b0, word} >> 1);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_of(input logic [FRAME_W-1:0] frame);
    return frame[SLOT_W-1:0];
  endfunction

  // Frame a strictly before frame b, modulo 2^16.
  function automatic logic frame_before(input logic [FRAME_W-1:0] a, input logic [FRAME_W-1:0] b);
    return frame_at_or_before(a, b) && (a != b);
  endfunction

  // Later of two frames, modulo 2^16.
  function automatic logic [FRAME_W-1:0] frame_max(input logic [FRAME_W-1:0] a,
                                                   input logic [FRAME_W-1:0] b);
    return frame_at_or_before(a, b) ? b : a;
  endfunction

  function automatic logic [FRAME_W-1:0] frame_add(input logic [FRAME_W-1:0] frame,
                                                   input logic [SI_W-1:0] frames);
    return frame + FRAME_W'(frames);
  endfunction

  // Slots from one slot on to another, 1 to WHEEL_SLOTS, so a slot is a whole turn from itself.
  function automatic logic [STAMP_W-1:0] slot_distance(input logic [SLOT_W-1:0] to,
                                                       input logic [SLOT_W-1:0] from);
    return STAMP_W'(SLOT_W'(to - from - 1'b1)) + 1'b1;
  endfunction

  // Position after a visit of a slot. A debt is settled once the count has come a turn past the
  // last slot passed over.
  function automatic wheel_t visit(input wheel_t wheel, input logic [SLOT_W-1:0] slot);
    wheel_t next;
    logic [STAMP_W-1:0] step;
    step = wheel.started ? slot_distance(slot, wheel.slot) : STAMP_W'(1);
    next = wheel;
    next.started = 1'b1;
    next.slot = slot;
    next.count = wheel.count + step;
    if (step != STAMP_W'(1)) begin
      next.debt = 1'b1;
      next.debt_base = wheel.count;
      next.debt_slots = SLOT_W'(step - 1'b1);
    end else if (next.count - wheel.debt_base
                 >= STAMP_W'(wheel.debt_slots) + STAMP_W'(WHEEL_SLOTS)) begin
      next.debt = 1'b0;
    end
    return next;
  endfunction

  // The walk has reached a stamp. A stamp that the last jump passed over is reached a turn later.
  function automatic logic stamp_reached(input wheel_t wheel, input logic [STAMP_W-1:0] stamp);
    logic [STAMP_W-1:0] past_base;
    logic [STAMP_W-1:0] behind;
    past_base = stamp - wheel.debt_base;
    behind = wheel.count - stamp;
    if (wheel.debt && (past_base != '0) && (past_base <= STAMP_W'(wheel.debt_slots))
        && (behind < STAMP_W'(WHEEL_SLOTS))) begin
      return 1'b0;
    end
    return frame_at_or_before(stamp, wheel.count);
  endfunction

  // A node is linked at most a turn ahead of the walk, and a due one is written back as due
  // before its stamp is 2^15 behind, so the state holds however long the port has walked.
  function automatic node_state_e node_state(input node_t node, input wheel_t wheel);
    if (node.state != NODE_LINKED) return node.state;
    return stamp_reached(wheel, node.stamp) ? NODE_DUE : NODE_LINKED;
  endfunction

  // An SImin event still waits in a slot that the port has not walked.
  function automatic logic min_linked(input min_node_t node, input wheel_t wheel);
    return node.linked && !stamp_reached(wheel, node.stamp);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Bitmap of a due SImax event. An event that must be served in this list, or has already missed,
  // goes to the map scanned first whatever its type, so a short list refuses events that can still
  // wait a frame.
  function automatic map_mask_t due_map(input logic missed, input logic [SLOT_W-1:0] deadline_slot,
                                        input logic [SLOT_W-1:0] slot, input logic fixed_like);
    map_mask_t mask;
    logic urgent;
    urgent = missed || (deadline_slot == slot);
    mask   = '0;
    if (urgent) mask[MAP_DUE_CARRY] = 1'b1;
    else if (fixed_like) mask[MAP_DUE_FIXED] = 1'b1;
    else mask[MAP_DUE_OTHER] = 1'b1;
    return mask;
  endfunction

  // Eligible bitmap of a surplus tier. Fixed and assured Alloc-IDs have no surplus tier.
  function automatic map_mask_t eligible_map(input service_e service);
    map_mask_t mask;
    mask = '0;
    mask[MAP_ELIGIBLE_NA] = service == SVC_NON_ASSURED;
    mask[MAP_ELIGIBLE_BE] = service == SVC_BEST_EFFORT;
    return mask;
  endfunction

endpackage
