module sgn_formal_cal
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic                         walk_offer,
    input logic         [SLOT_W-1:0]    walk_extra,
    input logic                         insert_offer,
    input insert_kind_e                 insert_kind,
    input logic         [ PORT_W-1:0]   insert_port,
    input logic         [LOCAL_W-1:0]   insert_local,
    input logic         [ SLOT_W:0]     insert_si_max,
    input logic         [ SLOT_W:0]     insert_si_min,
    input logic         [ SLOT_W:0]     insert_offset,
    input logic         [RANGE_W-1:0]   insert_range,
    input logic         [        2:0]   insert_booking,
    input logic                         commit_offer,
    input commit_op_e                   commit_op,
    input logic         [ PORT_W-1:0]   commit_port,
    input logic         [LOCAL_W-1:0]   commit_local,
    input logic                         commit_fixed_like,
    input logic         [ SLOT_W:0]     commit_si_max,
    input logic         [ SLOT_W:0]     commit_offset,
    input logic         [RANGE_W-1:0]   commit_range,
    input logic         [        2:0]   commit_booking,
    input logic         [ PORT_W-1:0]   walk_port,
    input logic                         stat_ready
);

  // RESET
  // The block is reset in the first cycle only and starts from an unknown state.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // CHANNELS
  sgn_cfg_if cfg ();
  sgn_walk_if walk ();
  sgn_insert_if insert ();
  sgn_commit_if commit ();
  sgn_node_if node ();
  sgn_bytes_if node_bytes ();
  sgn_bitmap_if bits ();
  sgn_stat_if stat ();
  sgn_err_if err ();
  logic init_done;

  sgn_cal u_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .walk        (walk),
      .insert      (insert),
      .commit      (commit),
      .node        (node),
      .bytes       (node_bytes),
      .bits        (bits),
      .stat        (stat),
      .err         (err),
      .inserts_held('0),
      .init_done   (init_done)
  );

  // CONFIGURATION
  // Held registers without reset give every port an arbitrary constant budget. Budgets below 16
  // bytes and bookings below 8 still reach every outcome of a placement (fits, over budget,
  // window full), and the free inputs are narrowed to those ranges and to parameters of at most
  // one turn of the wheel, so that the solver works on narrow sums.
  logic [NUM_PORTS-1:0][3:0] budget;

  always_ff @(posedge clk) budget <= budget;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cfg
    always_comb begin
      cfg.port_cfg[port] = '0;
      cfg.port_cfg[port].gtd_budget = BYTES_W'(budget[port]);
    end
  end

  assign cfg.init_done = init_done;
  assign node.req_valid = 1'b0;
  assign node.req_port  = '0;
  assign node.req_local = '0;
  assign node.words_open = 1'b0;
  assign node_bytes.read_valid = 1'b0;
  assign node_bytes.read_port = '0;
  assign node_bytes.read_local = '0;
  assign node_bytes.read_release = 1'b0;
  assign node_bytes.merge_ready = 1'b1;
  assign node_bytes.committing = '0;
  assign cfg.sn_restart = '0;
  assign cfg.ranging_restart = '0;
  assign stat.ready = stat_ready;

  // FRAMES
  // Each port walks consecutive frames. Commits target the next frame to
  // be walked and inserts the last frame walked, as the sequencer orders them.
  localparam logic [FRAME_W-1:0] FIRST_FRAME = 16'hFFFC;

  logic [NUM_PORTS-1:0][FRAME_W-1:0] next_frame;
  logic walk_accept;
  logic commit_accept;
  logic insert_accept;
  logic commit_open;

  // The calendar takes a walk or commit in the cycle it starts it, a cycle ahead of its ready.
  assign walk_accept = u_cal.walk_start;
  assign commit_accept = u_cal.commit_start;
  assign insert_accept = insert.valid && insert.ready;

  // The first frame sits just below the wrap of the frame number, so every run crosses it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_frame <= {NUM_PORTS{FIRST_FRAME}};
    end else if (walk_accept) begin
      next_frame[walk.port] <= next_frame[walk.port] + FRAME_W'(walk.count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) commit_open <= 1'b0;
    else if (commit_accept) commit_open <= 1'b1;
    else if (commit.done) commit_open <= 1'b0;
  end

  // SOURCES
  // A request is held with its payload until it is taken.
  logic walk_hold;
  logic insert_hold;
  logic commit_hold;
  logic [PORT_W-1:0] held_walk_port;
  logic [FRAME_W-1:0] held_walk_frame;
  logic [CATCHUP_W-1:0] held_walk_count;
  logic [1:0] held_insert_kind;
  logic [PORT_W-1:0] held_insert_port;
  logic [LOCAL_W-1:0] held_insert_local;
  logic [FRAME_W-1:0] held_insert_frame;
  logic [SI_W-1:0] held_insert_si_max;
  logic [SI_W-1:0] held_insert_si_min;
  logic [SI_W-1:0] held_insert_offset;
  logic [RANGE_W-1:0] held_insert_range;
  logic [BYTES_W-1:0] held_insert_booking;
  logic [1:0] held_commit_op;
  logic [PORT_W-1:0] held_commit_port;
  logic [LOCAL_W-1:0] held_commit_local;
  logic [FRAME_W-1:0] held_commit_frame;
  logic held_commit_fixed_like;
  logic [SI_W-1:0] held_commit_si_max;
  logic [SI_W-1:0] held_commit_offset;
  logic [RANGE_W-1:0] held_commit_range;
  logic [BYTES_W-1:0] held_commit_booking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_hold   <= 1'b0;
      insert_hold <= 1'b0;
      commit_hold <= 1'b0;
    end else begin
      walk_hold   <= walk.valid && !walk.ready;
      insert_hold <= insert.valid && !insert.ready;
      commit_hold <= commit.valid && !commit.ready;
    end
  end

  always_ff @(posedge clk) begin
    held_walk_port         <= walk.port;
    held_walk_frame        <= walk.first_frame;
    held_walk_count        <= walk.count;
    held_insert_kind       <= insert.kind;
    held_insert_port       <= insert.port;
    held_insert_local      <= insert.local_index;
    held_insert_frame      <= insert.list_frame;
    held_insert_si_max     <= insert.si_max;
    held_insert_si_min     <= insert.si_min;
    held_insert_offset     <= insert.offset;
    held_insert_range      <= insert.range;
    held_insert_booking    <= insert.booking;
    held_commit_op         <= commit.op;
    held_commit_port       <= commit.port;
    held_commit_local      <= commit.local_index;
    held_commit_frame      <= commit.list_frame;
    held_commit_fixed_like <= commit.fixed_like;
    held_commit_si_max     <= commit.si_max;
    held_commit_offset     <= commit.offset;
    held_commit_range      <= commit.range;
    held_commit_booking    <= commit.booking;
  end

  assign walk.port = walk_hold ? held_walk_port : walk_port;
  assign walk.first_frame = walk_hold ? held_walk_frame : next_frame[walk_port];
  assign walk.count = walk_hold ? held_walk_count : CATCHUP_W'(walk_extra) + 1'b1;

  assign insert.kind = insert_kind_e'(insert_hold ? held_insert_kind : insert_kind);
  assign insert.port = insert_hold ? held_insert_port : insert_port;
  assign insert.local_index = insert_hold ? held_insert_local : insert_local;
  assign insert.service = SVC_FIXED;
  assign insert.list_frame = insert_hold ? held_insert_frame : next_frame[insert_port] - 1'b1;
  assign insert.si_max = insert_hold ? held_insert_si_max : SI_W'(insert_si_max);
  assign insert.si_min = insert_hold ? held_insert_si_min : SI_W'(insert_si_min);
  assign insert.offset = insert_hold ? held_insert_offset : SI_W'(insert_offset);
  assign insert.range = insert_hold ? held_insert_range : insert_range;
  assign insert.booking = insert_hold ? held_insert_booking : BYTES_W'(insert_booking);
  assign insert.fixed_service = '0;

  assign commit.op = commit_op_e'(commit_hold ? held_commit_op : commit_op);
  assign commit.port = commit_hold ? held_commit_port : commit_port;
  assign commit.local_index = commit_hold ? held_commit_local : commit_local;
  assign commit.service = SVC_FIXED;
  assign commit.list_frame = commit_hold ? held_commit_frame : next_frame[commit_port];
  assign commit.fixed_like = commit_hold ? held_commit_fixed_like : commit_fixed_like;
  assign commit.si_max = commit_hold ? held_commit_si_max : SI_W'(commit_si_max);
  assign commit.offset = commit_hold ? held_commit_offset : SI_W'(commit_offset);
  assign commit.range = commit_hold ? held_commit_range : commit_range;
  assign commit.booking = commit_hold ? held_commit_booking : BYTES_W'(commit_booking);
  assign commit.fixed_service = '0;

  // Inserts come from a job, which never runs beside a commit, and a walk waits for them. A job
  // of a port starts after its walk, so no insert of the port comes while its walk is offered or
  // running.
  logic walk_open;
  logic [PORT_W-1:0] walk_open_port;
  logic insert_blocked;

  always_ff @(posedge clk) begin
    if (!rst_n) walk_open <= 1'b0;
    else if (walk_accept) walk_open <= 1'b1;
    else if (walk.done) walk_open <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (walk_accept) walk_open_port <= walk.port;
  end

  assign insert_blocked = ((walk_hold || walk_offer) && (insert_port == walk.port))
      || (walk_open && (insert_port == walk_open_port));

  assign commit.valid = rst_n && (commit_hold || (commit_offer && !insert_hold));
  assign insert.valid = rst_n && (insert_hold
      || (insert_offer && !commit_open && !commit.valid && !insert_blocked));
  assign walk.valid = rst_n && (walk_hold || (walk_offer && !insert.valid));

  // LEGAL PARAMETERS
  always_comb begin
    assume (insert_kind != 2'd3);
    assume (commit_op != 2'd3);
    assume (insert_si_max >= 1 && insert_si_max <= WHEEL_SLOTS);
    assume (insert_si_min >= 1 && insert_si_min <= WHEEL_SLOTS);
    assume (insert_offset >= 1 && 32'(insert_offset) + 32'(insert_range) <= 32'(insert_si_max));
    assume (commit_si_max >= 1 && commit_si_max <= WHEEL_SLOTS);
    assume (commit_offset >= 1 && 32'(commit_offset) + 32'(commit_range) <= 32'(commit_si_max));
  end

`ifdef LISTS
  // LIST INVARIANTS
  // Whenever the calendar is quiet, the SImax lists are whole and agree with the checker's model:
  // next and previous links agree, every linked node is reached from its slot's head through
  // linked nodes of that slot, and every event is linked, due or idle in exactly the place the
  // model gives it. The engines are idle then, and the walked slots match the frames walked. The
  // mode and event codes are those of sgn_cal (MODE_IDLE) and of the checker's model (EVENT_LINKED,
  // EVENT_DUE), whose types are local to those modules.

  // The calendar holds no work: no operation open or queued, and no RAM write on its way.
  logic quiet;
  logic [NUM_PORTS-1:0] bank_idle;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bank_idle
    assign bank_idle[port] = !u_cal.g_bank[port].u_bank.node_enable
        && !u_cal.g_bank[port].u_bank.min_node_enable && u_cal.g_bank[port].u_bank.word_enable == '0;
  end

  assign quiet = init_done && u_cal.mode == 3'(1) && u_cal.queue_count == '0 && !u_cal.place_busy
      && !walk_open && !commit_open && !walk_hold && !commit_hold && !insert_hold && &bank_idle;

  node_t [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] nodes;
  slot_t [NUM_PORTS-1:0][WHEEL_SLOTS-1:0] slots;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] listed;  // reached from the head of its slot
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] linked;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] links_agree;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] model_agrees;
  logic [NUM_PORTS-1:0][WHEEL_SLOTS-1:0] ends_linked;
  logic [NUM_PORTS-1:0][WHEEL_SLOTS-1:0] path_good;
  logic [NUM_PORTS-1:0] frames_agree;
  logic engines_idle;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lists
    for (genvar index = 0; index < ALLOCS_PER_PORT; index++) begin : g_node
      assign nodes[port][index] = u_cal.g_bank[port].u_bank.u_node.mem[index];
    end
    assign slots[port][3:0] = u_cal.g_bank[port].u_bank.g_word[0].u_word.mem[0];
    assign slots[port][7:4] = u_cal.g_bank[port].u_bank.g_word[1].u_word.mem[0];

    always_comb begin
      frames_agree[port] = u_cal.wheel[port].count == next_frame[port] - FIRST_FRAME;

      for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
        linked[port][index] = node_state(nodes[port][index], u_cal.wheel[port]) == NODE_LINKED;
      end

      // Each list is followed from its head for at most as many hops as there are nodes, and must
      // reach its tail on the way, through linked nodes of its own slot, each met once.
      listed[port] = '0;
      for (int unsigned slot = 0; slot < WHEEL_SLOTS; slot++) begin
        logic [LOCAL_W-1:0] at;
        logic going;
        at = slots[port][slot].max_head;
        going = slots[port][slot].max_valid;
        path_good[port][slot] = 1'b1;
        for (int unsigned hop = 0; hop < ALLOCS_PER_PORT; hop++) begin
          if (going) begin
            if (listed[port][at] || !linked[port][at] || 32'(nodes[port][at].slot) != slot) begin
              path_good[port][slot] = 1'b0;
            end
            listed[port][at] = 1'b1;
            going = at != slots[port][slot].max_tail;
            at = nodes[port][at].next;
          end
        end
        if (going) path_good[port][slot] = 1'b0;
        ends_linked[port][slot] = !slots[port][slot].max_valid
            || linked[port][slots[port][slot].max_head] && linked[port][slots[port][slot].max_tail]
            && 32'(nodes[port][slots[port][slot].max_head].slot) == slot
            && 32'(nodes[port][slots[port][slot].max_tail].slot) == slot;
      end

      for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
        slot_t home;
        home = slots[port][nodes[port][index].slot];
        links_agree[port][index] = !linked[port][index]
            || (LOCAL_W'(index) == home.max_tail
            || nodes[port][nodes[port][index].next].prev == LOCAL_W'(index)
            && linked[port][nodes[port][index].next]
            && nodes[port][nodes[port][index].next].slot == nodes[port][index].slot)
            && (LOCAL_W'(index) == home.max_head
            || nodes[port][nodes[port][index].prev].next == LOCAL_W'(index));
        unique case (u_cal.u_formal_cal_chk.event_state[port][index])
          2'd1: model_agrees[port][index] = linked[port][index];
          2'd2: model_agrees[port][index] = nodes[port][index].state != NODE_IDLE
              && !linked[port][index];
          default: model_agrees[port][index] = nodes[port][index].state == NODE_IDLE;
        endcase
      end
    end
  end

  // Walk, commit and old-tail sequencers idle, no bitmap operation registered, and no insert
  // counted as pending
  assign engines_idle = u_cal.u_walk.state == '0 && !u_cal.u_walk.finishing && !u_cal.u_walk.done
      && !u_cal.u_walk.max_active && !u_cal.u_walk.max_wait && !u_cal.u_walk.min_active
      && !u_cal.u_walk.min_wait && !u_cal.u_walk.relinking && u_cal.u_commit.state == '0
      && u_cal.u_place.fix_state == '0 && !bits.valid
      && u_cal.u_queue.port_count == '0;

  always_comb begin
    if (rst_n && quiet) begin
      cal_engines_idle : assert (engines_idle);
      cal_frames_agree : assert (&frames_agree);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    always_comb begin
      if (rst_n && quiet) begin
        cal_links_agree : assert (&links_agree[port]);
        cal_linked_listed : assert ((linked[port] & ~listed[port]) == '0);
        cal_ends_linked : assert (&ends_linked[port]);
        cal_paths_whole : assert (&path_good[port]);
        cal_one_place : assert (&model_agrees[port]);
      end
    end
  end
`endif

  // PROPERTIES
`ifndef REACH
  always_comb begin
    if (rst_n) begin
      cal_due_once : assert (!u_cal.u_formal_cal_chk.due_mark || u_cal.u_formal_cal_chk.mark_linked);
      cal_due_in_time : assert (!u_cal.u_formal_cal_chk.walk_done || !u_cal.u_formal_cal_chk.late_found);
    end
  end
`else
  // REACH
  // The reach task expects this to fail, which shows that within the proof depth an activated
  // event is placed and then found by a walk.
  always_comb begin
    if (rst_n) begin
      cal_event_walked : assert (!u_cal.u_formal_cal_chk.due_mark);
    end
  end
`endif

endmodule
