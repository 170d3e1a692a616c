// Record-order checks of the seal: no overlap with burst overhead, and every record within CAPACITY.
module sgn_formal_seal_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input port_cfg_t                  port_cfg  [NUM_PORTS],
    input logic                       job_start,
    input logic          [PORT_W-1:0] job_port,
    input logic                       list_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input grant_record_t              list_record
    /* verilator lint_on UNUSEDSIGNAL */
);

  // One more bit than a byte offset, so that an end past the frame cannot wrap.
  localparam int unsigned SPAN_W = BYTES_W + 1;

  logic [BYTES_W-1:0] capacity;
  logic [REPORT_BYTES_W-1:0] report_bytes;
  logic [NUM_PROFILES-1:0][OVERHEAD_W-1:0] overhead;
  logic first_record;
  logic last_data;  // the previous record of the list is a data record
  logic [ONU_W-1:0] last_onu;
  logic [SPAN_W-1:0] last_end;
  logic new_burst;
  logic [SPAN_W-1:0] lead;
  logic [SPAN_W-1:0] record_end;
  logic gap_ok;
  logic capacity_ok;

  // JOB SETTINGS
  always_ff @(posedge clk) begin
    if (job_start) begin
      capacity     <= port_cfg[job_port].capacity;
      report_bytes <= port_cfg[job_port].report_bytes;
      overhead     <= port_cfg[job_port].overhead;
    end
  end

  // RECORDS IN LIST ORDER
  // Quiet windows come first and pay no overhead, so the first data record after them opens a burst.
  assign new_burst = (list_record.kind == REC_DATA) &&
      (first_record || !last_data || list_record.onu_id != last_onu);
  assign lead = new_burst ? SPAN_W'(overhead[list_record.profile]) : '0;
  assign record_end = SPAN_W'(list_record.start) + SPAN_W'(list_record.size)
      + SPAN_W'(list_record.report ? report_bytes : '0);
  assign gap_ok = SPAN_W'(list_record.start) >= last_end + lead;
  assign capacity_ok = record_end <= SPAN_W'(capacity);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      first_record <= 1'b1;
      last_data    <= 1'b0;
      last_end     <= '0;
    end else if (list_write) begin
      first_record <= 1'b0;
      last_data    <= list_record.kind == REC_DATA;
      last_end     <= record_end;
      last_onu     <= list_record.onu_id;
    end
  end

  // PROPERTIES
  // The formal harness states the same two properties as single expressions.
`ifndef FORMAL
  seal_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) list_write |-> gap_ok);

  seal_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) list_write |-> capacity_ok);
`endif

endmodule
