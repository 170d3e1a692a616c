// Shadow FIFOs of staged context changes and the engine that commits them at the tick.
module sgn_regs_shadow
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STAGING
    input  logic                                         push_valid,
    input  logic       [   PORT_W-1:0]                   push_port,
    input  commit_op_e                                   push_op,
    input  logic       [  LOCAL_W-1:0]                   push_local,
    input  logic       [  FRAME_W-1:0]                   push_target,
    input  context_t                                     push_context,
    output logic       [NUM_PORTS-1:0][SHADOW_CNT_W-1:0] level,
    output logic       [NUM_PORTS-1:0][     FRAME_W-1:0] last_target,

    /* verilator lint_off UNUSEDSIGNAL */
    input port_cfg_t port_cfg[NUM_PORTS],  // the booking uses a few fields
    /* verilator lint_on UNUSEDSIGNAL */

    // COMMIT
    sgn_tick_if.regs     tick,
    sgn_ctx_if.client    ctx,
    sgn_commit_if.source commit,

    // REJECTED MODIFY
    output logic              reject_valid,
    input  logic              reject_ready,
    output logic [PORT_W-1:0] reject_port
);

  localparam int unsigned ENTRY_INDEX_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned STORE_DEPTH = NUM_PORTS * SHADOW_DEPTH;
  localparam int unsigned STORE_ADDR_W = PORT_W + ENTRY_INDEX_W;
  localparam int unsigned ROUNDED_W = BYTES_W + 1;
  localparam int unsigned BOOKING_SUM_W = BYTES_W + 2;
  localparam logic [BYTES_W-1:0] BOOKING_MAX = '1;

  typedef struct packed {
    commit_op_e op;
    logic [LOCAL_W-1:0] local_index;
    logic [FRAME_W-1:0] target;
    context_t context_word;
  } shadow_entry_t;

  localparam int unsigned ENTRY_W = $bits(shadow_entry_t);

  typedef enum logic [3:0] {
    COMMIT_IDLE,
    COMMIT_HEAD_READ,
    COMMIT_HEAD_CAPTURE,
    COMMIT_HEAD_CHECK,
    COMMIT_CTX_FIRST,
    COMMIT_CTX_WAIT,
    COMMIT_CTX_SECOND,
    COMMIT_CAL_RELEASE,
    COMMIT_CAL_REQUEST,
    COMMIT_CAL_WAIT,
    COMMIT_REJECT,
    COMMIT_DONE
  } commit_state_e;

  commit_state_e state;
  logic [PORT_W-1:0] port;
  logic [FRAME_W-1:0] list_frame;
  shadow_entry_t entry;
  logic release_pending;

  // FIFO POINTERS
  logic [NUM_PORTS-1:0][ENTRY_INDEX_W-1:0] head;
  logic [NUM_PORTS-1:0][ENTRY_INDEX_W-1:0] tail;
  logic [NUM_PORTS-1:0] push_hit;
  logic [NUM_PORTS-1:0] pop_hit;
  logic pop;
  logic entry_due;

  assign entry_due = frame_at_or_before(entry.target, list_frame);
  assign pop = (state == COMMIT_HEAD_CHECK) && entry_due;

  always_comb begin
    for (int index = 0; index < NUM_PORTS; index++) begin
      push_hit[index] = push_valid && (push_port == PORT_W'(index));
      pop_hit[index]  = pop && (port == PORT_W'(index));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      level <= '0;
      last_target <= '0;
    end else begin
      for (int index = 0; index < NUM_PORTS; index++) begin
        if (push_hit[index]) begin
          tail[index] <= tail[index] + 1'b1;
          last_target[index] <= push_target;
        end
        if (pop_hit[index]) head[index] <= head[index] + 1'b1;
        level[index] <= level[index] + SHADOW_CNT_W'(push_hit[index]) - SHADOW_CNT_W'(pop_hit[index]);
      end
    end
  end

  // ENTRY STORE
  // One 1R1W array holds every port's FIFO at {port, slot}. A push never writes the slot the engine
  // reads, because the engine reads only the head of a FIFO that holds entries.
  shadow_entry_t write_entry;
  shadow_entry_t read_entry;
  logic read_enable;
  logic [STORE_ADDR_W-1:0] read_addr;
  logic [STORE_ADDR_W-1:0] write_addr;

  assign write_entry = '{
          op: push_op,
          local_index: push_local,
          target: push_target,
          context_word: push_context
      };
  assign read_enable = (state == COMMIT_HEAD_READ) && !push_valid && (level[port] != '0);
  assign read_addr = {port, head[port]};
  assign write_addr = {push_port, tail[push_port]};

  sgn_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_store (
      .clk         (clk),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_entry),
      .write_enable(push_valid),
      .write_addr  (write_addr),
      .write_data  (write_entry)
  );

  // BOOKING
  // Three registered steps behind the captured entry. They settle while the first context access
  // is in flight, long before the calendar request uses them.
  logic [GRANULE_LOG_W-1:0] granule_log;
  logic [BYTES_W-1:0] min_grant;
  logic [OVERHEAD_W-1:0] overhead;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [BYTES_W-1:0] booking_base;
  logic [ROUNDED_W-1:0] booking_rounded;
  logic [BYTES_W-1:0] booking;
  logic [BOOKING_SUM_W-1:0] booking_sum;
  logic [ROUNDED_W-1:0] granule_mask;

  assign granule_log = port_cfg[port].granule_log;
  assign min_grant = port_cfg[port].min_grant;
  assign overhead = port_cfg[port].overhead[entry.context_word.profile];
  assign report_bytes = port_cfg[port].report_bytes;
  assign granule_mask = ROUNDED_W'((1 << granule_log) - 1);
  assign booking_sum = BOOKING_SUM_W'(booking_rounded) +
      BOOKING_SUM_W'(overhead) +
      (entry.context_word.reporting ? BOOKING_SUM_W'(report_bytes) : '0);

  always_ff @(posedge clk) begin
    booking_base <= (entry.context_word.ab_min > min_grant) ? entry.context_word.ab_min : min_grant;
    booking_rounded <= (ROUNDED_W'(booking_base) + granule_mask) & ~granule_mask;
    booking <= (booking_sum > BOOKING_SUM_W'(BOOKING_MAX)) ? BOOKING_MAX : booking_sum[BYTES_W-1:0];
  end

  // COMMIT SEQUENCE
  context_t active_context;
  alloc_word_t activation_word;
  alloc_word_t deactivation_mask;
  alloc_word_t modified_word;
  alloc_word_t held_word;
  logic response_active;

  always_comb begin
    active_context = entry.context_word;
    active_context.active = 1'b1;

    activation_word = '0;
    activation_word.context_word = active_context;
    activation_word.request_word.activation_frame = list_frame;
    activation_word.request_word.guard = 1'b1;
    activation_word.request_word.eligible = 1'b1;

    deactivation_mask = '0;
    deactivation_mask.context_word.active = 1'b1;
    deactivation_mask.request_word = '1;

    modified_word = held_word;
    modified_word.context_word = active_context;
  end

  assign response_active = ctx.rsp_word.context_word.active;

  always_ff @(posedge clk) begin
    if (state == COMMIT_CTX_WAIT && ctx.rsp_valid) held_word <= ctx.rsp_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= COMMIT_IDLE;
      release_pending <= 1'b0;
    end else begin
      case (state)
        COMMIT_IDLE: begin
          if (tick.commit_valid) state <= COMMIT_HEAD_READ;
        end
        // A push still landing is waited for, so that an entry accepted before the tick is
        // committed by it whatever the timing of the tick commit.
        COMMIT_HEAD_READ: begin
          if (!push_valid) state <= (level[port] != '0) ? COMMIT_HEAD_CAPTURE : COMMIT_DONE;
        end
        COMMIT_HEAD_CAPTURE: state <= COMMIT_HEAD_CHECK;
        COMMIT_HEAD_CHECK: state <= entry_due ? COMMIT_CTX_FIRST : COMMIT_DONE;
        COMMIT_CTX_FIRST: begin
          if (ctx.req_ready) state <= COMMIT_CTX_WAIT;
        end
        COMMIT_CTX_WAIT: begin
          if (ctx.rsp_valid) begin
            case (entry.op)
              COMMIT_ACTIVATE: state <= response_active ? COMMIT_CAL_RELEASE : COMMIT_CAL_REQUEST;
              COMMIT_MODIFY: state <= response_active ? COMMIT_CTX_SECOND : COMMIT_REJECT;
              default: state <= response_active ? COMMIT_CAL_REQUEST : COMMIT_HEAD_READ;
            endcase
          end
        end
        COMMIT_CTX_SECOND: begin
          if (ctx.req_ready) state <= COMMIT_CAL_REQUEST;
        end
        COMMIT_CAL_RELEASE, COMMIT_CAL_REQUEST: begin
          if (commit.ready && commit.done) begin
            state <= (state == COMMIT_CAL_RELEASE) ? COMMIT_CAL_REQUEST : COMMIT_HEAD_READ;
          end else if (commit.ready) begin
            release_pending <= (state == COMMIT_CAL_RELEASE);
            state <= COMMIT_CAL_WAIT;
          end
        end
        COMMIT_CAL_WAIT: begin
          if (commit.done) state <= release_pending ? COMMIT_CAL_REQUEST : COMMIT_HEAD_READ;
        end
        COMMIT_REJECT: begin
          if (reject_ready) state <= COMMIT_HEAD_READ;
        end
        COMMIT_DONE: state <= COMMIT_IDLE;
        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default: state <= COMMIT_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == COMMIT_IDLE && tick.commit_valid) begin
      port <= tick.commit_port;
      list_frame <= tick.commit_list_frame;
    end
    if (state == COMMIT_HEAD_CAPTURE) entry <= read_entry;
  end

  // TICK
  assign tick.commit_ready = (state == COMMIT_IDLE);
  assign tick.commit_done  = (state == COMMIT_DONE);

  // CONTEXT ACCESS
  // An activation writes the whole word, clears the statistics behind the flushes of the old
  // instance and takes the old word back for the calendar release. A
  // modify reads the word and writes it back with the new context only when the Alloc-ID is
  // active, so request state, outstanding bytes and deltas survive it. A swap with a restore
  // would show an inactive Alloc-ID as active in between. A deactivation clears the active bit and
  // the request state in one merge and keeps the rest of the word.
  always_comb begin
    ctx.req_valid = (state == COMMIT_CTX_FIRST) || (state == COMMIT_CTX_SECOND);
    ctx.req_port  = port;
    ctx.req_local = entry.local_index;
    ctx.req_mask  = '0;
    ctx.req_tally = '0;
    ctx.req_wdata = '0;
    if (state == COMMIT_CTX_SECOND) begin
      ctx.req_op = CTX_WRITE;
      ctx.req_wdata = modified_word;
    end else begin
      case (entry.op)
        COMMIT_ACTIVATE: begin
          ctx.req_op = CTX_ACTIVATE;
          ctx.req_wdata = activation_word;
        end
        COMMIT_MODIFY: ctx.req_op = CTX_READ;
        default: begin
          ctx.req_op   = CTX_MERGE;
          ctx.req_mask = deactivation_mask;
        end
      endcase
    end
  end

  // CALENDAR
  // An activation of an active Alloc-ID releases the old calendar node before placing the new one.
  assign commit.valid = (state == COMMIT_CAL_RELEASE) || (state == COMMIT_CAL_REQUEST);
  assign commit.op = (state == COMMIT_CAL_RELEASE) ? COMMIT_DEACTIVATE : entry.op;
  assign commit.port = port;
  assign commit.local_index = entry.local_index;
  assign commit.list_frame = list_frame;
  assign commit.fixed_like = fixed_like_of(entry.context_word);
  assign commit.si_max = entry.context_word.si_max;
  assign commit.offset = entry.context_word.offset;
  assign commit.range = entry.context_word.range;
  assign commit.booking = booking;
  assign commit.fixed_service = node_service_of(entry.context_word);
  assign commit.service = entry.context_word.service;

  // ERRORS
  assign reject_valid = (state == COMMIT_REJECT);
  assign reject_port = port;

endmodule
