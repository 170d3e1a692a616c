`timescale 1ps / 1ps

module tb_gate_lists;
  import sgn_pkg::*;

  `include "sgn_gate_format.svh"

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned INIT_LIMIT = 4096;  // STATUS polls
  localparam int unsigned RECORD_WAIT = 64;  // cycles a record may wait for ready
  localparam int unsigned ACCESS_WAIT = 400;  // cycles an access may start after its entry's cycle
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned WATCHDOG_CYCLES = 40_000;

  `include "sgn_gate_bench.svh"

  // STIMULUS AND EXPECTED LISTS
  logic [STIM_W-1:0] stimulus[0:STIM_DEPTH-1];
  logic [BEAT_W-1:0] expected[0:BEAT_DEPTH-1];
  int unsigned access_list[0:STIM_DEPTH-1];
  int unsigned access_count;
  int unsigned tick_list[0:STIM_DEPTH-1];
  int unsigned tick_count;
  int unsigned record_list[0:NUM_PORTS-1][0:STIM_DEPTH-1];
  int unsigned record_count[0:NUM_PORTS-1];
  int unsigned beat_list[0:NUM_PORTS-1][0:BEAT_DEPTH-1];
  int unsigned beat_count[0:NUM_PORTS-1];

  task automatic load(input string stimulus_name, input string list_name);
    stim_entry_t entry;
    beat_t beat;
    logic done;
    $readmemh(stimulus_name, stimulus);
    $readmemh(list_name, expected);
    access_count = 0;
    tick_count   = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      record_count[p] = 0;
      beat_count[p]   = 0;
    end

    done = 1'b0;
    for (int unsigned i = 0; i < STIM_DEPTH && !done; i++) begin
      entry = stimulus[i];
      if (has_unknown(entry) || entry.port >= NUM_PORTS) begin
        $display("TEST FAILED: tb_gate_lists: stimulus entry %0d unreadable", i);
        $finish;
      end
      case (entry.kind)
        STIM_WRITE, STIM_READ, STIM_IRQ: begin
          access_list[access_count] = i;
          access_count++;
        end
        STIM_TICK: begin
          tick_list[tick_count] = i;
          tick_count++;
        end
        STIM_REPORT, STIM_USAGE: begin
          record_list[entry.port][record_count[entry.port]] = i;
          record_count[entry.port]++;
        end
        STIM_END: begin
          access_list[access_count] = i;
          access_count++;
          done = 1'b1;
        end
        default: begin
          $display("TEST FAILED: tb_gate_lists: stimulus entry %0d has kind %0d", i, entry.kind);
          $finish;
        end
      endcase
    end
    if (!done) begin
      $display("TEST FAILED: tb_gate_lists: stimulus has no end entry");
      $finish;
    end

    done = 1'b0;
    for (int unsigned i = 0; i < BEAT_DEPTH && !done; i++) begin
      beat = expected[i];
      if (has_unknown(beat) || beat.port >= NUM_PORTS) begin
        if (beat !== '1) begin
          $display("TEST FAILED: tb_gate_lists: expected beat %0d unreadable", i);
          $finish;
        end
        done = 1'b1;
      end else begin
        beat_list[beat.port][beat_count[beat.port]] = i;
        beat_count[beat.port]++;
      end
    end
    if (!done) begin
      $display("TEST FAILED: tb_gate_lists: expected lists have no end entry");
      $finish;
    end
    $display("INFO: %0d accesses, %0d ticks, %0d and %0d records, %0d and %0d expected beats", access_count,
             tick_count, record_count[0], record_count[1], beat_count[0], beat_count[1]);
  endtask

  // ERRORS
  int unsigned errors = 0;

  task automatic report_error(input string message);
    $display("ERROR: %s at %0t", message, $time);
    errors++;
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED: tb_gate_lists: %0d errors", errors);
      $finish;
    end
  endtask

  // Cycles count from the first read of INIT_DONE as 1.
  logic running = 1'b0;
  logic irq_enabled = 1'b0;
  int unsigned now = 0;
  int unsigned beats_seen = 0;

  // Handshake outputs must be known in every cycle after reset, and the responses, TLAST and TUSER
  // whenever their valid is high. tb_gate checks every control output in every cycle.
  function automatic logic handshake_unknown();
    logic unknown;
    unknown = has_unknown({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, rpt_ready, usg_ready,
                           gnt_tvalid, irq});
    if (s_axi_bvalid === 1'b1 && has_unknown(s_axi_bresp)) unknown = 1'b1;
    if (s_axi_rvalid === 1'b1 && has_unknown(s_axi_rresp)) unknown = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (gnt_tvalid[p] === 1'b1 && has_unknown({gnt_tlast[p], gnt_tuser[p*GRANT_TUSER_W+:GRANT_TUSER_W]}))
        unknown = 1'b1;
    end
    return unknown;
  endfunction

  always @(sample) begin
    if (rst_n) begin
      if (handshake_unknown()) report_error({"handshake output unknown:", unknown_controls()});
      if (!irq_enabled && irq !== 1'b0) report_error("interrupt raised before any was enabled");
    end
    if (running) begin
      now++;
      if (now % 1000 == 0) $display("INFO: cycle %0d, %0d beats compared", now, beats_seen);
    end
  end

  // TICKS
  int unsigned tick_next = 0;

  always @(negedge clk) begin
    stim_entry_t entry;
    logic due;
    tick_valid <= '0;
    due = running;
    while (due && tick_next < tick_count) begin
      entry = stimulus[tick_list[tick_next]];
      if (entry.cycle > now) begin
        due = 1'b0;
      end else begin
        if (entry.cycle != now) report_error($sformatf("tick entry %0d missed its cycle", tick_list[tick_next]));
        tick_valid[entry.port] <= 1'b1;
        tick_frame[entry.port*FRAME_W+:FRAME_W] <= entry.frame;
        tick_next++;
      end
    end
  end

  // RECORDS
  // One record at a time per port, in file order, each offered from its own cycle on.
  int unsigned record_next[0:NUM_PORTS-1];
  int unsigned offer_cycle[0:NUM_PORTS-1];

  initial begin
    logic [NUM_PORTS-1:0] taken;
    stim_entry_t entry;
    for (int p = 0; p < NUM_PORTS; p++) record_next[p] = 0;
    forever begin
      @(sample);
      for (int p = 0; p < NUM_PORTS; p++) begin
        taken[p] = (usg_valid[p] && usg_ready[p] === 1'b1) || (rpt_valid[p] && rpt_ready[p] === 1'b1);
        if (!taken[p] && (usg_valid[p] || rpt_valid[p]) && now - offer_cycle[p] > RECORD_WAIT)
          report_error($sformatf(
                       "port %0d record entry %0d waited %0d cycles for ready",
                       p,
                       record_list[p][record_next[p]],
                       now - offer_cycle[p]
                       ));
      end

      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (taken[p]) begin
          usg_valid[p] = 1'b0;
          rpt_valid[p] = 1'b0;
          record_next[p]++;
        end
        if (running && !usg_valid[p] && !rpt_valid[p] && record_next[p] < record_count[p]) begin
          entry = stimulus[record_list[p][record_next[p]]];
          if (entry.cycle <= now) begin
            offer_cycle[p] = now;
            if (entry.kind == STIM_USAGE) begin
              usg_alloc_id[p*ALLOC_W+:ALLOC_W] = entry.alloc_id;
              usg_used_bytes[p*BYTES_W+:BYTES_W] = BYTES_W'(entry.a);
              usg_idle_bytes[p*BYTES_W+:BYTES_W] = BYTES_W'(entry.b);
              usg_frame[p*FRAME_W+:FRAME_W] = entry.frame;
              usg_valid[p] = 1'b1;
            end else begin
              rpt_alloc_id[p*ALLOC_W+:ALLOC_W] = entry.alloc_id;
              rpt_bytes[p*REPORT_W+:REPORT_W] = REPORT_W'(entry.a);
              rpt_frame[p*FRAME_W+:FRAME_W] = entry.frame;
              rpt_valid[p] = 1'b1;
            end
          end
        end
      end
    end
  end

  // GRANT STREAMS
  // Port 1 holds tready low one cycle in four.
  int unsigned beat_next[0:NUM_PORTS-1];

  initial for (int p = 0; p < NUM_PORTS; p++) beat_next[p] = 0;

  always @(negedge clk) begin
    gnt_tready[0] <= rst_n;
    gnt_tready[1] <= rst_n && (now % 4 != 3);
  end

  always @(sample) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && gnt_tvalid[p] === 1'b1 && gnt_tready[p]) begin
        logic [GRANT_TDATA_W-1:0] data;
        logic [GRANT_TUSER_W-1:0] user;
        beat_t beat;
        data = gnt_tdata[p*GRANT_TDATA_W+:GRANT_TDATA_W];
        user = gnt_tuser[p*GRANT_TUSER_W+:GRANT_TUSER_W];
        if (beat_next[p] >= beat_count[p]) begin
          report_error($sformatf("port %0d: beat past the expected lists, tdata %016h tuser %05h", p, data, user));
        end else begin
          beat = expected[beat_list[p][beat_next[p]]];
          if (data !== beat.tdata || gnt_tlast[p] !== (beat.last != 0) || user !== {beat.late != 0, beat.frame})
            report_error($sformatf(
                         "port %0d list frame %0d beat %0d: expected %016h last %0d late %0d, seen %016h %b %05h",
                         p,
                         beat.frame,
                         beat_list[p][beat_next[p]],
                         beat.tdata,
                         beat.last,
                         beat.late,
                         data,
                         gnt_tlast[p],
                         user
                         ));
          beat_next[p]++;
          beats_seen++;
        end
      end
    end
  end

  // REGISTER ACCESSES OF THE STIMULUS
  task automatic run_accesses();
    for (int unsigned i = 0; i < access_count; i++) begin
      stim_entry_t entry;
      logic [1:0] response;
      logic [AXI_DATA_W-1:0] data;
      entry = stimulus[access_list[i]];
      while (now < entry.cycle) @(negedge clk);
      if (now > entry.cycle + ACCESS_WAIT)
        report_error($sformatf("access entry %0d started %0d cycles late", access_list[i], now - entry.cycle));
      case (entry.kind)
        STIM_WRITE: begin
          if (entry.a == REG_IRQ_ENABLE) irq_enabled = 1'b1;
          axi_write(AXI_ADDR_W'(entry.a), entry.b, response);
          if (response !== entry.c[1:0])
            report_error($sformatf(
                         "write of 0x%04h = 0x%08h (entry %0d) answered %b, expected %0d",
                         entry.a,
                         entry.b,
                         access_list[i],
                         response,
                         entry.c
                         ));
        end
        STIM_READ: begin
          axi_read(AXI_ADDR_W'(entry.a), data, response);
          if (response !== 2'b00 || (data & entry.c) !== (entry.b & entry.c))
            report_error($sformatf(
                         "read of 0x%04h (entry %0d) answered %b with 0x%08h, expected 0x%08h under mask 0x%08h",
                         entry.a,
                         access_list[i],
                         response,
                         data,
                         entry.b,
                         entry.c
                         ));
        end
        STIM_IRQ: begin
          repeat (4) @(negedge clk);
          if (irq !== entry.b[0])
            report_error($sformatf("irq %b (entry %0d), expected %0d", irq, access_list[i], entry.b[0]));
        end
        default: ;
      endcase
    end
  endtask

  // SEQUENCE
  initial begin
    string stimulus_name;
    string list_name;
    logic [AXI_DATA_W-1:0] status;
    logic [1:0] response;
    if (!$value$plusargs("stimulus=%s", stimulus_name)) stimulus_name = "dv/tests/cases/gate_stimulus.hex";
    if (!$value$plusargs("lists=%s", list_name)) list_name = "dv/tests/cases/gate_lists.hex";
    load(stimulus_name, list_name);

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n  = 1'b1;

    status = '0;
    for (int poll = 0; poll < INIT_LIMIT && status[0] !== 1'b1; poll++) axi_read(REG_STATUS, status, response);
    if (status[0] !== 1'b1) begin
      $display("TEST FAILED: tb_gate_lists: initialisation did not end");
      $finish;
    end
    running = 1'b1;

    run_accesses();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (beat_next[p] != beat_count[p])
        report_error($sformatf("port %0d: %0d of %0d expected beats seen", p, beat_next[p], beat_count[p]));
      if (record_next[p] != record_count[p])
        report_error($sformatf("port %0d: %0d of %0d records taken", p, record_next[p], record_count[p]));
    end
    if (tick_next != tick_count) report_error($sformatf("%0d of %0d ticks sent", tick_next, tick_count));
    $display("INFO: %0d cycles, %0d beats compared", now, beats_seen);
    if (errors != 0) $display("TEST FAILED: tb_gate_lists: %0d errors", errors);
    else $display("TEST PASSED: tb_gate_lists");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(PERIOD * WATCHDOG_CYCLES);
    $display("TEST FAILED: tb_gate_lists: watchdog expired");
    $finish;
  end

endmodule
