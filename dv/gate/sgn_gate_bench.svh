  // CLOCK AND RESET
  localparam int unsigned PERIOD = 2084;
  localparam int unsigned SKEW = 20;  // outputs are sampled this long before the rising edge

  logic clk = 1'b1;
  logic rst_n = 1'b0;
  event sample;

  // PORTS
  logic s_axi_awvalid = 1'b0;
  logic s_axi_awready;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr = '0;
  logic s_axi_wvalid = 1'b0;
  logic s_axi_wready;
  logic [AXI_DATA_W-1:0] s_axi_wdata = '0;
  logic s_axi_bvalid;
  logic s_axi_bready = 1'b0;
  logic [1:0] s_axi_bresp;
  logic s_axi_arvalid = 1'b0;
  logic s_axi_arready;
  logic [AXI_ADDR_W-1:0] s_axi_araddr = '0;
  logic s_axi_rvalid;
  logic s_axi_rready = 1'b0;
  logic [AXI_DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;

  logic [NUM_PORTS-1:0] tick_valid = '0;
  logic [NUM_PORTS*FRAME_W-1:0] tick_frame = '0;
  logic [NUM_PORTS-1:0] rpt_valid = '0;
  logic [NUM_PORTS-1:0] rpt_ready;
  logic [NUM_PORTS*ALLOC_W-1:0] rpt_alloc_id = '0;
  logic [NUM_PORTS*REPORT_W-1:0] rpt_bytes = '0;
  logic [NUM_PORTS*FRAME_W-1:0] rpt_frame = '0;
  logic [NUM_PORTS-1:0] usg_valid = '0;
  logic [NUM_PORTS-1:0] usg_ready;
  logic [NUM_PORTS*ALLOC_W-1:0] usg_alloc_id = '0;
  logic [NUM_PORTS*BYTES_W-1:0] usg_used_bytes = '0;
  logic [NUM_PORTS*BYTES_W-1:0] usg_idle_bytes = '0;
  logic [NUM_PORTS*FRAME_W-1:0] usg_frame = '0;
  logic [NUM_PORTS-1:0] gnt_tvalid;
  logic [NUM_PORTS-1:0] gnt_tready = '0;
  logic [NUM_PORTS*GRANT_TDATA_W-1:0] gnt_tdata;
  logic [NUM_PORTS-1:0] gnt_tlast;
  logic [NUM_PORTS*GRANT_TUSER_W-1:0] gnt_tuser;
  logic irq;

  sgn_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awprot  (3'b000),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (4'hF),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arprot  (3'b000),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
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
      .irq           (irq)
  );

  // CLOCK
  // The cell models update their outputs in the active region of the edge, so every output is sampled
  // SKEW ahead of the rising edge, and every input changes on the falling edge.
  always begin
    #(PERIOD / 2) clk = 1'b0;
    #(PERIOD / 2 - SKEW)->sample;
    #(SKEW) clk = 1'b1;
  end

  // CONTROL OUTPUTS
  // Icarus 13 can answer $isunknown of a concatenation wrongly, so an X or a Z is found by the
  // reduction XOR instead. A narrower value is zero-extended, which keeps its unknown bits.
  function automatic logic has_unknown(input logic [255:0] value);
    return (^value) === 1'bx;
  endfunction

  // Names of the control outputs that hold an X or a Z, empty when all are known.
  function automatic string unknown_controls();
    string names;
    names = "";
    if (has_unknown(s_axi_awready)) names = {names, " s_axi_awready"};
    if (has_unknown(s_axi_wready)) names = {names, " s_axi_wready"};
    if (has_unknown(s_axi_bvalid)) names = {names, " s_axi_bvalid"};
    if (has_unknown(s_axi_bresp)) names = {names, " s_axi_bresp"};
    if (has_unknown(s_axi_arready)) names = {names, " s_axi_arready"};
    if (has_unknown(s_axi_rvalid)) names = {names, " s_axi_rvalid"};
    if (has_unknown(s_axi_rresp)) names = {names, " s_axi_rresp"};
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (has_unknown(rpt_ready[p])) names = {names, $sformatf(" rpt_ready[%0d]", p)};
      if (has_unknown(usg_ready[p])) names = {names, $sformatf(" usg_ready[%0d]", p)};
      if (has_unknown(gnt_tvalid[p])) names = {names, $sformatf(" gnt_tvalid[%0d]", p)};
      if (has_unknown(gnt_tlast[p])) names = {names, $sformatf(" gnt_tlast[%0d]", p)};
      if (has_unknown(gnt_tuser[p*GRANT_TUSER_W+:GRANT_TUSER_W])) names = {names, $sformatf(" gnt_tuser[%0d]", p)};
    end
    if (has_unknown(irq)) names = {names, " irq"};
    return names;
  endfunction

  // AXI4-LITE ACCESSES
  // Both start at a falling edge and return at one.
  task automatic axi_write(input logic [AXI_ADDR_W-1:0] address, input logic [AXI_DATA_W-1:0] data,
                           output logic [1:0] response);
    logic address_done;
    logic data_done;
    s_axi_awaddr  = address;
    s_axi_awvalid = 1'b1;
    s_axi_wdata   = data;
    s_axi_wvalid  = 1'b1;
    s_axi_bready  = 1'b1;
    address_done  = 1'b0;
    data_done     = 1'b0;
    while (!address_done || !data_done) begin
      @(sample);
      if (s_axi_awvalid && s_axi_awready === 1'b1) address_done = 1'b1;
      if (s_axi_wvalid && s_axi_wready === 1'b1) data_done = 1'b1;
      @(negedge clk);
      if (address_done) s_axi_awvalid = 1'b0;
      if (data_done) s_axi_wvalid = 1'b0;
    end
    do @(sample); while (s_axi_bvalid !== 1'b1);
    response = s_axi_bresp;
    @(negedge clk);
    s_axi_bready = 1'b0;
  endtask

  task automatic axi_read(input logic [AXI_ADDR_W-1:0] address, output logic [AXI_DATA_W-1:0] data,
                          output logic [1:0] response);
    s_axi_araddr  = address;
    s_axi_arvalid = 1'b1;
    s_axi_rready  = 1'b1;
    do @(sample); while (s_axi_arready !== 1'b1);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    do @(sample); while (s_axi_rvalid !== 1'b1);
    data = s_axi_rdata;
    response = s_axi_rresp;
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

