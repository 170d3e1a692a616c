// Walk position of a port proved to read a linked stamp as reached exactly from the visit of its slot.
module sgn_formal_cal_wheel
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic              visit_valid,
    input logic [SLOT_W-1:0] visit_slot,
    input logic              watch_offer,
    input logic [SLOT_W-1:0] watch_slot,
    input logic [SLOT_W-1:0] watch_from   // slot taken as walked by a port that has not walked
);

  localparam int unsigned RUN_W = $clog2(WHEEL_SLOTS);
  // Stamps are followed until they are this far behind. The scrub writes a due node back as due
  // at SCRUB_AGE, long before.
  localparam logic [STAMP_W-1:0] WATCH_AGE =
      (STAMP_W'(1) << (STAMP_W - 1)) - STAMP_W'(2 * WHEEL_SLOTS);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // WALK POSITION
  // Updated at every walked slot, as sgn_cal does at the walk's slot done.
  wheel_t wheel;
  wheel_t wheel_next;

  assign wheel_next = visit(wheel, visit_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) wheel <= '0;
    else if (visit_valid) wheel <= wheel_next;
  end

  // WALKS
  // A walk that does not start at the slot after the port's last visit follows a tick past the
  // wheel or behind the last one. It covers WHEEL_SLOTS frames with the walk of the list frame
  // after its commit, so the next WHEEL_SLOTS - 1 visits of the port are of consecutive slots.
  logic jump;
  logic [RUN_W-1:0] run;  // consecutive visits still owed

  assign jump = wheel.started && slot_distance(visit_slot, wheel.slot) != STAMP_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) run <= '0;
    else if (visit_valid && jump) run <= RUN_W'(WHEEL_SLOTS - 1);
    else if (visit_valid && run != '0) run <= run - 1'b1;
  end

  always_comb begin
    if (rst_n && visit_valid && run != '0) assume (!jump);
  end

  // WATCHED LINK
  // One node is linked in a free cycle, as the placement and the walk's relink stamp it: the
  // count of the last visit plus the slots from the last visited slot to its own. A port that has
  // not walked takes the slot before its next walk's first slot as walked.
  logic watching;
  logic reached;
  logic passed;  // a jump passed over its slot
  logic [SLOT_W-1:0] slot;
  logic [SLOT_W-1:0] from;
  logic [STAMP_W-1:0] stamp;
  logic link;
  logic followed;  // linked now or before, and the visit of this cycle comes after the link
  logic [SLOT_W-1:0] slot_now;
  logic [SLOT_W-1:0] from_now;
  logic [STAMP_W-1:0] stamp_now;

  assign link = !watching && watch_offer;
  assign followed = watching || link;
  assign slot_now = watching ? slot : watch_slot;
  assign from_now = watching ? from : (wheel.started ? wheel.slot : watch_from);
  assign stamp_now = watching ? stamp : wheel.count + slot_distance(watch_slot, from_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
    end else if (followed) begin
      watching <= 1'b1;
      slot <= slot_now;
      from <= from_now;
      stamp <= stamp_now;
      if (link) begin
        reached <= 1'b0;
        passed  <= 1'b0;
      end
      if (visit_valid) begin
        if (visit_slot == slot_now) begin
          reached <= 1'b1;
        end else if (jump && !(watching && reached)
            && slot_distance(slot_now, wheel.slot) < slot_distance(visit_slot, wheel.slot)) begin
          passed <= 1'b1;
        end
        if (watching && reached && wheel_next.count - stamp >= WATCH_AGE) watching <= 1'b0;
      end
    end
  end

  // The first walk of a port starts at the slot after the one the link took as walked.
  always_comb begin
    if (rst_n && followed && !wheel.started && visit_valid) assume (visit_slot == from_now + 1'b1);
  end

  node_t node;
  min_node_t min_node;

  always_comb begin
    node = '0;
    node.state = NODE_LINKED;
    node.slot = slot;
    node.stamp = stamp;
    min_node = '0;
    min_node.linked = 1'b1;
    min_node.stamp = stamp;
  end

`ifndef REACH
  // INVARIANTS
  // The count and the slot move together, a debt stands exactly while visits are owed after a
  // jump, and the stamp lies a turn ahead of the count or, once passed over, less than a turn behind.
  logic [STAMP_W-1:0] ahead;
  logic [STAMP_W-1:0] behind;
  logic [STAMP_W-1:0] past_base;

  assign ahead = stamp - wheel.count;
  assign behind = wheel.count - stamp;
  assign past_base = stamp - wheel.debt_base;

  always_comb begin
    if (rst_n) begin
      wheel_fresh : assert (wheel.started || wheel.count == '0 && !wheel.debt && run == '0);
      wheel_debt : assert (wheel.debt == (run != '0) && (!wheel.debt || wheel.debt_slots != '0
          && wheel.count - wheel.debt_base
          == STAMP_W'(wheel.debt_slots) + STAMP_W'(WHEEL_SLOTS) - STAMP_W'(run)));
      if (watching && !wheel.started) begin
        wheel_watch_fresh : assert (!reached && !passed && SLOT_W'(stamp) == slot - from
            && stamp != '0 && 32'(stamp) <= WHEEL_SLOTS);
      end
      if (watching && wheel.started) begin
        wheel_watch_slot : assert (SLOT_W'(ahead) == slot - wheel.slot);
        if (!reached && !passed) begin
          wheel_watch_ahead : assert (ahead != '0 && 32'(ahead) <= WHEEL_SLOTS);
        end
        if (!reached && passed) begin
          wheel_watch_passed : assert (wheel.debt && past_base != '0
              && past_base <= STAMP_W'(wheel.debt_slots) && behind != '0
              && 32'(behind) < WHEEL_SLOTS);
        end
        if (reached) begin
          wheel_watch_behind : assert (behind < WATCH_AGE + STAMP_W'(WHEEL_SLOTS)
              && (!wheel.debt || past_base == '0 || past_base > STAMP_W'(wheel.debt_slots)
              || 32'(behind) >= WHEEL_SLOTS));
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && watching) begin
      wheel_linked_until_visit : assert (reached || node_state(node, wheel) == NODE_LINKED
          && min_linked(min_node, wheel));
      wheel_due_from_visit : assert (!reached || node_state(node, wheel) == NODE_DUE
          && !min_linked(min_node, wheel));
    end
  end
`else
  // REACH
  // Expected to fail, which shows that a stamp passed over by a jump is reached a turn later.
  always_comb begin
    if (rst_n) wheel_passed_reached : assert (!(watching && reached && passed));
  end
`endif

endmodule
