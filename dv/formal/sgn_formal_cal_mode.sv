// Calendar mode and request choice proved alone, with every engine, RAM bank and table cut out.
module sgn_formal_cal_mode
  import sgn_pkg::*;
  import sgn_cal_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic                         walk_offer,
    input logic         [ PORT_W-1:0]   walk_port,
    input logic         [FRAME_W-1:0]   walk_frame,
    input logic         [CATCHUP_W-1:0] walk_count,
    input logic                         insert_offer,
    input insert_entry_t                insert_entry,
    input logic                         commit_offer,
    input commit_op_e                   commit_op,
    input logic         [ PORT_W-1:0]   commit_port,
    input logic         [LOCAL_W-1:0]   commit_local,
    input logic                         read_offer,
    input logic         [ PORT_W-1:0]   read_port,
    input logic         [LOCAL_W-1:0]   read_local,
    input logic                         read_release,
    input logic                         merge_ready,
    input logic         [NUM_PORTS-1:0] committing,
    input logic                         words_open,
    input logic         [NUM_PORTS-1:0] inserts_held,
    input logic                         stat_ready
);

  // RESET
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
      .inserts_held(inserts_held),
      .init_done   (init_done)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cfg
    assign cfg.port_cfg[port] = '0;
  end

  assign cfg.sn_restart = '0;
  assign cfg.ranging_restart = '0;

  assign cfg.init_done = init_done;
  assign node.req_valid = 1'b0;
  assign node.req_port = '0;
  assign node.req_local = '0;
  assign node.words_open = words_open;
  assign node_bytes.read_release = read_release;
  assign node_bytes.merge_ready = merge_ready;
  assign node_bytes.committing = committing;
  assign stat.ready = stat_ready;

  // SOURCES
  // Walks, commits, inserts and statistics reads are held with their payload until taken.
  logic walk_hold;
  logic commit_hold;
  logic insert_hold;
  logic read_hold;
  logic [PORT_W-1:0] held_walk_port;
  logic [FRAME_W-1:0] held_walk_frame;
  logic [CATCHUP_W-1:0] held_walk_count;
  logic [1:0] held_commit_op;
  logic [PORT_W-1:0] held_commit_port;
  logic [LOCAL_W-1:0] held_commit_local;
  insert_entry_t held_insert;
  logic [PORT_W-1:0] held_read_port;
  logic [LOCAL_W-1:0] held_read_local;
  insert_entry_t insert_entry_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_hold   <= 1'b0;
      commit_hold <= 1'b0;
      insert_hold <= 1'b0;
      read_hold   <= 1'b0;
    end else begin
      walk_hold   <= walk.valid && !walk.ready;
      commit_hold <= commit.valid && !commit.ready;
      insert_hold <= insert.valid && !insert.ready;
      read_hold   <= node_bytes.read_valid && !node_bytes.read_answer;
    end
    held_walk_port <= walk.port;
    held_walk_frame <= walk.first_frame;
    held_walk_count <= walk.count;
    held_commit_op <= commit.op;
    held_commit_port <= commit.port;
    held_commit_local <= commit.local_index;
    held_insert <= insert_entry_now;
    held_read_port <= node_bytes.read_port;
    held_read_local <= node_bytes.read_local;
  end

  assign insert_entry_now = insert_hold ? held_insert : insert_entry;

  assign walk.valid = rst_n && (walk_hold || walk_offer);
  assign walk.port = walk_hold ? held_walk_port : walk_port;
  assign walk.first_frame = walk_hold ? held_walk_frame : walk_frame;
  assign walk.count = walk_hold ? held_walk_count : walk_count;

  assign commit.valid = rst_n && (commit_hold || commit_offer);
  assign commit.op = commit_op_e'(commit_hold ? held_commit_op : commit_op);
  assign commit.port = commit_hold ? held_commit_port : commit_port;
  assign commit.local_index = commit_hold ? held_commit_local : commit_local;
  assign commit.service = SVC_FIXED;
  assign commit.list_frame = '0;
  assign commit.fixed_like = 1'b0;
  assign commit.si_max = '0;
  assign commit.offset = '0;
  assign commit.range = '0;
  assign commit.booking = '0;
  assign commit.fixed_service = '0;

  assign insert.valid = rst_n && (insert_hold || insert_offer);
  assign insert.kind = insert_entry_now.kind;
  assign insert.port = insert_entry_now.port;
  assign insert.local_index = insert_entry_now.local_index;
  assign insert.service = insert_entry_now.service;
  assign insert.list_frame = insert_entry_now.list_frame;
  assign insert.si_max = insert_entry_now.si_max;
  assign insert.si_min = insert_entry_now.si_min;
  assign insert.offset = insert_entry_now.offset;
  assign insert.range = insert_entry_now.range;
  assign insert.booking = insert_entry_now.booking;
  assign insert.fixed_service = insert_entry_now.fixed_service;

  assign node_bytes.read_valid = rst_n && (read_hold || read_offer);
  assign node_bytes.read_port = read_hold ? held_read_port : read_port;
  assign node_bytes.read_local = read_hold ? held_read_local : read_local;

  // ENGINES
  // The walk, commit sequencer, placement, insert queue, walked-node table and RAM banks are cut
  // out by the script, so their outputs are free. Each is held to what its own proof shows.
  logic walk_running;  // from the start of a walk to its done
  logic commit_running;
  logic place_busy_q;
  wheel_t [NUM_PORTS-1:0] wheel_q;
  logic load_q;
  logic drain_q;
  logic head_valid_q;
  logic commit_place_q;
  logic commit_offer_q;
  place_op_t commit_op_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_running   <= 1'b0;
      commit_running <= 1'b0;
      place_busy_q   <= 1'b0;
      load_q         <= 1'b0;
      drain_q        <= 1'b0;
      head_valid_q   <= 1'b0;
      commit_place_q <= 1'b0;
      commit_offer_q <= 1'b0;
    end else begin
      if (u_cal.walk_start) walk_running <= 1'b1;
      else if (u_cal.walk_done) walk_running <= 1'b0;
      if (u_cal.commit_start) commit_running <= 1'b1;
      else if (u_cal.commit_done) commit_running <= 1'b0;
      place_busy_q   <= u_cal.place_busy;
      load_q         <= u_cal.queue_pop || u_cal.place_valid && u_cal.place_ready;
      drain_q        <= u_cal.drain;
      head_valid_q   <= u_cal.queue_head_valid;
      commit_place_q <= u_cal.place_valid && !u_cal.place_ready;
      commit_offer_q <= u_cal.commit_place_valid && !u_cal.place_ready;
    end
    commit_op_q <= u_cal.commit_place_op;
    wheel_q <= u_cal.wheel;
  end

  function automatic logic quiet_req(input ram_req_t request);
    logic any;
    any = request.node.enable || request.min_node.enable;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) any = any || request.word[bank].enable;
    return !any;
  endfunction

  always_comb begin
    if (rst_n) begin
      // Walk, as cal_walk shows (walk_quiet): outside a walk it is idle and raises nothing.
      if (!walk_running) begin
        assume (!u_cal.walk_done && !u_cal.walk_slot_done && !u_cal.walk_bits_valid
            && !u_cal.due_fill && quiet_req(u_cal.walk_req));
      end
      // Insert queue, as cal_queue shows (queue_head_counted): a head is counted.
      if (u_cal.queue_head_valid) assume (u_cal.queue_count != '0);
      // Placement, as cal_place shows (place_busy_after_load, place_quiet, place_pop_drains): it
      // is busy only after it took work, idle it sends no request and retires and misses nothing,
      // and it pops only when the calendar drained and the head stood in the cycle before.
      if (u_cal.place_busy && !place_busy_q) assume (load_q);
      if (!u_cal.place_busy) begin
        assume (quiet_req(u_cal.place_req) && !u_cal.place_retire && !u_cal.place_miss);
      end
      if (u_cal.queue_pop) assume (drain_q && head_valid_q && u_cal.queue_head_valid);
      // Commit sequencer, as cal_commit shows (commit_quiet, commit_op_held, commit_done_idle):
      // outside a commit it is idle, it holds a placement operation until taken, and it ends only
      // once the placement is idle.
      if (!commit_running) begin
        assume (!u_cal.commit_done && !u_cal.commit_place_valid && !u_cal.commit_bits_valid
            && !u_cal.commit_miss_valid && !node_bytes.merge_valid && quiet_req(u_cal.commit_req));
      end
      if (commit_offer_q) assume (u_cal.commit_place_valid && u_cal.commit_place_op == commit_op_q);
      if (u_cal.commit_done) assume (!u_cal.place_busy && !u_cal.commit_place_valid);
    end
  end

  // MODELS OF THE PARTS' ASSUMPTIONS
  // The sweep as the bank proof takes it, and the opening of the queue as its proof takes it.
  logic sweep_model;
  logic [SLOT_W-1:0] sweep_index_model;
  logic opened;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_model <= 1'b1;
      sweep_index_model <= '0;
      opened <= 1'b0;
    end else begin
      if (sweep_model) begin
        sweep_index_model <= sweep_index_model + 1'b1;
        if (sweep_index_model == SLOT_W'(WHEEL_SLOTS - 1)) sweep_model <= 1'b0;
      end
      if (u_cal.queue_open_next) opened <= 1'b1;
    end
  end

  // Read data of each RAM kind as the bank of the port two requests back answered it
  logic [1:0][PORT_W-1:0] node_port_q;
  logic [1:0][PORT_W-1:0] min_node_port_q;
  logic [1:0][WORD_BANKS-1:0][PORT_W-1:0] word_port_q;
  logic [1:0] started;
  logic routed;

  always_ff @(posedge clk) begin
    node_port_q <= {node_port_q[0], u_cal.req.node.port};
    min_node_port_q <= {min_node_port_q[0], u_cal.req.min_node.port};
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      word_port_q[0][bank] <= u_cal.req.word[bank].port;
      word_port_q[1][bank] <= word_port_q[0][bank];
    end
    if (!rst_n) started <= '0;
    else started <= {started[0], 1'b1};
  end

  always_comb begin
    routed = u_cal.rsp.node == u_cal.bank_rsp[node_port_q[1]].node
        && u_cal.rsp.min_node == u_cal.bank_rsp[min_node_port_q[1]].min_node;
    for (int unsigned bank = 0; bank < WORD_BANKS; bank++) begin
      routed = routed && u_cal.rsp.word[bank] == u_cal.bank_rsp[word_port_q[1][bank]].word[bank];
    end
  end

`ifndef REACH
  // INVARIANTS
  always_comb begin
    if (rst_n) begin
      mode_walk_running : assert ((u_cal.mode == 3'(2)) == walk_running);
      mode_commit_running : assert ((u_cal.mode == 3'(3)) == commit_running);
      mode_place_where : assert (!u_cal.place_busy || u_cal.mode == 3'(3) || u_cal.mode == 3'(4));
      mode_known : assert (u_cal.mode <= 3'(5) && (u_cal.mode == 3'(0)) == sweep_model);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // Sweep once, for WHEEL_SLOTS cycles from reset (the assumption of cal_bank)
      mode_sweep_once : assert (u_cal.sweep == sweep_model
          && (!sweep_model || u_cal.sweep_index == sweep_index_model));
      // The queue opens once and stays open (cal_queue)
      mode_queue_open : assert (!opened || u_cal.queue_open_next);
      // A walk starts only after the done of the last, never in its cycle (cal_walk)
      mode_walk_after_done : assert (!u_cal.walk_start || !walk_running && !u_cal.walk_done);
      // No walk moves while the placement holds work or a commit runs, and a commit starts only
      // after the done of the last, with the placement idle (cal_place, cal_commit)
      if (started[0] && (u_cal.place_busy || commit_running)) begin
        mode_walk_still : assert (u_cal.wheel == wheel_q);
      end
      mode_commit_after_done : assert (!u_cal.commit_start || !commit_running && !u_cal.commit_done
          && !u_cal.place_busy);
      // A commit operation is held until taken and never meets a drain (cal_place)
      mode_op_apart : assert (!(u_cal.place_valid && u_cal.drain));
      mode_op_held : assert (!commit_place_q
          || u_cal.place_valid && u_cal.commit_place_op == commit_op_q && !u_cal.drain);
      // No walk, commit or statistics read starts while an insert of its port is pending
      mode_waits_pending : assert ((!u_cal.walk_start || !u_cal.pending[walk.port])
          && (!u_cal.commit_start || !u_cal.pending[commit.port])
          && (!u_cal.read_start || !u_cal.pending[node_bytes.read_port]));
      // The banks see the running engine's requests alone, and each answer returns from the bank
      // of the port its request named
      if (u_cal.mode == 3'(2)) mode_walk_alone : assert (u_cal.req == u_cal.walk_req);
      if (u_cal.mode == 3'(3) && !u_cal.place_busy) begin
        mode_commit_alone : assert (u_cal.req == u_cal.commit_req);
      end
      if (u_cal.place_busy) mode_place_alone : assert (u_cal.req == u_cal.place_req);
      if (started[1]) mode_routed : assert (routed);
    end
  end
`else
  // REACH
  // Expected to fail, which shows that a commit runs after a walk and a drain.
  logic walked;
  logic drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walked  <= 1'b0;
      drained <= 1'b0;
    end else begin
      if (u_cal.walk_done) walked <= 1'b1;
      if (walked && u_cal.drain && u_cal.place_busy) drained <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) mode_commit_after_drain : assert (!(drained && u_cal.commit_done));
  end
`endif

endmodule
