// Per-Alloc-ID statistics behind one ordered event queue, with the error registers and irq.
module sgn_stat
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_stat_if.sink ctx_port,
    sgn_stat_if.sink cal_port,

    sgn_err_if.sink regs_err,
    sgn_err_if.sink seq_err,
    sgn_err_if.sink cal_err,
    sgn_err_if.sink rpt_err,
    sgn_err_if.sink act_err,

    sgn_csr_if.slave csr,

    output logic irq,
    output logic init_done
);

  localparam int unsigned NUM_SOURCES = 2;
  localparam int unsigned SOURCE_W = 1;
  localparam int unsigned SOURCE_CTX = 0;
  localparam int unsigned SOURCE_CAL = 1;
  localparam int unsigned STAGED_DEPTH = 8;
  localparam int unsigned QUEUE_COUNT_W = $clog2(STAT_QUEUE_DEPTH + STAGED_DEPTH + 1);

  // Forwarding distance: the result of the event issued this many cycles earlier.
  typedef enum logic [1:0] {
    FORWARD_NONE  = 2'd0,
    FORWARD_ONE   = 2'd1,
    FORWARD_TWO   = 2'd2,
    FORWARD_THREE = 2'd3
  } forward_e;

  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    stat_kind_e          kind;
    logic [PORT_W-1:0]   port;
    logic [LOCAL_W-1:0]  local_index;
    delta_t              delta;
  } stat_event_t;

  typedef struct packed {
    logic        read;
    forward_e    forward;
    stat_event_t entry;
  } stage_t;

  typedef struct packed {
    logic               write;
    logic [PORT_W-1:0]  port;
    logic [LOCAL_W-1:0] local_index;
    stat_word_t         word;
  } result_t;

  localparam int unsigned EVENT_W = $bits(stat_event_t);

  logic stat_clk;
  logic gate_enable;
  logic init_done_q;

  // SOURCES
  logic [NUM_SOURCES-1:0] source_valid;
  stat_event_t [NUM_SOURCES-1:0] source_event;
  logic [NUM_SOURCES-1:0] source_ready;
  logic [NUM_SOURCES-1:0] source_fill;
  logic [NUM_SOURCES-1:0] held_q;
  stat_event_t [NUM_SOURCES-1:0] held_event_q;
  logic [NUM_SOURCES-1:0] pop_source;
  logic [SOURCE_W-1:0] push_source;
  logic older_q;  // the source whose held event came first
  logic same_cycle_q;  // both held events came in one cycle
  logic accepting;
  logic push;
  stat_event_t push_event;

  assign source_valid = {cal_port.valid, ctx_port.valid};

  assign source_event[SOURCE_CTX] = '{
          source: SOURCE_W'(SOURCE_CTX),
          kind: ctx_port.kind,
          port: ctx_port.port,
          local_index: ctx_port.local_index,
          delta: ctx_port.delta
      };
  assign source_event[SOURCE_CAL] = '{
          source: SOURCE_W'(SOURCE_CAL),
          kind: cal_port.kind,
          port: cal_port.port,
          local_index: cal_port.local_index,
          delta: cal_port.delta
      };

  // ARBITER
  // Each source hands its event to a flop of its own, so ready never waits on the other source's
  // valid. The flops go to the queue one per cycle in the order taken, the bank's event first when
  // both came in one cycle. Under steady traffic from both this alternates the sources.
  logic queue_room;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign accepting = init_done_q && queue_room;

  always_comb begin
    if (held_q == '1) push_source = same_cycle_q ? SOURCE_W'(SOURCE_CTX) : SOURCE_W'(older_q);
    else push_source = SOURCE_W'(held_q[SOURCE_CAL]);

    push = accepting && (held_q != '0);
    pop_source = '0;
    pop_source[push_source] = push;
    push_event = held_event_q[push_source];
  end

  assign source_ready = {NUM_SOURCES{rst_n && init_done_q}} & (~held_q | pop_source);
  assign source_fill  = source_valid & source_ready;

  always_ff @(posedge stat_clk) begin
    if (!rst_n) begin
      held_q       <= '0;
      older_q      <= 1'b0;
      same_cycle_q <= 1'b0;
    end else begin
      held_q <= source_fill | (held_q & ~pop_source);
      if (source_fill == '1) begin
        same_cycle_q <= 1'b1;
      end else if (source_fill != '0) begin
        same_cycle_q <= 1'b0;
        older_q <= !source_fill[SOURCE_CAL];
      end
    end
  end

  always_ff @(posedge stat_clk) begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (source_fill[source]) held_event_q[source] <= source_event[source];
    end
  end

  assign ctx_port.ready = source_ready[SOURCE_CTX];
  assign cal_port.ready = source_ready[SOURCE_CAL];

  // EVENT QUEUE
  // The queue takes events while its RAM has room, and eight more wait in the flops at its head.
  logic [EVENT_W-1:0] head_data;
  logic head_valid;
  logic issue;

  sgn_ram_fifo #(
      .DEPTH     (STAT_QUEUE_DEPTH),
      .WIDTH     (EVENT_W),
      .HEAD_DEPTH(STAGED_DEPTH)
  ) u_queue (
      .clk       (stat_clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(queue_room),
      .push_data (push_event),
      .pop_valid (head_valid),
      .pop_ready (issue),
      .pop_data  (head_data),
      .count     (queue_count)
  );

  // ISSUE
  // A bank does one access per cycle. An event reads its word unless an event issued in the last
  // three cycles touched the same word, in which case it takes that result at the merge stage.
  // Writes go out three cycles after issue and win the bank, so a read that meets one waits.
  stat_event_t head;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  stage_t s1_q;
  forward_e s2_forward_q;
  stat_event_t s2_entry_q;
  result_t s3_q;
  stat_word_t s4_word_q;
  stat_word_t s5_word_q;
  stat_word_t s2_word_q;
  forward_e head_forward;
  logic head_read;
  logic bank_busy;

  assign head = stat_event_t'(head_data);

  always_comb begin
    logic match_one;
    logic match_two;
    logic match_three;

    match_one = s1_valid_q && (s1_q.entry.port == head.port) &&
        (s1_q.entry.local_index == head.local_index);
    match_two = s2_valid_q && (s2_entry_q.port == head.port) &&
        (s2_entry_q.local_index == head.local_index);
    match_three = s3_valid_q && (s3_q.port == head.port) && (s3_q.local_index == head.local_index);

    if (match_one) head_forward = FORWARD_ONE;
    else if (match_two) head_forward = FORWARD_TWO;
    else if (match_three) head_forward = FORWARD_THREE;
    else head_forward = FORWARD_NONE;

    head_read = (head_forward == FORWARD_NONE) && (head.kind != STAT_ZERO);
    bank_busy = s3_valid_q && s3_q.write && (s3_q.port == head.port);
    issue = head_valid && !(head_read && bank_busy);
  end

  // BANKS
  logic [NUM_PORTS-1:0][STAT_W-1:0] bank_rdata;
  logic [LOCAL_W-1:0] sweep_addr_q;

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_bank
    logic write_here;
    logic read_here;
    logic [LOCAL_W-1:0] addr;

    assign write_here = s3_valid_q && s3_q.write && (s3_q.port == PORT_W'(bank));
    assign read_here = issue && head_read && (head.port == PORT_W'(bank));
    assign addr = !init_done_q ? sweep_addr_q : write_here ? s3_q.local_index : head.local_index;

    sgn_ram_sp #(
        .DEPTH(ALLOCS_PER_PORT),
        .WIDTH(STAT_W)
    ) u_ram (
        .clk   (stat_clk),
        .enable(!init_done_q || write_here || read_here),
        .write (!init_done_q || write_here),
        .addr  (addr),
        .wdata (init_done_q ? s3_q.word : '0),
        .rdata (bank_rdata[bank])
    );
  end

  // PIPELINE
  stat_word_t merge_base;
  stat_word_t merge_sum;
  stat_word_t merge_result;
  logic merge_write;

  always_comb begin
    unique case (s2_forward_q)
      FORWARD_ONE: merge_base = s3_q.word;
      FORWARD_TWO: merge_base = s4_word_q;
      FORWARD_THREE: merge_base = s5_word_q;
      default: merge_base = s2_word_q;
    endcase

    // A flush adds the deltas it carries. A read answers the counters plus its deltas and
    // writes nothing back.
    merge_sum = merge_base;
    merge_sum.granted = merge_base.granted + COUNTER_W'(s2_entry_q.delta.granted);
    merge_sum.used = merge_base.used + COUNTER_W'(s2_entry_q.delta.used);
    merge_sum.idle = merge_base.idle + COUNTER_W'(s2_entry_q.delta.idle);

    merge_result = merge_base;
    merge_write = 1'b1;
    unique case (s2_entry_q.kind)
      STAT_FLUSH: merge_result = merge_sum;
      STAT_MISS: begin
        if (merge_base.misses != '1) merge_result.misses = merge_base.misses + MISS_W'(1);
      end
      STAT_ZERO: merge_result = '0;
      default: merge_write = 1'b0;
    endcase
  end

  logic [NUM_SOURCES-1:0] rsp_valid_q;
  stat_word_t rsp_data_q;

  always_ff @(posedge stat_clk) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      rsp_valid_q <= '0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        rsp_valid_q[source] <= s2_valid_q && (s2_entry_q.kind == STAT_READ) &&
            (s2_entry_q.source == SOURCE_W'(source));
      end
    end
  end

  // The sweep clears the merge inputs. An event that neither reads nor forwards (STAT_ZERO) still
  // passes s2_word_q to the merge, and in a netlist started from X the mapped merge turns an unknown
  // there into unknown counter bits instead of zero.
  always_ff @(posedge stat_clk) begin
    if (!init_done_q) begin
      s2_word_q <= '0;
      s4_word_q <= '0;
      s5_word_q <= '0;
    end
    if (issue) s1_q <= '{read: head_read, forward: head_forward, entry: head};
    if (s1_valid_q) begin
      s2_forward_q <= s1_q.forward;
      s2_entry_q   <= s1_q.entry;
      if (s1_q.read) s2_word_q <= bank_rdata[s1_q.entry.port];
    end
    if (s2_valid_q) begin
      s3_q <= '{
          write: merge_write,
          port: s2_entry_q.port,
          local_index: s2_entry_q.local_index,
          word: merge_result
      };
      if (s2_entry_q.kind == STAT_READ) rsp_data_q <= merge_sum;
    end
    if (s3_valid_q) s4_word_q <= s3_q.word;
    if (s4_valid_q) s5_word_q <= s4_word_q;
  end

  assign ctx_port.rsp_valid = rsp_valid_q[SOURCE_CTX];
  assign ctx_port.rsp_data  = rsp_data_q;
  assign cal_port.rsp_valid = rsp_valid_q[SOURCE_CAL];
  assign cal_port.rsp_data  = rsp_data_q;

  // INIT SWEEP
  always_ff @(posedge stat_clk) begin
    if (!rst_n) sweep_addr_q <= '0;
    else if (!init_done_q) sweep_addr_q <= sweep_addr_q + LOCAL_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) init_done_q <= 1'b0;
    else if (int'(sweep_addr_q) == ALLOCS_PER_PORT - 1) init_done_q <= 1'b1;
  end

  assign init_done = init_done_q;

  // CLOCK GATE
  assign gate_enable = !rst_n || !init_done_q || (source_fill != '0) || (held_q != '0) ||
      (queue_count != '0) || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q ||
      (rsp_valid_q != '0);

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (gate_enable),
      .gated_clk(stat_clk)
  );

  // ERROR REGISTERS
  sgn_stat_err u_err (
      .clk     (clk),
      .rst_n   (rst_n),
      .regs_err(regs_err),
      .seq_err (seq_err),
      .cal_err (cal_err),
      .rpt_err (rpt_err),
      .act_err (act_err),
      .csr     (csr),
      .irq     (irq)
  );

endmodule
