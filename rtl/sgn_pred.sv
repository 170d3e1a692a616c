// Colorless grants for predictive Alloc-IDs, sized from the companion's rate and the report age.
module sgn_pred
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_cfg_if.user            cfg,
    sgn_job_if.colorless       job,
    sgn_note_if.sink           note,
    sgn_ctx_if.client          ctx,
    sgn_alloc_if.client        alloc,
    sgn_colorless_if.colorless colorless
);

  localparam int unsigned NOTE_W = $bits(note_t);
  localparam int unsigned NOTE_CNT_W = LOCAL_W + 1;
  localparam int unsigned ELAPSED_W = 4;  // report age in frames, clamped to 1..15
  localparam int unsigned PRODUCT_W = BYTES_W + ELAPSED_W;
  localparam int unsigned READ_DEPTH = 4;  // notes read ahead of the context requests
  localparam int unsigned READ_CNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned GRANT_DEPTH = 16;  // a read through its answer and word update
  localparam int unsigned GRANT_CNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(GRANT_DEPTH + 1);
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = '1;

  typedef enum logic [1:0] {
    STATE_COLLECT = 2'd0,  // notes written as the demand pass hands them over
    STATE_PASS    = 2'd1,
    STATE_DONE    = 2'd2   // colorless_done pulse
  } state_e;

  typedef struct packed {
    logic                 tally;  // a word update, whose answer this unit drops
    logic [LOCAL_W-1:0]   companion;
    logic [ONU_W-1:0]     onu_id;
    logic [BYTES_W-1:0]   pred_cap;
    logic [ELAPSED_W-1:0] elapsed;
  } flight_t;

  typedef struct packed {
    logic [LOCAL_W-1:0]   local_index;
    logic [ONU_W-1:0]     onu_id;
    logic [PROFILE_W-1:0] profile;
    logic [BYTES_W-1:0]   bytes;
  } grant_t;

  localparam int unsigned GRANT_W = $bits(grant_t);

  // Granted bytes of a colorless grant, added to the companion's word
  typedef struct packed {
    logic [LOCAL_W-1:0] local_index;
    logic [BYTES_W-1:0] bytes;
  } tally_entry_t;

  localparam int unsigned TALLY_ENTRY_W = $bits(tally_entry_t);

  state_e state;
  logic engine_clk;
  logic clock_enable;

  // JOB SETTINGS
  logic [PORT_W-1:0] port;
  logic [FRAME_W-1:0] list_frame;
  logic predicting;  // LOOP_DELAY of the port is not 0
  logic [BYTES_W-1:0] granule_mask;

  // NOTES
  logic [NOTE_CNT_W-1:0] note_count;
  logic note_taken;
  logic note_write;
  logic [NOTE_CNT_W-1:0] read_index;
  logic read_issue;
  logic read_pending;
  logic [NOTE_W-1:0] read_data;

  // The credits keep both queues from overflowing, and the bound checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic note_room;
  logic grant_room;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [READ_CNT_W-1:0] queued_notes;
  logic queue_valid;
  logic [NOTE_W-1:0] queue_data;
  // Only the fields that size a colorless grant are read from the note and the companion's words.
  /* verilator lint_off UNUSEDSIGNAL */
  note_t queued;
  context_t companion_context;
  request_t companion_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FRAME_W-1:0] age;

  // CONTEXT READS
  logic ctx_accepted;
  logic [FLIGHT_W-1:0] in_flight;  // context reads whose outcome is not in the grant queue yet
  flight_t flight_entry;
  logic [$bits(flight_t)-1:0] flight_data;
  logic answer_valid;
  flight_t answered;

  // SIZE STAGES
  logic match_valid;
  logic match_eligible;
  logic [LOCAL_W-1:0] match_local;
  logic [ONU_W-1:0] match_onu;
  logic [PROFILE_W-1:0] match_profile;
  logic [BYTES_W-1:0] match_cap;
  logic [BYTES_W-1:0] match_rate;
  logic [ELAPSED_W-1:0] match_elapsed;

  logic product_valid;
  logic product_eligible;
  logic [LOCAL_W-1:0] product_local;
  logic [ONU_W-1:0] product_onu;
  logic [PROFILE_W-1:0] product_profile;
  logic [BYTES_W-1:0] product_cap;
  logic [PRODUCT_W-1:0] product;

  logic [BYTES_W-1:0] smaller;
  logic [BYTES_W-1:0] grant_bytes;
  logic grant_push;
  grant_t grant_entry;

  // GRANTS
  logic [GRANT_CNT_W-1:0] queued_grants;
  logic grant_valid;
  logic [GRANT_W-1:0] grant_data;
  grant_t grant_head;
  logic alloc_accepted;
  logic [GRANT_CNT_W-1:0] awaited;  // requests whose response is still to come
  logic pass_empty;

  // WORD UPDATES
  logic [GRANT_CNT_W-1:0] asked_count;
  logic [GRANT_CNT_W-1:0] queued_tallies;
  logic [GRANT_CNT_W-1:0] flight_count;  // reads and updates not answered yet

  // STATE
  // The state runs on the free clock because the clock enable is built from it.
  assign pass_empty = read_index == note_count && !read_pending && queued_notes == '0 && in_flight == '0
      && queued_grants == '0 && awaited == '0 && asked_count == '0 && queued_tallies == '0 &&
      flight_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_COLLECT;
    end else begin
      unique case (state)
        STATE_COLLECT: if (job.demand_done) state <= STATE_PASS;
        STATE_PASS:    if (pass_empty) state <= STATE_DONE;
        STATE_DONE:    state <= STATE_COLLECT;
        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default:       state <= STATE_COLLECT;
        /* verilator coverage_on */
      endcase
    end
  end

  assign job.colorless_done = state == STATE_DONE && rst_n;

  // CLOCK GATE
  assign clock_enable = !rst_n || job.start || note.valid || job.demand_done || state != STATE_COLLECT;

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (clock_enable),
      .gated_clk(engine_clk)
  );

  // JOB SETTINGS
  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      predicting <= 1'b0;
    end else if (job.start) begin
      predicting <= cfg.port_cfg[job.port].loop_delay != '0;
    end
  end

  always_ff @(posedge engine_clk) begin
    if (job.start) begin
      port         <= job.port;
      list_frame   <= job.list_frame;
      granule_mask <= BYTES_W'((1 << cfg.port_cfg[job.port].granule_log) - 1);
    end
  end

  // NOTES
  // With LOOP_DELAY at 0 the notes are taken and dropped, and the pass reads nothing.
  assign note.ready = state == STATE_COLLECT && rst_n;
  assign note_taken = note.valid && note.ready;
  assign note_write = note_taken && predicting;

  always_ff @(posedge engine_clk) begin
    if (!rst_n || job.start) begin
      note_count <= '0;
    end else if (note_write) begin
      note_count <= note_count + 1'b1;
    end
  end

  // A note is read only when its queue entry is sure, because the RAM does not hold its output.
  assign read_issue = state == STATE_PASS && read_index != note_count
      && queued_notes + READ_CNT_W'(read_pending) < READ_CNT_W'(READ_DEPTH);

  always_ff @(posedge engine_clk) begin
    if (!rst_n || state == STATE_COLLECT) begin
      read_index   <= '0;
      read_pending <= 1'b0;
    end else begin
      if (read_issue) read_index <= read_index + 1'b1;
      read_pending <= read_issue;
    end
  end

  // The note bus follows every entry of the demand pass, written or not, so its data reaches the
  // RAM only with a write. The gate also puts a cell between the neighbour's flop and the data pins,
  // whose 50 ps hold at BC is longer than a flop's clock-to-output.
  logic [NOTE_W-1:0] note_wdata;

  assign note_wdata = note.entry & {NOTE_W{note_write}};

  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(NOTE_W)
  ) u_note_ram (
      .clk   (engine_clk),
      .enable(note_write || read_issue),
      .write (note_write),
      .addr  (note_write ? LOCAL_W'(note_count) : LOCAL_W'(read_index)),
      .wdata (note_wdata),
      .rdata (read_data)
  );

  sgn_fifo #(
      .DEPTH(READ_DEPTH),
      .WIDTH(NOTE_W)
  ) u_note_queue (
      .clk       (engine_clk),
      .rst_n     (rst_n),
      .push_valid(read_pending),
      .push_ready(note_room),
      .push_data (read_data),
      .pop_valid (queue_valid),
      .pop_ready (ctx_accepted),
      .pop_data  (queue_data),
      .count     (queued_notes)
  );

  // CONTEXT ACCESS
  // Every read owns a place in the grant, answer and update queues until its word update is taken,
  // so neither a stalled ledger nor a busy bank ever drops an answer.
  // A word update goes ahead of the next read, and a request left waiting by the bank is offered
  // again unchanged.
  logic read_valid;
  logic tally_valid;
  logic choose_tally;
  logic ctx_waiting;
  logic waiting_tally;
  logic tally_issue;
  logic [TALLY_ENTRY_W-1:0] tally_data;
  tally_entry_t tally_head;
  tally_t tally_operand;

  assign queued = note_t'(queue_data);
  assign read_valid = queue_valid &&
      (GRANT_CNT_W + 2)'(in_flight) + (GRANT_CNT_W + 2)'(queued_grants) + (GRANT_CNT_W + 2)'(asked_count) +
      (GRANT_CNT_W + 2)'(queued_tallies) < (GRANT_CNT_W + 2)'(GRANT_DEPTH);
  assign tally_head = tally_entry_t'(tally_data);
  // A waiting request keeps the channel, and the queue valids keep it quiet in reset.
  assign choose_tally = tally_valid && !(ctx_waiting && !waiting_tally);

  always_comb begin
    tally_operand = '0;
    tally_operand.granted = tally_head.bytes;
  end

  assign ctx.req_valid = choose_tally || read_valid;
  assign ctx.req_op = choose_tally ? CTX_MERGE : CTX_READ;
  assign ctx.req_port = port;
  assign ctx.req_local = choose_tally ? tally_head.local_index : queued.companion;
  assign ctx.req_wdata = '0;
  assign ctx.req_mask = '0;
  assign ctx.req_tally = choose_tally ? tally_operand : '0;
  assign ctx_accepted = read_valid && !choose_tally && ctx.req_ready;
  assign tally_issue = choose_tally && ctx.req_ready;

  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      ctx_waiting   <= 1'b0;
      waiting_tally <= 1'b0;
    end else begin
      ctx_waiting   <= ctx.req_valid && !ctx.req_ready;
      waiting_tally <= choose_tally;
    end
  end

  // Report age in frames, clamped to 1..15
  assign age = list_frame - queued.last_report_frame;

  // The context join answers in order after a varying delay, so each read keeps its note here
  // until the answer arrives. The bank answers a word update too, with the old word, so an update
  // keeps a marked entry whose answer is dropped. Reads and updates in flight are bounded by the
  // grant queue credits.
  always_comb begin
    flight_entry.tally = tally_issue;
    flight_entry.companion = queued.companion;
    flight_entry.onu_id = queued.onu_id;
    flight_entry.pred_cap = queued.pred_cap;
    if (age == '0) flight_entry.elapsed = ELAPSED_W'(1);
    else if (age > FRAME_W'(ELAPSED_MAX)) flight_entry.elapsed = ELAPSED_MAX;
    else flight_entry.elapsed = ELAPSED_W'(age);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic flight_room;  // always set, because accesses in flight stay under GRANT_DEPTH
  logic flight_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  sgn_fifo #(
      .DEPTH(GRANT_DEPTH),
      .WIDTH($bits(flight_t))
  ) u_flight_fifo (
      .clk       (engine_clk),
      .rst_n     (rst_n),
      .push_valid(ctx_accepted || tally_issue),
      .push_ready(flight_room),
      .push_data (flight_entry),
      .pop_valid (flight_pending),
      .pop_ready (ctx.rsp_valid),
      .pop_data  (flight_data),
      .count     (flight_count)
  );

  always_ff @(posedge engine_clk) begin
    if (!rst_n || state == STATE_COLLECT) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FLIGHT_W'(ctx_accepted) - FLIGHT_W'(product_valid);
    end
  end

  // COMPANION CHECK
  // The companion must be active on the ONU of the predictive Alloc-ID, so a grant never lands on
  // a deactivated or reassigned Alloc-ID.
  assign answered = flight_t'(flight_data);
  assign companion_context = ctx.rsp_word.context_word;
  assign companion_request = ctx.rsp_word.request_word;

  assign answer_valid = ctx.rsp_valid && flight_pending && !answered.tally;

  always_ff @(posedge engine_clk) begin
    if (!rst_n || state == STATE_COLLECT) begin
      match_valid <= 1'b0;
    end else begin
      match_valid <= answer_valid;
    end
  end

  always_ff @(posedge engine_clk) begin
    if (answer_valid) begin
      match_eligible <= companion_context.active && companion_context.onu_id == answered.onu_id;
      match_local    <= answered.companion;
      match_onu      <= companion_context.onu_id;
      match_profile  <= companion_context.profile;
      match_cap      <= answered.pred_cap;
      match_rate     <= companion_request.rate;
      match_elapsed  <= answered.elapsed;
    end
  end

  // MULTIPLY
  always_ff @(posedge engine_clk) begin
    if (!rst_n || state == STATE_COLLECT) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= match_valid;
    end
  end

  always_ff @(posedge engine_clk) begin
    if (match_valid) begin
      product_eligible <= match_eligible;
      product_local    <= match_local;
      product_onu      <= match_onu;
      product_profile  <= match_profile;
      product_cap      <= match_cap;
      product          <= PRODUCT_W'(match_rate) * PRODUCT_W'(match_elapsed);
    end
  end

  // MINIMUM AND GRANULE
  assign smaller = (product < PRODUCT_W'(product_cap)) ? BYTES_W'(product) : product_cap;
  assign grant_bytes = smaller & ~granule_mask;
  assign grant_push = product_valid && product_eligible && grant_bytes != '0;
  assign grant_entry = '{
          local_index: product_local,
          onu_id: product_onu,
          profile: product_profile,
          bytes: grant_bytes
      };

  sgn_fifo #(
      .DEPTH(GRANT_DEPTH),
      .WIDTH(GRANT_W)
  ) u_grant_queue (
      .clk       (engine_clk),
      .rst_n     (rst_n),
      .push_valid(grant_push),
      .push_ready(grant_room),
      .push_data (grant_entry),
      .pop_valid (grant_valid),
      .pop_ready (alloc.req_ready),
      .pop_data  (grant_data),
      .count     (queued_grants)
  );

  // GRANTS
  assign grant_head = grant_t'(grant_data);
  assign alloc.req_valid = grant_valid;
  assign alloc.kind = REC_DATA;
  assign alloc.local_index = grant_head.local_index;
  assign alloc.onu_id = grant_head.onu_id;
  assign alloc.profile = grant_head.profile;
  assign alloc.bytes = grant_head.bytes;
  assign alloc.report = 1'b0;
  assign alloc.whole = 1'b0;
  assign alloc_accepted = alloc.req_valid && alloc.req_ready;

  always_ff @(posedge engine_clk) begin
    if (!rst_n || state == STATE_COLLECT) begin
      awaited <= '0;
    end else begin
      awaited <= awaited + GRANT_CNT_W'(alloc_accepted) - GRANT_CNT_W'(alloc.rsp_valid && awaited != '0);
    end
  end

  // COMPANION TALLIES
  // The Alloc-ID of each request waits for its answer, and bytes granted go to its word.
  logic answer_taken;
  logic asked_valid;
  logic [LOCAL_W-1:0] asked_local;
  logic tally_push;
  tally_entry_t tally_entry;

  // The read credit keeps both queues from overflowing, and the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic asked_room;
  logic tally_room;
  /* verilator lint_on UNUSEDSIGNAL */

  assign answer_taken = alloc.rsp_valid && asked_valid;
  assign tally_push   = answer_taken && alloc.rsp_bytes != '0;
  assign tally_entry  = '{local_index: asked_local, bytes: alloc.rsp_bytes};

  sgn_fifo #(
      .DEPTH(GRANT_DEPTH),
      .WIDTH(LOCAL_W)
  ) u_asked_queue (
      .clk       (engine_clk),
      .rst_n     (rst_n),
      .push_valid(alloc_accepted),
      .push_ready(asked_room),
      .push_data (grant_head.local_index),
      .pop_valid (asked_valid),
      .pop_ready (answer_taken),
      .pop_data  (asked_local),
      .count     (asked_count)
  );

  sgn_fifo #(
      .DEPTH(GRANT_DEPTH),
      .WIDTH(TALLY_ENTRY_W)
  ) u_tally_queue (
      .clk       (engine_clk),
      .rst_n     (rst_n),
      .push_valid(tally_push),
      .push_ready(tally_room),
      .push_data (tally_entry),
      .pop_valid (tally_valid),
      .pop_ready (tally_issue),
      .pop_data  (tally_data),
      .count     (queued_tallies)
  );

  // Words updated in this job, looked up by the surplus write-back
  logic [ALLOCS_PER_PORT-1:0] updated;

  always_ff @(posedge engine_clk) begin
    if (!rst_n || job.start) begin
      updated <= '0;
    end else if (tally_push) begin
      updated[asked_local] <= 1'b1;
    end
  end

  // The answer is registered to keep the look-up off a combinational path between the write-back's
  // record read and its write stage. It runs on the free clock because the pass is over and the
  // engine clock is off during the write-back.
  always_ff @(posedge clk) begin
    colorless.query_hit <= updated[colorless.query_local];
  end

endmodule
