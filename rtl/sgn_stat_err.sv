// Error status, enables, counters and the interrupt of every port.
module sgn_stat_err
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sgn_err_if.sink regs_err,
    sgn_err_if.sink seq_err,
    sgn_err_if.sink cal_err,
    sgn_err_if.sink rpt_err,
    sgn_err_if.sink act_err,

    sgn_csr_if.slave csr,

    output logic irq
);

  localparam int unsigned PORT_SHIFT = $clog2(PORT_STRIDE);
  localparam int unsigned OFFSET_W = PORT_SHIFT;
  localparam int unsigned CAUSE_W = $clog2(NUM_ERRS);
  localparam logic [AXI_ADDR_W:0] PORT_END = (AXI_ADDR_W + 1)'(REG_PORT_BASE) +
      (AXI_ADDR_W + 1)'(NUM_PORTS * PORT_STRIDE);
  localparam logic [ERR_COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned NUM_SINKS = 5;
  localparam int unsigned PULSES_W = $clog2(NUM_SINKS + 1);

  err_vec_t [NUM_PORTS-1:0] status_q;
  err_vec_t [NUM_PORTS-1:0] enable_q;
  logic [NUM_PORTS-1:0][NUM_ERRS-1:0][ERR_COUNT_W-1:0] count_q;
  logic [NUM_PORTS-1:0] irq_enable_q;
  logic [NUM_PORTS-1:0] irq_status;
  logic irq_q;
  logic [AXI_DATA_W-1:0] rdata_q;

  // ADDRESS DECODE
  logic [AXI_ADDR_W-1:0] port_offset;
  logic [OFFSET_W-1:0] reg_offset;
  logic [OFFSET_W-1:0] count_offset;
  logic [PORT_W-1:0] csr_port;
  logic [CAUSE_W-1:0] csr_cause;
  logic in_ports;
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_status;
  logic hit_enable;
  logic hit_count;
  logic hit_q;

  assign port_offset = csr.addr - REG_PORT_BASE;
  assign reg_offset = port_offset[OFFSET_W-1:0];
  assign count_offset = reg_offset - OFFSET_W'(PREG_ERR_COUNT0);
  assign csr_port = PORT_W'(port_offset >> PORT_SHIFT);
  assign csr_cause = CAUSE_W'(count_offset >> 2);
  assign in_ports = (csr.addr >= REG_PORT_BASE) && ({1'b0, csr.addr} < PORT_END);

  assign hit_irq_status = csr.addr == REG_IRQ_STATUS;
  assign hit_irq_enable = csr.addr == REG_IRQ_ENABLE;
  assign hit_status = in_ports && (reg_offset == OFFSET_W'(PREG_ERR_STATUS));
  assign hit_enable = in_ports && (reg_offset == OFFSET_W'(PREG_ERR_ENABLE));
  assign hit_count = in_ports && (reg_offset >= OFFSET_W'(PREG_ERR_COUNT0)) &&
      (count_offset[1:0] == 2'b00) && ((count_offset >> 2) < OFFSET_W'(NUM_ERRS));


  // ACCESSES
  logic write_access;
  logic read_access;

  assign write_access = csr.valid && csr.write;
  assign read_access  = csr.valid && !csr.write;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) irq_status[p] = |(status_q[p] & enable_q[p]);
  end

  // STATUS AND COUNTERS
  // A pulse in the cycle of a clearing write is kept, so no error goes unseen.
  err_vec_t [NUM_PORTS-1:0] status_d;
  logic [NUM_PORTS-1:0][NUM_ERRS-1:0][ERR_COUNT_W-1:0] count_d;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic here;

      here = csr_port == PORT_W'(p);
      for (int cause = 0; cause < NUM_ERRS; cause++) begin
        logic [PULSES_W-1:0] pulses;
        logic [ERR_COUNT_W-1:0] base;
        logic [ERR_COUNT_W:0] sum;

        pulses = PULSES_W'(regs_err.pulse[p][cause]) + PULSES_W'(seq_err.pulse[p][cause]) +
            PULSES_W'(cal_err.pulse[p][cause]) + PULSES_W'(rpt_err.pulse[p][cause]) +
            PULSES_W'(act_err.pulse[p][cause]);
        base = (write_access && hit_count && here && (csr_cause == CAUSE_W'(cause))) ?
            '0 : count_q[p][cause];
        sum = {1'b0, base} + (ERR_COUNT_W + 1)'(pulses);
        count_d[p][cause] = sum[ERR_COUNT_W] ? COUNT_MAX : sum[ERR_COUNT_W-1:0];

        if (pulses != '0) status_d[p][cause] = 1'b1;
        else if (write_access && hit_status && here && csr.wdata[cause]) status_d[p][cause] = 1'b0;
        else status_d[p][cause] = status_q[p][cause];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q     <= '0;
      enable_q     <= '0;
      count_q      <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q <= status_d;
      count_q  <= count_d;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (write_access && hit_enable && (csr_port == PORT_W'(p)))
          enable_q[p] <= csr.wdata[NUM_ERRS-1:0];
      end
      if (write_access && hit_irq_enable) irq_enable_q <= csr.wdata[NUM_PORTS-1:0];
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  // READ DATA
  // The hit is registered with the read data, so the address decode and the master's use of the
  // answer fall in different cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
    end else if (csr.valid) begin
      hit_q <= hit_irq_status || hit_irq_enable || hit_status || hit_enable || hit_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (read_access) begin
      rdata_q <= '0;
      if (hit_irq_status) rdata_q <= AXI_DATA_W'(irq_status);
      if (hit_irq_enable) rdata_q <= AXI_DATA_W'(irq_enable_q);
      if (hit_status) rdata_q <= AXI_DATA_W'(status_q[csr_port]);
      if (hit_enable) rdata_q <= AXI_DATA_W'(enable_q[csr_port]);
      if (hit_count) rdata_q <= AXI_DATA_W'(count_q[csr_port][csr_cause]);
    end
  end

  assign csr.rdata = rdata_q;
  assign csr.hit = hit_q;
  assign irq = irq_q && rst_n;

endmodule
