// Gate-level bench of the small build, started from unknown state in every flop.
`timescale 1ps / 1ps

module tb_gate;
  import sgn_pkg::*;

  localparam int unsigned PERIOD = 2084;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned INIT_LIMIT = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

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

  logic [NUM_PORTS-1:0] rpt_ready;
  logic [NUM_PORTS-1:0] usg_ready;
  logic [NUM_PORTS-1:0] gnt_tvalid;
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
      .tick_valid    ('0),
      .tick_frame    ('0),
      .rpt_valid     ('0),
      .rpt_ready     (rpt_ready),
      .rpt_alloc_id  ('0),
      .rpt_bytes     ('0),
      .rpt_frame     ('0),
      .usg_valid     ('0),
      .usg_ready     (usg_ready),
      .usg_alloc_id  ('0),
      .usg_used_bytes('0),
      .usg_idle_bytes('0),
      .usg_frame     ('0),
      .gnt_tvalid    (gnt_tvalid),
      .gnt_tready    ({NUM_PORTS{1'b1}}),
      .gnt_tdata     (gnt_tdata),
      .gnt_tlast     (gnt_tlast),
      .gnt_tuser     (gnt_tuser),
      .irq           (irq)
  );

  always #(PERIOD / 2) clk = ~clk;

  // CONTROL OUTPUTS
  function automatic logic control_unknown();
    return $isunknown(
        {
          s_axi_awready,
          s_axi_wready,
          s_axi_bvalid,
          s_axi_bresp,
          s_axi_arready,
          s_axi_rvalid,
          s_axi_rresp,
          rpt_ready,
          usg_ready,
          gnt_tvalid,
          gnt_tlast,
          gnt_tuser,
          irq
        }
    );
  endfunction

  task automatic fail(input string message);
    $fatal(1, "TEST FAILED: tb_gate: %s at %0t", message, $time);
  endtask

  // AXI4-LITE ACCESSES
  task automatic axi_read(input logic [AXI_ADDR_W-1:0] addr, output logic [AXI_DATA_W-1:0] data);
    @(negedge clk);
    s_axi_araddr  = addr;
    s_axi_arvalid = 1'b1;
    s_axi_rready  = 1'b1;
    do @(posedge clk); while (s_axi_arready !== 1'b1);
    @(negedge clk);
    s_axi_arvalid = 1'b0;
    while (s_axi_rvalid !== 1'b1) @(negedge clk);
    data = s_axi_rdata;
    if (s_axi_rresp !== 2'b00) fail($sformatf("read of 0x%04h answered %b", addr, s_axi_rresp));
    @(posedge clk);
    @(negedge clk);
    s_axi_rready = 1'b0;
  endtask

  task automatic axi_write(input logic [AXI_ADDR_W-1:0] addr, input logic [AXI_DATA_W-1:0] data);
    @(negedge clk);
    s_axi_awaddr  = addr;
    s_axi_awvalid = 1'b1;
    s_axi_wdata   = data;
    s_axi_wvalid  = 1'b1;
    s_axi_bready  = 1'b1;
    fork
      begin
        do @(posedge clk); while (s_axi_awready !== 1'b1);
        @(negedge clk) s_axi_awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (s_axi_wready !== 1'b1);
        @(negedge clk) s_axi_wvalid = 1'b0;
      end
    join
    while (s_axi_bvalid !== 1'b1) @(negedge clk);
    if (s_axi_bresp !== 2'b00) fail($sformatf("write of 0x%04h answered %b", addr, s_axi_bresp));
    @(posedge clk);
    @(negedge clk);
    s_axi_bready = 1'b0;
  endtask

  // SEQUENCE
  logic [AXI_DATA_W-1:0] value;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Control outputs known after reset
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if (control_unknown()) fail($sformatf("control output unknown %0d cycles after reset", cycle));
    end

    // Register access after initialisation
    axi_read(REG_ID, value);
    if (value !== BLOCK_ID) fail($sformatf("ID reads 0x%08h", value));
    for (int poll = 0; poll < INIT_LIMIT; poll++) begin
      axi_read(REG_STATUS, value);
      if (value[0] === 1'b1) break;
    end
    if (value[0] !== 1'b1) fail("initialisation did not end");
    axi_write(REG_IRQ_ENABLE, AXI_DATA_W'((1 << NUM_PORTS) - 1));
    axi_read(REG_IRQ_ENABLE, value);
    if (value !== AXI_DATA_W'((1 << NUM_PORTS) - 1)) fail($sformatf("IRQ_ENABLE reads 0x%08h", value));
    if (control_unknown()) fail("control output unknown after register access");
    if (irq !== 1'b0) fail("interrupt raised with no error");

    $display("TEST PASSED: tb_gate");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(PERIOD * (RESET_CYCLES + CHECK_CYCLES + 8 * INIT_LIMIT));
    fail("watchdog expired");
  end

endmodule
