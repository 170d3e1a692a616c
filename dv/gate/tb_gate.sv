`timescale 1ps / 1ps

module tb_gate;
  import sgn_pkg::*;

  `include "sgn_gate_bench.svh"

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 256;
  localparam int unsigned INIT_LIMIT = 4096;  // STATUS polls

  task automatic fail(input string message);
    $display("TEST FAILED: tb_gate: %s at %0t", message, $time);
    $finish;
  endtask

  // CONTROL OUTPUTS IN EVERY CYCLE
  // From the second cycle of reset on, the outputs that reset holds low must be 0. From the first cycle
  // after reset on, every control output must be known. Each change in the set of unknown outputs is
  // logged, and the test fails at its end, so the log shows how long each output stayed unknown.
  int unsigned reset_samples = 0;
  int unsigned cycles_after_reset = 0;
  int unsigned unknown_cycles = 0;
  string unknown_before = "";

  always @(sample) begin
    string unknown;
    if (!rst_n) begin
      reset_samples++;
      if (reset_samples > 1 && {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid,
                                gnt_tvalid, rpt_ready, usg_ready, irq} !== '0)
        fail("an output that reset holds low is not 0");
    end else begin
      unknown = unknown_controls();
      if (unknown != unknown_before) begin
        if (unknown == "") $display("INFO: %0d cycles after reset, every control output known", cycles_after_reset);
        else $display("INFO: %0d cycles after reset, control outputs unknown:%s", cycles_after_reset, unknown);
      end
      unknown_before = unknown;
      if (unknown != "") unknown_cycles++;
      if (irq !== 1'b0) fail("interrupt raised with no error enabled");
      cycles_after_reset++;
    end
  end

  // SEQUENCE
  function automatic logic [AXI_ADDR_W-1:0] port_reg(input int unsigned port, input logic [7:0] offset);
    return REG_PORT_BASE + AXI_ADDR_W'(port * PORT_STRIDE) + AXI_ADDR_W'(offset);
  endfunction

  logic [AXI_DATA_W-1:0] value;
  logic [1:0] response;

  int unsigned read_errors = 0;

  task automatic expect_read(input logic [AXI_ADDR_W-1:0] address, input logic [AXI_DATA_W-1:0] expected,
                             input string name);
    axi_read(address, value, response);
    if (response !== 2'b00 || value !== expected) begin
      $display("ERROR: %s reads 0x%08h with response %b, expected 0x%08h", name, value, response, expected);
      read_errors++;
    end
  endtask

  initial begin
    gnt_tready = '1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Read in the first cycle after reset
    expect_read(REG_ID, BLOCK_ID, "ID");

    // Initialisation sweep
    value = '0;
    for (int poll = 0; poll < INIT_LIMIT && value[0] !== 1'b1; poll++) axi_read(REG_STATUS, value, response);
    if (value[0] !== 1'b1) fail("initialisation did not end");

    // Reset values and a write
    expect_read(REG_PORT_ENABLE, '0, "PORT_ENABLE");
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      expect_read(port_reg(p, PREG_CAPACITY), AXI_DATA_W'(RESET_CAPACITY), $sformatf("port %0d CAPACITY", p));
      expect_read(port_reg(p, PREG_FRAME), '0, $sformatf("port %0d FRAME", p));
    end
    axi_write(REG_IRQ_ENABLE, AXI_DATA_W'((1 << NUM_PORTS) - 1), response);
    if (response !== 2'b00) fail($sformatf("IRQ_ENABLE write answered %b", response));
    expect_read(REG_IRQ_ENABLE, AXI_DATA_W'((1 << NUM_PORTS) - 1), "IRQ_ENABLE");

    // Every word that the sweep clears
    for (int unsigned alloc = 0; alloc < NUM_ALLOCS; alloc++)
    for (int space = IND_CONTEXT; space <= IND_STATISTICS; space++) begin
      axi_write(REG_IND_CMD, {18'd0, 2'(space), ALLOC_W'(alloc)}, response);
      if (response !== 2'b00) fail($sformatf("IND_CMD write answered %b", response));
      for (int unsigned i = 0; i < IND_WORDS; i++)
      expect_read(REG_IND_DATA0 + AXI_ADDR_W'(4 * i), '0, $sformatf("alloc %0d space %0d IND_DATA%0d", alloc, space, i
                  ));
    end

    repeat (CHECK_CYCLES) @(negedge clk);
    if (unknown_cycles != 0)
      fail($sformatf("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles, cycles_after_reset));
    if (read_errors != 0) fail($sformatf("%0d reads gave other than the reset value", read_errors));
    $display("TEST PASSED: tb_gate");
    $finish;
  end

  // WATCHDOG
  initial begin
    #(PERIOD * (RESET_CYCLES + CHECK_CYCLES + 8 * INIT_LIMIT + 4096));
    fail("watchdog expired");
  end

endmodule
