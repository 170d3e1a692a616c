// Burst builder with the capacity ledger, the seal and the per-port grant streams.
module sgn_grant
  import sgn_pkg::*;
  import sgn_grant_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_cfg_if.user      cfg,
    sgn_job_if.builder   job,
    sgn_alloc_if.ledger  alloc,
    sgn_ledger_if.ledger ledger,

    // GRANT STREAMS
    output logic [NUM_PORTS-1:0]                    gnt_tvalid,
    input  logic [NUM_PORTS-1:0]                    gnt_tready,
    output logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata,
    output logic [NUM_PORTS-1:0]                    gnt_tlast,
    output logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser
);

  typedef enum logic [2:0] {
    PHASE_IDLE  = 3'd0,
    PHASE_OPEN  = 3'd1,  // requests taken
    PHASE_DRAIN = 3'd2,  // last requests still in the ledger pipeline
    PHASE_SEAL  = 3'd3,
    PHASE_LAID  = 3'd4,  // list laid out, write-back of the passes still running
    PHASE_DONE  = 3'd5   // list published, sealed pulse
  } phase_e;

  phase_e phase;
  logic passes_seen;  // passes_done of the running job has come
  logic passes_over;
  logic job_start;
  logic seal_start;
  logic seal_done;
  logic drained;
  logic engine_clk;
  logic clock_enable;

  // JOB SETTINGS
  logic [NUM_PORTS-1:0][BYTES_W-1:0] port_capacity;
  logic [BYTES_W-1:0] start_min_grant;
  logic [GRANULE_LOG_W-1:0] start_granule_log;
  logic [REPORT_BYTES_W-1:0] start_report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] start_overhead;
  logic [PORT_W-1:0] job_port;
  logic [FRAME_W-1:0] job_frame;
  logic [BYTES_W-1:0] min_grant;
  logic [BYTES_W-1:0] min_grant_up;
  logic [BYTES_W-1:0] granule_mask;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;
  logic [NUM_PROFILES-1:0][OVERHEAD_W:0] overhead_report;

  // LEDGER AND SEAL
  logic [RECORD_CNT_W-1:0] record_count;
  logic [RECORD_CNT_W-1:0] burst_count;
  logic [ALLOCS_PER_PORT-1:0] alloc_flagged;
  logic [BYTES_W-1:0] used;
  logic [NUM_ONUS-1:0] onu_present;
  logic [WINDOW_CNT_W-1:0] window_count;
  window_entry_t [WINDOW_SLOTS-1:0] windows;
  logic order_read;
  logic [RECORD_IDX_W-1:0] order_index;
  logic [ONU_W-1:0] order_onu;
  logic burst_read;
  logic [ONU_IDX_W-1:0] burst_slot;
  ledger_ref_t burst_head;
  logic [RECORD_CNT_W-1:0] burst_records;
  logic [PROFILE_W-1:0] burst_profile;
  logic chain_read;
  logic chain_follow;
  logic chain_linked;
  ledger_ref_t chain_index;
  ledger_ref_t chain_next;
  logic [LOCAL_W-1:0] chain_local;
  logic [BYTES_W-1:0] chain_bytes;
  logic list_write;
  logic [RECORD_IDX_W-1:0] list_index;
  grant_record_t list_record;

  // LIST BUFFERS
  logic [NUM_PORTS-1:0][1:0] buffer_full;
  logic [NUM_PORTS-1:0] fill_buffer;

  // STREAM INPUT STAGE
  logic [LANE_W-1:0] list_lane;
  logic word_done;
  list_word_t list_word;  // records of the word being filled
  logic [NUM_PORTS-1:0] stream_write;
  logic [LIST_WORD_IDX_W-1:0] stream_index;
  list_word_t stream_word;

  // PHASE
  // The phase runs on the free clock because the clock enable is built from it. The seal starts
  // once the passes have their last answer and runs beside the write-back, which can end before,
  // with or after it. The list is published when both are over.
  assign job_start   = job.start && phase == PHASE_IDLE;
  assign seal_start  = phase == PHASE_DRAIN && drained;
  assign passes_over = passes_seen || job.passes_done;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) passes_seen <= 1'b0;
    else if (job.passes_done) passes_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= PHASE_IDLE;
    end else begin
      unique case (phase)
        PHASE_IDLE:  if (job.start) phase <= PHASE_OPEN;
        PHASE_OPEN:  if (job.grants_done) phase <= PHASE_DRAIN;
        PHASE_DRAIN: if (drained) phase <= PHASE_SEAL;
        PHASE_SEAL:  if (seal_done) phase <= passes_over ? PHASE_DONE : PHASE_LAID;
        PHASE_LAID:  if (passes_over) phase <= PHASE_DONE;
        PHASE_DONE:  phase <= PHASE_IDLE;
        /* verilator coverage_off */  // unreachable, the state is reset and loaded with named states only
        default:     phase <= PHASE_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // Outputs built from the phase are masked by the reset, as the phase is unknown until the first
  // edge of a reset after power-up.
  assign job.sealed = phase == PHASE_DONE && rst_n;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_free
    assign job.buffer_free[port] = !buffer_full[port][fill_buffer[port]];
  end

  // CLOCK GATE
  // The engine side also clocks through reset, so its synchronous reset takes effect.
  assign clock_enable = !rst_n || job.start || job.active || phase != PHASE_IDLE;

  sgn_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (clock_enable),
      .gated_clk(engine_clk)
  );

  // JOB SETTINGS
  // The port's registers are taken at the start so that the ledger and the seal charge the same
  // overheads, whatever software writes during the job.
  assign start_min_grant = cfg.port_cfg[job.port].min_grant;
  assign start_granule_log = cfg.port_cfg[job.port].granule_log;
  assign start_report_bytes = cfg.port_cfg[job.port].report_bytes;
  assign start_overhead = cfg.port_cfg[job.port].overhead;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_capacity
    assign port_capacity[port] = cfg.port_cfg[port].capacity;
  end

  always_ff @(posedge engine_clk) begin
    if (job_start) begin
      job_port     <= job.port;
      job_frame    <= job.list_frame;
      min_grant    <= start_min_grant;
      min_grant_up <= round_up_granule(start_min_grant, start_granule_log);
      granule_mask <= BYTES_W'((1 << start_granule_log) - 1);
      report_bytes <= start_report_bytes;
      overhead     <= start_overhead;
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        overhead_report[profile] <= (OVERHEAD_W + 1)'(start_overhead[profile])
            + (OVERHEAD_W + 1)'(start_report_bytes);
      end
    end
  end

  // LEDGER
  sgn_grant_ledger u_ledger (
      .clk            (engine_clk),
      .rst_n          (rst_n),
      .job_start      (job.start),
      .job_port       (job.port),
      .idle           (phase == PHASE_IDLE),
      .open           (phase == PHASE_OPEN),
      .sealing        (phase == PHASE_SEAL),
      .port_capacity  (port_capacity),
      .min_grant      (min_grant),
      .min_grant_up   (min_grant_up),
      .granule_mask   (granule_mask),
      .report_bytes   (report_bytes),
      .overhead       (overhead),
      .overhead_report(overhead_report),
      .drained        (drained),
      .record_count   (record_count),
      .burst_count    (burst_count),
      .alloc_flagged  (alloc_flagged),
      .used           (used),
      .onu_present    (onu_present),
      .window_count   (window_count),
      .windows        (windows),
      .alloc          (alloc),
      .order_read     (order_read),
      .order_index    (order_index),
      .order_onu      (order_onu),
      .burst_read     (burst_read),
      .burst_slot     (burst_slot),
      .burst_head     (burst_head),
      .burst_records  (burst_records),
      .burst_profile  (burst_profile),
      .chain_read     (chain_read),
      .chain_follow   (chain_follow),
      .chain_linked   (chain_linked),
      .chain_index    (chain_index),
      .chain_next     (chain_next),
      .chain_local    (chain_local),
      .chain_bytes    (chain_bytes)
  );

  // LEDGER EXPORT
  assign ledger.used = used;
  assign ledger.records = record_count;
  assign ledger.onu_present = onu_present;
  assign ledger.alloc_flagged = alloc_flagged;

  // SEAL
  sgn_grant_seal u_seal (
      .clk          (engine_clk),
      .rst_n        (rst_n),
      .start        (seal_start),
      .port         (job_port),
      .record_count (record_count),
      .burst_count  (burst_count),
      .overhead     (overhead),
      .report_bytes (report_bytes),
      .alloc_flagged(alloc_flagged),
      .done         (seal_done),
      .window_count (window_count),
      .windows      (windows),
      .order_read   (order_read),
      .order_index  (order_index),
      .order_onu    (order_onu),
      .burst_read   (burst_read),
      .burst_slot   (burst_slot),
      .burst_head   (burst_head),
      .burst_records(burst_records),
      .burst_profile(burst_profile),
      .chain_read   (chain_read),
      .chain_follow (chain_follow),
      .chain_linked (chain_linked),
      .chain_index  (chain_index),
      .chain_next   (chain_next),
      .chain_local  (chain_local),
      .chain_bytes  (chain_bytes),
      .list_write   (list_write),
      .list_index   (list_index),
      .list_record  (list_record)
  );

  // STREAM INPUT STAGE
  // Records are gathered into list words, and a word is written when its last lane or the last
  // record of the list arrives. Lanes past the end of a list keep stale records, which the stream
  // never reads.
  //
  // Every word write reaches the streams one cycle after the seal issues its last record, so the
  // start-time sum does not run into the held words of eight ports. The publish is not delayed, as
  // the seal finishes at least one cycle after its last write and the sealed pulse follows a cycle
  // later. Delaying it too would hold back every list by a cycle and shift the buffer flags that
  // the sequencer reads.
  assign list_lane = LANE_W'(list_index);
  assign word_done = list_write && (32'(list_lane) == LIST_LANES - 1
      || RECORD_CNT_W'(list_index) == record_count - 1'b1);

  always_ff @(posedge clk) begin
    if (list_write) list_word[list_lane] <= list_record;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_write <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        stream_write[port] <= word_done && job_port == PORT_W'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_done) begin
      stream_index <= LIST_WORD_IDX_W'(list_index >> LANE_W);
      for (int lane = 0; lane < LIST_LANES; lane++) begin
        stream_word[lane] <= (lane == 32'(list_lane)) ? list_record : list_word[lane];
      end
    end
  end

  // STREAMS
  // The late flag is the sequencer's view at the moment of the seal.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    sgn_grant_stream u_stream (
        .clk          (clk),
        .rst_n        (rst_n),
        .write        (stream_write[port]),
        .write_index  (stream_index),
        .write_word   (stream_word),
        .publish      (job.sealed && job_port == PORT_W'(port)),
        .publish_count(record_count),
        .publish_late (job.late),
        .publish_frame(job_frame),
        .buffer_full  (buffer_full[port]),
        .fill_buffer  (fill_buffer[port]),
        .tvalid       (gnt_tvalid[port]),
        .tready       (gnt_tready[port]),
        .tdata        (gnt_tdata[port]),
        .tlast        (gnt_tlast[port]),
        .tuser        (gnt_tuser[port])
    );
  end

endmodule
