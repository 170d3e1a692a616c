// Final and leftover passes of a surplus tier, one ledger request per lane and cycle.
module sgn_sur_pass
  import sgn_pkg::*;
  import sgn_sur_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PASS
    input  logic                final_start,
    input  logic                leftover_start,
    input  tier_e               tier,
    input  logic  [COUNT_W-1:0] contenders,
    input  logic  [COUNT_W-1:0] start_position,
    output logic                busy,
    output logic                pass_done,
    output logic                shortfall,
    output logic                pointer_valid,
    output logic  [LOCAL_W-1:0] pointer,

    // SHARE LINES
    input  logic                                     line_issue,
    output logic                                     line_space,
    input  logic                                     share_valid,
    input  logic      [LINE_ADDR_W-1:0]              share_addr,
    input  logic      [      LANES-1:0][BYTES_W-1:0] share_bytes,
    input  lane_tag_t [      LANES-1:0]              share_tags,
    input  logic      [      LANES-1:0]              share_full,

    // LIST READS
    output logic                             read_valid,
    output logic           [LINE_ADDR_W-1:0] read_addr,
    input  line_t                            read_data,
    input  received_line_t                   received_data,

    // RECEIVED WRITES
    output logic                             received_write,
    output logic           [LINE_ADDR_W-1:0] received_addr,
    output received_line_t                   received_wdata,

    // LEDGER
    sgn_alloc_if.client alloc,

    // ELIGIBLE CLEARS
    output logic                    clear_valid,
    output logic      [LOCAL_W-1:0] clear_local,
    output map_mask_t               clear_maps
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // The tracker holds every lane from its request to its answer, so the ledger round trip and the
  // answer queue are covered at one lane per cycle.
  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned VISIT_COUNT_W = LINE_COUNT_W + 1;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    logic [LANES-1:0][BYTES_W-1:0] request;
    received_line_t received;
    lane_tag_t [LANES-1:0] tags;
  } pass_line_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] addr;
    logic [LANE_W-1:0] lane;
    logic asked;
    logic [BYTES_W-1:0] requested;
    logic [BYTES_W-1:0] received;
    logic [LOCAL_W-1:0] local_index;
    logic policed;
  } track_entry_t;

  // PASS CONTROL
  logic active;
  logic leftover;
  logic [LINE_COUNT_W-1:0] line_total;
  logic [LINE_W-1:0] start_line;
  logic [LANE_W-1:0] start_lane;
  logic wraps;
  logic [VISIT_COUNT_W-1:0] visits;
  logic [VISIT_COUNT_W-1:0] visit_index;
  logic [VISIT_COUNT_W-1:0] lines_left;
  logic drained;
  logic line_pop;
  logic moved;
  logic [LOCAL_W-1:0] moved_local;

  assign line_total = LINE_COUNT_W'((ROUND_W'(contenders) + ROUND_W'(LANES - 1)) >> LANE_W);
  assign start_line = LINE_W'(ROUND_W'(start_position) >> LANE_W);
  assign start_lane = LANE_W'(start_position);
  assign wraps = start_lane != '0;
  assign busy = active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      leftover <= 1'b0;
      visits <= '0;
      lines_left <= '0;
      pass_done <= 1'b0;
      pointer_valid <= 1'b0;
      pointer <= '0;
    end else begin
      pass_done <= 1'b0;
      pointer_valid <= 1'b0;

      if (!active && (final_start || leftover_start)) begin
        active <= 1'b1;
        leftover <= leftover_start;
        visits <= VISIT_COUNT_W'(line_total) + VISIT_COUNT_W'(leftover_start && wraps);
        lines_left <= VISIT_COUNT_W'(line_total) + VISIT_COUNT_W'(leftover_start && wraps);
      end else if (active) begin
        if (line_pop) lines_left <= lines_left - 1'b1;
        if (lines_left == '0 && drained) begin
          active <= 1'b0;
          pass_done <= 1'b1;
          pointer_valid <= leftover && moved;
          pointer <= moved_local + 1'b1;
        end
      end
    end
  end

  // LEFTOVER READS
  // The visit order starts at the pointer's lane and wraps, so the first line is visited twice.
  // Its second read waits until the first visit has written its received bytes back, which is the
  // first line write of the pass.
  logic [VISIT_COUNT_W-1:0] wrapped_line;
  logic [LINE_W-1:0] visit_line;
  logic [ROUND_W-1:0] visit_room;
  logic [LANES-1:0] visit_mask;
  logic [LANES-1:0] from_start;
  logic wrap_visit;
  logic [QUEUE_COUNT_W-1:0] reserved;
  logic written_once;

  assign wrap_visit   = visit_index == VISIT_COUNT_W'(line_total);
  assign wrapped_line = VISIT_COUNT_W'(start_line) + visit_index;

  always_comb begin
    if (wrap_visit) begin
      visit_line = start_line;
    end else if (wrapped_line >= VISIT_COUNT_W'(line_total)) begin
      visit_line = LINE_W'(wrapped_line - VISIT_COUNT_W'(line_total));
    end else begin
      visit_line = LINE_W'(wrapped_line);
    end
  end

  assign visit_room = ROUND_W'(contenders) - (ROUND_W'(visit_line) << LANE_W);

  assign from_start = {LANES{1'b1}} << start_lane;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_visit_mask
    logic in_list;
    logic in_turn;

    assign in_list = visit_room > ROUND_W'(lane);
    assign in_turn = wrap_visit ? !from_start[lane] : (visit_index != '0 || from_start[lane]);
    assign visit_mask[lane] = in_list && in_turn;
  end

  assign line_space = reserved != QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign read_valid = active && leftover && visit_index != visits && line_space &&
      (!wrap_visit || written_once);
  assign read_addr = {tier, visit_line};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visit_index  <= '0;
      written_once <= 1'b0;
    end else if (!active) begin
      visit_index  <= '0;
      written_once <= 1'b0;
    end else begin
      if (read_valid) visit_index <= visit_index + 1'b1;
      if (received_write) written_once <= 1'b1;
    end
  end

  // LEFTOVER LINES
  // The list and received RAMs hold their read data for one cycle only.
  logic read_pending;
  logic [LINE_ADDR_W-1:0] pending_addr;
  logic [LANES-1:0] pending_mask;
  logic capture_valid;
  logic [LINE_ADDR_W-1:0] capture_addr;
  logic [LANES-1:0] capture_mask;
  line_t capture_lanes;
  received_line_t capture_received;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending  <= 1'b0;
      capture_valid <= 1'b0;
    end else begin
      read_pending  <= read_valid;
      capture_valid <= read_pending;
    end
  end

  always_ff @(posedge clk) begin
    pending_addr <= read_addr;
    pending_mask <= visit_mask;
    capture_addr <= pending_addr;
    capture_mask <= pending_mask;
    capture_lanes <= read_data;
    capture_received <= received_data;
  end

  // LINE QUEUE
  // Reads are only issued with a slot reserved, so a pushed line always finds room.
  pass_line_t push_line;
  pass_line_t head_line;
  logic line_push;
  logic line_ready;
  logic line_room;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign line_push = leftover ? capture_valid : share_valid;

  always_comb begin
    push_line.addr = leftover ? capture_addr : share_addr;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (leftover) begin
        push_line.request[lane] = capture_mask[lane] ?
            capture_lanes[lane].demand - capture_received[lane] : '0;
        push_line.received[lane] = capture_received[lane];
        push_line.tags[lane] = '{
            local_index: capture_lanes[lane].local_index,
            onu_id: capture_lanes[lane].onu_id,
            profile: capture_lanes[lane].profile,
            reporting: capture_lanes[lane].reporting,
            policed: capture_lanes[lane].policed
        };
      end else begin
        push_line.request[lane] = share_bytes[lane];
        push_line.received[lane] = '0;
        push_line.tags[lane] = share_tags[lane];
      end
    end
  end

  sgn_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(pass_line_t))
  ) u_line_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(line_push),
      .push_ready(line_room),
      .push_data (push_line),
      .pop_valid (line_ready),
      .pop_ready (line_pop),
      .pop_data  (head_line),
      .count     (queue_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserved + QUEUE_COUNT_W'(line_issue || read_valid) - QUEUE_COUNT_W'(line_pop);
    end
  end

  // SERIALIZER
  // Every lane of a line takes one cycle, asked or not, so the tracker can rebuild whole lines.
  track_entry_t lane_entry;
  logic [LANE_W-1:0] lane_index;
  logic [BYTES_W-1:0] lane_request;
  logic track_space;
  logic lane_step;

  assign lane_request = head_line.request[lane_index];

  // Valids are masked by the reset because the state is unknown until its first edge.
  assign alloc.req_valid = line_ready && lane_request != '0 && track_space && rst_n;
  assign alloc.kind = REC_DATA;
  assign alloc.local_index = head_line.tags[lane_index].local_index;
  assign alloc.onu_id = head_line.tags[lane_index].onu_id;
  assign alloc.profile = head_line.tags[lane_index].profile;
  assign alloc.bytes = lane_request;
  assign alloc.report = head_line.tags[lane_index].reporting;
  assign alloc.whole = 1'b0;

  assign lane_step = line_ready && track_space && (lane_request == '0 || alloc.req_ready);
  assign line_pop = lane_step && lane_index == LANE_W'(LANES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) lane_index <= '0;
    else if (lane_step) lane_index <= lane_index + 1'b1;
  end

  assign lane_entry = '{
          addr: head_line.addr,
          lane: lane_index,
          asked: lane_request != '0,
          requested: lane_request,
          received: head_line.received[lane_index],
          local_index: head_line.tags[lane_index].local_index,
          policed: head_line.tags[lane_index].policed
      };

  // TRACKER
  track_entry_t track_head;
  logic track_valid;
  logic consume;
  logic [TRACK_COUNT_W-1:0] track_count;

  sgn_fifo #(
      .DEPTH(TRACK_DEPTH),
      .WIDTH($bits(track_entry_t))
  ) u_tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lane_step),
      .push_ready(track_space),
      .push_data (lane_entry),
      .pop_valid (track_valid),
      .pop_ready (consume),
      .pop_data  (track_head),
      .count     (track_count)
  );

  // ANSWERS
  // Answers carry no tag, so they wait here in order until their lane reaches the tracker head.
  // The ledger channel also carries the answers of the earlier passes, which are not taken.
  // Every answer belongs to a tracked lane, so the queue never overflows.
  logic answer_push;
  logic answer_room;
  logic answer_valid;
  logic answer_pop;
  logic [BYTES_W-1:0] answer_bytes;
  logic [TRACK_COUNT_W-1:0] answer_count;

  assign answer_push = alloc.rsp_valid && active;

  sgn_fifo #(
      .DEPTH(TRACK_DEPTH),
      .WIDTH(BYTES_W)
  ) u_answers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(answer_push),
      .push_ready(answer_room),
      .push_data (alloc.rsp_granted ? alloc.rsp_bytes : '0),
      .pop_valid (answer_valid),
      .pop_ready (answer_pop),
      .pop_data  (answer_bytes),
      .count     (answer_count)
  );

  // RECEIVED BYTES
  logic [BYTES_W-1:0] granted;
  logic [BYTES_W-1:0] lane_received;
  received_line_t received_line;
  received_line_t line_written;

  assign consume = track_valid && (!track_head.asked || answer_valid);
  assign answer_pop = consume && track_head.asked;
  assign granted = answer_pop ? answer_bytes : '0;
  assign lane_received = track_head.received + granted;

  always_comb begin
    line_written = received_line;
    line_written[track_head.lane] = lane_received;
  end

  always_ff @(posedge clk) begin
    if (consume) received_line <= line_written;
    received_wdata <= line_written;
    received_addr  <= track_head.addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) received_write <= 1'b0;
    else received_write <= consume && track_head.lane == LANE_W'(LANES - 1);
  end

  // An Alloc-ID with an SImin above 1 leaves the eligible map with its first surplus bytes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_valid <= 1'b0;
    end else begin
      clear_valid <= consume && track_head.policed && granted != '0 && track_head.received == '0;
    end
  end

  always_ff @(posedge clk) begin
    clear_local <= track_head.local_index;
    clear_maps  <= map_mask_t'(1) << eligible_map(tier);
  end

  // SHORTFALL
  // A final pass that gave every contender its whole demand leaves the leftover pass of its tier
  // nothing to ask for.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shortfall <= 1'b0;
    end else if (!active) begin
      if (final_start) shortfall <= 1'b0;
    end else if (!leftover) begin
      if (share_valid && !(&share_full)) shortfall <= 1'b1;
      if (consume && track_head.asked && granted != track_head.requested) shortfall <= 1'b1;
    end
  end

  // POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved <= 1'b0;
      moved_local <= '0;
    end else if (!active) begin
      moved <= 1'b0;
    end else if (leftover && consume && granted != '0) begin
      moved <= 1'b1;
      moved_local <= track_head.local_index;
    end
  end

  assign drained = reserved == '0 && !track_valid && !answer_valid &&
      !received_write && !read_pending && !capture_valid;

  // The line reservation and the tracker leave room for every push, which the checker watches.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_levels;
  assign unused_levels = ^{line_room, queue_count, answer_room, answer_count, track_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
