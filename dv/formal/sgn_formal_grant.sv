module sgn_formal_grant
  import sgn_pkg::*;
(
    input logic clk,

    // FREE INPUTS
    input logic                 job_offer,
    input logic [   PORT_W-1:0] job_port,
    input logic [  FRAME_W-1:0] job_frame,
    input logic                 job_late,
    input logic                 grants_offer,
    input logic                 passes_offer,
    input logic                 request_offer,
    input logic [  LOCAL_W-1:0] request_local,
    input logic [    ONU_W-1:0] request_onu,
    input logic [PROFILE_W-1:0] request_profile,
    input logic [  BYTES_W-1:0] request_bytes,
    input logic                 request_report,
    input logic                 request_whole,
    input logic [NUM_PORTS-1:0] gnt_tready
);

  // RESET
  // The block is reset in the first cycle only and starts from an unknown state.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // CHANNELS
  sgn_cfg_if cfg ();
  sgn_job_if job ();
  sgn_alloc_if alloc ();
  sgn_ledger_if ledger ();

  logic [NUM_PORTS-1:0]                    gnt_tvalid;
  logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata;
  logic [NUM_PORTS-1:0]                    gnt_tlast;
  logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser;

  sgn_grant u_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .job       (job),
      .alloc     (alloc),
      .ledger    (ledger),
      .gnt_tvalid(gnt_tvalid),
      .gnt_tready(gnt_tready),
      .gnt_tdata (gnt_tdata),
      .gnt_tlast (gnt_tlast),
      .gnt_tuser (gnt_tuser)
  );

  // CONFIGURATION
  // Held registers without reset give every port an arbitrary constant set of registers.
  port_cfg_t [NUM_PORTS-1:0] port_cfg;

  always_ff @(posedge clk) port_cfg <= port_cfg;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cfg
    assign cfg.port_cfg[port] = port_cfg[port];
  end

  assign cfg.init_done = 1'b1;
  assign cfg.sn_restart = '0;
  assign cfg.ranging_restart = '0;

  // JOBS
  // One job at a time, as the sequencer runs them. A job ends its requests at any cycle after its
  // start, and its write-back in that cycle or any later one, before, during or after the seal.
  logic job_running;
  logic grants_sent;
  logic passes_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_running <= 1'b0;
      grants_sent <= 1'b0;
      passes_sent <= 1'b0;
    end else if (job.start) begin
      job_running <= 1'b1;
      grants_sent <= 1'b0;
      passes_sent <= 1'b0;
    end else begin
      if (job.sealed) job_running <= 1'b0;
      if (job.grants_done) grants_sent <= 1'b1;
      if (job.passes_done) passes_sent <= 1'b1;
    end
  end

  assign job.start = rst_n && job_offer && !job_running && job.buffer_free[job_port];
  assign job.active = job_running;
  assign job.port = job_port;
  assign job.list_frame = job_frame;
  assign job.late = job_late;
  assign job.grants_done = job_running && !grants_sent && !job.start && grants_offer && !alloc.req_valid;
  assign job.passes_done = job_running && (grants_sent || job.grants_done) && !passes_sent && !job.start
      && passes_offer;
  assign job.fixed_done = 1'b0;
  assign job.windows_done = 1'b0;
  assign job.demand_done = 1'b0;
  assign job.colorless_done = 1'b0;

  // REQUESTS
  // A request is held with its payload until the ledger takes it.
  logic request_hold;
  logic [LOCAL_W-1:0] held_local;
  logic [ONU_W-1:0] held_onu;
  logic [PROFILE_W-1:0] held_profile;
  logic [BYTES_W-1:0] held_bytes;
  logic held_report;
  logic held_whole;

  always_ff @(posedge clk) begin
    if (!rst_n) request_hold <= 1'b0;
    else request_hold <= alloc.req_valid && !alloc.req_ready;
    held_local   <= alloc.local_index;
    held_onu     <= alloc.onu_id;
    held_profile <= alloc.profile;
    held_bytes   <= alloc.bytes;
    held_report  <= alloc.report;
    held_whole   <= alloc.whole;
  end

  assign alloc.req_valid = rst_n && (request_hold || (request_offer && job_running && !grants_sent));
  assign alloc.kind = REC_DATA;
  assign alloc.local_index = request_hold ? held_local : request_local;
  assign alloc.onu_id = request_hold ? held_onu : request_onu;
  assign alloc.profile = request_hold ? held_profile : request_profile;
  assign alloc.bytes = request_hold ? held_bytes : request_bytes;
  assign alloc.report = request_hold ? held_report : request_report;
  assign alloc.whole = request_hold ? held_whole : request_whole;

  // LEGAL INPUTS
  // Overheads, the minimum grant and the report field take fixed values, the overheads different
  // per profile, and the granule is free. The ledger proof leaves the capacity free and keeps
  // requests below 2^10 bytes. The service proofs fix the capacity at 500 bytes and keep requests
  // below 2^8, so that the third or fourth record is refused, because with a free capacity the
  // solver does not get past the first answers.
  localparam logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] OVERHEADS = {12'd300, 12'd32, 12'd9, 12'd0};

  always_comb begin
    assume (32'(request_onu) < NUM_ONUS);
`ifdef FIXED_FRAME
    assume (request_bytes < 256);
`else
    assume (request_bytes < 1024);
`endif
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
`ifdef FIXED_FRAME
      assume (port_cfg[port].capacity == BYTES_W'(500));
`else
      assume (32'(port_cfg[port].capacity) <= MAX_CAPACITY);
`endif
      assume (32'(port_cfg[port].granule_log) <= MAX_GRANULE_LOG);
      assume (port_cfg[port].min_grant == BYTES_W'(16));
      assume (port_cfg[port].report_bytes == REPORT_BYTES_W'(4));
      assume (port_cfg[port].overhead == OVERHEADS);
    end
  end

`ifdef LEDGER_ROOM
  // LEDGER INVARIANTS
  // From a job's start to the next, room and used add up to the capacity taken at the start and
  // room never exceeds it, so the ledger never charges more than the capacity. The ledger task
  // proves these by induction, with the supporting facts below, which the harness makes true: the
  // ledger is idle until the first job, only data requests reach it, the granule is a power of two
  // up to 16 bytes and the seal checker takes the same capacity.
  logic job_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) job_seen <= 1'b0;
    else if (u_grant.job_start) job_seen <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      ledger_quiet :
      assert (job_seen || (3'(u_grant.phase) == 3'd0 && !u_grant.u_ledger.lookup_valid
          && !u_grant.u_ledger.decide_valid));
      ledger_data_only :
      assert (u_grant.u_ledger.window_count == '0
          && !(u_grant.u_ledger.lookup_valid && u_grant.u_ledger.lookup_window)
          && !(u_grant.u_ledger.decide_valid && u_grant.u_ledger.decide_window));
      ledger_granule :
      assert (!job_seen || (32'(u_grant.u_ledger.granule_mask) < (1 << MAX_GRANULE_LOG)
          && (u_grant.u_ledger.granule_mask & (u_grant.u_ledger.granule_mask + 1'b1)) == '0));
      ledger_room :
      assert (u_grant.u_ledger.room <= u_grant.u_ledger.capacity
          && u_grant.u_ledger.room + u_grant.u_ledger.used == u_grant.u_ledger.capacity);
      ledger_capacity :
      assert (!job_seen
          || u_grant.u_ledger.capacity == u_grant.u_formal_seal_chk.capacity);
    end
  end
`endif

  // PROPERTIES
  // One proof per define, so that each task carries only its own cone.
  always_comb begin
    if (rst_n) begin
`ifdef SERVICE_FITS
      service_grant_fits :
      assert (!u_grant.u_formal_service_grant_chk.grant_expected
          || u_grant.u_formal_service_grant_chk.grant_ok);
      service_flight_bound : assert (32'(u_grant.u_formal_service_grant_chk.in_flight) < 8);
`endif

      // REACH
      // Each reach task expects its assertion to fail, which shows that the scenario named is
      // within the depth of the proofs beside it.
`ifdef REACH_FITS
      service_fit_answered : assert (!u_grant.u_formal_service_grant_chk.grant_expected);
`endif
`ifdef REACH_LISTED
      service_two_listed :
      assert (!(u_grant.u_formal_service_grant_chk.list_end[0] && $countones(
          u_grant.u_formal_service_grant_chk.seen_now[0]
      ) >= 2));
`endif
    end
  end

`ifdef SERVICE_LISTED
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_listed
    always_comb begin
      if (rst_n) begin
        service_grant_listed :
        assert (!u_grant.u_formal_service_grant_chk.list_end[port]
            || u_grant.u_formal_service_grant_chk.listed_ok[port]);
      end
    end
  end
`endif

endmodule
