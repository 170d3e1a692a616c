// Calendar event checks: an event is marked due only while linked, and by the walk of its slot at the latest.
module sgn_formal_cal_chk
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WALK
    input logic                 walk_start,
    input logic [   PORT_W-1:0] walk_port,
    input logic [  FRAME_W-1:0] walk_first_frame,
    input logic [CATCHUP_W-1:0] walk_count,
    input logic                 walk_done,

    // INSERT
    input logic                       insert_valid,
    input logic                       insert_ready,
    input insert_kind_e               insert_kind,
    input logic         [ PORT_W-1:0] insert_port,
    input logic         [LOCAL_W-1:0] insert_local,
    input logic         [FRAME_W-1:0] insert_frame,
    input logic         [   SI_W-1:0] insert_si_max,
    input logic         [   SI_W-1:0] insert_offset,

    // COMMIT
    input logic                     commit_start,
    input commit_op_e               commit_op,
    input logic       [ PORT_W-1:0] commit_port,
    input logic       [LOCAL_W-1:0] commit_local,
    input logic       [FRAME_W-1:0] commit_frame,
    input logic       [   SI_W-1:0] commit_si_max,
    input logic       [   SI_W-1:0] commit_offset,

    // BITMAPS
    // Only the due maps matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  bits_valid,
    input logic                  bits_set,
    input logic     [PORT_W-1:0] bits_port,
    input logic     [LOCAL_W-1:0] bits_local,
    input map_mask_t             bits_maps
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The model follows the SImax event of every Alloc-ID from its channels alone. Due is set by the
  // walk, and only a served or carried insert of a due event links it again, as the calendar
  // ignores the others. A linked event lies somewhere in the frames from its earliest to its latest,
  // and the placement picks the frame.
  typedef enum logic [1:0] {
    EVENT_IDLE,
    EVENT_LINKED,
    EVENT_DUE
  } event_e;

  event_e             event_state[NUM_PORTS][ALLOCS_PER_PORT];
  logic [FRAME_W-1:0] prev_service[NUM_PORTS][ALLOCS_PER_PORT];
  logic [FRAME_W-1:0] earliest_frame[NUM_PORTS][ALLOCS_PER_PORT];
  logic [FRAME_W-1:0] latest_frame[NUM_PORTS][ALLOCS_PER_PORT];  // last frame whose walk must mark it
  logic [SI_W-1:0]    event_si_max[NUM_PORTS][ALLOCS_PER_PORT];
  logic [SI_W-1:0]    event_offset[NUM_PORTS][ALLOCS_PER_PORT];

  logic walk_accept;
  logic insert_accept;
  logic commit_accept;
  logic due_mark;
  logic mark_linked;
  logic late_found;
  logic [PORT_W-1:0] walked_port;
  logic [FRAME_W-1:0] walked_first;
  logic [CATCHUP_W-1:0] walked_count;
  logic [NUM_PORTS-1:0] port_walked;
  logic [FRAME_W-1:0] walk_next[NUM_PORTS];  // frame after the last one walked
  logic walk_gap;

  // The calendar takes a walk or commit in the cycle it starts it, a cycle ahead of its ready.
  assign walk_accept = walk_start;
  assign insert_accept = insert_valid && insert_ready;
  assign commit_accept = commit_start;
  assign due_mark = bits_valid && bits_set
      && (bits_maps[MAP_DUE_CARRY] || bits_maps[MAP_DUE_FIXED] || bits_maps[MAP_DUE_OTHER]);
  assign mark_linked = event_state[bits_port][bits_local] == EVENT_LINKED;

  // A walk that does not start where the port's last one ended follows a tick jump past the wheel
  // or a tick numbered behind the last one. That walk and the walk of L after the commit reach
  // every slot once, so an event placed in a skipped frame is found in the frame of those walks
  // that shares its slot.
  assign walk_gap = walk_accept && port_walked[walk_port] && walk_first_frame != walk_next[walk_port];

  function automatic logic [SLOT_W-1:0] slots_past(input logic [FRAME_W-1:0] frame);
    return SLOT_W'(frame - walk_first_frame);
  endfunction

  // A modify moves a linked event to its previous service plus the new offset, or to the list
  // frame when that is later or the previous service is so far back that it reads as ahead.
  logic [FRAME_W-1:0] moved_frame;

  always_comb begin
    moved_frame = frame_max(frame_add(prev_service[commit_port][commit_local], commit_offset),
                            commit_frame);
    if (!frame_at_or_before(prev_service[commit_port][commit_local], commit_frame)) begin
      moved_frame = commit_frame;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_accept) begin
      walked_port  <= walk_port;
      walked_first <= walk_first_frame;
      walked_count <= walk_count;
      walk_next[walk_port] <= walk_first_frame + FRAME_W'(walk_count);
    end
  end

  // A linked event whose last frame lies in the walked range has been lost or placed too late.
  always_comb begin
    late_found = 1'b0;
    if (walk_done) begin
      for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
        if (event_state[walked_port][index] == EVENT_LINKED
            && 32'(FRAME_W'(latest_frame[walked_port][index] - walked_first)) < 32'(walked_count)) begin
          late_found = 1'b1;
        end
      end
    end
  end

  // EVENT MODEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
          event_state[port][index] <= EVENT_IDLE;
        end
      end
      port_walked <= '0;
    end else begin
      if (walk_accept) port_walked[walk_port] <= 1'b1;

      // Move each linked range onto the walked frames. A range that wraps past the last of them
      // can be found in any of them.
      if (walk_gap) begin
        for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
          if (event_state[walk_port][index] == EVENT_LINKED) begin
            if (slots_past(earliest_frame[walk_port][index]) <= slots_past(latest_frame[walk_port][index])) begin
              earliest_frame[walk_port][index] <= walk_first_frame
                  + FRAME_W'(slots_past(earliest_frame[walk_port][index]));
              latest_frame[walk_port][index] <= walk_first_frame
                  + FRAME_W'(slots_past(latest_frame[walk_port][index]));
            end else begin
              earliest_frame[walk_port][index] <= walk_first_frame;
              latest_frame[walk_port][index] <= walk_first_frame + FRAME_W'(WHEEL_SLOTS - 1);
            end
          end
        end
      end

      if (commit_accept) begin
        case (commit_op)
          COMMIT_ACTIVATE: begin
            event_state[commit_port][commit_local]  <= EVENT_LINKED;
            prev_service[commit_port][commit_local] <= commit_frame - FRAME_W'(commit_offset);
            earliest_frame[commit_port][commit_local] <= commit_frame;
            latest_frame[commit_port][commit_local] <= commit_frame - FRAME_W'(commit_offset)
                + FRAME_W'(commit_si_max);
            event_si_max[commit_port][commit_local] <= commit_si_max;
            event_offset[commit_port][commit_local] <= commit_offset;
          end
          COMMIT_MODIFY: begin
            if (event_state[commit_port][commit_local] != EVENT_IDLE) begin
              event_si_max[commit_port][commit_local] <= commit_si_max;
              event_offset[commit_port][commit_local] <= commit_offset;
            end
            if (event_state[commit_port][commit_local] == EVENT_LINKED
                && (commit_si_max != event_si_max[commit_port][commit_local]
                    || commit_offset != event_offset[commit_port][commit_local])) begin
              earliest_frame[commit_port][commit_local] <= moved_frame;
              latest_frame[commit_port][commit_local] <= moved_frame;
            end
          end
          default: event_state[commit_port][commit_local] <= EVENT_IDLE;
        endcase
      end

      if (insert_accept && event_state[insert_port][insert_local] == EVENT_DUE) begin
        if (insert_kind == INSERT_SERVED) begin
          event_state[insert_port][insert_local]  <= EVENT_LINKED;
          prev_service[insert_port][insert_local] <= insert_frame;
          earliest_frame[insert_port][insert_local] <= frame_add(insert_frame, insert_offset);
          latest_frame[insert_port][insert_local] <= frame_add(insert_frame, insert_si_max);
          event_si_max[insert_port][insert_local] <= insert_si_max;
          event_offset[insert_port][insert_local] <= insert_offset;
        end else if (insert_kind == INSERT_CARRY) begin
          event_state[insert_port][insert_local]  <= EVENT_LINKED;
          earliest_frame[insert_port][insert_local] <= insert_frame + 1'b1;
          latest_frame[insert_port][insert_local] <= insert_frame + 1'b1;
        end
      end

      if (due_mark) event_state[bits_port][bits_local] <= EVENT_DUE;
    end
  end

  // PROPERTIES
  // The formal harness states the same two properties as single expressions.
`ifndef FORMAL
  cal_due_once :
  assert property (@(posedge clk) disable iff (!rst_n) due_mark |-> mark_linked);

  cal_due_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> !late_found);
`endif

endmodule
