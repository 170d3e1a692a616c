// Alloc-ID word RAMs of every port, with per-bank arbitration and access pipelines.
module sgn_ctx
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_ctx_if.server commit_port,
    sgn_ctx_if.server engine_port,
    sgn_ctx_if.server ingest_port,
    sgn_ctx_if.server indirect_port,

    sgn_held_if.bank   held,
    sgn_bytes_if.bank  bytes,
    sgn_stat_if.source stat,

    output logic init_done
);

  // CLIENTS
  // Numbered in rank order. Node-byte merges rank right below the commits they belong to.
  localparam int unsigned NUM_CLIENTS = 5;
  localparam int unsigned CLIENT_W = $clog2(NUM_CLIENTS);
  localparam logic [CLIENT_W-1:0] CLIENT_COMMIT = CLIENT_W'(0);
  localparam logic [CLIENT_W-1:0] CLIENT_MERGE = CLIENT_W'(1);
  localparam logic [CLIENT_W-1:0] CLIENT_ENGINE = CLIENT_W'(2);
  localparam logic [CLIENT_W-1:0] CLIENT_INGEST = CLIENT_W'(3);
  localparam logic [CLIENT_W-1:0] CLIENT_INDIRECT = CLIENT_W'(4);

  // An indirect request that has waited this many cycles outranks the other clients at its bank,
  // and is then taken within three more cycles.
  localparam int unsigned INDIRECT_WAIT_LIMIT = 16;
  localparam int unsigned WAIT_W = $clog2(INDIRECT_WAIT_LIMIT + 1);

  // Each bank keeps its statistics events in order in a small flop FIFO. An op is taken only when
  // the FIFO has room for it and for every op already in the bank pipeline.
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  typedef struct packed {
    ctx_op_e op;
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] local_index;
    alloc_word_t wdata;
    alloc_word_t mask;
    tally_t tally;
  } ctx_request_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [LOCAL_W-1:0] local_index;
    logic [NODE_BYTES_W-1:0] bytes;
  } merge_request_t;

  // Arbitration inputs and bank grants, one per client
  logic        [NUM_CLIENTS-1:0]              req_valid;
  logic        [NUM_CLIENTS-1:0]              req_ready;
  ctx_op_e     [NUM_CLIENTS-1:0]              req_op;
  logic        [NUM_CLIENTS-1:0][ PORT_W-1:0] req_port;
  logic        [NUM_CLIENTS-1:0][LOCAL_W-1:0] req_local;
  alloc_word_t [NUM_CLIENTS-1:0]              req_wdata;
  alloc_word_t [NUM_CLIENTS-1:0]              req_mask;
  tally_t      [NUM_CLIENTS-1:0]              req_tally;
  logic        [NUM_CLIENTS-1:0]              rsp_valid;
  alloc_word_t [NUM_CLIENTS-1:0]              rsp_word;

  logic                                       sweeping;
  logic                                       gated_clk;

  // SKID BUFFERS
  // Every client port is ready from flops alone, so no path runs from a client through the
  // arbitration back to a client. An op that its bank does not take in the cycle it is accepted
  // waits in the skid entry of its port, and ready stays low until the bank has taken it. The
  // entry then competes as the client's request would have, so the banks take ops in the same
  // cycles as with the client holding it.
  localparam int unsigned NUM_PORT_CLIENTS = 4;  // commit, engine, ingest and indirect ports

  logic [NUM_PORT_CLIENTS-1:0] port_valid;
  ctx_request_t [NUM_PORT_CLIENTS-1:0] port_request;
  logic [NUM_PORT_CLIENTS-1:0] port_ready;
  logic [NUM_PORT_CLIENTS-1:0][CLIENT_W-1:0] port_client;
  logic [NUM_PORT_CLIENTS-1:0] skid_valid;
  ctx_request_t [NUM_PORT_CLIENTS-1:0] skid_request;
  logic [NUM_PORT_CLIENTS-1:0] candidate_valid;
  ctx_request_t [NUM_PORT_CLIENTS-1:0] candidate;

  assign port_client = {CLIENT_INDIRECT, CLIENT_INGEST, CLIENT_ENGINE, CLIENT_COMMIT};

  assign port_valid[0] = commit_port.req_valid;
  assign port_valid[1] = engine_port.req_valid;
  assign port_valid[2] = ingest_port.req_valid;
  assign port_valid[3] = indirect_port.req_valid;

  assign port_request[0] = '{
          op: commit_port.req_op,
          port: commit_port.req_port,
          local_index: commit_port.req_local,
          wdata: commit_port.req_wdata,
          mask: commit_port.req_mask,
          tally: commit_port.req_tally
      };
  assign port_request[1] = '{
          op: engine_port.req_op,
          port: engine_port.req_port,
          local_index: engine_port.req_local,
          wdata: engine_port.req_wdata,
          mask: engine_port.req_mask,
          tally: engine_port.req_tally
      };
  assign port_request[2] = '{
          op: ingest_port.req_op,
          port: ingest_port.req_port,
          local_index: ingest_port.req_local,
          wdata: ingest_port.req_wdata,
          mask: ingest_port.req_mask,
          tally: ingest_port.req_tally
      };
  assign port_request[3] = '{
          op: indirect_port.req_op,
          port: indirect_port.req_port,
          local_index: indirect_port.req_local,
          wdata: indirect_port.req_wdata,
          mask: indirect_port.req_mask,
          tally: indirect_port.req_tally
      };

  for (genvar index = 0; index < NUM_PORT_CLIENTS; index++) begin : g_skid
    logic taken;

    assign port_ready[index] = init_done && !skid_valid[index];
    assign candidate_valid[index] = skid_valid[index] || (port_valid[index] && port_ready[index]);
    assign candidate[index] = skid_valid[index] ? skid_request[index] : port_request[index];
    assign taken = req_ready[port_client[index]];

    always_ff @(posedge clk) begin
      if (!rst_n) skid_valid[index] <= 1'b0;
      else if (skid_valid[index]) skid_valid[index] <= !taken;
      else skid_valid[index] <= port_valid[index] && port_ready[index] && !taken;
    end

    always_ff @(posedge gated_clk) begin
      if (!skid_valid[index]) skid_request[index] <= port_request[index];
    end
  end

  assign commit_port.req_ready   = port_ready[0];
  assign engine_port.req_ready   = port_ready[1];
  assign ingest_port.req_ready   = port_ready[2];
  assign indirect_port.req_ready = port_ready[3];

  // COMMIT ACCESSES
  // A statistics read that holds the calendar keeps new commit accesses out of the banks until
  // its bank has taken it. An access that competed before the lock rose keeps competing, and it
  // belongs to another port, because the read waits for the commits of its own.
  logic commit_offered;
  logic commit_eligible;

  assign commit_eligible = candidate_valid[0] && (!bytes.lock || (skid_valid[0] && commit_offered));

  always_ff @(posedge clk) begin
    if (!rst_n) commit_offered <= 1'b0;
    else commit_offered <= commit_eligible;
  end

  assign req_valid[CLIENT_COMMIT] = commit_eligible;
  assign req_op[CLIENT_COMMIT] = candidate[0].op;
  assign req_port[CLIENT_COMMIT] = candidate[0].port;
  assign req_local[CLIENT_COMMIT] = candidate[0].local_index;
  assign req_wdata[CLIENT_COMMIT] = candidate[0].wdata;
  assign req_mask[CLIENT_COMMIT] = candidate[0].mask;
  assign req_tally[CLIENT_COMMIT] = candidate[0].tally;
  assign commit_port.rsp_valid = rsp_valid[CLIENT_COMMIT];
  assign commit_port.rsp_word = rsp_word[CLIENT_COMMIT];

  // NODE-BYTE MERGES
  // The node bytes of a modify reach the word while the shadow FIFO waits for the calendar, and
  // they rank right below the commit accesses, so they are ordered with the commit's own.
  logic merge_skid_valid;
  merge_request_t merge_skid;
  merge_request_t merge_incoming;
  merge_request_t merge_candidate;
  logic merge_ready;

  assign merge_incoming = '{
          port: bytes.merge_port,
          local_index: bytes.merge_local,
          bytes: bytes.merge_bytes
      };
  assign merge_ready = init_done && !merge_skid_valid;
  assign merge_candidate = merge_skid_valid ? merge_skid : merge_incoming;
  assign bytes.merge_ready = merge_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) merge_skid_valid <= 1'b0;
    else if (merge_skid_valid) merge_skid_valid <= !req_ready[CLIENT_MERGE];
    else merge_skid_valid <= bytes.merge_valid && merge_ready && !req_ready[CLIENT_MERGE];
  end

  always_ff @(posedge gated_clk) begin
    if (!merge_skid_valid) merge_skid <= merge_incoming;
  end

  always_comb begin
    req_wdata[CLIENT_MERGE] = '0;
    req_wdata[CLIENT_MERGE].delta.granted = DELTA_W'(merge_candidate.bytes);
  end

  assign req_valid[CLIENT_MERGE] = merge_skid_valid || (bytes.merge_valid && merge_ready);
  assign req_op[CLIENT_MERGE] = CTX_NODE_BYTES;
  assign req_port[CLIENT_MERGE] = merge_candidate.port;
  assign req_local[CLIENT_MERGE] = merge_candidate.local_index;
  assign req_mask[CLIENT_MERGE] = '0;
  assign req_tally[CLIENT_MERGE] = '0;

  // ENGINE AND INGEST
  assign req_valid[CLIENT_ENGINE] = candidate_valid[1];
  assign req_op[CLIENT_ENGINE] = candidate[1].op;
  assign req_port[CLIENT_ENGINE] = candidate[1].port;
  assign req_local[CLIENT_ENGINE] = candidate[1].local_index;
  assign req_wdata[CLIENT_ENGINE] = candidate[1].wdata;
  assign req_mask[CLIENT_ENGINE] = candidate[1].mask;
  assign req_tally[CLIENT_ENGINE] = candidate[1].tally;
  assign engine_port.rsp_valid = rsp_valid[CLIENT_ENGINE];
  assign engine_port.rsp_word = rsp_word[CLIENT_ENGINE];

  assign req_valid[CLIENT_INGEST] = candidate_valid[2];
  assign req_op[CLIENT_INGEST] = candidate[2].op;
  assign req_port[CLIENT_INGEST] = candidate[2].port;
  assign req_local[CLIENT_INGEST] = candidate[2].local_index;
  assign req_wdata[CLIENT_INGEST] = candidate[2].wdata;
  assign req_mask[CLIENT_INGEST] = candidate[2].mask;
  assign req_tally[CLIENT_INGEST] = candidate[2].tally;
  assign ingest_port.rsp_valid = rsp_valid[CLIENT_INGEST];
  assign ingest_port.rsp_word = rsp_word[CLIENT_INGEST];

  // STATISTICS READS
  // A statistics read waits in the skid entry of the indirect port. It first asks the calendar
  // for the bytes its SImax node owns, and goes to the bank with them once the calendar holds
  // them still.
  typedef enum logic [1:0] {
    STAT_IDLE,
    STAT_ASK,
    STAT_TAKE
  } stat_state_e;

  stat_state_e stat_state;
  logic stat_read;
  logic [NODE_BYTES_W-1:0] node_bytes;
  alloc_word_t stat_wdata;
  logic read_release;

  assign stat_read = candidate_valid[3] && (candidate[3].op == CTX_READ_STAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_state   <= STAT_IDLE;
      read_release <= 1'b0;
    end else begin
      read_release <= (stat_state == STAT_TAKE) && req_ready[CLIENT_INDIRECT];
      case (stat_state)
        STAT_IDLE: if (stat_read) stat_state <= STAT_ASK;
        STAT_ASK:  if (bytes.read_answer) stat_state <= STAT_TAKE;
        default:   if (req_ready[CLIENT_INDIRECT]) stat_state <= STAT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (bytes.read_answer) node_bytes <= bytes.read_bytes;
  end

  always_comb begin
    stat_wdata = '0;
    stat_wdata.delta.granted = DELTA_W'(node_bytes);
  end

  // The calendar is asked only while no commit access or merge waits in a skid entry, because
  // the answer must come after every one of them that moves bytes of the word.
  assign bytes.read_valid = (stat_state == STAT_ASK) && !skid_valid[0] && !merge_skid_valid;
  assign bytes.read_port = skid_request[3].port;
  assign bytes.read_local = skid_request[3].local_index;
  assign bytes.read_release = read_release;

  assign req_valid[CLIENT_INDIRECT] = candidate_valid[3] &&
      ((candidate[3].op != CTX_READ_STAT) || (stat_state == STAT_TAKE));
  assign req_op[CLIENT_INDIRECT] = candidate[3].op;
  assign req_port[CLIENT_INDIRECT] = candidate[3].port;
  assign req_local[CLIENT_INDIRECT] = candidate[3].local_index;
  assign req_wdata[CLIENT_INDIRECT] = (candidate[3].op == CTX_READ_STAT) ? stat_wdata :
      candidate[3].wdata;
  assign req_mask[CLIENT_INDIRECT] = candidate[3].mask;
  assign req_tally[CLIENT_INDIRECT] = candidate[3].tally;
  assign indirect_port.rsp_valid = rsp_valid[CLIENT_INDIRECT];
  assign indirect_port.rsp_word = rsp_word[CLIENT_INDIRECT];

  // INIT SWEEP
  logic [LOCAL_W-1:0] sweep_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == LOCAL_W'(ALLOCS_PER_PORT - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  // Qualified by rst_n so that nothing is taken in the first cycle of a reset.
  assign init_done = rst_n && !sweeping;

  // INDIRECT WAIT
  logic [WAIT_W-1:0] indirect_wait;
  logic indirect_urgent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      indirect_wait <= '0;
    end else if (!req_valid[CLIENT_INDIRECT] || req_ready[CLIENT_INDIRECT]) begin
      indirect_wait <= '0;
    end else if (!indirect_urgent) begin
      indirect_wait <= indirect_wait + 1'b1;
    end
  end

  assign indirect_urgent = indirect_wait == WAIT_W'(INDIRECT_WAIT_LIMIT);

  // BANK ARBITRATION
  // The bank takes its highest-ranked client or nobody. A winner held back by a pending write
  // keeps the bank idle rather than letting a lower client pass, so no client starves behind
  // write-only traffic. The decision feeds only the bank stage and the skid entries.
  //
  // Ingest ranks below commits and jobs, which have a frame deadline, while a record can wait in
  // its input FIFO. It ranks above indirect reads, which have no deadline and are kept from
  // starving by the urgency rule.
  logic [NUM_PORTS-1:0][NUM_CLIENTS-1:0] bank_grant;
  logic [NUM_PORTS-1:0][CLIENT_W-1:0] bank_choice;
  logic [NUM_PORTS-1:0] bank_valid;
  logic [NUM_PORTS-1:0] read_blocked;
  logic [NUM_PORTS-1:0] event_full;

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_arbiter
    logic [NUM_CLIENTS-1:0] hit;
    logic [CLIENT_W-1:0] choice;
    logic blocked;

    for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_hit
      assign hit[client] = req_valid[client] && (req_port[client] == PORT_W'(bank));
    end

    // A statistics read that holds the calendar goes first.
    always_comb begin
      if (hit[CLIENT_INDIRECT] && (indirect_urgent || (stat_state == STAT_TAKE))) begin
        choice = CLIENT_INDIRECT;
      end else if (hit[CLIENT_COMMIT]) begin
        choice = CLIENT_COMMIT;
      end else if (hit[CLIENT_MERGE]) begin
        choice = CLIENT_MERGE;
      end else if (hit[CLIENT_ENGINE]) begin
        choice = CLIENT_ENGINE;
      end else if (hit[CLIENT_INGEST]) begin
        choice = CLIENT_INGEST;
      end else begin
        choice = CLIENT_INDIRECT;
      end
    end

    assign blocked = (req_op[choice] != CTX_WRITE) && read_blocked[bank];

    assign bank_choice[bank] = choice;
    assign bank_valid[bank] = init_done && hit[choice] && !blocked && !event_full[bank];

    for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_grant
      assign bank_grant[bank][client] = bank_valid[bank] && (choice == CLIENT_W'(client));
    end
  end

  always_comb begin
    req_ready = '0;
    for (int unsigned bank = 0; bank < NUM_PORTS; bank++) begin
      req_ready |= bank_grant[bank];
    end
  end

  // CLOCK GATE
  logic clock_enable;
  logic [NUM_PORTS-1:0] bank_busy;
  logic [NUM_PORTS-1:0] event_waiting;

  assign clock_enable = !rst_n || sweeping || (|port_valid) || (|skid_valid) ||
      bytes.merge_valid || merge_skid_valid || (|bank_busy) || (|event_waiting) || stat.rsp_valid;

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (clock_enable),
      .gated_clk(gated_clk)
  );

  // BANKS
  logic [NUM_PORTS-1:0] ram_read;
  logic [NUM_PORTS-1:0] ram_write;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] ram_addr;
  alloc_word_t [NUM_PORTS-1:0] ram_wdata;
  alloc_word_t [NUM_PORTS-1:0] ram_rdata;
  logic [NUM_PORTS-1:0][NUM_CLIENTS-1:0] bank_rsp_client;
  logic [NUM_PORTS-1:0][NUM_CLIENTS-1:0] bank_look_client;
  alloc_word_t [NUM_PORTS-1:0] bank_rsp_word;
  logic [NUM_PORTS-1:0][2:0] bank_in_flight;
  logic [NUM_PORTS-1:0] bank_event_valid;
  stat_kind_e [NUM_PORTS-1:0] bank_event_kind;
  logic [NUM_PORTS-1:0][LOCAL_W-1:0] bank_event_local;
  delta_t [NUM_PORTS-1:0] bank_event_delta;

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_bank
    sgn_ctx_bank #(
        .NUM_CLIENTS(NUM_CLIENTS)
    ) u_bank (
        .clk                (clk),
        .gated_clk          (gated_clk),
        .rst_n              (rst_n),
        .op_valid           (bank_valid[bank]),
        .op_client          (bank_grant[bank]),
        .op_code            (req_op[bank_choice[bank]]),
        .op_local           (req_local[bank_choice[bank]]),
        .op_wdata           (req_wdata[bank_choice[bank]]),
        .op_mask            (req_mask[bank_choice[bank]]),
        .op_tally           (req_tally[bank_choice[bank]]),
        .read_blocked       (read_blocked[bank]),
        .busy               (bank_busy[bank]),
        .in_flight          (bank_in_flight[bank]),
        .ram_read           (ram_read[bank]),
        .ram_write          (ram_write[bank]),
        .ram_addr           (ram_addr[bank]),
        .ram_wdata          (ram_wdata[bank]),
        .ram_rdata          (ram_rdata[bank]),
        .look_valid         (held.look_valid[bank]),
        .look_local         (held.look_local[bank]),
        .look_read          (held.look_read[bank]),
        .look_write         (held.look_write[bank]),
        .look_client        (bank_look_client[bank]),
        .held_hit           (held.hit[bank]),
        .held               (held.records[bank]),
        .held_sums          (held.sums[bank]),
        .fold_report_dropped(held.fold_report_dropped[bank]),
        .fold_usage_dropped (held.fold_usage_dropped[bank]),
        .rsp_client         (bank_rsp_client[bank]),
        .rsp_word           (bank_rsp_word[bank]),
        .event_valid        (bank_event_valid[bank]),
        .event_kind         (bank_event_kind[bank]),
        .event_local        (bank_event_local[bank]),
        .event_delta        (bank_event_delta[bank])
    );

    // The sweep owns the RAM until it ends, and no op is taken meanwhile.
    sgn_ram_sp #(
        .DEPTH(ALLOCS_PER_PORT),
        .WIDTH(ALLOC_WORD_W)
    ) u_word_ram (
        .clk   (gated_clk),
        .enable(sweeping || ram_read[bank] || ram_write[bank]),
        .write (sweeping || ram_write[bank]),
        .addr  (sweeping ? sweep_addr : ram_addr[bank]),
        .wdata (sweeping ? '0 : ram_wdata[bank]),
        .rdata (ram_rdata[bank])
    );
  end

  // WRITES ON THEIR WAY
  // The report buffer flushes an entry left behind by a job only once no commit or job write of
  // the port can still take it out. Such a write is offered at a client port, waits in a skid
  // entry or is in its bank's first stage, because the commit and the passes offer their last
  // write before they report done. The report is registered, so it follows an offer by a cycle,
  // which the hold of the port covers.
  localparam logic [NUM_CLIENTS-1:0] WRITING_CLIENTS = (NUM_CLIENTS'(1) << CLIENT_COMMIT) |
      (NUM_CLIENTS'(1) << CLIENT_MERGE) | (NUM_CLIENTS'(1) << CLIENT_ENGINE);

  function automatic logic op_may_write(input ctx_op_e op);
    return op inside {CTX_WRITE, CTX_ACTIVATE, CTX_MERGE, CTX_SUB_REQUEST, CTX_NODE_BYTES};
  endfunction

  logic [NUM_PORTS-1:0] writing;

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_writing
    logic [NUM_CLIENTS-1:0] offered;

    // A commit access kept out by the lock counts as well.
    assign offered[CLIENT_COMMIT] = candidate_valid[0] && (candidate[0].port == PORT_W'(bank)) &&
        op_may_write(
        candidate[0].op
    );
    for (genvar client = 1; client < NUM_CLIENTS; client++) begin : g_offer
      assign offered[client] = req_valid[client] && (req_port[client] == PORT_W'(bank)) &&
          op_may_write(
          req_op[client]
      );
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        writing[bank] <= 1'b0;
      end else begin
        writing[bank] <= (|(offered & WRITING_CLIENTS)) ||
            (held.look_write[bank] && (|(bank_look_client[bank] & WRITING_CLIENTS)));
      end
    end
  end

  assign held.writing = writing;

  // RESPONSES
  // A client has at most one op per accept cycle, so at most one bank answers it at a time.
  always_comb begin
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      rsp_valid[client] = 1'b0;
      rsp_word[client]  = '0;
      for (int unsigned bank = 0; bank < NUM_PORTS; bank++) begin
        rsp_valid[client] |= bank_rsp_client[bank][client];
        rsp_word[client] |= bank_rsp_word[bank] & {ALLOC_WORD_W{bank_rsp_client[bank][client]}};
      end
      rsp_valid[client] &= rst_n;
    end
  end

  // STATISTICS EVENTS
  // One FIFO per bank keeps the order of its flushes, activations and reads, and the banks take
  // turns on the statistics channel.
  typedef struct packed {
    stat_kind_e kind;
    logic [LOCAL_W-1:0] local_index;
    delta_t delta;
  } stat_event_t;

  localparam int unsigned STAT_EVENT_W = $bits(stat_event_t);

  logic [NUM_PORTS-1:0][STAT_EVENT_W-1:0] event_head;
  // The credit of the arbitration keeps each FIFO from overflowing, and the bound checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] event_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] event_pop;
  logic [PORT_W-1:0] event_pointer;
  logic [PORT_W-1:0] event_choice;
  logic event_found;
  stat_event_t chosen_event;

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_events
    logic [EVENT_COUNT_W-1:0] event_count;

    sgn_fifo #(
        .DEPTH(EVENT_DEPTH),
        .WIDTH(STAT_EVENT_W)
    ) u_event_fifo (
        .clk       (gated_clk),
        .rst_n     (rst_n),
        .push_valid(bank_event_valid[bank]),
        .push_ready(event_room[bank]),
        .push_data ({bank_event_kind[bank], bank_event_local[bank], bank_event_delta[bank]}),
        .pop_valid (event_waiting[bank]),
        .pop_ready (event_pop[bank]),
        .pop_data  (event_head[bank]),
        .count     (event_count)
    );

    assign event_full[bank] = (EVENT_COUNT_W + 1)'(event_count) + (EVENT_COUNT_W + 1)'(bank_in_flight[bank]) >=
        (EVENT_COUNT_W + 1)'(EVENT_DEPTH);
  end

  always_comb begin
    event_found  = 1'b0;
    event_choice = event_pointer;
    for (int offset = 0; offset < NUM_PORTS; offset++) begin
      int unsigned index;
      index = int'(event_pointer) + offset;
      if (index >= NUM_PORTS) index -= NUM_PORTS;
      if (!event_found && event_waiting[index]) begin
        event_found  = 1'b1;
        event_choice = PORT_W'(index);
      end
    end
  end

  assign chosen_event = stat_event_t'(event_head[event_choice]);

  for (genvar bank = 0; bank < NUM_PORTS; bank++) begin : g_event_pop
    assign event_pop[bank] = stat.ready && event_found && (event_choice == PORT_W'(bank));
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      event_pointer <= '0;
    end else if (event_found && stat.ready) begin
      event_pointer <= (int'(event_choice) == NUM_PORTS - 1) ? '0 : event_choice + PORT_W'(1);
    end
  end

  assign stat.valid = event_found;
  assign stat.kind = chosen_event.kind;
  assign stat.port = event_choice;
  assign stat.local_index = chosen_event.local_index;
  assign stat.delta = chosen_event.delta;

  // STATISTICS ANSWERS
  // Only the indirect client reads statistics. The answer is registered on its way through, so
  // no path runs from sgn_stat through this unit to sgn_regs.
  logic stat_answer_valid;
  stat_word_t stat_answer;

  always_ff @(posedge clk) begin
    if (!rst_n) stat_answer_valid <= 1'b0;
    else stat_answer_valid <= stat.rsp_valid;
  end

  always_ff @(posedge gated_clk) begin
    if (stat.rsp_valid) stat_answer <= stat.rsp_data;
  end

  assign indirect_port.stat_valid = stat_answer_valid;
  assign indirect_port.stat_word = stat_answer;
  assign commit_port.stat_valid = 1'b0;
  assign commit_port.stat_word = '0;
  assign engine_port.stat_valid = 1'b0;
  assign engine_port.stat_word = '0;
  assign ingest_port.stat_valid = 1'b0;
  assign ingest_port.stat_word = '0;

endmodule
