// USAGE RECORD
typedef struct {
  bit [ALLOC_W-1:0] alloc_id;
  bit [BYTES_W-1:0] used;
  bit [BYTES_W-1:0] idle;
  bit [FRAME_W-1:0] frame;
} usage_item_t;

// FRAMER
class sgn_framer;
  int unsigned port;
  virtual sgn_port_if vif;
  sgn_ref_model model;
  sgn_scoreboard scoreboard;

  // TICKS
  bit ticking;
  bit tick_high;
  int unsigned period = 30_000;
  longint unsigned next_tick_cycle;
  longint unsigned last_tick_cycle;
  bit [FRAME_W-1:0] next_frame;
  bit [FRAME_W-1:0] last_frame;
  int unsigned drop_ticks;  // ticks left out, as when one is lost on the line
  int unsigned ticks_sent;
  int unsigned ticks_taken;
  int unsigned ticks_dropped;
  event tick_sent;  // also for a tick left out

  // GRANT STREAM
  int unsigned ready_percent = 100;
  bit stopped;
  bit ready_now;
  sgn_grant_list current;
  int unsigned lists_received;
  bit holding;
  bit [GRANT_TDATA_W-1:0] held_data;
  bit held_last;
  bit [GRANT_TUSER_W-1:0] held_user;

  // USAGE LOOP
  bit usage_enable;
  int unsigned loop_delay;  // frames from a list to its usage records
  usage_item_t usage_queue[$];
  bit usage_valid;
  bit usage_driven;
  int unsigned usage_offered;
  int unsigned usage_taken;

  function new(int unsigned port, virtual sgn_port_if vif, sgn_ref_model model, sgn_scoreboard scoreboard);
    this.port = port;
    this.vif = vif;
    this.model = model;
    this.scoreboard = scoreboard;
  endfunction

  // Starts ticking: the first tick reaches the block at first_cycle.
  function void start_ticks(longint unsigned first_cycle, bit [FRAME_W-1:0] first_frame, int unsigned period);
    this.period = period;
    next_tick_cycle = first_cycle;
    next_frame = first_frame;
    ticking = 1;
  endfunction

  // A list cut by a reset is dropped without a check.
  function void reset();
    ticking = 0;
    stopped = 0;
    current = null;
    holding = 0;
    usage_queue.delete();
    usage_valid = 0;
    usage_driven = 0;
    tick_high = 0;
    vif.usg_valid <= 1'b0;
    vif.tick_valid <= 1'b0;
  endfunction

  function void drive_idle();
    vif.tick_valid <= 1'b0;
    vif.tick_frame <= '0;
    vif.rpt_valid <= 1'b0;
    vif.rpt_alloc_id <= '0;
    vif.rpt_bytes <= '0;
    vif.rpt_frame <= '0;
    vif.usg_valid <= 1'b0;
    vif.gnt_tready <= 1'b0;
    ready_now = 0;
    tick_high = 0;
    usage_driven = 0;
  endfunction

  // A framer of its own thread; the environment instead steps all of them from one.
  task run();
    drive_idle();
    forever begin
      @(vif.cb);
      step(vif.cb.cycle);
    end
  endtask

  // One clock edge
  function void step(longint unsigned cycle);
    drive_tick(cycle);
    take_beat(cycle);
    drive_usage();
  endfunction

  // TICKS
  // A value driven after edge c is seen by the block at edge c + 1.
  function void drive_tick(longint unsigned cycle);
    if (tick_high) begin
      vif.tick_valid <= 1'b0;
      tick_high = 0;
    end
    if (!ticking || cycle + 1 != next_tick_cycle) return;
    if (drop_ticks > 0) begin
      drop_ticks--;
      ticks_dropped++;
      -> tick_sent;
    end else begin
      vif.tick_valid <= 1'b1;
      vif.tick_frame <= next_frame;
      tick_high = 1;
      last_tick_cycle = next_tick_cycle;
      last_frame = next_frame;
      ticks_sent++;
      -> tick_sent;
      if (model.tick(port, next_frame, next_tick_cycle)) begin
        ticks_taken++;
        scoreboard.tick_taken(port, next_frame + 1'b1);
      end
    end
    next_tick_cycle += period;
    next_frame++;
  endfunction

  // GRANT STREAM
  function void take_beat(longint unsigned cycle);
    bit [GRANT_TUSER_W-1:0] user;
    grant_record_t record;
    bit ready_next;

    // A beat offered and not taken must not change
    if (holding) begin
      if (!vif.cb.gnt_tvalid || vif.cb.gnt_tdata != held_data || vif.cb.gnt_tlast != held_last ||
          vif.cb.gnt_tuser != held_user)
        scoreboard.fail($sformatf("port %0d cycle %0d: grant beat changed or withdrawn before it was taken", port,
                                  cycle));
    end
    holding = vif.cb.gnt_tvalid && !ready_now;
    held_data = vif.cb.gnt_tdata;
    held_last = vif.cb.gnt_tlast;
    held_user = vif.cb.gnt_tuser;

    if (vif.cb.gnt_tvalid && current == null) begin
      current = new(port);
      current.first_valid_cycle = cycle;
      user = vif.cb.gnt_tuser;
      current.frame = user[FRAME_W-1:0];
      current.late = user[FRAME_W];
    end

    if (vif.cb.gnt_tvalid && ready_now) begin
      user = vif.cb.gnt_tuser;
      record = grant_record_t'(vif.cb.gnt_tdata);
      if (user != {current.late, current.frame})
        scoreboard.fail($sformatf("port %0d frame %0d: TUSER changed to 0x%05h inside a list", port, current.frame,
                                  user));
      current.records.push_back(record);
      if (vif.cb.gnt_tlast) begin
        current.last_cycle = cycle;
        current.empty_marker = (current.records[0].kind == REC_EMPTY);
        lists_received++;
        if (usage_enable && !current.empty_marker) queue_usage(current);
        scoreboard.check_list(current);
        current = null;
      end
    end

    ready_next = !stopped && (ready_percent >= 100 || $urandom_range(99) < ready_percent);
    if (ready_next != ready_now) vif.gnt_tready <= ready_next;
    ready_now = ready_next;
  endfunction

  function bit in_list();
    return current != null;
  endfunction

  // USAGE LOOP
  // Usage mirrors a full burst: every granted byte is used.
  function void queue_usage(sgn_grant_list list);
    foreach (list.records[i]) begin
      usage_item_t item;
      item.alloc_id = list.records[i].alloc_id;
      item.used = list.records[i].size;
      item.idle = '0;
      item.frame = list.frame;
      usage_queue.push_back(item);
    end
  endfunction

  function void drive_usage();
    bit presented;
    presented = 0;
    if (usage_valid && vif.cb.usg_ready) begin
      void'(usage_queue.pop_front());
      usage_taken++;
      usage_valid = 0;
    end
    if (!usage_valid && usage_queue.size() > 0 &&
        frame_at_or_before(usage_queue[0].frame + FRAME_W'(loop_delay), last_frame)) begin
      usage_valid = 1;
      usage_offered++;
      presented = 1;
    end
    if (usage_valid != usage_driven) vif.usg_valid <= usage_valid;
    usage_driven = usage_valid;
    if (presented) begin
      vif.usg_alloc_id <= usage_queue[0].alloc_id;
      vif.usg_used_bytes <= usage_queue[0].used;
      vif.usg_idle_bytes <= usage_queue[0].idle;
      vif.usg_frame <= usage_queue[0].frame;
    end
  endfunction
endclass
