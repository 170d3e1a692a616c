// Record-order checks of the seal: no overlap with burst overhead, one burst per ONU, and every record within CAPACITY.
module sgn_formal_seal_chk
  import sgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input port_cfg_t                  port_cfg   [NUM_PORTS],
    input logic                       job_start,
    input logic          [PORT_W-1:0] job_port,
    input logic                       job_sealed,
    input logic                       list_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input grant_record_t              list_record
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Two more bits than a byte offset, so that a start, a size and a report field cannot wrap.
  localparam int unsigned SPAN_W = BYTES_W + 2;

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
  logic onu_ok;
  logic [NUM_ONUS-1:0] onu_done;  // ONUs whose burst has been laid in this list
  logic [RECORD_CNT_W-1:0] list_records;
  logic [RECORD_CNT_W-1:0] list_bursts;
  logic full_list_sealed;  // a list of every record in two bursts or more, for the reach task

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
  assign onu_ok = !new_burst || !onu_done[ONU_IDX_W'(list_record.onu_id)];
  assign full_list_sealed = job_sealed && list_records == RECORD_CNT_W'(MAX_RECORDS)
      && list_bursts >= RECORD_CNT_W'(2);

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

  // A burst is closed once a record of another burst or a window follows it
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      onu_done     <= '0;
      list_records <= '0;
      list_bursts  <= '0;
    end else if (list_write) begin
      if (!first_record && last_data && (list_record.kind != REC_DATA || list_record.onu_id != last_onu))
        onu_done[ONU_IDX_W'(last_onu)] <= 1'b1;
      list_records <= list_records + 1'b1;
      if (new_burst) list_bursts <= list_bursts + 1'b1;
    end
  end

  // PROPERTIES
  // The formal harness states the same two properties as single expressions.
`ifndef FORMAL
  seal_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) list_write |-> gap_ok);

  seal_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) list_write |-> capacity_ok);

  seal_burst_per_onu :
  assert property (@(posedge clk) disable iff (!rst_n) list_write |-> onu_ok);

  seal_full_list :
  cover property (@(posedge clk) disable iff (!rst_n) full_list_sealed);
`endif

endmodule
