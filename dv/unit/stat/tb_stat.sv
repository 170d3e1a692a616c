// Loop indices and counters are plain ints whose upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
module tb_stat;
  import sgn_pkg::*;
  import sgn_unit_pkg::*;

  localparam int unsigned NUM_SOURCES = 2;
  localparam int unsigned SOURCE_CTX = 0;
  localparam int unsigned SOURCE_CAL = 1;
  localparam int unsigned NUM_ERR_SOURCES = 5;  // regs, cal, seq, rpt, act
  localparam int unsigned ERR_SOURCE_REGS = 0;
  localparam int unsigned ERR_SOURCE_CAL = 1;
  localparam int unsigned ERR_SOURCE_SEQ = 2;
  localparam int unsigned ERR_SOURCE_RPT = 3;
  localparam int unsigned ERR_SOURCE_ACT = 4;
  localparam int unsigned DELTA_MAX = (1 << DELTA_W) - 1;
  localparam int unsigned HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int unsigned COUNT_MAX = (1 << ERR_COUNT_W) - 1;
  localparam int unsigned MISS_MAX = (1 << MISS_W) - 1;
  localparam int unsigned HOT_IDS = 4;

  // DESIGN
  logic clk;
  logic rst_n;
  logic hold_reset;
  logic irq;
  logic init_done;

  sgn_stat_if source_bus[NUM_SOURCES] ();
  sgn_err_if regs_err ();
  sgn_err_if seq_err ();
  sgn_err_if cal_err ();
  sgn_err_if rpt_err ();
  sgn_err_if act_err ();
  sgn_csr_if csr ();

  sgn_stat u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_port  (source_bus[SOURCE_CTX].sink),
      .cal_port  (source_bus[SOURCE_CAL].sink),
      .regs_err  (regs_err.sink),
      .seq_err   (seq_err.sink),
      .cal_err   (cal_err.sink),
      .rpt_err   (rpt_err.sink),
      .act_err   (act_err.sink),
      .csr       (csr.slave),
      .irq       (irq),
      .init_done (init_done)
  );

  /* verilator lint_off PINCONNECTEMPTY */  // the cycle count is not used here
  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TEST STATE
  typedef struct {
    stat_kind_e  kind;
    int unsigned port;
    int unsigned local_index;
    int unsigned granted;  // deltas of a flush or a read
    int unsigned used;
    int unsigned idle;
  } stat_event_t;

  // SOURCE BUSES
  logic bus_valid[NUM_SOURCES];
  stat_event_t bus_event[NUM_SOURCES];
  logic bus_ready[NUM_SOURCES];
  logic bus_rsp_valid[NUM_SOURCES];
  stat_word_t bus_rsp_data[NUM_SOURCES];

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_bus
    assign source_bus[source].valid = bus_valid[source];
    assign source_bus[source].kind = bus_event[source].kind;
    assign source_bus[source].port = PORT_W'(bus_event[source].port);
    assign source_bus[source].local_index = LOCAL_W'(bus_event[source].local_index);
    assign source_bus[source].delta = '{
            granted: DELTA_W'(bus_event[source].granted),
            used: DELTA_W'(bus_event[source].used),
            idle: DELTA_W'(bus_event[source].idle)
        };
    assign bus_ready[source] = source_bus[source].ready;
    assign bus_rsp_valid[source] = source_bus[source].rsp_valid;
    assign bus_rsp_data[source] = source_bus[source].rsp_data;
  end

  longint cycle;
  int unsigned seed;

  // Traffic knobs
  int unsigned source_rate[NUM_SOURCES];  // percent of cycles a new event is offered
  int unsigned kind_weight[4];  // flush, miss, zero, read
  int unsigned error_rate;  // percent of cycles per source with a pulse
  int unsigned csr_rate;
  stat_event_t script[NUM_SOURCES][$];

  // Source drivers
  logic offered[NUM_SOURCES];
  stat_event_t offer[NUM_SOURCES];
  logic accepted[NUM_SOURCES];
  int unsigned stalls[NUM_SOURCES];
  int unsigned passed_over[NUM_SOURCES];
  longint accepted_count[NUM_SOURCES];
  int unsigned hot_port[HOT_IDS];
  int unsigned hot_local[HOT_IDS];

  // Error and register drivers
  err_vec_t [NUM_PORTS-1:0] pulse[NUM_ERR_SOURCES];
  logic csr_valid;
  logic csr_write;
  logic [AXI_ADDR_W-1:0] csr_addr;
  logic [AXI_DATA_W-1:0] csr_wdata;
  logic forced_pulse;
  typedef struct {
    logic write;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] wdata;
  } register_access_t;
  register_access_t register_script[$];
  int unsigned forced_port;
  int unsigned forced_cause;

  // MODEL
  stat_word_t model_word[NUM_ALLOCS];
  stat_word_t expected_rsp[NUM_SOURCES][$];
  err_vec_t model_status[NUM_PORTS];
  err_vec_t model_enable[NUM_PORTS];
  int unsigned model_count[NUM_PORTS][NUM_ERRS];
  logic [NUM_PORTS-1:0] model_irq_enable;
  logic model_irq;
  logic rdata_due;
  logic hit_due;
  logic hit_expected;
  logic [AXI_DATA_W-1:0] rdata_expected;
  bit register_address[logic [AXI_ADDR_W-1:0]];
  longint responses_checked;
  longint register_reads_checked;
  bit capture_reads;  // keep the read answers for the exact wrap
  stat_word_t captured[$];

  function automatic logic [AXI_ADDR_W-1:0] port_register(int unsigned port, logic [7:0] offset);
    return AXI_ADDR_W'(int'(REG_PORT_BASE) + port * PORT_STRIDE + int'(offset));
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] count_register(int unsigned port, int unsigned cause);
    return port_register(port, PREG_ERR_COUNT0) + AXI_ADDR_W'(4 * cause);
  endfunction

  function automatic int unsigned alloc_of(int unsigned port, int unsigned local_index);
    return port * ALLOCS_PER_PORT + local_index;
  endfunction

  function automatic string word_text(stat_word_t word);
    return $sformatf("granted %0d used %0d idle %0d misses %0d", word.granted, word.used, word.idle,
                     word.misses);
  endfunction

  // STATISTICS MODEL
  function automatic void model_reset();
    foreach (model_word[index]) model_word[index] = '0;
    for (int source = 0; source < NUM_SOURCES; source++) expected_rsp[source].delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      model_status[port] = '0;
      model_enable[port] = '0;
      for (int cause = 0; cause < NUM_ERRS; cause++) model_count[port][cause] = 0;
    end
    model_irq_enable = '0;
    model_irq = 1'b0;
    rdata_due = 1'b0;
    hit_due = 1'b0;
  endfunction

  function automatic void model_apply(int unsigned source, stat_event_t item);
    int unsigned index;
    index = alloc_of(item.port, item.local_index);
    case (item.kind)
      STAT_FLUSH: model_word[index] = with_deltas(model_word[index], item);
      STAT_MISS: if (model_word[index].misses != MISS_W'(MISS_MAX)) model_word[index].misses++;
      STAT_ZERO: model_word[index] = '0;
      STAT_READ: expected_rsp[source].push_back(with_deltas(model_word[index], item));
      default: fail("testbench offered an undefined event kind");
    endcase
  endfunction

  function automatic stat_word_t with_deltas(stat_word_t word, stat_event_t item);
    stat_word_t sum;
    sum = word;
    sum.granted = word.granted + COUNTER_W'(item.granted);
    sum.used = word.used + COUNTER_W'(item.used);
    sum.idle = word.idle + COUNTER_W'(item.idle);
    return sum;
  endfunction

  function automatic bit additive(stat_kind_e kind);
    return (kind == STAT_FLUSH) || (kind == STAT_MISS);
  endfunction

  // REGISTER MODEL
  function automatic void build_register_map();
    register_address[REG_IRQ_STATUS] = 1'b1;
    register_address[REG_IRQ_ENABLE] = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      register_address[port_register(port, PREG_ERR_STATUS)] = 1'b1;
      register_address[port_register(port, PREG_ERR_ENABLE)] = 1'b1;
      for (int cause = 0; cause < NUM_ERRS; cause++) begin
        register_address[count_register(port, cause)] = 1'b1;
      end
    end
  endfunction

  function automatic logic [NUM_PORTS-1:0] model_irq_status();
    logic [NUM_PORTS-1:0] status;
    for (int port = 0; port < NUM_PORTS; port++) begin
      status[port] = |(model_status[port] & model_enable[port]);
    end
    return status;
  endfunction

  // Decodes the address the long way, from the register list, into a port and a field.
  function automatic void register_field(logic [AXI_ADDR_W-1:0] addr, output int port,
                                         output int field);
    port  = -1;
    field = -1;
    for (int candidate = 0; candidate < NUM_PORTS; candidate++) begin
      if (addr == port_register(candidate, PREG_ERR_STATUS)) begin
        port  = candidate;
        field = 100;
      end
      if (addr == port_register(candidate, PREG_ERR_ENABLE)) begin
        port  = candidate;
        field = 101;
      end
      for (int cause = 0; cause < NUM_ERRS; cause++) begin
        if (addr == count_register(candidate, cause)) begin
          port  = candidate;
          field = cause;
        end
      end
    end
  endfunction

  function automatic logic [AXI_DATA_W-1:0] model_read(logic [AXI_ADDR_W-1:0] addr);
    int port;
    int field;
    if (addr == REG_IRQ_STATUS) return AXI_DATA_W'(model_irq_status());
    if (addr == REG_IRQ_ENABLE) return AXI_DATA_W'(model_irq_enable);
    register_field(addr, port, field);
    if (port < 0) return '0;
    if (field == 100) return AXI_DATA_W'(model_status[port]);
    if (field == 101) return AXI_DATA_W'(model_enable[port]);
    return AXI_DATA_W'(model_count[port][field]);
  endfunction

  // One cycle of the error registers: pulses and the register write of this cycle.
  function automatic void model_error_cycle();
    int port;
    int field;
    bit clear_count[NUM_PORTS][NUM_ERRS];
    err_vec_t clear_status[NUM_PORTS];

    foreach (clear_status[index]) clear_status[index] = '0;
    foreach (clear_count[index, cause]) clear_count[index][cause] = 1'b0;

    if (csr_valid && csr_write) begin
      if (csr_addr == REG_IRQ_ENABLE) model_irq_enable = csr_wdata[NUM_PORTS-1:0];
      register_field(csr_addr, port, field);
      if (port >= 0) begin
        if (field == 100) clear_status[port] = csr_wdata[NUM_ERRS-1:0];
        else if (field == 101) model_enable[port] = csr_wdata[NUM_ERRS-1:0];
        else clear_count[port][field] = 1'b1;
      end
    end

    for (int index = 0; index < NUM_PORTS; index++) begin
      for (int cause = 0; cause < NUM_ERRS; cause++) begin
        int unsigned pulses;
        pulses = 0;
        for (int source = 0; source < NUM_ERR_SOURCES; source++) begin
          pulses += pulse[source][index][cause];
        end
        if (clear_count[index][cause]) model_count[index][cause] = 0;
        model_count[index][cause] += pulses;
        if (model_count[index][cause] > COUNT_MAX) model_count[index][cause] = COUNT_MAX;
        if (pulses != 0) model_status[index][cause] = 1'b1;
        else if (clear_status[index][cause]) model_status[index][cause] = 1'b0;
      end
    end
  endfunction

  // TRAFFIC
  // Misses come from the calendar and every other event from the Alloc-ID word banks.
  function automatic bit source_offers(int unsigned source, int kind);
    if (source == SOURCE_CAL) return kind == int'(STAT_MISS);
    return kind != int'(STAT_MISS);
  endfunction

  function automatic stat_event_t random_event(int unsigned source);
    stat_event_t item;
    int unsigned total;
    int unsigned pick;
    int unsigned place;

    total = 0;
    for (int kind = 0; kind < 4; kind++) begin
      if (!source_offers(source, kind)) continue;
      total += kind_weight[kind];
    end
    pick = $urandom_range(total - 1);
    item.kind = (source == SOURCE_CAL) ? STAT_MISS : STAT_FLUSH;
    for (int kind = 0; kind < 4; kind++) begin
      if (!source_offers(source, kind)) continue;
      if (pick < kind_weight[kind]) begin
        item.kind = stat_kind_e'(kind);
        break;
      end
      pick -= kind_weight[kind];
    end

    place = $urandom_range(99);
    if (place < 45) begin
      int unsigned hot;
      hot = $urandom_range(HOT_IDS - 1);
      item.port = hot_port[hot];
      item.local_index = hot_local[hot];
    end else if (place < 75) begin
      item.port = hot_port[0];
      item.local_index = $urandom_range(ALLOCS_PER_PORT - 1);
    end else begin
      item.port = $urandom_range(NUM_PORTS - 1);
      item.local_index = $urandom_range(ALLOCS_PER_PORT - 1);
    end

    if ($urandom_range(9) == 0) item.granted = DELTA_MAX;
    else item.granted = $urandom_range(DELTA_MAX);
    item.used = ($urandom_range(3) == 0) ? 0 : $urandom_range(DELTA_MAX);
    item.idle = ($urandom_range(1) == 0) ? 0 : $urandom_range(DELTA_MAX);
    return item;
  endfunction

  function automatic void drive_bus(int unsigned source, logic valid, stat_event_t item);
    bus_valid[source] = valid;
    bus_event[source] = item;
  endfunction

  function automatic void drive_sources();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!offered[source] || accepted[source]) begin
        offered[source] = 1'b0;
        if (script[source].size() != 0) begin
          offered[source] = 1'b1;
          offer[source]   = script[source].pop_front();
        end else if ($urandom_range(99) < source_rate[source]) begin
          offered[source] = 1'b1;
          offer[source]   = random_event(source);
        end
      end
      if (offered[source]) begin
        drive_bus(source, 1'b1, offer[source]);
      end else begin
        drive_bus(source, 1'b0, random_event(source));
      end
    end
  endfunction

  function automatic void drive_errors();
    for (int source = 0; source < NUM_ERR_SOURCES; source++) begin
      pulse[source] = '0;
      if ($urandom_range(99) < error_rate) begin
        pulse[source][$urandom_range(NUM_PORTS-1)][$urandom_range(NUM_ERRS-1)] = 1'b1;
        if ($urandom_range(3) == 0) begin
          pulse[source][$urandom_range(NUM_PORTS-1)][$urandom_range(NUM_ERRS-1)] = 1'b1;
        end
      end
      if (forced_pulse) pulse[source][forced_port][forced_cause] = 1'b1;
    end
    regs_err.pulse = pulse[ERR_SOURCE_REGS];
    cal_err.pulse  = pulse[ERR_SOURCE_CAL];
    seq_err.pulse  = pulse[ERR_SOURCE_SEQ];
    rpt_err.pulse  = pulse[ERR_SOURCE_RPT];
    act_err.pulse  = pulse[ERR_SOURCE_ACT];
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] random_address();
    int unsigned port;
    int unsigned pick;
    port = $urandom_range(NUM_PORTS - 1);
    pick = $urandom_range(99);
    if (pick < 5) return REG_IRQ_STATUS;
    if (pick < 12) return REG_IRQ_ENABLE;
    if (pick < 35) return port_register(port, PREG_ERR_STATUS);
    if (pick < 50) return port_register(port, PREG_ERR_ENABLE);
    if (pick < 88) return count_register(port, $urandom_range(NUM_ERRS - 1));
    case ($urandom_range(
        6
    ))
      0: return REG_ID;
      1: return port_register(port, PREG_CUTOFF);
      2: return count_register(port, NUM_ERRS);
      3: return port_register(port, PREG_ERR_STATUS) + AXI_ADDR_W'(1);
      4: return port_register(NUM_PORTS, PREG_ERR_STATUS);
      5: return port_register(port, PREG_JOB_CYCLES);
      default: return AXI_ADDR_W'($urandom);
    endcase
  endfunction

  function automatic void drive_register_access();
    csr_valid = $urandom_range(99) < csr_rate;
    csr_write = $urandom_range(99) < 40;
    csr_addr  = random_address();
    csr_wdata = $urandom;
    if ($urandom_range(3) == 0) csr_wdata = '1;
    if (register_script.size() != 0) begin
      register_access_t access;
      access = register_script.pop_front();
      csr_valid = 1'b1;
      csr_write = access.write;
      csr_addr = access.addr;
      csr_wdata = access.wdata;
    end
    csr.valid = csr_valid;
    csr.write = csr_write;
    csr.addr  = csr_addr;
    csr.wdata = csr_wdata;
  endfunction

  // SAMPLING
  // Called just before the rising edge, when every input and output of the cycle has settled.
  function automatic void sample ();
    int unsigned accepted_sources[$];

    // Responses and register read data of this cycle
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (bus_rsp_valid[source]) begin
        if (expected_rsp[source].size() == 0) begin
          fail($sformatf("source %0d got a response without a read", source));
        end
        if (bus_rsp_data[source] !== expected_rsp[source][0]) begin
          fail($sformatf(
               "source %0d read returned %s, expected %s",
               source,
               word_text(
                   bus_rsp_data[source]
               ),
               word_text(
                   expected_rsp[source][0]
               )
               ));
        end
        if (capture_reads && (source == SOURCE_CTX)) captured.push_back(bus_rsp_data[source]);
        void'(expected_rsp[source].pop_front());
        responses_checked++;
      end
    end
    if (hit_due && (csr.hit !== hit_expected)) begin
      fail($sformatf("hit is %b, expected %b", csr.hit, hit_expected));
    end
    if (rdata_due) begin
      if (csr.rdata !== rdata_expected) begin
        fail($sformatf("register read returned %h, expected %h", csr.rdata, rdata_expected));
      end
      register_reads_checked++;
    end
    if (irq !== (model_irq && rst_n))
      fail($sformatf("irq is %b, expected %b", irq, model_irq && rst_n));

    // Reset ends the cycle with every model cleared
    if (!rst_n) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (bus_ready[source]) fail("an event was accepted during reset");
        accepted[source] = 1'b0;
      end
      for (int source = 0; source < NUM_SOURCES; source++) passed_over[source] = 0;
      model_reset();
      return;
    end

    // Handshakes
    for (int source = 0; source < NUM_SOURCES; source++) begin
      accepted[source] = bus_valid[source] && bus_ready[source];
      if (bus_ready[source] && !init_done) fail("an event was accepted before init_done");
      if (bus_valid[source] && !bus_ready[source]) stalls[source]++;
      if (accepted[source]) begin
        accepted_sources.push_back(source);
        accepted_count[source]++;
      end
    end

    // Events taken in one cycle have no observable order, so they must commute.
    foreach (accepted_sources[first]) begin
      foreach (accepted_sources[second]) begin
        stat_event_t a;
        stat_event_t b;
        if (second <= first) continue;
        a = offer[accepted_sources[first]];
        b = offer[accepted_sources[second]];
        if ((a.port == b.port) && (a.local_index == b.local_index) && !(additive(
                a.kind
            ) && additive(
                b.kind
            ))) begin
          fail("two events on one Alloc-ID were accepted in one cycle in no defined order");
        end
      end
    end
    // No waiting source is passed over more than once by each of the others.
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (accepted[source] || !bus_valid[source]) passed_over[source] = 0;
      else if (accepted_sources.size() != 0) passed_over[source]++;
      if (passed_over[source] >= NUM_SOURCES) fail($sformatf("source %0d is starved", source));
    end
    foreach (accepted_sources[position]) begin
      model_apply(accepted_sources[position], offer[accepted_sources[position]]);
    end

    // Registers
    hit_due = csr_valid;
    if (hit_due) hit_expected = register_address.exists(csr_addr);
    rdata_due = csr_valid && !csr_write;
    if (rdata_due) begin
      rdata_expected = register_address.exists(csr_addr) ? model_read(csr_addr) : '0;
    end
    model_irq = |(model_irq_status() & model_irq_enable);
    model_error_cycle();
  endfunction

  // COVERAGE
  // Probes of the bank pipeline show that the traffic reached every forwarding distance and the
  // bank conflict, so a pass means those paths were compared against the model.
  longint forwarded[4];
  longint bank_conflicts;

  always @(posedge clk) begin
    if (rst_n && u_dut.issue) forwarded[u_dut.head_forward] <= forwarded[u_dut.head_forward] + 1;
    if (rst_n && !u_dut.issue && u_dut.head_valid) bank_conflicts <= bank_conflicts + 1;
  end

  // CYCLE
  task automatic step();
    @(negedge clk);
    rst_n = !hold_reset;
    drive_sources();
    drive_errors();
    drive_register_access();
    #(HALF_PERIOD - 1);
    sample ();
    cycle++;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic quiet();
    for (int source = 0; source < NUM_SOURCES; source++) source_rate[source] = 0;
    error_rate = 0;
    csr_rate   = 0;
  endtask

  function automatic bit scripts_empty();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if ((script[source].size() != 0) || (offered[source] && !accepted[source])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit responses_pending();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (expected_rsp[source].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Runs until every offered event is accepted and every read answered.
  task automatic drain(int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (!scripts_empty() || responses_pending()) begin
      step();
      waited++;
      if (waited > limit) fail($sformatf("%s did not drain in %0d cycles", what, limit));
    end
  endtask

  // Every source offers an event through the reset, so a transfer taken in reset is seen.
  task automatic reset_design(int unsigned cycles);
    for (int source = 0; source < NUM_SOURCES; source++) begin
      script[source].push_back(random_event(source));
    end
    hold_reset = 1'b1;
    repeat (cycles) step();
    hold_reset = 1'b0;
  endtask

  task automatic wait_init();
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      step();
      waited++;
      if (waited > ALLOCS_PER_PORT + 8) fail("init_done did not rise after the sweep");
    end
  endtask

  function automatic stat_event_t make_event(stat_kind_e kind, int unsigned port,
                                             int unsigned local_index, int unsigned granted,
                                             int unsigned used, int unsigned idle);
    stat_event_t item;
    item.kind = kind;
    item.port = port % NUM_PORTS;
    item.local_index = local_index % ALLOCS_PER_PORT;
    item.granted = granted;
    item.used = used;
    item.idle = idle;
    return item;
  endfunction

  task automatic read_all(string what);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int local_index = 0; local_index < ALLOCS_PER_PORT; local_index++) begin
        script[SOURCE_CTX].push_back(make_event(STAT_READ, port, local_index, 0, 0, 0));
      end
    end
    drain(8 * NUM_ALLOCS, what);
  endtask

  // Throughput of one source alone, from the first offer to the answer of a closing read.
  task automatic timed_burst(int unsigned source, stat_event_t items[$], int unsigned limit,
                             string what, output int unsigned stall_cycles);
    longint start;
    int unsigned stall_start;
    start = cycle;
    stall_start = stalls[source];
    foreach (items[index]) script[source].push_back(items[index]);
    while (script[source].size() != 0 || (offered[source] && !accepted[source])) step();
    script[SOURCE_CTX].push_back(make_event(STAT_READ, items[$].port, items[$].local_index, 0, 0, 0));
    drain(4 * limit, what);
    stall_cycles = stalls[source] - stall_start;
    $display("tb_stat: %s: %0d events answered after %0d cycles, %0d stall cycles", what,
             items.size(), cycle - start, stall_cycles);
    if (cycle - start > longint'(limit)) begin
      fail($sformatf("%s took %0d cycles, limit %0d", what, cycle - start, limit));
    end
  endtask

  // PHASES
  task automatic phase_sweep();
    quiet();
    read_all("sweep read-back");
  endtask

  task automatic phase_random(int unsigned cycles, bit with_reset);
    int unsigned reset_at;
    kind_weight = '{55, 15, 5, 25};
    source_rate = '{80, 40};
    error_rate = 20;
    csr_rate = 50;
    reset_at = with_reset ? $urandom_range(cycles / 4, 3 * cycles / 4) : cycles;
    run(reset_at);
    if (with_reset) begin
      reset_design($urandom_range(1, 6));
      wait_init();
      run(cycles - reset_at);
    end
    quiet();
    drain(4 * STAT_QUEUE_DEPTH + 64, "random traffic");
  endtask

  task automatic phase_bursts();
    stat_event_t items[$];
    int unsigned stall_cycles;
    quiet();

    // A burst of 512 flushes on one port: the queue takes it whole.
    items.delete();
    for (int index = 0; index < MAX_RECORDS; index++) begin
      items.push_back(make_event(STAT_FLUSH, 3 % NUM_PORTS, index % ALLOCS_PER_PORT, index + 1, 0, 0));
    end
    timed_burst(SOURCE_CTX, items, 2 * MAX_RECORDS + 32, "flush burst on one bank", stall_cycles);
    if (stall_cycles != 0) fail("the flush burst was held back by the queue");

    // One Alloc-ID back to back: forwarding gives one event per cycle.
    items.delete();
    for (int index = 0; index < 2000; index++) begin
      if (index % 7 == 3) begin
        items.push_back(make_event(STAT_READ, 1 % NUM_PORTS, 17 % ALLOCS_PER_PORT, $urandom_range(DELTA_MAX),
                                   $urandom_range(DELTA_MAX), $urandom_range(99)));
      end else begin
        items.push_back(make_event(STAT_FLUSH, 1 % NUM_PORTS, 17 % ALLOCS_PER_PORT,
                                   $urandom_range(DELTA_MAX), $urandom_range(DELTA_MAX),
                                   $urandom_range(99)));
      end
    end
    timed_burst(SOURCE_CTX, items, 2000 + 32, "one Alloc-ID back to back", stall_cycles);

    // Banks in turn: one event per cycle.
    items.delete();
    for (int index = 0; index < 2000; index++) begin
      items.push_back(make_event(STAT_FLUSH, index % NUM_PORTS, (index / NUM_PORTS) % ALLOCS_PER_PORT,
                                 $urandom_range(1000), 0, 0));
    end
    timed_burst(SOURCE_CTX, items, 2000 + 32, "banks in turn", stall_cycles);

    // Distinct words of one bank: one read and one write each.
    items.delete();
    for (int index = 0; index < 1000; index++) begin
      items.push_back(make_event(STAT_FLUSH, 5 % NUM_PORTS, index % ALLOCS_PER_PORT, 0, index, 1000 - index));
    end
    timed_burst(SOURCE_CTX, items, 2 * 1000 + 32, "distinct words of one bank", stall_cycles);
  endtask

  // Both sources offer without a gap into one bank, so the queue fills and ready drops.
  task automatic phase_full_queue();
    int unsigned stall_start;
    quiet();
    stall_start = stalls[SOURCE_CTX];
    for (int index = 0; index < 3000; index++) begin
      stat_kind_e kind;
      if (index % 5 == 0) kind = STAT_READ;
      else if (index % 11 == 0) kind = STAT_ZERO;
      else kind = STAT_FLUSH;
      script[SOURCE_CTX].push_back(make_event(kind, 6 % NUM_PORTS, (index * 3) % 40, $urandom_range(5000),
                                              $urandom_range(5000), 0));
      script[SOURCE_CAL].push_back(make_event(STAT_MISS, 6 % NUM_PORTS, (index * 3 + 1) % 40, 0, 0, 0));
    end
    drain(20_000, "full queue");
    if (stalls[SOURCE_CTX] == stall_start) fail("the queue never filled");
  endtask

  // A flush and a read of one Alloc-ID in adjacent cycles in both orders. Whichever comes first,
  // the read answers the counters plus every delta once, because a flushed delta has left the
  // word the read carries its deltas from.
  task automatic phase_flush_read();
    int unsigned local_index;
    stat_word_t answers[2];
    quiet();
    local_index = 321 % ALLOCS_PER_PORT;
    for (int order = 0; order < 2; order++) begin
      script[SOURCE_CTX].push_back(make_event(STAT_ZERO, 7 % NUM_PORTS, local_index, 0, 0, 0));
      script[SOURCE_CTX].push_back(make_event(STAT_FLUSH, 7 % NUM_PORTS, local_index, 1000, 2000, 3000));
      if (order == 0) begin
        // Flushed first: the read finds the deltas already zero in the word
        script[SOURCE_CTX].push_back(make_event(STAT_FLUSH, 7 % NUM_PORTS, local_index, 40_000, 50, 6));
        script[SOURCE_CTX].push_back(make_event(STAT_READ, 7 % NUM_PORTS, local_index, 0, 0, 0));
      end else begin
        // Read first: it carries the deltas, and the flush behind it lands them
        script[SOURCE_CTX].push_back(make_event(STAT_READ, 7 % NUM_PORTS, local_index, 40_000, 50, 6));
        script[SOURCE_CTX].push_back(make_event(STAT_FLUSH, 7 % NUM_PORTS, local_index, 40_000, 50, 6));
      end
      captured.delete();
      capture_reads = 1'b1;
      drain(64, "flush and read");
      capture_reads = 1'b0;
      if (captured.size() != 1) fail("flush and read gave no single answer");
      answers[order] = captured.pop_front();
    end
    if (answers[0] != answers[1])
      fail($sformatf("read answered %s after the flush and %s before it", word_text(answers[0]),
                     word_text(answers[1])));
    if (answers[0].granted != COUNTER_W'(41_000)) fail("flush and read counted a delta twice or not at all");

    // Deltas one below their overflow, flushed and read
    script[SOURCE_CTX].push_back(make_event(STAT_FLUSH, 7 % NUM_PORTS, local_index, DELTA_MAX, DELTA_MAX,
                                            DELTA_MAX));
    script[SOURCE_CTX].push_back(make_event(STAT_READ, 7 % NUM_PORTS, local_index, DELTA_MAX, DELTA_MAX,
                                            DELTA_MAX));
    drain(64, "deltas one below overflow");
    $display("tb_stat: flush and read in both orders answered %s", word_text(answers[0]));
  endtask

  task automatic phase_miss_saturation();
    quiet();
    script[SOURCE_CTX].push_back(make_event(STAT_ZERO, 2 % NUM_PORTS, 9 % ALLOCS_PER_PORT, 0, 0, 0));
    drain(64, "zero before misses");
    for (int index = 0; index < MISS_MAX + 3; index++) begin
      script[SOURCE_CAL].push_back(make_event(STAT_MISS, 2 % NUM_PORTS, 9 % ALLOCS_PER_PORT, 0, 0, 0));
    end
    drain(MISS_MAX + 200, "miss stream");
    if (model_word[alloc_of(2%NUM_PORTS, 9%ALLOCS_PER_PORT)].misses != MISS_W'(MISS_MAX)) begin
      fail("miss model did not saturate");
    end
    script[SOURCE_CTX].push_back(make_event(STAT_READ, 2 % NUM_PORTS, 9 % ALLOCS_PER_PORT, 0, 0, 0));
    drain(64, "read after misses");
  endtask

  // EXACT WRAP
  // Each counter is summed 64 bits wide and reduced modulo 2^48 on its own, and every read is
  // compared as the five IND_DATA registers show it, with each field placed by its bit numbers.
  localparam longint COUNTER_SPAN = longint'(1) << COUNTER_W;
  localparam int unsigned DATA_REGISTERS = 5;
  localparam int unsigned GRANTED_LSB = 112;
  localparam int unsigned USED_LSB = 64;
  localparam int unsigned IDLE_LSB = 16;
  localparam int unsigned MISSES_LSB = 0;
  localparam int unsigned IDLE_STEP = 1 << 17;

  typedef struct {
    longint granted;
    longint used;
    longint idle;
    int unsigned misses;
  } exact_count_t;

  typedef logic [DATA_REGISTERS*AXI_DATA_W-1:0] ind_image_t;

  function automatic exact_count_t exact_of(stat_word_t word);
    exact_count_t count;
    count.granted = longint'(word.granted);
    count.used = longint'(word.used);
    count.idle = longint'(word.idle);
    count.misses = int'(word.misses);
    return count;
  endfunction

  function automatic exact_count_t exact_next(exact_count_t count, stat_event_t item);
    exact_count_t next;
    next = count;
    case (item.kind)
      STAT_FLUSH: next = exact_sum(count, item);
      STAT_MISS: if (count.misses < MISS_MAX) next.misses = count.misses + 1;
      default: ;
    endcase
    return next;
  endfunction

  // Counters plus the deltas of an event, each modulo 2^48
  function automatic exact_count_t exact_sum(exact_count_t count, stat_event_t item);
    exact_count_t sum;
    sum = count;
    sum.granted = (count.granted + longint'(item.granted)) % COUNTER_SPAN;
    sum.used = (count.used + longint'(item.used)) % COUNTER_SPAN;
    sum.idle = (count.idle + longint'(item.idle)) % COUNTER_SPAN;
    return sum;
  endfunction

  function automatic ind_image_t image_of(exact_count_t count);
    ind_image_t image;
    image = '0;
    image[GRANTED_LSB+:COUNTER_W] = count.granted[COUNTER_W-1:0];
    image[USED_LSB+:COUNTER_W] = count.used[COUNTER_W-1:0];
    image[IDLE_LSB+:COUNTER_W] = count.idle[COUNTER_W-1:0];
    image[MISSES_LSB+:MISS_W] = count.misses[MISS_W-1:0];
    return image;
  endfunction

  function automatic void check_image(stat_word_t word, exact_count_t count, string what);
    ind_image_t seen;
    ind_image_t image;
    seen  = ind_image_t'(word);
    image = image_of(count);
    for (int index = 0; index < DATA_REGISTERS; index++) begin
      logic [AXI_DATA_W-1:0] reads;
      logic [AXI_DATA_W-1:0] expected;
      reads = seen[index*AXI_DATA_W+:AXI_DATA_W];
      expected = image[index*AXI_DATA_W+:AXI_DATA_W];
      if (reads !== expected) begin
        fail($sformatf("%s: IND_DATA%0d reads %h, expected %h", what, index, reads, expected));
      end
    end
  endfunction

  // Reaching 2^48 with 18-bit events would take about 2^30 of them, so a few words are preloaded
  // near the top into the bank RAM and the model alike, and the wrap itself comes from events.
  localparam int unsigned WRAP_BANK = 1 % NUM_PORTS;
  localparam int unsigned WRAP_IDS = 4;
  localparam int unsigned WRAP_EVENTS = 12;

  task automatic phase_counter_wrap();
    stat_word_t preload[WRAP_IDS];
    int unsigned local_index[WRAP_IDS];
    exact_count_t total[WRAP_IDS];

    quiet();
    drain(4 * STAT_QUEUE_DEPTH + 64, "traffic before the preload");
    run(8);
    for (int id = 0; id < WRAP_IDS; id++) begin
      local_index[id] = (5 + 37 * id) % ALLOCS_PER_PORT;
      preload[id].granted = COUNTER_W'(0) - COUNTER_W'($urandom_range(100_000, 1));
      preload[id].used = COUNTER_W'(0) - COUNTER_W'($urandom_range(100_000, 1));
      preload[id].idle = COUNTER_W'(0) - COUNTER_W'($urandom_range(100_000, 1));
      preload[id].misses = MISS_W'(MISS_MAX - id);
      u_dut.g_bank[WRAP_BANK].u_ram.mem[local_index[id]] = preload[id];
      model_word[alloc_of(WRAP_BANK, local_index[id])] = preload[id];
      total[id] = exact_of(preload[id]);
    end

    // Flushes of deltas up to their largest value and misses from both sources, with reads in
    // between that carry deltas of their own
    for (int index = 0; index < WRAP_EVENTS; index++) begin
      for (int id = 0; id < WRAP_IDS; id++) begin
        script[SOURCE_CTX].push_back(make_event(STAT_FLUSH, WRAP_BANK, local_index[id],
                                                $urandom_range(DELTA_MAX, DELTA_MAX / 2),
                                                $urandom_range(DELTA_MAX, DELTA_MAX / 2),
                                                $urandom_range(DELTA_MAX, DELTA_MAX / 2)));
        script[SOURCE_CAL].push_back(make_event(STAT_MISS, WRAP_BANK, local_index[id], 0, 0, 0));
        if (index % 3 == 1) begin
          script[SOURCE_CTX].push_back(make_event(STAT_READ, WRAP_BANK, local_index[id],
                                                  $urandom_range(DELTA_MAX), $urandom_range(DELTA_MAX),
                                                  $urandom_range(DELTA_MAX)));
        end
      end
    end
    for (int source = 0; source < NUM_SOURCES; source++) begin
      foreach (script[source][index]) begin
        for (int id = 0; id < WRAP_IDS; id++) begin
          if (script[source][index].local_index == local_index[id]) begin
            total[id] = exact_next(total[id], script[source][index]);
          end
        end
      end
    end
    drain(8 * WRAP_EVENTS * WRAP_IDS + 64, "counter wrap");
    for (int id = 0; id < WRAP_IDS; id++) begin
      script[SOURCE_CTX].push_back(make_event(STAT_READ, WRAP_BANK, local_index[id], 0, 0, 0));
    end
    drain(64, "read after the wrap");

    // The scenario must really have wrapped and saturated, or the checks above prove little
    for (int id = 0; id < WRAP_IDS; id++) begin
      stat_word_t word;
      word = model_word[alloc_of(WRAP_BANK, local_index[id])];
      if ((word.granted >= preload[id].granted) || (word.used >= preload[id].used)
          || (word.idle >= preload[id].idle)) begin
        fail($sformatf("counters of local %0d did not wrap: %s", local_index[id], word_text(word)));
      end
      if (word.misses != MISS_W'(MISS_MAX)) fail("misses did not saturate at the wrap test");
      check_image(word, total[id], $sformatf("sums of local %0d", local_index[id]));
    end
    $display("tb_stat: granted, used and idle wrapped past 2^48 on %0d Alloc-IDs", WRAP_IDS);
  endtask

  // Steps of the exact wrap
  function automatic void wrap_steps(int unsigned port, int unsigned local_index,
                                     ref stat_event_t steps[$]);
    steps.delete();
    steps.push_back(make_event(STAT_READ, port, local_index, 0, 0, 0));
    steps.push_back(make_event(STAT_FLUSH, port, local_index, 4, 0, 0));
    steps.push_back(make_event(STAT_FLUSH, port, local_index, 1, 0, 0));
    steps.push_back(make_event(STAT_READ, port, local_index, 7, 1, 0));
    steps.push_back(make_event(STAT_FLUSH, port, local_index, 0, 3, IDLE_STEP));
    steps.push_back(make_event(STAT_FLUSH, port, local_index, DELTA_MAX, 0, 0));
    steps.push_back(make_event(STAT_FLUSH, port, local_index, 0, DELTA_MAX, 0));
  endfunction

  // Each step is an event and a read of the Alloc-ID without deltas, or a read with its own.
  function automatic void push_step(stat_event_t item);
    script[SOURCE_CTX].push_back(item);
    if (item.kind != STAT_READ) begin
      script[SOURCE_CTX].push_back(make_event(STAT_READ, item.port, item.local_index, 0, 0, 0));
    end
  endfunction

  // What the read of a step answers
  function automatic exact_count_t step_answer(exact_count_t count, stat_event_t item);
    if (item.kind == STAT_READ) return exact_sum(count, item);
    return count;
  endfunction

  // The first word goes through the bank one step at a time and lands exactly on 2^48 - 1 and 0.
  // The second takes the same steps back to back, so the wraps meet the forwarding paths.
  localparam int unsigned EXACT_BANK = 2 % NUM_PORTS;

  task automatic phase_exact_wrap();
    int unsigned port;
    int unsigned local_index[2];
    stat_word_t preload[2];
    exact_count_t count;
    stat_event_t steps[$];

    quiet();
    drain(4 * STAT_QUEUE_DEPTH + 64, "traffic before the exact wrap");
    run(8);
    port = EXACT_BANK;
    local_index = '{200 % ALLOCS_PER_PORT, 201 % ALLOCS_PER_PORT};

    // Granted five below the top, used two below a 32-bit carry, idle one step below the top
    preload[0].granted = COUNTER_W'(COUNTER_SPAN - 5);
    preload[0].used = COUNTER_W'((longint'(1) << 32) - 2);
    preload[0].idle = COUNTER_W'(COUNTER_SPAN - IDLE_STEP);
    preload[0].misses = MISS_W'(MISS_MAX - 1);

    // All ones in granted, used two below the top, idle one below a 32-bit carry, no misses
    preload[1].granted = COUNTER_W'(COUNTER_SPAN - 1);
    preload[1].used = COUNTER_W'(COUNTER_SPAN - 2);
    preload[1].idle = COUNTER_W'((longint'(1) << 32) - 1);
    preload[1].misses = '0;

    for (int id = 0; id < 2; id++) begin
      u_dut.g_bank[EXACT_BANK].u_ram.mem[local_index[id]] = preload[id];
      model_word[alloc_of(port, local_index[id])] = preload[id];
    end
    captured.delete();
    capture_reads = 1'b1;

    // Through the bank
    count = exact_of(preload[0]);
    wrap_steps(port, local_index[0], steps);
    foreach (steps[index]) begin
      push_step(steps[index]);
      drain(64, "exact wrap step");
      count = exact_next(count, steps[index]);
      if (captured.size() != 1) fail("exact wrap step gave no single read");
      check_image(captured.pop_front(), step_answer(count, steps[index]),
                  $sformatf("step %0d through the bank", index));
      if ((index == 1) && (count.granted != COUNTER_SPAN - 1)) fail("granted missed 2^48 - 1");
      if ((index == 2) && (count.granted != 0)) fail("granted missed 0");
    end

    // Back to back
    count = exact_of(preload[1]);
    wrap_steps(port, local_index[1], steps);
    foreach (steps[index]) push_step(steps[index]);
    drain(8 * steps.size() + 64, "exact wrap back to back");
    if (captured.size() != steps.size()) fail("back-to-back wrap lost a read");
    foreach (steps[index]) begin
      count = exact_next(count, steps[index]);
      check_image(captured.pop_front(), step_answer(count, steps[index]),
                  $sformatf("step %0d back to back", index));
    end
    capture_reads = 1'b0;
    $display("tb_stat: exact wrap of granted, used and idle read back through IND_DATA0 to 4");
  endtask

  task automatic phase_error_saturation();
    quiet();
    forced_port  = 4 % NUM_PORTS;
    forced_cause = int'(ERR_SKIP);
    forced_pulse = 1'b1;
    run(COUNT_MAX / NUM_ERR_SOURCES + 20);
    if (model_count[forced_port][forced_cause] != COUNT_MAX)
      fail("error count model did not saturate");

    // Saturated count, a clear under pulses, status W1C and the interrupt path
    register_script.push_back('{1'b0, count_register(forced_port, forced_cause), '0});
    register_script.push_back('{1'b1, count_register(forced_port, forced_cause), '0});
    register_script.push_back('{1'b0, count_register(forced_port, forced_cause), '0});
    register_script.push_back('{1'b1, port_register(forced_port, PREG_ERR_ENABLE),
                              32'(1 << forced_cause)});
    register_script.push_back('{1'b1, REG_IRQ_ENABLE, 32'(1 << forced_port)});
    register_script.push_back('{1'b0, REG_IRQ_STATUS, '0});
    run(8);
    if (!irq) fail("irq did not rise for an enabled error");
    forced_pulse = 1'b0;
    register_script.push_back('{1'b1, port_register(forced_port, PREG_ERR_STATUS), '1});
    register_script.push_back('{1'b0, port_register(forced_port, PREG_ERR_STATUS), '0});
    register_script.push_back('{1'b0, REG_IRQ_STATUS, '0});
    run(8);
    if (irq) fail("irq stayed up after the status was cleared");
    error_rate = 10;
    csr_rate   = 90;
    run(4000);
    quiet();
    run(4);
  endtask

  // Events and a register read in the first cycle after reset.
  task automatic first_cycle_access();
    script[SOURCE_CTX].push_back(make_event(STAT_READ, 0, 0, 5, 0, 0));
    script[SOURCE_CTX].push_back(make_event(STAT_FLUSH, 0, 0, 77, 0, 0));
    script[SOURCE_CTX].push_back(make_event(STAT_READ, 0, 0, 0, 0, 0));
    script[SOURCE_CAL].push_back(make_event(STAT_MISS, 0, 0, 0, 0, 0));
    hold_reset = 1'b1;
    repeat (3) step();
    hold_reset = 1'b0;
    register_script.push_back('{1'b0, count_register(NUM_PORTS - 1, int'(ERR_SKIP)), '0});
    step();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!offered[source]) fail("no event was offered in the first cycle after reset");
    end
  endtask

  task automatic check_gate_idle();
    quiet();
    run(16);
    if (u_dut.u_clock_gate.enable !== 1'b0) fail("statistics clock enable is on while idle");
  endtask

  // MAIN
  initial begin
    seed = seed_random();
    build_register_map();
    for (int hot = 0; hot < HOT_IDS; hot++) begin
      hot_port[hot]  = $urandom_range(NUM_PORTS - 1);
      hot_local[hot] = $urandom_range(ALLOCS_PER_PORT - 1);
    end
    hot_port[1] = hot_port[0];
    cycle = 0;
    forwarded = '{0, 0, 0, 0};
    bank_conflicts = 0;
    responses_checked = 0;
    register_reads_checked = 0;
    forced_pulse = 1'b0;
    capture_reads = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      offered[source] = 1'b0;
      accepted[source] = 1'b0;
      stalls[source] = 0;
      passed_over[source] = 0;
      accepted_count[source] = 0;
    end
    kind_weight = '{55, 15, 5, 25};
    source_rate = '{100, 100};
    error_rate = 0;
    csr_rate = 0;
    model_reset();

    // Reset from random state with events already offered
    rst_n = 1'b0;
    hold_reset = 1'b1;
    reset_design(4);
    run(1);
    for (int source = 0; source < NUM_SOURCES; source++) begin
      if (!offered[source]) fail("no event was offered across reset");
    end
    wait_init();

    phase_sweep();
    phase_random(30_000, 1'b1);
    first_cycle_access();
    wait_init();
    quiet();
    drain(4 * STAT_QUEUE_DEPTH + 64, "traffic offered across reset");
    phase_bursts();
    phase_full_queue();
    phase_flush_read();
    phase_miss_saturation();
    phase_counter_wrap();
    phase_exact_wrap();
    phase_error_saturation();
    phase_random(10_000, 1'b0);
    read_all("final read-back");
    check_gate_idle();

    $display(
        "tb_stat: %0d cycles, %0d responses and %0d register reads checked, accepted %0d/%0d",
        cycle, responses_checked, register_reads_checked, accepted_count[SOURCE_CTX],
        accepted_count[SOURCE_CAL]);
    $display(
        "tb_stat: issued with forwarding distance 0/1/2/3: %0d/%0d/%0d/%0d, bank conflicts %0d",
        forwarded[0], forwarded[1], forwarded[2], forwarded[3], bank_conflicts);
    for (int distance = 0; distance < 4; distance++) begin
      if (forwarded[distance] == 0)
        fail($sformatf("no event issued at forwarding distance %0d", distance));
    end
    if (bank_conflicts == 0) fail("no bank conflict was exercised");
    $display("TEST PASSED: tb_stat");
    $finish;
  end

endmodule
