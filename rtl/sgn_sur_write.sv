// Bitmap clears and word write-back of the Alloc-IDs visited by the demand pass.
module sgn_sur_write
  import sgn_pkg::*;
  import sgn_sur_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic [   PORT_W-1:0]              port,
    input  logic                              bits_busy,
    input  logic [  FRAME_W-1:0]              list_frame,
    input  logic                              clear_start,
    input  logic                              swept,
    input  logic                              write_start,
    input  logic [  COUNT_W-1:0]              visits,
    input  logic [NUM_TIERS-1:0]              tier_served,
    input  logic [NUM_TIERS-1:0][COUNT_W-1:0] tier_contenders,
    output logic                              clear_busy,
    output logic                              write_busy,
    output logic                              write_done,

    // VISIT RECORDS
    output logic                  record_read,
    output logic    [LOCAL_W-1:0] record_addr,
    input  record_t               record_data,

    // RECEIVED READS
    output logic                             received_read,
    output logic           [LINE_ADDR_W-1:0] received_addr,
    input  received_line_t                   received_data,

    // BITMAPS
    output logic                    bits_valid,
    output logic                    bits_set,
    output logic      [LOCAL_W-1:0] bits_local,
    output map_mask_t               bits_maps,

    // OUTPUTS
    sgn_ctx_if.client        ctx,
    sgn_colorless_if.surplus colorless,
    sgn_insert_if.source     insert
);

  // Three records keep one read per cycle going while a record lands and another moves on.
  localparam int unsigned BUFFER_DEPTH = 3;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);

  // OTHER TIER CLEARS
  // These bits do not depend on the surplus, so they are cleared while the tiers are settled and
  // the write-back needs a single bitmap operation per Alloc-ID. The clears yield the channel to
  // the eligible clears of the passes and wait in a small queue meanwhile.
  localparam int unsigned CLEAR_DEPTH = 4;
  localparam int unsigned CLEAR_COUNT_W = $clog2(CLEAR_DEPTH + 1);

  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    map_mask_t maps;
  } clear_t;

  logic clearing;
  logic [COUNT_W-1:0] clear_index;
  logic clear_read;
  logic clear_landed;
  logic clear_room;
  logic clear_waiting;
  logic clear_issue;
  logic [CLEAR_COUNT_W-1:0] clear_count;
  clear_t clear_entry;
  clear_t clear_head;

  assign clear_read = clearing && clear_index != visits &&
      (clear_count + CLEAR_COUNT_W'(clear_landed)) < CLEAR_COUNT_W'(CLEAR_DEPTH);
  assign clear_issue = clear_waiting && !bits_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b0;
      clear_index <= '0;
      clear_landed <= 1'b0;
    end else begin
      if (clear_start) begin
        clearing <= 1'b1;
        clear_index <= '0;
      end else if (clear_read) begin
        clear_index <= clear_index + 1'b1;
      end else if (clear_index == visits && !clear_landed && !clear_waiting) begin
        clearing <= 1'b0;
      end
      clear_landed <= clear_read;
    end
  end

  assign clear_entry = '{
          local_index: record_data.local_index,
          maps: other_maps_of(record_data.service)
      };

  sgn_fifo #(
      .DEPTH(CLEAR_DEPTH),
      .WIDTH($bits(clear_t))
  ) u_clears (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(clear_landed),
      .push_ready(clear_room),
      .push_data (clear_entry),
      .pop_valid (clear_waiting),
      .pop_ready (clear_issue),
      .pop_data  (clear_head),
      .count     (clear_count)
  );

  assign clear_busy = clearing;

  // RECORD READS
  logic writing;
  logic [COUNT_W-1:0] read_index;
  logic [COUNT_W-1:0] moved_count;
  logic record_landed;
  logic record_room;
  logic buffer_valid;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  logic write_read;
  logic head_move;
  record_t head;

  assign write_read = writing && read_index != visits &&
      (BUFFER_COUNT_W + 1)'(buffer_count) + (BUFFER_COUNT_W + 1)'(record_landed) <
      (BUFFER_COUNT_W + 1)'(BUFFER_DEPTH);

  assign record_read = clear_read || write_read;
  assign record_addr = LOCAL_W'(clearing ? clear_index : read_index);

  always_ff @(posedge clk) begin
    if (!rst_n) record_landed <= 1'b0;
    else record_landed <= write_read;
  end

  sgn_fifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(RECORD_W)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_landed),
      .push_ready(record_room),
      .push_data (record_data),
      .pop_valid (buffer_valid),
      .pop_ready (head_move),
      .pop_data  (head),
      .count     (buffer_count)
  );

  // COLORLESS LOOK-UP
  // Each landed record is looked up as it lands, and its registered answer comes a cycle later,
  // when the record can first be the head. An answer the head does not take at once waits in a
  // queue beside the records, so the head's answer is the queue head or, with the queue empty,
  // the one arriving.
  logic merge_landed;
  logic merge_queued;
  logic merge_direct;
  logic merge_oldest;
  logic head_merge;

  /* verilator lint_off UNUSEDSIGNAL */
  logic merge_room;  // never full, as it holds no more answers than the records buffered
  logic [BUFFER_COUNT_W-1:0] queued_merges;
  /* verilator lint_on UNUSEDSIGNAL */

  assign colorless.query_local = record_data.local_index;

  always_ff @(posedge clk) begin
    if (!rst_n) merge_landed <= 1'b0;
    else merge_landed <= record_landed;
  end

  assign merge_direct = head_move && !merge_queued;
  assign head_merge   = merge_queued ? merge_oldest : colorless.query_hit;

  sgn_fifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(1)
  ) u_merges (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(merge_landed && !merge_direct),
      .push_ready(merge_room),
      .push_data (colorless.query_hit),
      .pop_valid (merge_queued),
      .pop_ready (head_move),
      .pop_data  (merge_oldest),
      .count     (queued_merges)
  );


  // RECEIVED LINES
  // Two lines per tier: the one being written back and the next, fetched ahead.
  logic [NUM_TIERS-1:0][LOCAL_W-1:0] position;
  logic [NUM_TIERS-1:0][LINE_COUNT_W-1:0] fetched;
  logic [NUM_TIERS-1:0][LINE_COUNT_W-1:0] loaded;
  logic [NUM_TIERS-1:0][LINE_COUNT_W-1:0] tier_lines;
  logic [NUM_TIERS-1:0] fetch_wanted;
  received_line_t [NUM_TIERS-1:0][1:0] held;
  logic fetch_tier;
  logic fetch_landed;
  logic landed_tier;
  logic landed_slot;

  for (genvar tier = 0; tier < NUM_TIERS; tier++) begin : g_fetch
    logic [LINE_COUNT_W:0] current_line;

    assign tier_lines[tier] = LINE_COUNT_W'((ROUND_W'(tier_contenders[tier]) + ROUND_W'(LANES - 1)) >> LANE_W);
    assign current_line = (LINE_COUNT_W + 1)'(ROUND_W'(position[tier]) >> LANE_W);
    assign fetch_wanted[tier] = writing && tier_served[tier] && fetched[tier] != tier_lines[tier] &&
        (LINE_COUNT_W + 1)'(fetched[tier]) < current_line + (LINE_COUNT_W + 1)'(2);
  end

  assign fetch_tier = !fetch_wanted[TIER_NA];
  assign received_read = |fetch_wanted;
  assign received_addr = {fetch_tier, LINE_W'(fetched[fetch_tier])};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched <= '0;
      loaded <= '0;
      fetch_landed <= 1'b0;
    end else begin
      if (write_start) begin
        fetched <= '0;
        loaded  <= '0;
      end else begin
        if (received_read) fetched[fetch_tier] <= fetched[fetch_tier] + 1'b1;
        if (fetch_landed) loaded[landed_tier] <= loaded[landed_tier] + 1'b1;
      end
      fetch_landed <= received_read;
    end
  end

  always_ff @(posedge clk) begin
    landed_tier <= fetch_tier;
    landed_slot <= fetched[fetch_tier][0];
    if (fetch_landed) held[landed_tier][landed_slot] <= received_data;
  end

  // HEAD
  tier_e head_tier;
  logic [LOCAL_W-1:0] head_position;
  logic [LINE_COUNT_W-1:0] head_line;
  logic [LANE_W-1:0] head_lane;
  logic head_counted;
  logic head_ready;
  logic [BYTES_W-1:0] received;
  logic [REPORT_W-1:0] remaining;
  logic surplus_min;
  alloc_word_t word;
  tally_t tally;
  logic stage_free;

  assign head_tier = tier_of(head.service);
  assign head_position = position[head_tier];
  assign head_line = LINE_COUNT_W'(ROUND_W'(head_position) >> LANE_W);
  assign head_lane = LANE_W'(head_position);
  assign head_counted = head.contender && tier_served[head_tier];
  assign head_ready = buffer_valid && (!head_counted || loaded[head_tier] > head_line);
  assign head_move = head_ready && stage_free;

  assign received = head_counted ? held[head_tier][head_line[0]][head_lane] : '0;
  assign remaining = (head.word.request_word.request > REPORT_W'(received)) ?
      head.word.request_word.request - REPORT_W'(received) : '0;
  assign surplus_min = received != '0 && head.si_min > SI_W'(1);

  always_comb begin
    word = head.word;
    word.request_word.request = remaining;
    if (surplus_min) word.request_word.eligible = 1'b0;
    tally = '0;
    tally.granted = head.granted + received;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
    end else if (write_start) begin
      position <= '0;
    end else if (head_move && head.contender) begin
      position[head_tier] <= position[head_tier] + 1'b1;
    end
  end

  // WRITE STAGE
  // Without the early clears an Alloc-ID can need two bitmap operations, a set of its own nonzero
  // bit and a clear of the other tier, which go out in two cycles. A clear of both is merged.
  logic stage_valid;
  logic stage_insert;
  logic ctx_sent;
  logic insert_sent;
  logic ctx_accept;
  logic insert_accept;
  logic stage_done;
  logic [LOCAL_W-1:0] stage_local;
  service_e stage_service;
  logic [SI_W-1:0] stage_si_min;
  alloc_word_t stage_word;
  tally_t stage_tally;
  logic stage_merge;  // a colorless grant changed the word after the demand pass read it
  logic head_own;
  logic head_other;
  map_mask_t head_own_maps;
  logic stage_own;
  logic stage_other;
  logic own_set;
  map_mask_t own_maps;
  map_mask_t stage_other_maps;
  logic own_sent;
  logic other_sent;
  logic issue_own;
  logic issue_other;

  assign head_own = head.service inside {SVC_NON_ASSURED, SVC_BEST_EFFORT};
  assign head_other = !swept && !(head_own && remaining == '0);
  assign head_own_maps = map_mask_t'(1) << nonzero_map(
      head_tier
  ) | ((!swept && remaining == '0) ? other_maps_of(
      head.service
  ) : '0);

  assign ctx_accept = ctx.req_valid && ctx.req_ready;
  assign insert_accept = insert.valid && insert.ready;
  assign issue_own = stage_valid && stage_own && !own_sent;
  assign issue_other = stage_valid && stage_other && !other_sent && !issue_own;
  assign stage_done = stage_valid && (ctx_sent || ctx_accept) &&
      (!stage_insert || insert_sent || insert_accept) && (!stage_own || own_sent || issue_own) &&
      (!stage_other || other_sent || issue_other);
  assign stage_free = !stage_valid || stage_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      ctx_sent <= 1'b0;
      insert_sent <= 1'b0;
      own_sent <= 1'b0;
      other_sent <= 1'b0;
    end else begin
      if (head_move) stage_valid <= 1'b1;
      else if (stage_done) stage_valid <= 1'b0;

      if (head_move || stage_done) begin
        ctx_sent <= 1'b0;
        insert_sent <= 1'b0;
        own_sent <= 1'b0;
        other_sent <= 1'b0;
      end else begin
        if (ctx_accept) ctx_sent <= 1'b1;
        if (insert_accept) insert_sent <= 1'b1;
        if (issue_own) own_sent <= 1'b1;
        if (issue_other) other_sent <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_move) begin
      stage_local <= head.local_index;
      stage_service <= head.service;
      stage_si_min <= head.si_min;
      stage_word <= word;
      stage_tally <= tally;
      stage_merge <= head_merge;
      stage_insert <= surplus_min;
      stage_own <= head_own;
      stage_other <= head_other;
      own_set <= remaining != '0;
      own_maps <= head_own_maps;
      stage_other_maps <= other_maps_of(head.service);
    end
  end

  // The held copy is written whole. A word that a colorless grant updated since the demand pass
  // read it takes a merge of the request state instead, so the colorless bytes stay counted.
  alloc_word_t request_mask;

  always_comb begin
    request_mask = '0;
    request_mask.request_word = '1;
  end

  // Valids are masked by the reset because the state is unknown until its first edge.
  assign ctx.req_valid = stage_valid && !ctx_sent && rst_n;
  assign ctx.req_op = stage_merge ? CTX_MERGE : CTX_WRITE;
  assign ctx.req_port = port;
  assign ctx.req_local = stage_local;
  assign ctx.req_wdata = stage_word;
  assign ctx.req_mask = request_mask;
  assign ctx.req_tally = stage_tally;

  assign insert.valid = stage_valid && stage_insert && !insert_sent && rst_n;
  assign insert.kind = INSERT_SI_MIN;
  assign insert.port = port;
  assign insert.local_index = stage_local;
  assign insert.service = stage_service;
  assign insert.list_frame = list_frame;
  assign insert.si_max = '0;
  assign insert.si_min = stage_si_min;
  assign insert.offset = '0;
  assign insert.range = '0;
  assign insert.booking = '0;
  assign insert.fixed_service = '0;

  // WRITE-BACK CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= 1'b0;
      read_index <= '0;
      moved_count <= '0;
      write_done <= 1'b0;
    end else begin
      write_done <= 1'b0;
      if (write_start) begin
        writing <= 1'b1;
        read_index <= '0;
        moved_count <= '0;
      end else if (writing) begin
        if (write_read) read_index <= read_index + 1'b1;
        if (head_move) moved_count <= moved_count + 1'b1;
        if (moved_count == visits && !stage_valid) begin
          writing <= 1'b0;
          write_done <= 1'b1;
        end
      end
    end
  end

  assign write_busy = writing;

  // BITMAP OPERATIONS
  assign bits_valid = clear_issue || issue_own || issue_other;
  assign bits_set   = issue_own && own_set;
  assign bits_local = clear_issue ? clear_head.local_index : stage_local;

  always_comb begin
    if (clear_issue) bits_maps = clear_head.maps;
    else if (issue_own) bits_maps = own_maps;
    else bits_maps = stage_other_maps;
  end

  // Context responses never come for writes. The read reservations leave room for every push.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{ctx.rsp_valid, ctx.rsp_word, clear_room, record_room};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
