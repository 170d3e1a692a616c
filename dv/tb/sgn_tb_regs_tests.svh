// REGISTER MAP VIEW
typedef enum {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_W1C,
  ACCESS_WC,
  ACCESS_WO
} reg_access_e;

typedef struct {
  string name;
  bit [AXI_ADDR_W-1:0] address;
  reg_access_e access;
  bit [AXI_DATA_W-1:0] reset_value;
  bit [AXI_DATA_W-1:0] mask;  // defined bits
  int unsigned limit;  // largest accepted value, 0 when any value is accepted
} reg_entry_t;

typedef struct {
  commit_op_e op;
  int unsigned local_index;
  context_t ctx;
  bit [FRAME_W-1:0] target;
} staged_t;

function automatic bit [AXI_DATA_W-1:0] field_mask(input int unsigned width);
  return (width >= AXI_DATA_W) ? '1 : AXI_DATA_W'((64'd1 << width) - 1);
endfunction

function automatic bit [AXI_DATA_W-1:0] strobe_merge(input bit [AXI_DATA_W-1:0] old_value,
                                                     input bit [AXI_DATA_W-1:0] data, input bit [3:0] strobe);
  bit [AXI_DATA_W-1:0] merged;
  merged = old_value;
  for (int unsigned i = 0; i < 4; i++) if (strobe[i]) merged[8*i+:8] = data[8*i+:8];
  return merged;
endfunction

// SHARED STEPS OF THE REGISTER, STAGING AND RESET TESTS
virtual class sgn_regs_test_base extends sgn_fixed_test;
  virtual sgn_ctrl_if ctrl;
  virtual sgn_axil_if axil;
  virtual sgn_port_if ports[NUM_PORTS];

  reg_entry_t map[$];
  bit [AXI_DATA_W-1:0] shadow[bit [AXI_ADDR_W-1:0]];
  int map_index[bit [AXI_ADDR_W-1:0]];

  // Reset and stream watch
  bit quiet_stream[NUM_PORTS];  // no beat until the port takes a tick
  int unsigned quiet_mark[NUM_PORTS];
  longint unsigned ready_first[NUM_PORTS];  // first cycle of rpt_ready or usg_ready since reset, 0 if none
  longint unsigned init_clear_edge;  // address cycle of the latest STATUS read that saw INIT_DONE clear
  longint unsigned reset_release_cycle;
  int unsigned resets_done;
  int unsigned reset_edges;  // edges that sampled rst_n low

  // Handshakes counted by the watch since the last reset
  int unsigned aw_taken;
  int unsigned w_taken;
  int unsigned b_taken;
  int unsigned ar_taken;
  int unsigned r_taken;

  function new(string name, sgn_env env);
    super.new(name, env);
    ctrl = env.ctrl;
    axil = env.axil;
    ports = env.port_vif;
    build_map();
    foreach (quiet_stream[p]) begin
      quiet_stream[p] = 0;
      quiet_mark[p] = 0;
    end
    foreach (ready_first[p]) ready_first[p] = 0;
    init_clear_edge = 0;
    reset_release_cycle = 0;
    resets_done = 0;
    reset_edges = 0;
  endfunction

  // MAP
  function void add(string name, bit [AXI_ADDR_W-1:0] address, reg_access_e access, bit [AXI_DATA_W-1:0] reset_value,
                    bit [AXI_DATA_W-1:0] mask, int unsigned limit = 0);
    reg_entry_t entry;
    entry.name = name;
    entry.address = address;
    entry.access = access;
    entry.reset_value = reset_value;
    entry.mask = mask;
    entry.limit = limit;
    map_index[address] = map.size();
    map.push_back(entry);
  endfunction

  function void build_map();
    map.delete();
    map_index.delete();
    add("ID", REG_ID, ACCESS_RO, BLOCK_ID, '1);
    add("STATUS", REG_STATUS, ACCESS_RO, 32'h1, 32'h3);  // value once the init sweep has ended
    add("PORT_ENABLE", REG_PORT_ENABLE, ACCESS_RW, 0, field_mask(NUM_PORTS));
    add("IRQ_STATUS", REG_IRQ_STATUS, ACCESS_RO, 0, field_mask(NUM_PORTS));
    add("IRQ_ENABLE", REG_IRQ_ENABLE, ACCESS_RW, 0, field_mask(NUM_PORTS));
    add("STAGE_WORD0", REG_STAGE_WORD0, ACCESS_RW, 0, '1);
    add("STAGE_WORD1", REG_STAGE_WORD0 + 16'h4, ACCESS_RW, 0, field_mask(BYTES_W + ONU_W));
    add("STAGE_WORD2", REG_STAGE_WORD0 + 16'h8, ACCESS_RW, 0, field_mask(2 * SI_W + RANGE_W));
    add("STAGE_WORD3", REG_STAGE_WORD0 + 16'hC, ACCESS_RW, 0, field_mask(SI_W + LOCAL_W));
    add("STAGE_WORD4", REG_STAGE_WORD0 + 16'h10, ACCESS_RW, 0, field_mask(BYTES_W));
    add("STAGE_CMD", REG_STAGE_CMD, ACCESS_WO, 0, '1);
    add("IND_CMD", REG_IND_CMD, ACCESS_WO, 0, '1);
    for (int unsigned i = 0; i < IND_WORDS; i++)
      add($sformatf("IND_DATA%0d", i), REG_IND_DATA0 + AXI_ADDR_W'(4 * i), ACCESS_RO, 0, '1);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      add($sformatf("CAPACITY[%0d]", p), port_reg(p, PREG_CAPACITY), ACCESS_RW, 32'(RESET_CAPACITY),
          field_mask(BYTES_W), MAX_CAPACITY);
      add($sformatf("GRANULE[%0d]", p), port_reg(p, PREG_GRANULE), ACCESS_RW, 0, field_mask(GRANULE_LOG_W),
          MAX_GRANULE_LOG);
      add($sformatf("CUTOFF[%0d]", p), port_reg(p, PREG_CUTOFF), ACCESS_RW, 32'(RESET_CUTOFF), field_mask(CYCLE_W));
      add($sformatf("DEADLINE[%0d]", p), port_reg(p, PREG_DEADLINE), ACCESS_RW, 32'(RESET_DEADLINE),
          field_mask(CYCLE_W));
      add($sformatf("MIN_GRANT[%0d]", p), port_reg(p, PREG_MIN_GRANT), ACCESS_RW, 32'(RESET_MIN_GRANT),
          field_mask(BYTES_W));
      add($sformatf("REPORT_BYTES[%0d]", p), port_reg(p, PREG_REPORT_BYTES), ACCESS_RW, 32'(RESET_REPORT_BYTES),
          field_mask(REPORT_BYTES_W));
      for (int unsigned i = 0; i < NUM_PROFILES; i++)
        add($sformatf("OVERHEAD%0d[%0d]", i, p), port_reg(p, PREG_OVERHEAD0 + 8'(4 * i)), ACCESS_RW, 0,
            field_mask(OVERHEAD_W));
      add($sformatf("GTD_BUDGET[%0d]", p), port_reg(p, PREG_GTD_BUDGET), ACCESS_RW, 32'(RESET_GTD_BUDGET),
          field_mask(BYTES_W));
      add($sformatf("LOOP_DELAY[%0d]", p), port_reg(p, PREG_LOOP_DELAY), ACCESS_RW, 0, field_mask(LOOP_DELAY_W));
      add($sformatf("SN_WINDOW[%0d]", p), port_reg(p, PREG_SN_WINDOW), ACCESS_RW, 0, field_mask(BYTES_W));
      add($sformatf("SN_PERIOD[%0d]", p), port_reg(p, PREG_SN_PERIOD), ACCESS_RW, 0, field_mask(FRAME_W));
      add($sformatf("RANGING_WINDOW[%0d]", p), port_reg(p, PREG_RANGING_WINDOW), ACCESS_RW, 0, field_mask(BYTES_W));
      add($sformatf("RANGING_PERIOD[%0d]", p), port_reg(p, PREG_RANGING_PERIOD), ACCESS_RW, 0, field_mask(FRAME_W));
      add($sformatf("FRAME[%0d]", p), port_reg(p, PREG_FRAME), ACCESS_RO, 0, field_mask(FRAME_W + 1));
      add($sformatf("STAGE[%0d]", p), port_reg(p, PREG_STAGE), ACCESS_RO, 0, 32'hFFFF_0000 | field_mask(SHADOW_CNT_W));
      add($sformatf("JOB_CYCLES[%0d]", p), port_reg(p, PREG_JOB_CYCLES), ACCESS_RO, 0, '1);
      add($sformatf("ERR_STATUS[%0d]", p), port_reg(p, PREG_ERR_STATUS), ACCESS_W1C, 0, field_mask(NUM_ERRS));
      add($sformatf("ERR_ENABLE[%0d]", p), port_reg(p, PREG_ERR_ENABLE), ACCESS_RW, 0, field_mask(NUM_ERRS));
      for (int unsigned c = 0; c < NUM_ERRS; c++)
        add($sformatf("ERR_COUNT%0d[%0d]", c, p), port_reg(p, PREG_ERR_COUNT0 + 8'(4 * c)), ACCESS_WC, 0,
            field_mask(ERR_COUNT_W));
    end
  endfunction

  function bit is_defined(bit [AXI_ADDR_W-1:0] address);
    return map_index.exists({address[AXI_ADDR_W-1:2], 2'b00});
  endfunction

  function void reset_shadow();
    shadow.delete();
    foreach (map[i]) shadow[map[i].address] = map[i].reset_value;
  endfunction

  // REGISTER CHECKS
  task expect_read(bit [AXI_ADDR_W-1:0] address, bit [AXI_DATA_W-1:0] expected, string what,
                   bit [1:0] response = AXI_OKAY);
    bit [AXI_DATA_W-1:0] data;
    env.read_reg(address, data, response);
    if (data !== expected)
      fail($sformatf("%s (0x%04h): expected 0x%08h, seen 0x%08h", what, address, expected, data));
  endtask

  task expect_entry(reg_entry_t entry, string when);
    expect_read(entry.address, shadow[entry.address], $sformatf("%s %s", entry.name, when));
  endtask

  task expect_map(string when);
    foreach (map[i]) expect_entry(map[i], when);
  endtask

  task wait_init_done(string when, longint unsigned limit = 40_000);
    bit [AXI_DATA_W-1:0] status;
    longint unsigned give_up;
    give_up = env.now() + limit;
    do begin
      env.read_reg(REG_STATUS, status);
      if (env.now() > give_up) begin
        fail($sformatf("STATUS.INIT_DONE still clear %0d cycles after reset (%s)", limit, when));
        return;
      end
    end while (!status[0]);
  endtask

  // WATCH
  // Every port of the block is sampled 10 ps before each rising edge, where it holds what that edge takes.
  // A cycle is in reset when its edge samples rst_n low, and every output checked here must then be low.
  // The stream readies must stay low up to the cycle after the sweep ends. A STATUS read cannot have
  // sampled INIT_DONE before its address was taken, so a read that saw it clear puts the end of the sweep
  // after that cycle, and no ready may be high up to one cycle later.
  task watch();
    bit b_waiting;
    bit r_waiting;
    bit [1:0] b_held;
    bit [AXI_DATA_W+1:0] r_held;
    bit status_read;
    longint unsigned ar_edge;
    longint unsigned released_edge;
    b_waiting = 0;
    r_waiting = 0;
    status_read = 0;
    ar_edge = 0;
    released_edge = 0;
    forever begin
      bit in_reset;
      bit aw_hs;
      bit w_hs;
      bit b_hs;
      bit ar_hs;
      bit r_hs;
      longint unsigned edge_cycle;
      @(ctrl.cb);
      // verilator lint_off ZERODLY
      #(CLOCK_PERIOD_PS - 10);
      // verilator lint_on ZERODLY
      edge_cycle = ctrl.cycle + 1;
      in_reset = (ctrl.rst_n === 1'b0);
      if (in_reset) reset_edges++;

      // AXI4-LITE
      if (in_reset && (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid))
        fail($sformatf("AXI4-Lite cycle %0d: awready %b wready %b arready %b bvalid %b rvalid %b while in reset",
                       edge_cycle, axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid));
      if (ctrl.rst_n !== 1'b1) begin
        aw_taken = 0;
        w_taken = 0;
        b_taken = 0;
        ar_taken = 0;
        r_taken = 0;
        b_waiting = 0;
        r_waiting = 0;
        status_read = 0;
        init_clear_edge = 0;
        released_edge = 0;
        foreach (ready_first[p]) ready_first[p] = 0;
      end else begin
        if (released_edge == 0) released_edge = edge_cycle;
        aw_hs = axil.awvalid && axil.awready;
        w_hs = axil.wvalid && axil.wready;
        b_hs = axil.bvalid && axil.bready;
        ar_hs = axil.arvalid && axil.arready;
        r_hs = axil.rvalid && axil.rready;

        // Responses only for accepted requests, held until taken
        if (axil.bvalid && !(aw_taken > b_taken && w_taken > b_taken))
          fail($sformatf("AXI4-Lite cycle %0d: bvalid with %0d addresses and %0d data beats for %0d responses",
                         edge_cycle, aw_taken, w_taken, b_taken));
        if (b_waiting && (!axil.bvalid || axil.bresp != b_held))
          fail($sformatf("AXI4-Lite cycle %0d: write response withdrawn or changed before bready", edge_cycle));
        if (axil.rvalid && !(ar_taken > r_taken))
          fail($sformatf("AXI4-Lite cycle %0d: rvalid with %0d addresses for %0d beats", edge_cycle, ar_taken,
                         r_taken));
        if (r_waiting && (!axil.rvalid || {axil.rresp, axil.rdata} != r_held))
          fail($sformatf("AXI4-Lite cycle %0d: read data withdrawn or changed before rready", edge_cycle));

        // One write and one read at a time
        if (aw_hs && aw_taken != b_taken + b_hs)
          fail($sformatf("AXI4-Lite cycle %0d: write address 0x%04h taken before the previous response",
                         edge_cycle, axil.awaddr));
        if (w_hs && w_taken != b_taken + b_hs)
          fail($sformatf("AXI4-Lite cycle %0d: write data taken before the previous response", edge_cycle));
        if (ar_hs && ar_taken != r_taken + r_hs)
          fail($sformatf("AXI4-Lite cycle %0d: read address 0x%04h taken before the previous read data",
                         edge_cycle, axil.araddr));

        // Sweep end as seen in STATUS
        if (r_hs && status_read && axil.rresp == AXI_OKAY && !axil.rdata[0]) begin
          if (ar_edge > init_clear_edge) init_clear_edge = ar_edge;
          for (int unsigned p = 0; p < NUM_PORTS; p++)
            if (ready_first[p] != 0 && ready_first[p] <= ar_edge + 1)
              fail($sformatf("port %0d cycle %0d: rpt_ready or usg_ready high, yet STATUS read at cycle %0d showed %s",
                             p, ready_first[p], ar_edge, "INIT_DONE clear"));
        end
        if (ar_hs) begin
          status_read = {axil.araddr[AXI_ADDR_W-1:2], 2'b00} == REG_STATUS;
          ar_edge = edge_cycle;
        end

        b_waiting = axil.bvalid && !axil.bready;
        b_held = axil.bresp;
        r_waiting = axil.rvalid && !axil.rready;
        r_held = {axil.rresp, axil.rdata};
        aw_taken += aw_hs;
        w_taken += w_hs;
        b_taken += b_hs;
        ar_taken += ar_hs;
        r_taken += r_hs;
      end

      // STREAMS
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (in_reset && (ports[p].gnt_tvalid || ports[p].rpt_ready || ports[p].usg_ready))
          fail($sformatf("port %0d cycle %0d: gnt_tvalid %b rpt_ready %b usg_ready %b while in reset", p,
                         edge_cycle, ports[p].gnt_tvalid, ports[p].rpt_ready, ports[p].usg_ready));
        if (!in_reset && ctrl.rst_n === 1'b1 && (ports[p].rpt_ready || ports[p].usg_ready)) begin
          if (ready_first[p] == 0) begin
            ready_first[p] = edge_cycle;
            if (p == 0 && init_clear_edge != 0)
              $display("INFO: port 0 ready at cycle %0d, %0d cycles after the last STATUS read with INIT_DONE clear",
                       edge_cycle, edge_cycle - init_clear_edge);
          end
          if (edge_cycle == released_edge)
            fail($sformatf("port %0d cycle %0d: rpt_ready %b usg_ready %b in the first cycle after reset", p,
                           edge_cycle, ports[p].rpt_ready, ports[p].usg_ready));
          if (init_clear_edge != 0 && edge_cycle <= init_clear_edge + 1)
            fail($sformatf("port %0d cycle %0d: rpt_ready %b usg_ready %b, yet STATUS read at cycle %0d showed %s", p,
                           edge_cycle, ports[p].rpt_ready, ports[p].usg_ready, init_clear_edge, "INIT_DONE clear"));
        end
        if (quiet_stream[p] && env.framer[p].ticks_taken != quiet_mark[p]) quiet_stream[p] = 0;
        if (quiet_stream[p] && !in_reset && ports[p].gnt_tvalid)
          fail($sformatf("port %0d cycle %0d: gnt_tvalid %0d cycles after reset with no tick taken since", p,
                         edge_cycle, edge_cycle - reset_release_cycle));
      end

      // INTERRUPT
      if (in_reset && ctrl.irq !== 1'b0) fail($sformatf("irq high at cycle %0d while in reset", edge_cycle));
    end
  endtask

  // Starts the framers and the watch, then resets the block without waiting for the sweep.
  task bring_up();
    env.axi.idle();
    fork
      env.run_ports();
      watch();
    join_none
    env.started = 1;
    env.reset_dut();
    reset_release_cycle = env.now();
    reset_shadow();
  endtask

  // RAW AXI4-LITE
  task raw_read_address(bit [AXI_ADDR_W-1:0] address, int unsigned delay);
    repeat (delay) @(axil.cb);
    axil.arvalid <= 1'b1;
    axil.araddr <= address;
    do @(axil.cb); while (!axil.cb.arready);
    axil.arvalid <= 1'b0;
  endtask

  task raw_take_read(int unsigned delay, output bit [AXI_DATA_W-1:0] data, output bit [1:0] response);
    repeat (delay) @(axil.cb);
    axil.rready <= 1'b1;
    do @(axil.cb); while (!axil.cb.rvalid);
    data = axil.cb.rdata;
    response = axil.cb.rresp;
    axil.rready <= 1'b0;
  endtask

  // Write with each channel started at its own delay from now.
  task raw_write(bit [AXI_ADDR_W-1:0] address, bit [AXI_DATA_W-1:0] data, bit [3:0] strobe, int unsigned delay_aw,
                 int unsigned delay_w, int unsigned delay_b, output bit [1:0] response);
    fork
      env.axi.send_address(address, delay_aw);
      env.axi.send_data(data, strobe, delay_w);
    join
    env.axi.take_response(delay_b, response);
  endtask

  // Request offered without the driver, for overlap with a response still held.
  task offer_write(bit [AXI_ADDR_W-1:0] address, bit [AXI_DATA_W-1:0] data, int unsigned delay_aw = 0,
                   int unsigned delay_w = 0);
    fork
      begin
        repeat (delay_aw) @(axil.cb);
        axil.awvalid <= 1'b1;
        axil.awaddr <= address;
        do @(axil.cb); while (!axil.cb.awready);
        axil.awvalid <= 1'b0;
      end
      begin
        repeat (delay_w) @(axil.cb);
        axil.wvalid <= 1'b1;
        axil.wdata <= data;
        axil.wstrb <= 4'hF;
        do @(axil.cb); while (!axil.cb.wready);
        axil.wvalid <= 1'b0;
      end
    join
  endtask

  // STAGING
  function context_t fixed_context(int unsigned onu, int unsigned ab_min, int unsigned si_max, int unsigned offset,
                                   int unsigned range = 0, int unsigned profile = 0, bit reporting = 0);
    sgn_alloc_spec spec;
    spec = sgn_alloc_spec::fixed(0, 0, onu, profile, ab_min, si_max, offset, range, reporting);
    return spec.ctx;
  endfunction

  // One tick, seen by the block a few cycles from now, with no other after it.
  task tick_once(int unsigned port, bit [FRAME_W-1:0] frame);
    int unsigned sent;
    sent = env.framer[port].ticks_sent;
    env.framer[port].start_ticks(env.now() + 3, frame, 1 << 30);
    while (env.framer[port].ticks_sent == sent) @(ctrl.cb);
    env.framer[port].ticking = 0;
  endtask

  // Ticks once and waits until the list of that tick has streamed out.
  task tick_and_settle(int unsigned port, bit [FRAME_W-1:0] frame, longint unsigned limit = 80_000);
    int unsigned lists_before;
    longint unsigned give_up;
    lists_before = env.framer[port].lists_received;
    tick_once(port, frame);
    give_up = env.now() + limit;
    while (env.framer[port].lists_received == lists_before && env.now() < give_up) @(ctrl.cb);
    if (env.framer[port].lists_received == lists_before)
      fail($sformatf("port %0d frame %0d: no list within %0d cycles of the tick", port, frame + 1'b1, limit));
    env.wait_cycles(20);
  endtask
endclass

// REGS_RESET
class sgn_test_regs_reset extends sgn_regs_test_base;
  function new(sgn_env env);
    super.new("regs_reset", env);
    cycle_limit = 400_000;
  endfunction

  // Reads during the sweep must show INIT_DONE clear, then set for good.
  task observe_init();
    bit [AXI_DATA_W-1:0] status;
    int unsigned reads_during;
    longint unsigned rise;
    longint unsigned give_up;
    env.read_reg(REG_STATUS, status);
    if (status !== 32'h0)
      fail($sformatf("STATUS 0x%08h in the first read after reset, expected 0 while the sweep runs", status));

    // Reset values read while the sweep runs
    reads_during = 0;
    give_up = env.now() + 40_000;
    foreach (map[i]) begin
      if (map[i].address == REG_STATUS) continue;
      env.read_reg(REG_STATUS, status);
      if (status[0]) break;
      if (status[AXI_DATA_W-1:1] != 0) fail($sformatf("STATUS 0x%08h during the sweep, expected 0", status));
      expect_read(map[i].address, map[i].reset_value, $sformatf("%s during the init sweep", map[i].name));
      reads_during++;
    end
    while (!status[0] && env.now() < give_up) begin
      env.read_reg(REG_STATUS, status);
      if (!status[0] && status != 0) fail($sformatf("STATUS 0x%08h during the sweep, expected 0", status));
    end
    if (!status[0]) begin
      fail("STATUS.INIT_DONE still clear 40,000 cycles after reset");
      return;
    end
    rise = env.now() - reset_release_cycle;

    // Set for good
    repeat (8) begin
      env.read_reg(REG_STATUS, status);
      if (status !== 32'h1) fail($sformatf("STATUS 0x%08h after the sweep, expected 0x00000001", status));
    end
    $display("INFO: INIT_DONE read as set %0d cycles after reset, %0d registers read during the sweep", rise,
             reads_during);
  endtask

  // Full-word write with undefined bits set, a strobed write, and the range limits.
  task check_rw(int unsigned index);
    reg_entry_t entry;
    bit [AXI_DATA_W-1:0] value;
    bit [AXI_DATA_W-1:0] merged;
    bit [3:0] strobe;
    entry = map[index];

    value = $urandom;
    if (entry.limit != 0) value = $urandom_range(entry.limit);
    env.write_reg(entry.address, value);
    shadow[entry.address] = value & entry.mask;
    expect_entry(entry, "after a full write");

    strobe = 4'($urandom_range(14, 1));
    value = $urandom;
    merged = strobe_merge(shadow[entry.address], value, strobe) & entry.mask;
    if (entry.limit != 0 && merged > entry.limit) begin
      env.write_reg(entry.address, value, AXI_SLVERR, strobe);
      expect_entry(entry, $sformatf("after a rejected strobed write of 0x%08h with strobe 0x%h", value, strobe));
    end else begin
      env.write_reg(entry.address, value, AXI_OKAY, strobe);
      shadow[entry.address] = merged;
      expect_entry(entry, $sformatf("after a write of 0x%08h with strobe 0x%h", value, strobe));
    end

    env.write_reg(entry.address, value, AXI_OKAY, 4'h0);
    expect_entry(entry, "after a write with no strobe");
  endtask

  task check_limits(int unsigned port);
    bit [AXI_ADDR_W-1:0] capacity;
    bit [AXI_ADDR_W-1:0] granule;
    capacity = port_reg(port, PREG_CAPACITY);
    granule = port_reg(port, PREG_GRANULE);

    // Largest accepted values
    env.write_reg(capacity, MAX_CAPACITY);
    shadow[capacity] = MAX_CAPACITY;
    env.write_reg(granule, MAX_GRANULE_LOG);
    shadow[granule] = MAX_GRANULE_LOG;

    // Above the limits
    env.write_reg(capacity, MAX_CAPACITY + 1, AXI_SLVERR);
    expect_entry(map[map_index[capacity]], "after a write of MAX_CAPACITY + 1");
    env.write_reg(capacity, field_mask(BYTES_W), AXI_SLVERR);
    expect_entry(map[map_index[capacity]], "after a write of 0x3FFFF");
    for (int unsigned g = MAX_GRANULE_LOG + 1; g < (1 << GRANULE_LOG_W); g++) begin
      env.write_reg(granule, g, AXI_SLVERR);
      expect_entry(map[map_index[granule]], $sformatf("after a write of %0d", g));
    end

    // Strobed bytes over 0x25F80 that give 0x35F80 or 0x25FFF exceed the limit, 0x15F80 does not
    env.write_reg(capacity, 32'h0003_0000, AXI_SLVERR, 4'b0100);
    expect_entry(map[map_index[capacity]], "after a strobed write that would give 0x35F80");
    env.write_reg(capacity, 32'h0000_00FF, AXI_SLVERR, 4'b0001);
    expect_entry(map[map_index[capacity]], "after a strobed write that would give 0x25FFF");
    env.write_reg(capacity, 32'h0001_0000, AXI_OKAY, 4'b0100);
    shadow[capacity] = 32'h0001_5F80;
    expect_entry(map[map_index[capacity]], "after a strobed write that gives 0x15F80");

    // Undefined bits never count towards the limit
    env.write_reg(capacity, 32'hFFFC_0000 | 32'd1_000);
    shadow[capacity] = 1_000;
    expect_entry(map[map_index[capacity]], "after a write of 1,000 with every undefined bit set");
    env.write_reg(granule, 32'hFFFF_FFF8 | 32'd2);
    shadow[granule] = 2;
    expect_entry(map[map_index[granule]], "after a write of 2 with every undefined bit set");
  endtask

  task check_read_only();
    foreach (map[i]) begin
      if (map[i].access != ACCESS_RO) continue;
      env.write_reg(map[i].address, $urandom);
      expect_entry(map[i], "after a write to a read-only register");
      env.write_reg(map[i].address, '1);
      expect_entry(map[i], "after a write of all ones to a read-only register");
    end
    expect_read(REG_STAGE_CMD, 0, "STAGE_CMD read");
    expect_read(REG_IND_CMD, 0, "IND_CMD read");
  endtask

  // Rejected indirect commands, then words cleared by the sweep.
  task check_indirect();
    bit [ALLOC_W-1:0] alloc_id;
    alloc_id = ALLOC_W'($urandom);
    env.write_reg(REG_IND_CMD, {18'd0, 2'd3, alloc_id}, AXI_SLVERR);
    env.write_reg(REG_IND_CMD, {18'd0, IND_CONTEXT, alloc_id}, AXI_SLVERR, 4'h7);
    env.write_reg(REG_IND_CMD, {18'd0, IND_STATISTICS, alloc_id}, AXI_SLVERR, 4'h0);
    for (int unsigned i = 0; i < IND_WORDS; i++)
      expect_read(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), 0, $sformatf("IND_DATA%0d after rejected IND_CMD writes", i));
    for (int unsigned space = 0; space < 3; space++) begin
      env.write_reg(REG_IND_CMD, {18'd0, 2'(space), alloc_id});
      for (int unsigned i = 0; i < IND_WORDS; i++)
        expect_read(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), 0,
                    $sformatf("IND_DATA%0d of space %0d alloc 0x%03h after the sweep", i, space, alloc_id));
    end
    expect_read(REG_STATUS, 32'h1, "STATUS after indirect reads");
  endtask

  // ERR_COMMIT from rejected staging commands drives the status, counter, enable and interrupt chain.
  task check_error_chain(int unsigned port);
    bit [AXI_ADDR_W-1:0] status_reg;
    bit [AXI_ADDR_W-1:0] count_reg;
    bit [AXI_DATA_W-1:0] commit_bit;
    status_reg = port_reg(port, PREG_ERR_STATUS);
    count_reg = port_reg(port, PREG_ERR_COUNT0 + 8'(4 * ERR_COMMIT));
    commit_bit = 32'(1) << ERR_COMMIT;
    env.write_reg(port_reg(port, PREG_ERR_ENABLE), 0);
    env.write_reg(REG_IRQ_ENABLE, 0);
    shadow[port_reg(port, PREG_ERR_ENABLE)] = 0;
    shadow[REG_IRQ_ENABLE] = 0;

    repeat (3)
      env.write_reg(REG_STAGE_CMD, stage_cmd_word(2'd3, alloc_id_of(PORT_W'(port), LOCAL_W'($urandom)), 16'($urandom)),
                    AXI_SLVERR);
    shadow[status_reg] = commit_bit;
    shadow[count_reg] = 3;
    for (int unsigned c = 0; c < NUM_ERRS; c++)
      expect_entry(map[map_index[port_reg(port, PREG_ERR_COUNT0 + 8'(4 * c))]], "after three rejected commands");
    expect_entry(map[map_index[status_reg]], "after three rejected commands");
    expect_read(port_reg(port, PREG_STAGE), 0, $sformatf("STAGE[%0d] after three rejected commands", port));

    // Enables
    expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS with ERR_ENABLE clear");
    env.write_reg(port_reg(port, PREG_ERR_ENABLE), field_mask(NUM_ERRS) & ~commit_bit);
    expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS with every enable but ERR_COMMIT");
    env.write_reg(port_reg(port, PREG_ERR_ENABLE), commit_bit);
    expect_read(REG_IRQ_STATUS, 32'(1) << port, "IRQ_STATUS with ERR_COMMIT enabled");
    env.wait_cycles(4);
    if (ctrl.irq !== 1'b0) fail($sformatf("port %0d: irq %b with IRQ_ENABLE clear", port, ctrl.irq));
    env.write_reg(REG_IRQ_ENABLE, field_mask(NUM_PORTS) & ~(32'(1) << port));
    env.wait_cycles(4);
    if (ctrl.irq !== 1'b0) fail($sformatf("port %0d: irq %b with only other ports enabled", port, ctrl.irq));
    env.write_reg(REG_IRQ_ENABLE, 32'(1) << port);
    env.wait_cycles(4);
    if (ctrl.irq !== 1'b1) fail($sformatf("port %0d: irq %b with status, ERR_ENABLE and IRQ_ENABLE set", port,
                                              ctrl.irq));

    // Write-one-to-clear needs data bit and strobe
    env.write_reg(status_reg, 0);
    expect_entry(map[map_index[status_reg]], "after writing 0");
    env.write_reg(status_reg, commit_bit, AXI_OKAY, 4'hE);
    expect_entry(map[map_index[status_reg]], "after writing its bit without the strobe of byte 0");
    env.write_reg(status_reg, ~commit_bit);
    expect_entry(map[map_index[status_reg]], "after writing every other bit");
    env.write_reg(status_reg, commit_bit, AXI_OKAY, 4'h1);
    shadow[status_reg] = 0;
    expect_entry(map[map_index[status_reg]], "after writing its bit with the strobe of byte 0");
    expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after the status bit was cleared");
    env.wait_cycles(4);
    if (ctrl.irq !== 1'b0) fail($sformatf("port %0d: irq %b after ERR_STATUS was cleared", port, ctrl.irq));
    expect_entry(map[map_index[count_reg]], "after ERR_STATUS was cleared");

    // Any write clears a counter, even with no strobe, and leaves the status alone
    env.write_reg(count_reg, 32'h0000_FFFF, AXI_OKAY, 4'h0);
    shadow[count_reg] = 0;
    expect_entry(map[map_index[count_reg]], "after a write with no strobe");
    env.write_reg(REG_STAGE_CMD, stage_cmd_word(2'd3, alloc_id_of(PORT_W'(port), 0), 0), AXI_SLVERR);
    shadow[count_reg] = 1;
    shadow[status_reg] = commit_bit;
    expect_entry(map[map_index[count_reg]], "after one more rejected command");
    env.write_reg(count_reg, 32'h0000_0001);
    shadow[count_reg] = 0;
    expect_entry(map[map_index[count_reg]], "after a write of 1");
    expect_entry(map[map_index[status_reg]], "after its counter was cleared");
    env.write_reg(status_reg, '1);
    shadow[status_reg] = 0;
    expect_entry(map[map_index[status_reg]], "after a write of all ones");

    // Other counters clear on a write too
    for (int unsigned c = 0; c < NUM_ERRS; c++) begin
      bit [AXI_ADDR_W-1:0] other;
      other = port_reg(port, PREG_ERR_COUNT0 + 8'(4 * c));
      env.write_reg(other, $urandom, AXI_OKAY, 4'($urandom));
      expect_entry(map[map_index[other]], "after a write");
    end

    env.write_reg(port_reg(port, PREG_ERR_ENABLE), 0);
    env.write_reg(REG_IRQ_ENABLE, 0);
    shadow[port_reg(port, PREG_ERR_ENABLE)] = 0;
    shadow[REG_IRQ_ENABLE] = 0;
  endtask

  // Address bits [1:0] select nothing.
  task check_byte_address();
    for (int unsigned low = 1; low < 4; low++) begin
      expect_read(REG_ID | AXI_ADDR_W'(low), BLOCK_ID, $sformatf("ID read at byte offset %0d", low));
      env.write_reg(REG_PORT_ENABLE | AXI_ADDR_W'(low), 32'(8'h5A + low));
      shadow[REG_PORT_ENABLE] = 32'(8'h5A + low) & field_mask(NUM_PORTS);
      expect_entry(map[map_index[REG_PORT_ENABLE]], $sformatf("after a write at byte offset %0d", low));
    end
    env.write_reg(port_reg(3, PREG_CUTOFF) | 16'h2, 32'd777);
    shadow[port_reg(3, PREG_CUTOFF)] = 777;
    expect_read(port_reg(3, PREG_CUTOFF) | 16'h1, 777, "CUTOFF[3] written at byte offset 2, read at 1");
    env.write_reg(REG_PORT_ENABLE, 0);
    shadow[REG_PORT_ENABLE] = 0;
  endtask

  task check_hole(bit [AXI_ADDR_W-1:0] address);
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_ADDR_W-1:0] alias_address;
    env.read_reg(address, data, AXI_SLVERR);
    if (data != 0) fail($sformatf("undefined address 0x%04h: read data 0x%08h with SLVERR, expected 0", address, data));

    // The data differs from whatever a decode that drops address bits would hit
    alias_address = REG_PORT_BASE + AXI_ADDR_W'(address[7:0]);
    data = shadow.exists(alias_address) ? ~shadow[alias_address] : $urandom;
    env.write_reg(address, data, AXI_SLVERR, 4'($urandom_range(15, 1)));
  endtask

  task check_holes();
    int unsigned count;
    count = 0;

    // Global block
    for (int unsigned a = 0; a < REG_PORT_BASE; a += 4) begin
      if (is_defined(AXI_ADDR_W'(a))) continue;
      check_hole(AXI_ADDR_W'(a));
      count++;
    end

    // Holes of every port block
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned offset = 0; offset < PORT_STRIDE; offset += 4) begin
        if (is_defined(port_reg(p, 8'(offset)))) continue;
        check_hole(port_reg(p, 8'(offset)));
        count++;
      end
    end

    // Blocks of ports at or above NUM_PORTS, each at the offset of a register of a real port
    for (int unsigned p = NUM_PORTS; p < (1 << AXI_ADDR_W) / PORT_STRIDE - REG_PORT_BASE / PORT_STRIDE; p++) begin
      bit [7:0] offset;
      offset = 8'(map[$urandom_range(map.size() - 1)].address);
      if (!is_defined(port_reg(0, offset))) offset = PREG_CAPACITY;
      check_hole(port_reg(p, offset));
      count++;
    end
    check_hole(16'hFFFC);
    check_hole(port_reg(NUM_PORTS, PREG_ERR_STATUS) | 16'h3);
    $display("INFO: %0d undefined addresses read and written", count + 2);
  endtask

  virtual task run();
    bring_up();
    observe_init();
    expect_map("after reset");

    // Read-write registers, every port
    foreach (map[i]) if (map[i].access == ACCESS_RW) check_rw(i);
    for (int unsigned p = 0; p < NUM_PORTS; p++) check_limits(p);
    expect_map("after the read-write pass");

    check_read_only();
    check_indirect();
    for (int unsigned p = 0; p < NUM_PORTS; p++) check_error_chain(p);
    check_byte_address();
    expect_map("before the undefined addresses");
    check_holes();
    expect_map("after writes to undefined addresses");

    env.check_driver();
    $display("INFO: %0d registers, %0d AXI writes and %0d reads, %0d edges in reset watched", map.size(),
             env.axi.writes, env.axi.reads, reset_edges);
  endtask
endclass

// REGS_AXI
class sgn_test_regs_axi extends sgn_regs_test_base;
  int unsigned random_writes = 1_000;
  int unsigned random_reads = 1_400;

  // Registers the random traffic uses, each with its writes in order
  bit [AXI_ADDR_W-1:0] pool[$];
  typedef struct {
    bit [AXI_DATA_W-1:0] value;
    longint unsigned start;
    longint unsigned done;
  } write_event_t;
  write_event_t history[bit [AXI_ADDR_W-1:0]][$];

  function new(sgn_env env);
    super.new("regs_axi", env);
    cycle_limit = 600_000;
  endfunction

  function void build_pool();
    pool.delete();
    for (int unsigned i = 0; i < STAGE_WORDS; i++) pool.push_back(REG_STAGE_WORD0 + AXI_ADDR_W'(4 * i));
    pool.push_back(REG_IRQ_ENABLE);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      pool.push_back(port_reg(p, PREG_CUTOFF));
      pool.push_back(port_reg(p, PREG_DEADLINE));
      pool.push_back(port_reg(p, PREG_MIN_GRANT));
      pool.push_back(port_reg(p, PREG_OVERHEAD0 + 8'(4 * (p % NUM_PROFILES))));
      pool.push_back(port_reg(p, PREG_GTD_BUDGET));
      pool.push_back(port_reg(p, PREG_ERR_ENABLE));
    end
  endfunction

  function bit value_allowed(bit [AXI_ADDR_W-1:0] address, bit [AXI_DATA_W-1:0] data, longint unsigned issued,
                             longint unsigned answered, output string text);
    bit [AXI_DATA_W-1:0] settled;
    bit ok;
    settled = map[map_index[address]].reset_value;
    foreach (history[address][i]) if (history[address][i].done != 0 && history[address][i].done < issued)
      settled = history[address][i].value;
    ok = (data == settled);
    text = $sformatf("0x%08h", settled);
    foreach (history[address][i]) begin
      if (history[address][i].start <= answered && (history[address][i].done == 0 ||
                                                   history[address][i].done >= issued)) begin
        ok |= (data == history[address][i].value);
        text = {text, $sformatf(" or 0x%08h", history[address][i].value)};
      end
    end
    return ok;
  endfunction

  task random_write(int unsigned index);
    bit [AXI_ADDR_W-1:0] address;
    bit [AXI_DATA_W-1:0] value;
    bit [AXI_DATA_W-1:0] mask;
    bit [1:0] response;
    write_event_t item;
    address = pool[$urandom_range(pool.size() - 1)];
    mask = map[map_index[address]].mask;
    value = $urandom;
    item.value = value & mask;
    item.start = env.now();
    item.done = 0;
    history[address].push_back(item);
    env.axi.write(address, value, 4'hF, response);
    if (response != AXI_OKAY)
      fail($sformatf("random write %0d to %s (0x%04h): response %0d", index, map[map_index[address]].name, address,
                     response));
    history[address][history[address].size()-1].done = env.now();
  endtask

  task random_read(int unsigned index);
    bit [AXI_ADDR_W-1:0] address;
    bit [AXI_DATA_W-1:0] data;
    bit [1:0] response;
    longint unsigned issued;
    string text;
    issued = env.now();
    case ($urandom_range(9))
      0: begin
        address = REG_ID;
        env.axi.read(address, data, response);
        if (response != AXI_OKAY || data != BLOCK_ID)
          fail($sformatf("random read %0d of ID: response %0d data 0x%08h", index, response, data));
      end
      1: begin
        address = port_reg($urandom_range(NUM_PORTS - 1), 8'h90 + 8'(4 * $urandom_range(27)));
        env.axi.read(address, data, response);
        if (response != AXI_SLVERR || data != 0)
          fail($sformatf("random read %0d of undefined 0x%04h: response %0d data 0x%08h", index, address, response,
                         data));
      end
      default: begin
        address = pool[$urandom_range(pool.size() - 1)];
        env.axi.read(address, data, response);
        if (response != AXI_OKAY)
          fail($sformatf("random read %0d of %s (0x%04h): response %0d", index, map[map_index[address]].name,
                         address, response));
        else if (!value_allowed(address, data, issued, env.now(), text))
          fail($sformatf("random read %0d of %s (0x%04h) issued at cycle %0d: expected %s, seen 0x%08h", index,
                         map[map_index[address]].name, address, issued, text, data));
      end
    endcase
  endtask

  // Valid held on AW, W and AR through a reset. Nothing is taken until it ends, then all of it is.
  task held_through_reset();
    bit [AXI_DATA_W-1:0] value;
    bit [AXI_DATA_W-1:0] data;
    bit [1:0] response;
    bit [1:0] data_response;
    int unsigned cycles;
    value = $urandom;
    cycles = $urandom_range(12, 3);
    @(axil.cb);
    axil.awvalid <= 1'b1;
    axil.awaddr <= REG_STAGE_WORD0 + 16'h4;
    axil.wvalid <= 1'b1;
    axil.wdata <= value;
    axil.wstrb <= 4'hF;
    axil.arvalid <= 1'b1;
    axil.araddr <= REG_ID;
    axil.bready <= 1'b0;
    axil.rready <= 1'b0;
    ctrl.rst_n <= 1'b0;
    repeat (cycles) @(axil.cb);
    env.model.reset();
    ctrl.rst_n <= 1'b1;
    @(axil.cb);
    reset_release_cycle = env.now();
    reset_shadow();

    fork
      begin
        while (!axil.cb.awready) @(axil.cb);
        axil.awvalid <= 1'b0;
      end
      begin
        while (!axil.cb.wready) @(axil.cb);
        axil.wvalid <= 1'b0;
      end
      begin
        while (!axil.cb.arready) @(axil.cb);
        axil.arvalid <= 1'b0;
      end
    join
    fork
      env.axi.take_response($urandom_range(6), response);
      raw_take_read($urandom_range(6), data, data_response);
    join
    if (response != AXI_OKAY) fail($sformatf("write held through reset: response %0d", response));
    if (data_response != AXI_OKAY || data != BLOCK_ID)
      fail($sformatf("ID read held through reset: response %0d data 0x%08h", data_response, data));
    $display("INFO: requests held through a %0d-cycle reset completed %0d cycles after it", cycles,
             env.now() - reset_release_cycle);
    shadow[REG_STAGE_WORD0 + 16'h4] = value & map[map_index[REG_STAGE_WORD0 + 16'h4]].mask;
  endtask

  // IND_CMD waits for the sweep while reads go on and show IND_BUSY, and a second write waits behind it.
  task indirect_during_init();
    bit [AXI_DATA_W-1:0] status;
    bit [1:0] response;
    bit responded;
    int unsigned busy_reads;
    bit [ALLOC_W-1:0] alloc_id;
    alloc_id = ALLOC_W'($urandom);
    env.axi.write_lock.get(1);
    fork
      env.axi.send_address(REG_IND_CMD, 0);
      env.axi.send_data({18'd0, IND_CONTEXT, alloc_id}, 4'hF, 0);
    join
    responded = 0;
    busy_reads = 0;
    fork
      begin
        // Second write offered at once, taken only after the first response
        fork
          offer_write(REG_STAGE_WORD0 + 16'h10, 32'h0001_2345);
          begin
            env.axi.take_response(0, response);
            responded = 1;
            if (response != AXI_OKAY) fail($sformatf("IND_CMD during the sweep: response %0d", response));
          end
        join
        env.axi.take_response($urandom_range(3), response);
        if (response != AXI_OKAY) fail($sformatf("write queued behind IND_CMD: response %0d", response));
      end
      begin
        while (!responded) begin
          env.read_reg(REG_STATUS, status);
          if (responded) break;
          if (status[AXI_DATA_W-1:2] != 0) fail($sformatf("STATUS 0x%08h while IND_CMD waits", status));
          if (!status[1]) begin
            // The response may be on its way when the word lands
            env.wait_cycles(2);
            if (!responded)
              fail($sformatf("STATUS 0x%08h with the IND_CMD response still held, expected IND_BUSY set", status));
            break;
          end
          busy_reads++;
          expect_read(port_reg($urandom_range(NUM_PORTS - 1), PREG_CAPACITY), RESET_CAPACITY,
                      "CAPACITY read while IND_CMD waits");
        end
      end
    join
    env.axi.write_lock.put(1);
    shadow[REG_STAGE_WORD0 + 16'h10] = 32'h0001_2345;
    if (busy_reads == 0) fail("IND_CMD during the sweep answered before any read completed");
    expect_read(REG_STATUS, 32'h1, "STATUS after the IND_CMD response");
    for (int unsigned i = 0; i < IND_WORDS; i++)
      expect_read(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), 0, $sformatf("IND_DATA%0d of a context after the sweep", i));
    expect_read(REG_STAGE_WORD0 + 16'h10, 32'h0001_2345, "STAGE_WORD4 written behind IND_CMD");
    $display("INFO: IND_CMD held through the sweep, %0d status reads showed IND_BUSY", busy_reads);
  endtask

  // Each order of AW and W, with fixed gaps between them and a late bready.
  task write_orders();
    bit [1:0] response;
    for (int unsigned round = 0; round < 48; round++) begin
      bit [AXI_ADDR_W-1:0] address;
      bit [AXI_DATA_W-1:0] value;
      int unsigned gap;
      int unsigned delay_aw;
      int unsigned delay_w;
      address = pool[$urandom_range(pool.size() - 1)];
      value = $urandom;
      gap = $urandom_range(6, 1);
      case (round % 3)
        0: begin
          delay_aw = 0;
          delay_w = gap;
        end
        1: begin
          delay_aw = gap;
          delay_w = 0;
        end
        default: begin
          delay_aw = round % 4;
          delay_w = delay_aw;
        end
      endcase
      env.axi.write_lock.get(1);
      raw_write(address, value, 4'hF, delay_aw, delay_w, $urandom_range(8), response);
      env.axi.write_lock.put(1);
      if (response != AXI_OKAY) fail($sformatf("write with AW at +%0d and W at +%0d: response %0d", delay_aw, delay_w,
                                               response));
      shadow[address] = value & map[map_index[address]].mask;
      expect_entry(map[map_index[address]], $sformatf("after AW at +%0d and W at +%0d", delay_aw, delay_w));
    end
  endtask

  // Second request offered while the first response is held back.
  task overlapped_requests();
    bit [1:0] response;
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_ADDR_W-1:0] first;
    bit [AXI_ADDR_W-1:0] second;
    bit [AXI_DATA_W-1:0] first_value;
    bit [AXI_DATA_W-1:0] second_value;
    for (int unsigned round = 0; round < 8; round++) begin
      first = pool[$urandom_range(pool.size() - 1)];
      do second = pool[$urandom_range(pool.size() - 1)]; while (second == first);
      first_value = $urandom;
      second_value = $urandom;

      env.axi.write_lock.get(1);
      fork
        env.axi.send_address(first, 0);
        env.axi.send_data(first_value, 4'hF, 0);
      join
      fork
        offer_write(second, second_value, round % 2, (round + 1) % 2);
        begin
          env.axi.take_response($urandom_range(16, 4), response);
          if (response != AXI_OKAY) fail($sformatf("first of two overlapped writes: response %0d", response));
        end
      join
      env.axi.take_response($urandom_range(3), response);
      env.axi.write_lock.put(1);
      if (response != AXI_OKAY) fail($sformatf("second of two overlapped writes: response %0d", response));
      shadow[first] = first_value & map[map_index[first]].mask;
      shadow[second] = second_value & map[map_index[second]].mask;

      env.axi.read_lock.get(1);
      raw_read_address(first, 0);
      fork
        raw_read_address(second, 0);
        begin
          raw_take_read($urandom_range(16, 4), data, response);
          if (response != AXI_OKAY || data != shadow[first])
            fail($sformatf("first of two overlapped reads (%s): response %0d data 0x%08h, expected 0x%08h",
                           map[map_index[first]].name, response, data, shadow[first]));
        end
      join
      raw_take_read($urandom_range(3), data, response);
      env.axi.read_lock.put(1);
      if (response != AXI_OKAY || data != shadow[second])
        fail($sformatf("second of two overlapped reads (%s): response %0d data 0x%08h, expected 0x%08h",
                       map[map_index[second]].name, response, data, shadow[second]));
    end
  endtask

  // Requests offered in the cycle after each response, bready and rready held high.
  task back_to_back();
    bit [1:0] response;
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_ADDR_W-1:0] addresses[$];
    longint unsigned started;
    int unsigned count;
    count = 32;
    started = env.now();
    env.axi.write_lock.get(1);
    for (int unsigned i = 0; i < count; i++) begin
      bit [AXI_ADDR_W-1:0] address;
      bit [AXI_DATA_W-1:0] value;
      address = pool[$urandom_range(pool.size() - 1)];
      value = $urandom;
      raw_write(address, value, 4'hF, 0, 0, 0, response);
      if (response != AXI_OKAY) fail($sformatf("back-to-back write %0d: response %0d", i, response));
      shadow[address] = value & map[map_index[address]].mask;
      addresses.push_back(address);
    end
    env.axi.write_lock.put(1);
    $display("INFO: %0d back-to-back writes in %0d cycles", count, env.now() - started);

    started = env.now();
    env.axi.read_lock.get(1);
    foreach (addresses[i]) begin
      raw_read_address(addresses[i], 0);
      raw_take_read(0, data, response);
      if (response != AXI_OKAY || data != shadow[addresses[i]])
        fail($sformatf("back-to-back read %0d of %s: response %0d data 0x%08h, expected 0x%08h", i,
                       map[map_index[addresses[i]]].name, response, data, shadow[addresses[i]]));
    end
    env.axi.read_lock.put(1);
    $display("INFO: %0d back-to-back reads in %0d cycles", count, env.now() - started);
  endtask

  // A read and a write of one register offered in one cycle, so the read sees the whole old or new value.
  task same_register();
    bit [1:0] write_response;
    bit [1:0] read_response;
    bit [AXI_DATA_W-1:0] data;
    for (int unsigned round = 0; round < 16; round++) begin
      bit [AXI_ADDR_W-1:0] address;
      bit [AXI_DATA_W-1:0] old_value;
      bit [AXI_DATA_W-1:0] new_value;
      address = pool[$urandom_range(pool.size() - 1)];
      old_value = shadow[address];
      new_value = $urandom & map[map_index[address]].mask;
      env.axi.write_lock.get(1);
      env.axi.read_lock.get(1);
      fork
        raw_write(address, new_value, 4'hF, 0, 0, $urandom_range(2), write_response);
        begin
          raw_read_address(address, 0);
          raw_take_read($urandom_range(2), data, read_response);
        end
      join
      env.axi.read_lock.put(1);
      env.axi.write_lock.put(1);
      shadow[address] = new_value;
      if (write_response != AXI_OKAY || read_response != AXI_OKAY)
        fail($sformatf("%s read and written in one cycle: responses %0d and %0d", map[map_index[address]].name,
                       write_response, read_response));
      else if (data != old_value && data != new_value)
        fail($sformatf("%s read and written in one cycle: read 0x%08h, expected 0x%08h or 0x%08h",
                       map[map_index[address]].name, data, old_value, new_value));
    end
  endtask

  // Writes and reads from two threads with random delays on every channel.
  task random_traffic();
    env.axi.max_delay_aw = 6;
    env.axi.max_delay_w = 6;
    env.axi.max_delay_b = 8;
    env.axi.max_delay_ar = 6;
    env.axi.max_delay_r = 8;
    env.axi.order_weight = '{2, 2, 1, 3};
    foreach (pool[i]) history[pool[i]].delete();
    foreach (pool[i]) begin
      write_event_t item;
      item.value = shadow[pool[i]];
      item.start = 0;
      item.done = 1;
      history[pool[i]].push_back(item);
    end
    fork
      for (int unsigned i = 0; i < random_writes; i++) random_write(i);
      for (int unsigned i = 0; i < random_reads; i++) random_read(i);
    join
    foreach (pool[i]) shadow[pool[i]] = history[pool[i]][history[pool[i]].size()-1].value;
    $display("INFO: writes by order AW first %0d, W first %0d, together %0d, free %0d", env.axi.order_count[0],
             env.axi.order_count[1], env.axi.order_count[2], env.axi.order_count[3]);
  endtask

  // Rejected writes and reads under the same backpressure keep the channels in step.
  task errors_under_backpressure();
    for (int unsigned i = 0; i < 24; i++) begin
      bit [AXI_ADDR_W-1:0] address;
      case (i % 4)
        0: address = port_reg($urandom_range(NUM_PORTS - 1), 8'h4C);
        1: address = 16'h1800 + AXI_ADDR_W'(4 * $urandom_range(16'h1FF));
        2: address = port_reg($urandom_range(NUM_PORTS - 1), PREG_CAPACITY);
        default: address = REG_STAGE_CMD;
      endcase
      case (i % 4)
        0, 1: begin
          env.write_reg(address, $urandom, AXI_SLVERR);
          expect_read(address, 0, "undefined address under backpressure", AXI_SLVERR);
        end
        2: env.write_reg(address, MAX_CAPACITY + 1 + $urandom_range(1000), AXI_SLVERR);
        default: env.write_reg(address, stage_cmd_word(2'd3, ALLOC_W'($urandom), 0), AXI_SLVERR);
      endcase
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      shadow[port_reg(p, PREG_ERR_STATUS)] = 0;
      env.write_reg(port_reg(p, PREG_ERR_STATUS), '1);
    end
  endtask

  virtual task run();
    build_pool();
    bring_up();
    wait_init_done("first reset");
    held_through_reset();
    indirect_during_init();
    expect_map("after the second reset");
    write_orders();
    overlapped_requests();
    back_to_back();
    same_register();
    random_traffic();
    errors_under_backpressure();
    env.axi.max_delay_aw = 0;
    env.axi.max_delay_w = 0;
    env.axi.max_delay_b = 0;
    env.axi.max_delay_ar = 0;
    env.axi.max_delay_r = 0;
    foreach (pool[i]) expect_entry(map[map_index[pool[i]]], "at the end");
    env.check_driver();
    $display("INFO: AXI writes %0d reads %0d through the driver, %0d edges in reset watched", env.axi.writes,
             env.axi.reads, reset_edges);
  endtask
endclass

// STAGE_COMMIT
class sgn_test_stage_commit extends sgn_regs_test_base;
  int unsigned port;
  int unsigned other;
  int unsigned random_rounds = 48;

  // Expected state worked from the staging and commit rules
  staged_t queue[NUM_PORTS][$];
  bit [FRAME_W-1:0] last_target[NUM_PORTS];
  int unsigned commit_errors[NUM_PORTS];
  int unsigned tick_errors[NUM_PORTS];
  bit ticked[NUM_PORTS];
  bit [FRAME_W-1:0] last_tick[NUM_PORTS];
  context_t expected_ctx[NUM_PORTS][ALLOCS_PER_PORT];
  request_t expected_request[NUM_PORTS][ALLOCS_PER_PORT];
  bit touched[NUM_PORTS][ALLOCS_PER_PORT];

  function new(sgn_env env);
    super.new("stage_commit", env);
    cycle_limit = 1_500_000;
    foreach (expected_ctx[p, a]) begin
      expected_ctx[p][a] = '0;
      expected_request[p][a] = '0;
      touched[p][a] = 0;
    end
    foreach (queue[p]) begin
      last_target[p] = '0;
      commit_errors[p] = 0;
      tick_errors[p] = 0;
      ticked[p] = 0;
      last_tick[p] = '0;
    end
  endfunction

  task stage_expect(bit [1:0] op, int unsigned on_port, int unsigned local_index, context_t ctx,
                    bit [FRAME_W-1:0] target, bit expect_accept, string what, bit [3:0] strobe = 4'hF);
    bit accepted;
    bit [ALLOC_W-1:0] alloc_id;
    alloc_id = alloc_id_of(PORT_W'(on_port), LOCAL_W'(local_index));
    env.stage(op, alloc_id, ctx, 0, accepted, 1, target, strobe, 1);
    if (accepted != expect_accept)
      fail($sformatf("STAGE_CMD %s: port %0d alloc 0x%03h op %0d target %0d strobe 0x%h: expected %s, seen %s", what,
                     on_port, alloc_id, op, target, strobe, expect_accept ? "OKAY" : "SLVERR",
                     accepted ? "OKAY" : "SLVERR"));
    if (expect_accept) begin
      staged_t entry;
      entry.op = commit_op_e'(op);
      entry.local_index = local_index;
      entry.ctx = ctx;
      entry.target = target;
      queue[on_port].push_back(entry);
      last_target[on_port] = target;
      touched[on_port][local_index] = 1;
    end else begin
      commit_errors[on_port]++;
    end
  endtask

  // Commit rules applied to the expected words at a tick of list frame L.
  function void apply_commits(int unsigned on_port, bit [FRAME_W-1:0] frame);
    while (queue[on_port].size() > 0 && frame_at_or_before(queue[on_port][0].target, frame)) begin
      staged_t entry;
      int unsigned a;
      entry = queue[on_port].pop_front();
      a = entry.local_index;
      case (entry.op)
        COMMIT_ACTIVATE: begin
          expected_ctx[on_port][a] = entry.ctx;
          expected_ctx[on_port][a].active = 1;
          expected_request[on_port][a] = '0;
          expected_request[on_port][a].activation_frame = frame;
          expected_request[on_port][a].guard = 1;
          expected_request[on_port][a].eligible = 1;
        end
        COMMIT_MODIFY: begin
          if (expected_ctx[on_port][a].active) begin
            expected_ctx[on_port][a] = entry.ctx;
            expected_ctx[on_port][a].active = 1;
          end else begin
            commit_errors[on_port]++;
          end
        end
        default: begin
          if (expected_ctx[on_port][a].active) begin
            expected_ctx[on_port][a].active = 0;
            expected_request[on_port][a] = '0;
          end
        end
      endcase
    end
  endfunction

  task tick_port(int unsigned on_port, bit [FRAME_W-1:0] tick_frame);
    if (ticked[on_port] && tick_frame != last_tick[on_port] + 1'b1) tick_errors[on_port]++;
    ticked[on_port] = 1;
    last_tick[on_port] = tick_frame;
    apply_commits(on_port, tick_frame + 1'b1);
    tick_and_settle(on_port, tick_frame);
  endtask

  function bit [FRAME_W-1:0] list_frame(int unsigned on_port);
    return last_tick[on_port] + 1'b1;
  endfunction

  task check_port_state(int unsigned on_port, string when);
    bit [AXI_DATA_W-1:0] expected;
    expected = {last_target[on_port], 16'(queue[on_port].size())};
    expect_read(port_reg(on_port, PREG_STAGE), expected, $sformatf("STAGE[%0d] %s", on_port, when));
    expected = ticked[on_port] ? {15'd0, 1'b1, list_frame(on_port)} : 0;
    expect_read(port_reg(on_port, PREG_FRAME), expected, $sformatf("FRAME[%0d] %s", on_port, when));
    expect_read(port_reg(on_port, PREG_ERR_COUNT0 + 8'(4 * ERR_COMMIT)), commit_errors[on_port],
                $sformatf("ERR_COUNT5 (ERR_COMMIT)[%0d] %s", on_port, when));
    expect_read(port_reg(on_port, PREG_ERR_COUNT0 + 8'(4 * ERR_TICK)), tick_errors[on_port],
                $sformatf("ERR_COUNT0 (ERR_TICK)[%0d] %s", on_port, when));
  endtask

  // Context and request words by indirect read, then the model's view including statistics.
  task check_alloc(int unsigned on_port, int unsigned local_index, string when);
    bit [IND_WORDS*AXI_DATA_W-1:0] value;
    bit [ALLOC_W-1:0] alloc_id;
    context_t seen_ctx;
    request_t seen_request;
    alloc_id = alloc_id_of(PORT_W'(on_port), LOCAL_W'(local_index));
    env.read_indirect(IND_CONTEXT, alloc_id, IND_WORDS, value);
    seen_ctx = context_t'(value[CONTEXT_W-1:0]);
    if (seen_ctx != expected_ctx[on_port][local_index] || value[IND_WORDS*AXI_DATA_W-1:CONTEXT_W] != 0)
      fail($sformatf("IND_DATA context port %0d frame %0d alloc 0x%03h %s: expected 0x%031h, seen 0x%040h", on_port,
                     list_frame(on_port), alloc_id, when, expected_ctx[on_port][local_index], value));
    env.read_indirect(IND_REQUEST, alloc_id, IND_WORDS, value);
    seen_request = request_t'(value[REQUEST_W-1:0]);
    if (seen_request != expected_request[on_port][local_index] || value[IND_WORDS*AXI_DATA_W-1:REQUEST_W] != 0)
      fail($sformatf("IND_DATA request port %0d frame %0d alloc 0x%03h %s: expected 0x%020h, seen 0x%040h", on_port,
                     list_frame(on_port), alloc_id, when, expected_request[on_port][local_index], value));
    env.check_alloc_state(on_port, local_index);
  endtask

  task check_touched(int unsigned on_port, string when);
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) if (touched[on_port][a]) check_alloc(on_port, a, when);
  endtask

  // RANDOM STAGING
  function bit params_valid(context_t ctx);
    if (ctx.si_max == 0 || ctx.si_max > WHEEL_SLOTS || ctx.si_min == 0 || ctx.si_min > WHEEL_SLOTS) return 0;
    if (ctx.offset == 0 || int'(ctx.offset) + int'(ctx.range) > int'(ctx.si_max)) return 0;
    if (ctx.ab_min == 0 || ctx.ab_min > MAX_CAPACITY) return 0;
    return ctx.weight != 0 || ctx.service == SVC_FIXED || ctx.service == SVC_ASSURED;
  endfunction

  function bit command_ok(int unsigned on_port, bit [1:0] op, bit [FRAME_W-1:0] target, bit [3:0] strobe,
                          context_t ctx);
    if (op == 2'd3 || strobe != 4'hF || queue[on_port].size() == SHADOW_DEPTH) return 0;
    if (ticked[on_port] && frame_at_or_before(target, list_frame(on_port))) return 0;
    if (queue[on_port].size() > 0 && frame_at_or_before(target, last_target[on_port]) &&
        target != last_target[on_port])
      return 0;
    return op == COMMIT_DEACTIVATE || params_valid(ctx);
  endfunction

  // Mostly valid contexts, with one rule broken now and then.
  function context_t random_context();
    context_t ctx;
    int unsigned si_max;
    si_max = ($urandom_range(9) == 0) ? $urandom_range(WHEEL_SLOTS, 17) : $urandom_range(16, 1);
    ctx = fixed_context($urandom_range(NUM_ONUS - 1), $urandom_range(400, 16), si_max, 1, 0,
                        $urandom_range(NUM_PROFILES - 1), $urandom_range(3) == 0);
    ctx.range = RANGE_W'($urandom_range((si_max > 7) ? 7 : si_max - 1));
    ctx.offset = SI_W'($urandom_range(si_max - ctx.range, 1));
    ctx.si_min = SI_W'($urandom_range(WHEEL_SLOTS, 1));
    if ($urandom_range(4) == 0) ctx.service = service_e'($urandom_range(3, 1));
    ctx.weight = WEIGHT_W'($urandom_range(255, 1));
    if ($urandom_range(5) == 0) begin
      case ($urandom_range(6))
        0: ctx.si_max = ($urandom_range(1) == 0) ? '0 : SI_W'($urandom_range(2047, WHEEL_SLOTS + 1));
        1: ctx.si_min = ($urandom_range(1) == 0) ? '0 : SI_W'($urandom_range(2047, WHEEL_SLOTS + 1));
        2: ctx.offset = 0;
        3: ctx.range = RANGE_W'(ctx.si_max - ctx.offset + 1);
        4: ctx.ab_min = ($urandom_range(1) == 0) ? '0 : BYTES_W'($urandom_range((1 << BYTES_W) - 1, MAX_CAPACITY + 1));
        5: ctx.weight = 0;
        default: ctx.ab_min = BYTES_W'(MAX_CAPACITY);
      endcase
    end
    return ctx;
  endfunction

  // Rounds of random commands, each followed by a tick that follows, jumps or repeats.
  task random_staging(int unsigned rounds, int unsigned first_local, int unsigned locals);
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned commands;
      bit [FRAME_W-1:0] tick_frame;
      int unsigned checked[$];
      commands = $urandom_range(7);
      for (int unsigned i = 0; i < commands; i++) begin
        bit [1:0] op;
        bit [3:0] strobe;
        bit [FRAME_W-1:0] target;
        int unsigned local_index;
        context_t ctx;
        op = ($urandom_range(19) == 0) ? 2'd3 : 2'($urandom_range(2));
        strobe = ($urandom_range(19) == 0) ? 4'($urandom_range(14)) : 4'hF;
        case ($urandom_range(7))
          0: target = last_target[port] - 16'($urandom_range(3, 1));
          1: target = list_frame(port) - 16'($urandom_range(1));
          2, 3, 4: target = (queue[port].size() > 0 ? last_target[port] : list_frame(port) + 1'b1) +
              16'($urandom_range(3));
          default: target = list_frame(port) + 16'($urandom_range(8, 1));
        endcase
        local_index = first_local + $urandom_range(locals - 1);
        ctx = random_context();
        stage_expect(op, port, local_index, ctx, target, command_ok(port, op, target, strobe, ctx),
                     $sformatf("random round %0d", round), strobe);
        checked.push_back(local_index);
      end
      case ($urandom_range(19))
        0: tick_frame = last_tick[port];
        1, 2, 3: tick_frame = last_tick[port] + 16'($urandom_range(40, 2));
        default: tick_frame = last_tick[port] + 1'b1;
      endcase
      tick_port(port, tick_frame);
      check_port_state(port, $sformatf("after random round %0d", round));
      foreach (checked[i]) check_alloc(port, checked[i], $sformatf("after random round %0d", round));
    end
  endtask

  virtual task run();
    port_cfg_t cfg;
    context_t ctx[32];
    context_t bad;
    bit [FRAME_W-1:0] f0;
    bit [FRAME_W-1:0] l1;
    bit [FRAME_W-1:0] idle_from;

    port = $urandom_range(NUM_PORTS - 1);
    other = (port + 1 + $urandom_range(NUM_PORTS - 2)) % NUM_PORTS;
    env.start();
    cfg = plain_cfg(1_500, 9_000);
    cfg.overhead[0] = 24;
    cfg.overhead[1] = 40;
    env.write_port_cfg(port, cfg, 1);
    env.write_port_cfg(other, cfg, 1);
    env.enable_ports(NUM_PORTS'(1) << port | NUM_PORTS'(1) << other);
    env.scoreboard.keep_history = 1;

    // One ONU per Alloc-ID, small fixed grants
    for (int unsigned a = 0; a < 32; a++)
      ctx[a] = fixed_context(100 + a, 32 + 8 * a, 1 + a % 4, 1 + a % 4, 0, a % 2, a % 5 == 4);
    f0 = 16'($urandom);
    $display("INFO: staging on port %0d, second port %0d, first tick frame %0d", port, other, f0);
    check_port_state(port, "after reset");

    // BEFORE THE FIRST TICK
    // Nothing has passed yet, so any target is taken.
    stage_expect(COMMIT_ACTIVATE, port, 0, ctx[0], f0 + 1'b1, 1, "first activation");
    check_port_state(port, "after one staged activation");
    stage_expect(COMMIT_ACTIVATE, port, 1, ctx[1], f0 + 1'b1, 0, "strobe 0x7", 4'h7);
    stage_expect(COMMIT_ACTIVATE, port, 1, ctx[1], f0 + 1'b1, 0, "strobe 0xE", 4'hE);
    stage_expect(COMMIT_ACTIVATE, port, 1, ctx[1], f0 + 1'b1, 0, "no strobe", 4'h0);
    stage_expect(2'd3, port, 1, ctx[1], f0 + 1'b1, 0, "op 3");

    // Parameter rules, each broken alone
    bad = ctx[1];
    bad.si_max = 0;
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "SI_MAX 0");
    bad.si_max = SI_W'(WHEEL_SLOTS + 1);
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "SI_MAX 1,025");
    bad.si_max = '1;
    bad.offset = 1;
    stage_expect(COMMIT_MODIFY, port, 0, bad, f0 + 1'b1, 0, "SI_MAX 2,047");
    bad = ctx[1];
    bad.si_min = 0;
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "SI_MIN 0");
    bad.si_min = SI_W'(WHEEL_SLOTS + 1);
    stage_expect(COMMIT_MODIFY, port, 0, bad, f0 + 1'b1, 0, "SI_MIN 1,025");
    bad = ctx[1];
    bad.offset = 0;
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "OFFSET 0");
    bad = ctx[1];
    bad.si_max = 8;
    bad.offset = 6;
    bad.range = 3;
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "OFFSET + RANGE one above SI_MAX");
    bad = ctx[1];
    bad.ab_min = 0;
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "AB_MIN 0");
    bad.ab_min = BYTES_W'(MAX_CAPACITY + 1);
    stage_expect(COMMIT_MODIFY, port, 0, bad, f0 + 1'b1, 0, "AB_MIN one above MAX_CAPACITY");
    bad = ctx[1];
    bad.service = SVC_NON_ASSURED;
    bad.weight = 0;
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "WEIGHT 0 for non-assured");
    bad.service = SVC_BEST_EFFORT;
    stage_expect(COMMIT_ACTIVATE, port, 1, bad, f0 + 1'b1, 0, "WEIGHT 0 for best effort");
    check_port_state(port, "after rejected commands");

    // Values at the edges of the rules are taken
    bad = ctx[2];
    bad.si_max = SI_W'(WHEEL_SLOTS);
    bad.si_min = SI_W'(WHEEL_SLOTS);
    bad.offset = SI_W'(WHEEL_SLOTS);
    stage_expect(COMMIT_MODIFY, port, 2, bad, f0 + 1'b1, 1, "SI_MAX, SI_MIN and OFFSET 1,024 (inactive)");
    bad = ctx[3];
    bad.si_max = 8;
    bad.offset = 5;
    bad.range = 3;
    ctx[3] = bad;
    stage_expect(COMMIT_ACTIVATE, port, 3, ctx[3], f0 + 1'b1, 1, "OFFSET + RANGE equal to SI_MAX");
    bad = ctx[4];
    bad.ab_min = BYTES_W'(MAX_CAPACITY);
    stage_expect(COMMIT_MODIFY, port, 4, bad, f0 + 1'b1, 1, "AB_MIN equal to MAX_CAPACITY (inactive)");
    ctx[5].weight = 0;
    stage_expect(COMMIT_ACTIVATE, port, 5, ctx[5], f0 + 1'b1, 1, "WEIGHT 0 for fixed");
    ctx[6].service = SVC_ASSURED;
    ctx[6].reporting = 0;
    ctx[6].weight = 0;
    stage_expect(COMMIT_ACTIVATE, port, 6, ctx[6], f0 + 1'b1, 1, "WEIGHT 0 for non-reporting assured");
    bad = ctx[7];
    bad.si_max = 0;
    bad.ab_min = 0;
    stage_expect(COMMIT_DEACTIVATE, port, 7, bad, f0 + 1'b1, 1, "deactivation with invalid staging words");
    stage_expect(COMMIT_ACTIVATE, port, 8, ctx[8], f0 + 1'b1, 1, "activation of 8");
    stage_expect(COMMIT_DEACTIVATE, port, 8, ctx[9], f0 + 1'b1, 1, "deactivation of 8 at the same target");
    check_port_state(port, "before the first tick");

    // FIRST TICK
    tick_port(port, f0);
    l1 = list_frame(port);
    check_port_state(port, "after the first tick");
    check_touched(port, "after the first tick");

    // TARGET ALREADY PASSED
    stage_expect(COMMIT_ACTIVATE, port, 9, ctx[9], l1, 0, "target equal to FRAME");
    stage_expect(COMMIT_ACTIVATE, port, 9, ctx[9], l1 - 1'b1, 0, "target one before FRAME");
    stage_expect(COMMIT_ACTIVATE, port, 9, ctx[9], l1 - 16'd30_000, 0, "target 30,000 before FRAME");
    stage_expect(COMMIT_ACTIVATE, port, 9, ctx[9], l1 + 1'b1, 1, "target one after FRAME");

    // LATER TARGET STAGED AHEAD OF AN EARLIER ONE
    stage_expect(COMMIT_ACTIVATE, port, 10, ctx[10], l1 + 16'd11, 1, "activation eleven frames out");
    stage_expect(COMMIT_DEACTIVATE, port, 0, ctx[10], l1 + 16'd5, 0, "deactivation for an earlier frame");
    check_port_state(port, "after the out-of-order deactivation");
    stage_expect(COMMIT_DEACTIVATE, port, 0, ctx[10], l1 + 16'd11, 1, "deactivation at the same target");
    tick_port(port, l1);
    check_port_state(port, "after the second tick");
    check_touched(port, "after the second tick");

    // FULL FIFO
    // Modify of an active and of an inactive Alloc-ID, activation of an active one, two commits of one Alloc-ID.
    bad = ctx[3];
    bad.ab_min = 300;
    bad.si_max = 6;
    bad.offset = 2;
    bad.range = 4;
    stage_expect(COMMIT_MODIFY, port, 3, bad, l1 + 16'd11, 1, "modify of active 3");
    bad = ctx[5];
    bad.ab_min = 80;
    bad.onu_id = 200;
    stage_expect(COMMIT_ACTIVATE, port, 5, bad, l1 + 16'd11, 1, "activation of active 5");
    stage_expect(COMMIT_MODIFY, port, 11, ctx[11], l1 + 16'd11, 1, "modify of inactive 11");
    stage_expect(COMMIT_ACTIVATE, port, 12, ctx[12], l1 + 16'd14, 1, "activation of 12");
    stage_expect(COMMIT_ACTIVATE, port, 13, ctx[13], l1 + 16'd14, 1, "activation of 13");
    stage_expect(COMMIT_DEACTIVATE, port, 12, ctx[12], l1 + 16'd14, 1, "deactivation of 12 behind its activation");
    stage_expect(COMMIT_DEACTIVATE, port, 6, ctx[6], l1 + 16'd14, 1, "deactivation of 6");
    bad = ctx[6];
    bad.ab_min = 120;
    stage_expect(COMMIT_ACTIVATE, port, 6, bad, l1 + 16'd14, 1, "activation of 6 behind its deactivation");
    stage_expect(COMMIT_ACTIVATE, port, 14, ctx[14], l1 + 16'd19, 1, "activation of 14");
    stage_expect(COMMIT_ACTIVATE, port, 15, ctx[15], l1 + 16'd19, 1, "activation of 15");
    bad = ctx[9];
    bad.ab_min = 48;
    stage_expect(COMMIT_MODIFY, port, 9, bad, l1 + 16'd19, 1, "modify of 9");
    stage_expect(COMMIT_DEACTIVATE, port, 9, ctx[9], l1 + 16'd19, 1, "deactivation of 9 behind its modify");
    stage_expect(COMMIT_ACTIVATE, port, 16, ctx[16], l1 + 16'd19, 1, "activation of 16");
    stage_expect(COMMIT_ACTIVATE, port, 17, ctx[17], l1 + 16'd19, 1, "sixteenth entry");
    check_port_state(port, "with sixteen entries");
    stage_expect(COMMIT_ACTIVATE, port, 18, ctx[18], l1 + 16'd19, 0, "seventeenth entry");
    stage_expect(COMMIT_ACTIVATE, port, 18, ctx[18], l1 + 16'd30, 0, "seventeenth entry with a later target");
    stage_expect(COMMIT_ACTIVATE, other, 1, ctx[19], 16'd500, 1, "other port with a full FIFO beside it");
    check_port_state(port, "after the seventeenth entry");
    check_port_state(other, "with one entry");

    // TICK WHOSE FRAME NUMBER JUMPS
    // The tick of list l1 + 14 takes both groups at or before it, the next jump takes the rest.
    tick_port(port, l1 + 16'd13);
    check_port_state(port, "after a jump to list l1 + 14");
    check_touched(port, "after a jump to list l1 + 14");
    tick_port(port, l1 + 16'd14);
    check_port_state(port, "after the tick that follows the jump");
    tick_port(port, l1 + 16'd24);
    check_port_state(port, "after a jump to list l1 + 25");
    check_touched(port, "after a jump to list l1 + 25");

    // The FIFO takes entries again
    stage_expect(COMMIT_ACTIVATE, port, 18, ctx[18], list_frame(port) + 1'b1, 1, "entry after the FIFO emptied");
    tick_port(port, list_frame(port));
    check_port_state(port, "after the entry committed");
    check_alloc(port, 18, "after the entry committed");

    // PORT IDLE FOR MORE THAN 2^15 FRAMES
    // After two jumps of 20,000 frames the last staged target compares as being in the future.
    idle_from = last_target[port];
    tick_port(port, idle_from + 16'd19_999);
    tick_port(port, idle_from + 16'd39_999);
    check_port_state(port, "40,000 frames after the last staged target");
    stage_expect(COMMIT_ACTIVATE, port, 19, ctx[19], list_frame(port), 0, "target equal to FRAME after the jumps");
    stage_expect(COMMIT_ACTIVATE, port, 19, ctx[19], list_frame(port) + 1'b1, 1,
                 "target behind the last staged one with an empty FIFO");
    stage_expect(COMMIT_ACTIVATE, port, 20, ctx[20], list_frame(port) + 16'd4, 1, "activation four frames out");
    stage_expect(COMMIT_DEACTIVATE, port, 19, ctx[19], list_frame(port) + 16'd2, 0,
                 "deactivation behind the last staged target");
    check_port_state(port, "with two entries after the jumps");
    tick_port(port, list_frame(port));
    check_port_state(port, "after the first entry past the jumps");
    tick_port(port, list_frame(port) + 16'd2);
    check_port_state(port, "after the second entry past the jumps");
    check_touched(port, "at the end");

    // RANDOM ROUNDS
    random_staging(random_rounds, 64, 12);
    check_touched(port, "after the random rounds");

    // The second port commits its own entry
    tick_port(other, 16'd499);
    check_port_state(other, "after its tick");
    check_touched(other, "after its tick");

    env.finish(ALLOCS_PER_PORT);
    $display("RESULT: stage_commit port %0d, %0d commands accepted, %0d rejected, %0d ERR_COMMIT, %0d ERR_TICK", port,
             env.stage_accepted, env.stage_rejected, commit_errors[port], tick_errors[port]);
  endtask
endclass

// RESET_TRAFFIC
class sgn_test_reset_traffic extends sgn_regs_test_base;
  int unsigned busy_ports = 4;
  int unsigned checked_port;
  bit [FRAME_W-1:0] checked_from;
  bit sweep_entry;  // the checked port also carries the Alloc-ID staged during the sweep
  bit [FRAME_W-1:0] first[NUM_PORTS];
  sgn_alloc_spec specs[NUM_PORTS][$];
  port_cfg_t cfg[NUM_PORTS];
  bit [ALLOC_W-1:0] stale_allocs[$];

  localparam int unsigned SWEEP_LOCAL = 30;  // staged during the sweep
  localparam int unsigned STALE_LOCAL = 40;  // staged ahead of each reset, never committed

  function new(sgn_env env);
    super.new("reset_traffic", env);
    cycle_limit = 2_400_000;
    period = 16_000;
  endfunction

  function void choose_first();
    foreach (first[p]) first[p] = FRAME_W'($urandom);
  endfunction

  // Background load on the busy ports, a small known set on the checked port.
  function void plan_load();
    int unsigned kept[$];
    for (int unsigned p = 0; p < busy_ports; p++) begin
      sgn_provisioner plan;
      cfg[p] = random_cfg(4_000, 12_000);
      specs[p].delete();
      if (p == checked_port) continue;
      plan = new(p, cfg[p]);
      kept.delete();
      foreach (plan.local_pool[i])
        if (plan.local_pool[i] != SWEEP_LOCAL && plan.local_pool[i] != STALE_LOCAL &&
            plan.local_pool[i] != STALE_LOCAL + 1)
          kept.push_back(plan.local_pool[i]);
      plan.local_pool = kept;
      plan.max_allocs = 16;
      plan.max_ab_min = 300;
      plan.si_weight = '{30, 50, 20, 0, 0};
      plan.build();
      specs[p] = plan.allocs;
    end
    cfg[checked_port] = plain_cfg(4_000, 12_000);
    cfg[checked_port].overhead[0] = 32;
    cfg[checked_port].overhead[1] = 48;
    specs[checked_port].push_back(sgn_alloc_spec::fixed(checked_port, 5, 20, 0, 100, 1, 1, 0));
    specs[checked_port].push_back(sgn_alloc_spec::fixed(checked_port, 6, 20, 0, 40, 2, 2, 0));
    specs[checked_port].push_back(sgn_alloc_spec::fixed(checked_port, 7, 21, 1, 10, 3, 3, 0));
    specs[checked_port].push_back(sgn_alloc_spec::fixed(checked_port, 8, 22, 0, 200, 1, 1, 0, 1));
  endfunction

  // Expected list of the checked port, worked by hand from the fixed pass and the seal.
  function void expected_checked_list(bit [FRAME_W-1:0] frame, ref grant_record_t records[$]);
    int unsigned since;
    int unsigned offset;
    grant_record_t rec;
    since = int'(FRAME_W'(frame - checked_from));
    records.delete();

    // ONU 20 with Alloc-IDs 5 and 6
    offset = 32;
    rec = '0;
    rec.kind = REC_DATA;
    rec.alloc_id = alloc_id_of(PORT_W'(checked_port), 5);
    rec.onu_id = 20;
    rec.start = BYTES_W'(offset);
    rec.size = 100;
    records.push_back(rec);
    offset += 100;
    if (since % 2 == 0) begin
      rec.alloc_id = alloc_id_of(PORT_W'(checked_port), 6);
      rec.start = BYTES_W'(offset);
      rec.size = 40;
      records.push_back(rec);
      offset += 40;
    end

    // ONU 21 with ABmin 10 raised to the minimum grant
    if (since % 3 == 0) begin
      offset += 48;
      rec.alloc_id = alloc_id_of(PORT_W'(checked_port), 7);
      rec.onu_id = 21;
      rec.profile = 1;
      rec.start = BYTES_W'(offset);
      rec.size = 16;
      records.push_back(rec);
      offset += 16;
    end

    // ONU 22 pays the report field
    offset += 32;
    rec.alloc_id = alloc_id_of(PORT_W'(checked_port), 8);
    rec.onu_id = 22;
    rec.profile = 0;
    rec.start = BYTES_W'(offset);
    rec.size = 200;
    rec.report = 1;
    records.push_back(rec);
    offset += 204;

    // ONU 300 staged during the sweep
    if (sweep_entry) begin
      offset += 32;
      rec.alloc_id = alloc_id_of(PORT_W'(checked_port), LOCAL_W'(SWEEP_LOCAL));
      rec.onu_id = 300;
      rec.start = BYTES_W'(offset);
      rec.size = 64;
      rec.report = 0;
      records.push_back(rec);
    end
  endfunction

  function void check_checked_lists(bit [FRAME_W-1:0] last, string when);
    for (bit [FRAME_W-1:0] frame = checked_from; frame != last + 1'b1; frame++) begin
      sgn_grant_list list;
      grant_record_t expected[$];
      list = list_of(checked_port, frame);
      if (list == null) continue;
      expected_checked_list(frame, expected);
      if (list.empty_marker || list.records.size() != expected.size()) begin
        fail($sformatf("port %0d frame %0d %s: %0d records, expected %0d", checked_port, frame, when,
                       list.empty_marker ? 0 : list.records.size(), expected.size()));
        continue;
      end
      foreach (expected[i])
        if (list.records[i] != expected[i])
          fail($sformatf("port %0d frame %0d alloc 0x%03h %s: expected %s, seen %s", checked_port, frame,
                         expected[i].alloc_id, when, record_text(expected[i]), record_text(list.records[i])));
    end
  endfunction

  // Loads the ports, starts their ticks and runs the checked port for some frames.
  task run_traffic(int unsigned frames);
    bit [NUM_PORTS-1:0] mask;
    bit accepted;
    plan_load();
    mask = '0;
    for (int unsigned p = 0; p < busy_ports; p++) begin
      env.write_port_cfg(p, cfg[p], 1);
      env.framer[p].ready_percent = (p == checked_port) ? 100 : $urandom_range(100, 30);
      mask[p] = 1;
    end
    start_ports(mask, period / busy_ports, first);

    // The checked set commits at the second tick
    checked_from = first[checked_port] + 2'd2;
    foreach (specs[checked_port][i]) begin
      env.stage(COMMIT_ACTIVATE, specs[checked_port][i].alloc_id(), specs[checked_port][i].ctx, 0, accepted, 1,
                checked_from);
      if (!accepted) fail($sformatf("port %0d: activation of alloc 0x%03h for frame %0d refused", checked_port,
                                    specs[checked_port][i].alloc_id(), checked_from));
    end
    specs[checked_port].delete();
    mask[checked_port] = 0;
    provision_ports(mask, specs);
    wait_ticks(checked_port, frames + 2);
  endtask

  // Lists of the checked port up to the last tick, once that list has surely streamed.
  task check_recent(string when);
    bit [FRAME_W-1:0] last;
    last = env.model.list_frame[checked_port];
    env.wait_until(env.framer[checked_port].last_tick_cycle + cfg[checked_port].cutoff + JOB_BUDGET + 2_000);
    check_checked_lists(last, when);
  endtask

  // Stages changes for later frames, so the reset finds them in the FIFOs.
  task stage_ahead();
    for (int unsigned p = 0; p < busy_ports; p++) begin
      bit accepted;
      context_t ctx;
      bit [ALLOC_W-1:0] alloc_id;
      ctx = fixed_context(400 + p, 64, 2, 2);
      alloc_id = alloc_id_of(PORT_W'(p), LOCAL_W'(STALE_LOCAL + resets_done));
      env.stage(COMMIT_ACTIVATE, alloc_id, ctx, 6, accepted);
      if (!accepted) fail($sformatf("port %0d: activation of alloc 0x%03h six frames ahead refused", p, alloc_id));
      else stale_allocs.push_back(alloc_id);
    end
  endtask

  // Reset with a read, a write and a tick offered in the first cycle after it.
  task reset_block(int unsigned cycles, bit [AXI_ADDR_W-1:0] read_address, bit [AXI_DATA_W-1:0] read_expected,
                   bit [AXI_ADDR_W-1:0] write_address, bit [AXI_DATA_W-1:0] write_value, int unsigned tick_port);
    bit [AXI_DATA_W-1:0] data;
    bit [1:0] read_response;
    bit [1:0] write_response;
    bit [AXI_DATA_W-1:0] status;

    // Assert
    // The framers forget their lists before the first edge in reset and again just after it, because a list
    // cut by the reset ends without its last beat.
    @(axil.cb);
    ctrl.rst_n <= 1'b0;
    foreach (env.framer[p]) begin
      if (env.framer[p].in_list())
        $display("INFO: port %0d list %0d cut after %0d beats by reset %0d", p, env.framer[p].current.frame,
                 env.framer[p].current.records.size(), resets_done + 1);
      env.framer[p].reset();
    end
    @(axil.cb);
    #1;
    foreach (env.framer[p]) begin
      env.framer[p].reset();
      env.scoreboard.history[p].delete();
    end
    env.model.reset();
    env.scoreboard.reset();
    env.enabled = '0;
    foreach (quiet_stream[p]) begin
      quiet_stream[p] = 1;
      quiet_mark[p] = env.framer[p].ticks_taken;
    end
    foreach (provisioned[p]) provisioned[p].delete();
    reset_shadow();
    repeat (cycles - 2) @(axil.cb);
    #1;
    env.framer[tick_port].start_ticks(env.now() + 1, 16'($urandom), 1 << 30);
    @(axil.cb);

    // Release with the first-cycle requests
    ctrl.rst_n <= 1'b1;
    axil.arvalid <= 1'b1;
    axil.araddr <= read_address;
    axil.awvalid <= 1'b1;
    axil.awaddr <= write_address;
    axil.wvalid <= 1'b1;
    axil.wdata <= write_value;
    axil.wstrb <= 4'hF;
    axil.bready <= 1'b1;
    axil.rready <= 1'b1;
    @(axil.cb);
    reset_release_cycle = env.now();
    resets_done++;
    fork
      begin
        while (!axil.cb.arready) @(axil.cb);
        axil.arvalid <= 1'b0;
        while (!axil.cb.rvalid) @(axil.cb);
        data = axil.cb.rdata;
        read_response = axil.cb.rresp;
        axil.rready <= 1'b0;
      end
      begin
        while (!axil.cb.awready) @(axil.cb);
        axil.awvalid <= 1'b0;
      end
      begin
        while (!axil.cb.wready) @(axil.cb);
        axil.wvalid <= 1'b0;
      end
    join
    while (!axil.cb.bvalid) @(axil.cb);
    write_response = axil.cb.bresp;
    axil.bready <= 1'b0;
    env.framer[tick_port].ticking = 0;
    $display("INFO: reset %0d of %0d cycles, first-cycle requests answered %0d cycles after release", resets_done,
             cycles, env.now() - reset_release_cycle);
    if (read_response != AXI_OKAY || data != read_expected)
      fail($sformatf("read of 0x%04h in the first cycle after reset %0d: response %0d data 0x%08h, expected 0x%08h",
                     read_address, resets_done, read_response, data, read_expected));
    if (write_response != AXI_OKAY)
      fail($sformatf("write of 0x%04h offered in the first cycle after reset %0d: response %0d", write_address,
                     resets_done, write_response));
    env.axi.idle();
    shadow[write_address] = write_value & map[map_index[write_address]].mask;
    env.read_reg(REG_STATUS, status);
    if (status[0]) fail($sformatf("reset %0d: INIT_DONE already set %0d cycles after release", resets_done,
                                  env.now() - reset_release_cycle));
  endtask

  // During the sweep reads, staging and register writes go on, IND_CMD waits and ticks are ignored.
  task during_init(int unsigned tick_port);
    bit [AXI_DATA_W-1:0] status;
    bit [1:0] response;
    bit responded;
    bit accepted;
    int unsigned busy_reads;
    bit [ALLOC_W-1:0] sweep_alloc;

    // Staging command during the sweep, for the list where the checked set starts
    sweep_alloc = alloc_id_of(PORT_W'(checked_port), LOCAL_W'(SWEEP_LOCAL));
    env.stage(COMMIT_ACTIVATE, sweep_alloc, fixed_context(300, 64, 1, 1), 0, accepted, 1, first[checked_port] + 2'd2);
    if (!accepted) fail($sformatf("reset %0d: STAGE_CMD refused during the sweep", resets_done));
    for (int unsigned i = 0; i < STAGE_WORDS; i++)
      shadow[REG_STAGE_WORD0 + AXI_ADDR_W'(4 * i)] = env.model.stage_words[i] &
          map[map_index[REG_STAGE_WORD0 + AXI_ADDR_W'(4 * i)]].mask;
    shadow[port_reg(checked_port, PREG_STAGE)] = {first[checked_port] + 2'd2, 16'd1};
    expect_entry(map[map_index[port_reg(checked_port, PREG_STAGE)]], "after staging during the sweep");

    // Enabled port ticks during the sweep
    env.write_reg(REG_PORT_ENABLE, NUM_PORTS'(1) << tick_port);
    tick_once(tick_port, 16'($urandom));
    env.read_reg(REG_STATUS, status);
    if (status[0]) fail($sformatf("reset %0d: INIT_DONE set %0d cycles after release, before the tick could be checked",
                                  resets_done, env.now() - reset_release_cycle));
    expect_read(port_reg(tick_port, PREG_FRAME), 0, $sformatf("FRAME[%0d] after a tick during the sweep", tick_port));

    // IND_CMD held until the sweep ends
    env.axi.write_lock.get(1);
    fork
      env.axi.send_address(REG_IND_CMD, 0);
      env.axi.send_data({18'd0, IND_CONTEXT, sweep_alloc}, 4'hF, 0);
    join
    responded = 0;
    busy_reads = 0;
    fork
      begin
        env.axi.take_response(0, response);
        responded = 1;
      end
      begin
        while (!responded) begin
          env.read_reg(REG_STATUS, status);
          if (responded) break;
          if (status[AXI_DATA_W-1:2] != 0) fail($sformatf("reset %0d: STATUS 0x%08h while IND_CMD waits", resets_done,
                                                         status));
          if (!status[1]) begin
            env.wait_cycles(2);
            if (!responded)
              fail($sformatf("reset %0d: STATUS 0x%08h while IND_CMD waits for the sweep, expected IND_BUSY set",
                             resets_done, status));
            break;
          end
          busy_reads++;
        end
      end
    join
    env.axi.write_lock.put(1);
    if (response != AXI_OKAY)
      fail($sformatf("reset %0d: IND_CMD during the sweep: response %0d", resets_done, response));
    if (busy_reads == 0) fail($sformatf("reset %0d: IND_CMD answered before any status read completed", resets_done));
    expect_read(REG_STATUS, 32'h1, $sformatf("STATUS after the held IND_CMD response (reset %0d)", resets_done));
    for (int unsigned i = 0; i < IND_WORDS; i++)
      expect_read(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), 0,
                  $sformatf("IND_DATA%0d of alloc 0x%03h before its commit", i, sweep_alloc));
    expect_read(port_reg(tick_port, PREG_FRAME), 0, $sformatf("FRAME[%0d] after the sweep", tick_port));
    env.write_reg(REG_PORT_ENABLE, 0);
    $display("INFO: reset %0d: IND_CMD held over %0d status reads, INIT_DONE %0d cycles after release", resets_done,
             busy_reads, env.now() - reset_release_cycle);
  endtask

  // A write and a read left waiting for bready and rready, so the reset finds both responses pending.
  task leave_responses_pending();
    axil.awvalid <= 1'b1;
    axil.awaddr <= port_reg($urandom_range(NUM_PORTS - 1), PREG_DEADLINE);
    axil.wvalid <= 1'b1;
    axil.wdata <= $urandom;
    axil.wstrb <= 4'hF;
    axil.bready <= 1'b0;
    axil.arvalid <= 1'b1;
    axil.araddr <= REG_ID;
    axil.rready <= 1'b0;
    fork
      begin
        do @(axil.cb); while (!axil.cb.awready);
        axil.awvalid <= 1'b0;
      end
      begin
        do @(axil.cb); while (!axil.cb.wready);
        axil.wvalid <= 1'b0;
      end
      begin
        do @(axil.cb); while (!axil.cb.arready);
        axil.arvalid <= 1'b0;
      end
    join
    while (!(axil.cb.bvalid && axil.cb.rvalid)) @(axil.cb);
  endtask

  // One reset in mid-traffic and what follows it.
  task reset_and_recover(bit [AXI_ADDR_W-1:0] read_address, bit [AXI_DATA_W-1:0] read_expected,
                         bit [AXI_ADDR_W-1:0] written, bit [AXI_DATA_W-1:0] value, bit [AXI_DATA_W-1:0] restore);
    int unsigned tick_port;
    tick_port = $urandom_range(NUM_PORTS - 1);
    leave_responses_pending();
    reset_block($urandom_range(12, 3), read_address, read_expected, written, value, tick_port);
    choose_first();
    during_init(tick_port);
    expect_map($sformatf("after reset %0d", resets_done));
    env.write_reg(written, restore);
    shadow[written] = restore;

    // Recovery
    sweep_entry = 1;
    run_traffic(6);
    check_recent($sformatf("after reset %0d", resets_done));
  endtask

  virtual task run();
    int unsigned streaming;
    longint unsigned reset_at;

    checked_port = $urandom_range(busy_ports - 1);
    streaming = (checked_port + 1) % busy_ports;
    env.scoreboard.keep_history = 1;
    bring_up();
    wait_init_done("power-up");
    $display("INFO: checked port %0d, busy ports 0 to %0d", checked_port, busy_ports - 1);

    // TRAFFIC, THEN RESET WHILE A LIST STREAMS
    choose_first();
    sweep_entry = 0;
    run_traffic(3);
    check_recent("before reset");
    stage_ahead();
    env.framer[streaming].ready_percent = 25;
    wait_ticks(streaming, 1);
    while (!(env.framer[streaming].in_list() && env.framer[streaming].current.records.size() > 0)) @(ctrl.cb);
    env.wait_cycles($urandom_range(2));
    reset_and_recover(port_reg(checked_port, PREG_CAPACITY), RESET_CAPACITY,
                      port_reg($urandom_range(NUM_PORTS - 1), PREG_CUTOFF), 32'($urandom_range(30_000, 100)),
                      RESET_CUTOFF);

    // RESET WHILE A TICK'S COMMIT, WALK OR JOB RUNS
    stage_ahead();
    wait_ticks(checked_port, 1);
    reset_at = env.framer[checked_port].last_tick_cycle + $urandom_range(4_000 + JOB_BUDGET, 1);
    env.wait_until(reset_at);
    $display("INFO: second reset %0d cycles after a tick of port %0d",
             reset_at - env.framer[checked_port].last_tick_cycle, checked_port);
    reset_and_recover(REG_ID, BLOCK_ID, REG_IRQ_ENABLE, 32'($urandom), 0);

    env.finish(64);

    // Entries staged before a reset never commit
    foreach (stale_allocs[i]) begin
      bit [IND_WORDS*AXI_DATA_W-1:0] word;
      env.read_indirect(IND_CONTEXT, stale_allocs[i], IND_WORDS, word);
      if (word != 0)
        fail($sformatf("port %0d alloc 0x%03h: context 0x%0h, staged before a reset and lost with it, expected 0",
                       stale_allocs[i][ALLOC_W-1:LOCAL_W], stale_allocs[i], word));
    end
    $display("RESULT: reset_traffic %0d resets in mid-traffic, %0d edges in reset watched, port %0d lists checked",
             resets_done, reset_edges, checked_port);
  endtask
endclass
