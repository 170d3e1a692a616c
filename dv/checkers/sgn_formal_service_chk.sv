// End-to-end check that every Alloc-ID under the guarantee appears in a list of its port within every SImax frames.
module sgn_formal_service_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input port_cfg_t port_cfg[NUM_PORTS],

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

    // JOBS
    input logic               job_start,
    input logic [ PORT_W-1:0] job_port,
    input logic [FRAME_W-1:0] job_frame,

    // ERRORS OF THE SEQUENCER AND THE CALENDAR
    input err_vec_t [NUM_PORTS-1:0] seq_err,
    input err_vec_t [NUM_PORTS-1:0] cal_err,

    // GRANT STREAMS
    input logic [NUM_PORTS-1:0]                    gnt_tvalid,
    input logic [NUM_PORTS-1:0]                    gnt_tready,
    input logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata,
    input logic [NUM_PORTS-1:0]                    gnt_tlast,
    input logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser
);

  // STATE PER ALLOC-ID
  logic               active       [NUM_PORTS][ALLOCS_PER_PORT];
  logic               armed        [NUM_PORTS][ALLOCS_PER_PORT];  // held to SImax since its last record
  logic               seen         [NUM_PORTS][ALLOCS_PER_PORT];  // record in the list being streamed
  logic               carried      [NUM_PORTS][ALLOCS_PER_PORT];  // SImax event refused and not served since
  logic [FRAME_W-1:0] list_service [NUM_PORTS][ALLOCS_PER_PORT];
  logic [FRAME_W-1:0] activation   [NUM_PORTS][ALLOCS_PER_PORT];  // list frame of the instance in force
  logic [SI_W-1:0]    si_max       [NUM_PORTS][ALLOCS_PER_PORT];

  logic commit_accept;
  logic insert_accept;

  assign commit_accept = commit_valid && commit_ready;
  assign insert_accept = insert_valid && insert_ready;

  // CONDITIONS OF THE GUARANTEE
  // A port is outside the guarantee from the cycle one of the specification's conditions fails. It
  // returns at the start of a job once they all hold, every slot that a booking made before can
  // occupy has been walked and no SImax event of the port is carried. Each Alloc-ID is then held to
  // SImax again from its first record in a list built after the return, or from its activation.
  logic [NUM_PORTS-1:0] outside;
  logic [NUM_PORTS-1:0] rebase;  // the frames booked under a failed condition are not yet bounded
  logic [NUM_PORTS-1:0][FRAME_W-1:0] booked_until;
  logic [NUM_PORTS-1:0] return_pending;  // lists built before the return can still stream
  logic [NUM_PORTS-1:0][FRAME_W-1:0] returned;  // list frame of the job at the return
  logic [NUM_PORTS-1:0][LOCAL_W:0] active_count;
  port_cfg_t booked_cfg[NUM_PORTS];  // register values of the cycle before

  logic [NUM_PORTS-1:0] fits;
  logic [NUM_PORTS-1:0] records_fit;
  logic [NUM_PORTS-1:0] holds;
  logic [NUM_PORTS-1:0] changed;
  logic [NUM_PORTS-1:0] failed;
  logic [NUM_PORTS-1:0] lost;

  function automatic logic window_enabled(input logic [BYTES_W-1:0] size, input logic [FRAME_W-1:0] window_period);
    return size != '0 && window_period != '0;
  endfunction

  // A register written with its own value changes no booking.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic booking_changed(input port_cfg_t current, input port_cfg_t previous);
    return current.capacity != previous.capacity || current.gtd_budget != previous.gtd_budget
        || current.sn_window_size != previous.sn_window_size
        || current.ranging_window_size != previous.ranging_window_size || current.granule_log != previous.granule_log
        || current.min_grant != previous.min_grant || current.report_bytes != previous.report_bytes
        || current.overhead != previous.overhead;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      fits[port] = 32'(port_cfg[port].gtd_budget) + 32'(port_cfg[port].sn_window_size)
          + 32'(port_cfg[port].ranging_window_size) <= 32'(port_cfg[port].capacity);
      records_fit[port] = 32'(active_count[port])
          + 32'(window_enabled(port_cfg[port].sn_window_size, port_cfg[port].sn_window_period))
          + 32'(window_enabled(port_cfg[port].ranging_window_size, port_cfg[port].ranging_window_period))
          <= MAX_RECORDS;
      holds[port] = fits[port] && records_fit[port];
      changed[port] = booking_changed(port_cfg[port], booked_cfg[port]);

      // A port enable that changes counts as a failure, because no list is built while the port is
      // disabled.
      failed[port] = changed[port] || port_cfg[port].enable != booked_cfg[port].enable || seq_err[port][ERR_SKIP]
          || seq_err[port][ERR_TICK] || cal_err[port][ERR_BUDGET];

      // A port without active Alloc-IDs has no booking, due or carried event to lose.
      lost[port] = !holds[port] || (failed[port] && active_count[port] != '0);
    end
  end

  function automatic logic [SI_W-1:0] longest_si_max(input logic [PORT_W-1:0] port);
    logic [SI_W-1:0] longest;
    longest = '0;
    for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
      if (active[port][index] && si_max[port][index] > longest) longest = si_max[port][index];
    end
    return longest;
  endfunction

  function automatic logic any_carried(input logic [PORT_W-1:0] port);
    for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
      if (active[port][index] && carried[port][index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // LIST ENDS
  // A list ends with its last record. An armed Alloc-ID that is not in it and whose SImax has run
  // out since its last record has missed its guarantee. A list counts only for the instance that
  // built it, because a list sealed before an activation still streams after it when the framer
  // stalls, and only when it was built after the port's last return.
  grant_record_t [NUM_PORTS-1:0] record;
  logic [NUM_PORTS-1:0] beat;
  logic [NUM_PORTS-1:0] list_end;
  logic [NUM_PORTS-1:0] list_counts;
  logic [NUM_PORTS-1:0] late_found;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] list_frame;

  function automatic logic built_by(input logic [PORT_W-1:0] port, input logic [LOCAL_W-1:0] index);
    return frame_at_or_before(activation[port][index], list_frame[port]);
  endfunction

  function automatic logic listed(input logic [PORT_W-1:0] port, input logic [LOCAL_W-1:0] index);
    return seen[port][index]
        || (record[port].kind == REC_DATA && record[port].alloc_id == alloc_id_of(port, index));
  endfunction

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      record[port] = grant_record_t'(gnt_tdata[port]);
      beat[port] = gnt_tvalid[port] && gnt_tready[port];
      list_end[port] = beat[port] && gnt_tlast[port];
      list_frame[port] = gnt_tuser[port][FRAME_W-1:0];
      list_counts[port] = !outside[port]
          && (!return_pending[port] || frame_at_or_before(returned[port], list_frame[port]));
      late_found[port] = 1'b0;
      if (list_end[port] && list_counts[port]) begin
        for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
          if (armed[port][index] && built_by(PORT_W'(port), LOCAL_W'(index)) && !listed(PORT_W'(port), LOCAL_W'(index))
              && 32'(FRAME_W'(list_frame[port] - list_service[port][index])) >= 32'(si_max[port][index])) begin
            late_found[port] = 1'b1;
          end
        end
      end
    end
  end

  // SERVICE MODEL
  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) booked_cfg[port] <= port_cfg[port];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outside        <= '0;
      rebase         <= '0;
      return_pending <= '0;
      active_count   <= '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
          active[port][index]  <= 1'b0;
          armed[port][index]   <= 1'b0;
          seen[port][index]    <= 1'b0;
          carried[port][index] <= 1'b0;
        end
      end
    end else begin

      // Commits
      if (commit_accept) begin
        case (commit_op)
          COMMIT_ACTIVATE: begin
            if (!active[commit_port][commit_local]) active_count[commit_port] <= active_count[commit_port] + 1'b1;
            active[commit_port][commit_local]       <= 1'b1;
            armed[commit_port][commit_local]        <= !outside[commit_port] && !lost[commit_port];
            carried[commit_port][commit_local]      <= 1'b0;
            list_service[commit_port][commit_local] <= commit_frame - FRAME_W'(commit_offset);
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
            if (active[commit_port][commit_local]) active_count[commit_port] <= active_count[commit_port] - 1'b1;
            active[commit_port][commit_local]  <= 1'b0;
            armed[commit_port][commit_local]   <= 1'b0;
            carried[commit_port][commit_local] <= 1'b0;
          end
        endcase
      end

      // Refused and served events
      if (insert_accept && insert_kind == INSERT_CARRY) carried[insert_port][insert_local] <= 1'b1;
      if (insert_accept && insert_kind == INSERT_SERVED) carried[insert_port][insert_local] <= 1'b0;

      // Return at a job start
      if (job_start && outside[job_port]) begin
        if (rebase[job_port]) begin
          booked_until[job_port] <= job_frame + FRAME_W'(longest_si_max(job_port));
          rebase[job_port] <= 1'b0;
        end else if (!frame_at_or_before(job_frame, booked_until[job_port]) && !any_carried(job_port)) begin
          outside[job_port] <= 1'b0;
          return_pending[job_port] <= 1'b1;
          returned[job_port] <= job_frame;
          for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) armed[job_port][index] <= 1'b0;
        end
      end

      for (int unsigned port = 0; port < NUM_PORTS; port++) begin

        // Failed conditions
        if (lost[port]) begin
          outside[port] <= 1'b1;
          rebase[port]  <= 1'b1;
        end else if (active_count[port] == '0) begin
          outside[port] <= 1'b0;
          rebase[port]  <= 1'b0;
        end

        // Records
        if (beat[port] && record[port].kind == REC_DATA) begin
          seen[port][record[port].alloc_id[LOCAL_W-1:0]] <= 1'b1;
        end

        if (list_end[port]) begin
          if (list_counts[port] && return_pending[port]) return_pending[port] <= 1'b0;
          for (int unsigned index = 0; index < ALLOCS_PER_PORT; index++) begin
            if (list_counts[port] && !lost[port] && active[port][index] && built_by(PORT_W'(port), LOCAL_W'(index))
                && listed(PORT_W'(port), LOCAL_W'(index))) begin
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
    else $error("port %0d list %0d: an Alloc-ID under the guarantee went SImax frames without a record", port,
                list_frame[port]);
  end

endmodule
