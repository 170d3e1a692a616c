// Calendar placement proved alone to place every SImax insert in its window, at or before its deadline.
module sgn_formal_cal_place
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic          [NUM_PORTS-1:0][BYTES_W-1:0] budget,
    input wheel_t        [NUM_PORTS-1:0]              wheel,
    input logic                                       drain,
    input logic                                       head_offer,
    input insert_entry_t                              head,
    input logic          [          2:0]              head_si_max,
    input logic          [          2:0]              head_si_min,
    input logic          [          2:0]              head_offset,
    input logic          [          1:0]              miss_count,
    input logic                                       op_offer,
    input place_op_t                                  op,
    input ram_rsp_t                                   rsp,
    input logic                                       due_steady,
    input logic                                       due_present,
    input node_t                                      due_node
);

  localparam int unsigned FLIGHT_DEPTH = 2;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // PLACEMENT
  insert_entry_t head_entry;
  logic head_valid;
  logic pop;
  logic op_valid;
  logic op_ready;
  ram_req_t req;
  logic due_take;
  logic retire;
  logic [PORT_W-1:0] retire_port;
  logic miss;
  logic [PORT_W-1:0] miss_port;
  logic [LOCAL_W-1:0] miss_local;
  logic [NUM_PORTS-1:0] over_budget;
  logic busy;

  sgn_cal_place u_place (
      .clk        (clk),
      .rst_n      (rst_n),
      .budget     (budget),
      .wheel      (wheel),
      .drain      (drain),
      .head_valid (head_valid),
      .head       (head_entry),
      .pop        (pop),
      .miss_count (2'(miss_count)),
      .op_valid   (op_valid),
      .op_ready   (op_ready),
      .op         (op),
      .req        (req),
      .rsp        (rsp),
      .due_take   (due_take),
      .due_steady (due_steady),
      .due_present(due_present),
      .due_node   (due_node),
      .retire     (retire),
      .retire_port(retire_port),
      .miss       (miss),
      .miss_port  (miss_port),
      .miss_local (miss_local),
      .over_budget(over_budget),
      .busy       (busy)
  );

  // QUEUE HEAD
  // The head stands still from the cycle it is offered until it is popped, as the queue proof
  // shows. Its SImax, SImin and offset follow the context rules and stay within one turn.
  always_comb begin
    head_entry = head;
    head_entry.si_max = SI_W'(head_si_max) + 1'b1;
    head_entry.si_min = SI_W'(head_si_min) + 1'b1;
    head_entry.offset = SI_W'(head_offset) + 1'b1;
  end

  logic head_held;
  insert_entry_t head_q;

  always_ff @(posedge clk) begin
    if (!rst_n) head_held <= 1'b0;
    else head_held <= head_valid && !(pop && head_valid);
    head_q <= head_entry;
  end

  assign head_valid = rst_n && (head_held || head_offer);

  always_comb begin
    if (rst_n) begin
      assume (head_entry.kind != 2'd3);
      assume (32'(head_entry.offset) + 32'(head_entry.range) <= 32'(head_entry.si_max));
      if (head_held) assume (head_entry == head_q);
    end
  end

  // COMMITS
  // A commit operation is held until it is taken, and the calendar drains the queue only outside
  // its commit mode, which never follows a drain in the next cycle.
  logic op_held;
  place_op_t op_q;
  logic drain_q;
  logic head_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_held <= 1'b0;
      drain_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      op_held <= op_valid && !op_ready;
      drain_q <= drain;
      head_valid_q <= head_valid;
    end
    op_q <= op;
  end

  assign op_valid = rst_n && (op_held || op_offer) && !drain && !drain_q;

  always_comb begin
    if (rst_n) begin
      assume (op.kind == PLACE_COMMIT);
      if (op_held) assume (op == op_q && !drain);
    end
  end

  // WALK POSITIONS
  // No walk runs while the placement holds work, and a port's inserts come from the job of the
  // frame it walked last.
  wheel_t [NUM_PORTS-1:0] wheel_q;

  always_ff @(posedge clk) wheel_q <= wheel;

  always_comb begin
    if (rst_n && busy) assume (wheel == wheel_q);
    if (rst_n && head_valid && wheel[head_entry.port].started) begin
      assume (wheel[head_entry.port].slot == slot_of(head_entry.list_frame));
    end
  end

  // OPERATIONS IN FLIGHT
  // Each operation is recorded as the harness expects it when it enters, with the walk position
  // of its port when it issues.
  typedef struct packed {
    place_kind_e kind;
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] local_index;
    logic [FRAME_W-1:0] list_frame;
    logic [FRAME_W-1:0] base;
    logic [RANGE_W-1:0] window;
    logic [SI_W-1:0] si_max;
  } record_t;

  record_t expected;
  record_t entry;
  logic [FLIGHT_DEPTH-1:0] flight_valid;
  record_t [FLIGHT_DEPTH-1:0] flight;
  wheel_t [FLIGHT_DEPTH-1:0] flight_wheel;
  logic issue;

  always_comb begin
    expected.port = head_entry.port;
    expected.local_index = head_entry.local_index;
    expected.list_frame = head_entry.list_frame;
    expected.si_max = head_entry.si_max;
    expected.window = '0;
    unique case (head_entry.kind)
      INSERT_SERVED: begin
        expected.kind = PLACE_SERVED;
        expected.base = head_entry.list_frame + FRAME_W'(head_entry.offset);
        expected.window = head_entry.range;
      end
      INSERT_CARRY: begin
        expected.kind = PLACE_CARRY;
        expected.base = head_entry.list_frame + 1'b1;
      end
      default: begin
        expected.kind = PLACE_SI_MIN;
        expected.base = head_entry.list_frame + FRAME_W'(head_entry.si_min);
      end
    endcase
    if (!u_place.drain_load) begin
      expected.kind = op.kind;
      expected.port = op.port;
      expected.local_index = op.local_index;
      expected.list_frame = op.list_frame;
      expected.base = op.base;
      expected.window = op.window;
      expected.si_max = op.node.si_max;
    end
  end

  assign issue = u_place.issue;

  always_ff @(posedge clk) begin
    if (u_place.load) entry <= expected;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      if (u_place.pick_valid) begin
        flight_valid <= {1'b0, flight_valid[1]};
        flight[0] <= flight[1];
        flight_wheel[0] <= flight_wheel[1];
      end
      if (issue) begin
        flight_valid[u_place.pick_valid ? flight_valid[1] : flight_valid[0]] <= 1'b1;
        flight[u_place.pick_valid ? flight_valid[1] : flight_valid[0]] <= entry;
        flight_wheel[u_place.pick_valid ? flight_valid[1] : flight_valid[0]] <= wheel[entry.port];
      end
    end
  end

`ifndef REACH
  // INVARIANTS
  // Every stage holds the operation and walk position recorded for it, the oldest in the stage
  // furthest on.
  function automatic logic op_agrees(input place_op_t stage_op, input record_t record);
    return stage_op.kind == record.kind && stage_op.port == record.port
        && stage_op.local_index == record.local_index && stage_op.list_frame == record.list_frame
        && stage_op.base == record.base && stage_op.window == record.window
        && (record.kind == PLACE_COMMIT || stage_op.node.si_max == record.si_max
        && stage_op.node.prev_service == record.list_frame
        && stage_op.node.deadline == record.list_frame + FRAME_W'(record.si_max));
  endfunction

  function automatic logic [SLOT_W-1:0] walked_slot(input record_t record);
    return slot_of((record.kind == PLACE_COMMIT) ? record.list_frame - 1'b1 : record.list_frame);
  endfunction

  // An insert's record keeps the rules of its context, and its port last walked its list frame.
  function automatic logic record_legal(input record_t record, input wheel_t position);
    logic [FRAME_W-1:0] lead;
    lead = record.base - record.list_frame;
    case (record.kind)
      PLACE_SERVED: return lead != '0 && 32'(lead) + 32'(record.window) <= 32'(record.si_max)
          && 32'(record.si_max) <= WHEEL_SLOTS
          && (!position.started || position.slot == slot_of(record.list_frame));
      PLACE_CARRY: return lead == FRAME_W'(1) && record.window == '0
          && (!position.started || position.slot == slot_of(record.list_frame));
      PLACE_SI_MIN: return record.window == '0;
      default: return 1'b1;
    endcase
  endfunction

  logic [1:0] ahead_take;
  logic [1:0] ahead_read;

  assign ahead_take = 2'(u_place.pick_valid);
  assign ahead_read = ahead_take + 2'(u_place.take_valid);

  always_comb begin
    if (rst_n) begin
      place_entry_kept : assert (!u_place.entry_valid || op_agrees(u_place.entry_op, entry)
          && record_legal(entry, wheel[entry.port]));
      place_flight_legal : assert ((!flight_valid[0] || record_legal(flight[0], flight_wheel[0]))
          && (!flight_valid[1] || record_legal(flight[1], flight_wheel[1])));
      place_flight_count : assert (flight_valid != 2'b10 && 32'(flight_valid[0]) + 32'(flight_valid[1])
          == 32'(u_place.read_valid) + 32'(u_place.take_valid) + 32'(u_place.pick_valid));
      // Operations issue two cycles apart, so the take stage never has a neighbour.
      place_spaced : assert (!u_place.take_valid || !u_place.read_valid && !u_place.pick_valid);
      if (u_place.read_valid) begin
        place_read_kept : assert (op_agrees(u_place.read_op, flight[ahead_read[0]])
            && u_place.read_wheel == flight_wheel[ahead_read[0]]
            && u_place.read_from == walked_slot(flight[ahead_read[0]]));
      end
      if (u_place.take_valid) begin
        place_take_kept : assert (op_agrees(u_place.take_op, flight[ahead_take[0]])
            && u_place.take_wheel == flight_wheel[ahead_take[0]]
            && u_place.take_from == walked_slot(flight[ahead_take[0]]));
      end
      if (u_place.pick_valid) begin
        place_pick_kept : assert (u_place.pick_kind == flight[0].kind
            && u_place.pick_port == flight[0].port && u_place.pick_local == flight[0].local_index
            && u_place.pick_base == flight[0].base && u_place.pick_count == flight_wheel[0].count
            && u_place.pick_from == (flight_wheel[0].started ? flight_wheel[0].slot
            : walked_slot(flight[0]))
            && (flight[0].kind == PLACE_COMMIT || u_place.pick_template.si_max == flight[0].si_max
            && u_place.pick_template.prev_service == flight[0].list_frame
            && u_place.pick_template.deadline == flight[0].list_frame + FRAME_W'(flight[0].si_max))
            && (u_place.pick_in_window == CANDIDATES'((1 << (32'(flight[0].window) + 1)) - 1)));
      end
    end
  end

  // PROPERTIES
  // An SImax insert is linked in a slot of its window, and its node holds the slot and the count at
  // which the walk of the chosen frame reaches it. A served insert's frame is at or before its
  // deadline, and a carried one's is the next frame. Inserts retire in the order they were
  // popped, with at most two on their way.
  logic [SLOT_W-1:0] chosen_offset;
  logic [FRAME_W-1:0] chosen_frame;
  logic [FRAME_W-1:0] ahead_of_walk;
  logic insert_link;

  assign chosen_offset = u_place.chosen_slot - slot_of(flight[0].base);
  assign chosen_frame = flight[0].base + FRAME_W'(chosen_offset);
  assign ahead_of_walk = chosen_frame - ((flight[0].kind == PLACE_COMMIT)
      ? flight[0].list_frame - 1'b1 : flight[0].list_frame);
  assign insert_link = u_place.link_max && (flight[0].kind != PLACE_COMMIT);

  always_comb begin
    if (rst_n) begin
      place_in_order : assert (!u_place.pick_valid || flight_valid[0]);
      place_retire_order : assert (!retire || flight[0].kind != PLACE_COMMIT
          && retire_port == flight[0].port);
      place_retire_each : assert (!u_place.pick_valid || flight[0].kind == PLACE_COMMIT || retire);
      if (insert_link) begin
        place_in_window : assert (chosen_offset <= SLOT_W'(flight[0].window));
        place_ahead : assert (ahead_of_walk != '0 && 32'(ahead_of_walk) <= WHEEL_SLOTS);
        place_stamp : assert (u_place.node_new.slot == u_place.chosen_slot
            && u_place.node_new.stamp == flight_wheel[0].count + ahead_of_walk);
        if (flight[0].kind == PLACE_SERVED) begin
          place_by_deadline : assert (frame_at_or_before(chosen_frame, u_place.node_new.deadline)
              && u_place.node_new.deadline == flight[0].list_frame + FRAME_W'(flight[0].si_max)
              && u_place.node_new.prev_service == flight[0].list_frame);
        end else begin
          place_carry_next : assert (chosen_frame == flight[0].list_frame + 1'b1);
        end
      end
    end
  end

  // The placement is busy only from the cycle after it took an insert or a commit operation, and
  // while idle it sends no request and retires and misses nothing. It pops only as it loads an
  // insert, when the calendar drained and the head stood in the cycle before, and with two popped
  // inserts on their way only in a cycle in which the first retires. The proofs of the calendar's
  // mode and insert queue assume these.
  logic busy_q;
  logic load_q;
  logic asking;
  int unsigned inserts_ahead;  // popped and not retired

  assign inserts_ahead = 32'(u_place.read_valid && u_place.read_op.kind != PLACE_COMMIT)
      + 32'(u_place.take_valid && u_place.take_op.kind != PLACE_COMMIT)
      + 32'(u_place.pick_valid && u_place.pick_kind != PLACE_COMMIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      load_q <= 1'b0;
    end else begin
      busy_q <= busy;
      load_q <= pop || op_valid && op_ready;
    end
  end

  always_comb begin
    asking = req.node.enable || req.min_node.enable;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) asking = asking || req.word[bank].enable;
    if (rst_n) begin
      place_fix_idle : assert (u_place.fix_valid[0] || u_place.fix_state == '0
          && u_place.fix_valid == '0);
      place_busy_after_load : assert (!busy || busy_q || load_q);
      place_quiet : assert (busy || !asking && !retire && !miss);
      place_pop_drains : assert (!pop || drain_q && head_valid_q && head_valid
          && !u_place.entry_valid);
      place_pop_room : assert (!pop || retire || inserts_ahead < 2);
    end
  end
`else
  // REACH
  // Expected to fail, which shows that a served insert is linked past the first candidate.
  always_comb begin
    if (rst_n) begin
      place_served_moved : assert (!(u_place.link_max && flight[0].kind == PLACE_SERVED
          && u_place.chosen_slot != slot_of(flight[0].base)));
    end
  end
`endif

endmodule
