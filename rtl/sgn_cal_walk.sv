// Wheel walker: empties the slots of a walk request and sets the bitmap bits of their events.
module sgn_cal_walk
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUEST
    input  logic                 start,
    input  logic [   PORT_W-1:0] start_port,
    input  logic [  FRAME_W-1:0] start_frame,
    input  logic [CATCHUP_W-1:0] start_count,
    output logic                 done,

    // RAMS
    output ram_req_t req,
    input  ram_rsp_t rsp,

    // WALK POSITION
    input  wheel_t              wheel,
    output logic                slot_done,
    output logic   [SLOT_W-1:0] visit_slot,

    // BITMAPS
    output logic                    bits_valid,
    output logic      [LOCAL_W-1:0] bits_local,
    output map_mask_t               bits_maps,

    // SIMAX NODES AS READ
    output logic               due,
    output logic [LOCAL_W-1:0] due_local,

    output logic [PORT_W-1:0] port
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_HEAD,
    WALK_FETCH,
    WALK_CLEAR,
    WALK_CHASE
  } walk_state_e;

  walk_state_e state;
  logic [FRAME_W-1:0] frame;
  logic [SLOT_W-1:0] slot;
  logic [CATCHUP_W-1:0] remaining;
  logic word_bank;
  slot_t lane;
  slot_word_t cleared_word;

  // The two lists are walked side by side: the SImax list reads in even cycles of the chase and
  // the SImin list in odd ones. Read data comes back two cycles after the request, so each list
  // requests its next node in the cycle its answer arrives, from the link just read, and makes
  // one dependent read every two cycles. The clear cycle of the slot is the first even cycle, or
  // the first odd one when the slot has no SImax list.
  logic phase;
  logic max_active;
  logic max_wait;
  logic max_last;
  logic [LOCAL_W-1:0] max_node;
  logic [LOCAL_W-1:0] max_tail;
  logic max_seen;
  logic [LOCAL_W-1:0] max_seen_node;
  logic max_seen_missed;
  logic max_seen_fixed_like;
  logic [SLOT_W-1:0] max_seen_deadline;
  logic [SLOT_W-1:0] max_seen_slot;
  logic min_active;
  logic min_wait;
  logic [LOCAL_W-1:0] min_node;
  logic min_seen;
  logic [LOCAL_W-1:0] min_seen_node;
  service_e min_seen_service;

  // A relink reads the slot word of the target when the node arrives and writes the word and the
  // node two cycles later, in an odd cycle that the SImin list leaves free for it.
  logic relink;
  logic relinking;
  logic [LOCAL_W-1:0] relink_node;
  min_node_t relink_data;
  logic [WORD_W-1:0] relink_word;
  logic [LANE_W-1:0] relink_lane;
  slot_word_t relinked_word;
  min_node_t relinked_node;

  // Every SImin node that leaves its list, fired or dead, is written back with linked cleared in
  // the cycle its answer arrives, in place of the next read. Its stamp would otherwise read as
  // linked again 2^15 walked slots later, and the next SImin insert would be taken as an update
  // and lost. A dead node therefore costs four cycles, as a fired one does.
  min_node_t unlinked_node;

  logic [STAMP_W-1:0] visit_count;  // count of the slot being walked

  logic chase_end;
  logic finishing;  // last slot ended, its last bitmap operation is still registered
  logic slot_end;
  logic max_start;
  logic min_start;
  logic max_issue;
  logic min_issue;
  logic max_answer;
  logic min_answer;
  logic min_fire;
  logic [FRAME_W-1:0] min_ahead;  // frames from the walked frame to the target
  logic min_later;
  logic lane_busy;

  assign slot = slot_of(frame);
  assign visit_slot = slot;
  assign visit_count = visit(wheel, slot).count;
  assign word_bank = bank_of(word_of(slot));
  assign lane = rsp.word[word_bank][lane_of(slot)];
  assign lane_busy = lane.max_valid || lane.min_valid || (lane.booked != '0);

  // First reads of a slot, taken from the slot word as it arrives in the clear cycle
  assign max_start = (state == WALK_CLEAR) && lane.max_valid;
  assign min_start = (state == WALK_CLEAR) && lane.min_valid && !lane.max_valid;

  assign max_answer = (state == WALK_CHASE) && !phase && max_wait;
  assign min_answer = (state == WALK_CHASE) && phase && min_wait;
  assign max_last = max_node == max_tail;

  // A live SImin event is linked again at its target when the walked frame is before it and the
  // target lies past the request. A target within the rest of the request fires now instead of
  // at its own slot, which sets the same bit before the walk is done.
  assign min_ahead = rsp.min_node.target - frame;
  assign min_later = !min_ahead[FRAME_W-1] && (min_ahead >= FRAME_W'(remaining));
  assign relink = min_answer && rsp.min_node.live && min_later;
  assign min_fire = min_answer && rsp.min_node.live && !min_later;

  assign max_issue = max_start || (max_answer && !max_last)
      || ((state == WALK_CHASE) && !phase && max_active && !max_wait);
  assign min_issue = min_start
      || ((state == WALK_CHASE) && phase && min_active && !min_wait && !relinking);

  assign chase_end = !max_active && !max_wait && !min_active && !min_wait && !relinking;
  assign slot_done = slot_end;
  assign slot_end = ((state == WALK_CLEAR) && !lane.max_valid && !lane.min_valid)
      || ((state == WALK_CHASE) && chase_end);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= WALK_IDLE;
      done       <= 1'b0;
      finishing  <= 1'b0;
      phase      <= 1'b0;
      max_active <= 1'b0;
      max_wait   <= 1'b0;
      max_seen   <= 1'b0;
      min_active <= 1'b0;
      min_wait   <= 1'b0;
      min_seen   <= 1'b0;
      relinking  <= 1'b0;
    end else begin
      finishing <= 1'b0;
      done      <= finishing;
      max_seen  <= max_answer;
      min_seen  <= min_fire;
      if (relink) relinking <= 1'b1;
      else if (state == WALK_CHASE && phase) relinking <= 1'b0;
      case (state)
        WALK_IDLE: begin
          if (start) state <= WALK_HEAD;
        end
        WALK_HEAD: begin
          state <= WALK_FETCH;
        end
        WALK_FETCH: begin
          state <= WALK_CLEAR;
        end
        WALK_CLEAR: begin
          phase      <= lane.max_valid;
          max_active <= lane.max_valid;
          max_wait   <= max_start;
          min_active <= lane.min_valid;
          min_wait   <= min_start;
          state      <= WALK_CHASE;
        end
        default: begin
          phase <= !phase;
          if (max_issue) max_wait <= 1'b1;
          else if (max_answer) max_wait <= 1'b0;
          if (max_answer && max_last) max_active <= 1'b0;
          if (min_issue) min_wait <= 1'b1;
          else if (min_answer) min_wait <= 1'b0;
          if (min_answer && !rsp.min_node.next_valid) min_active <= 1'b0;
        end
      endcase

      if (slot_end) begin
        if (remaining == CATCHUP_W'(1)) begin
          state     <= WALK_IDLE;
          finishing <= 1'b1;
        end else begin
          state <= WALK_HEAD;
        end
      end
    end
  end

  // REQUEST AND LIST POINTERS
  always_ff @(posedge clk) begin
    if (start && (state == WALK_IDLE)) begin
      port      <= start_port;
      frame     <= start_frame;
      remaining <= start_count;
    end else if (slot_end) begin
      frame     <= frame + 1'b1;
      remaining <= remaining - 1'b1;
    end
    if (state == WALK_CLEAR) begin
      max_node <= lane.max_head;
      max_tail <= lane.max_tail;
      min_node <= lane.min_head;
    end
    if (max_answer && !max_last) max_node <= rsp.node.next;
    if (min_answer && rsp.min_node.next_valid) min_node <= rsp.min_node.next;
    if (max_answer) begin
      max_seen_node <= max_node;
      max_seen_missed <= rsp.node.missed;
      max_seen_fixed_like <= rsp.node.fixed_like;
      max_seen_deadline <= slot_of(rsp.node.deadline);
      max_seen_slot <= rsp.node.slot;
    end
    if (min_fire) begin
      min_seen_node    <= min_node;
      min_seen_service <= rsp.min_node.service;
    end
    if (relink) begin
      relink_node <= min_node;
      relink_data <= rsp.min_node;
      relink_word <= word_of(slot_of(rsp.min_node.target));
      relink_lane <= lane_of(slot_of(rsp.min_node.target));
    end
  end

  // RELINK
  always_comb begin
    relinked_word = rsp.word[bank_of(relink_word)];
    relinked_word[relink_lane].min_valid = 1'b1;
    relinked_word[relink_lane].min_head = relink_node;
    relinked_node = relink_data;
    relinked_node.linked = 1'b1;
    relinked_node.stamp = visit_count + slot_distance(slot_of(relink_data.target), slot);
    relinked_node.next_valid = rsp.word[bank_of(relink_word)][relink_lane].min_valid;
    relinked_node.next = rsp.word[bank_of(relink_word)][relink_lane].min_head;
  end

  always_comb begin
    unlinked_node = rsp.min_node;
    unlinked_node.linked = 1'b0;
  end

  // BITMAPS
  always_comb begin
    bits_valid = 1'b0;
    bits_local = max_seen_node;
    bits_maps  = due_map(max_seen_missed, max_seen_deadline, max_seen_slot, max_seen_fixed_like);
    if (max_seen) begin
      bits_valid = 1'b1;
    end else if (min_seen) begin
      bits_valid = eligible_map(min_seen_service) != '0;
      bits_local = min_seen_node;
      bits_maps  = eligible_map(min_seen_service);
    end
  end

  // Every SImax node read belongs to the slot being walked, so it is due from now on.
  assign due = max_answer;
  assign due_local = max_node;

  // SCRUB
  // One SImax node of the port is read in the head cycle of each slot, when the walk leaves the
  // node RAM free. A node that has been due for SCRUB_AGE counts is written back as due in the
  // next head cycle, or in the cycle after the last slot, and the read moves on after the write.
  // Jobs serve or carry every due event, so only jobs skipped for that long leave such a node,
  // and the scrub reaches it within ALLOCS_PER_PORT slots. The write also marks the node
  // aged, because its deadline is then long past although the frame numbers may no longer
  // say so, and the placement counts its miss from the mark.
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] scrub_local;
  logic scrub_read;
  logic scrub_asked;  // the answer arrives in the clear cycle
  logic scrub_pending;
  logic scrub_write;
  logic scrub_aged;
  logic [STAMP_W-1:0] scrub_age;
  node_t scrub_node;

  assign scrub_write = scrub_pending && ((state == WALK_HEAD) || finishing);
  assign scrub_read = (state == WALK_HEAD) && !scrub_pending;
  assign scrub_age = visit_count - rsp.node.stamp;
  assign scrub_aged = (rsp.node.state == NODE_LINKED) && (scrub_age >= SCRUB_AGE)
      && !scrub_age[STAMP_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_local   <= '0;
      scrub_asked   <= 1'b0;
      scrub_pending <= 1'b0;
    end else begin
      if (scrub_read) scrub_asked <= 1'b1;
      else if (state == WALK_CLEAR) scrub_asked <= 1'b0;
      if (scrub_write) begin
        scrub_pending <= 1'b0;
        scrub_local[port] <= scrub_local[port] + 1'b1;
      end else if ((state == WALK_CLEAR) && scrub_asked) begin
        if (scrub_aged) scrub_pending <= 1'b1;
        else scrub_local[port] <= scrub_local[port] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state == WALK_CLEAR) && scrub_asked) begin
      scrub_node <= rsp.node;
      scrub_node.state <= NODE_DUE;
      scrub_node.aged <= 1'b1;
    end
  end

  // RAM REQUESTS
  logic relink_write;
  logic unlink_write;

  assign relink_write = relinking && (state == WALK_CHASE) && phase;
  assign unlink_write = min_answer && !relink;

  always_comb begin
    req = '0;

    // Slot word: read, then written back with the slot emptied
    cleared_word = rsp.word[word_bank];
    cleared_word[lane_of(slot)] = '0;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      req.word[bank].port = port;
      req.word[bank].addr = bank_addr_of(word_of(slot));
      req.word[bank].data = cleared_word;
      if (word_bank == bank[0]) begin
        req.word[bank].enable = (state == WALK_HEAD) || ((state == WALK_CLEAR) && lane_busy);
        req.word[bank].write  = state == WALK_CLEAR;
      end
    end

    // SImax list, and the scrub in cycles the list leaves free
    req.node.enable = max_issue || scrub_read || scrub_write;
    req.node.write  = scrub_write;
    req.node.port   = port;
    req.node.addr   = max_start ? lane.max_head : (max_answer ? rsp.node.next : max_node);
    if (scrub_read || scrub_write) req.node.addr = scrub_local[port];
    req.node.data = scrub_node;

    // SImin list
    req.min_node.enable = min_issue || relink_write || unlink_write;
    req.min_node.write = relink_write || unlink_write;
    req.min_node.port = port;
    req.min_node.addr = relink_write ? relink_node
        : (unlink_write ? min_node : (min_start ? lane.min_head : min_node));
    req.min_node.data = unlink_write ? unlinked_node : relinked_node;

    // Relink at the target slot
    if (relink) begin
      req.word[bank_of(word_of(slot_of(rsp.min_node.target)))].enable = 1'b1;
      req.word[bank_of(word_of(slot_of(rsp.min_node.target)))].write = 1'b0;
      req.word[bank_of(word_of(slot_of(rsp.min_node.target)))].addr =
          bank_addr_of(word_of(slot_of(rsp.min_node.target)));
    end
    if (relink_write) begin
      req.word[bank_of(relink_word)].enable = 1'b1;
      req.word[bank_of(relink_word)].write  = 1'b1;
      req.word[bank_of(relink_word)].addr   = bank_addr_of(relink_word);
      req.word[bank_of(relink_word)].data   = relinked_word;
    end
  end

endmodule
