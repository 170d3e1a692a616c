// Assertions on the job hand-over, the ledger channel and the window timers of sgn_act.
module sgn_act_chk
  import sgn_pkg::*;
#(
    parameter int unsigned WINDOWS = 2
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input logic job_start,
    input logic fixed_done,
    input logic windows_done,

    // LEDGER
    input logic                       req_valid,
    input logic                       req_ready,
    input record_kind_e               req_kind,
    input logic         [BYTES_W-1:0] req_bytes,
    input logic                       rsp_valid,

    // TIMERS
    input port_cfg_t                                           port_cfg      [NUM_PORTS],
    input logic      [WINDOWS-1:0][NUM_PORTS-1:0]              restart,
    input logic      [WINDOWS-1:0][NUM_PORTS-1:0][FRAME_W-1:0] job_count,
    input logic      [WINDOWS-1:0][NUM_PORTS-1:0][FRAME_W-1:0] deferral_count,
    input logic                                                clock_enable
);

  logic in_pass;  // from fixed_done to windows_done
  logic done_this_job;
  logic [WINDOWS-1:0] asked;
  logic [2:0] outstanding;
  logic accepted;
  logic window_kind;

  assign accepted = req_valid && req_ready;
  assign window_kind = req_kind == REC_RANGING_WINDOW;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pass       <= 1'b0;
      done_this_job <= 1'b0;
      asked         <= '0;
      outstanding   <= '0;
    end else begin
      if (fixed_done) in_pass <= 1'b1;
      if (windows_done) in_pass <= 1'b0;
      if (job_start) done_this_job <= 1'b0;
      if (windows_done) done_this_job <= 1'b1;
      if (fixed_done) asked <= '0;
      if (accepted) asked[window_kind] <= 1'b1;
      outstanding <= outstanding + 3'(accepted) - 3'(rsp_valid && outstanding != '0);
    end
  end

  // JOB HAND-OVER
  one_pass_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) fixed_done |-> !in_pass);

  done_after_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) windows_done |-> in_pass);

  one_done_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) windows_done |-> !done_this_job);

  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) windows_done |=> !windows_done);

  done_with_answers :
  assert property (@(posedge clk) disable iff (!rst_n) windows_done |-> outstanding == '0 && !req_valid);

  // LEDGER CHANNEL
  request_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> in_pass);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_kind
  ) && $stable(
      req_bytes
  ));

  request_is_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req_kind == REC_SN_WINDOW || req_kind == REC_RANGING_WINDOW) && req_bytes != '0);

  one_window_of_each_kind :
  assert property (@(posedge clk) disable iff (!rst_n) accepted |-> !asked[window_kind]);

  serial_number_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted && req_kind == REC_SN_WINDOW |-> !asked[1]);

  // The ledger channel carries the responses of every pass, so only those asked for here count
  answers_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != '0 |-> in_pass);

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !req_valid && !windows_done);

  // TIMERS
  // A deferral is counted only for a due window, and it restarts before reaching the period.
  for (genvar window = 0; window < WINDOWS; window++) begin : g_window
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      logic [FRAME_W-1:0] period;

      assign period = (window == 0) ? port_cfg[port].sn_window_period : port_cfg[port].ranging_window_period;

      deferral_below_period :
      assert property (@(posedge clk) disable iff (!rst_n) !restart[window][port] && !$past(
          restart[window][port]
      ) && $stable(
          period
      ) && period != '0 |-> deferral_count[window][port] < period);

      deferral_only_when_due :
      assert property (@(posedge clk) disable iff (!rst_n) !restart[window][port] && !$past(
          restart[window][port]
      ) && $stable(
          period
      ) && deferral_count[window][port] != '0 |-> job_count[window][port] >= period);

      restart_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
        restart[window][port] |=> job_count[window][port] == '0 && deferral_count[window][port] == '0);
    end
  end

  clock_on_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass || fixed_done |-> clock_enable);

endmodule
