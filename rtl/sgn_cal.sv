// Calendar wheels of every port: SImax and SImin event lists, booking and the insert queue.
module sgn_cal
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_cfg_if.user       cfg,
    sgn_walk_if.sink      walk,
    sgn_insert_if.sink    insert,
    sgn_commit_if.sink    commit,
    sgn_node_if.server    node,
    sgn_bytes_if.calendar bytes,
    sgn_bitmap_if.source  bits,
    sgn_stat_if.source    stat,
    sgn_err_if.source     err,

    input  logic [NUM_PORTS-1:0] inserts_held,  // inserts of the port still in the join
    output logic                 init_done
);

  localparam int unsigned MISS_COUNT_W = $clog2(MISS_DEPTH + 1);

  typedef enum logic [2:0] {
    MODE_INIT,
    MODE_IDLE,
    MODE_WALK,
    MODE_COMMIT,
    MODE_DRAIN,
    MODE_READ
  } mode_e;

  mode_e mode;
  logic [SLOT_W-1:0] sweep_index;
  logic sweep;

  logic walk_eligible;
  logic commit_eligible;
  logic read_eligible;
  logic walk_start;
  logic commit_start;
  logic walk_taken;
  logic commit_taken;
  logic read_start;
  logic read_waiting;
  logic preempt;
  logic preempt_q;
  logic drain;
  logic drain_stop;

  logic clock_enable;
  logic engine_clk;

  // QUEUE
  insert_entry_t push_entry;
  logic queue_open_next;
  logic queue_head_valid;
  insert_entry_t queue_head;
  logic queue_pop;
  logic [NUM_PORTS-1:0] queued;
  logic [NUM_PORTS-1:0] pending;
  logic [NUM_PORTS-1:0] overflow;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  // ENGINES
  ram_req_t walk_req;
  ram_req_t commit_req;
  ram_req_t place_req;
  ram_req_t req;
  ram_rsp_t rsp;
  ram_rsp_t bank_rsp[NUM_PORTS];

  logic walk_done;
  logic walk_bits_valid;
  logic [LOCAL_W-1:0] walk_bits_local;
  map_mask_t walk_bits_maps;
  logic [PORT_W-1:0] walk_port;

  logic commit_done;
  logic commit_place_valid;
  place_op_t commit_place_op;
  logic commit_bits_valid;
  logic commit_bits_set;
  map_mask_t commit_bits_maps;
  logic commit_miss_valid;
  logic [PORT_W-1:0] commit_port;
  logic [LOCAL_W-1:0] commit_local;

  logic place_valid;
  logic place_ready;
  logic place_busy;
  logic place_retire;
  logic [PORT_W-1:0] place_retire_port;
  logic place_miss;
  logic [PORT_W-1:0] place_miss_port;
  logic [LOCAL_W-1:0] place_miss_local;
  logic [NUM_PORTS-1:0] place_over_budget;
  logic due_fill;
  logic [LOCAL_W-1:0] due_fill_local;
  logic due_take;
  logic due_present;
  logic due_steady;  // the table and its key change only by the placement's take
  node_t due_node;
  logic [PORT_W-1:0] read_port;
  logic [LOCAL_W-1:0] read_local;

  logic [NUM_PORTS-1:0][BYTES_W-1:0] budget;
  wheel_t [NUM_PORTS-1:0] wheel;
  logic walk_slot_done;
  logic [SLOT_W-1:0] walk_slot;

  // MISSES
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [LOCAL_W-1:0] local_index;
  } miss_t;

  miss_t miss_push_entry;
  miss_t miss_head;
  logic [MISS_COUNT_W-1:0] miss_count;
  logic miss_push;
  logic miss_pop;
  logic miss_room;

  // MODE
  // An insert is pending from the cycle the join takes it until its placement retires, so a
  // commit or walk of its port never starts while one is on its way.
  assign pending = queued | inserts_held;
  assign walk_eligible = walk.valid && !pending[walk.port];
  assign commit_eligible = commit.valid && !pending[commit.port];
  assign commit_start = rst_n && (mode == MODE_IDLE) && commit_eligible;
  assign walk_start = rst_n && (mode == MODE_IDLE) && walk_eligible && !commit_eligible;
  assign read_start = rst_n && (mode == MODE_IDLE) && read_eligible && !commit_eligible
      && !walk_eligible;
  // The drain stops for a waiting walk, commit or statistics read a cycle after the request
  // arrives, which keeps the channel inputs off the RAM enables. The placement pops by the drain of
  // the cycle before, so the drain mode ends only in a cycle without a pop.
  assign preempt = commit_eligible || walk_eligible || read_eligible;
  assign drain_stop = preempt_q || (queue_count == '0);
  assign drain = (mode == MODE_DRAIN) && !preempt_q;

  // A walk or commit starts in the cycle it is taken, and its ready follows a cycle later from a
  // flop, which keeps the request off its own ready. The source holds the request until then, and
  // the mode has left MODE_IDLE, so the request is not taken twice. The sequencer adds the inserts
  // held in the join itself, for the same reason.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_taken   <= 1'b0;
      commit_taken <= 1'b0;
    end else begin
      walk_taken   <= walk_start;
      commit_taken <= commit_start;
    end
  end

  assign walk.ready = rst_n && walk_taken;
  assign commit.ready = rst_n && commit_taken;
  assign walk.done = walk_done;
  assign commit.done = commit_done;
  assign walk.inserts_pending = queued;
  assign sweep = mode == MODE_INIT;
  assign init_done = rst_n && (mode != MODE_INIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode        <= MODE_INIT;
      sweep_index <= '0;
      preempt_q   <= 1'b0;
    end else begin
      preempt_q <= preempt;
      case (mode)
        MODE_INIT: begin
          sweep_index <= sweep_index + 1'b1;
          if (sweep_index == SLOT_W'(WHEEL_SLOTS - 1)) mode <= MODE_IDLE;
        end
        MODE_IDLE: begin
          if (commit_start) mode <= MODE_COMMIT;
          else if (walk_start) mode <= MODE_WALK;
          else if (read_start) mode <= MODE_READ;
          else if (queue_count != '0) mode <= MODE_DRAIN;
        end
        MODE_WALK: if (walk_done) mode <= MODE_IDLE;
        MODE_COMMIT: if (commit_done) mode <= MODE_IDLE;
        MODE_READ: if (bytes.read_release) mode <= MODE_IDLE;
        default: if (drain_stop && !place_busy && !queue_pop) mode <= MODE_IDLE;
      endcase
    end
  end

  // CLOCK GATE
  // The engines see a clock while they hold work and in the cycle one of them is started.
  assign clock_enable = !rst_n || (mode == MODE_WALK) || (mode == MODE_COMMIT)
      || (mode == MODE_DRAIN) || (mode == MODE_READ) || place_busy;

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (clock_enable || commit_start || walk_start || read_start),
      .gated_clk(engine_clk)
  );

  // INSERT QUEUE
  always_comb begin
    push_entry.kind          = insert.kind;
    push_entry.port          = insert.port;
    push_entry.local_index   = insert.local_index;
    push_entry.service       = insert.service;
    push_entry.list_frame    = insert.list_frame;
    push_entry.si_max        = insert.si_max;
    push_entry.si_min        = insert.si_min;
    push_entry.offset        = insert.offset;
    push_entry.range         = insert.range;
    push_entry.booking       = insert.booking;
    push_entry.fixed_service = insert.fixed_service;
  end

  // The queue opens with the mode that follows the sweep.
  assign queue_open_next = (mode != MODE_INIT) || (sweep_index == SLOT_W'(WHEEL_SLOTS - 1));

  sgn_cal_queue u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .open_next  (queue_open_next),
      .push_valid (insert.valid),
      .push_ready (insert.ready),
      .push_entry (push_entry),
      .head_valid (queue_head_valid),
      .head_entry (queue_head),
      .pop        (queue_pop),
      .retire     (place_retire),
      .retire_port(place_retire_port),
      .pending    (queued),
      .overflow   (overflow),
      .count      (queue_count)
  );

  // PLACEMENT
  assign place_valid = (mode == MODE_COMMIT) && commit_place_valid;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_budget
    assign budget[port] = cfg.port_cfg[port].gtd_budget;
  end

  sgn_cal_place u_place (
      .clk        (engine_clk),
      .rst_n      (rst_n),
      .budget     (budget),
      .wheel      (wheel),
      .drain      (drain),
      .head_valid (queue_head_valid),
      .head       (queue_head),
      .pop        (queue_pop),
      .miss_count (miss_count),
      .op_valid   (place_valid),
      .op_ready   (place_ready),
      .op         (commit_place_op),
      .req        (place_req),
      .rsp        (rsp),
      .due_take   (due_take),
      .due_steady (due_steady),
      .due_present(due_present),
      .due_node   (due_node),
      .retire     (place_retire),
      .retire_port(place_retire_port),
      .miss       (place_miss),
      .miss_port  (place_miss_port),
      .miss_local (place_miss_local),
      .over_budget(place_over_budget),
      .busy       (place_busy)
  );

  // WALKER
  sgn_cal_walk u_walk (
      .clk        (engine_clk),
      .rst_n      (rst_n),
      .start      (walk_start),
      .start_port (walk.port),
      .start_frame(walk.first_frame),
      .start_count(walk.count),
      .done       (walk_done),
      .req        (walk_req),
      .rsp        (rsp),
      .wheel      (wheel[walk_port]),
      .slot_done  (walk_slot_done),
      .visit_slot (walk_slot),
      .bits_valid (walk_bits_valid),
      .bits_local (walk_bits_local),
      .bits_maps  (walk_bits_maps),
      .due        (due_fill),
      .due_local  (due_fill_local),
      .port       (walk_port)
  );

  // WALKED NODES
  // A port's entries are dropped when its walk is taken, because every insert of its last job has
  // been linked by then. Those of a skipped job read their nodes again. A commit forgets the entry
  // of its Alloc-ID, so its re-insert and the fixed pass read what the commit wrote. Both act in
  // the cycle of ready, a cycle after the start, from the request that the source still holds.
  // The walk fills and the commit writes its node later than that.
  sgn_cal_due u_due (
      .clk                     (clk),
      .engine_clk              (engine_clk),
      .rst_n                   (rst_n),
      .fill                    (due_fill),
      .fill_port               (walk_port),
      .fill_local              (due_fill_local),
      .fill_node               (rsp.node),
      .drop_port               (walk_taken),
      .drop_port_index         (walk.port),
      .forget                  (commit_taken),
      .forget_port             (commit.port),
      .forget_local            (commit.local_index),
      .take                    (due_take),
      .take_port               (queue_head.port),
      .take_local              (queue_head.local_index),
      .read                    (mode == MODE_READ),
      .read_port               (read_port),
      .read_local              (read_local),
      .present                 (due_present),
      .hit_node                (due_node),
      .lookup_req_valid        (node.req_valid),
      .lookup_req_port         (node.req_port),
      .lookup_req_local        (node.req_local),
      .lookup_rsp_valid        (node.rsp_valid),
      .lookup_rsp_hit          (node.rsp_hit),
      .lookup_rsp_fixed_service(node.rsp_fixed_service),
      .lookup_rsp_service      (node.rsp_service),
      .lookup_rsp_si_max       (node.rsp_si_max),
      .lookup_rsp_offset       (node.rsp_offset),
      .lookup_rsp_range        (node.rsp_range)
  );

  // WALKED-NODE LOOKUP
  // The placement takes the entry of the insert it loads, with the pop, and a statistics read only
  // looks. The table answers a cycle after the key, so the head enters the placement only when the
  // key stood still and the table did not change in the cycle before, which the placement keeps
  // track of. That is every second cycle at most, the rate at which the placement issues. A commit
  // never takes an entry.
  assign due_steady = (mode != MODE_READ) && !due_fill && !walk_taken && !commit_taken;

  // STATISTICS READS
  // A read of node bytes waits until its port has no insert pending, no fixed-pass write on its
  // way and no commit running, and meanwhile the fixed pass moves no node bytes into a word. The
  // calendar then stays in this mode until the bank has taken the read, so nothing of the port
  // changes between the two halves of the answer.
  typedef enum logic [2:0] {
    READ_KEY,
    READ_LOOK,
    READ_WAIT,
    READ_TAKE,
    READ_HELD
  } read_phase_e;

  read_phase_e read_phase;
  ram_req_t read_req;
  logic read_answer;
  logic [NODE_BYTES_W-1:0] read_bytes;

  assign read_eligible = bytes.read_valid && read_waiting && !pending[bytes.read_port]
      && !node.words_open && !bytes.committing[bytes.read_port];

  // Decoded from flops alone, because it goes on to the fixed pass.
  assign node.hold_moves = read_waiting || (mode == MODE_READ);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_waiting <= 1'b0;
      read_phase   <= READ_KEY;
      read_answer  <= 1'b0;
    end else begin
      read_waiting <= bytes.read_valid && !read_start;
      read_answer  <= 1'b0;
      if (read_start) begin
        read_phase <= READ_KEY;
      end else if (mode == MODE_READ) begin
        case (read_phase)
          READ_KEY:  read_phase <= READ_LOOK;
          READ_LOOK: begin
            read_phase  <= due_present ? READ_HELD : READ_WAIT;
            read_answer <= due_present;
          end
          READ_WAIT: read_phase <= READ_TAKE;
          READ_TAKE: begin
            read_phase  <= READ_HELD;
            read_answer <= 1'b1;
          end
          default:   ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_port  <= bytes.read_port;
      read_local <= bytes.read_local;
    end
    if (read_phase == READ_LOOK) read_bytes <= due_node.fixed_service.granted;
    else if (read_phase == READ_TAKE) read_bytes <= rsp.node.fixed_service.granted;
  end

  always_comb begin
    read_req = '0;
    read_req.node.enable = (mode == MODE_READ) && (read_phase == READ_LOOK) && !due_present;
    read_req.node.port = read_port;
    read_req.node.addr = read_local;
  end

  assign bytes.lock = mode == MODE_READ;
  assign bytes.read_answer = read_answer;
  assign bytes.read_bytes = read_bytes;

  // COMMITS
  sgn_cal_commit u_commit (
      .clk                (engine_clk),
      .rst_n              (rst_n),
      .start              (commit_start),
      .start_op           (commit.op),
      .start_port         (commit.port),
      .start_local        (commit.local_index),
      .start_service      (commit.service),
      .start_frame        (commit.list_frame),
      .start_fixed_like   (commit.fixed_like),
      .start_si_max       (commit.si_max),
      .start_offset       (commit.offset),
      .start_range        (commit.range),
      .start_booking      (commit.booking),
      .start_fixed_service(commit.fixed_service),
      .done               (commit_done),
      .merge_valid        (bytes.merge_valid),
      .merge_ready        (bytes.merge_ready),
      .merge_bytes        (bytes.merge_bytes),
      .req                (commit_req),
      .rsp                (rsp),
      .wheel              (wheel),
      .place_valid        (commit_place_valid),
      .place_ready        (place_ready),
      .place_op           (commit_place_op),
      .place_busy         (place_busy),
      .bits_valid         (commit_bits_valid),
      .bits_set           (commit_bits_set),
      .bits_maps          (commit_bits_maps),
      .miss_valid         (commit_miss_valid),
      .miss_ready         (miss_room),
      .port               (commit_port),
      .local_index        (commit_local)
  );

  // WALK POSITIONS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wheel <= '0;
    end else if (walk_slot_done) begin
      wheel[walk_port] <= visit(wheel[walk_port], walk_slot);
    end
  end

  assign bytes.merge_port  = commit_port;
  assign bytes.merge_local = commit_local;

  // RAM BANKS
  always_comb begin
    if (mode == MODE_WALK) req = walk_req;
    else if ((mode == MODE_COMMIT) && !place_busy) req = commit_req;
    else if (mode == MODE_READ) req = read_req;
    else req = place_req;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bank
    sgn_cal_bank #(
        .PORT(port)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .sweep      (sweep),
        .sweep_index(sweep_index),
        .req        (req),
        .rsp        (bank_rsp[port])
    );
  end

  // READ DATA
  // Read data comes back two cycles after the request, from the bank that each RAM kind read.
  logic [PORT_W-1:0] node_port;
  logic [PORT_W-1:0] min_node_port;
  logic [WORD_BANKS-1:0][PORT_W-1:0] word_port;
  logic [PORT_W-1:0] node_port_q;
  logic [PORT_W-1:0] min_node_port_q;
  logic [WORD_BANKS-1:0][PORT_W-1:0] word_port_q;

  always_ff @(posedge clk) begin
    node_port_q <= req.node.port;
    min_node_port_q <= req.min_node.port;
    node_port <= node_port_q;
    min_node_port <= min_node_port_q;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      word_port_q[bank] <= req.word[bank].port;
      word_port[bank]   <= word_port_q[bank];
    end
  end

  always_comb begin
    rsp.node = bank_rsp[node_port].node;
    rsp.min_node = bank_rsp[min_node_port].min_node;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      rsp.word[bank] = bank_rsp[word_port[bank]].word[bank];
    end
  end

  // BITMAPS
  // Registered, so the bitmap flops of the next unit see no RAM read path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits.valid <= 1'b0;
    end else begin
      bits.valid <= ((mode == MODE_WALK) && walk_bits_valid)
          || ((mode == MODE_COMMIT) && commit_bits_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (mode == MODE_COMMIT) begin
      bits.set <= commit_bits_set;
      bits.port <= commit_port;
      bits.local_index <= commit_local;
      bits.maps <= commit_bits_maps;
    end else begin
      bits.set <= 1'b1;
      bits.port <= walk_port;
      bits.local_index <= walk_bits_local;
      bits.maps <= walk_bits_maps;
    end
  end

  // MISS EVENTS
  assign miss_push = place_miss || (commit_miss_valid && miss_room);
  assign miss_push_entry.port = place_miss ? place_miss_port : commit_port;
  assign miss_push_entry.local_index = place_miss ? place_miss_local : commit_local;
  assign miss_pop = stat.valid && stat.ready;

  sgn_fifo #(
      .DEPTH(MISS_DEPTH),
      .WIDTH($bits(miss_t))
  ) u_misses (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(miss_push),
      .push_ready(miss_room),
      .push_data (miss_push_entry),
      .pop_valid (stat.valid),
      .pop_ready (stat.ready),
      .pop_data  (miss_head),
      .count     (miss_count)
  );

  assign stat.kind = STAT_MISS;
  assign stat.port = miss_head.port;
  assign stat.local_index = miss_head.local_index;
  assign stat.delta = '0;

  // ERRORS
  // The miss is flagged a cycle after the statistics unit takes it, so that its ready does not
  // run on into the error counters.
  logic [NUM_PORTS-1:0] miss_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_taken <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        miss_taken[port] <= miss_pop && (stat.port == PORT_W'(port));
      end
    end
  end

  always_comb begin
    err.pulse = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      err.pulse[port][ERR_MISS]   = miss_taken[port];
      err.pulse[port][ERR_QUEUE]  = overflow[port];
      err.pulse[port][ERR_BUDGET] = place_over_budget[port];
    end
  end

endmodule
