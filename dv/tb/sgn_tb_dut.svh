  // CLOCK
  logic clk = 1'b0;
  always #(CLOCK_PERIOD_PS / 2) clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // INTERFACES
  sgn_ctrl_if ctrl_if (.clk(clk));
  sgn_axil_if axil_if (.clk(clk));
  sgn_port_if port_if[NUM_PORTS] (.clk(clk));
  virtual sgn_port_if port_vif[NUM_PORTS];

  assign ctrl_if.cycle = cycle;
  assign axil_if.cycle = cycle;

  logic [NUM_PORTS-1:0]                    tick_valid;
  logic [NUM_PORTS-1:0][      FRAME_W-1:0] tick_frame;
  logic [NUM_PORTS-1:0]                    rpt_valid;
  logic [NUM_PORTS-1:0]                    rpt_ready;
  logic [NUM_PORTS-1:0][      ALLOC_W-1:0] rpt_alloc_id;
  logic [NUM_PORTS-1:0][     REPORT_W-1:0] rpt_bytes;
  logic [NUM_PORTS-1:0][      FRAME_W-1:0] rpt_frame;
  logic [NUM_PORTS-1:0]                    usg_valid;
  logic [NUM_PORTS-1:0]                    usg_ready;
  logic [NUM_PORTS-1:0][      ALLOC_W-1:0] usg_alloc_id;
  logic [NUM_PORTS-1:0][      BYTES_W-1:0] usg_used_bytes;
  logic [NUM_PORTS-1:0][      BYTES_W-1:0] usg_idle_bytes;
  logic [NUM_PORTS-1:0][      FRAME_W-1:0] usg_frame;
  logic [NUM_PORTS-1:0]                    gnt_tvalid;
  logic [NUM_PORTS-1:0]                    gnt_tready;
  logic [NUM_PORTS-1:0][GRANT_TDATA_W-1:0] gnt_tdata;
  logic [NUM_PORTS-1:0]                    gnt_tlast;
  logic [NUM_PORTS-1:0][GRANT_TUSER_W-1:0] gnt_tuser;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign tick_valid[p] = port_if[p].tick_valid;
    assign tick_frame[p] = port_if[p].tick_frame;
    assign rpt_valid[p] = port_if[p].rpt_valid;
    assign rpt_alloc_id[p] = port_if[p].rpt_alloc_id;
    assign rpt_bytes[p] = port_if[p].rpt_bytes;
    assign rpt_frame[p] = port_if[p].rpt_frame;
    assign port_if[p].rpt_ready = rpt_ready[p];
    assign usg_valid[p] = port_if[p].usg_valid;
    assign usg_alloc_id[p] = port_if[p].usg_alloc_id;
    assign usg_used_bytes[p] = port_if[p].usg_used_bytes;
    assign usg_idle_bytes[p] = port_if[p].usg_idle_bytes;
    assign usg_frame[p] = port_if[p].usg_frame;
    assign port_if[p].usg_ready = usg_ready[p];
    assign port_if[p].gnt_tvalid = gnt_tvalid[p];
    assign port_if[p].gnt_tdata = gnt_tdata[p];
    assign port_if[p].gnt_tlast = gnt_tlast[p];
    assign port_if[p].gnt_tuser = gnt_tuser[p];
    assign gnt_tready[p] = port_if[p].gnt_tready;
    assign port_if[p].cycle = cycle;
    initial port_vif[p] = port_if[p];
  end

  // DESIGN
  sgn_top u_dut (
      .clk           (clk),
      .rst_n         (ctrl_if.rst_n),
      .s_axi_awvalid (axil_if.awvalid),
      .s_axi_awready (axil_if.awready),
      .s_axi_awaddr  (axil_if.awaddr),
      .s_axi_awprot  (axil_if.awprot),
      .s_axi_wvalid  (axil_if.wvalid),
      .s_axi_wready  (axil_if.wready),
      .s_axi_wdata   (axil_if.wdata),
      .s_axi_wstrb   (axil_if.wstrb),
      .s_axi_bvalid  (axil_if.bvalid),
      .s_axi_bready  (axil_if.bready),
      .s_axi_bresp   (axil_if.bresp),
      .s_axi_arvalid (axil_if.arvalid),
      .s_axi_arready (axil_if.arready),
      .s_axi_araddr  (axil_if.araddr),
      .s_axi_arprot  (axil_if.arprot),
      .s_axi_rvalid  (axil_if.rvalid),
      .s_axi_rready  (axil_if.rready),
      .s_axi_rdata   (axil_if.rdata),
      .s_axi_rresp   (axil_if.rresp),
      .tick_valid    (tick_valid),
      .tick_frame    (tick_frame),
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
      .gnt_tvalid    (gnt_tvalid),
      .gnt_tready    (gnt_tready),
      .gnt_tdata     (gnt_tdata),
      .gnt_tlast     (gnt_tlast),
      .gnt_tuser     (gnt_tuser),
      .irq           (ctrl_if.irq)
  );
