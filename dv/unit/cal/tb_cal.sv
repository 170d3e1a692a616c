/* verilator lint_off DECLFILENAME */  // the package of the testbench shares its file
/* verilator lint_off UNUSEDSIGNAL */  // ports and Alloc-IDs are integers used as indices
/* verilator lint_off UNDRIVEN */  // the testbench sets the budgets of the model
package tb_cal_pkg;
  import sgn_pkg::*;
  import sgn_cal_pkg::DUE_DEPTH;
  import sgn_unit_pkg::fail;

  `include "sgn_cal_model.sv"

  // Provisioned parameters of one Alloc-ID, as the context would hold them.
  typedef struct {
    bit active;
    service_e service;
    bit fixed_like;
    int unsigned si_max;
    int unsigned si_min;
    int unsigned offset;
    int unsigned range;
    int unsigned booking;
    node_service_t fixed_service;
  } params_t;

  typedef struct {
    bit set;
    int port;
    int local_index;
    map_mask_t maps;
  } bit_op_t;

  typedef struct {
    insert_kind_e kind;
    int port;
    int local_index;
    int unsigned list_frame;
    params_t params;
  } insert_item_t;

  // Fields the fixed pass would serve from the node. Only a fixed-like Alloc-ID is served, and a
  // quarter of them stand for predictive ones, which are not.
  function automatic node_service_t random_service(bit fixed_like);
    node_service_t fixed_service;
    fixed_service.served = fixed_like && ($urandom_range(3, 0) != 0);
    fixed_service.reporting = !fixed_like || ($urandom_range(1, 0) == 0);
    fixed_service.onu_id = ONU_W'($urandom());
    fixed_service.profile = PROFILE_W'($urandom());
    fixed_service.ab_min = BYTES_W'($urandom());
    fixed_service.granted = '0;
    fixed_service.keep_granted = 1'b0;
    return fixed_service;
  endfunction

  function automatic params_t random_params(int unsigned budget);
    params_t params;
    int unsigned choice;
    params.active = 1'b1;
    params.service = service_e'($urandom_range(3, 0));
    params.fixed_like = (params.service == SVC_FIXED) || ($urandom_range(2, 0) == 0);
    choice = $urandom_range(9, 0);
    case (choice)
      0: params.si_max = 1;
      1: params.si_max = WHEEL_SLOTS;
      2: params.si_max = WHEEL_SLOTS - 1;
      3, 4: params.si_max = $urandom_range(40, 2);
      5, 6, 7: params.si_max = $urandom_range(12, 1);
      default: params.si_max = $urandom_range(WHEEL_SLOTS, 1);
    endcase
    params.offset = ($urandom_range(2, 0) == 0) ? params.si_max : $urandom_range(params.si_max, 1);
    params.range =
        $urandom_range(params.si_max - params.offset < 7 ? params.si_max - params.offset : 7, 0);
    choice = $urandom_range(5, 0);
    case (choice)
      0: params.si_min = 1;
      1: params.si_min = WHEEL_SLOTS;
      default: params.si_min = $urandom_range(24, 1);
    endcase
    choice = $urandom_range(5, 0);
    case (choice)
      0: params.booking = budget + $urandom_range(100, 1);
      1: params.booking = budget;
      default: params.booking = $urandom_range(budget / 2 > 0 ? budget / 2 : 1, 1);
    endcase
    params.fixed_service = random_service(params.fixed_like);
    return params;
  endfunction

endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on DECLFILENAME */

module tb_cal;
  import sgn_pkg::*;
  import tb_cal_pkg::*;
  import sgn_unit_pkg::fail;

  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int OP_TIMEOUT = 20_000;
  localparam realtime HALF_PERIOD = 1.04ns;
  localparam realtime DRIVE_DELAY = 0.2ns;
  localparam int FULL_SLOT = 512;
  // Walk bound 2 x max(m, n + f + r) + 16 for a full slot whose SImin events all fire
  localparam int WALK_BUDGET = 2 * (FULL_SLOT + FULL_SLOT) + 16;
  localparam int FLOOD_LEAD = 600;  // cycles of inserts ahead of the walk that stalls the drain
  localparam int RUN_LENGTH = 40;
  localparam int FILL_FIRST = 100;  // walked nodes of the first port of the table fill
  localparam int FILL_SECOND = 100;  // and of the second, which overflow the table
  localparam int LOOKUP_EXTRA = 3;  // lookups of random Alloc-IDs after a walk
  localparam int MIN_INTERVAL = 5;
  localparam int SHORT_GAP = 100;
  localparam int LONG_GAP = 33_000;  // walks past the 2^15 reach of a node stamp
  localparam int DEAD_GAP = 33;  // catch-up walks of a whole wheel, 33,792 slots in all
  localparam int RATE_ALLOCS = 128;  // Alloc-IDs of the drain-rate run, two inserts each
  // From the first insert of a run reaching the idle queue to the pending bit of its port falling
  // after the last link: a cycle for the queue head, one for the drain mode, one for the placement
  // to see the drain and the walked-node answer, one from the load to the issue, three from the
  // issue to the link, and one for the pending count. Each insert after the first adds two cycles.
  localparam int DRAIN_LATENCY = 6;

  logic   clk;
  logic   rst_n;
  logic   init_done;
  longint cycle;

  sgn_cfg_if cfg ();
  sgn_walk_if walk ();
  sgn_insert_if posted ();  // inserts of the jobs, into the join
  sgn_insert_if surplus ();  // second client of the join, idle
  sgn_insert_if joined ();
  sgn_insert_if insert ();
  sgn_commit_if commit ();
  sgn_node_if node ();
  sgn_bytes_if bytes ();
  sgn_bitmap_if bits ();
  sgn_stat_if stat ();
  sgn_err_if err ();

  logic [NUM_PORTS-1:0] inserts_held;
  logic [NUM_PORTS-1:0] inserts_pending;  // as the sequencer sees them, with the join's
  logic hold_channel;  // holds the join's output back from the calendar

  sgn_insert_mux u_join (
      .clk       (clk),
      .rst_n     (rst_n),
      .guaranteed(posted.sink),
      .surplus   (surplus.sink),
      .calendar  (joined.source),
      .held      (inserts_held)
  );

  assign inserts_pending = walk.inserts_pending | inserts_held;
  assign surplus.valid = 1'b0;
  assign insert.valid = joined.valid && !hold_channel;
  assign joined.ready = insert.ready && !hold_channel;
  assign insert.kind = joined.kind;
  assign insert.port = joined.port;
  assign insert.local_index = joined.local_index;
  assign insert.service = joined.service;
  assign insert.list_frame = joined.list_frame;
  assign insert.si_max = joined.si_max;
  assign insert.si_min = joined.si_min;
  assign insert.offset = joined.offset;
  assign insert.range = joined.range;
  assign insert.booking = joined.booking;
  assign insert.fixed_service = joined.fixed_service;

  sgn_cal u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.user),
      .walk        (walk.sink),
      .insert      (insert.sink),
      .commit      (commit.sink),
      .node        (node.server),
      .bytes       (bytes.calendar),
      .bits        (bits.source),
      .stat        (stat.source),
      .err         (err.source),
      .inserts_held(inserts_held),
      .init_done   (init_done)
  );

  sgn_cal_model model;
  params_t params[NUM_PORTS][ALLOCS_PER_PORT];
  bit maps_seen[NUM_PORTS][NUM_MAPS][ALLOCS_PER_PORT];
  int unsigned next_frame[NUM_PORTS];
  bit_op_t bit_ops[$];
  insert_item_t insert_items[$];
  int fire_frames[NUM_PORTS][ALLOCS_PER_PORT][$];
  int min_fire_frames[NUM_PORTS][ALLOCS_PER_PORT][$];  // one-slot walks that set eligible bits

  bit expect_bits;
  bit insert_burst;  // no gaps between inserts
  int stat_ready_percent;
  int insert_gap_percent;
  int queue_errors[NUM_PORTS];
  int budget_errors[NUM_PORTS];
  int budget_total;  // ERR_BUDGET pulses seen, over every reset
  int miss_events;
  int walks_done;
  int commits_done;
  int inserts_posted;
  int catchup_walks;
  int relinked_min;
  int longest_walk;
  int walk_cycles;  // accept to done, last walk
  int tier_sets[2];  // eligible bits set by walks, non-assured and best effort
  int activation_sets;
  int retiered;  // modifies that change the tier of a linked SImin event
  int modify_moves;  // modifies that set surplus bits in the new tier

  // CLOCK AND WATCHDOG
  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // STATISTICS SINK
  always @(posedge clk) begin
    #(DRIVE_DELAY);
    stat.ready = ($urandom_range(99, 0) < stat_ready_percent);
  end

  // MONITORS
  // Everything is sampled in mid-cycle, after the inputs of the cycle have settled. ERR_MISS
  // follows the statistics handshake of its miss by a cycle.
  bit [NUM_PORTS-1:0] misses_taken;

  function automatic void check_errors();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (err.pulse[port][ERR_MISS] != misses_taken[port]) begin
        fail($sformatf("ERR_MISS pulse of port %0d does not follow the statistics event", port));
      end
      misses_taken[port] = stat.valid && stat.ready && (int'(stat.port) == port);
      if (err.pulse[port][ERR_QUEUE]) queue_errors[port]++;
      if (err.pulse[port][ERR_BUDGET]) budget_errors[port]++;
      for (int cause = 0; cause < NUM_ERRS; cause++) begin
        if (err.pulse[port][cause] && (cause != int'(ERR_MISS)) && (cause != int'(ERR_QUEUE))
            && (cause != int'(ERR_BUDGET))) begin
          fail($sformatf("error cause %0d pulsed on port %0d", cause, port));
        end
      end
    end
  endfunction

  function automatic void check_miss();
    int port;
    int expected;
    port = int'(stat.port);
    if (stat.kind != STAT_MISS) fail("statistics event of another kind than STAT_MISS");
    if (model.misses[port].size() == 0) begin
      fail($sformatf("unexpected miss of port %0d Alloc-ID %0d", port, stat.local_index));
    end
    expected = model.misses[port].pop_front();
    if (expected != int'(stat.local_index)) begin
      fail($sformatf(
           "miss of port %0d Alloc-ID %0d, expected Alloc-ID %0d", port, stat.local_index, expected
           ));
    end
    miss_events++;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (bits.valid) begin
        if (!expect_bits) fail("bitmap operation outside a walk or a commit");
        bit_ops.push_back('{bits.set, int'(bits.port), int'(bits.local_index), bits.maps});
      end
      check_errors();
      if (stat.valid && stat.ready) check_miss();
    end else begin
      misses_taken = '0;
    end
  end

  // NODE LOOKUPS
  // The expected answer is taken from the model when the lookup is made.
  typedef struct {
    int expected;  // 1 for a hit, 0 for a miss, -1 when the model cannot tell
    int port;
    int local_index;
    longint made_at;
    sgn_cal_model::alloc_t alloc;
  } lookup_t;

  lookup_t lookups_open[$];
  int lookup_hits;
  int lookup_misses;
  int lookups_undecided;
  int lookups_during_walks;

  function automatic void check_lookup();
    lookup_t item;
    if (lookups_open.size() == 0) fail("node lookup answered without a request");
    item = lookups_open.pop_front();
    if (cycle - item.made_at != longint'(NODE_RSP_LATENCY)) begin
      fail($sformatf("node lookup answered after %0d cycles", cycle - item.made_at));
    end
    if ((item.expected == 1) && !node.rsp_hit) begin
      fail($sformatf(
           "lookup of port %0d Alloc-ID %0d missed a held node", item.port, item.local_index));
    end
    if ((item.expected == 0) && node.rsp_hit) begin
      fail($sformatf(
           "lookup of port %0d Alloc-ID %0d hit, expected a miss", item.port, item.local_index));
    end
    if (item.expected < 0) lookups_undecided++;
    else if (node.rsp_hit) lookup_hits++;
    else lookup_misses++;
    if (node.rsp_hit && ((node.rsp_fixed_service != item.alloc.fixed_service)
        || (node.rsp_service != item.alloc.service)
        || (node.rsp_si_max != SI_W'(item.alloc.si_max))
        || (node.rsp_offset != SI_W'(item.alloc.offset))
        || (node.rsp_range != RANGE_W'(item.alloc.range)))) begin
      fail($sformatf(
           "lookup of port %0d Alloc-ID %0d returned fields other than its node's",
           item.port,
           item.local_index
           ));
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && node.rsp_valid) check_lookup();
  end

  // Lookups one per cycle, with a gap now and then, waiting for every answer.
  task automatic lookup_nodes(int port, int indices[$]);
    int waited;
    foreach (indices[position]) begin
      lookup_t item;
      settle();
      if ($urandom_range(3, 0) == 0) begin
        node.req_valid = 1'b0;
        settle();
      end
      node.req_valid = 1'b1;
      node.req_port = PORT_W'(port);
      node.req_local = LOCAL_W'(indices[position]);
      item.expected = model.lookup(port, indices[position]);
      item.port = port;
      item.local_index = indices[position];
      item.made_at = cycle;
      item.alloc = model.allocs[port][indices[position]];
      lookups_open.push_back(item);
    end
    settle();
    node.req_valid = 1'b0;
    node.req_port = PORT_W'($urandom());
    node.req_local = LOCAL_W'($urandom());
    waited = 0;
    while (lookups_open.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > 4 * NODE_RSP_LATENCY) fail("node lookups never answered");
    end
  endtask

  // Due and random Alloc-IDs of a port that has no insert on its way.
  task automatic lookup_port(int port, int due[$]);
    int indices[$];
    if (port_queued(port) || inserts_pending[port]) return;
    model.drained(port);
    indices = due;
    for (int extra = 0; extra < LOOKUP_EXTRA; extra++) begin
      indices.push_back($urandom_range(ALLOCS_PER_PORT - 1, 0));
    end
    lookup_nodes(port, indices);
  endtask

  function automatic void held_of(int port, ref int indices[$]);
    indices.delete();
    for (int index = 0; index < ALLOCS_PER_PORT; index++) begin
      if (model.allocs[port][index].held != sgn_cal_model::HELD_NO) indices.push_back(index);
    end
  endfunction

  // COVERAGE PROBES
  int head_hits;
  int head_evictions;
  int walk_relinks;
  int unlink_middle;
  int unlink_end;
  int queue_full_cycles;
  int chained_links;  // SImax links that complete the next link of the held node
  int tail_rewrites;
  int walk_drain_waits;  // cycles a walk waits on the inserts of its own port
  int commit_drain_waits;
  int held_waits;  // cycles a commit or walk waits on an insert held in the join
  int walked_takes;  // SImax inserts that took their node as walked
  int node_reads;  // SImax inserts that read their node
  int cached_words;  // placements that read no slot word held in the word cache
  int min_updates[NUM_PORTS][ALLOCS_PER_PORT];  // SImin inserts that retarget a linked event

  function automatic void count_probes();
    if (u_dut.u_place.link && u_dut.u_place.hit) head_hits++;
    if (u_dut.u_place.link && !u_dut.u_place.hit && u_dut.u_place.cache_valid) head_evictions++;
    if (u_dut.u_walk.relink) walk_relinks++;
    if (u_dut.u_commit.state.name() == "COMMIT_PREV_WRITE") unlink_middle++;
    if ((u_dut.u_commit.state.name() == "COMMIT_UNLINK") && !u_dut.u_commit.middle) unlink_end++;
    if (u_dut.u_place.link_max && u_dut.u_place.tail_held) chained_links++;
    if (u_dut.u_place.fix_push) tail_rewrites++;
    if (u_dut.u_place.pick_valid && u_dut.u_place.pick_apply && u_dut.u_place.pick_min_update) begin
      min_updates[u_dut.u_place.pick_port][u_dut.u_place.pick_local]++;
    end
    if (u_dut.u_place.due_take && u_dut.u_place.due_hit) walked_takes++;
    if (u_dut.u_place.due_take && !u_dut.u_place.due_hit) node_reads++;
    if (u_dut.u_place.issue && ((u_dut.u_place.word_read & u_dut.u_place.word_cached) != '0)) begin
      cached_words++;
    end
    if (walk.valid && inserts_pending[walk.port]) walk_drain_waits++;
    if (commit.valid && inserts_pending[commit.port]) commit_drain_waits++;
    if ((commit.valid && inserts_held[commit.port]) || (walk.valid && inserts_held[walk.port])) begin
      held_waits++;
    end
    if (insert.valid && !insert.ready && init_done) queue_full_cycles++;
  endfunction

  always @(negedge clk) begin
    if (rst_n) count_probes();
  end

  // INSERT DRIVER
  logic insert_accepted;

  function automatic void drive_insert();
    insert_item_t item;
    if (posted.valid && insert_accepted) begin
      void'(insert_items.pop_front());
      posted.valid = 1'b0;
    end
    if (posted.valid || (insert_items.size() == 0)) return;
    if (!insert_burst && ($urandom_range(99, 0) < insert_gap_percent)) return;
    item = insert_items[0];
    posted.valid = 1'b1;
    posted.kind = item.kind;
    posted.port = PORT_W'(item.port);
    posted.local_index = LOCAL_W'(item.local_index);
    posted.service = item.params.service;
    posted.list_frame = FRAME_W'(item.list_frame);
    posted.si_max = SI_W'(item.params.si_max);
    posted.si_min = SI_W'(item.params.si_min);
    posted.offset = SI_W'(item.params.offset);
    posted.range = RANGE_W'(item.params.range);
    posted.booking = BYTES_W'(item.params.booking);
    posted.fixed_service = item.params.fixed_service;
  endfunction

  always @(negedge clk) insert_accepted <= posted.valid && posted.ready;

  always @(posedge clk) begin
    #(DRIVE_DELAY);
    if (!rst_n) posted.valid = 1'b0;
    else drive_insert();
  end

  // SEQUENCE HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic settle();
    @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  function automatic void check_model();
    if (model.error != "") fail(model.error);
  endfunction

  function automatic void set_budget(int port, int unsigned budget);
    cfg.port_cfg[port].gtd_budget = BYTES_W'(budget);
    model.budget[port] = budget;
  endfunction

  function automatic bit port_queued(int port);
    foreach (insert_items[item]) begin
      if (insert_items[item].port == port) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The sequencer waits for the inserts of a port before its commits and walk. The unit holds
  // them back itself while its queue has entries of the port, so only the testbench queue is
  // waited on here.
  task automatic wait_port_posted(int port);
    for (int waited = 0; port_queued(port); waited++) begin
      if (waited > OP_TIMEOUT) fail($sformatf("inserts of port %0d not taken", port));
      @(posedge clk);
    end
  endtask

  // The budget is read when an insert drains, so it changes only while the port has none.
  task automatic wait_port_drained(int port);
    int waited;
    wait_port_posted(port);
    waited = 0;
    while (inserts_pending[port]) begin
      @(posedge clk);
      waited++;
      if (waited > OP_TIMEOUT) fail($sformatf("inserts of port %0d never drained", port));
    end
    model.drained(port);
  endtask

  // NODE BYTES
  // The word bank takes a modify's node bytes after a few cycles, and each must be the bytes the
  // model gave the node. A statistics read is answered with the node's bytes once the port is
  // quiet, and the calendar stays locked until the read is released.
  int merge_ready_percent;
  int merges_checked;
  int reads_checked;
  int reads_held;  // reads kept waiting by a fixed-pass write or a commit

  initial begin
    bytes.read_valid = 1'b0;
    bytes.read_port = '0;
    bytes.read_local = '0;
    bytes.read_release = 1'b0;
    bytes.merge_ready = 1'b0;
    bytes.committing = '0;
    node.words_open = 1'b0;
    merge_ready_percent = 50;
    merges_checked = 0;
    reads_checked = 0;
    reads_held = 0;
  end

  always @(posedge clk) begin
    #(DRIVE_DELAY);
    bytes.merge_ready = $urandom_range(99, 0) < merge_ready_percent;
  end

  always @(negedge clk) begin
    if (rst_n && bytes.merge_valid && bytes.merge_ready) begin
      if (model.merges.size() == 0) begin
        fail($sformatf("node bytes %0d of port %0d Alloc-ID %0d handed over by no modify",
                       bytes.merge_bytes, bytes.merge_port, bytes.merge_local));
      end else if (int'(bytes.merge_bytes) != model.merges[0]) begin
        fail($sformatf("modify handed over %0d node bytes, expected %0d", bytes.merge_bytes,
                       model.merges[0]));
      end
      if (model.merges.size() != 0) void'(model.merges.pop_front());
      merges_checked++;
    end
  end

  task automatic read_bytes(int port, int index, bit hold_back);
    int waited;
    settle();
    bytes.read_valid = 1'b1;
    bytes.read_port = PORT_W'(port);
    bytes.read_local = LOCAL_W'(index);
    if (hold_back) begin
      // A write of the fixed pass or a commit of the port keeps the read waiting.
      if ($urandom_range(1, 0) == 0) node.words_open = 1'b1;
      else bytes.committing[port] = 1'b1;
      repeat ($urandom_range(8, 2)) begin
        settle();
        if (bytes.read_answer) fail("statistics read answered while the port was busy");
        if (!node.hold_moves) fail("fixed-pass moves not held for a waiting statistics read");
      end
      node.words_open = 1'b0;
      bytes.committing = '0;
      reads_held++;
    end
    waited = 0;
    while (bytes.read_answer !== 1'b1) begin
      settle();
      waited++;
      if (waited > OP_TIMEOUT) fail("statistics read of node bytes never answered");
    end
    bytes.read_valid = 1'b0;
    if (int'(bytes.read_bytes) != int'(model.allocs[port][index].fixed_service.granted)) begin
      fail($sformatf("node bytes of port %0d Alloc-ID %0d read as %0d, expected %0d", port, index,
                     bytes.read_bytes, model.allocs[port][index].fixed_service.granted));
    end
    repeat ($urandom_range(3, 0)) begin
      settle();
      if (!bytes.lock) fail("calendar unlocked before the statistics read was released");
    end
    bytes.read_release = 1'b1;
    settle();
    bytes.read_release = 1'b0;
    reads_checked++;
  endtask

  // Reads of Alloc-IDs with and without bytes, once the port's inserts are linked
  task automatic read_port_bytes(int port, int count);
    wait_quiet();
    repeat (count) begin
      int index;
      index = $urandom_range(ALLOCS_PER_PORT - 1, 0);
      for (int tries = 0; tries < 8; tries++) begin
        if (model.allocs[port][index].fixed_service.granted != 0) break;
        index = $urandom_range(ALLOCS_PER_PORT - 1, 0);
      end
      read_bytes(port, index, $urandom_range(2, 0) == 0);
    end
  endtask

  task automatic wait_quiet();
    int waited;
    waited = 0;
    while ((insert_items.size() != 0) || (inserts_pending != '0) || stat.valid) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * OP_TIMEOUT) fail("inserts or misses never drained");
    end
    for (int port = 0; port < NUM_PORTS; port++) model.drained(port);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (model.misses[port].size() != 0) begin
        fail($sformatf(
             "%0d expected misses of port %0d never reported", model.misses[port].size(), port));
      end
      if (budget_errors[port] != model.over_budget[port]) begin
        fail($sformatf(
             "%0d ERR_BUDGET pulses on port %0d, expected %0d",
             budget_errors[port],
             port,
             model.over_budget[port]
             ));
      end
    end
  endtask

  function automatic void apply_clear(int port, int index, map_mask_t maps = '1);
    for (int map = 0; map < NUM_MAPS; map++) if (maps[map]) maps_seen[port][map][index] = 1'b0;
  endfunction

  // COMMITS
  task automatic commit_op(commit_op_e op, int port, int index, int unsigned list_frame,
                           params_t values, bit presented = 1'b0);
    bit clears;
    bit moves;
    bit live;
    int waited;
    bit_op_t expected_ops[$];
    list_frame = sgn_cal_model::wrap(list_frame);
    if (!presented) settle();
    commit.valid = 1'b1;
    commit.op = op;
    commit.port = PORT_W'(port);
    commit.local_index = LOCAL_W'(index);
    commit.service = values.service;
    commit.list_frame = FRAME_W'(list_frame);
    commit.fixed_like = values.fixed_like;
    commit.si_max = SI_W'(values.si_max);
    commit.offset = SI_W'(values.offset);
    commit.range = RANGE_W'(values.range);
    commit.booking = BYTES_W'(values.booking);
    commit.fixed_service = values.fixed_service;
    expect_bits = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT) fail("commit never accepted");
    end while (!commit.ready);

    // The model takes the commit when the unit does, ahead of any miss it reports.
    case (op)
      COMMIT_ACTIVATE: begin
        clears = model.activate(
            port,
            index,
            list_frame,
            values.fixed_like,
            values.si_max,
            values.offset,
            values.range,
            values.booking,
            values.service,
            values.fixed_service
        );
        params[port][index] = values;
      end
      COMMIT_MODIFY: begin
        moves = model.is_active(port, index);
        live  = model.allocs[port][index].min_live;
        if (model.is_active(
                port, index
            ) && model.allocs[port][index].min_linked &&
                (model.allocs[port][index].min_service != values.service)) begin
          retiered++;
        end
        clears = model.modify(
            port,
            index,
            list_frame,
            values.fixed_like,
            values.si_max,
            values.offset,
            values.range,
            values.booking,
            values.service,
            values.fixed_service
        );
        if (params[port][index].active) params[port][index] = values;
      end
      default: begin
        clears = model.deactivate(port, index);
        params[port][index].active = 1'b0;
      end
    endcase

    settle();
    commit.valid = 1'b0;
    commit.op = commit_op_e'($urandom_range(2, 0));
    commit.local_index = LOCAL_W'($urandom());
    while (!commit.done) begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT) fail("commit never done");
    end
    expect_bits = 1'b0;

    // A clear of every map when the commit clears, then the eligible bit of the own tier of an
    // activated non-assured or best-effort Alloc-ID. A modify clears the nonzero and eligible bits of
    // both tiers, then sets the nonzero bit of its own tier and the eligible bit unless an SImin
    // event is live.
    expected_ops.delete();
    if (clears) expected_ops.push_back('{1'b0, port, index, '1});
    if ((op == COMMIT_ACTIVATE) && (sgn_cal_model::eligible_maps(values.service) != '0)) begin
      expected_ops.push_back('{1'b1, port, index, sgn_cal_model::eligible_maps(values.service)});
      activation_sets++;
    end
    if ((op == COMMIT_MODIFY) && moves) begin
      map_mask_t surplus_maps;
      map_mask_t own_maps;
      surplus_maps = '0;
      surplus_maps[MAP_NONZERO_NA] = 1'b1;
      surplus_maps[MAP_NONZERO_BE] = 1'b1;
      surplus_maps[MAP_ELIGIBLE_NA] = 1'b1;
      surplus_maps[MAP_ELIGIBLE_BE] = 1'b1;
      expected_ops.push_back('{1'b0, port, index, surplus_maps});
      own_maps = live ? '0 : sgn_cal_model::eligible_maps(values.service);
      if (values.service == SVC_NON_ASSURED) own_maps[MAP_NONZERO_NA] = 1'b1;
      if (values.service == SVC_BEST_EFFORT) own_maps[MAP_NONZERO_BE] = 1'b1;
      if (own_maps != '0) begin
        expected_ops.push_back('{1'b1, port, index, own_maps});
        modify_moves++;
      end
    end
    if (bit_ops.size() != expected_ops.size()) begin
      fail($sformatf(
           "%0d bitmap operations for a %s of port %0d Alloc-ID %0d, expected %0d",
           bit_ops.size(),
           op.name(),
           port,
           index,
           expected_ops.size()
           ));
    end
    foreach (expected_ops[position]) begin
      if ((bit_ops[position].set != expected_ops[position].set)
          || (bit_ops[position].port != port) || (bit_ops[position].local_index != index)
          || (bit_ops[position].maps != expected_ops[position].maps)) begin
        fail($sformatf(
             "bitmap operation %0d of a %s of port %0d Alloc-ID %0d: set %0b maps %b",
             position,
             op.name(),
             port,
             index,
             bit_ops[position].set,
             bit_ops[position].maps
             ));
      end
      if (expected_ops[position].set) begin
        for (int map = 0; map < NUM_MAPS; map++) begin
          if (expected_ops[position].maps[map]) maps_seen[port][map][index] = 1'b1;
        end
      end else begin
        apply_clear(port, index, expected_ops[position].maps);
      end
    end
    bit_ops.delete();
    commits_done++;
    check_model();
  endtask

  // WALKS
  task automatic walk_frames(int port, int unsigned first_frame, int unsigned count,
                             bit presented = 1'b0);
    sgn_cal_model::fire_t fires[$];
    int expected[int];
    int waited;
    longint accepted_at;
    map_mask_t due_maps;
    due_maps = '0;
    due_maps[MAP_DUE_CARRY] = 1'b1;
    due_maps[MAP_DUE_FIXED] = 1'b1;
    due_maps[MAP_DUE_OTHER] = 1'b1;
    first_frame = sgn_cal_model::wrap(first_frame);
    if (!presented) settle();
    walk.valid = 1'b1;
    walk.port = PORT_W'(port);
    walk.first_frame = FRAME_W'(first_frame);
    walk.count = CATCHUP_W'(count);
    expect_bits = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT) fail("walk never accepted");
    end while (!walk.ready);
    accepted_at = cycle - 1;  // the walk started a cycle ahead of its ready
    model.walk(port, first_frame, count, fires);
    check_model();
    settle();
    walk.valid = 1'b0;
    walk.port  = PORT_W'($urandom());
    walk.count = CATCHUP_W'($urandom());
    fork
      while (!walk.done) begin
        @(negedge clk);
        waited++;
        if (waited > OP_TIMEOUT + 4 * WHEEL_SLOTS) fail("walk never done");
      end
      begin
        int other;
        int held  [$];
        other = (port + $urandom_range(NUM_PORTS - 1, 1)) % NUM_PORTS;
        held_of(other, held);
        if (held.size() > 4) held = held[0:3];
        lookups_during_walks += held.size();
        lookup_port(other, held);
      end
    join
    walk_cycles = int'(cycle - accepted_at);
    expect_bits = 1'b0;

    foreach (fires[fire]) expected[fires[fire].local_index*256+int'(fires[fire].maps)]++;
    foreach (bit_ops[op]) begin
      int key;
      if (!bit_ops[op].set || (bit_ops[op].port != port)) begin
        fail($sformatf("walk of port %0d made a wrong bitmap operation", port));
      end
      key = bit_ops[op].local_index * 256 + int'(bit_ops[op].maps);
      if (!expected.exists(key) || (expected[key] == 0)) begin
        fail($sformatf(
             "walk of port %0d frames %0d+%0d set maps %b of Alloc-ID %0d unexpectedly",
             port,
             first_frame,
             count,
             bit_ops[op].maps,
             bit_ops[op].local_index
             ));
      end
      expected[key]--;
      for (int map = 0; map < NUM_MAPS; map++) begin
        if (bit_ops[op].maps[map]) maps_seen[port][map][bit_ops[op].local_index] = 1'b1;
      end
      if (bit_ops[op].maps[MAP_ELIGIBLE_NA]) tier_sets[0]++;
      if (bit_ops[op].maps[MAP_ELIGIBLE_BE]) tier_sets[1]++;
      if ((count == 1) && ((bit_ops[op].maps & due_maps) != '0)) begin
        fire_frames[port][bit_ops[op].local_index].push_back(int'(first_frame));
      end
      if ((count == 1) && (bit_ops[op].maps[MAP_ELIGIBLE_NA] || bit_ops[op].maps[MAP_ELIGIBLE_BE]))
      begin
        min_fire_frames[port][bit_ops[op].local_index].push_back(int'(first_frame));
      end
    end
    foreach (expected[key]) begin
      if (expected[key] != 0) begin
        fail($sformatf(
             "walk of port %0d frames %0d+%0d lost maps %b of Alloc-ID %0d",
             port,
             first_frame,
             count,
             key % 256,
             key / 256
             ));
      end
    end
    if (count > 1) catchup_walks++;
    if (walk_cycles > longest_walk) longest_walk = walk_cycles;
    bit_ops.delete();
    walks_done++;

    // Every SImax event just walked, and a few Alloc-IDs besides
    begin
      int due[$];
      foreach (fires[fire]) begin
        if ((fires[fire].maps & due_maps) != '0) due.push_back(fires[fire].local_index);
      end
      lookup_port(port, due);
    end
  endtask

  // INSERTS
  function automatic void post(insert_kind_e kind, int port, int index, int unsigned list_frame);
    insert_item_t item;
    item.kind = kind;
    item.port = port;
    item.local_index = index;
    item.list_frame = list_frame;
    item.params = params[port][index];
    // A served insert carries the bytes its node is to own, or leaves the node's own in place.
    if (kind == INSERT_SERVED) begin
      item.params.fixed_service.keep_granted = $urandom_range(3, 0) == 0;
      item.params.fixed_service.granted = ($urandom_range(2, 0) == 0) ? '0 :
          NODE_BYTES_W'($urandom_range((1 << NODE_BYTES_W) - 1, 1));
    end
    insert_items.push_back(item);
    inserts_posted++;
    case (kind)
      INSERT_SERVED:
      model.served(port, index, list_frame, item.params.si_max, item.params.offset,
                   item.params.range, item.params.booking, item.params.service,
                   item.params.fixed_service);
      INSERT_CARRY: model.carried(port, index, list_frame);
      default: begin
        int unsigned target;
        target = sgn_cal_model::wrap(list_frame + item.params.si_min);
        if (model.allocs[port][index].min_linked && model.allocs[port][index].min_live
            && (model.allocs[port][index].min_target != target)) begin
          relinked_min++;
        end
        model.si_min_event(port, index, list_frame, item.params.si_min, item.params.service);
      end
    endcase
  endfunction

  // The job of a port: every due bit is served, carried or left for a later job, and eligible
  // bits are used up and posted again.
  function automatic void job(int port, int unsigned list_frame, int serve_percent,
                              int carry_percent, int min_percent);
    for (int index = 0; index < ALLOCS_PER_PORT; index++) begin
      bit due;
      due = maps_seen[port][MAP_DUE_CARRY][index] || maps_seen[port][MAP_DUE_FIXED][index]
          || maps_seen[port][MAP_DUE_OTHER][index];
      if (due) begin
        int choice;
        choice = $urandom_range(99, 0);
        if (choice < serve_percent) begin
          post(INSERT_SERVED, port, index, list_frame);
          if ($urandom_range(99, 0) < min_percent) post(INSERT_SI_MIN, port, index, list_frame);
        end else if (choice < serve_percent + carry_percent) begin
          post(INSERT_CARRY, port, index, list_frame);
        end
        if (choice < serve_percent + carry_percent) begin
          maps_seen[port][MAP_DUE_CARRY][index] = 1'b0;
          maps_seen[port][MAP_DUE_FIXED][index] = 1'b0;
          maps_seen[port][MAP_DUE_OTHER][index] = 1'b0;
        end
      end
      if ((maps_seen[port][MAP_ELIGIBLE_NA][index] || maps_seen[port][MAP_ELIGIBLE_BE][index])
          && ($urandom_range(
              1, 0
          ) == 0)) begin
        maps_seen[port][MAP_ELIGIBLE_NA][index] = 1'b0;
        maps_seen[port][MAP_ELIGIBLE_BE][index] = 1'b0;
        if (params[port][index].active && ($urandom_range(99, 0) < min_percent)) begin
          post(INSERT_SI_MIN, port, index, list_frame);
        end
      end
      if (params[port][index].active && !due && ($urandom_range(99, 0) < min_percent / 8)) begin
        post(INSERT_SI_MIN, port, index, list_frame);
      end
    end
  endfunction

  // One tick of a port: commits for the list frame, the walk, then the job. After a lost tick
  // the frames before the list frame are walked ahead of the commits, because a commit can place
  // an event up to 1,023 frames on, in a slot that the catch-up has still to walk for its
  // earlier frame.
  task automatic tick(int port, int unsigned count, int commits, int serve_percent,
                      int carry_percent, int min_percent);
    int unsigned list_frame;
    list_frame = sgn_cal_model::wrap(next_frame[port] + count - 1);
    wait_port_posted(port);
    if (count > 1) begin
      walk_frames(port, next_frame[port], count - 1);
    end
    for (int commit_index = 0; commit_index < commits; commit_index++) begin
      random_commit(port, list_frame);
    end
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);
    job(port, list_frame, serve_percent, carry_percent, min_percent);
  endtask

  task automatic random_commit(int port, int unsigned list_frame);
    int index;
    int choice;
    params_t values;
    index = $urandom_range(ALLOCS_PER_PORT - 1, 0);
    if ($urandom_range(3, 0) != 0) index = index % 48;
    values = random_params(int'(model.budget[port]));
    if (!params[port][index].active) begin
      commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
    end else begin
      choice = $urandom_range(9, 0);
      case (choice)
        0, 1, 2: begin
          // Same SImax and offset as before, so the event stays where it is.
          if ($urandom_range(1, 0) == 0) begin
            values.si_max = params[port][index].si_max;
            values.offset = params[port][index].offset;
            values.range  = 0;
          end
          commit_op(COMMIT_MODIFY, port, index, list_frame, values);
        end
        3, 4: commit_op(COMMIT_MODIFY, port, index, list_frame, values);
        5: commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
        default: commit_op(COMMIT_DEACTIVATE, port, index, list_frame, values);
      endcase
    end
  endtask

  // RESET
  task automatic reset_state();
    for (int port = 0; port < NUM_PORTS; port++) begin
      budget_total += budget_errors[port];
      budget_errors[port] = 0;
    end
    model.reset();
    insert_items.delete();
    bit_ops.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int index = 0; index < ALLOCS_PER_PORT; index++) begin
        params[port][index].active = 1'b0;
        apply_clear(port, index);
        fire_frames[port][index].delete();
      end
      set_budget(port, int'(model.budget[port]));
    end
  endtask

  task automatic apply_reset(int length);
    settle();
    rst_n = 1'b0;
    walk.valid = 1'b0;
    commit.valid = 1'b0;
    node.req_valid = 1'b0;
    expect_bits = 1'b0;
    repeat (length) @(posedge clk);
    reset_state();
    #(DRIVE_DELAY / 2);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(negedge clk);
      if (!init_done && (walk.ready || commit.ready || insert.ready)) begin
        fail("a channel was ready during the sweep");
      end
      waited++;
      if (waited > 2 * WHEEL_SLOTS + 10) fail("sweep never ended");
    end
  endtask

  // DIRECTED CASES
  function automatic params_t fixed_params(int unsigned si_max, int unsigned offset,
                                           int unsigned range, int unsigned booking);
    params_t values;
    values.active = 1'b1;
    values.service = SVC_FIXED;
    values.fixed_like = 1'b1;
    values.si_max = si_max;
    values.si_min = si_max;
    values.offset = offset;
    values.range = range;
    values.booking = booking;
    values.fixed_service = random_service(1'b1);
    values.fixed_service.served = 1'b1;
    return values;
  endfunction

  // A full slot of 512 SImax and 512 SImin events, then a full insert queue while it is walked.
  task automatic full_slot(int port, int flood_port);
    int unsigned list_frame;
    params_t values;
    list_frame = next_frame[port];

    // Non-reporting best effort, so every SImin event of the slot sets a bit
    values = fixed_params(2, 2, 0, 10);
    values.service = SVC_BEST_EFFORT;
    for (int index = 0; index < FULL_SLOT; index++) begin
      commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
    end
    walk_frames(port, list_frame, 1);
    $display("tb_cal: walk of %0d SImax events in one slot: %0d cycles", FULL_SLOT, walk_cycles);
    for (int index = 0; index < FULL_SLOT; index++) begin
      post(INSERT_SERVED, port, index, list_frame);
      post(INSERT_SI_MIN, port, index, list_frame);
      apply_clear(port, index);
    end
    wait_quiet();
    walk_frames(port, list_frame + 1, 1);

    // The walk takes the unit while the queue fills up behind it.
    insert_burst = 1'b1;
    for (int item = 0; item < INSERT_QUEUE_DEPTH + FLOOD_LEAD; item++) begin
      post(INSERT_SI_MIN, flood_port, item % ALLOCS_PER_PORT, next_frame[flood_port]);
    end
    wait_cycles(FLOOD_LEAD);
    walk_frames(port, list_frame + 2, 1);
    $display("tb_cal: walk of %0d SImax and %0d SImin events in one slot: %0d cycles", FULL_SLOT,
             FULL_SLOT, walk_cycles);
    if (walk_cycles > WALK_BUDGET) fail($sformatf("full slot walked in %0d cycles", walk_cycles));
    wait_quiet();
    insert_burst = 1'b0;
    if (queue_errors[flood_port] == 0) fail("a full insert queue raised no ERR_QUEUE");
    for (int other = 0; other < NUM_PORTS; other++) begin
      if ((other != flood_port) && (queue_errors[other] != 0)) fail("ERR_QUEUE on the wrong port");
    end
    next_frame[port] = list_frame + 3;
    for (int index = 0; index < FULL_SLOT; index++) begin
      commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
    end
    queue_errors[flood_port] = 0;
  endtask

  // SImax of 1, WHEEL_SLOTS - 1 and WHEEL_SLOTS fire exactly that many frames apart.
  task automatic interval_edges(int port);
    params_t values;
    int unsigned list_frame;
    int unsigned intervals[3];
    list_frame = next_frame[port];
    intervals  = '{1, WHEEL_SLOTS - 1, WHEEL_SLOTS};
    for (int index = 0; index < 3; index++) begin
      values = fixed_params(intervals[index], intervals[index], 0, 100);
      commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
      params[port][index].si_min = WHEEL_SLOTS;
      fire_frames[port][index].delete();
    end
    for (int frame = 0; frame < 2 * WHEEL_SLOTS + 2; frame++) begin
      tick(port, 1, 0, 100, 0, 100);
    end
    for (int index = 0; index < 3; index++) begin
      if (fire_frames[port][index].size() < 3) fail("interval edge fired too rarely");
      if (fire_frames[port][index][0] != int'(sgn_cal_model::wrap(list_frame))) begin
        fail("activation did not fire at once");
      end
      for (int fire = 1; fire < fire_frames[port][index].size(); fire++) begin
        int unsigned gap;
        gap =
            sgn_cal_model::wrap(fire_frames[port][index][fire] - fire_frames[port][index][fire-1]);
        if (gap != intervals[index]) begin
          fail($sformatf("SImax %0d fired %0d frames apart", intervals[index], gap));
        end
      end
      commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], fixed_params(1, 1, 0, 1));
    end
  endtask

  // Flexible placements racing for one booking word, with every window alignment.
  task automatic booking_race(int port);
    params_t values;
    int unsigned list_frame;
    set_budget(port, 1000);
    for (int round = 0; round < 10; round++) begin
      list_frame = next_frame[port];
      for (int index = 0; index < 40; index++) begin
        values = fixed_params(16, 8, 7, 0);
        case (index % 4)
          0: values.booking = 300;
          1: values.booking = 450;
          2: values.booking = 600;
          default: values.booking = 1100;
        endcase
        commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
      end
      tick(port, 1, 0, 100, 0, 0);
      for (int frame = 0; frame < 20; frame++) tick(port, 1, 0, 100, 0, 0);
      for (int index = 0; index < 40; index++) begin
        commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
      end
      wait_quiet();
      tick(port, $urandom_range(7, 1), 0, 100, 0, 0);
    end
    wait_port_drained(port);
    set_budget(port, 5000);
  endtask

  // A run of inserts of one port into an idle calendar, a served re-insert and an SImin insert of
  // each Alloc-ID in turn, so that the word cache changes words on every link and each capture
  // takes the word its predecessor evicted. The run must be linked within two cycles per insert
  // of its first reaching the queue, and the walks that follow find every event where the model
  // placed it.
  longint rate_first_push;
  bit rate_watch;

  always @(negedge clk) begin
    if (rst_n && rate_watch && (rate_first_push < 0) && insert.valid && insert.ready) begin
      rate_first_push = cycle;
    end
  end

  task automatic drain_rate(int port);
    int unsigned list_frame;
    int inserts;
    int waited;
    longint linked_after;
    params_t values;
    wait_quiet();
    list_frame = next_frame[port];
    values = fixed_params(8, 8, 0, 10);
    values.service = SVC_BEST_EFFORT;
    values.si_min = 3;
    for (int index = 0; index < RATE_ALLOCS; index++) begin
      values.fixed_service = random_service(1'b1);
      commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
    end
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);

    rate_first_push = -1;
    rate_watch = 1'b1;
    insert_burst = 1'b1;
    inserts = 0;
    for (int index = 0; index < RATE_ALLOCS; index++) begin
      post(INSERT_SERVED, port, index, list_frame);
      post(INSERT_SI_MIN, port, index, list_frame);
      apply_clear(port, index);
      inserts += 2;
    end
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT) fail("the drain-rate run never drained");
    end while ((insert_items.size() != 0) || inserts_pending[port]);
    linked_after = cycle - rate_first_push;
    rate_watch = 1'b0;
    insert_burst = 1'b0;
    $display("tb_cal: %0d inserts of one port linked %0d cycles after the first reached the queue, bound %0d",
             inserts, linked_after, 2 * inserts + DRAIN_LATENCY);
    if (linked_after > longint'(2 * inserts + DRAIN_LATENCY)) begin
      fail($sformatf("%0d inserts of one port took %0d cycles to link, over two cycles each plus %0d",
                     inserts, linked_after, DRAIN_LATENCY));
    end

    for (int frame = 0; frame < 9; frame++) tick(port, 1, 0, 100, 0, 0);
    for (int index = 0; index < RATE_ALLOCS; index++) begin
      commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
    end
    wait_quiet();
  endtask

  // Commits in the frame their slot fires: a shorter SImax into a walked slot, a move to a later
  // frame, and a deactivation.
  task automatic commit_races(int port);
    int unsigned served_frame;
    int unsigned frame_seen;
    int misses_before;
    params_t values;
    for (int index = 0; index < 4; index++) begin
      commit_op(COMMIT_ACTIVATE, port, index, next_frame[port], fixed_params(20, 20, 0, 50));
      fire_frames[port][index].delete();
    end
    served_frame = next_frame[port];
    tick(port, 1, 0, 100, 0, 0);
    for (int frame = 0; frame < 9; frame++) tick(port, 1, 0, 100, 0, 0);

    // Frame served + 10: SImax 20 shrinks to 5, so the event moves into this very frame.
    wait_port_posted(port);
    misses_before = model.miss_total[port];
    commit_op(COMMIT_MODIFY, port, 0, next_frame[port], fixed_params(5, 5, 0, 50));
    if (model.miss_total[port] != misses_before + 1) begin
      fail("a shortened SImax past its deadline counted no miss");
    end
    values = fixed_params(30, 15, 0, 50);
    commit_op(COMMIT_MODIFY, port, 1, next_frame[port], values);
    tick(port, 1, 0, 0, 0, 0);
    frame_seen = (fire_frames[port][0].size() == 2) ? fire_frames[port][0][1] : 0;
    if (frame_seen != sgn_cal_model::wrap(served_frame + 10)) begin
      fail("a shortened SImax did not fire in the commit frame");
    end

    for (int frame = 0; frame < 9; frame++) tick(port, 1, 0, 0, 0, 0);

    // Frame served + 20: Alloc-ID 2 fires here unless deactivated, Alloc-ID 3 gets a new offset.
    wait_port_posted(port);
    commit_op(COMMIT_DEACTIVATE, port, 2, next_frame[port], values);
    commit_op(COMMIT_MODIFY, port, 3, next_frame[port], fixed_params(20, 17, 3, 50));
    tick(port, 1, 0, 0, 0, 0);
    if (fire_frames[port][2].size() != 1) fail("a deactivated event fired in its commit frame");
    if (fire_frames[port][3].size() != 2) fail("a moved event did not fire in the commit frame");
    for (int frame = 0; frame < 6; frame++) tick(port, 1, 0, 0, 0, 0);
    frame_seen = (fire_frames[port][1].size() == 2) ? fire_frames[port][1][1] : 0;
    if (frame_seen != sgn_cal_model::wrap(served_frame + 15)) begin
      fail("a lengthened offset did not move the event");
    end
    for (int index = 0; index < 4; index++) begin
      if (params[port][index].active) begin
        commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
      end
    end
    wait_quiet();
  endtask

  // A run of inserts into one slot, drained while a walk of another port takes the unit, then
  // removals and a move inside the run and at its ends, waiting on the drain.
  task automatic insert_runs(int port, int other);
    int unsigned list_frame;
    int chained_before;
    params_t values;
    params_t moved;
    chained_before = chained_links;
    list_frame = next_frame[port];
    values = fixed_params(8, 8, 0, 10);
    values.service = SVC_BEST_EFFORT;
    values.si_min = 3;
    for (int index = 0; index < RUN_LENGTH; index++) begin
      commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
    end
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);

    insert_burst = 1'b1;
    for (int index = 0; index < RUN_LENGTH; index++) begin
      post(INSERT_SERVED, port, index, list_frame);
      if ((index % 4) == 1) post(INSERT_SI_MIN, port, index, list_frame);
      apply_clear(port, index);
    end
    walk_frames(other, next_frame[other], 1);
    next_frame[other] = sgn_cal_model::wrap(next_frame[other] + 1);

    // A walk and commits of the port wait while the run drains
    commit_drain_waits = 0;
    walk_drain_waits = 0;
    moved = values;
    moved.offset = 5;
    commit_op(COMMIT_DEACTIVATE, port, RUN_LENGTH / 2, next_frame[port], values);
    commit_op(COMMIT_MODIFY, port, RUN_LENGTH / 2 + 2, next_frame[port], moved);
    commit_op(COMMIT_DEACTIVATE, port, 0, next_frame[port], values);
    commit_op(COMMIT_MODIFY, port, RUN_LENGTH - 1, next_frame[port], moved);
    insert_burst = 1'b0;
    if (chained_links - chained_before < RUN_LENGTH - 2) begin
      fail($sformatf(
           "a run of %0d inserts chained only %0d links", RUN_LENGTH, chained_links - chained_before
           ));
    end

    for (int frame = 0; frame < 20; frame++) tick(port, 1, 0, 100, 0, 30);
    if ((commit_drain_waits == 0) || (walk_drain_waits == 0)) begin
      fail($sformatf(
           "commits waited %0d cycles and walks %0d cycles on a draining run",
           commit_drain_waits,
           walk_drain_waits
           ));
    end
    for (int index = 0; index < RUN_LENGTH; index++) begin
      if (params[port][index].active) begin
        commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
      end
    end
    wait_quiet();
  endtask

  // The last inserts of a job wait in the join while the calendar's channel is held, and the
  // port's next commit and walk must wait for them to be linked.
  task automatic held_inserts(int port);
    int unsigned list_frame;
    int waits_before;
    params_t values;
    list_frame = next_frame[port];
    values = fixed_params(4, 4, 0, 10);
    for (int index = 0; index < 3; index++) begin
      commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
      fire_frames[port][index].delete();
    end
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);

    // The first insert reaches the queue, the last two stay in the join.
    post(INSERT_SERVED, port, 0, list_frame);
    wait_port_drained(port);
    hold_channel = 1'b1;
    post(INSERT_SERVED, port, 1, list_frame);
    post(INSERT_SERVED, port, 2, list_frame);
    for (int index = 0; index < 3; index++) apply_clear(port, index);
    wait_port_posted(port);
    if (!inserts_held[port]) fail("the join holds no insert of the port");

    // A deactivation of the Alloc-ID whose insert is held, then the walk of its new slot
    waits_before = held_waits;
    fork
      commit_op(COMMIT_DEACTIVATE, port, 2, next_frame[port], values);
      begin
        wait (commit.valid);
        for (int waited = 0; waited < 40; waited++) begin
          @(negedge clk);
          if (commit.ready) fail("a commit started while an insert of its port was in the join");
        end
        hold_channel = 1'b0;
      end
    join
    if (held_waits - waits_before < 40) fail("the commit did not wait for the held inserts");

    hold_channel = 1'b1;
    post(INSERT_SI_MIN, port, 1, list_frame);
    wait_port_posted(port);
    waits_before = held_waits;
    fork
      walk_frames(port, next_frame[port], 1);
      begin
        wait (walk.valid);
        for (int waited = 0; waited < 40; waited++) begin
          @(negedge clk);
          if (walk.ready) fail("a walk started while an insert of its port was in the join");
        end
        hold_channel = 1'b0;
      end
    join
    if (held_waits - waits_before < 40) fail("the walk did not wait for the held insert");
    next_frame[port] = sgn_cal_model::wrap(next_frame[port] + 1);

    for (int frame = 0; frame < 8; frame++) tick(port, 1, 0, 100, 0, 0);
    if (fire_frames[port][2].size() != 1)
      fail("a deactivated Alloc-ID fired after its held insert");
    for (int index = 0; index < 2; index++) begin
      commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
    end
    wait_quiet();
  endtask

  // Lookups of the fixed pass: a table that fills, the fields written by served inserts, a modify
  // and a deactivation of due events, and the node rewrite of a modify of a linked event.
  task automatic node_lookups(int port, int other);
    int unsigned list_frame[2];
    int ports[2];
    int sizes[2];
    int refused_before;
    int reads_before;
    int misses_before;
    int hits_before;
    int overflow;
    int indices[$];
    params_t values;
    ports = '{port, other};
    sizes = '{FILL_FIRST, FILL_SECOND};
    overflow = FILL_FIRST + FILL_SECOND - sgn_cal_pkg::DUE_DEPTH;

    // Two ports walk more due events than the table holds
    wait_quiet();
    refused_before = model.table_full;
    misses_before = lookup_misses;
    values = fixed_params(8, 8, 0, 10);
    foreach (ports[which]) begin
      list_frame[which] = next_frame[ports[which]];
      for (int index = 0; index < sizes[which]; index++) begin
        values.fixed_service = random_service(1'b1);
        values.fixed_service.served = 1'b1;
        commit_op(COMMIT_ACTIVATE, ports[which], index, list_frame[which], values);
      end
    end
    foreach (ports[which]) begin
      walk_frames(ports[which], list_frame[which], 1);
      next_frame[ports[which]] = sgn_cal_model::wrap(list_frame[which] + 1);
    end
    if (model.table_full - refused_before < overflow) begin
      fail($sformatf(
           "%0d walked nodes found the table full, expected %0d",
           model.table_full - refused_before,
           overflow
           ));
    end
    if (lookup_misses - misses_before < overflow) fail("lookups did not miss the refused nodes");

    // Served inserts bring new fields, and those of the refused nodes read their nodes again.
    reads_before = node_reads;
    foreach (ports[which]) begin
      for (int index = 0; index < sizes[which]; index++) begin
        params[ports[which]][index].fixed_service = random_service(1'b1);
      end
      job(ports[which], list_frame[which], 100, 0, 0);
    end
    wait_quiet();
    if (node_reads - reads_before < overflow) begin
      fail($sformatf(
           "%0d inserts read their nodes after the table filled", node_reads - reads_before));
    end

    // The walk 8 frames on hits with the fields of the inserts
    hits_before = lookup_hits;
    for (int frame = 0; frame < 7; frame++) tick(port, 1, 0, 100, 0, 0);
    list_frame[0] = next_frame[port];
    walk_frames(port, list_frame[0], 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame[0] + 1);
    if (lookup_hits - hits_before < FILL_FIRST / 2) fail("too few hits after served inserts");

    // A modify and a deactivation of due events forget their nodes
    misses_before = lookup_misses;
    values = params[port][0];
    values.fixed_service = random_service(1'b1);
    values.fixed_service.served = 1'b1;
    commit_op(COMMIT_MODIFY, port, 0, next_frame[port], values);
    commit_op(COMMIT_DEACTIVATE, port, 1, next_frame[port], values);
    lookup_nodes(port, '{0, 1});
    if (lookup_misses - misses_before != 2) fail("a modified or deactivated due node still hit");
    job(port, list_frame[0], 100, 0, 0);

    // Modifies of linked events: in place, moved, and no longer served
    wait_port_drained(port);
    for (int index = 2; index < 12; index++) begin
      values = params[port][index];
      values.fixed_service = random_service(1'b1);
      values.fixed_service.served = index != 11;
      if (index == 10) values.offset = 5;
      commit_op(COMMIT_MODIFY, port, index, next_frame[port], values);
    end
    hits_before   = lookup_hits;
    misses_before = lookup_misses;
    for (int frame = 0; frame < 8; frame++) tick(port, 1, 0, 100, 0, 0);
    if ((lookup_hits - hits_before < 9) || (lookup_misses - misses_before < 1)) begin
      fail("modified linked nodes gave too few hits or no miss");
    end

    foreach (ports[which]) begin
      for (int index = 0; index < sizes[which]; index++) begin
        if (params[ports[which]][index].active) begin
          commit_op(COMMIT_DEACTIVATE, ports[which], index, next_frame[ports[which]], values);
        end
      end
    end
    wait_quiet();
  endtask

  // The walks that follow an SImin insert, and the one frame where its event must fire, or none
  // when the event is dead
  task automatic walk_min_event(int port, int index, int unsigned target, bit dead);
    min_fire_frames[port][index].delete();
    for (int frame = 0; frame < MIN_INTERVAL; frame++) tick(port, 1, 0, 100, 0, 0);
    if (dead) begin
      if (min_fire_frames[port][index].size() != 0) begin
        fail($sformatf("dead SImin event of port %0d Alloc-ID %0d set an eligible bit at frame %0d",
                       port, index, min_fire_frames[port][index][0]));
      end
    end else if ((min_fire_frames[port][index].size() != 1)
        || (min_fire_frames[port][index][0] != int'(target))) begin
      fail($sformatf(
           "SImin event of port %0d Alloc-ID %0d set %0d eligible bits, expected one at frame %0d",
           port,
           index,
           min_fire_frames[port][index].size(),
           target
           ));
    end
  endtask

  // An SImin event posted a gap of walks after the previous one left its list. The insert must
  // link a new event even after 2^15 walked slots, when the stamp of the old node compares as
  // ahead of the port's count again. The previous event fires, or it is found dead after a
  // deactivation, in which case the gap walks a whole wheel per tick and the Alloc-ID is then
  // activated again.
  task automatic min_after_gap(int port, int index, int gap, bit dead);
    int unsigned list_frame;
    int unsigned target;
    int updates_before;
    bit relinked;
    params_t values;
    values = fixed_params(WHEEL_SLOTS, WHEEL_SLOTS, 0, 10);
    values.service = SVC_BEST_EFFORT;
    values.si_min = MIN_INTERVAL;
    list_frame = next_frame[port];
    commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);

    // First event
    tick(port, 1, 0, 100, 0, 0);
    post(INSERT_SI_MIN, port, index, list_frame);
    target = sgn_cal_model::wrap(list_frame + MIN_INTERVAL);
    // The insert reaches the calendar ahead of the deactivation, so the event dies linked.
    if (dead) begin
      wait_port_posted(port);
      commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
    end
    walk_min_event(port, index, target, dead);

    // Gap, with only the SImax service of the Alloc-ID when it stays active
    for (int walked = 0; walked < gap; walked++) tick(port, dead ? WHEEL_SLOTS : 1, 0, 100, 0, 0);
    if (dead) begin
      commit_op(COMMIT_ACTIVATE, port, index, next_frame[port], values);
      tick(port, 1, 0, 100, 0, 0);
    end

    // Second event
    list_frame = sgn_cal_model::wrap(next_frame[port] - 1);
    target = sgn_cal_model::wrap(list_frame + MIN_INTERVAL);
    relinked = model.allocs[port][index].min_linked;
    updates_before = min_updates[port][index];
    post(INSERT_SI_MIN, port, index, list_frame);
    if (!model.allocs[port][index].min_linked || (model.allocs[port][index].min_frame != target))
    begin
      fail($sformatf(
           "model holds the SImin event of port %0d Alloc-ID %0d at frame %0d, expected %0d",
           port,
           index,
           model.allocs[port][index].min_frame,
           target
           ));
    end
    $display("tb_cal: SImin insert of port %0d Alloc-ID %0d in list %0d, %0d walks after its %s",
             port, index, list_frame, gap, dead ? "dead event" : "fire");
    wait_port_drained(port);
    if ((min_updates[port][index] != updates_before) != relinked) begin
      fail($sformatf(
           "SImin insert of port %0d Alloc-ID %0d %0d walks after its last event %s",
           port,
           index,
           gap,
           relinked ? "was linked anew, expected to retarget its linked event" :
               $sformatf("retargeted a linked event, expected a link at frame %0d", target)
           ));
    end
    walk_min_event(port, index, target, 1'b0);
    commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
    wait_quiet();
  endtask

  // An SImax event left due by skipped jobs while the port walks a whole wheel per tick, more
  // than 2^15 slots in all, then served. Its next event must fire OFFSET frames after the list.
  task automatic max_due_after_gap(int port, int index, int gap);
    int unsigned list_frame;
    int unsigned target;
    params_t values;
    values = fixed_params(8, 8, 0, 10);
    list_frame = next_frame[port];
    commit_op(COMMIT_ACTIVATE, port, index, list_frame, values);
    tick(port, 1, 0, 0, 0, 0);
    for (int walked = 0; walked < gap; walked++) tick(port, WHEEL_SLOTS, 0, 0, 0, 0);

    // Served by the first job that runs
    tick(port, 1, 0, 100, 0, 0);
    target = sgn_cal_model::wrap(next_frame[port] - 1 + values.offset);
    $display("tb_cal: SImax event of port %0d Alloc-ID %0d served in list %0d after %0d skipped jobs",
             port, index, sgn_cal_model::wrap(next_frame[port] - 1), gap + 1);
    fire_frames[port][index].delete();
    for (int frame = 0; frame < values.offset; frame++) tick(port, 1, 0, 0, 0, 0);
    if ((fire_frames[port][index].size() != 1) || (fire_frames[port][index][0] != int'(target)))
    begin
      fail($sformatf("served SImax event of port %0d Alloc-ID %0d fired %0d times, expected once at frame %0d",
                     port, index, fire_frames[port][index].size(), target));
    end
    commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
    wait_quiet();
  endtask

  // A tick past the wheel, walked as the sequencer walks it: every slot but that of the list
  // frame before the commit, then the list frame. Events served WHEEL_SLOTS frames before the
  // list frame are still linked in its slot at the commit, which deactivates one of them and
  // moves another.
  task automatic jump_commit(int port, int first);
    int unsigned list_frame;
    params_t values;
    params_t moved;
    values = fixed_params(8, 8, 0, 10);
    for (int index = first; index < first + 3; index++) begin
      commit_op(COMMIT_ACTIVATE, port, index, next_frame[port], values);
    end
    tick(port, 1, 0, 100, 0, 0);
    wait_port_drained(port);

    list_frame = sgn_cal_model::wrap(next_frame[port] - 1 + values.offset + WHEEL_SLOTS);
    walk_frames(port, list_frame - WHEEL_SLOTS + 1, WHEEL_SLOTS - 1);
    commit_op(COMMIT_DEACTIVATE, port, first + 1, list_frame, values);
    moved = values;
    moved.offset = 4;
    commit_op(COMMIT_MODIFY, port, first + 2, list_frame, moved);
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);
    job(port, list_frame, 100, 0, 0);
    for (int frame = 0; frame < 10; frame++) tick(port, 1, 0, 100, 0, 0);
    commit_op(COMMIT_DEACTIVATE, port, first, next_frame[port], values);
    commit_op(COMMIT_DEACTIVATE, port, first + 2, next_frame[port], moved);
    tick(port, 1, 0, 100, 0, 0);
    wait_quiet();
  endtask

  // An SImin event found by a tick numbered 2^15 - 1 frames behind its new target. It is linked
  // again in the slot of that target, so the modify of the commit between the two walks must
  // find it live and leave the eligible bit clear, and the next SImin insert must retarget it.
  task automatic behind_relink(int port, int index);
    int unsigned first_frame;
    int unsigned target;
    int unsigned list_frame;
    params_t values;
    values = fixed_params(WHEEL_SLOTS, WHEEL_SLOTS, 0, 10);
    values.service = SVC_BEST_EFFORT;
    values.si_min = MIN_INTERVAL;
    commit_op(COMMIT_ACTIVATE, port, index, next_frame[port], values);
    tick(port, 1, 0, 100, 0, 0);
    first_frame = sgn_cal_model::wrap(next_frame[port] - 1);
    post(INSERT_SI_MIN, port, index, first_frame);
    tick(port, 1, 0, 100, 0, 0);
    tick(port, 1, 0, 100, 0, 0);
    post(INSERT_SI_MIN, port, index, first_frame + 2);
    wait_port_drained(port);

    target = sgn_cal_model::wrap(first_frame + 2 + MIN_INTERVAL);
    list_frame = sgn_cal_model::wrap(target - 16'h7FFF);
    walk_frames(port, list_frame - WHEEL_SLOTS + 1, WHEEL_SLOTS - 1);
    commit_op(COMMIT_MODIFY, port, index, list_frame, values);
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);
    post(INSERT_SI_MIN, port, index, list_frame);
    wait_port_drained(port);
    for (int frame = 0; frame < WHEEL_SLOTS + MIN_INTERVAL; frame++) tick(port, 1, 0, 100, 0, 0);
    commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], values);
    wait_quiet();
  endtask

  // SImin events found by a tick numbered far behind, each at a walked frame that is not before
  // its target although the target is ahead of the list frame. The first is walked exactly 2^15
  // frames before its target, and the second 2^15 + 2 frames before it, early in the walk, with
  // its target in a slot still to be walked. Both must fire in the catch-up walk.
  task automatic behind_fire(int port, int first);
    int unsigned served;
    int unsigned list_frame;
    params_t values;
    values = fixed_params(WHEEL_SLOTS, WHEEL_SLOTS, 0, 10);
    values.service = SVC_BEST_EFFORT;
    values.si_min = MIN_INTERVAL;
    commit_op(COMMIT_ACTIVATE, port, first, next_frame[port], values);
    commit_op(COMMIT_ACTIVATE, port, first + 1, next_frame[port], values);
    tick(port, 1, 0, 100, 0, 0);

    // The second event stays linked in its first slot and takes a target two frames on.
    served = sgn_cal_model::wrap(next_frame[port] - 1);
    post(INSERT_SI_MIN, port, first + 1, served);
    tick(port, 1, 0, 100, 0, 0);
    tick(port, 1, 0, 100, 0, 0);
    post(INSERT_SI_MIN, port, first, served + 2);
    post(INSERT_SI_MIN, port, first + 1, served + 2);
    wait_port_drained(port);

    list_frame = sgn_cal_model::wrap(served + MIN_INTERVAL - 16'h8000 - 100 + WHEEL_SLOTS - 1);
    walk_frames(port, list_frame - WHEEL_SLOTS + 1, WHEEL_SLOTS - 1);
    if (model.allocs[port][first].min_linked || model.allocs[port][first+1].min_linked) begin
      fail($sformatf("model kept an SImin event of port %0d linked after the catch-up walk", port));
    end
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);
    for (int frame = 0; frame < 2 * MIN_INTERVAL; frame++) tick(port, 1, 0, 100, 0, 0);
    commit_op(COMMIT_DEACTIVATE, port, first, next_frame[port], values);
    commit_op(COMMIT_DEACTIVATE, port, first + 1, next_frame[port], values);
    wait_quiet();
  endtask

  // Two SImax events left due by skipped jobs for 2^15 + 1 frames, so that their deadline reads
  // as after the list frame again. The one served and the one carried must each count a miss.
  task automatic due_expired(int port, int first);
    int unsigned list_frame;
    int misses_before;
    params_t values;
    values = fixed_params(8, 8, 0, 10);
    commit_op(COMMIT_ACTIVATE, port, first, next_frame[port], values);
    commit_op(COMMIT_ACTIVATE, port, first + 1, next_frame[port], values);
    tick(port, 1, 0, 0, 0, 0);
    for (int walked = 0; walked < 32; walked++) tick(port, WHEEL_SLOTS, 0, 0, 0, 0);

    list_frame = next_frame[port];
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);
    misses_before = model.miss_total[port];
    post(INSERT_SERVED, port, first, list_frame);
    post(INSERT_CARRY, port, first + 1, list_frame);
    if (model.miss_total[port] != misses_before + 2) fail("model counted no miss for an aged event");
    apply_clear(port, first);
    apply_clear(port, first + 1);
    for (int frame = 0; frame < 10; frame++) tick(port, 1, 0, 100, 0, 0);
    commit_op(COMMIT_DEACTIVATE, port, first, next_frame[port], values);
    commit_op(COMMIT_DEACTIVATE, port, first + 1, next_frame[port], values);
    wait_quiet();
  endtask

  // An SImax event carried across a jump of about 2^15 frames keeps its previous service, which
  // then reads as 32,664 frames ahead of the list frame. A modify of its offset counts that
  // service as long past, so it counts a miss and moves the event to the list frame, where it
  // must fire and be served.
  task automatic modify_far(int port, int index);
    int unsigned activated;
    int unsigned list_frame;
    params_t values;
    params_t moved;
    values = fixed_params(8, 8, 0, 10);
    activated = next_frame[port];
    commit_op(COMMIT_ACTIVATE, port, index, activated, values);
    tick(port, 1, 0, 0, 100, 0);
    wait_port_drained(port);

    list_frame = sgn_cal_model::wrap(activated - values.offset + 4 - 1 - (16'h8000 - 100));
    walk_frames(port, list_frame - WHEEL_SLOTS + 1, WHEEL_SLOTS - 1);
    walk_frames(port, list_frame, 1);
    next_frame[port] = sgn_cal_model::wrap(list_frame + 1);
    job(port, list_frame, 0, 100, 0);
    wait_port_drained(port);
    moved = values;
    moved.offset = 4;
    commit_op(COMMIT_MODIFY, port, index, next_frame[port], moved);
    for (int frame = 0; frame < WHEEL_SLOTS + 8; frame++) tick(port, 1, 0, 100, 0, 0);
    commit_op(COMMIT_DEACTIVATE, port, index, next_frame[port], moved);
    wait_quiet();
  endtask

  // A commit after a tick that repeats the last number places an event in the slot just walked,
  // where it waits a whole turn, and a deactivation before then must unlink it.
  task automatic repeat_commit(int port, int first);
    int unsigned list_frame;
    params_t values;
    values = fixed_params(8, 8, 0, 10);
    tick(port, 1, 0, 100, 0, 0);
    list_frame = sgn_cal_model::wrap(next_frame[port] - 1);
    commit_op(COMMIT_ACTIVATE, port, first, list_frame, values);
    commit_op(COMMIT_ACTIVATE, port, first + 1, list_frame, values);
    tick(port, 1, 0, 100, 0, 0);
    tick(port, 1, 0, 100, 0, 0);
    commit_op(COMMIT_DEACTIVATE, port, first, next_frame[port], values);
    for (int frame = 0; frame < WHEEL_SLOTS + 2; frame++) tick(port, 1, 0, 100, 0, 0);
    commit_op(COMMIT_DEACTIVATE, port, first + 1, next_frame[port], values);
    wait_quiet();
  endtask

  // Random ticks over every port, with catch-up walks now and then.
  task automatic random_traffic(int ticks, int catchup_percent);
    for (int step = 0; step < ticks; step++) begin
      int port;
      int unsigned count;
      if ((step % 500) == 0) stat_ready_percent = ($urandom_range(2, 0) == 0) ? 5 : 70;
      port  = $urandom_range(NUM_PORTS - 1, 0);
      count = 1;
      if ($urandom_range(99, 0) < catchup_percent) begin
        count = ($urandom_range(19, 0) == 0) ? WHEEL_SLOTS + 1 : $urandom_range(12, 3);
      end
      if ($urandom_range(49, 0) == 0) begin
        wait_port_drained(port);
        set_budget(port, $urandom_range(6000, 200));
      end
      tick(port, count, $urandom_range(3, 0), $urandom_range(90, 50), 20, 40);
    end
  endtask

  // A reset while a walk runs and inserts wait, with requests waiting when it ends.
  task automatic reset_in_traffic(int port);
    int waited;
    for (int frame = 0; frame < 6; frame++) tick(port, 1, 3, 100, 0, 100);
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (other != port) job(other, next_frame[other], 100, 0, 100);
    end
    settle();
    walk.valid = 1'b1;
    walk.port = PORT_W'(port);
    walk.first_frame = FRAME_W'(next_frame[port]);
    walk.count = CATCHUP_W'(WHEEL_SLOTS);
    expect_bits = 1'b1;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > OP_TIMEOUT) fail("walk never accepted");
    end while (!walk.ready);
    wait_cycles($urandom_range(200, 2));
    apply_reset(3);

    // Requests are presented in the first cycle after the reset.
    for (int other = 0; other < NUM_PORTS; other++) next_frame[other] = 7 + other * 100;
    post(INSERT_SI_MIN, (port + 2) % NUM_PORTS, 3, 7);
    fork
      wait_init();
      walk_frames(port, next_frame[port], 1, 1'b1);
      commit_op(COMMIT_ACTIVATE, (port + 1) % NUM_PORTS, 5, next_frame[(port+1)%NUM_PORTS],
                fixed_params(4, 4, 0, 10), 1'b1);
    join
    next_frame[port]++;
  endtask

  // TEST SEQUENCE
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "tb_cal";
    $display("tb_cal: seed %0d", sgn_unit_pkg::seed_random());
    model = new();
    rst_n = 1'b0;
    expect_bits = 1'b0;
    insert_burst = 1'b0;
    hold_channel = 1'b0;
    stat_ready_percent = 70;
    insert_gap_percent = 30;
    walk.valid = 1'b0;
    commit.valid = 1'b0;
    node.req_valid = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg.port_cfg[port] = '0;
      set_budget(port, 5000);
      next_frame[port] = 32'hFFF0 - port * 37;
    end
    cfg.init_done = 1'b0;

    // Requests wait at the end of the first reset, and a second reset cuts the sweep short.
    wait_cycles(3);
    settle();
    rst_n = 1'b1;
    wait_cycles(100);
    apply_reset(2);
    fork
      wait_init();
      walk_frames(0, next_frame[0], 1, 1'b1);
    join
    next_frame[0]++;
    cfg.init_done = 1'b1;

    // Cases of long gaps and jumps, one per test
    if (test != "tb_cal") begin
      case (test)
        "tb_cal_simin_short": min_after_gap(2, 9, SHORT_GAP, 1'b0);
        "tb_cal_simin_long": min_after_gap(2, 9, LONG_GAP, 1'b0);
        "tb_cal_simin_dead": min_after_gap(2, 9, DEAD_GAP, 1'b1);
        "tb_cal_simax_skipped": max_due_after_gap(2, 9, DEAD_GAP);
        "tb_cal_jump_commit": jump_commit(3, 20);
        "tb_cal_behind_relink": behind_relink(4, 7);
        "tb_cal_behind_fire": behind_fire(4, 40);
        "tb_cal_due_expired": due_expired(5, 50);
        "tb_cal_modify_far": modify_far(5, 11);
        "tb_cal_repeat_commit": repeat_commit(6, 30);
        default: fail($sformatf("no test %s", test));
      endcase
      $display("tb_cal: %0d walks, %0d commits, %0d inserts", walks_done, commits_done,
               inserts_posted);
      $display("TEST PASSED: %s", test);
      $finish;
    end

    walk_frames(1, next_frame[1], WHEEL_SLOTS);
    next_frame[1] = sgn_cal_model::wrap(next_frame[1] + WHEEL_SLOTS);

    full_slot(0, 1);
    drain_rate(6);
    interval_edges(2);
    booking_race(3);
    commit_races(4);
    insert_runs(5, 6);
    held_inserts(7);
    node_lookups(0, 1);
    random_traffic(3000, 3);
    wait_quiet();
    for (int port = 0; port < NUM_PORTS; port++) read_port_bytes(port, 10);
    for (int round = 0; round < 3; round++) begin
      reset_in_traffic((5 + 3 * round) % NUM_PORTS);
      random_traffic(1500, 3);
      wait_quiet();
    end

    for (int port = 0; port < NUM_PORTS; port++) read_port_bytes(port, 5);
    if (model.merges.size() != 0) fail($sformatf("%0d node-byte merges never handed over", model.merges.size()));
    $display("tb_cal: %0d node-byte merges, %0d statistics reads (%0d held back), %0d inserts kept their node's bytes",
             merges_checked, reads_checked, reads_held, model.kept_bytes);
    if ((merges_checked < 20) || (reads_checked < 100) || (reads_held < 20) || (model.kept_bytes < 100))
      fail("too few node-byte merges, statistics reads or kept bytes");
    for (int port = 0; port < NUM_PORTS; port++) budget_total += budget_errors[port];
    if (budget_total < 100) fail($sformatf("only %0d placements went over budget", budget_total));
    if (catchup_walks < 20) fail("too few catch-up walks");
    if (relinked_min < 20) fail("too few SImin events given a new target while linked");
    if (miss_events < 10) fail("too few misses");
    if ((model.first_fits < 100) || (model.later_fits < 100) || (model.least_booked < 100)) begin
      fail($sformatf(
           "placements: %0d first fits, %0d later fits, %0d least booked",
           model.first_fits,
           model.later_fits,
           model.least_booked
           ));
    end
    if ((head_hits < 1000) || (head_evictions < 1000)) fail("too few word cache hits or evictions");
    if ((walked_takes < 1000) || (node_reads < 100) || (cached_words < 1000)) begin
      fail($sformatf(
           "%0d inserts took walked nodes, %0d read them, %0d slot words not read",
           walked_takes,
           node_reads,
           cached_words
           ));
    end
    if (walk_relinks < 20) fail("too few SImin events carried on by a walk");
    if ((lookup_hits < 1000) || (lookup_misses < 1000) || (model.table_full < 100)
        || (lookups_during_walks < 100)) begin
      fail($sformatf(
           "lookups: %0d hits, %0d misses, %0d during walks, %0d walked nodes found the table full",
           lookup_hits,
           lookup_misses,
           lookups_during_walks,
           model.table_full
           ));
    end
    if ((chained_links < 1000) || (tail_rewrites < 1000)) begin
      fail($sformatf("%0d chained links, %0d old tails rewritten", chained_links, tail_rewrites));
    end
    if ((unlink_middle < 20) || (unlink_end < 20))
      fail("too few unlinks inside and at the ends of lists");
    if (queue_full_cycles == 0) fail("the insert queue never filled");
    if ((tier_sets[0] < 20) || (tier_sets[1] < 20) || (activation_sets < 20) || (retiered < 10)
        || (modify_moves < 20))
    begin
      fail($sformatf(
           "tiers: %0d/%0d walk sets, %0d activation sets, %0d tier changes of linked events, %0d modify sets",
           tier_sets[0],
           tier_sets[1],
           activation_sets,
           retiered,
           modify_moves
           ));
    end
    $display("tb_cal: placements %0d first, %0d later, %0d least booked", model.first_fits,
             model.later_fits, model.least_booked);
    $display("tb_cal: word cache %0d hits, %0d evictions", head_hits, head_evictions);
    $display("tb_cal: %0d placements over budget", budget_total);
    $display("tb_cal: %0d inserts took walked nodes, %0d read them, %0d slot words not read",
             walked_takes, node_reads, cached_words);
    $display(
        "tb_cal: node lookups %0d hits, %0d misses, %0d undecided, %0d during walks, %0d nodes found the table full",
        lookup_hits, lookup_misses, lookups_undecided, lookups_during_walks, model.table_full);
    $display("tb_cal: %0d SImax links chained to the held node, %0d old tails rewritten",
             chained_links, tail_rewrites);
    $display(
        "tb_cal: eligible bits set by walks %0d/%0d (non-assured/best effort), %0d by activations, %0d tier changes of linked events, %0d modify sets",
        tier_sets[0], tier_sets[1], activation_sets, retiered, modify_moves);
    $display(
        "tb_cal: %0d SImin carried on, %0d unlinks inside and %0d at an end, %0d catch-up walks",
        walk_relinks, unlink_middle, unlink_end, catchup_walks);
    $display("tb_cal: %0d walks, %0d commits, %0d inserts, %0d misses, longest walk %0d cycles",
             walks_done, commits_done, inserts_posted, miss_events, longest_walk);
    $display("TEST PASSED: tb_cal");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
