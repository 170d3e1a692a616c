// Colorless grants for predictive Alloc-IDs, sized from the companion's rate and the report age.
module sgn_pred
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_cfg_if.user      cfg,
    sgn_job_if.colorless job,
    sgn_note_if.sink     note,
    sgn_ctx_if.client    ctx,
    sgn_alloc_if.client  alloc
);

  localparam int unsigned NOTE_W = $bits(note_t);
  localparam int unsigned NOTE_CNT_W = LOCAL_W + 1;
  localparam int unsigned ELAPSED_W = 4;  // report age in frames, clamped to 1..15
  localparam int unsigned PRODUCT_W = BYTES_W + ELAPSED_W;
  localparam int unsigned READ_DEPTH = 4;  // notes read ahead of the context requests
  localparam int unsigned READ_CNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned GRANT_DEPTH = 8;  // context latency and two stages, with room to spare
  localparam int unsigned GRANT_CNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(GRANT_DEPTH + 1);
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = '1;

  typedef enum logic [1:0] {
    STATE_COLLECT = 2'd0,  // notes written as the demand pass hands them over
    STATE_PASS    = 2'd1,
    STATE_DONE    = 2'd2   // colorless_done pulse
  } state_e;

  typedef struct packed {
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

  // STATE
  // The state runs on the free clock because the clock enable is built from it.
  assign pass_empty = read_index == note_count && !read_pending && queued_notes == '0 && in_flight == '0
      && queued_grants == '0 && awaited == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_COLLECT;
    end else begin
      unique case (state)
        STATE_COLLECT: if (job.demand_done) state <= STATE_PASS;
        STATE_PASS:    if (pass_empty) state <= STATE_DONE;
        STATE_DONE:    state <= STATE_COLLECT;
        default:       state <= STATE_COLLECT;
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

  sgn_ram_sp #(
      .DEPTH(ALLOCS_PER_PORT),
      .WIDTH(NOTE_W)
  ) u_note_ram (
      .clk   (engine_clk),
      .enable(note_write || read_issue),
      .write (note_write),
      .addr  (note_write ? LOCAL_W'(note_count) : LOCAL_W'(read_index)),
      .wdata (note.entry),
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

  // CONTEXT READS
  // Every read in flight owns a place in the grant queue, so a stalled ledger never drops an answer.
  assign queued = note_t'(queue_data);
  assign ctx.req_valid = queue_valid && GRANT_CNT_W'(in_flight) + queued_grants < GRANT_CNT_W'(GRANT_DEPTH);
  assign ctx.req_op = CTX_READ_BOTH;
  assign ctx.req_ram = CTX_RAM_CONTEXT;
  assign ctx.req_port = port;
  assign ctx.req_local = queued.companion;
  assign ctx.req_wdata = '0;
  assign ctx.req_mask = '0;
  assign ctx_accepted = ctx.req_valid && ctx.req_ready;

  // Report age in frames, clamped to 1..15
  assign age = list_frame - queued.last_report_frame;

  // The context join answers in order after a varying delay, so each read keeps its note here
  // until the answer arrives. Reads in flight are bounded by the grant queue credits.
  always_comb begin
    flight_entry.companion = queued.companion;
    flight_entry.onu_id = queued.onu_id;
    flight_entry.pred_cap = queued.pred_cap;
    if (age == '0) flight_entry.elapsed = ELAPSED_W'(1);
    else if (age > FRAME_W'(ELAPSED_MAX)) flight_entry.elapsed = ELAPSED_MAX;
    else flight_entry.elapsed = ELAPSED_W'(age);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic flight_room;  // always set, because reads in flight stay under GRANT_DEPTH
  logic flight_pending;
  logic [$clog2(GRANT_DEPTH+1)-1:0] flight_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sgn_fifo #(
      .DEPTH(GRANT_DEPTH),
      .WIDTH($bits(flight_t))
  ) u_flight_fifo (
      .clk       (engine_clk),
      .rst_n     (rst_n),
      .push_valid(ctx_accepted),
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
  assign companion_context = context_t'(ctx.rsp_rdata[CONTEXT_W-1:0]);
  assign companion_request = request_t'(ctx.rsp_request);

  assign answer_valid = ctx.rsp_valid && flight_pending;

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

endmodule
