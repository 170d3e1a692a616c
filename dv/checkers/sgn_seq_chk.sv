// Assertions on the job, commit and walk handshakes of the sequencer and on its job queue.
module sgn_seq_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB
    input logic                 job_start,
    input logic                 job_active,
    input logic                 job_sealed,
    input logic [   PORT_W-1:0] job_port,
    input logic [  FRAME_W-1:0] job_list_frame,
    input logic [NUM_PORTS-1:0] job_outstanding,
    input logic [NUM_PORTS-1:0] job_walked,
    input logic [NUM_PORTS-1:0][FRAME_W-1:0] job_frame,
    input logic [NUM_PORTS-1:0][FRAME_W-1:0] list_frame,

    // COMMIT AND WALK
    input logic                 commit_valid,
    input logic                 commit_ready,
    input logic [   PORT_W-1:0] commit_port,
    input logic [  FRAME_W-1:0] commit_list_frame,
    input logic                 commit_done,
    input logic [NUM_PORTS-1:0] commit_eligible,
    input logic                 walk_valid,
    input logic                 walk_ready,
    input logic [   PORT_W-1:0] walk_port,
    input logic [  FRAME_W-1:0] walk_first_frame,
    input logic [CATCHUP_W-1:0] walk_count,
    input logic                 walk_done,
    input logic                 serve_busy,
    input logic [   PORT_W-1:0] serve_port,
    input logic [NUM_PORTS-1:0] work_pending,
    input logic [NUM_PORTS-1:0] walk_waiting,

    // DEADLINE
    input logic [NUM_PORTS-1:0]              deadline_armed,
    input logic [NUM_PORTS-1:0][CYCLE_W-1:0] tick_age,
    input logic [NUM_PORTS-1:0][CYCLE_W-1:0] deadline,
    input logic [NUM_PORTS-1:0]              deadline_event,

    // JOB QUEUE
    input logic [NUM_PORTS-1:0] queued,
    input logic [NUM_PORTS-1:0] queue_push,
    input logic                 queue_pop,

    // INGEST HOLD
    input logic [   PORT_W-1:0] launch_port,
    input logic                 commit_hold,
    input logic [NUM_PORTS-1:0] ingest_job_hold,
    input logic [NUM_PORTS-1:0] ingest_job_cut,
    input logic [NUM_PORTS-1:0] ingest_commit_hold,
    input logic [NUM_PORTS-1:0] ingest_commit_cut,
    input logic [NUM_PORTS-1:0] ingest_job_busy,
    input logic [NUM_PORTS-1:0] ingest_commit_busy
);

  // ONE JOB AT A TIME
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !$past(job_active));

  start_raises_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_active);

  active_only_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_active) |-> job_start);

  active_until_sealed :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !job_sealed |=> job_active);

  inactive_after_seal :
  assert property (@(posedge clk) disable iff (!rst_n) job_sealed |=> !job_active);

  sealed_while_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_sealed |-> job_active);

  job_fields_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_active && !job_start |-> $stable(
      job_port
  ) && $stable(
      job_list_frame
  ));

  running_job_is_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) job_active |-> job_outstanding[job_port]);

  // COMMIT AND WALK HANDSHAKES
  commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && !commit_ready |=>
      commit_valid && $stable(
      commit_port
  ) && $stable(
      commit_list_frame
  ));

  walk_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid && !walk_ready |=>
      walk_valid && $stable(
      walk_port
  ) && $stable(
      walk_first_frame
  ) && $stable(
      walk_count
  ));

  walk_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid |-> (walk_count != '0) && (walk_count <= CATCHUP_W'(WHEEL_SLOTS)));

  // A catch-up walk ends just ahead of the commit frame, the walk after the commit at it
  walk_ends_at_commit_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_valid |-> (walk_first_frame + FRAME_W'(walk_count) - FRAME_W'(1) == commit_list_frame) ||
      (walk_first_frame + FRAME_W'(walk_count) == commit_list_frame));

  one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_valid && walk_valid));

  // COMMIT AND WALK TIMES
  // A commit takes at most 64 cycles per entry. A walk of one slot takes two cycles per event of
  // its longer list, with each relinked SImin event counted twice.
  localparam int unsigned COMMIT_LIMIT = 64 * SHADOW_DEPTH + 16;
  localparam int unsigned WALK_LIMIT = 4 * ALLOCS_PER_PORT + 16;
  localparam int unsigned AGE_W = $clog2(WALK_LIMIT + COMMIT_LIMIT + 2);

  logic [AGE_W-1:0] commit_age;
  logic [AGE_W-1:0] walk_age;
  logic walk_of_list;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_age <= '0;
      walk_age   <= '0;
    end else begin
      if (commit_done) commit_age <= '0;
      else if (commit_valid && commit_ready) commit_age <= AGE_W'(1);
      else if ((commit_age != '0) && (commit_age != '1)) commit_age <= commit_age + 1'b1;
      if (walk_done) walk_age <= '0;
      else if (walk_valid && walk_ready && walk_of_list) walk_age <= AGE_W'(1);
      else if ((walk_age != '0) && (walk_age != '1)) walk_age <= walk_age + 1'b1;
    end
  end

  assign walk_of_list = walk_first_frame + FRAME_W'(walk_count) - FRAME_W'(1) == commit_list_frame;

  commit_time :
  assert property (@(posedge clk) disable iff (!rst_n) commit_age <= AGE_W'(COMMIT_LIMIT));

  walk_time :
  assert property (@(posedge clk) disable iff (!rst_n) walk_age <= AGE_W'(WALK_LIMIT));

  // The walk of a list frame never starts while another port has a commit ready
  walk_after_commits :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      walk_valid
  ) && walk_of_list |-> $past(
      (commit_eligible & ~(NUM_PORTS'(1) << walk_port)) == '0
  ));

  // A queued job that waits for its walk always has that walk pending or in progress.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    unwalked_job_has_work :
    assert property (@(posedge clk) disable iff (!rst_n)
      job_outstanding[port] && !job_walked[port] |->
        work_pending[port] || walk_waiting[port] || (serve_busy && (serve_port == PORT_W'(port))));

    // The walk left after a commit goes before the port's next commit and job
    commit_after_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && (commit_port == PORT_W'(port)) |-> !walk_waiting[port]);

    launch_after_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && (launch_port == PORT_W'(port)) |-> !walk_waiting[port]);

    walk_not_waiting_while_served :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && (walk_port == PORT_W'(port)) |-> !walk_waiting[port]);

    push_only_when_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      queue_push[port] |-> !job_outstanding[port] || job_sealed);
  end

  // LATER TICKS WAIT FOR THE SEAL
  // While a port's job is queued or running, its commits and walks end at or before the job's list
  // frame. A frame counts as later when it lies after the job's and no further than the port's last
  // list, which keeps the older work of a tick number restart out of the rule.
  function automatic logic after_job(input logic [FRAME_W-1:0] frame, input logic [FRAME_W-1:0] job,
                                     input logic [FRAME_W-1:0] last);
    return (frame != job) && (frame - job <= last - job);
  endfunction

  logic [FRAME_W-1:0] walk_last_frame;

  assign walk_last_frame = walk_first_frame + FRAME_W'(walk_count) - FRAME_W'(1);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_later
    no_later_commit_before_seal :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && (commit_port == PORT_W'(port)) && job_outstanding[port] |->
        !after_job(commit_list_frame, job_frame[port], list_frame[port]));

    no_later_walk_before_seal :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid && (walk_port == PORT_W'(port)) && job_outstanding[port] |->
        !after_job(walk_last_frame, job_frame[port], list_frame[port]));
  end

  // DEADLINE
  // The deadline flop, set a cycle ahead, agrees with the compare of the present values.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_deadline
    deadline_event_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      deadline_event[port] == (deadline_armed[port] && (tick_age[port] >= deadline[port])));
  end

  // JOB QUEUE
  // Jobs start in cutoff order, and the cutoffs of one cycle in ascending port order.
  int unsigned order[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order.delete();
    end else begin
      if (queue_pop && (order.size() != 0)) void'(order.pop_front());
      for (int p = 0; p < NUM_PORTS; p++) if (queue_push[p]) order.push_back(p);
    end
  end

  launch_in_cutoff_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_pop |-> (order.size() != 0) && (int'(launch_port) == order[0]));

  queue_matches_order :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(queued) == order.size());

  queued_while_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & ~job_outstanding) == '0);

  start_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> $past(queue_pop));

  // INGEST HOLD
  // A commit or a job starts only on a held port whose records taken before the hold are all
  // applied, and the hold stays up until the commit is done or the list is sealed. Busy shows the
  // cut from the next cycle, and the commit request follows the cycle that found it low.
  logic [NUM_PORTS-1:0] applied_before;  // commit-held ports with every earlier record applied

  always_ff @(posedge clk) begin
    applied_before <= ingest_commit_hold & ~ingest_commit_cut & ~ingest_commit_busy;
  end

  commit_on_idle_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> ingest_commit_hold[commit_port] && applied_before[commit_port]);

  launch_on_idle_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_pop |-> ingest_job_hold[launch_port] && !ingest_job_cut[launch_port] &&
      !ingest_job_busy[launch_port]);

  held_through_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_hold |-> ingest_commit_hold[serve_port]);

  held_through_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_active |-> ingest_job_hold[job_port]);

endmodule
