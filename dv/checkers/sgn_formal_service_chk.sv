// End-to-end check that every active Alloc-ID appears in a list of its port within every SImax frames.
module sgn_formal_service_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input port_cfg_t port_cfg[NUM_PORTS],

    // CONTEXT WRITES OF THE COMMITS
    input logic                ctx_valid,
    input logic                ctx_ready,
    input ctx_op_e             ctx_op,
    input logic  [ PORT_W-1:0] ctx_port,
    input logic  [LOCAL_W-1:0] ctx_local,
    /* verilator lint_off UNUSEDSIGNAL */
    input alloc_word_t         ctx_wdata,  // only the context word
    input alloc_word_t         ctx_mask,
    /* verilator lint_on UNUSEDSIGNAL */

    // CALENDAR COMMITS
    input logic                     commit_valid,
    input logic                     commit_ready,
    input commit_op_e               commit_op,
    input logic       [ PORT_W-1:0] commit_port,
    input logic       [LOCAL_W-1:0] commit_local,
    input logic       [FRAME_W-1:0] commit_frame,
    input logic       [   SI_W-1:0] commit_si_max,
    input logic       [   SI_W-1:0] commit_offset,

    // CALENDAR INSERTS
    input logic                       insert_valid,
    input logic                       insert_ready,
    input insert_kind_e               insert_kind,
    input logic         [ PORT_W-1:0] insert_port,
    input logic         [LOCAL_W-1:0] insert_local,
    input logic         [FRAME_W-1:0] insert_frame,

    // JOBS
    input logic               job_start,
    input logic [ PORT_W-1:0] job_port,
    input logic [FRAME_W-1:0] job_frame,

    // ERRORS OF THE SEQUENCER
    input err_vec_t [NUM_PORTS-1:0] seq_err,

    // GRANT STREAMS
    input logic [NUM_PORTS-1:0]                    gnt_tvalid,
    input logic [NUM_PORTS-1:0]                    gnt_tready,
    input logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata,
    input logic [NUM_PORTS-1:0]                    gnt_tlast,
    input logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser
);

  // STATE PER ALLOC-ID
  // The check follows two clocks of service. The list clock restarts at every list that carries a
  // record of the Alloc-ID and is what the property bounds. The calendar clock restarts at every
  // served insert, as the calendar's deadline does, and only decides which events are urgent.
  logic               active       [NUM_PORTS][ALLOCS_PER_PORT];
  logic               armed        [NUM_PORTS][ALLOCS_PER_PORT];  // admission holds since the last record
  logic               seen         [NUM_PORTS][ALLOCS_PER_PORT];  // record in the list being streamed
  logic [FRAME_W-1:0] list_service [NUM_PORTS][ALLOCS_PER_PORT];
  logic [FRAME_W-1:0] activation   [NUM_PORTS][ALLOCS_PER_PORT];  // list frame of the instance in force
  logic [FRAME_W-1:0] cal_service  [NUM_PORTS][ALLOCS_PER_PORT];
  logic [SI_W-1:0]    si_max       [NUM_PORTS][ALLOCS_PER_PORT];
  logic [BYTES_W-1:0] ab_min       [NUM_PORTS][ALLOCS_PER_PORT];
  logic [PROFILE_W-1:0] profile    [NUM_PORTS][ALLOCS_PER_PORT];
  logic               reporting    [NUM_PORTS][ALLOCS_PER_PORT];

  logic ctx_write;
  logic ctx_merge;
  logic commit_accept;
  logic insert_served;
  /* verilator lint_off UNUSEDSIGNAL */
  context_t written;  // only the fields of the booking amount
  context_t merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctx_write = ctx_valid && ctx_ready && (ctx_op == CTX_WRITE || ctx_op == CTX_ACTIVATE);
  assign ctx_merge = ctx_valid && ctx_ready && ctx_op == CTX_MERGE;
  assign commit_accept = commit_valid && commit_ready;
  assign insert_served = insert_valid && insert_ready && insert_kind == INSERT_SERVED;
  assign written = ctx_wdata.context_word;
  assign merged = ctx_mask.context_word;

  // BOOKING AMOUNT
  // Computed here from the context and the port registers, the bytes an urgent event can cost
  // its list at most.
  function automatic int unsigned booking(input logic [PORT_W-1:0] port, input logic [LOCAL_W-1:0] index);
    int unsigned base;
    int unsigned mask;
    mask = (1 << port_cfg[port].granule_log) - 1;
    base = 32'(ab_min[port][index]);
    if (base < 32'(port_cfg[port].min_grant)) base = 32'(port_cfg[port].min_grant);
    base = (base + mask) & ~mask;
    return base + 32'(port_cfg[port].overhead[profile[port][index]])
        + (reporting[port][index] ? 32'(port_cfg[port].report_bytes) : 0);
  endfunction

  function automatic logic frame_reached(input logic [FRAME_W-1:0] frame, input logic [FRAME_W-1:0] since,
                                         input logic [SI_W-1:0] interval);
    return 32'(FRAME_W'(frame - since)) >= 32'(interval);
  endfunction

  // ADMISSION
  // At each job the urgent events of its list are those whose calendar deadline is at or before the
  // list frame. When their booking amounts or their number exceed the list, the guarantee does not
  // hold for them, and they are let off until their next record.
  logic [NUM_PORTS-1:0] admission_lost;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0] urgent;
  longint unsigned urgent_cost;
  int unsigned urgent_count;

  always_comb begin
    admission_lost = '0;
    urgent = '0;
    urgent_cost = 0;
    urgent_count = 0;
    if (job_start) begin
      for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
        if (active[job_port][index] && frame_at_or_before(
                cal_service[job_port][index] + FRAME_W'(si_max[job_port][index]), job_frame)) begin
          urgent[job_port][index] = 1'b1;
          urgent_cost += 64'(booking(job_port, LOCAL_W'(index)));
          urgent_count++;
        end
      end
      admission_lost[job_port] = urgent_cost > 64'(port_cfg[job_port].capacity) || urgent_count > MAX_RECORDS;
    end
  end

  // LIST ENDS
  // A list ends with its last record. An armed Alloc-ID that is not in it and whose SImax has run
  // out since its last record has missed its guarantee. A list counts only for the instance that
  // built it, because a list sealed before an activation still streams after it when the framer
  // stalls.
  grant_record_t [NUM_PORTS-1:0] record;
  logic [NUM_PORTS-1:0] beat;
  logic [NUM_PORTS-1:0] list_end;
  logic [NUM_PORTS-1:0] late_found;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] list_frame;

  function automatic logic built_by(input logic [PORT_W-1:0] port, input logic [LOCAL_W-1:0] index);
    return frame_at_or_before(activation[port][index], list_frame[port]);
  endfunction

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      record[port] = grant_record_t'(gnt_tdata[port]);
      beat[port] = gnt_tvalid[port] && gnt_tready[port];
      list_end[port] = beat[port] && gnt_tlast[port];
      list_frame[port] = gnt_tuser[port][FRAME_W-1:0];
      late_found[port] = 1'b0;
      if (list_end[port]) begin
        for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
          if (armed[port][index] && built_by(PORT_W'(port), LOCAL_W'(index)) && !seen[port][index]
              && !(record[port].kind == REC_DATA && record[port].alloc_id == alloc_id_of(PORT_W'(port), LOCAL_W'(index)))
              && frame_reached(list_frame[port], list_service[port][index], si_max[port][index])) begin
            late_found[port] = 1'b1;
          end
        end
      end
    end
  end

  // SERVICE MODEL
  // A port enable that changes lets the port's Alloc-IDs off, because no list is built while the
  // port is disabled. Testing the level instead would cost a pass over the port every cycle.
  logic [NUM_PORTS-1:0] port_enabled;

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) port_enabled[port] <= port_cfg[port].enable;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
          active[port][index] <= 1'b0;
          armed[port][index]  <= 1'b0;
          seen[port][index]   <= 1'b0;
        end
      end
    end else begin

      // Contexts
      if (ctx_write) begin
        ab_min[ctx_port][ctx_local]    <= written.ab_min;
        profile[ctx_port][ctx_local]   <= written.profile;
        reporting[ctx_port][ctx_local] <= written.reporting;
      end
      if (ctx_merge) begin
        ab_min[ctx_port][ctx_local] <= (ab_min[ctx_port][ctx_local] & ~merged.ab_min) | (written.ab_min & merged.ab_min);
        profile[ctx_port][ctx_local] <= (profile[ctx_port][ctx_local] & ~merged.profile)
            | (written.profile & merged.profile);
        if (merged.reporting) reporting[ctx_port][ctx_local] <= written.reporting;
      end

      // Commits
      if (commit_accept) begin
        case (commit_op)
          COMMIT_ACTIVATE: begin
            active[commit_port][commit_local]       <= 1'b1;
            armed[commit_port][commit_local]        <= 1'b1;
            list_service[commit_port][commit_local] <= commit_frame - FRAME_W'(commit_offset);
            cal_service[commit_port][commit_local]  <= commit_frame - FRAME_W'(commit_offset);
            activation[commit_port][commit_local]   <= commit_frame;
            si_max[commit_port][commit_local]       <= commit_si_max;
          end
          COMMIT_MODIFY: begin
            if (active[commit_port][commit_local]) begin
              si_max[commit_port][commit_local] <= commit_si_max;

              // A deadline moved before the commit's list is a miss that the calendar counts.
              if (!frame_at_or_before(commit_frame,
                      list_service[commit_port][commit_local] + FRAME_W'(commit_si_max))) begin
                armed[commit_port][commit_local] <= 1'b0;
              end
            end
          end
          default: begin
            active[commit_port][commit_local] <= 1'b0;
            armed[commit_port][commit_local]  <= 1'b0;
          end
        endcase
      end

      // Served inserts
      if (insert_served) cal_service[insert_port][insert_local] <= insert_frame;

      for (int unsigned port = 0; port < NUM_PORTS; port++) begin

        // Lists not built or not built in time
        if (port_cfg[port].enable != port_enabled[port] || seq_err[port][ERR_SKIP] || seq_err[port][ERR_TICK]) begin
          for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) armed[port][index] <= 1'b0;
        end

        if (admission_lost[port]) begin
          for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
            if (urgent[port][index]) armed[port][index] <= 1'b0;
          end
        end

        // Records
        if (beat[port] && record[port].kind == REC_DATA) begin
          seen[port][record[port].alloc_id[LOCAL_W-1:0]] <= 1'b1;
        end

        if (list_end[port]) begin
          for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
            if (active[port][index] && built_by(PORT_W'(port), LOCAL_W'(index)) && (seen[port][index] || (record[port].kind == REC_DATA
                && record[port].alloc_id == alloc_id_of(PORT_W'(port), LOCAL_W'(index))))) begin
              armed[port][index] <= 1'b1;
              list_service[port][index] <= list_frame[port];
            end
            seen[port][index] <= 1'b0;
          end
        end
      end
    end
  end

  // PROPERTIES
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    service_within_si_max :
    assert property (@(posedge clk) disable iff (!rst_n) list_end[port] |-> !late_found[port])
    else $error("port %0d list %0d: an armed Alloc-ID went SImax frames without a record", port, list_frame[port]);
  end

endmodule
