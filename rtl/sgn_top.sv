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
  sgn_ctx_if ctx_ingest ();
  sgn_held_if held ();
  sgn_ctx_if gtd_ctx ();
  sgn_ctx_if pred_ctx ();
  sgn_ctx_if sur_ctx ();
  sgn_commit_if commit ();
  sgn_walk_if walk ();
  sgn_insert_if insert ();
  sgn_insert_if gtd_insert ();
  sgn_insert_if sur_insert ();
  sgn_node_if node ();
  sgn_bytes_if node_bytes ();
  sgn_bitmap_if cal_bits ();
  sgn_bitmap_if engine_bits ();
  sgn_bitmap_if gtd_bits ();
  sgn_bitmap_if sur_bits ();
  sgn_ffs_if ffs ();
  sgn_alloc_if alloc ();
  sgn_alloc_if gtd_alloc ();
  sgn_alloc_if act_alloc ();
  sgn_alloc_if pred_alloc ();
  sgn_alloc_if sur_alloc ();
  sgn_ledger_if ledger ();
  sgn_visit_if visit ();
  sgn_note_if note ();
  sgn_colorless_if colorless ();
  sgn_ingest_if ingest ();
  sgn_job_if job ();
  sgn_stat_if ctx_stat ();
  sgn_stat_if cal_stat ();
  sgn_csr_if stat_csr ();
  sgn_err_if regs_err ();
  sgn_err_if seq_err ();
  sgn_err_if cal_err ();
  sgn_err_if rpt_err ();
  sgn_err_if act_err ();

  logic ctx_init_done;
  logic cal_init_done;
  logic [NUM_PORTS-1:0] inserts_held;
  logic stat_init_done;

  assign cfg.init_done = ctx_init_done & cal_init_done & stat_init_done;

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
      .held         (held.bank),
      .bytes        (node_bytes.bank),
      .stat         (ctx_stat.source),
      .init_done    (ctx_init_done)
  );

  // COMMITS RUNNING
  // A statistics read waits while its port commits, because an activation clears the counters
  // in the word bank before the calendar clears the node bytes of the old instance.
  logic [NUM_PORTS-1:0] committing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committing <= '0;
    end else if (tick.commit_valid && tick.commit_ready) begin
      committing <= committing | (NUM_PORTS'(1) << tick.commit_port);
    end else if (tick.commit_done) begin
      committing <= '0;
    end
  end

  assign node_bytes.committing = committing;

  // SEQUENCER
  sgn_seq u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.user),
      .tick_valid  (tick_valid),
      .tick_frame  (tick_frame),
      .inserts_held(inserts_held),
      .tick        (tick.sequencer),
      .ingest      (ingest.sequencer),
      .walk        (walk.source),
      .job         (job.sequencer),
      .err         (seq_err.source)
  );

  // CALENDAR
  sgn_cal u_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg.user),
      .walk        (walk.sink),
      .insert      (insert.sink),
      .commit      (commit.sink),
      .node        (node.server),
      .bytes       (node_bytes.calendar),
      .bits        (cal_bits.source),
      .stat        (cal_stat.source),
      .err         (cal_err.source),
      .inserts_held(inserts_held),
      .init_done   (cal_init_done)
  );

  // INGEST AND BITMAPS
  sgn_rpt u_rpt (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg.user),
      .rpt_valid     (rpt_valid),
      .rpt_ready     (rpt_ready),
      .rpt_alloc_id  (rpt_alloc_id),
      .rpt_bytes     (rpt_bytes),
      .rpt_frame     (rpt_frame),
      .usg_valid     (usg_valid),
      .usg_ready     (usg_ready),
      .usg_alloc_id  (usg_alloc_id),
      .usg_used_bytes(usg_used_bytes),
      .usg_idle_bytes(usg_idle_bytes),
      .usg_frame     (usg_frame),
      .ingest        (ingest.ingest),
      .ctx           (ctx_ingest.client),
      .held          (held.buffer),
      .err           (rpt_err.source),
      .cal_bits      (cal_bits.sink),
      .engine_bits   (engine_bits.sink),
      .ffs           (ffs.server)
  );

  // GUARANTEED PHASE
  sgn_gtd u_gtd (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.user),
      .job   (job.guaranteed),
      .ffs   (ffs.scanner),
      .bits  (gtd_bits.source),
      .ctx   (gtd_ctx.client),
      .alloc (gtd_alloc.client),
      .insert(gtd_insert.source),
      .node  (node.client),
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
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.user),
      .job      (job.colorless),
      .note     (note.sink),
      .ctx      (pred_ctx.client),
      .alloc    (pred_alloc.client),
      .colorless(colorless.colorless)
  );

  // SURPLUS
  sgn_sur u_sur (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg.user),
      .job      (job.surplus),
      .visit    (visit.sink),
      .ledger   (ledger.reader),
      .ctx      (sur_ctx.client),
      .colorless(colorless.surplus),
      .alloc    (sur_alloc.client),
      .bits     (sur_bits.source),
      .insert   (sur_insert.source)
  );

  // ENGINE CHANNELS
  sgn_alloc_mux u_alloc_mux (
      .clk       (clk),
      .rst_n     (rst_n),
      .guaranteed(gtd_alloc.ledger),
      .windows   (act_alloc.ledger),
      .colorless (pred_alloc.ledger),
      .surplus   (sur_alloc.ledger),
      .ledger    (alloc.client)
  );

  sgn_ctx_mux u_ctx_mux (
      .clk       (clk),
      .rst_n     (rst_n),
      .guaranteed(gtd_ctx.server),
      .colorless (pred_ctx.server),
      .surplus   (sur_ctx.server),
      .engine    (ctx_engine.client)
  );

  sgn_insert_mux u_insert_mux (
      .clk       (clk),
      .rst_n     (rst_n),
      .guaranteed(gtd_insert.sink),
      .surplus   (sur_insert.sink),
      .calendar  (insert.source),
      .held      (inserts_held)
  );

  sgn_bitmap_mux u_bitmap_mux (
      .clk       (clk),
      .rst_n     (rst_n),
      .guaranteed(gtd_bits.sink),
      .surplus   (sur_bits.sink),
      .bitmaps   (engine_bits.source)
  );

  // BURST BUILDER
  sgn_grant u_grant (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.user),
      .job       (job.builder),
      .alloc     (alloc.ledger),
      .ledger    (ledger.ledger),
      .gnt_tvalid(gnt_tvalid),
      .gnt_tready(gnt_tready),
      .gnt_tdata (gnt_tdata),
      .gnt_tlast (gnt_tlast),
      .gnt_tuser (gnt_tuser)
  );

  // STATISTICS AND INTERRUPT
  sgn_stat u_stat (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx_port (ctx_stat.sink),
      .cal_port (cal_stat.sink),
      .regs_err (regs_err.sink),
      .seq_err  (seq_err.sink),
      .cal_err  (cal_err.sink),
      .rpt_err  (rpt_err.sink),
      .act_err  (act_err.sink),
      .csr      (stat_csr.slave),
      .irq      (irq),
      .init_done(stat_init_done)
  );

endmodule
