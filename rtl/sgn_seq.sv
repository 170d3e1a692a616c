// Frame timeline of every port and the queue of jobs that share the engines.
module sgn_seq
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_cfg_if.user cfg,

    input logic [NUM_PORTS-1:0]              tick_valid,
    input logic [NUM_PORTS-1:0][FRAME_W-1:0] tick_frame,
    input logic [NUM_PORTS-1:0]              inserts_held, // inserts of the port still in the join

    sgn_tick_if.sequencer   tick,
    sgn_ingest_if.sequencer ingest,
    sgn_walk_if.source      walk,
    sgn_job_if.sequencer    job,
    sgn_err_if.source       err
);

  localparam int unsigned GAP_W = $clog2(JOB_BUDGET + 1);
  localparam logic [GAP_W-1:0] GAP_LIMIT = GAP_W'(JOB_BUDGET);
  localparam int unsigned WORK_W = CATCHUP_W + 1;
  localparam logic [WORK_W-1:0] CATCHUP_LIMIT = WORK_W'(WHEEL_SLOTS);
  localparam logic [CYCLE_W-1:0] CYCLE_MAX = '1;

  // The walk of a list frame starts this many cycles ahead of the cutoff, so that its nodes stay in
  // the walked-node table for about one job rather than from the tick.
  localparam int unsigned WALK_LEAD = JOB_BUDGET / 2;

  typedef enum logic [2:0] {
    SERVE_IDLE,
    SERVE_PREPARE,
    SERVE_CATCHUP,
    SERVE_CATCHUP_WAIT,
    SERVE_COMMIT,
    SERVE_COMMIT_WAIT,
    SERVE_WALK,
    SERVE_WALK_WAIT
  } serve_state_e;

  // TICK INPUTS
  logic [NUM_PORTS-1:0] tick_valid_q;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] tick_frame_q;

  // TIMELINE
  logic [NUM_PORTS-1:0] ticked_q;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] list_frame_q;
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] tick_age_q;  // cycles since the last tick at the input
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] cutoff_q;  // CUTOFF taken at the tick
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] deadline_q;  // DEADLINE taken at the tick
  logic [NUM_PORTS-1:0] cutoff_armed_q;
  logic [NUM_PORTS-1:0] deadline_armed_q;
  logic [NUM_PORTS-1:0] deadline_event_q;  // armed and tick_age_q at or past deadline_q
  logic [NUM_PORTS-1:0] list_overdue_q;

  // TICK WORK NOT STARTED
  logic [NUM_PORTS-1:0] work_pending_q;
  logic [NUM_PORTS-1:0][WORK_W-1:0] work_count_q;  // slots ending at list_frame_q

  // WALK AFTER THE COMMIT
  logic [NUM_PORTS-1:0] walk_waiting_q;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] walk_frame_q;

  // JOB OF EACH PORT
  logic [NUM_PORTS-1:0] job_outstanding_q;  // queued or running
  logic [NUM_PORTS-1:0] job_walked_q;
  logic [NUM_PORTS-1:0] job_overdue_q;
  logic [NUM_PORTS-1:0][FRAME_W-1:0] job_frame_q;
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] job_age_q;  // cycles since the cutoff
  logic [NUM_PORTS-1:0][CYCLE_W-1:0] job_cycles_q;

  // CUTOFF SPACING
  logic [NUM_PORTS-1:0] cutoff_seen_q;
  logic [NUM_PORTS-1:0][GAP_W-1:0] cutoff_gap_q;

  // JOB QUEUE
  logic [NUM_PORTS-1:0] queued_q;  // outstanding and not started
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ahead_q;  // [p][o]: port p was queued before port o

  // RUNNING JOB
  logic start_q;
  logic active_q;
  logic [PORT_W-1:0] run_port_q;
  logic [FRAME_W-1:0] run_frame_q;

  // COMMIT AND WALK
  serve_state_e serve_state_q;
  logic [PORT_W-1:0] serve_port_q;
  logic [PORT_W-1:0] serve_pointer_q;
  logic [FRAME_W-1:0] serve_first_q;
  logic [FRAME_W-1:0] serve_last_q;
  logic [CATCHUP_W-1:0] serve_count_q;  // slots of the commit's service, set at its prepare
  logic [CATCHUP_W-1:0] serve_skipped_q;  // of those, walked ahead of the commit

  err_vec_t [NUM_PORTS-1:0] err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_valid_q <= '0;
      tick_frame_q <= '0;
    end else begin
      tick_valid_q <= tick_valid;
      tick_frame_q <= tick_frame;
    end
  end

  // PER-PORT EVENTS
  logic [NUM_PORTS-1:0]                tick_taken;
  logic [NUM_PORTS-1:0]                tick_jump;
  logic [NUM_PORTS-1:0][CATCHUP_W-1:0] tick_count;
  logic [NUM_PORTS-1:0]                cutoff_event;
  logic [NUM_PORTS-1:0]                deadline_event;
  logic [NUM_PORTS-1:0]                deadline_next;
  logic [NUM_PORTS-1:0][  CYCLE_W-1:0] age_next;
  logic [NUM_PORTS-1:0]                seal_now;
  logic [NUM_PORTS-1:0]                queue_now;
  logic [NUM_PORTS-1:0]                walked_now;
  logic [NUM_PORTS-1:0]                job_covered;
  logic [NUM_PORTS-1:0]                spacing_violation;
  logic [NUM_PORTS-1:0]                commit_eligible;
  logic [NUM_PORTS-1:0]                inserts_pending;
  logic [NUM_PORTS-1:0]                lead_reached;
  logic [NUM_PORTS-1:0]                walk_due;
  logic [NUM_PORTS-1:0]                walk_parked;  // left for its lead or other commits
  logic [NUM_PORTS-1:0]                walk_picked;
  logic [NUM_PORTS-1:0]                remaining_valid;
  logic [NUM_PORTS-1:0][   WORK_W-1:0] remaining_count;
  logic [NUM_PORTS-1:0][   WORK_W-1:0] job_share;  // of those, up to an unwalked job's list
  logic [NUM_PORTS-1:0][   WORK_W-1:0] merged_count;
  logic [NUM_PORTS-1:0]                outstanding_after;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [FRAME_W-1:0] span;

      tick_taken[p] = tick_valid_q[p] && cfg.init_done && cfg.port_cfg[p].enable;
      tick_jump[p] = ticked_q[p] && (tick_frame_q[p] != list_frame_q[p]);
      span = tick_frame_q[p] + FRAME_W'(1) - list_frame_q[p];
      if (!tick_jump[p]) tick_count[p] = CATCHUP_W'(1);
      else if (span > FRAME_W'(WHEEL_SLOTS)) tick_count[p] = CATCHUP_W'(WHEEL_SLOTS);
      else tick_count[p] = CATCHUP_W'(span);

      cutoff_event[p] = cutoff_armed_q[p] && (tick_age_q[p] >= cutoff_q[p]);
      seal_now[p] = job.sealed && active_q && (run_port_q == PORT_W'(p));
    end
  end

  // The deadline is compared a cycle ahead, on the values that its flops take next, because
  // job.late leaves the unit from it.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      deadline_event[p] = deadline_event_q[p];
      age_next[p] = tick_age_q[p];
      if ((cutoff_armed_q[p] || deadline_armed_q[p]) && (tick_age_q[p] != CYCLE_MAX))
        age_next[p] = tick_age_q[p] + CYCLE_W'(1);
      if (tick_taken[p]) deadline_next[p] = cfg.port_cfg[p].deadline <= CYCLE_W'(2);
      else
        deadline_next[p] = deadline_armed_q[p] && !deadline_event[p] &&
            (age_next[p] >= deadline_q[p]);
    end
  end

  // COMMIT AND WALK SERVICE
  logic         [NUM_PORTS-1:0] commit_ready;  // all but the pending insert
  logic         [NUM_PORTS-1:0] from_pointer;  // at or after serve_pointer_q
  logic         [NUM_PORTS-1:0] commit_pick;
  logic         [NUM_PORTS-1:0] walk_pick;
  logic         [NUM_PORTS-1:0] pick;
  logic                         pick_found;
  logic         [   PORT_W-1:0] pick_port;
  logic         [   PORT_W-1:0] pick_next;
  logic         [  FRAME_W-1:0] pick_walk_frame;
  logic                         pick_walk;
  logic                         commit_finished;
  logic                         walk_finished;
  logic                         catchup_finished;
  logic                         serve_finished;
  logic                         take_partial;
  logic                         walk_now;
  logic                         other_commit;
  logic         [CATCHUP_W-1:0] take_count;
  logic         [  FRAME_W-1:0] take_first;
  logic         [  FRAME_W-1:0] take_last;
  logic                         taken_q;  // the service took its share of the work last cycle
  serve_state_e                 serve_state_d;

  // First port of ready with no insert pending, in round-robin order
  function automatic logic [NUM_PORTS-1:0] first_free(
      input logic [NUM_PORTS-1:0] ready, input logic [NUM_PORTS-1:0] pending,
      input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] order);
    logic [NUM_PORTS-1:0] first;

    for (int p = 0; p < NUM_PORTS; p++) begin
      first[p] = ready[p] && !pending[p];
      for (int other = 0; other < NUM_PORTS; other++) begin
        if ((other != p) && ready[other] && order[other][p] && !pending[other]) first[p] = 1'b0;
      end
    end
    return first;
  endfunction

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] turn_before;  // [other][p]: other is served before p

  // A waiting walk goes at its lead, or at once when its port's job or a newer tick waits for it.
  // Commits go ahead of every walk of another port, including the walk that would follow a commit
  // at once, so a commit waits for at most one service in progress and one commit of each port.
  // An insert is pending from the join to its placement, with the calendar's count from its queue.
  assign inserts_pending = walk.inserts_pending | inserts_held;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [CYCLE_W:0] lead_age;

      lead_age = {1'b0, tick_age_q[p]} + (CYCLE_W + 1)'(WALK_LEAD);
      lead_reached[p] = !cutoff_armed_q[p] || (lead_age >= {1'b0, cutoff_q[p]}) ||
          work_pending_q[p] || job_outstanding_q[p];
      walk_due[p] = walk_waiting_q[p] && lead_reached[p];
      walk_parked[p] = commit_finished && (serve_count_q != '0) && !walk_now &&
          (serve_port_q == PORT_W'(p));
      commit_ready[p] = work_pending_q[p] && !walk_waiting_q[p] &&
          (!job_outstanding_q[p] || !job_walked_q[p]);
    end
    commit_eligible = commit_ready & ~inserts_pending;
    pick_walk = commit_eligible == '0;

    // The pending bits come late from the calendar and the insert join. Each port's pick is
    // therefore an AND over the ports whose turn comes first, and the port, pointer and walk frame
    // are ORed from the one-hot picks.
    for (int p = 0; p < NUM_PORTS; p++) from_pointer[p] = PORT_W'(p) >= serve_pointer_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int other = 0; other < NUM_PORTS; other++) begin
        turn_before[other][p] = (from_pointer[other] && !from_pointer[p]) ||
            ((from_pointer[other] == from_pointer[p]) && (other < p));
      end
    end
    commit_pick     = first_free(commit_ready, inserts_pending, turn_before);
    walk_pick       = first_free(walk_due, inserts_pending, turn_before);
    pick            = pick_walk ? walk_pick : commit_pick;
    pick_found      = pick != '0;

    pick_port       = '0;
    pick_next       = '0;
    pick_walk_frame = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pick[p]) begin
        pick_port = pick_port | PORT_W'(p);
        pick_next = pick_next | ((p == NUM_PORTS - 1) ? '0 : PORT_W'(p + 1));
      end
      if (walk_pick[p]) pick_walk_frame = pick_walk_frame | walk_frame_q[p];
      walk_picked[p] = (serve_state_q == SERVE_IDLE) && pick_walk && walk_pick[p];
    end
  end

  // Work queued behind a job that still waits for its own walk is split at the job's list frame.
  // The job then starts on a wheel that holds nothing of later frames.
  always_comb begin
    take_partial = job_share[serve_port_q] != '0;
    take_count = take_partial ? CATCHUP_W'(job_share[serve_port_q]) :
        CATCHUP_W'(work_count_q[serve_port_q]);
    take_last = take_partial ? job_frame_q[serve_port_q] : list_frame_q[serve_port_q];
    take_first = take_last - FRAME_W'(take_count) + FRAME_W'(1);
  end

  // INGEST HOLD
  // A hold starts in the cycle after the cutoff or after the commit is picked, and keeps back the
  // records taken from that decision on. The commit or job starts once busy shows that every record
  // taken before it has been applied, including those that were still in the FIFO.
  // Busy shows a cut from the cycle after it, so neither start reads busy in the cut cycle. The
  // commit request goes out in the cycle after busy is seen low, which keeps busy off
  // commit_valid. Nothing of a held port raises busy again.
  logic commit_hold;
  logic commit_go;
  logic commit_clear_q;  // busy was low in the last cycle, in SERVE_COMMIT
  logic commit_cut_q;
  logic [NUM_PORTS-1:0] job_cut_q;

  assign commit_hold = (serve_state_q == SERVE_COMMIT) || (serve_state_q == SERVE_COMMIT_WAIT);
  assign commit_go   = (serve_state_q == SERVE_COMMIT) && commit_clear_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      ingest.job_hold[p] = job_outstanding_q[p];
      ingest.job_cut[p] = job_cut_q[p];
      ingest.commit_hold[p] = commit_hold && (serve_port_q == PORT_W'(p));
      ingest.commit_cut[p] = commit_cut_q && (serve_port_q == PORT_W'(p));
    end
  end

  assign commit_finished = (commit_go && tick.commit_ready && tick.commit_done) ||
      ((serve_state_q == SERVE_COMMIT_WAIT) && tick.commit_done);
  assign walk_finished = ((serve_state_q == SERVE_WALK) && walk.ready && walk.done) ||
      ((serve_state_q == SERVE_WALK_WAIT) && walk.done);
  assign catchup_finished = ((serve_state_q == SERVE_CATCHUP) && walk.ready && walk.done) ||
      ((serve_state_q == SERVE_CATCHUP_WAIT) && walk.done);
  assign serve_finished = walk_finished || (commit_finished && (serve_count_q == '0));
  assign other_commit = (commit_eligible & ~(NUM_PORTS'(1) << serve_port_q)) != '0;
  assign walk_now = lead_reached[serve_port_q] && !other_commit;

  always_comb begin
    serve_state_d = serve_state_q;
    unique case (serve_state_q)
      SERVE_IDLE: if (pick_found) serve_state_d = pick_walk ? SERVE_WALK : SERVE_PREPARE;
      // Skipped frames are walked ahead of the commit, so nothing it places fires early
      SERVE_PREPARE: serve_state_d = (take_count > CATCHUP_W'(1)) ? SERVE_CATCHUP : SERVE_COMMIT;
      SERVE_CATCHUP, SERVE_CATCHUP_WAIT: begin
        if (catchup_finished) serve_state_d = SERVE_COMMIT;
        else if (walk.ready) serve_state_d = SERVE_CATCHUP_WAIT;
      end
      SERVE_COMMIT, SERVE_COMMIT_WAIT: begin
        if (commit_finished)
          serve_state_d = ((serve_count_q == '0) || !walk_now) ? SERVE_IDLE : SERVE_WALK;
        else if (commit_go && tick.commit_ready) serve_state_d = SERVE_COMMIT_WAIT;
      end
      SERVE_WALK, SERVE_WALK_WAIT: begin
        if (walk_finished) serve_state_d = SERVE_IDLE;
        else if (walk.ready) serve_state_d = SERVE_WALK_WAIT;
      end
      /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
      default: serve_state_d = SERVE_IDLE;
      /* verilator coverage_on */
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serve_state_q   <= SERVE_IDLE;
      serve_port_q    <= '0;
      serve_pointer_q <= '0;
      serve_first_q   <= '0;
      serve_last_q    <= '0;
      serve_count_q   <= '0;
      serve_skipped_q <= '0;
      taken_q         <= 1'b0;
      commit_clear_q  <= 1'b0;
      commit_cut_q    <= 1'b0;
    end else begin
      taken_q <= serve_state_q == SERVE_PREPARE;
      commit_clear_q <= (serve_state_q == SERVE_COMMIT) && !commit_cut_q &&
          !ingest.commit_busy[serve_port_q];
      commit_cut_q <= (serve_state_d == SERVE_COMMIT) && !commit_hold;
      serve_state_q <= serve_state_d;
      // Nothing reads the port or the last frame while idle, so both are loaded in every idle cycle
      // and the late pick stays off their enables.
      if (serve_state_q == SERVE_IDLE) begin
        serve_port_q <= pick_port;
        if (pick_found) serve_pointer_q <= pick_next;
        if (walk_due != '0) serve_last_q <= pick_walk_frame;
      end
      if (serve_state_q == SERVE_PREPARE) begin
        serve_first_q <= take_first;
        serve_last_q <= take_last;
        serve_count_q <= take_count;
        serve_skipped_q <= take_count - CATCHUP_W'(1);
      end
    end
  end

  // JOB QUEUE
  // Cutoffs of one cycle enter in ascending port order behind the jobs already queued. The order is
  // kept as a matrix of which port came first, so that a cutoff enters without counting places.
  // The seal that frees a port for its cutoff arrives late in the cycle and then meets two gates.
  logic                                launch;
  logic [NUM_PORTS-1:0]                at_head;
  logic [NUM_PORTS-1:0]                launch_now;
  logic [   PORT_W-1:0]                head_port;
  logic [NUM_PORTS-1:0]                queued_d;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ahead_d;

  always_comb begin
    head_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      at_head[p] = queued_q[p];
      for (int other = 0; other < NUM_PORTS; other++) begin
        if ((other != p) && queued_q[other] && ahead_q[other][p]) at_head[p] = 1'b0;
      end
      if (at_head[p]) head_port = PORT_W'(p);
      launch_now[p] = at_head[p] && !active_q && job_walked_q[p] && !job_cut_q[p] &&
          !ingest.job_busy[p];
    end
    launch = launch_now != '0;

    for (int p = 0; p < NUM_PORTS; p++) begin
      queued_d[p] = queue_now[p] || (queued_q[p] && !launch_now[p]);
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (other == p) ahead_d[p][other] = 1'b0;
        else if (queue_now[other]) ahead_d[p][other] = !queue_now[p] || (p < other);
        else if (queue_now[p]) ahead_d[p][other] = 1'b0;
        else ahead_d[p][other] = ahead_q[p][other];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      ahead_q  <= '0;
    end else begin
      queued_q <= queued_d;
      ahead_q  <= ahead_d;
    end
  end

  // RUNNING JOB
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q     <= 1'b0;
      active_q    <= 1'b0;
      run_port_q  <= '0;
      run_frame_q <= '0;
    end else begin
      start_q <= launch;
      if (launch) begin
        active_q    <= 1'b1;
        run_port_q  <= head_port;
        run_frame_q <= job_frame_q[head_port];
      end else if (job.sealed) begin
        active_q <= 1'b0;
      end
    end
  end

  // CUTOFFS
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic outstanding;
      logic finished_here;

      outstanding = job_outstanding_q[p] && !seal_now[p];
      queue_now[p] = cutoff_event[p] && !outstanding && job.buffer_free[p];

      // With no work left the walk has passed the job, even after a tick number restart.
      finished_here = serve_finished && (serve_port_q == PORT_W'(p));
      walked_now[p] = (!work_pending_q[p] && !walk_waiting_q[p] &&
                       !((serve_state_q != SERVE_IDLE) && (serve_port_q == PORT_W'(p)))) ||
          (finished_here &&
           (!work_pending_q[p] || frame_at_or_before(list_frame_q[p], serve_last_q)));
      job_covered[p] = finished_here &&
          (!work_pending_q[p] || frame_at_or_before(job_frame_q[p], serve_last_q));

      spacing_violation[p] = 1'b0;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if ((other != p) && cfg.port_cfg[other].enable) begin
          if (cutoff_seen_q[other] && (cutoff_gap_q[other] < GAP_LIMIT))
            spacing_violation[p] = 1'b1;
          if (cutoff_event[other] && (other < p)) spacing_violation[p] = 1'b1;
        end
      end
    end
  end

  // WORK LEFT AFTER THE SERVICE TOOK ITS SHARE
  // The share is taken the cycle after it was sized. While a job waits for its walk, the work is
  // the job's share, which ends at the job's list frame, followed by the frames of later ticks.
  // Those are capped at WHEEL_SLOTS on their own and may leave a gap after the share, so the work
  // can exceed WHEEL_SLOTS but neither part can.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic               taken_here;
      logic [FRAME_W-1:0] later_span;
      logic [ WORK_W-1:0] later_count;

      taken_here = taken_q && (serve_port_q == PORT_W'(p));
      if (!taken_here) remaining_count[p] = work_count_q[p];
      else if (work_count_q[p] > WORK_W'(serve_count_q))
        remaining_count[p] = work_count_q[p] - WORK_W'(serve_count_q);
      else remaining_count[p] = '0;
      remaining_valid[p] = work_pending_q[p] && !(taken_here && (remaining_count[p] == '0));

      later_span = list_frame_q[p] - job_frame_q[p];
      later_count = (later_span > FRAME_W'(WHEEL_SLOTS)) ? CATCHUP_LIMIT : WORK_W'(later_span);
      if (job_outstanding_q[p] && !job_walked_q[p] && (remaining_count[p] > later_count))
        job_share[p] = remaining_count[p] - later_count;
      else job_share[p] = '0;
    end
  end

  // A merged tick caps only the frames behind those served first, which are the share being sized,
  // the share of a job waiting for its walk, or all the work when that job is queued in this cycle.
  // Removing the served count from the front then stays right.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [WORK_W-1:0] served_first;
      logic [WORK_W-1:0] sum;

      if ((serve_state_q == SERVE_PREPARE) && (serve_port_q == PORT_W'(p)))
        served_first = WORK_W'(take_count);
      else if (queue_now[p] && !walked_now[p]) served_first = remaining_count[p];
      else served_first = job_share[p];
      sum = remaining_count[p] + WORK_W'(tick_count[p]);
      merged_count[p] = (sum > served_first + CATCHUP_LIMIT) ? served_first + CATCHUP_LIMIT : sum;
      outstanding_after[p] = (job_outstanding_q[p] && !seal_now[p]) || queue_now[p];
    end
  end

  // PER-PORT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ticked_q          <= '0;
      list_frame_q      <= '0;
      tick_age_q        <= '0;
      cutoff_q          <= '0;
      deadline_q        <= '0;
      cutoff_armed_q    <= '0;
      deadline_armed_q  <= '0;
      deadline_event_q  <= '0;
      list_overdue_q    <= '0;
      work_pending_q    <= '0;
      work_count_q      <= '0;
      walk_waiting_q    <= '0;
      walk_frame_q      <= '0;
      job_outstanding_q <= '0;
      job_walked_q      <= '0;
      job_overdue_q     <= '0;
      job_frame_q       <= '0;
      job_age_q         <= '0;
      job_cycles_q      <= '0;
      cutoff_seen_q     <= '0;
      cutoff_gap_q      <= '0;
      err_q             <= '0;
      job_cut_q         <= '0;
    end else begin
      job_cut_q <= queue_now;
      deadline_event_q <= deadline_next;
      for (int p = 0; p < NUM_PORTS; p++) begin
        // Tick
        if (tick_taken[p]) begin
          ticked_q[p]         <= 1'b1;
          list_frame_q[p]     <= tick_frame_q[p] + FRAME_W'(1);
          tick_age_q[p]       <= CYCLE_W'(2);
          cutoff_q[p]         <= cfg.port_cfg[p].cutoff;
          deadline_q[p]       <= cfg.port_cfg[p].deadline;
          cutoff_armed_q[p]   <= 1'b1;
          deadline_armed_q[p] <= 1'b1;
          list_overdue_q[p]   <= 1'b0;
          work_pending_q[p]   <= 1'b1;
          work_count_q[p]     <= remaining_valid[p] ? merged_count[p] : WORK_W'(tick_count[p]);
        end else begin
          if (cutoff_event[p]) cutoff_armed_q[p] <= 1'b0;
          if (deadline_event[p]) begin
            deadline_armed_q[p] <= 1'b0;
            list_overdue_q[p]   <= 1'b1;
          end
          tick_age_q[p] <= age_next[p];
          work_pending_q[p] <= remaining_valid[p];
          work_count_q[p] <= remaining_count[p];
        end

        // Walk left for the lead
        if (walk_parked[p]) begin
          walk_waiting_q[p] <= 1'b1;
          walk_frame_q[p]   <= serve_last_q;
        end else if (walk_picked[p]) begin
          walk_waiting_q[p] <= 1'b0;
        end

        // Job
        if (seal_now[p]) job_cycles_q[p] <= job_age_q[p];
        if (queue_now[p]) begin
          job_outstanding_q[p] <= 1'b1;
          job_frame_q[p]       <= list_frame_q[p];
          job_walked_q[p]      <= walked_now[p];
          job_overdue_q[p]     <= list_overdue_q[p] || deadline_event[p] || tick_taken[p];
          job_age_q[p]         <= CYCLE_W'(1);
        end else if (seal_now[p]) begin
          job_outstanding_q[p] <= 1'b0;
        end else if (job_outstanding_q[p]) begin
          // A job still outstanding at its port's next tick is late, because its frame has begun.
          if (deadline_event[p] || tick_taken[p]) job_overdue_q[p] <= 1'b1;
          if (job_covered[p]) job_walked_q[p] <= 1'b1;
          if (job_age_q[p] != CYCLE_MAX) job_age_q[p] <= job_age_q[p] + CYCLE_W'(1);
        end

        // Spacing
        if (cutoff_event[p]) begin
          cutoff_seen_q[p] <= 1'b1;
          cutoff_gap_q[p]  <= GAP_W'(1);
        end else if (cutoff_gap_q[p] < GAP_LIMIT) begin
          cutoff_gap_q[p] <= cutoff_gap_q[p] + GAP_W'(1);
        end

        // Errors
        err_q[p] <= '0;
        err_q[p][ERR_TICK] <= tick_taken[p] && tick_jump[p];
        err_q[p][ERR_OVERRUN] <= tick_taken[p] && (outstanding_after[p] || remaining_valid[p] ||
            ((serve_state_q != SERVE_IDLE) && (serve_port_q == PORT_W'(p))));
        err_q[p][ERR_LATE] <= seal_now[p] && job.late;
        err_q[p][ERR_SPACING] <= cutoff_event[p] && spacing_violation[p];
        err_q[p][ERR_SKIP] <= (cutoff_event[p] && !queue_now[p]) ||
            (tick_taken[p] && cutoff_armed_q[p] && !cutoff_event[p]);
      end
    end
  end

  // OUTPUTS
  assign tick.commit_valid = commit_go;
  assign tick.commit_port = serve_port_q;
  assign tick.commit_list_frame = serve_last_q;
  assign tick.ticked = ticked_q;
  assign tick.list_frame = list_frame_q;
  assign tick.job_cycles = job_cycles_q;

  assign walk.valid = (serve_state_q == SERVE_CATCHUP) || (serve_state_q == SERVE_WALK);
  assign walk.port = serve_port_q;
  assign walk.first_frame = (serve_state_q == SERVE_CATCHUP) ? serve_first_q : serve_last_q;
  assign walk.count = (serve_state_q == SERVE_CATCHUP) ? serve_skipped_q : CATCHUP_W'(1);

  assign job.start = start_q;
  assign job.active = active_q;
  assign job.port = run_port_q;
  assign job.list_frame = run_frame_q;
  assign job.late = active_q && (job_overdue_q[run_port_q] || deadline_event[run_port_q]);

  assign err.pulse = err_q;

endmodule
