// verilator lint_off DECLFILENAME
// The three testbench interfaces share one file.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// Signals are driven and read through virtual interfaces, which lint does not follow.
interface sgn_ctrl_if (
    input logic clk
);
  import sgn_pkg::*;

  logic rst_n;
  logic irq;
  longint unsigned cycle;  // rising edges since time zero

  // Inputs only: rst_n is driven with nonblocking assignments, because Verilator 5.052 loses clocking block
  // drives that are rewritten between two edges or mixed with plain drives of the same signal.
  clocking cb @(posedge clk);
    default input #1step;
    input irq, cycle;
  endclocking
endinterface

interface sgn_axil_if (
    input logic clk
);
  import sgn_pkg::*;

  logic                  awvalid;
  logic                  awready;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [           3:0] wstrb;
  logic                  bvalid;
  logic                  bready;
  logic [           1:0] bresp;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           2:0] arprot;
  logic                  rvalid;
  logic                  rready;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  longint unsigned       cycle;

  // Inputs only, for the same reason: the manager channels are driven with nonblocking assignments.
  clocking cb @(posedge clk);
    default input #1step;
    input awready, wready, bvalid, bresp, arready, rvalid, rdata, rresp, cycle;
  endclocking
endinterface

interface sgn_port_if (
    input logic clk
);
  import sgn_pkg::*;

  // FRAME TICK
  logic               tick_valid;
  logic [FRAME_W-1:0] tick_frame;

  // REPORTS AND USAGE
  logic                rpt_valid;
  logic                rpt_ready;
  logic [ ALLOC_W-1:0] rpt_alloc_id;
  logic [REPORT_W-1:0] rpt_bytes;
  logic [ FRAME_W-1:0] rpt_frame;
  logic                usg_valid;
  logic                usg_ready;
  logic [ ALLOC_W-1:0] usg_alloc_id;
  logic [ BYTES_W-1:0] usg_used_bytes;
  logic [ BYTES_W-1:0] usg_idle_bytes;
  logic [ FRAME_W-1:0] usg_frame;

  // GRANT STREAM
  logic                     gnt_tvalid;
  logic                     gnt_tready;
  logic [GRANT_TDATA_W-1:0] gnt_tdata;
  logic                     gnt_tlast;
  logic [GRANT_TUSER_W-1:0] gnt_tuser;

  longint unsigned cycle;

  // Inputs only: the framer drives with nonblocking assignments after the clock event, because each
  // clocking block output costs Verilator a scheduled event on every edge.
  clocking cb @(posedge clk);
    default input #1step;
    input rpt_ready, usg_ready;
    input gnt_tvalid, gnt_tdata, gnt_tlast, gnt_tuser;
    input cycle;
  endclocking
endinterface
// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on DECLFILENAME
