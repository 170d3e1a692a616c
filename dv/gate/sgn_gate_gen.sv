module sgn_gate_gen;
  import sgn_pkg::*;
  import sgn_gate_model_pkg::*;

  `include "sgn_gate_format.svh"

  // TIMELINE
  // Frames are far shorter than the block's 60,000 cycles, because Icarus runs the netlist at about
  // 16 cycles a second. A job of the small build seals well within the half frame between the cutoffs of
  // the two ports, which are closer than JOB_BUDGET and flag ERR_SPACING. Records are offered after
  // the commit and walk of the tick and well before the cutoff, and staging commands well clear of
  // every tick, so a few cycles of handshake delay cannot change the expected lists.
  localparam int unsigned FRAMES = 12;
  localparam int unsigned FRAME_CYCLES = 800;
  localparam int unsigned STAGGER = FRAME_CYCLES / NUM_PORTS;
  localparam int unsigned FIRST_TICK = 800;
  localparam int unsigned CUTOFF = 360;
  localparam int unsigned DEADLINE = 720;
  localparam int unsigned RECORD_START = 120;
  localparam int unsigned RECORD_SPACING = 16;
  localparam int unsigned RECORD_MARGIN = 100;  // last record this far ahead of the cutoff
  localparam int unsigned STAGE_START = 420;
  localparam int unsigned REG_SPACING = 8;
  localparam int unsigned DRAIN = 600;
  localparam bit [FRAME_W-1:0] FIRST_FRAME = 16'hFFFA;  // list frames wrap through 0

  localparam bit [1:0] OKAY = 2'd0;
  localparam bit [1:0] SLVERR = 2'd2;

  sgn_ref_model model;
  sgn_job_result results[NUM_PORTS][bit [FRAME_W-1:0]];
  int stimulus_file;
  int list_file;
  longint unsigned register_cycle;
  int unsigned random_state;
  int unsigned backlog[NUM_PORTS][ALLOCS_PER_PORT];
  int unsigned beats;
  int unsigned entries;

  // RANDOM NUMBERS
  // A generator of our own keeps the committed files stable across simulator versions.
  function automatic int unsigned next_random(int unsigned low, int unsigned high);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return low + random_state % (high - low + 1);
  endfunction

  // OUTPUT
  function automatic void emit(bit [3:0] kind, longint unsigned cycle, int unsigned port, bit [ALLOC_W-1:0] alloc_id,
                               bit [FRAME_W-1:0] frame, bit [31:0] a, bit [31:0] b, bit [31:0] c, string note);
    $fdisplay(stimulus_file, "%08h_%01h_%01h_%03h_%04h_%08h_%08h_%08h  // %s", 32'(cycle), kind, 4'(port), alloc_id,
              frame, a, b, c, note);
    entries++;
  endfunction

  function automatic void emit_list(int unsigned port, sgn_job_result result);
    grant_record_t records[$];
    records = result.records;
    if (records.size() == 0) begin
      grant_record_t marker;
      marker = '0;
      marker.kind = REC_EMPTY;
      records.push_back(marker);
    end
    foreach (records[i]) begin
      $fdisplay(list_file, "%01h_%04h_%01h_%01h_%016h  // port %0d frame %0d: %s", 4'(port), result.frame, 4'd0,
                4'(i == records.size() - 1), 64'(records[i]), port, result.frame, record_text(records[i]));
      beats++;
    end
  endfunction

  // REGISTER ACCESS
  function automatic void write_reg(bit [AXI_ADDR_W-1:0] address, bit [31:0] data, bit [1:0] response, string note);
    emit(STIM_WRITE, register_cycle, 0, '0, '0, 32'(address), data, 32'(response), note);
    register_cycle += REG_SPACING;
  endfunction

  function automatic void read_reg(bit [AXI_ADDR_W-1:0] address, bit [31:0] data, bit [31:0] mask, string note);
    emit(STIM_READ, register_cycle, 0, '0, '0, 32'(address), data, mask, note);
    register_cycle += REG_SPACING;
  endfunction

  // PORT SETTINGS
  function automatic port_cfg_t port_settings(int unsigned port);
    port_cfg_t cfg;
    cfg = default_port_cfg();
    cfg.cutoff = CYCLE_W'(CUTOFF);
    cfg.deadline = CYCLE_W'(DEADLINE);
    if (port == 0) begin
      cfg.capacity = 4_000;
      cfg.granule_log = 2;
      cfg.min_grant = 16;
      cfg.report_bytes = 4;
      cfg.overhead[0] = 48;
      cfg.overhead[1] = 64;
      cfg.overhead[2] = 80;
      cfg.overhead[3] = 96;
      cfg.gtd_budget = 3_000;
    end else begin
      cfg.capacity = 5_200;
      cfg.granule_log = 3;
      cfg.min_grant = 24;
      cfg.report_bytes = 2;
      cfg.overhead[0] = 40;
      cfg.overhead[1] = 56;
      cfg.overhead[2] = 72;
      cfg.overhead[3] = 88;
      cfg.gtd_budget = 4_000;
      cfg.loop_delay = 2;
      cfg.sn_window_size = 120;
      cfg.sn_window_period = 3;
    end
    return cfg;
  endfunction

  function automatic void configure_port(int unsigned port);
    port_cfg_t cfg;
    cfg = port_settings(port);
    write_reg(port_reg(port, PREG_CAPACITY), 32'(cfg.capacity), OKAY, $sformatf("port %0d CAPACITY", port));
    write_reg(port_reg(port, PREG_GRANULE), 32'(cfg.granule_log), OKAY, $sformatf("port %0d GRANULE", port));
    write_reg(port_reg(port, PREG_CUTOFF), 32'(cfg.cutoff), OKAY, $sformatf("port %0d CUTOFF", port));
    write_reg(port_reg(port, PREG_DEADLINE), 32'(cfg.deadline), OKAY, $sformatf("port %0d DEADLINE", port));
    write_reg(port_reg(port, PREG_MIN_GRANT), 32'(cfg.min_grant), OKAY, $sformatf("port %0d MIN_GRANT", port));
    write_reg(port_reg(port, PREG_REPORT_BYTES), 32'(cfg.report_bytes), OKAY, $sformatf("port %0d REPORT_BYTES", port));
    for (int unsigned i = 0; i < NUM_PROFILES; i++)
    write_reg(port_reg(port, PREG_OVERHEAD0 + 8'(4 * i)), 32'(cfg.overhead[i]), OKAY, $sformatf(
              "port %0d OVERHEAD%0d", port, i));
    write_reg(port_reg(port, PREG_GTD_BUDGET), 32'(cfg.gtd_budget), OKAY, $sformatf("port %0d GTD_BUDGET", port));
    write_reg(port_reg(port, PREG_LOOP_DELAY), 32'(cfg.loop_delay), OKAY, $sformatf("port %0d LOOP_DELAY", port));
    if (cfg.sn_window_size != 0) begin
      write_reg(port_reg(port, PREG_SN_WINDOW), 32'(cfg.sn_window_size), OKAY, $sformatf("port %0d SN_WINDOW", port));
      write_reg(port_reg(port, PREG_SN_PERIOD), 32'(cfg.sn_window_period), OKAY, $sformatf("port %0d SN_PERIOD", port));
    end
    model.write_port_cfg(port, cfg, register_cycle);
  endfunction

  // ALLOC-IDS
  function automatic context_t make_context(
      service_e service, bit reporting, bit predictive, int unsigned onu, int unsigned profile, int unsigned ab_min,
      int unsigned ab_sur, int unsigned si_max, int unsigned si_min, int unsigned offset, int unsigned range,
      int unsigned weight, int unsigned pred_cap, int unsigned companion);
    context_t ctx;
    ctx = '0;
    ctx.service = service;
    ctx.reporting = reporting;
    ctx.predictive = predictive;
    ctx.onu_id = ONU_W'(onu);
    ctx.profile = PROFILE_W'(profile);
    ctx.ab_min = BYTES_W'(ab_min);
    ctx.ab_sur = BYTES_W'(ab_sur);
    ctx.si_max = SI_W'(si_max);
    ctx.si_min = SI_W'(si_min);
    ctx.offset = SI_W'(offset);
    ctx.range = RANGE_W'(range);
    ctx.weight = WEIGHT_W'(weight);
    ctx.pred_cap = BYTES_W'(pred_cap);
    ctx.companion = LOCAL_W'(companion);
    return ctx;
  endfunction

  // Port 0 carries fixed, assured and non-assured Alloc-IDs, port 1 a predictive pair on one ONU and a
  // non-reporting best-effort Alloc-ID whose queue is inferred from its bursts.
  function automatic context_t first_context(int unsigned port, int unsigned local_index);
    if (port == 0)
      case (local_index)
        0: return make_context(SVC_FIXED, 0, 0, 1, 0, 320, 0, 1, 1, 1, 0, 0, 0, 0);
        1: return make_context(SVC_FIXED, 1, 0, 2, 1, 200, 0, 3, 1, 2, 1, 0, 0, 0);
        2: return make_context(SVC_ASSURED, 1, 0, 1, 0, 480, 0, 2, 1, 1, 1, 0, 0, 0);
        default: return make_context(SVC_NON_ASSURED, 1, 0, 3, 1, 160, 2_400, 4, 2, 2, 1, 3, 0, 0);
      endcase
    case (local_index)
      0: return make_context(SVC_FIXED, 0, 0, 1, 0, 256, 0, 2, 1, 1, 1, 0, 0, 0);
      1: return make_context(SVC_ASSURED, 1, 1, 2, 1, 200, 0, 2, 1, 1, 0, 0, 800, 2);
      2: return make_context(SVC_BEST_EFFORT, 0, 0, 2, 1, 64, 1_500, 4, 1, 1, 2, 2, 1_200, 0);
      default: return make_context(SVC_NON_ASSURED, 1, 0, 4, 2, 128, 3_000, 3, 3, 3, 0, 4, 0, 0);
    endcase
  endfunction

  // Bytes that reach the queue of an Alloc-ID in one frame.
  function automatic int unsigned arrivals(int unsigned port, int unsigned local_index, int unsigned frame_index);
    if (port == 0)
      case (local_index)
        0: return next_random(200, 420);
        1: return next_random(100, 260);
        2: return next_random(300, 900);
        default: return next_random(800, 3_200);
      endcase
    case (local_index)
      0: return next_random(150, 300);
      1: return next_random(100, 600);
      2: return (frame_index % 3 == 2) ? next_random(0, 100) : next_random(800, 1_600);
      default: return next_random(1_500, 4_000);
    endcase
  endfunction

  // STAGING
  function automatic void stage(int unsigned port, commit_op_e op, int unsigned local_index, context_t ctx,
                                bit [FRAME_W-1:0] target, bit write_words);
    stage_words_t words;
    string reason;
    bit accepted;
    bit [ALLOC_W-1:0] alloc_id;
    alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(local_index));
    if (write_words) begin
      words = context_to_words(ctx);
      foreach (words[i]) begin
        write_reg(REG_STAGE_WORD0 + AXI_ADDR_W'(4 * i), words[i], OKAY, $sformatf("STAGE_WORD%0d", i));
        model.stage_words[i] = words[i];
      end
    end
    accepted = model.stage_check(port, op, target, 4'hF, reason);
    write_reg(
        REG_STAGE_CMD, stage_cmd_word(op, alloc_id, target), accepted ? OKAY : SLVERR, $sformatf(
        "STAGE_CMD %s alloc 0x%03h target %0d%s", op.name(), alloc_id, target, accepted ? "" : {", rejected: ", reason}
        ));
    if (accepted) model.stage_accept(port, op, local_index, target);
    else model.stage_reject(port);
  endfunction

  // Changes made in mid-run, in the port's half of a frame
  function automatic void change_provisioning(int unsigned frame_index, int unsigned port);
    context_t ctx;
    bit [FRAME_W-1:0] now;
    now = model.list_frame[port];
    if (port == 0 && frame_index == 3) begin
      ctx = first_context(0, 3);
      ctx.ab_sur = 1_600;
      ctx.weight = 6;
      ctx.si_min = 3;
      stage(0, COMMIT_MODIFY, 3, ctx, now + 2, 1);
    end else if (port == 1 && frame_index == 4) begin
      stage(1, COMMIT_DEACTIVATE, 3, '0, now + 1, 0);
    end else if (port == 0 && frame_index == 5) begin
      // Target already passed, so SLVERR
      stage(0, COMMIT_ACTIVATE, 0, first_context(0, 0), now, 1);
    end else if (port == 1 && frame_index == 6) begin
      ctx = make_context(SVC_BEST_EFFORT, 1, 0, 5, 0, 96, 2_000, 2, 2, 1, 1, 3, 0, 0);
      stage(1, COMMIT_ACTIVATE, 3, ctx, now + 2, 1);
    end else if (port == 0 && frame_index == 7) begin
      ctx = first_context(0, 1);
      ctx.si_max = 4;
      ctx.offset = 3;
      stage(0, COMMIT_MODIFY, 1, ctx, now + 1, 1);
    end else if (port == 0 && frame_index == 9) begin
      stage(0, COMMIT_DEACTIVATE, 2, '0, now + 1, 0);
    end
  endfunction

  // ONE PORT FRAME
  // The framer returns the usage of the list of the frame that has just ended, then the reports of the
  // new frame.
  function automatic void port_frame(int unsigned frame_index, int unsigned port);
    longint unsigned tick_cycle;
    longint unsigned cycle;
    bit [FRAME_W-1:0] frame;
    sgn_job_result result;
    tick_cycle = FIRST_TICK + frame_index * FRAME_CYCLES + port * STAGGER;
    frame = FIRST_FRAME + FRAME_W'(frame_index);
    emit(STIM_TICK, tick_cycle, port, '0, frame, '0, '0, '0, $sformatf("port %0d tick frame %0d", port, frame));
    void'(model.tick(port, frame, tick_cycle));
    cycle = tick_cycle + RECORD_START;

    // Usage of the list just sent
    if (results[port].exists(frame)) begin
      foreach (results[port][frame].records[i]) begin
        grant_record_t grant;
        ingest_record_t record;
        int unsigned a;
        grant = results[port][frame].records[i];
        if (grant.kind != REC_DATA) continue;
        a = grant.alloc_id[LOCAL_W-1:0];
        record = '{usage: 1, alloc_id: grant.alloc_id, frame: frame, default: 0};
        record.used = BYTES_W'((backlog[port][a] < grant.size) ? backlog[port][a] : grant.size);

        // Every fourth frame the inferred queue of port 1's best-effort Alloc-ID falls one byte short
        if (port == 1 && a == 2 && frame_index % 4 == 3 && grant.size != 0 && record.used == grant.size)
          record.used = grant.size - 1'b1;
        record.idle = grant.size - record.used;
        backlog[port][a] -= record.used;
        emit(STIM_USAGE, cycle, port, record.alloc_id, record.frame, 32'(record.used), 32'(record.idle), '0,
             ingest_text(record));
        model.take_record(port, record, cycle);
        cycle += RECORD_SPACING;
      end
    end

    // Arrivals and reports
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      ingest_record_t record;
      if (!model.ctx[port][a].active) continue;
      backlog[port][a] += arrivals(port, a, frame_index);
      if (!model.ctx[port][a].reporting || model.ctx[port][a].service == SVC_FIXED) continue;
      record = '{usage: 0, alloc_id: alloc_id_of(PORT_W'(port), LOCAL_W'(a)), frame: frame, default: 0};
      record.bytes = REPORT_W'(backlog[port][a]);
      emit(STIM_REPORT, cycle, port, record.alloc_id, record.frame, 32'(record.bytes), '0, '0, ingest_text(record));
      model.take_record(port, record, cycle);
      cycle += RECORD_SPACING;
    end
    if (cycle + RECORD_MARGIN > tick_cycle + CUTOFF) $fatal(1, "records of port %0d run into the cutoff", port);

    // Expected list
    result = model.expect_list(port, frame + 1'b1);
    if (result == null || result.skipped.size() != 0) $fatal(1, "port %0d list %0d not expected", port, frame + 1);
    results[port][frame+1'b1] = result;
    emit_list(port, result);

    register_cycle = tick_cycle + STAGE_START;
    change_provisioning(frame_index, port);
  endfunction

  // CLOSING CHECKS
  function automatic void check_errors();
    bit [ NUM_ERRS-1:0] known  [NUM_PORTS];
    bit [NUM_PORTS-1:0] raised;
    raised = '0;
    model.count_spacing_errors();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      known[p] = '0;
      read_reg(port_reg(p, PREG_FRAME), {15'd0, 1'b1, model.list_frame[p]}, 32'h0001_FFFF, $sformatf("port %0d FRAME", p
               ));
      for (int unsigned c = 0; c < NUM_ERRS; c++) begin
        int unsigned expected;
        case (err_cause_e'(c))
          ERR_TICK, ERR_SPACING, ERR_SKIP, ERR_COMMIT, ERR_MISS, ERR_MALFORMED, ERR_WINDOW:
          expected = model.err_count[p][c];
          ERR_DROPPED: begin
            // A record that meets the commit of its Alloc-ID may be dropped on either side of it
            if (model.dropped_slack[p] != 0) continue;
            expected = model.err_count[p][c];
          end
          default: expected = 0;
        endcase
        if (expected > 65_535) expected = 65_535;
        known[p][c] = 1'b1;
        if (expected != 0) raised[p] = 1'b1;
        read_reg(port_reg(p, PREG_ERR_COUNT0 + 8'(4 * c)), expected, 32'h0000_FFFF, $sformatf(
                 "port %0d %s count", p, err_cause_e'(c)));
      end
    end

    // Interrupt from the causes whose counts are known
    for (int unsigned p = 0; p < NUM_PORTS; p++)
    write_reg(port_reg(p, PREG_ERR_ENABLE), 32'(known[p]), OKAY, $sformatf("port %0d ERR_ENABLE", p));
    write_reg(REG_IRQ_ENABLE, 32'((1 << NUM_PORTS) - 1), OKAY, "IRQ_ENABLE");
    emit(STIM_IRQ, register_cycle, 0, '0, '0, '0, 32'(|raised), '0, "irq level");
    register_cycle += REG_SPACING;
    read_reg(REG_IRQ_STATUS, 32'(raised), 32'((1 << NUM_PORTS) - 1), "IRQ_STATUS");
    for (int unsigned p = 0; p < NUM_PORTS; p++)
    write_reg(port_reg(p, PREG_ERR_STATUS), 32'((1 << NUM_ERRS) - 1), OKAY, $sformatf("port %0d ERR_STATUS", p));
    emit(STIM_IRQ, register_cycle, 0, '0, '0, '0, '0, '0, "irq cleared");
    register_cycle += REG_SPACING;
  endfunction

  function automatic void check_words(int unsigned port, int unsigned local_index, ind_space_e space,
                                      bit [IND_WORDS*AXI_DATA_W-1:0] value, int unsigned width);
    bit [ALLOC_W-1:0] alloc_id;
    alloc_id = alloc_id_of(PORT_W'(port), LOCAL_W'(local_index));
    write_reg(REG_IND_CMD, {18'd0, space, alloc_id}, OKAY, $sformatf("IND_CMD %s alloc 0x%03h", space.name(), alloc_id
              ));
    for (int unsigned i = 0; i < (width + 31) / 32; i++)
    read_reg(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), value[i*AXI_DATA_W+:AXI_DATA_W], '1, $sformatf("IND_DATA%0d", i));
  endfunction

  function automatic void check_allocs();
    for (int unsigned p = 0; p < NUM_PORTS; p++)
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      check_words(p, a, IND_CONTEXT, (IND_WORDS * AXI_DATA_W)'(model.ctx[p][a]), CONTEXT_W);
      check_words(p, a, IND_REQUEST, (IND_WORDS * AXI_DATA_W)'(model.request[p][a]), REQUEST_W);
      check_words(p, a, IND_STATISTICS, model.stat_word(p, a), STAT_W);
    end
  endfunction

  // RUN
  initial begin
    string stimulus_name;
    string list_name;
    if (!$value$plusargs("stimulus=%s", stimulus_name)) stimulus_name = "gate_stimulus.hex";
    if (!$value$plusargs("lists=%s", list_name)) list_name = "gate_lists.hex";
    stimulus_file = $fopen(stimulus_name, "w");
    list_file = $fopen(list_name, "w");
    if (stimulus_file == 0 || list_file == 0) $fatal(1, "cannot open the output files");
    $fdisplay(stimulus_file, "// Generated by dv/gate/sgn_gate_gen.sv (make gate-cases), do not edit.");
    $fdisplay(stimulus_file, "// Stimulus of the gate-level list test at the small build, one entry a line:");
    $fdisplay(stimulus_file, "// cycle_kind_port_allocid_frame_a_b_c as in dv/gate/sgn_gate_format.svh.");
    $fdisplay(list_file, "// Generated by dv/gate/sgn_gate_gen.sv (make gate-cases), do not edit.");
    $fdisplay(list_file, "// Grant lists of the reference model for gate_stimulus.hex, one beat a line:");
    $fdisplay(list_file, "// port_frame_late_last_tdata as in dv/gate/sgn_gate_format.svh.");

    model = new();
    random_state = 32'h2545_F491;
    entries = 0;
    beats = 0;
    foreach (backlog[p, a]) backlog[p][a] = 0;

    // Set-up before the first tick
    register_cycle = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) configure_port(p);
    for (int unsigned p = 0; p < NUM_PORTS; p++)
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++)
    stage(p, COMMIT_ACTIVATE, a, first_context(p, a), FIRST_FRAME + ((p == 0 && a == 3) ? 2 : 1), 1);
    write_reg(REG_PORT_ENABLE, 32'((1 << NUM_PORTS) - 1), OKAY, "PORT_ENABLE");
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      model.port_enabled[p]   = 1;
      model.cfg_now[p].enable = 1;
    end
    if (register_cycle + 200 > FIRST_TICK) $fatal(1, "set-up runs into the first tick");

    // Frames
    for (int unsigned k = 0; k < FRAMES; k++) for (int unsigned p = 0; p < NUM_PORTS; p++) port_frame(k, p);

    // Closing reads
    register_cycle = FIRST_TICK + FRAMES * FRAME_CYCLES + DRAIN;
    check_allocs();
    check_errors();
    emit(STIM_END, register_cycle + 100, 0, '0, '0, '0, '0, '0, "end");
    $fdisplay(list_file, "f_ffff_f_f_ffffffffffffffff  // end");
    if (entries > STIM_DEPTH || beats >= BEAT_DEPTH)
      $fatal(1, "%0d entries and %0d beats overflow the bench", entries, beats);
    $fclose(stimulus_file);
    $fclose(list_file);
    for (int unsigned p = 0; p < NUM_PORTS; p++)
    $display(
        "INFO: port %0d lists %0d, SImax misses %0d, contenders %0d, colorless grants %0d, window flags %0d",
        p,
        model.lists_expected[p],
        model.err_count[p][ERR_MISS],
        model.contenders[p],
        model.colorless_grants[p],
        model.err_count[p][ERR_WINDOW]
    );
    $display("INFO: %0d stimulus entries, %0d expected beats", entries, beats);
    $finish;
  end

endmodule
