class sgn_cal_model;
  typedef enum {
    EVENT_IDLE,
    EVENT_LINKED,
    EVENT_DUE
  } event_state_e;

  // Whether the walked-node table holds the node. A node walked while the table may have been
  // full, because inserts of other ports were still on their way, is held or not.
  typedef enum {
    HELD_NO,
    HELD_YES,
    HELD_MAYBE
  } held_e;

  typedef struct {
    event_state_e state;
    int unsigned frame;  // frame whose walk fires the SImax event
    bit carry;
    bit missed;
    bit fixed_like;
    int unsigned prev_service;
    int unsigned deadline;
    int unsigned booked;
    int unsigned si_max;
    int unsigned offset;
    int unsigned range;
    service_e service;
    node_service_t fixed_service;
    held_e held;
    int unsigned due_from;  // walked slots of the port when the SImax event became due
    bit min_linked;
    bit min_live;
    int unsigned min_frame;  // frame whose walk takes the SImin event
    int unsigned min_target;
    service_e min_service;  // tier whose eligible bit the SImin event sets
  } alloc_t;

  typedef struct {
    int local_index;
    map_mask_t maps;
  } fire_t;

  alloc_t allocs[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned booked[NUM_PORTS][WHEEL_SLOTS];
  int unsigned budget[NUM_PORTS];
  int misses[NUM_PORTS][$];  // Alloc-IDs of expected SImax misses, in order
  int miss_total[NUM_PORTS];
  string error;  // first inconsistency found in the model itself
  int first_fits;
  int later_fits;
  int least_booked;
  int over_budget[NUM_PORTS];  // placements that booked a slot past the budget
  int unsigned walked[NUM_PORTS];  // slots walked since reset
  int slot_list[NUM_PORTS][WHEEL_SLOTS][$];  // SImax events of a slot in list order
  int held_sure;  // nodes the table holds
  int held_unsure;  // nodes the table may hold
  int on_way[NUM_PORTS];  // inserts of held nodes posted and perhaps not yet drained
  int table_full;  // walked nodes that found the table full
  int merges[$];  // node bytes a modify hands to the word, in commit order
  int kept_bytes;  // served inserts that left the node's own bytes in place

  function new();
    reset();
  endfunction

  function void reset();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < ALLOCS_PER_PORT; index++) begin
        allocs[port][index] = '{
            state: EVENT_IDLE,
            min_service: SVC_FIXED,
            service: SVC_FIXED,
            fixed_service: '0,
            held: HELD_NO,
            default: 0
        };
      end
      for (int slot = 0; slot < WHEEL_SLOTS; slot++) begin
        booked[port][slot] = 0;
        slot_list[port][slot].delete();
      end
      on_way[port] = 0;
      walked[port] = 0;
      misses[port].delete();
      merges.delete();
      over_budget[port] = 0;
    end
    held_sure = 0;
    held_unsure = 0;
    error = "";
  endfunction

  // FRAME ARITHMETIC
  // Sums and differences wrap modulo 2^32 first, which keeps them right modulo 2^16.
  static function int unsigned wrap(int unsigned value);
    return value & 32'hFFFF;
  endfunction

  static function bit at_or_before(int unsigned a, int unsigned b);
    return wrap(b - a) < 32'h8000;
  endfunction

  static function bit frame_before(int unsigned a, int unsigned b);
    return at_or_before(a, b) && (wrap(a) != wrap(b));
  endfunction

  static function int unsigned slot_of(int unsigned frame);
    return frame % WHEEL_SLOTS;
  endfunction

  static function map_mask_t due_maps(bit urgent, bit fixed_like);
    map_mask_t maps;
    maps = '0;
    if (urgent) maps[MAP_DUE_CARRY] = 1'b1;
    else if (fixed_like) maps[MAP_DUE_FIXED] = 1'b1;
    else maps[MAP_DUE_OTHER] = 1'b1;
    return maps;
  endfunction

  // Only non-assured and best effort have a surplus tier.
  static function map_mask_t eligible_maps(service_e service);
    map_mask_t maps;
    maps = '0;
    if (service == SVC_NON_ASSURED) maps[MAP_ELIGIBLE_NA] = 1'b1;
    if (service == SVC_BEST_EFFORT) maps[MAP_ELIGIBLE_BE] = 1'b1;
    return maps;
  endfunction

  // BOOKING
  // First candidate with room in the budget, else the least booked one, the earliest on ties.
  function int unsigned place(int port, int unsigned base, int unsigned range, int unsigned amount);
    int unsigned least;
    for (int unsigned step = 0; step <= range; step++) begin
      if (booked[port][slot_of(base+step)] + amount <= budget[port]) begin
        booked[port][slot_of(base+step)] += amount;
        if (step == 0) first_fits++;
        else later_fits++;
        return wrap(base + step);
      end
    end
    least = 0;
    for (int unsigned step = 1; step <= range; step++) begin
      if (booked[port][slot_of(base+step)] < booked[port][slot_of(base+least)]) least = step;
    end
    booked[port][slot_of(base+least)] += amount;
    if (range != 0) least_booked++;
    over_budget[port]++;
    return wrap(base + least);
  endfunction

  // LIST ORDER
  // A placement appends its event to the SImax list of its slot, and the walk reads the list from
  // its head, which decides the nodes that still find room in the table.
  function void link(int port, int index);
    slot_list[port][slot_of(allocs[port][index].frame)].push_back(index);
  endfunction

  function void unlink(int port, int index);
    int unsigned slot;
    slot = slot_of(allocs[port][index].frame);
    foreach (slot_list[port][slot][position]) begin
      if (slot_list[port][slot][position] == index) begin
        slot_list[port][slot].delete(position);
        return;
      end
    end
    if (error == "") error = $sformatf("port %0d Alloc-ID %0d not in its slot list", port, index);
  endfunction

  // WALKED-NODE TABLE
  function void release_node(int port, int index);
    case (allocs[port][index].held)
      HELD_YES: held_sure--;
      HELD_MAYBE: held_unsure--;
      default: ;
    endcase
    allocs[port][index].held = HELD_NO;
  endfunction

  // A commit forgets the node, and the port has no insert on its way.
  function void forget(int port, int index);
    release_node(port, index);
    on_way[port] = 0;
  endfunction

  // An insert takes the node when it drains, which the model cannot see, so the entry counts as
  // possibly held until the port is known to be drained.
  function void take(int port, int index);
    if (allocs[port][index].held != HELD_NO) on_way[port]++;
    release_node(port, index);
  endfunction

  function void drained(int port);
    on_way[port] = 0;
  endfunction

  function void fill(int port, int index);
    int unsigned most;
    most = held_sure + held_unsure;
    foreach (on_way[other]) most += on_way[other];
    if (most < DUE_DEPTH) begin
      allocs[port][index].held = HELD_YES;
      held_sure++;
    end else if (held_sure >= DUE_DEPTH) begin
      allocs[port][index].held = HELD_NO;
      table_full++;
    end else begin
      allocs[port][index].held = HELD_MAYBE;
      held_unsure++;
    end
  endfunction

  function void drop_port(int port);
    for (int index = 0; index < ALLOCS_PER_PORT; index++) release_node(port, index);
    on_way[port] = 0;
  endfunction

  // Answer expected of a lookup: 1 for a hit, 0 for a miss, -1 when either may come.
  function int lookup(int port, int index);
    case (allocs[port][index].held)
      HELD_YES: return 1;
      HELD_MAYBE: return -1;
      default: return 0;
    endcase
  endfunction

  function void release_booking(int port, int index);
    int unsigned slot;
    unlink(port, index);
    slot = slot_of(allocs[port][index].frame);
    if (booked[port][slot] > allocs[port][index].booked)
      booked[port][slot] -= allocs[port][index].booked;
    else booked[port][slot] = 0;
  endfunction

  // An event due through 2^14 walked slots has missed whatever its deadline reads. The calendar
  // marks it within ALLOCS_PER_PORT slots more, and before that its deadline is still before the
  // list in every case the tests make.
  function bit aged(int port, int index);
    return walked[port] - allocs[port][index].due_from >= (1 << 14) + ALLOCS_PER_PORT;
  endfunction

  function void count_miss(int port, int index);
    allocs[port][index].missed = 1'b1;
    misses[port].push_back(index);
    miss_total[port]++;
  endfunction

  // COMMITS
  // Each returns whether the commit clears the bitmap bits of the Alloc-ID.
  function bit activate(int port, int index, int unsigned list_frame, bit fixed_like,
                        int unsigned si_max, int unsigned offset, int unsigned range,
                        int unsigned amount, service_e service, node_service_t fixed_service);
    bit clears;
    forget(port, index);
    clears = allocs[port][index].state != EVENT_IDLE;
    if (allocs[port][index].state == EVENT_LINKED) release_booking(port, index);
    if (clears) allocs[port][index].min_live = 1'b0;
    allocs[port][index].fixed_like = fixed_like;
    allocs[port][index].si_max = si_max;
    allocs[port][index].offset = offset;
    allocs[port][index].range = range;
    allocs[port][index].carry = 1'b0;
    allocs[port][index].missed = 1'b0;
    allocs[port][index].prev_service = wrap(list_frame - offset);
    allocs[port][index].deadline = wrap(allocs[port][index].prev_service + si_max);
    allocs[port][index].service = service;
    allocs[port][index].fixed_service = fixed_service;
    allocs[port][index].fixed_service.granted = '0;
    allocs[port][index].fixed_service.keep_granted = 1'b0;
    allocs[port][index].frame = place(port, list_frame, range, amount);
    link(port, index);
    allocs[port][index].booked = amount;
    allocs[port][index].state  = EVENT_LINKED;
    return clears;
  endfunction

  function bit modify(int port, int index, int unsigned list_frame, bit fixed_like,
                      int unsigned si_max, int unsigned offset, int unsigned range,
                      int unsigned amount, service_e service, node_service_t fixed_service);
    bit changed;
    bit long_past;
    int unsigned wanted;
    forget(port, index);
    if (allocs[port][index].state == EVENT_IDLE) return 1'b0;
    if (allocs[port][index].min_linked) allocs[port][index].min_service = service;
    changed = (si_max != allocs[port][index].si_max) || (offset != allocs[port][index].offset);
    allocs[port][index].deadline = wrap(allocs[port][index].prev_service + si_max);
    // A previous service that reads as ahead of the list frame is 2^15 or more frames back.
    long_past = !at_or_before(allocs[port][index].prev_service, list_frame);
    if (changed && (allocs[port][index].state == EVENT_LINKED)) begin
      release_booking(port, index);
      if (!allocs[port][index].missed
          && (long_past || frame_before(allocs[port][index].deadline, list_frame))) begin
        count_miss(port, index);
      end
      wanted = wrap(allocs[port][index].prev_service + offset);
      if (long_past || at_or_before(wanted, list_frame)) wanted = list_frame;
      allocs[port][index].frame = place(port, wanted, 0, amount);
      link(port, index);
      allocs[port][index].booked = amount;
    end else if ((allocs[port][index].state == EVENT_LINKED) && !allocs[port][index].carry &&
                 (amount != allocs[port][index].booked)) begin
      // Re-booked in its own frame, as a placement with one candidate
      release_booking(port, index);
      allocs[port][index].frame = place(port, allocs[port][index].frame, 0, amount);
      link(port, index);
      allocs[port][index].booked = amount;
    end

    // The node is rewritten wherever the event is, and its bytes go to the word first.
    if (allocs[port][index].fixed_service.granted != 0)
      merges.push_back(int'(allocs[port][index].fixed_service.granted));
    allocs[port][index].service = service;
    allocs[port][index].fixed_service = fixed_service;
    allocs[port][index].fixed_service.granted = '0;
    allocs[port][index].fixed_service.keep_granted = 1'b0;
    allocs[port][index].fixed_like = fixed_like;
    allocs[port][index].si_max = si_max;
    allocs[port][index].offset = offset;
    allocs[port][index].range = range;
    return 1'b0;
  endfunction

  function bit deactivate(int port, int index);
    forget(port, index);
    if (allocs[port][index].state == EVENT_LINKED) release_booking(port, index);
    allocs[port][index].state = EVENT_IDLE;
    allocs[port][index].min_live = 1'b0;
    return 1'b1;
  endfunction

  // INSERTS
  function void served(int port, int index, int unsigned list_frame, int unsigned si_max,
                       int unsigned offset, int unsigned range, int unsigned amount,
                       service_e service, node_service_t fixed_service);
    if (allocs[port][index].state != EVENT_DUE) return;
    take(port, index);
    if (!allocs[port][index].missed
        && (aged(port, index) || frame_before(allocs[port][index].deadline, list_frame))) begin
      count_miss(port, index);
    end
    allocs[port][index].prev_service = list_frame;
    allocs[port][index].deadline = wrap(list_frame + si_max);
    allocs[port][index].missed = 1'b0;
    allocs[port][index].carry = 1'b0;
    allocs[port][index].si_max = si_max;
    allocs[port][index].offset = offset;
    allocs[port][index].range = range;
    allocs[port][index].service = service;
    if (fixed_service.keep_granted) begin
      fixed_service.granted = allocs[port][index].fixed_service.granted;
      kept_bytes++;
    end
    fixed_service.keep_granted = 1'b0;
    allocs[port][index].fixed_service = fixed_service;
    allocs[port][index].frame = place(port, wrap(list_frame + offset), range, amount);
    link(port, index);
    allocs[port][index].booked = amount;
    allocs[port][index].state  = EVENT_LINKED;
  endfunction

  function void carried(int port, int index, int unsigned list_frame);
    if (allocs[port][index].state != EVENT_DUE) return;
    take(port, index);
    if (!allocs[port][index].missed
        && (aged(port, index) || at_or_before(allocs[port][index].deadline, list_frame))) begin
      count_miss(port, index);
    end
    allocs[port][index].carry = 1'b1;
    allocs[port][index].frame = wrap(list_frame + 1);
    link(port, index);
    allocs[port][index].booked = 0;
    allocs[port][index].state  = EVENT_LINKED;
  endfunction

  // A linked SImin event is never moved. It takes the new target and is carried on to it when
  // its old frame is walked.
  function void si_min_event(int port, int index, int unsigned list_frame, int unsigned si_min,
                             service_e service);
    int unsigned target;
    if (allocs[port][index].state == EVENT_IDLE) return;
    target = wrap(list_frame + si_min);
    allocs[port][index].min_target = target;
    allocs[port][index].min_live = 1'b1;
    allocs[port][index].min_service = service;
    if (!allocs[port][index].min_linked) begin
      allocs[port][index].min_linked = 1'b1;
      allocs[port][index].min_frame  = target;
    end
  endfunction

  // WALK
  // Walking a frame empties its slot, whatever frame its events were placed for. An event can be
  // found a turn late after a tick jump or a commit into the slot just walked, or early when it
  // was placed more than a turn ahead. A live SImin event is linked again at its target when the
  // walked frame is before it, and a target later in the same walk fires when its slot comes.
  function void walk(int port, int unsigned first_frame, int unsigned count, ref fire_t fires[$]);
    fires.delete();
    drop_port(port);
    for (int unsigned step = 0; step < count; step++) begin
      int unsigned frame;
      int listed;
      frame = wrap(first_frame + step);
      walked[port]++;
      listed = slot_list[port][slot_of(frame)].size();
      foreach (slot_list[port][slot_of(
          frame
      )][position]) begin
        fill(port, slot_list[port][slot_of(frame)][position]);
      end
      slot_list[port][slot_of(frame)].delete();
      for (int index = 0; index < ALLOCS_PER_PORT; index++) begin
        if ((allocs[port][index].state == EVENT_LINKED) && (slot_of(
                allocs[port][index].frame
            ) == slot_of(
                frame
            ))) begin
          listed--;
          allocs[port][index].state = EVENT_DUE;
          allocs[port][index].due_from = walked[port];
          fires.push_back('{index,
                          due_maps
                          (
                              allocs[port][index].missed
                              || (
                              slot_of
                              (
                                  allocs[port][index].deadline
                              ) ==
                              slot_of
                              (
                                  allocs[port][index].frame
                              )
                              ),
                              allocs[port][index].fixed_like
                          )
                          });
        end
        if (allocs[port][index].min_linked && (slot_of(
                allocs[port][index].min_frame
            ) == slot_of(
                frame
            ))) begin
          if (!allocs[port][index].min_live) begin
            allocs[port][index].min_linked = 1'b0;
          end else if (frame_before(frame, allocs[port][index].min_target)) begin
            allocs[port][index].min_frame = allocs[port][index].min_target;
          end else begin
            allocs[port][index].min_linked = 1'b0;
            allocs[port][index].min_live   = 1'b0;
            if (eligible_maps(allocs[port][index].min_service) != '0) begin
              fires.push_back('{index, eligible_maps(allocs[port][index].min_service)});
            end
          end
        end
      end
      booked[port][slot_of(frame)] = 0;
      if ((listed != 0) && (error == "")) begin
        error = $sformatf("port %0d frame %0d: slot list out of step with the events", port, frame);
      end
    end
  endfunction

  function bit is_active(int port, int index);
    return allocs[port][index].state != EVENT_IDLE;
  endfunction

  function bit is_due(int port, int index);
    return allocs[port][index].state == EVENT_DUE;
  endfunction

endclass
