// Loop indices, cycle counts and byte sums are plain ints whose upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */  // the expected list class lives with the testbench
module tb_grant;
  import sgn_pkg::*;
  import sgn_unit_pkg::*;

  `include "sgn_grant_model.sv"

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned WAIT_LIMIT = 40_000;  // cycles any single wait may take
  localparam int unsigned SEAL_BUDGET = 560;  // seal share of the job budget at 512 records
  localparam int unsigned LEDGER_FLOPS = 96;  // Alloc-IDs and bursts of a job that touch no ledger RAM
  localparam int unsigned LANES = 4;  // records per list-buffer word
  localparam int unsigned LATE_GAP = 64;  // cycles from the seal's end that count as long after it

  // Where the write-back of a job ends against its seal
  typedef enum int unsigned {
    PASSES_WITH_GRANTS,  // in the cycle of grants_done
    PASSES_RANDOM,  // a random number of cycles after grants_done, up to about the seal's length
    PASSES_AT_SEAL_END,  // in the last cycle of the seal
    PASSES_LATE  // LATE_GAP cycles or more after the seal
  } passes_mode_e;

  typedef sgn_grant_model::request_t request_t;

  localparam record_kind_e window_kinds[2] = '{REC_SN_WINDOW, REC_RANGING_WINDOW};

  typedef struct {
    bit granted;
    int unsigned bytes;
  } answer_t;

  class expected_list;
    int unsigned port;
    bit [FRAME_W-1:0] frame;
    bit late;
    grant_record_t records[$];
  endclass

  // DESIGN
  logic clk;
  logic rst_n;
  longint cycle;

  sgn_cfg_if cfg ();
  sgn_job_if job ();
  sgn_alloc_if alloc ();
  sgn_ledger_if ledger ();

  logic [NUM_PORTS-1:0] gnt_tvalid;
  logic [NUM_PORTS-1:0] gnt_tready;
  logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata;
  logic [NUM_PORTS-1:0] gnt_tlast;
  logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser;

  sgn_grant u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .job       (job.builder),
      .alloc     (alloc.ledger),
      .ledger    (ledger.ledger),
      .gnt_tvalid(gnt_tvalid),
      .gnt_tready(gnt_tready),
      .gnt_tdata (gnt_tdata),
      .gnt_tlast (gnt_tlast),
      .gnt_tuser (gnt_tuser)
  );

  port_cfg_t port_cfg[NUM_PORTS];
  assign cfg.port_cfg = port_cfg;
  assign cfg.init_done = 1'b1;

  // The write-back end is pulsed by the job task, or it rides on the last cycle of the seal.
  logic passes_pulse;
  bit passes_on_seal_end;
  assign job.passes_done = passes_pulse || (passes_on_seal_end && u_dut.seal_done === 1'b1);

  // Interface signals that sgn_grant leaves unread
  logic unused_signals;
  assign unused_signals = &{1'b0, cfg.init_done};

  sgn_unit_clock #(
      .HALF_PERIOD    (HALF_PERIOD),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // TEST STATE
  sgn_grant_model model;
  int unsigned seed;
  int unsigned reset_epoch;  // bumped by every reset, ends the job in flight
  bit [FRAME_W-1:0] next_frame;

  // Backpressure knobs
  int unsigned ready_percent[NUM_PORTS];
  bit stalled[NUM_PORTS];

  // Expectations
  answer_t answers[$];
  answer_t seen_answers[$];  // kept for the hand-computed jobs
  expected_list sealing;  // list of the running job, handed to its stream at the seal
  expected_list lists[NUM_PORTS][$];
  int unsigned beat_index[NUM_PORTS];
  longint grants_at;  // cycles of the running job's hand-over pulses and of its seal's end, -1 until seen
  longint passes_at;
  longint seal_end_at;
  int unsigned held[NUM_PORTS];  // sealed lists not yet streamed out
  bit running;
  int unsigned running_port;
  logic beat_waiting[NUM_PORTS];
  logic [GRANT_TDATA_W-1:0] waiting_data[NUM_PORTS];
  logic waiting_last[NUM_PORTS];
  logic [GRANT_TUSER_W-1:0] waiting_user[NUM_PORTS];

  // Results
  longint jobs_run;
  longint requests_sent;
  longint granted_count;
  longint partial_count;
  longint poll_count;
  longint beats_checked;
  longint lists_checked;
  longint request_stalls;
  longint windows_sent;
  longint windows_granted;
  longint ledger_checks;
  longint passes_before;  // write-back ends against the seal, as seen
  longint passes_with;
  longint passes_after;
  longint passes_long_after;
  int unsigned most_records;
  int unsigned seal_of_512;
  int unsigned granule_jobs[MAX_GRANULE_LOG+1];
  longint ledger_ram_cycles;  // enabled ports of the ledger RAMs
  longint list_ram_cycles;  // enabled ports of the list-buffer RAMs

  function automatic string record_text(grant_record_t record);
    return $sformatf("kind %0d alloc 0x%03h onu %0d start %0d size %0d profile %0d report %0b spare %0b",
                     record.kind, record.alloc_id, record.onu_id, record.start, record.size, record.profile,
                     record.report, record.spare);
  endfunction

  // BACKPRESSURE
  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++)
      gnt_tready[port] <= !stalled[port] && ($urandom_range(99) < ready_percent[port]);
  end

  // RAM PROBES
  // The wrapper enables are counted as the activity figure counts them.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      ledger_ram_cycles <= ledger_ram_cycles + longint'(u_dut.u_ledger.u_bytes_ram.read_enable === 1'b1)
          + longint'(u_dut.u_ledger.u_bytes_ram.write_enable === 1'b1)
          + longint'(u_dut.u_ledger.u_burst_ram.read_enable === 1'b1)
          + longint'(u_dut.u_ledger.u_burst_ram.write_enable === 1'b1)
          + longint'(u_dut.u_ledger.u_chain_ram.enable === 1'b1)
          + longint'(u_dut.u_ledger.u_order_ram.enable === 1'b1);
    end
  end

  logic [NUM_PORTS-1:0] list_read_enable;
  logic [NUM_PORTS-1:0] list_write_enable;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_list_probe
    assign list_read_enable[port] = u_dut.g_port[port].u_stream.u_list_ram.g_two_port.u_ram.read_enable;
    assign list_write_enable[port] = u_dut.g_port[port].u_stream.u_list_ram.g_two_port.u_ram.write_enable;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1)
      list_ram_cycles <= list_ram_cycles + longint'($countones(list_read_enable))
          + longint'($countones(list_write_enable));
  end

  // MONITOR
  // Every check reads the values that the rising edge samples, before any flop of the edge updates.
  initial forever begin
    @(posedge clk);
    check_edge();
  end

  task automatic check_edge();
    if (rst_n !== 1'b1) begin
      if (gnt_tvalid !== '0) fail($sformatf("gnt_tvalid 0x%02h in reset", gnt_tvalid));
      if (alloc.req_ready !== 1'b0) fail("req_ready high in reset");
      answers.delete();
      running = 0;
      sealing = null;
      grants_at = -1;
      passes_at = -1;
      seal_end_at = -1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        lists[port].delete();
        beat_index[port] = 0;
        held[port] = 0;
        beat_waiting[port] = 0;
      end
    end else begin
      // Ledger answers
      if (alloc.rsp_valid === 1'b1) begin
        answer_t expected;
        if (answers.size() == 0) fail("ledger answer with no request outstanding");
        expected = answers.pop_front();
        seen_answers.push_back('{alloc.rsp_granted, int'(alloc.rsp_bytes)});
        if (alloc.rsp_granted !== expected.granted || int'(alloc.rsp_bytes) != expected.bytes)
          fail($sformatf("ledger answered granted %b bytes %0d, expected granted %0b bytes %0d",
                         alloc.rsp_granted, alloc.rsp_bytes, expected.granted, expected.bytes));
      end
      if (alloc.req_valid && !alloc.req_ready && running && sealing == null) request_stalls++;

      // Buffers free when fewer than two lists are held
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (running && running_port == port) continue;
        if (job.buffer_free[port] !== (held[port] < 2))
          fail($sformatf("port %0d: buffer_free %b with %0d lists held", port, job.buffer_free[port],
                         held[port]));
      end

      // Hand-over. The list must be published in the cycle after the later of the seal's end and
      // passes_done.
      if (job.grants_done === 1'b1) begin
        if (!running || grants_at >= 0) fail("grants_done outside a job or twice");
        grants_at = cycle;
      end
      if (u_dut.seal_done === 1'b1) begin
        if (grants_at < 0 || seal_end_at >= 0) fail("seal ended before grants_done or twice");
        seal_end_at = cycle;
      end
      if (job.passes_done === 1'b1) begin
        if (grants_at < 0 || passes_at >= 0) fail("passes_done before grants_done or twice");
        passes_at = cycle;
        if (seal_end_at < 0) passes_before++;
        else if (seal_end_at == cycle) passes_with++;
        else passes_after++;
        if (seal_end_at >= 0 && cycle - seal_end_at >= longint'(LATE_GAP)) passes_long_after++;
      end

      // Seal
      if (job.sealed === 1'b1) begin
        if (!running || sealing == null) fail("sealed with no seal asked for");
        if (passes_at < 0 || seal_end_at < 0)
          fail($sformatf("sealed with the seal %0s and the write-back %0s", seal_end_at < 0 ? "running" : "over",
                         passes_at < 0 ? "running" : "over"));
        else if (cycle != ((passes_at > seal_end_at) ? passes_at : seal_end_at) + 1)
          fail($sformatf("sealed at cycle %0d, seal ended at %0d and passes_done came at %0d", cycle, seal_end_at,
                         passes_at));
        sealing.late = job.late;
        lists[running_port].push_back(sealing);
        held[running_port]++;
        sealing = null;
        running = 0;
      end

      // Streams
      for (int port = 0; port < NUM_PORTS; port++) begin
        grant_record_t seen;
        grant_record_t expected;
        expected_list list;
        bit last;
        if (beat_waiting[port] && (gnt_tvalid[port] !== 1'b1 || gnt_tdata[port] !== waiting_data[port] ||
                                   gnt_tlast[port] !== waiting_last[port] || gnt_tuser[port] !== waiting_user[port]))
          fail($sformatf("port %0d: beat changed or withdrawn before it was taken", port));
        beat_waiting[port] = gnt_tvalid[port] && !gnt_tready[port];
        waiting_data[port] = gnt_tdata[port];
        waiting_last[port] = gnt_tlast[port];
        waiting_user[port] = gnt_tuser[port];
        if (gnt_tvalid[port] !== 1'b1) continue;
        if (lists[port].size() == 0) fail($sformatf("port %0d: beat offered with no list sealed", port));
        if (!gnt_tready[port]) continue;

        list = lists[port][0];
        seen = grant_record_t'(gnt_tdata[port]);
        if (list.records.size() == 0) begin
          expected = '0;
          expected.kind = REC_EMPTY;
          last = 1;
        end else begin
          expected = list.records[beat_index[port]];
          last = beat_index[port] == list.records.size() - 1;
        end
        if (seen !== expected)
          fail($sformatf("port %0d frame %0d beat %0d: seen %s, expected %s", port, list.frame, beat_index[port],
                         record_text(seen), record_text(expected)));
        if (gnt_tlast[port] !== last)
          fail($sformatf("port %0d frame %0d beat %0d: tlast %b, expected %0b", port, list.frame,
                         beat_index[port], gnt_tlast[port], last));
        if (gnt_tuser[port] !== {list.late, list.frame})
          fail($sformatf("port %0d frame %0d: tuser 0x%05h, expected late %0b frame %0d", port, list.frame,
                         gnt_tuser[port], list.late, list.frame));
        beats_checked++;
        if (last) begin
          void'(lists[port].pop_front());
          beat_index[port] = 0;
          held[port]--;
          lists_checked++;
        end else begin
          beat_index[port]++;
        end
      end
    end
  endtask

  // DRIVERS
  task automatic idle_request();
    alloc.req_valid <= 1'b0;
    alloc.kind <= record_kind_e'($urandom_range(3));
    alloc.local_index <= LOCAL_W'($urandom);
    alloc.onu_id <= ONU_W'($urandom);
    alloc.profile <= PROFILE_W'($urandom);
    alloc.bytes <= BYTES_W'($urandom);
    alloc.report <= 1'($urandom);
    alloc.whole <= 1'($urandom);
  endtask

  task automatic idle_job();
    job.start <= 1'b0;
    job.active <= 1'b0;
    job.grants_done <= 1'b0;
    passes_pulse <= 1'b0;
    passes_on_seal_end = 0;
    job.late <= 1'($urandom);
    job.port <= PORT_W'($urandom);
    job.list_frame <= FRAME_W'($urandom);
  endtask

  function automatic bit aborted(int unsigned epoch);
    return epoch != reset_epoch;
  endfunction

  // One request offered until taken. Returns 0 when a reset ended the job.
  task automatic issue(request_t item, int unsigned gap_percent, int unsigned epoch, output bit taken);
    int unsigned waited;
    answer_t expected;
    taken = 0;
    while ($urandom_range(99) < gap_percent) begin
      idle_request();
      @(posedge clk);
      if (aborted(epoch)) return;
    end
    alloc.req_valid <= 1'b1;
    alloc.kind <= item.kind;
    alloc.bytes <= BYTES_W'(item.bytes);
    if (item.kind == REC_DATA) begin
      alloc.local_index <= LOCAL_W'(item.local_index);
      alloc.onu_id <= ONU_W'(item.onu);
      alloc.profile <= PROFILE_W'(item.profile);
      alloc.report <= item.report;
      alloc.whole <= item.whole;
    end else begin
      // A window carries only its size, so the other fields are noise
      alloc.local_index <= LOCAL_W'($urandom);
      alloc.onu_id <= ONU_W'($urandom);
      alloc.profile <= PROFILE_W'($urandom);
      alloc.report <= 1'($urandom);
      alloc.whole <= 1'($urandom);
    end
    waited = 0;
    do begin
      @(posedge clk);
      if (aborted(epoch)) return;
      if (++waited > WAIT_LIMIT) fail("request never taken");
    end while (alloc.req_ready !== 1'b1);
    expected.granted = model.request(item, expected.bytes);
    answers.push_back(expected);
    if (item.kind != REC_DATA) begin
      windows_sent++;
      windows_granted += expected.granted;
    end
    requests_sent++;
    granted_count += expected.granted;
    partial_count += !item.whole;
    poll_count += (item.bytes == 0);
    taken = 1;
  endtask

  task automatic wait_edges(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_buffer(int unsigned port, int unsigned epoch);
    int unsigned waited;
    waited = 0;
    while (job.buffer_free[port] !== 1'b1 && !aborted(epoch)) begin
      @(posedge clk);
      if (++waited > WAIT_LIMIT) fail($sformatf("port %0d never frees a list buffer", port));
    end
  endtask

  // A whole job: start, requests, grants done, seal, with the write-back ending at a random point against
  // the seal. The expected list goes to the stream at the seal. The late level changes during the seal when
  // late_flip is set, and the seal takes the level it sees. The seal's cycles run from grants_done to the
  // sealed pulse that its end alone would give.
  task automatic run_job(int unsigned port, request_t items[$], int unsigned gap_percent, bit late, bit late_flip,
                         output int unsigned seal_cycles, input bit wait_free = 1);
    int unsigned epoch;
    int unsigned waited;
    int unsigned flip_at;
    int unsigned pulse_at;
    int unsigned late_gap;
    int unsigned end_byte;
    bit taken;
    bit pulse;
    bit pulsed;
    passes_mode_e passes_mode;
    expected_list list;

    epoch = reset_epoch;
    seal_cycles = 0;
    if (wait_free) wait_buffer(port, epoch);
    if (aborted(epoch)) return;

    // Start
    model.start(port, port_cfg[port]);
    seen_answers.delete();
    grants_at = -1;
    passes_at = -1;
    seal_end_at = -1;
    job.start <= 1'b1;
    job.active <= 1'b1;
    job.port <= PORT_W'(port);
    job.list_frame <= next_frame;
    job.late <= late;
    @(posedge clk);
    if (aborted(epoch)) return;
    running = 1;
    running_port = port;
    job.start <= 1'b0;

    // Requests
    foreach (items[i]) begin
      issue(items[i], gap_percent, epoch, taken);
      if (!taken) return;
    end
    idle_request();
    waited = 0;
    while (answers.size() != 0) begin
      @(posedge clk);
      if (aborted(epoch)) return;
      if (++waited > WAIT_LIMIT) fail("ledger answers missing");
    end

    @(posedge clk);
    if (aborted(epoch)) return;
    check_ledger_export(port);

    // Expected list
    list = new();
    list.port = port;
    list.frame = next_frame;
    end_byte = model.seal(list.records);
    if (end_byte != model.used) fail($sformatf("model: seal ends at %0d, ledger used %0d", end_byte, model.used));
    if (model.used > model.capacity) fail($sformatf("model: %0d bytes used of %0d", model.used, model.capacity));
    if (list.records.size() > most_records) most_records = list.records.size();
    if ($test$plusargs("verbose"))
      $display("tb_grant: job %0d port %0d: %0d requests, %0d records, %0d of %0d bytes used, granule %0d", jobs_run,
               port, items.size(), list.records.size(), model.used, model.capacity, 1 << model.granule_log);
    granule_jobs[model.granule_log]++;

    // Grants done, then the seal beside the write-back
    passes_mode = passes_mode_e'($urandom_range(PASSES_LATE));
    wait_edges($urandom_range(3));
    if (aborted(epoch)) return;
    sealing = list;
    job.grants_done <= 1'b1;
    passes_pulse <= passes_mode == PASSES_WITH_GRANTS;
    @(posedge clk);
    if (aborted(epoch)) return;
    job.grants_done <= 1'b0;
    passes_on_seal_end = passes_mode == PASSES_AT_SEAL_END;
    flip_at = late_flip ? $urandom_range(2 * list.records.size() + 4) : 0;
    pulse_at = $urandom_range(list.records.size() + 8);
    late_gap = $urandom_range(4 * LATE_GAP, LATE_GAP);
    pulsed = 0;
    waited = 0;
    while (job.sealed !== 1'b1) begin
      if (late_flip && waited == flip_at) job.late <= !late;
      pulse = 0;
      if (passes_mode == PASSES_RANDOM) begin
        pulse = waited == pulse_at;
      end else if (passes_mode == PASSES_LATE && seal_end_at >= 0 && !pulsed) begin
        pulse = late_gap == 0;
        if (late_gap > 0) late_gap--;
      end
      if (pulse) pulsed = 1;
      passes_pulse <= pulse;
      @(posedge clk);
      if (aborted(epoch)) return;
      if (++waited > WAIT_LIMIT) fail($sformatf("port %0d: seal never ends", port));
    end
    passes_pulse <= 1'b0;
    passes_on_seal_end = 0;
    seal_cycles = int'(seal_end_at + 1 - grants_at);
    job.active <= 1'b0;
    job.late <= 1'($urandom);
    jobs_run++;
    next_frame++;
    @(posedge clk);
  endtask

  // The export must hold every answered request of the job, one edge after the last answer.
  task automatic check_ledger_export(int unsigned port);
    if (int'(ledger.used) != model.used || int'(ledger.records) != model.records)
      fail($sformatf("port %0d: ledger export used %0d records %0d, model %0d and %0d", port, ledger.used,
                     ledger.records, model.used, model.records));
    for (int unsigned onu = 0; onu < NUM_ONUS; onu++)
      if (ledger.onu_present[onu] !== model.onu_present[onu])
        fail($sformatf("port %0d: ledger export ONU %0d present %b, model %0b", port, onu, ledger.onu_present[onu],
                       model.onu_present[onu]));
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
      if (ledger.alloc_flagged[a] !== model.flagged[a])
        fail($sformatf("port %0d: ledger export Alloc-ID %0d flagged %b, model %0b", port, a,
                       ledger.alloc_flagged[a], model.flagged[a]));
    ledger_checks++;
  endtask

  // Waits until every sealed list has streamed out and every port has both buffers free.
  task automatic drain(string what);
    int unsigned waited;
    foreach (stalled[port]) stalled[port] = 0;
    waited = 0;
    forever begin
      int unsigned pending;
      pending = 0;
      foreach (lists[port]) pending += lists[port].size();
      if (pending == 0 && job.buffer_free == '1) break;
      @(posedge clk);
      if (++waited > WAIT_LIMIT) fail($sformatf("%s: %0d lists never streamed out", what, pending));
    end
  endtask

  task automatic reset_design(int unsigned cycles);
    rst_n <= 1'b0;
    idle_job();
    idle_request();
    reset_epoch++;
    wait_edges(cycles);
    rst_n <= 1'b1;
  endtask

  // SETTINGS
  function automatic port_cfg_t random_cfg(int unsigned granule_log);
    int unsigned capacity;
    int unsigned overhead[NUM_PROFILES];
    case ($urandom_range(5))
      0: capacity = $urandom_range(600);
      1, 2: capacity = $urandom_range(20_000, 600);
      default: capacity = $urandom_range(MAX_CAPACITY, 20_000);
    endcase
    foreach (overhead[i]) overhead[i] = ($urandom_range(5) == 0) ? $urandom_range(4095) : $urandom_range(320);
    return make_cfg(capacity, ($urandom_range(7) == 0) ? 0 : $urandom_range(128, 1), granule_log,
                    $urandom_range(15), overhead[0], overhead[1], overhead[2], overhead[3]);
  endfunction

  // Profile of an Alloc-ID in the directed jobs, so that one ONU can mix profiles.
  function automatic int unsigned profile_of(int unsigned local_index);
    return (local_index * 5 / 3) % NUM_PROFILES;
  endfunction

  // At most one window of each kind, at random places among the data requests.
  function automatic void add_windows(ref request_t items[$], input int unsigned capacity);
    foreach (window_kinds[k]) begin
      int unsigned bytes;
      if ($urandom_range(1) == 0) continue;
      bytes = ($urandom_range(3) == 0) ? $urandom_range(capacity + 16) : $urandom_range(capacity / 8 + 1, 1);
      items.insert($urandom_range(items.size()), make_window(window_kinds[k], bytes));
    end
  endfunction

  // A job's Alloc-IDs spread over ONUs, requests drawn from every shape with repeats.
  function automatic void random_requests(ref request_t items[$], input int unsigned count,
                                          input int unsigned onus, input int unsigned per_onu,
                                          input int unsigned capacity, input int unsigned big_percent);
    int unsigned locals[$];
    int unsigned onu_of[ALLOCS_PER_PORT];
    int unsigned profile_by_local[ALLOCS_PER_PORT];
    int unsigned pool[$];
    int unsigned onu_pool[$];
    int unsigned scale;
    items.delete();
    for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) pool.push_back(i);
    for (int unsigned i = 0; i < NUM_ONUS; i++) onu_pool.push_back(i);
    pool.shuffle();
    onu_pool.shuffle();
    for (int unsigned o = 0; o < onus && pool.size() > 0; o++) begin
      int unsigned onu;
      int unsigned profile;
      bit mixed;
      onu = onu_pool.pop_front();
      profile = $urandom_range(NUM_PROFILES - 1);
      mixed = $urandom_range(3) == 0;
      for (int unsigned k = 0; k < per_onu && pool.size() > 0; k++) begin
        int unsigned local_index;
        local_index = pool.pop_front();
        locals.push_back(local_index);
        onu_of[local_index] = onu;
        profile_by_local[local_index] = mixed ? $urandom_range(NUM_PROFILES - 1) : profile;
      end
    end
    scale = (capacity > 0 && count > 0) ? 5 * capacity / (4 * count) + 1 : 64;
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned local_index;
      int unsigned bytes;
      int unsigned shape;
      if (i > 0 && $urandom_range(99) < 20) local_index = items[i-1].local_index;
      else if (i > 2 && $urandom_range(99) < 10) local_index = items[i-3].local_index;
      else local_index = locals[$urandom_range(locals.size() - 1)];
      shape = $urandom_range(99);
      if (shape < big_percent)
        bytes = ($urandom_range(1) == 1) ? $urandom_range(capacity + 64) : $urandom_range((1 << BYTES_W) - 1);
      else if (shape < big_percent + 12) bytes = 0;
      else if (shape < big_percent + 30) bytes = $urandom_range(160, 1);
      else bytes = $urandom_range(scale, 1);
      items.push_back(make_request(local_index, onu_of[local_index], profile_by_local[local_index], bytes,
                                   $urandom_range(99) < 35, $urandom_range(1) == 1));
    end
  endfunction

  // Runs a job with hand-worked answers and layout, then checks the answers seen against them.
  task automatic hand_job(string what, int unsigned port, request_t items[$], answer_t hand[$],
                          grant_record_t layout[$]);
    int unsigned seal_cycles;
    grant_record_t modelled[$];
    run_job(port, items, 0, 0, 0, seal_cycles);
    if (seen_answers.size() != hand.size())
      fail($sformatf("%s: %0d answers, %0d worked by hand", what, seen_answers.size(), hand.size()));
    foreach (hand[i])
      if (seen_answers[i].granted != hand[i].granted || seen_answers[i].bytes != hand[i].bytes)
        fail($sformatf("%s: answer %0d granted %0b bytes %0d, by hand %0b %0d", what, i, seen_answers[i].granted,
                       seen_answers[i].bytes, hand[i].granted, hand[i].bytes));
    void'(model.seal(modelled));
    if (modelled.size() != layout.size()) fail($sformatf("%s: %0d records, %0d by hand", what, modelled.size(),
                                                         layout.size()));
    foreach (layout[i]) begin
      if (layout[i].kind == REC_DATA) layout[i].alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(layout[i].alloc_id));
      if (modelled[i] != layout[i])
        fail($sformatf("%s: record %0d %s, by hand %s", what, i, record_text(modelled[i]), record_text(layout[i])));
    end
  endtask

  function automatic grant_record_t laid(int unsigned local_index, int unsigned onu, int unsigned start,
                                         int unsigned size, int unsigned profile, bit report);
    grant_record_t record;
    record = '0;
    record.alloc_id = ALLOC_W'(local_index);
    record.onu_id = ONU_W'(onu);
    record.start = BYTES_W'(start);
    record.size = BYTES_W'(size);
    record.profile = PROFILE_W'(profile);
    record.report = report;
    return record;
  endfunction

  function automatic grant_record_t laid_window(record_kind_e kind, int unsigned start, int unsigned size);
    grant_record_t record;
    record = '0;
    record.kind = kind;
    record.start = BYTES_W'(start);
    record.size = BYTES_W'(size);
    return record;
  endfunction

  // PHASES
  task automatic phase_hand();
    request_t items[$];

    // Bursts, merges, report fields and a full ledger with granule 4
    port_cfg[0] = make_cfg(1000, 16, 2, 4, 100, 40, 8, 0);
    items = '{
        make_request(5, 10, 0, 200, 1, 1),
        make_request(6, 10, 0, 50, 0, 1),
        make_request(5, 10, 0, 30, 1, 0),
        make_request(7, 11, 1, 0, 1, 1),
        make_request(8, 12, 2, 10, 0, 1),
        make_request(8, 12, 2, 600, 0, 0),
        make_request(9, 13, 3, 0, 0, 1),
        make_request(6, 10, 0, 1, 0, 0),
        make_request(6, 10, 0, 0, 0, 1),
        make_request(10, 12, 2, 0, 1, 1)
    };
    hand_job("bursts and merges", 0, items,
             '{'{1, 200}, '{1, 50}, '{1, 28}, '{1, 0}, '{0, 0}, '{1, 564}, '{0, 0}, '{0, 0}, '{1, 0}, '{0, 0}},
             '{laid(5, 10, 100, 228, 0, 1), laid(6, 10, 332, 50, 0, 0), laid(7, 11, 422, 0, 1, 1),
               laid(8, 12, 434, 564, 2, 0)});

    // A new burst with exactly overhead, report field and minimum grant left
    port_cfg[2] = make_cfg(1000, 16, 0, 4, 100, 20, 0, 0);
    items = '{
        make_request(0, 1, 0, 760, 0, 1),
        make_request(1, 2, 0, 0, 1, 1),
        make_request(2, 3, 1, 20, 0, 0),
        make_request(0, 1, 0, 0, 0, 1),
        make_request(3, 1, 0, 16, 0, 1),
        make_request(3, 1, 0, 0, 0, 1),
        make_request(4, 1, 0, 0, 1, 1)
    };
    hand_job("minimum-grant edge", 2, items, '{'{1, 760}, '{1, 0}, '{1, 16}, '{1, 0}, '{0, 0}, '{1, 0}, '{0, 0}},
             '{laid(0, 1, 100, 760, 0, 0), laid(3, 1, 860, 0, 0, 0), laid(1, 2, 960, 0, 0, 1),
               laid(2, 3, 984, 16, 1, 0)});

    // One byte short of a new burst, and a whole request one byte over
    port_cfg[2] = make_cfg(119, 16, 0, 4, 100, 20, 0, 0);
    items = '{make_request(1, 2, 0, 0, 1, 1), make_request(4, 5, 1, 96, 1, 1), make_request(4, 5, 1, 95, 1, 1)};
    hand_job("one byte short", 2, items, '{'{0, 0}, '{0, 0}, '{1, 95}}, '{laid(4, 5, 20, 95, 1, 1)});

    // Minimum grant 0 and no capacity: polls, and a part of nothing is still a grant
    port_cfg[3] = make_cfg(0, 0, 0, 2, 0, 5, 0, 0);
    items = '{
        make_request(1, 7, 0, 0, 0, 1),
        make_request(2, 7, 0, 10, 0, 0),
        make_request(3, 8, 1, 0, 0, 1),
        make_request(1, 7, 0, 0, 1, 1),
        make_request(2, 7, 0, 5, 0, 1)
    };
    hand_job("no capacity", 3, items, '{'{1, 0}, '{1, 0}, '{0, 0}, '{0, 0}, '{0, 0}},
             '{laid(1, 7, 0, 0, 0, 0), laid(2, 7, 0, 0, 0, 0)});

    // Granule 8 with a minimum grant of 20: parts round down, whole requests do not
    port_cfg[4] = make_cfg(1000, 20, 3, 0, 10, 10, 10, 10);
    items = '{
        make_request(1, 1, 0, 50, 0, 0),
        make_request(2, 2, 0, 21, 0, 0),
        make_request(2, 2, 0, 24, 0, 0),
        make_request(3, 2, 0, 21, 0, 1),
        make_request(4, 3, 0, 2000, 0, 0),
        make_request(1, 1, 0, 100, 0, 0),
        make_request(5, 4, 0, 0, 0, 1)
    };
    hand_job("granule 8", 4, items, '{'{1, 48}, '{0, 0}, '{1, 24}, '{1, 21}, '{1, 872}, '{0, 0}, '{0, 0}},
             '{laid(1, 1, 10, 48, 0, 0), laid(2, 2, 68, 24, 0, 0), laid(3, 2, 92, 21, 0, 0),
               laid(4, 3, 123, 872, 0, 0)});

    // The first grant of an ONU fixes its profile, a refused one does not
    port_cfg[5] = make_cfg(500, 8, 0, 3, 50, 200, 7, 1);
    items = '{
        make_request(1, 9, 1, 301, 0, 1),
        make_request(2, 9, 2, 100, 1, 1),
        make_request(1, 9, 1, 301, 0, 1),
        make_request(3, 10, 3, 1000, 1, 0)
    };
    hand_job("burst profile", 5, items, '{'{0, 0}, '{1, 100}, '{1, 301}, '{1, 85}},
             '{laid(2, 9, 7, 100, 2, 1), laid(1, 9, 110, 301, 2, 0), laid(3, 10, 412, 85, 3, 1)});

    // Every request refused gives the empty-list marker
    port_cfg[6] = make_cfg(30, 16, 0, 4, 20, 20, 20, 20);
    items = '{make_request(0, 0, 0, 0, 0, 1), make_request(1, 1, 1, 16, 1, 0)};
    hand_job("all refused", 6, items, '{'{0, 0}, '{0, 0}}, '{});
    items.delete();
    hand_job("no requests", 6, items, '{}, '{});

    // Windows pay no overhead, come first and keep their grant order
    port_cfg[7] = make_cfg(1000, 16, 0, 4, 100, 20, 0, 0);
    items = '{
        make_request(1, 3, 0, 200, 0, 1),
        make_window(REC_SN_WINDOW, 500),
        make_window(REC_RANGING_WINDOW, 201),
        make_request(2, 3, 0, 100, 0, 1)
    };
    hand_job("window after data", 7, items, '{'{1, 200}, '{1, 500}, '{0, 0}, '{1, 100}},
             '{laid_window(REC_SN_WINDOW, 0, 500), laid(1, 3, 600, 200, 0, 0), laid(2, 3, 800, 100, 0, 0)});

    // A window of exactly the room left, an empty one, and no room for a burst after them
    port_cfg[7] = make_cfg(300, 16, 0, 4, 20, 20, 0, 0);
    items = '{
        make_window(REC_RANGING_WINDOW, 0),
        make_window(REC_SN_WINDOW, 280),
        make_request(5, 1, 0, 100, 1, 0),
        make_request(6, 2, 0, 0, 0, 1)
    };
    hand_job("window fills the room", 7, items, '{'{1, 0}, '{1, 280}, '{0, 0}, '{0, 0}},
             '{laid_window(REC_RANGING_WINDOW, 0, 0), laid_window(REC_SN_WINDOW, 0, 280)});

    // A window one byte over the room, then a data grant that uses it
    port_cfg[7] = make_cfg(300, 16, 3, 4, 20, 20, 0, 0);
    items = '{make_request(5, 1, 0, 37, 1, 0), make_window(REC_SN_WINDOW, 245), make_window(REC_RANGING_WINDOW, 243)};
    hand_job("window one byte over", 7, items, '{'{1, 32}, '{0, 0}, '{1, 243}},
             '{laid_window(REC_RANGING_WINDOW, 0, 243), laid(5, 1, 263, 32, 0, 1)});
    drain("hand-worked jobs");
  endtask

  // Granule rounding at every granule, with the room ending on and off a granule boundary.
  task automatic phase_granules();
    request_t items[$];
    int unsigned seal_cycles;
    for (int unsigned granule_log = 0; granule_log <= MAX_GRANULE_LOG; granule_log++) begin
      repeat (4) begin
        int unsigned port;
        port_cfg_t value;
        port = $urandom_range(NUM_PORTS - 1);
        value = make_cfg($urandom_range(6_000, 200), $urandom_range(40), granule_log, $urandom_range(15),
                         $urandom_range(60), $urandom_range(60), $urandom_range(60), $urandom_range(60));
        port_cfg[port] = value;
        items.delete();
        for (int unsigned i = 0; i < 60; i++) begin
          int unsigned local_index;
          local_index = $urandom_range(23);
          items.push_back(make_request(local_index, local_index % 6, profile_of(local_index),
                                       $urandom_range(value.capacity / 6 + 40), $urandom_range(1) == 1,
                                       $urandom_range(3) == 0));
        end
        run_job(port, items, 10, 0, 0, seal_cycles);
      end
    end
    drain("granule jobs");
  endtask

  // 512 records: one per ONU, timed, then over 64 ONUs with the ledger filled by parts.
  task automatic phase_full();
    request_t items[$];
    int unsigned seal_cycles;
    int unsigned onus[$];

    for (int unsigned i = 0; i < NUM_ONUS; i++) onus.push_back(i);
    onus.shuffle();
    port_cfg[1] = make_cfg(MAX_CAPACITY, 16, 0, 4, 64, 32, 16, 0);
    items.delete();
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
      items.push_back(make_request(a, onus[a], a % NUM_PROFILES, 100 + a % 37, a % 2 == 1, 1));
    run_job(1, items, 0, 0, 0, seal_of_512);
    if (model.records != MAX_RECORDS) fail($sformatf("512-record job has %0d records in the model", model.records));

    // Two windows count against the record limit, so the last two Alloc-IDs are refused
    port_cfg[3] = make_cfg(MAX_CAPACITY, 16, 0, 4, 64, 32, 16, 0);
    items.delete();
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
      items.push_back(make_request(a, onus[a], a % NUM_PROFILES, 100 + a % 37, a % 2 == 1, 1));
    items.insert(3, make_window(REC_RANGING_WINDOW, 1_000));
    items.insert(0, make_window(REC_SN_WINDOW, 2_000));
    run_job(3, items, 0, 0, 0, seal_cycles);
    if (model.records != MAX_RECORDS || model.window_kind.size() != 2)
      fail($sformatf("512-record job with windows has %0d records and %0d windows in the model", model.records,
                     model.window_kind.size()));
    $display("tb_grant: seal of %0d records on %0d ONUs took %0d cycles, budget %0d", MAX_RECORDS, MAX_RECORDS,
             seal_of_512, SEAL_BUDGET);
    if (seal_of_512 > SEAL_BUDGET) fail($sformatf("seal of 512 records took %0d cycles", seal_of_512));

    port_cfg[4] = make_cfg(60_000, 32, 3, 8, 200, 100, 50, 25);
    items.delete();
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
      items.push_back(make_request(a, 100 + a % 64, profile_of(a), 200 + a, a % 3 == 0, 0));
    for (int unsigned a = 0; a < 24; a++)
      items.push_back(make_request(a * 7, 100 + (a * 7) % 64, profile_of(a * 7), 5_000, 0, 0));
    for (int unsigned a = 0; a < 8; a++)
      items.push_back(make_request(a * 13, 100 + (a * 13) % 64, profile_of(a * 13), 0, 1, 1));
    run_job(4, items, 0, 0, 0, seal_cycles);
    $display("tb_grant: seal of %0d records on 64 ONUs took %0d cycles, %0d of %0d bytes left", model.records,
             seal_cycles, model.capacity - model.used, model.capacity);
    if (model.capacity - model.used >= 32) fail("the full-ledger job left room for another grant");

    // One Alloc-ID asked back to back in every shape
    port_cfg[5] = make_cfg(5000, 16, 4, 15, 300, 0, 0, 0);
    items.delete();
    for (int unsigned i = 0; i < 64; i++)
      items.push_back(make_request(77, 9, 0, $urandom_range(400), $urandom_range(1) == 1, $urandom_range(1) == 1));
    run_job(5, items, 0, 1, 0, seal_cycles);
    drain("full lists");
  endtask

  // Jobs of exactly as many Alloc-IDs as the ledger holds in flops, and one more, as one burst each, in
  // bursts of four and as one burst. The Alloc-IDs and ONUs are drawn afresh for every job, so a job that
  // follows one that spilled must not find its entries. Each list is streamed out before the next job, so
  // the list RAM count of each job is its own.
  task automatic phase_front();
    request_t items[$];
    int unsigned seal_cycles;
    int unsigned per_onu_choices[3];
    int unsigned words;
    longint expected_cycles;
    longint ledger_before;
    longint list_before;

    foreach (ready_percent[port]) ready_percent[port] = 100;
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned count = LEDGER_FLOPS - 1; count <= LEDGER_FLOPS + 1; count++) begin
        per_onu_choices = '{1, 4, count};
        foreach (per_onu_choices[c]) begin
          int unsigned pool[$];
          int unsigned onu_pool[$];
          int unsigned locals[$];
          int unsigned onus[$];
          int unsigned port;
          for (int unsigned i = 0; i < ALLOCS_PER_PORT; i++) pool.push_back(i);
          for (int unsigned i = 0; i < NUM_ONUS; i++) onu_pool.push_back(i);
          pool.shuffle();
          onu_pool.shuffle();
          for (int unsigned i = 0; i < count; i++) begin
            locals.push_back(pool[i]);
            onus.push_back(onu_pool[i / per_onu_choices[c]]);
          end

          // Every Alloc-ID once in order of first grant, then repeats that merge into its record
          items.delete();
          foreach (locals[i])
            items.push_back(make_request(locals[i], onus[i], profile_of(onus[i]), 40 + i, i % 3 == 0, 1));
          repeat (count) begin
            int unsigned pick;
            pick = $urandom_range(count - 1);
            items.insert($urandom_range(items.size(), count / 2),
                         make_request(locals[pick], onus[pick], profile_of(onus[pick]), $urandom_range(200, 16),
                                      $urandom_range(1) == 1, 1));
          end

          port = $urandom_range(NUM_PORTS - 1);
          port_cfg[port] = make_cfg(MAX_CAPACITY, 16, 0, 4, 64, 32, 16, 0);
          ledger_before = ledger_ram_cycles;
          list_before = list_ram_cycles;
          run_job(port, items, $urandom_range(1) == 0 ? 0 : 20, 0, 0, seal_cycles);
          drain("front jobs");
          if (model.records != count)
            fail($sformatf("front job of %0d Alloc-IDs has %0d records in the model", count, model.records));
          if (count <= LEDGER_FLOPS && ledger_ram_cycles != ledger_before)
            fail($sformatf("job of %0d Alloc-IDs, %0d per ONU, used %0d ledger RAM cycles", count,
                           per_onu_choices[c], ledger_ram_cycles - ledger_before));
          if (count > LEDGER_FLOPS && ledger_ram_cycles == ledger_before)
            fail($sformatf("job of %0d Alloc-IDs used no ledger RAM", count));

          // One write and one read per word past the first
          words = (count + LANES - 1) / LANES;
          expected_cycles = 2 * (longint'(words) - 1);
          if (list_ram_cycles - list_before != expected_cycles)
            fail($sformatf("list of %0d records used %0d list RAM cycles, expected %0d", count,
                           list_ram_cycles - list_before, expected_cycles));
        end
      end
    end

    // Short lists of every length around the word size, on one buffer after the other
    port_cfg[6] = make_cfg(MAX_CAPACITY, 16, 0, 4, 64, 32, 16, 0);
    for (int unsigned count = 0; count <= 3 * LANES + 1; count++) begin
      items.delete();
      for (int unsigned i = 0; i < count; i++)
        items.push_back(make_request(i * 37 % ALLOCS_PER_PORT, i / 3, profile_of(i / 3), 100 + i, i % 2 == 0, 1));
      run_job(6, items, 0, 0, 0, seal_cycles);
    end
    drain("short lists");
    $display("tb_grant: ledger front jobs of %0d to %0d Alloc-IDs checked", LEDGER_FLOPS - 1, LEDGER_FLOPS + 1);
  endtask

  // Random jobs on random ports under stream backpressure, with one port stalled a while.
  task automatic phase_random(int unsigned jobs);
    request_t items[$];
    int unsigned seal_cycles;
    int unsigned stalled_port;
    int unsigned full_while_stalled;
    int unsigned jobs_while_stalled;
    stalled_port = $urandom_range(NUM_PORTS - 1);
    full_while_stalled = 0;
    jobs_while_stalled = 0;
    foreach (ready_percent[port]) ready_percent[port] = $urandom_range(100, 15);
    for (int unsigned j = 0; j < jobs; j++) begin
      int unsigned port;
      int unsigned free_ports[$];
      port_cfg_t value;
      if (j == jobs / 4) stalled[stalled_port] = 1;
      if (j == jobs / 2) stalled[stalled_port] = 0;

      // A port with a free buffer, the stalled one first until it is full
      forever begin
        free_ports.delete();
        for (int unsigned p = 0; p < NUM_PORTS; p++) if (job.buffer_free[p] === 1'b1) free_ports.push_back(p);
        if (free_ports.size() > 0) break;
        @(posedge clk);
      end
      port = free_ports[$urandom_range(free_ports.size() - 1)];
      if (stalled[stalled_port] && job.buffer_free[stalled_port] === 1'b1) port = stalled_port;
      if (stalled[stalled_port] && held[stalled_port] == 2) full_while_stalled++;
      if (stalled[stalled_port] && port != stalled_port) jobs_while_stalled++;

      value = random_cfg($urandom_range(MAX_GRANULE_LOG));
      port_cfg[port] = value;
      random_requests(items, $urandom_range(600), $urandom_range(120, 1), $urandom_range(6, 1), int'(value.capacity),
                      ($urandom_range(1) == 0) ? 0 : $urandom_range(8, 1));
      add_windows(items, int'(value.capacity));
      run_job(port, items, $urandom_range(40), $urandom_range(1) == 1, $urandom_range(3) == 0, seal_cycles);
    end
    if (full_while_stalled == 0 || jobs_while_stalled == 0)
      fail($sformatf("stalled port %0d was full before %0d jobs, other ports ran %0d jobs meanwhile", stalled_port,
                     full_while_stalled, jobs_while_stalled));
    $display("tb_grant: port %0d stalled with both lists held through %0d jobs of other ports", stalled_port,
             full_while_stalled);
    drain("random jobs");
  endtask

  // Reset with lists queued and streaming, during requests and during a seal.
  task automatic phase_reset();
    request_t items[$];
    int unsigned seal_cycles;
    for (int unsigned round = 0; round < 6; round++) begin
      foreach (ready_percent[port]) ready_percent[port] = 30;
      port_cfg[round % NUM_PORTS] = make_cfg(MAX_CAPACITY, 16, 0, 4, 64, 32, 16, 0);
      items.delete();
      for (int unsigned i = 0; i < 200; i++) items.push_back(make_request(i, i, 0, 100, 0, 1));
      run_job(round % NUM_PORTS, items, 0, 0, 0, seal_cycles);
      fork
        run_job(round % NUM_PORTS, items, 5, 0, 0, seal_cycles);
        begin
          // Reset in the middle of requests, in the seal, or while both lists stream
          case (round % 3)
            0: wait_edges($urandom_range(120, 10));
            1: begin
              while (sealing == null) @(posedge clk);
              wait_edges($urandom_range(150, 1));
            end
            default: wait_edges($urandom_range(900, 500));
          endcase
          reset_design($urandom_range(4, 1));
        end
      join

      // A job that starts in the first cycle after reset
      foreach (ready_percent[port]) ready_percent[port] = 100;
      items = '{make_request(1, 1, 0, 100, 1, 1), make_request(2, 1, 0, 50, 0, 1), make_request(2, 1, 0, 7, 1, 0)};
      run_job(round % NUM_PORTS, items, 0, 0, 0, seal_cycles, 0);
      drain("after reset");
    end
  endtask

  // Small build only. Each ONU opens its own burst and pays its own overhead, whatever the low bits of
  // its ONU-ID. With two front slots the third burst of a job lives in the burst RAM.
  task automatic phase_onu_ids();
    request_t items[$];

    port_cfg[0] = make_cfg(MAX_CAPACITY, 16, 0, 4, 40, 0, 0, 0);
    items = '{
        make_request(0, 8, 0, 100, 0, 1),
        make_request(1, 9, 0, 110, 0, 1),
        make_request(2, 8, 0, 120, 0, 1),
        make_request(3, 1, 0, 130, 0, 1)
    };
    hand_job("ONU-IDs 8, 9 and 1", 0, items, '{'{1, 100}, '{1, 110}, '{1, 120}, '{1, 130}},
             '{laid(0, 8, 40, 100, 0, 0), laid(2, 8, 140, 120, 0, 0), laid(1, 9, 300, 110, 0, 0),
               laid(3, 1, 450, 130, 0, 0)});

    // ONU 513 shares the low nine bits of ONU 1
    port_cfg[1] = make_cfg(MAX_CAPACITY, 16, 0, 4, 40, 0, 0, 0);
    items = '{
        make_request(0, 1, 0, 100, 0, 1),
        make_request(1, 1023, 0, 110, 0, 1),
        make_request(2, 513, 0, 120, 0, 1),
        make_request(3, 1, 0, 130, 0, 1)
    };
    hand_job("ONU-IDs 1, 1023 and 513", 1, items, '{'{1, 100}, '{1, 110}, '{1, 120}, '{1, 130}},
             '{laid(0, 1, 40, 100, 0, 0), laid(3, 1, 140, 130, 0, 0), laid(1, 1023, 310, 110, 0, 0),
               laid(2, 513, 460, 120, 0, 0)});
    drain("ONU-ID jobs");
  endtask

  // MAIN
  initial begin
    seed = seed_random();
    reset_epoch = 0;
    next_frame = FRAME_W'($urandom);
    model = new();
    model.clear();
    jobs_run = 0;
    requests_sent = 0;
    granted_count = 0;
    partial_count = 0;
    poll_count = 0;
    beats_checked = 0;
    lists_checked = 0;
    request_stalls = 0;
    windows_sent = 0;
    windows_granted = 0;
    ledger_checks = 0;
    most_records = 0;
    passes_before = 0;
    passes_with = 0;
    passes_after = 0;
    passes_long_after = 0;
    seal_of_512 = 0;
    ledger_ram_cycles = 0;
    list_ram_cycles = 0;
    foreach (granule_jobs[g]) granule_jobs[g] = 0;
    foreach (port_cfg[port]) port_cfg[port] = make_cfg(MAX_CAPACITY, 16, 0, 4, 0, 0, 0, 0);
    foreach (ready_percent[port]) begin
      ready_percent[port] = 100;
      stalled[port] = 0;
    end
    running = 0;
    sealing = null;

    // Reset from random state
    rst_n = 1'b0;
    idle_job();
    idle_request();
    wait_edges(5);
    rst_n <= 1'b1;
    @(posedge clk);

`ifdef SGN_SMALL
    phase_onu_ids();
    $display("tb_grant: %0d jobs, %0d lists and %0d beats streamed at the small build", jobs_run, lists_checked,
             beats_checked);
    $display("TEST PASSED: tb_grant_small");
`else
    phase_hand();
    phase_granules();
    phase_full();
    phase_front();
    phase_random(1000);
    phase_reset();

    foreach (granule_jobs[g]) if (granule_jobs[g] == 0) fail($sformatf("no job ran with granule log %0d", g));
    $display("tb_grant: passes_done before the seal ended in %0d jobs, with its end in %0d, after it in %0d (%0d of them %0d cycles or more after)",
             passes_before, passes_with, passes_after, passes_long_after, LATE_GAP);
    if (passes_before == 0 || passes_with == 0 || passes_long_after == 0)
      fail("passes_done not seen before, with and long after the end of the seal");
    if (most_records != MAX_RECORDS) fail($sformatf("largest list had %0d records", most_records));
    $display("tb_grant: %0d jobs, %0d requests (%0d granted, %0d partial, %0d polls), %0d stall cycles", jobs_run,
             requests_sent, granted_count, partial_count, poll_count, request_stalls);
    if (windows_granted == 0 || windows_granted == windows_sent)
      fail($sformatf("%0d of %0d windows granted", windows_granted, windows_sent));
    $display("tb_grant: %0d of %0d windows granted, ledger export checked in %0d jobs", windows_granted, windows_sent,
             ledger_checks);
    $display("tb_grant: %0d lists and %0d beats streamed, %0d cycles", lists_checked, beats_checked, cycle);
    $display("TEST PASSED: tb_grant");
`endif
    $finish;
  end

endmodule
