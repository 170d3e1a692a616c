// Top level of the Seginus-DBA upstream bandwidth assignment engine.
module sgn_top
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           2:0] s_axi_arprot,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,

    // FRAME TICKS
    input logic [NUM_PORTS-1:0]              tick_valid,
    input logic [NUM_PORTS-1:0][FRAME_W-1:0] tick_frame,

    // REPORT STREAMS
    // Report and usage ingest is not in this release, so the stream inputs are not read yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0]               rpt_valid,
    output logic [NUM_PORTS-1:0]               rpt_ready,
    input  logic [NUM_PORTS-1:0][ ALLOC_W-1:0] rpt_alloc_id,
    input  logic [NUM_PORTS-1:0][REPORT_W-1:0] rpt_bytes,
    input  logic [NUM_PORTS-1:0][ FRAME_W-1:0] rpt_frame,

    // USAGE STREAMS
    input  logic [NUM_PORTS-1:0]              usg_valid,
    output logic [NUM_PORTS-1:0]              usg_ready,
    input  logic [NUM_PORTS-1:0][ALLOC_W-1:0] usg_alloc_id,
    input  logic [NUM_PORTS-1:0][BYTES_W-1:0] usg_used_bytes,
    input  logic [NUM_PORTS-1:0][BYTES_W-1:0] usg_idle_bytes,
    input  logic [NUM_PORTS-1:0][FRAME_W-1:0] usg_frame,
    /* verilator lint_on UNUSEDSIGNAL */

    // GRANT STREAMS
    output logic [NUM_PORTS-1:0]                    gnt_tvalid,
    input  logic [NUM_PORTS-1:0]                    gnt_tready,
    output logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata,
    output logic [NUM_PORTS-1:0]                    gnt_tlast,
    output logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser,

    output logic irq
);

  // CHANNELS
  sgn_cfg_if cfg ();
  sgn_tick_if tick ();
  sgn_ctx_if ctx_commit ();
  sgn_ctx_if ctx_indirect ();
  sgn_ctx_if ctx_engine ();
  sgn_ctx_if gtd_ctx ();
  sgn_ctx_if pred_ctx ();
  sgn_ctx_if sur_ctx ();
  sgn_ctx_if ctx_ingest ();
  sgn_commit_if commit ();
  sgn_walk_if walk ();
  sgn_insert_if insert ();
  sgn_bitmap_if cal_bits ();
  sgn_bitmap_if engine_bits ();
  sgn_ffs_if ffs ();
  sgn_alloc_if alloc ();
  sgn_alloc_if gtd_alloc ();
  sgn_alloc_if act_alloc ();
  sgn_alloc_if pred_alloc ();
  sgn_alloc_if sur_alloc ();
  sgn_ledger_if ledger ();
  sgn_visit_if visit ();
  sgn_note_if note ();
  sgn_job_if job ();
  sgn_stat_if regs_stat ();
  sgn_stat_if cal_stat ();
  sgn_stat_if grant_stat ();
  sgn_stat_if rpt_stat ();
  sgn_csr_if stat_csr ();
  sgn_err_if regs_err ();
  sgn_err_if seq_err ();
  sgn_err_if cal_err ();
  sgn_err_if rpt_err ();
  sgn_err_if act_err ();

  logic ctx_init_done;
  logic cal_init_done;
  logic stat_init_done;

  assign cfg.init_done = ctx_init_done & cal_init_done & stat_init_done;

  // No ingest yet, so neither stream is accepted
  assign rpt_ready = '0;
  assign usg_ready = '0;

  // INGEST CHANNELS
  // Report ingest does not use its context, statistics and error channels in this release, so
  // the channels are held idle.
  assign ctx_ingest.req_valid = 1'b0;
  assign ctx_ingest.req_op = CTX_READ;
  assign ctx_ingest.req_ram = CTX_RAM_CONTEXT;
  assign ctx_ingest.req_port = '0;
  assign ctx_ingest.req_local = '0;
  assign ctx_ingest.req_wdata = '0;
  assign ctx_ingest.req_mask = '0;

  assign rpt_stat.valid = 1'b0;
  assign rpt_stat.kind = STAT_USAGE;
  assign rpt_stat.port = '0;
  assign rpt_stat.local_index = '0;
  assign rpt_stat.bytes = '0;
  assign rpt_stat.idle_bytes = '0;

  assign rpt_err.pulse = '0;

  // REGISTERS
  sgn_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .cfg          (cfg.regs),
      .tick         (tick.regs),
      .ctx_commit   (ctx_commit.client),
      .ctx_indirect (ctx_indirect.client),
      .commit       (commit.source),
      .stat         (regs_stat.source),
      .stat_csr     (stat_csr.master),
      .err          (regs_err.source)
  );

  // CONTEXTS
  sgn_ctx u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_port  (ctx_commit.server),
      .engine_port  (ctx_engine.server),
      .ingest_port  (ctx_ingest.server),
      .indirect_port(ctx_indirect.server),
      .init_done    (ctx_init_done)
  );

  // SEQUENCER
  sgn_seq u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .tick_valid(tick_valid),
      .tick_frame(tick_frame),
      .tick      (tick.sequencer),
      .walk      (walk.source),
      .job       (job.sequencer),
      .err       (seq_err.source)
  );

  // CALENDAR
  sgn_cal u_cal (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.user),
      .walk     (walk.sink),
      .insert   (insert.sink),
      .commit   (commit.sink),
      .bits     (cal_bits.source),
      .stat     (cal_stat.source),
      .err      (cal_err.source),
      .init_done(cal_init_done)
  );

  // BITMAPS
  sgn_rpt u_rpt (
      .clk        (clk),
      .rst_n      (rst_n),
      .cal_bits   (cal_bits.sink),
      .engine_bits(engine_bits.sink),
      .ffs        (ffs.server)
  );

  // GUARANTEED PHASE
  sgn_gtd u_gtd (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.user),
      .job   (job.guaranteed),
      .ffs   (ffs.scanner),
      .bits  (engine_bits.source),
      .ctx   (gtd_ctx.client),
      .alloc (gtd_alloc.client),
      .insert(insert.source),
      .visit (visit.source),
      .note  (note.source)
  );

  // QUIET WINDOWS
  sgn_act u_act (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.user),
      .job  (job.windows),
      .alloc(act_alloc.client),
      .err  (act_err.source)
  );

  // COLORLESS GRANTS
  sgn_pred u_pred (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.user),
      .job  (job.colorless),
      .note (note.sink),
      .ctx  (pred_ctx.client),
      .alloc(pred_alloc.client)
  );

  // SURPLUS STAND-IN
  // Surplus is not on this branch yet. The job seals after the colorless pass, visits are taken as
  // offered, and the surplus side of the channel joins is held idle.
  assign job.passes_done = job.colorless_done;
  assign visit.ready = 1'b1;

  assign sur_alloc.req_valid = 1'b0;
  assign sur_alloc.kind = REC_DATA;
  assign sur_alloc.local_index = '0;
  assign sur_alloc.onu_id = '0;
  assign sur_alloc.profile = '0;
  assign sur_alloc.bytes = '0;
  assign sur_alloc.report = 1'b0;
  assign sur_alloc.whole = 1'b0;

  assign sur_ctx.req_valid = 1'b0;
  assign sur_ctx.req_op = CTX_READ;
  assign sur_ctx.req_ram = CTX_RAM_CONTEXT;
  assign sur_ctx.req_port = '0;
  assign sur_ctx.req_local = '0;
  assign sur_ctx.req_wdata = '0;
  assign sur_ctx.req_mask = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_surplus;
  assign unused_surplus = ^{
      visit.entry,
      ledger.used,
      ledger.records,
      ledger.onu_present,
      ledger.alloc_flagged,
      sur_alloc.req_ready,
      sur_alloc.rsp_valid,
      sur_alloc.rsp_granted,
      sur_alloc.rsp_bytes,
      sur_ctx.req_ready,
      sur_ctx.rsp_valid,
      sur_ctx.rsp_rdata,
      sur_ctx.rsp_request
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // ENGINE CHANNELS
  sgn_alloc_mux u_alloc_mux (
      .guaranteed(gtd_alloc.ledger),
      .windows   (act_alloc.ledger),
      .colorless (pred_alloc.ledger),
      .surplus   (sur_alloc.ledger),
      .ledger    (alloc.client)
  );

  sgn_ctx_mux u_ctx_mux (
      .guaranteed(gtd_ctx.server),
      .colorless (pred_ctx.server),
      .surplus   (sur_ctx.server),
      .engine    (ctx_engine.client)
  );

  // BURST BUILDER
  sgn_grant u_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .job       (job.builder),
      .alloc     (alloc.ledger),
      .ledger    (ledger.ledger),
      .stat      (grant_stat.source),
      .gnt_tvalid(gnt_tvalid),
      .gnt_tready(gnt_tready),
      .gnt_tdata (gnt_tdata),
      .gnt_tlast (gnt_tlast),
      .gnt_tuser (gnt_tuser)
  );

  // STATISTICS AND INTERRUPT
  sgn_stat u_stat (
      .clk       (clk),
      .rst_n     (rst_n),
      .regs_port (regs_stat.sink),
      .cal_port  (cal_stat.sink),
      .grant_port(grant_stat.sink),
      .rpt_port  (rpt_stat.sink),
      .regs_err  (regs_err.sink),
      .seq_err   (seq_err.sink),
      .cal_err   (cal_err.sink),
      .rpt_err   (rpt_err.sink),
      .act_err   (act_err.sink),
      .csr       (stat_csr.slave),
      .irq       (irq),
      .init_done (stat_init_done)
  );

endmodule
