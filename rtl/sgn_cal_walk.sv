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
    // Each engine reads only some of the RAMs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ram_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // BITMAPS
    output logic                    bits_valid,
    output logic      [LOCAL_W-1:0] bits_local,
    output map_mask_t               bits_maps,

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
  logic [SLOT_W-1:0] slot;
  logic [FRAME_W-1:0] frame;
  logic [FRAME_W-1:0] last_frame;
  logic [CATCHUP_W-1:0] remaining;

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
  logic max_write;
  logic [LOCAL_W-1:0] max_write_node;
  node_t max_write_data;
  logic min_active;
  logic min_wait;
  logic [LOCAL_W-1:0] min_node;
  logic min_check;
  logic [LOCAL_W-1:0] min_check_node;
  logic min_check_live;
  service_e min_check_service;
  logic [FRAME_W-1:0] min_check_target;
  logic relink_wait;
  logic relink;
  logic [LOCAL_W-1:0] relink_node;
  logic [SLOT_W-1:0] relink_slot;
  logic last_relink_valid;
  logic [SLOT_W-1:0] last_relink_slot;
  head_t last_relink_head;
  head_t relink_old_head;
  head_t relink_new_head;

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
  logic min_move;
  logic min_later;

  assign slot = slot_of(frame);

  // First reads of a slot, taken from the head as it arrives in the clear cycle
  assign max_start = (state == WALK_CLEAR) && rsp.head.max_valid;
  assign min_start = (state == WALK_CLEAR) && rsp.head.min_valid && !rsp.head.max_valid;

  assign max_answer = (state == WALK_CHASE) && !phase && max_wait;
  assign min_answer = (state == WALK_CHASE) && phase && min_wait;
  assign max_last = max_node == max_tail;
  assign max_issue = max_start || (max_answer && !max_last)
      || ((state == WALK_CHASE) && !phase && max_active && !max_wait);
  assign min_issue = min_start || (min_answer && rsp.min_next.valid)
      || ((state == WALK_CHASE) && phase && min_active && !min_wait);

  // A live SImin event whose target lies past the request is linked again at its target, which
  // is never a slot of this request. Otherwise it fires.
  assign min_later = !frame_at_or_before(min_check_target, last_frame);
  assign min_move = min_check && min_check_live && min_later;
  assign min_fire = min_check && min_check_live && !min_move;

  assign chase_end = !max_active && !max_wait && !min_active && !min_wait && !min_move
      && !relink_wait;
  assign slot_end = ((state == WALK_CLEAR) && !rsp.head.max_valid && !rsp.head.min_valid)
      || ((state == WALK_CHASE) && chase_end);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= WALK_IDLE;
      done        <= 1'b0;
      finishing   <= 1'b0;
      phase       <= 1'b0;
      max_active  <= 1'b0;
      max_wait    <= 1'b0;
      max_write   <= 1'b0;
      min_active  <= 1'b0;
      min_wait    <= 1'b0;
      min_check   <= 1'b0;
      relink_wait <= 1'b0;
      relink      <= 1'b0;
    end else begin
      finishing   <= 1'b0;
      done        <= finishing;
      max_write   <= max_answer;
      min_check   <= min_answer;
      relink_wait <= min_move;
      relink      <= relink_wait;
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
          phase      <= rsp.head.max_valid;
          max_active <= rsp.head.max_valid;
          max_wait   <= max_start;
          min_active <= rsp.head.min_valid;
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
          if (min_answer && !rsp.min_next.valid) min_active <= 1'b0;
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
      port       <= start_port;
      frame      <= start_frame;
      last_frame <= start_frame + FRAME_W'(start_count) - 1'b1;
      remaining  <= start_count;
    end else if (slot_end) begin
      frame     <= frame + 1'b1;
      remaining <= remaining - 1'b1;
    end
    if (state == WALK_CLEAR) begin
      max_node <= rsp.head.max_head;
      max_tail <= rsp.head.max_tail;
      min_node <= rsp.head.min_head;
    end
    if (max_answer && !max_last) max_node <= rsp.max_next;
    if (min_answer && rsp.min_next.valid) min_node <= rsp.min_next.index;
    if (max_answer) begin
      max_write_node <= max_node;
      max_write_data <= rsp.node;
      max_write_data.state <= NODE_DUE;
    end
    if (min_answer) begin
      min_check_node <= min_node;
      min_check_live <= rsp.min_node.live;
      min_check_service <= rsp.min_node.service;
      min_check_target <= rsp.min_node.target;
    end
    if (min_move) begin
      relink_node <= min_check_node;
      relink_slot <= slot_of(min_check_target);
    end
  end

  // RELINK
  // A relink reads its head in the cycle the relink ahead writes one, so the last head written
  // is used when the slot is the same. Only relinks write these slots during a walk.
  assign relink_old_head = (last_relink_valid && (last_relink_slot == relink_slot)) ?
      last_relink_head : rsp.head;

  always_comb begin
    relink_new_head = relink_old_head;
    relink_new_head.min_valid = 1'b1;
    relink_new_head.min_head = relink_node;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_relink_valid <= 1'b0;
    end else if (start && (state == WALK_IDLE)) begin
      last_relink_valid <= 1'b0;
    end else if (relink) begin
      last_relink_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (relink) begin
      last_relink_slot <= relink_slot;
      last_relink_head <= relink_new_head;
    end
  end

  // BITMAPS
  always_comb begin
    bits_valid = 1'b0;
    bits_local = max_write_node;
    bits_maps = due_map(
      max_write_data.missed,
      max_write_data.deadline[SLOT_W-1:0],
      max_write_data.slot,
      max_write_data.fixed_like
    );
    if (max_write) begin
      bits_valid = 1'b1;
    end else if (min_fire) begin
      bits_valid = eligible_map(min_check_service) != '0;
      bits_local = min_check_node;
      bits_maps  = eligible_map(min_check_service);
    end
  end

  // RAM REQUESTS
  always_comb begin
    req = '0;

    // Slot head and booking word
    req.head.read = state == WALK_HEAD;
    req.head.read_port = port;
    req.head.read_slot = slot;
    req.head.write = (state == WALK_CLEAR) && (rsp.head.max_valid || rsp.head.min_valid);
    req.head.write_port = port;
    req.head.write_slot = slot;
    for (int unsigned bank = 0; bank < BOOK_BANKS; bank++) begin
      req.book[bank].port = port;
      req.book[bank].addr = bank_addr_of(word_of(slot));
      req.book[bank].data = rsp.book[bank];
      req.book[bank].data[lane_of(slot)] = '0;
      if (bank_of(word_of(slot)) == bank[0]) begin
        req.book[bank].enable = (state == WALK_HEAD)
            || ((state == WALK_CLEAR) && (rsp.book[bank][lane_of(slot)] != '0));
        req.book[bank].write = state == WALK_CLEAR;
      end
    end

    // SImax list
    req.max_next.enable = max_issue;
    req.max_next.port = port;
    req.max_next.addr = max_start ? rsp.head.max_head : (max_answer ? rsp.max_next : max_node);
    req.node.enable = max_issue || max_write;
    req.node.write = max_write;
    req.node.port = port;
    req.node.addr = max_write ? max_write_node : req.max_next.addr;
    req.node.data = max_write_data;

    // SImin list
    req.min_next.read = min_issue;
    req.min_next.read_port = port;
    req.min_next.read_addr = min_start ? rsp.head.min_head
        : (min_answer ? rsp.min_next.index : min_node);
    req.min_node.enable = min_issue || (min_check && !min_move);
    req.min_node.write = min_check;
    req.min_node.port = port;
    req.min_node.addr = min_check ? min_check_node : req.min_next.read_addr;
    req.min_node.data = '{
        linked: 1'b0,
        live: 1'b0,
        service: min_check_service,
        target: min_check_target
    };

    // Relink at the target slot: read its head now, write it and the link two cycles later
    if (min_move) begin
      req.head.read = 1'b1;
      req.head.read_slot = slot_of(min_check_target);
    end
    if (relink) begin
      req.head.write = 1'b1;
      req.head.write_slot = relink_slot;
      req.head.write_data = relink_new_head;
    end
    req.min_next.write = relink;
    req.min_next.write_port = port;
    req.min_next.write_addr = relink_node;
    req.min_next.write_data = '{
        valid: relink_old_head.min_valid,
        index: relink_old_head.min_head
    };
  end

endmodule
