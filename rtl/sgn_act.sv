// Serial-number and ranging quiet windows, placed after the fixed pass of every job.
module sgn_act
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_cfg_if.user     cfg,
    sgn_job_if.windows  job,
    sgn_alloc_if.client alloc,
    sgn_err_if.source   err
);

  localparam int unsigned WINDOWS = 2;  // serial number, then ranging
  localparam int unsigned WINDOW_SN = 0;
  localparam int unsigned WINDOW_RANGING = 1;
  localparam logic [FRAME_W-1:0] COUNT_MAX = '1;

  typedef enum logic [2:0] {
    STATE_IDLE     = 3'd0,
    STATE_LOAD     = 3'd1,  // settings and counters of the port taken
    STATE_EVALUATE = 3'd2,  // job counters stepped, due windows known
    STATE_REQUEST  = 3'd3,  // requests out, responses coming back
    STATE_DONE     = 3'd4   // windows_done pulse
  } state_e;

  state_e state;
  logic busy;
  logic engine_clk;
  logic clock_enable;

  // TIMERS
  logic [WINDOWS-1:0][NUM_PORTS-1:0][FRAME_W-1:0] job_count;
  logic [WINDOWS-1:0][NUM_PORTS-1:0][FRAME_W-1:0] deferral_count;
  logic [WINDOWS-1:0][NUM_PORTS-1:0] restart;

  // JOB
  logic [PORT_W-1:0] port;
  logic [WINDOWS-1:0][BYTES_W-1:0] size;
  logic [WINDOWS-1:0][FRAME_W-1:0] period;
  logic [WINDOWS-1:0][FRAME_W-1:0] jobs_seen;
  logic [WINDOWS-1:0][FRAME_W-1:0] deferrals_seen;
  logic [WINDOWS-1:0] cancelled;  // timer restarted during the job, outcome not counted
  logic [WINDOWS-1:0] window_on;
  logic [WINDOWS-1:0][FRAME_W-1:0] jobs_next;
  logic [WINDOWS-1:0] due;
  logic [WINDOWS-1:0] to_send;
  logic [WINDOWS-1:0] awaited;
  logic send_window;  // window of the request on offer
  logic answer_window;  // window of the response coming back
  logic accepted;
  logic answered;  // a response of this pass, as the channel carries every pass's responses
  logic [FRAME_W-1:0] deferrals_next;
  logic deferral_expired;
  logic expired_pulse;

  assign restart[WINDOW_SN] = cfg.sn_restart;
  assign restart[WINDOW_RANGING] = cfg.ranging_restart;

  // STATE
  // The state runs on the free clock because the clock enable is built from it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else begin
      unique case (state)
        STATE_IDLE:     if (job.fixed_done) state <= STATE_LOAD;
        STATE_LOAD:     state <= STATE_EVALUATE;
        STATE_EVALUATE: state <= STATE_REQUEST;
        STATE_REQUEST:  if (to_send == '0 && awaited == '0) state <= STATE_DONE;
        STATE_DONE:     state <= STATE_IDLE;
        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default:        state <= STATE_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  assign busy = state != STATE_IDLE;
  assign job.windows_done = state == STATE_DONE && rst_n;

  // CLOCK GATE
  // A restart of any port wakes the timers, and the engine side clocks through reset so that its
  // synchronous reset takes effect.
  assign clock_enable = !rst_n || job.fixed_done || busy || expired_pulse || restart != '0;

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (clock_enable),
      .gated_clk(engine_clk)
  );

  // LOAD
  always_ff @(posedge engine_clk) begin
    if (state == STATE_IDLE && job.fixed_done) begin
      port                   <= job.port;
      size[WINDOW_SN]        <= cfg.port_cfg[job.port].sn_window_size;
      period[WINDOW_SN]      <= cfg.port_cfg[job.port].sn_window_period;
      size[WINDOW_RANGING]   <= cfg.port_cfg[job.port].ranging_window_size;
      period[WINDOW_RANGING] <= cfg.port_cfg[job.port].ranging_window_period;
    end
    if (state == STATE_LOAD) begin
      for (int window = 0; window < WINDOWS; window++) begin
        jobs_seen[window]      <= job_count[window][port];
        deferrals_seen[window] <= deferral_count[window][port];
      end
    end
  end

  // A restart of the running port from the load on leaves that window's timer at 0.
  always_ff @(posedge engine_clk) begin
    if (!rst_n || (state == STATE_IDLE && job.fixed_done)) begin
      cancelled <= '0;
    end else if (busy) begin
      for (int window = 0; window < WINDOWS; window++) begin
        if (restart[window][port]) cancelled[window] <= 1'b1;
      end
    end
  end

  // EVALUATE
  for (genvar window = 0; window < WINDOWS; window++) begin : g_window
    assign window_on[window] = size[window] != '0 && period[window] != '0;
    assign jobs_next[window] = (jobs_seen[window] == COUNT_MAX) ? COUNT_MAX : jobs_seen[window] + 1'b1;
    assign due[window] = window_on[window] && jobs_next[window] >= period[window];
  end

  // REQUESTS
  // Both windows go out back to back and the responses return in the same order.
  assign send_window = !to_send[WINDOW_SN];
  assign answer_window = !awaited[WINDOW_SN];
  assign accepted = alloc.req_valid && alloc.req_ready;
  assign answered = alloc.rsp_valid && awaited != '0;

  always_ff @(posedge engine_clk) begin
    if (!rst_n || state == STATE_IDLE) begin
      to_send <= '0;
      awaited <= '0;
    end else if (state == STATE_EVALUATE) begin
      to_send <= due;
      awaited <= due;
    end else begin
      if (accepted) to_send[send_window] <= 1'b0;
      if (answered) awaited[answer_window] <= 1'b0;
    end
  end

  assign alloc.req_valid = state == STATE_REQUEST && to_send != '0 && rst_n;
  assign alloc.kind = send_window ? REC_RANGING_WINDOW : REC_SN_WINDOW;
  assign alloc.bytes = size[send_window];
  assign alloc.local_index = '0;
  assign alloc.onu_id = '0;
  assign alloc.profile = '0;
  assign alloc.report = 1'b0;
  assign alloc.whole = 1'b1;

  // TIMERS
  assign deferrals_next = deferrals_seen[answer_window] + 1'b1;
  assign deferral_expired = deferrals_next >= period[answer_window];

  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      job_count      <= '0;
      deferral_count <= '0;
    end else begin
      if (state == STATE_EVALUATE) begin
        for (int window = 0; window < WINDOWS; window++) begin
          if (window_on[window] && !cancelled[window]) job_count[window][port] <= jobs_next[window];
        end
      end

      if (answered && !cancelled[answer_window]) begin
        if (alloc.rsp_granted) begin
          job_count[answer_window][port]      <= '0;
          deferral_count[answer_window][port] <= '0;
        end else begin
          deferral_count[answer_window][port] <= deferral_expired ? '0 : deferrals_next;
        end
      end

      // Restarts come last, so a write wins over the job in the same cycle
      for (int window = 0; window < WINDOWS; window++) begin
        for (int index = 0; index < NUM_PORTS; index++) begin
          if (restart[window][index]) begin
            job_count[window][index]      <= '0;
            deferral_count[window][index] <= '0;
          end
        end
      end
    end
  end

  // ERRORS
  always_ff @(posedge engine_clk) begin
    if (!rst_n) begin
      expired_pulse <= 1'b0;
    end else begin
      expired_pulse <= answered && !alloc.rsp_granted && !cancelled[answer_window] && deferral_expired;
    end
  end

  always_comb begin
    err.pulse = '0;
    err.pulse[port][ERR_WINDOW] = expired_pulse && rst_n;
  end

endmodule
